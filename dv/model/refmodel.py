"""Translation and fence reference model"""

from bisect import bisect_left, bisect_right
from collections import deque
from dataclasses import dataclass, field, replace

from .memory import BEFORE_TIME, PA_MASK
from .pagetable import (
    MODE_BARE, MODE_LEVELS, MODE_SV39, MODE_SV48, PTE_A, PTE_D, PTE_G, PTE_N, PTE_PPN_MASK, PTE_R,
    PTE_RESERVED_MASK, PTE_U, PTE_V, PTE_W, PTE_X, pte_pbmt, pte_ppn,
)

# Access type
ACC_READ = 0
ACC_WRITE = 1
ACC_EXEC = 2

# Privilege
PRIV_U = 0
PRIV_S = 1
PRIV_M = 3

# Exception causes
CAUSE_INST_ACCESS = 1
CAUSE_LOAD_ACCESS = 5
CAUSE_STORE_ACCESS = 7
CAUSE_INST_PAGE = 12
CAUSE_LOAD_PAGE = 13
CAUSE_STORE_PAGE = 15
CAUSE_INST_GUEST = 20
CAUSE_LOAD_GUEST = 21
CAUSE_STORE_GUEST = 23
ACCESS_CAUSE = {ACC_READ: CAUSE_LOAD_ACCESS, ACC_WRITE: CAUSE_STORE_ACCESS, ACC_EXEC: CAUSE_INST_ACCESS}
PAGE_CAUSE = {ACC_READ: CAUSE_LOAD_PAGE, ACC_WRITE: CAUSE_STORE_PAGE, ACC_EXEC: CAUSE_INST_PAGE}
GUEST_CAUSE = {ACC_READ: CAUSE_LOAD_GUEST, ACC_WRITE: CAUSE_STORE_GUEST, ACC_EXEC: CAUSE_INST_GUEST}
GUEST_CAUSES = frozenset(GUEST_CAUSE.values())

# Context write select
CTX_SATP = 0
CTX_VSATP = 1
CTX_HGATP = 2
CTX_MENVCFG = 3
CTX_HENVCFG = 4

# Fence types
FENCE_SFENCE_VMA = 0
FENCE_HFENCE_VVMA = 1
FENCE_HFENCE_GVMA = 2
FENCE_SINVAL_VMA = 3
FENCE_HINVAL_VVMA = 4
FENCE_HINVAL_GVMA = 5
FENCE_W_INVAL = 6
FENCE_INVAL_IR = 7

GPA_PORT_MASK = (1 << 50) - 1
ASID_MASK = (1 << 16) - 1
VMID_MASK = (1 << 14) - 1
ENVCFG_ADUE = 1 << 61
ENVCFG_PBMTE = 1 << 62
MAYBE = "maybe"
EXPLAIN_LIMIT = 4096

STAGE_S1 = "s1"
STAGE_G = "g"


# Context and request

def atp_mode(value):
    return {0: MODE_BARE, 8: MODE_SV39, 9: MODE_SV48}.get(value >> 60, None)


@dataclass(frozen=True)
class Context:
    """A hart's translation CSRs as the block shadows them."""

    satp: int = 0
    vsatp: int = 0
    hgatp: int = 0
    menvcfg: int = 0
    henvcfg: int = 0

    def with_csr(self, sel, data):
        name = {CTX_SATP: "satp", CTX_VSATP: "vsatp", CTX_HGATP: "hgatp",
                CTX_MENVCFG: "menvcfg", CTX_HENVCFG: "henvcfg"}[sel]
        return replace(self, **{name: data & (2**64 - 1)})

    @property
    def asid(self):
        return (self.satp >> 44) & ASID_MASK

    @property
    def vasid(self):
        return (self.vsatp >> 44) & ASID_MASK

    @property
    def vmid(self):
        return (self.hgatp >> 44) & VMID_MASK

    def adue(self, stage, virt):
        """Return hardware A/D update for a stage: henvcfg also gates the VS stage."""
        single = bool(self.menvcfg & ENVCFG_ADUE)
        if stage == STAGE_S1 and virt:
            return single and bool(self.henvcfg & ENVCFG_ADUE)
        return single

    def pbmte(self, stage, virt):
        single = bool(self.menvcfg & ENVCFG_PBMTE)
        if stage == STAGE_S1 and virt:
            return single and bool(self.henvcfg & ENVCFG_PBMTE)
        return single


@dataclass(frozen=True)
class Request:
    """One translation request as presented at a port (the request ID is not needed)."""

    va: int
    priv: int = PRIV_S
    acc: int = ACC_READ
    virt: int = 0
    sum: int = 0
    mxr: int = 0
    vsum: int = 0
    vmxr: int = 0
    hlv: int = 0
    hlvx: int = 0


@dataclass(frozen=True)
class Outcome:
    """A response, normalized so that fields that do not apply are zero."""

    fault: bool = False
    pa: int = 0
    pbmt: int = 0
    cause: int = 0
    gpa: int = 0
    implicit: int = 0
    implicit_write: int = 0

    @classmethod
    def ok(cls, pa, pbmt=0):
        return cls(False, pa & PA_MASK, pbmt)

    @classmethod
    def failed(cls, cause, gpa=0, implicit=0, implicit_write=0):
        return cls.from_response(0, 0, True, cause, gpa, implicit, implicit_write)

    @classmethod
    def from_response(cls, pa, pbmt, fault, cause, gpa=0, implicit=0, implicit_write=0):
        """Build an outcome from response port values, dropping the fields that do not apply."""
        if not fault:
            return cls(False, pa & PA_MASK, pbmt)
        if cause in GUEST_CAUSES:
            return cls(True, 0, 0, cause, gpa & GPA_PORT_MASK, int(bool(implicit)),
                       int(bool(implicit and implicit_write)))
        return cls(True, 0, 0, cause)

    def __str__(self):
        if not self.fault:
            return f"pa={self.pa:#x} pbmt={self.pbmt}"
        text = f"cause={self.cause}"
        if self.cause in GUEST_CAUSES:
            text += f" gpa={self.gpa:#x} implicit={self.implicit} implicit_write={self.implicit_write}"
        return text


# Walk

@dataclass(frozen=True)
class PteUse:
    """One PTE read of a walk, with the role it played."""

    stage: str
    level: int
    address: int
    value: int
    version_start: int
    version_end: int
    input_address: int
    terminal: bool
    span: int


@dataclass
class Walk:
    """The result of translating one request under one context and one choice of PTE versions."""

    outcome: Outcome
    uses: list = field(default_factory=list)
    updates: list = field(default_factory=list)
    global_mapping: bool = False
    size: int = None
    vs_size: int = None
    gpa: int = None
    implicit_updates: list = field(default_factory=list)
    update_stages: list = field(default_factory=list)
    roots: list = field(default_factory=list)


class _Fault(Exception):
    def __init__(self, outcome):
        super().__init__(str(outcome))
        self.outcome = outcome


def _single_reader(read):
    """Adapt read(pa) to the walker's reader, with one version per word."""
    def reader(pa, stage):
        return read(pa), BEFORE_TIME, None
    return reader


class Translator:
    """Translates one request under one context, as the privileged specification walks.

    reader(pa, stage) returns (value, version_start, version_end). deny(pa, write) returns
    True for a PMA/PMP denial or AXI error, False, or MAYBE. choose(options) picks one of
    several allowed results, so an explorer can try all of them. roots maps a stage to other
    satp, vsatp or hgatp values whose tables a walk of that stage may start from instead of
    the context's own.
    """

    def __init__(self, reader, deny=None, choose=None, roots=None):
        self.reader = reader
        self.deny = deny
        self.choose = choose or (lambda options: options[0])
        self.roots = roots or {}

    def translate(self, request, context):
        walk = Walk(Outcome())
        self._walk = walk
        self._request = request
        self._context = context
        try:
            walk.outcome = self._translate()
        except _Fault as fault:
            walk.outcome = fault.outcome
        return walk

    # Top

    def _translate(self):
        request, context = self._request, self._context
        va = request.va & (2**64 - 1)
        virt = bool(request.virt) and request.priv != PRIV_M
        s1_mode = atp_mode(context.vsatp if virt else context.satp)
        g_mode = atp_mode(context.hgatp) if virt else MODE_BARE
        if s1_mode is None:
            s1_mode = MODE_BARE
        if g_mode is None:
            g_mode = MODE_BARE
        self._virt = virt
        self._s1_mode = s1_mode
        self._g_mode = g_mode

        # Pass Bare and M-mode addresses through
        if request.priv == PRIV_M or (s1_mode == MODE_BARE and g_mode == MODE_BARE):
            if va >> 56:
                raise _Fault(Outcome.failed(ACCESS_CAUSE[request.acc]))
            return Outcome.ok(va)

        # Walk the single or VS stage
        if s1_mode != MODE_BARE:
            top = 12 + 9 * MODE_LEVELS[s1_mode] - 1
            upper = va >> top
            if upper not in (0, (1 << (64 - top)) - 1):
                raise _Fault(Outcome.failed(PAGE_CAUSE[request.acc]))
            gpa, pbmt_s1 = self._stage1(va)
        else:
            gpa, pbmt_s1 = va, 0

        # Translate the final guest-physical address
        if g_mode == MODE_BARE:
            return Outcome.ok(gpa, pbmt_s1)
        self._walk.gpa = gpa
        pa, pbmt_g, g_size = self._gstage(gpa, request.acc, implicit=False, implicit_write=False)
        if self._walk.size is None or g_size < self._walk.size:
            self._walk.size = g_size
        return Outcome.ok(pa, pbmt_s1 if pbmt_s1 else pbmt_g)

    # PTE access

    def _read_pte(self, pa, stage, level, input_address):
        if self._denied(pa, write=False):
            raise _Fault(Outcome.failed(ACCESS_CAUSE[self._request.acc]))
        value, start, end = self.reader(pa, stage)
        use = PteUse(stage, level, pa, value, start, end, input_address, False, 1 << (12 + 9 * level))
        self._walk.uses.append(use)
        return value

    def _root(self, stage, atp):
        atp &= ATP_G_FIELDS if stage == STAGE_G else ATP_S1_FIELDS
        options = [atp] + [other for other in self.roots.get(stage, ()) if other != atp]
        if len(options) > 1:
            atp = self.choose(options)
        self._walk.roots.append((stage, atp))
        return atp

    def _mark_terminal(self):
        self._walk.uses[-1] = replace(self._walk.uses[-1], terminal=True)

    def _denied(self, pa, write):
        if self.deny is None:
            return False
        verdict = self.deny(pa, write)
        if verdict == MAYBE:
            return self.choose([False, True])
        return bool(verdict)

    @staticmethod
    def _reserved(pte, leaf, level, pbmte):
        if pte & PTE_RESERVED_MASK:
            return True
        pbmt = pte_pbmt(pte)
        if not leaf:
            return bool(pbmt or (pte & (PTE_N | PTE_A | PTE_D | PTE_U)))
        if pbmt == 3 or (pbmt and not pbmte):
            return True
        if pte & PTE_N:
            return level != 0 or (pte_ppn(pte) & 0xF) != 0x8
        return False

    # Single stage or VS stage

    def _stage1(self, va):
        request, context, walk = self._request, self._context, self._walk
        virt = self._virt
        levels = MODE_LEVELS[self._s1_mode]
        atp = self._root(STAGE_S1, context.vsatp if virt else context.satp)
        table = (atp & PTE_PPN_MASK) << 12
        page_fault = Outcome.failed(PAGE_CAUSE[request.acc])
        pbmte = context.pbmte(STAGE_S1, virt)
        adue = context.adue(STAGE_S1, virt)
        nested = virt and self._g_mode != MODE_BARE
        global_mapping = False

        for level in range(levels - 1, -1, -1):
            pte_address = table + 8 * ((va >> (12 + 9 * level)) & 0x1FF)
            host_address = pte_address
            if nested:
                host_address, _, _ = self._gstage(pte_address, request.acc, implicit=True, implicit_write=False)
            pte = self._read_pte(host_address, STAGE_S1, level, va)
            leaf_use = len(walk.uses) - 1
            global_mapping = global_mapping or bool(pte & PTE_G)
            walk.global_mapping = global_mapping
            leaf = bool(pte & (PTE_R | PTE_X))
            if not (pte & PTE_V) or ((pte & PTE_W) and not (pte & PTE_R)):
                self._mark_terminal()
                raise _Fault(page_fault)
            if self._reserved(pte, leaf, level, pbmte):
                self._mark_terminal()
                raise _Fault(page_fault)
            if not leaf:
                if level == 0:
                    self._mark_terminal()
                    raise _Fault(page_fault)
                table = pte_ppn(pte) << 12
                continue

            # Check the leaf
            self._mark_terminal()
            if not self._s1_permits(pte):
                raise _Fault(page_fault)
            ppn = pte_ppn(pte)
            if level and ppn & ((1 << (9 * level)) - 1):
                raise _Fault(page_fault)
            need = PTE_A | (PTE_D if request.acc == ACC_WRITE else 0)
            if pte & need != need:
                if not adue:
                    raise _Fault(page_fault)
                if nested:
                    first = len(walk.updates)
                    self._gstage(pte_address, request.acc, implicit=True, implicit_write=True)
                    walk.implicit_updates.extend(walk.updates[first:])
                if self._denied(host_address, write=True):
                    raise _Fault(Outcome.failed(ACCESS_CAUSE[request.acc]))
                walk.updates.append((host_address, pte, pte | need))
                walk.update_stages.append("vs" if virt else "single")

            # Form the output address
            if pte & PTE_N:
                span, base = 1 << 16, (ppn & ~0xF) << 12
                size = 1
                walk.uses[leaf_use] = replace(walk.uses[leaf_use], span=span)
            else:
                span, base = 1 << (12 + 9 * level), ppn << 12
                size = {0: 0, 1: 2, 2: 3, 3: 4}[level]
            walk.size = size
            walk.vs_size = size if virt else None
            return (base & ~(span - 1)) | (va & (span - 1)), pte_pbmt(pte)
        raise AssertionError("walk left the loop")

    def _s1_permits(self, pte):
        request = self._request
        virt = self._virt
        sum_bit = request.vsum if virt else request.sum
        mxr = request.mxr or (virt and request.vmxr)
        if request.priv == PRIV_U and not (pte & PTE_U):
            return False
        if request.priv == PRIV_S and (pte & PTE_U):
            if request.acc == ACC_EXEC or not sum_bit:
                return False
        return self._type_permits(pte, request.acc, mxr, request.hlvx)

    @staticmethod
    def _type_permits(pte, acc, mxr, hlvx):
        if acc == ACC_READ:
            if hlvx:
                return bool(pte & PTE_X)
            return bool(pte & PTE_R) or bool(mxr and (pte & PTE_X))
        if acc == ACC_WRITE:
            return bool(pte & PTE_W)
        return bool(pte & PTE_X)

    # G-stage

    def _gstage(self, gpa, original_acc, implicit, implicit_write):
        """Translate a guest-physical address and return (pa, pbmt, size code)."""
        request, context, walk = self._request, self._context, self._walk
        levels = MODE_LEVELS[self._g_mode]
        guest_fault = Outcome.failed(GUEST_CAUSE[original_acc], gpa, int(implicit), int(implicit_write))
        if gpa >> (12 + 9 * levels + 2):
            raise _Fault(guest_fault)
        table = (self._root(STAGE_G, context.hgatp) & PTE_PPN_MASK & ~3) << 12
        pbmte = context.pbmte(STAGE_G, True)
        adue = context.adue(STAGE_G, True)
        # Leave MXR out of implicit accesses, because it makes execute-only pages readable by explicit loads only
        if implicit:
            acc, hlvx, mxr = (ACC_WRITE if implicit_write else ACC_READ), False, 0
        else:
            acc, hlvx, mxr = original_acc, request.hlvx, request.mxr

        for level in range(levels - 1, -1, -1):
            bits = 11 if level == levels - 1 else 9
            pte_address = table + 8 * ((gpa >> (12 + 9 * level)) & ((1 << bits) - 1))
            pte = self._read_pte(pte_address, STAGE_G, level, gpa)
            leaf = bool(pte & (PTE_R | PTE_X))
            if not (pte & PTE_V) or ((pte & PTE_W) and not (pte & PTE_R)):
                self._mark_terminal()
                raise _Fault(guest_fault)
            if self._reserved(pte, leaf, level, pbmte):
                self._mark_terminal()
                raise _Fault(guest_fault)
            if not leaf:
                if level == 0:
                    self._mark_terminal()
                    raise _Fault(guest_fault)
                table = pte_ppn(pte) << 12
                continue

            # Check the leaf
            self._mark_terminal()
            if not (pte & PTE_U) or not self._type_permits(pte, acc, mxr, hlvx):
                raise _Fault(guest_fault)
            ppn = pte_ppn(pte)
            if level and ppn & ((1 << (9 * level)) - 1):
                raise _Fault(guest_fault)
            need = PTE_A | (PTE_D if acc == ACC_WRITE else 0)
            if pte & need != need:
                if not adue:
                    raise _Fault(guest_fault)
                if self._denied(pte_address, write=True):
                    raise _Fault(Outcome.failed(ACCESS_CAUSE[original_acc]))
                walk.updates.append((pte_address, pte, pte | need))
                walk.update_stages.append(
                    "g-implicit-write" if implicit_write else "g-implicit-read" if implicit else "g-final")
            if pte & PTE_N:
                span, base, size = 1 << 16, (ppn & ~0xF) << 12, 1
                walk.uses[-1] = replace(walk.uses[-1], span=span)
            else:
                span, base = 1 << (12 + 9 * level), ppn << 12
                size = {0: 0, 1: 2, 2: 3, 3: 4}[level]
            return (base & ~(span - 1)) | (gpa & (span - 1)), pte_pbmt(pte), size
        raise AssertionError("walk left the loop")


def legal_ad_update(old, new):
    """Return True if an AtomicCompare from old to new is a hardware A/D update of a leaf."""
    if not (old & PTE_V) or not (old & (PTE_R | PTE_X)) or new == old:
        return False
    if new == old | PTE_A:
        return True
    return bool(old & PTE_W) and new == old | PTE_A | PTE_D


def translate(request, context, read, deny=None):
    """Translate with one value per word (read(pa) gives it) and return the Walk."""
    return Translator(_single_reader(read), deny).translate(request, context)


def predict(request, context, memory, cycle=None, deny=None):
    """Return the outcome of request under context on memory as visible at cycle."""
    return translate(request, context, lambda pa: memory.read(pa, cycle), deny).outcome


# Fences

@dataclass
class Fence:
    """One fence as accepted at a hart's fence port."""

    hart: int
    type: int
    rs1: int = 0
    rs2: int = 0
    rs1_x0: bool = True
    rs2_x0: bool = True
    virt: int = 0
    vmid: int = 0
    bcast: bool = False
    accept_cycle: int = None
    done_cycle: int = None

    @property
    def nop(self):
        return self.type in (FENCE_W_INVAL, FENCE_INVAL_IR)

    @property
    def gstage(self):
        return self.type in (FENCE_HFENCE_GVMA, FENCE_HINVAL_GVMA)

    @property
    def on_virt(self):
        """True when the fence acts on V=1 translations."""
        if self.type in (FENCE_SFENCE_VMA, FENCE_SINVAL_VMA):
            return bool(self.virt)
        return self.type in (FENCE_HFENCE_VVMA, FENCE_HINVAL_VVMA, FENCE_HFENCE_GVMA, FENCE_HINVAL_GVMA)

    @property
    def use_addr(self):
        return not self.rs1_x0

    @property
    def address(self):
        """The VA of a VMA fence, or the GPA (rs1 shifted left by 2) of a GVMA fence."""
        if self.gstage:
            return (self.rs1 << 2) & (2**64 - 1)
        return self.rs1 & (2**64 - 1)

    @property
    def use_asid(self):
        return not self.gstage and not self.rs2_x0

    @property
    def asid(self):
        return self.rs2 & ASID_MASK

    @property
    def all_vmid(self):
        return self.gstage and self.rs2_x0

    @property
    def target_vmid(self):
        if self.gstage:
            return self.rs2 & VMID_MASK
        return self.vmid & VMID_MASK

    def reaches(self, hart):
        """True when the fence applies to the given hart's L1s."""
        return self.bcast or self.hart == hart

    def vmid_matches(self, vmid):
        return self.all_vmid or self.target_vmid == (vmid & VMID_MASK)


@dataclass(frozen=True)
class CachedEntry:
    """A cached translation as a fence sees it.

    va and size give the page of the entry. vs_size is the size of the VS-stage leaf of a V=1
    entry (None when the VS stage is Bare), and asid the ASID of its stage-1 context.
    """

    virt: int
    va: int
    size: int
    asid: int = 0
    vmid: int = 0
    g: bool = False
    vs_size: int = None


def _page_contains(base_address, size_code, address):
    span = {0: 1 << 12, 1: 1 << 16, 2: 1 << 21, 3: 1 << 30, 4: 1 << 39}[size_code]
    return (base_address & ~(span - 1)) == (address & ~(span - 1))


def fence_removes(fence, entry, l1_hart=None):
    """Return True if the fence must remove a cached translation.

    l1_hart is the hart of the L1 that holds the entry, or None for a slice structure, which
    applies every fence. An entry that this function spares may still be removed by the design.
    """
    if fence.nop:
        return False
    if l1_hart is not None and not fence.reaches(l1_hart):
        return False
    if not fence.on_virt:
        if entry.virt:
            return False
        if fence.use_addr and not _page_contains(entry.va, entry.size, fence.address):
            return False
        if fence.use_asid and (entry.g or entry.asid != fence.asid):
            return False
        return True
    if not entry.virt or not fence.vmid_matches(entry.vmid):
        return False
    if fence.gstage:
        return True

    # A G-stage-only translation has no VS-stage PTE for a VS fence to order
    if entry.vs_size is None:
        return False
    if fence.use_addr and not _page_contains(entry.va, entry.vs_size, fence.address):
        return False
    if fence.use_asid and (entry.g or entry.asid != fence.asid):
        return False
    return True


def _leaf_in_page(use, address):
    return use.terminal and (use.input_address & ~(use.span - 1)) == (address & ~(use.span - 1))


def fence_covers_use(fence, hart, virt, context, use, global_mapping):
    """Return True if the fence orders this PTE read for a request of the given hart.

    HFENCE.GVMA without an address covers every V=1 translation of its VMIDs, so it orders the
    VS-stage reads as well as the G-stage ones. By address it orders only the G-stage leaves whose
    page holds the address, final or implicit. The VMA forms order only single-stage and VS-stage
    reads. A by-address form never orders a non-leaf read or a stage root.
    """
    if fence.nop or not fence.reaches(hart):
        return False
    if fence.gstage:
        if not virt or not fence.vmid_matches(context.vmid):
            return False
        if fence.use_addr:
            return use.stage == STAGE_G and _leaf_in_page(use, fence.address)
        return True
    if use.stage == STAGE_G or bool(fence.on_virt) != bool(virt):
        return False
    if virt and not fence.vmid_matches(context.vmid):
        return False
    if fence.use_asid:
        asid = context.vasid if virt else context.asid
        if global_mapping or asid != fence.asid:
            return False
    if fence.use_addr:
        return _leaf_in_page(use, fence.address)
    return True


class FenceHistory:
    """Every fence accepted in a test, with its acceptance and done cycles."""

    def __init__(self):
        self.fences = []
        self.resets = []
        self._done = []
        self._done_cycles = []
        self._reaching = {}
        self._open = {}

    def reset(self, cycle):
        """Record a reset: fences still open never complete, and every cache starts empty."""
        self.fences = [fence for fence in self.fences if fence.done_cycle is not None]
        self._open = {}
        self.resets.append(cycle)

    def last_reset(self, cycle):
        """Return the last reset at or before cycle, or BEFORE_TIME."""
        return max((reset for reset in self.resets if reset <= cycle), default=BEFORE_TIME)

    def accept(self, hart, type, rs1=0, rs2=0, rs1_x0=True, rs2_x0=True, virt=0, vmid=0,
               bcast=False, cycle=0):
        fence = Fence(hart, type, rs1, rs2, rs1_x0, rs2_x0, virt, vmid, bcast, cycle, None)
        self.fences.append(fence)
        self._open.setdefault(hart, deque()).append(fence)
        return fence

    def done(self, hart, cycle):
        """Record a done pulse of a hart: it completes that hart's oldest open fence."""
        if not self._open.get(hart):
            raise AssertionError(f"done pulse on hart {hart} at cycle {cycle} with no open fence")
        fence = self._open[hart].popleft()
        fence.done_cycle = cycle
        position = bisect_right(self._done_cycles, cycle)
        self._done_cycles.insert(position, cycle)
        self._done.insert(position, fence)
        for target, (accepts, fences) in self._reaching.items():
            if fence.reaches(target) and not fence.nop:
                position = bisect_right(accepts, fence.accept_cycle)
                accepts.insert(position, fence.accept_cycle)
                fences.insert(position, fence)
        return fence

    def open_fences(self):
        return [fence for queue in self._open.values() for fence in queue]

    def done_by(self, cycle):
        return self._done[:bisect_right(self._done_cycles, cycle)]

    def reaching(self, hart, cycle):
        """Return the fences that reach hart and were done by cycle, sorted by acceptance."""
        if hart not in self._reaching:
            fences = sorted((f for f in self._done if f.reaches(hart) and not f.nop), key=lambda f: f.accept_cycle)
            self._reaching[hart] = ([f.accept_cycle for f in fences], fences)
        fences = self._reaching[hart][1]
        if not self._done_cycles or self._done_cycles[-1] <= cycle:
            return fences
        return [fence for fence in fences if fence.done_cycle <= cycle]


class ContextHistory:
    """A hart's context over time. A write accepted in cycle c serves requests from c + 2."""

    def __init__(self, initial=None):
        self.changes = [(BEFORE_TIME, initial or Context())]
        self._starts = [BEFORE_TIME]

    def write(self, cycle, sel, data):
        context = self.changes[-1][1].with_csr(sel, data)
        self._append(cycle + 2, context)
        return context

    def set(self, cycle, context):
        """Replace the whole context, effective for requests accepted from cycle on."""
        while len(self.changes) > 1 and self._starts[-1] >= cycle:
            self.changes.pop()
            self._starts.pop()
        self._append(cycle, context)

    def _append(self, start, context):
        if start < self._starts[-1]:
            raise ValueError(f"context change at {start} is older than the last one")
        self.changes.append((start, context))
        self._starts.append(start)

    def at(self, cycle):
        return self.changes[max(bisect_right(self._starts, cycle) - 1, 0)][1]

    def held(self, context, first, last):
        """Return True if the hart held context at some cycle in [first, last]."""
        return context in self.between(first, last)

    def between(self, first, last):
        """Return every context in force at some cycle in [first, last], without repeats."""
        index = max(bisect_right(self._starts, first) - 1, 0)
        result = [self.changes[index][1]]
        for start, context in self.changes[index + 1:]:
            if start > last:
                break
            if context not in result:
                result.append(context)
        return result

    def spans(self, key, first, last):
        """Return {value: (start, end)} for every value that key gives a context in force in [first, last].

        Each span is the latest run of contexts with that value. end is the start of the next
        context, or None if the run lasts past last. A key of None is skipped.
        """
        index = max(bisect_right(self._starts, first) - 1, 0)
        result = {}
        previous = None
        for start, context in self.changes[index:]:
            if start > last:
                break
            value = key(context)
            if value == previous:
                continue
            if previous is not None:
                result[previous] = (result[previous][0], start)
            if value is not None:
                result[value] = (start, None)
            previous = value
        return result


# Stage roots

ATP_S1_FIELDS = (0xF << 60) | (ASID_MASK << 44) | PTE_PPN_MASK
ATP_G_FIELDS = (0xF << 60) | (VMID_MASK << 44) | (PTE_PPN_MASK & ~3)


def stage_root(context, stage, virt):
    """Return the atp value a walk of the stage starts from, without the bits the block ignores."""
    if stage == STAGE_G:
        return context.hgatp & ATP_G_FIELDS
    return (context.vsatp if virt else context.satp) & ATP_S1_FIELDS


def root_tag(context, stage, virt):
    """Return what a cached entry of the stage is tagged with: the modes, the ASID and the VMID."""
    if stage == STAGE_G:
        return context.hgatp >> 60, context.vmid
    if virt:
        return context.vsatp >> 60, context.vasid, context.hgatp >> 60, context.vmid
    return context.satp >> 60, context.asid


# Acceptance

class _Explorer:
    """Runs a walk once for every combination of choices its reads and denials allow."""

    def __init__(self, candidates):
        self.candidates = candidates

    def run(self, request, context, deny, limit=None, roots=None):
        walks = []
        pending = [[]]
        while pending and (limit is None or len(walks) < limit):
            prefix = pending.pop()
            taken = []

            def pick(count):
                position = len(taken)
                index = prefix[position] if position < len(prefix) else 0
                taken.append((index, count))
                return index

            def reader(pa, stage):
                versions = self.candidates(pa, stage)
                version = versions[pick(len(versions))]
                return version.value, version.start, version.end

            def choose(options):
                return options[pick(len(options))]

            walks.append(Translator(reader, deny, choose, roots).translate(request, context))
            for position in range(len(prefix), len(taken)):
                for alternative in range(1, taken[position][1]):
                    pending.append([index for index, _ in taken[:position]] + [alternative])
        return walks


class AcceptanceModel:
    """Decides which responses are acceptable, from the versioned memory, contexts and fences.

    A translation is accepted only if every PTE it used matches a version that was visible at
    some cycle between the acceptance of the last fence that covers that PTE, among those whose
    done came before the response, and the response. The
    context is any one the hart held between the request's acceptance and its response, because
    a retried request is answered under the context at the retry.

    A walk may also start at an older root of a stage that the hart held under the same modes,
    ASID and VMID, because the entries made under it are tagged alike. Such a root is judged
    like a non-leaf PTE whose version lasted as long as the hart held it, so a fence without an
    address that covers the stage rules it out.
    """

    def __init__(self, memory, contexts, fences, deny=None):
        self.memory = memory
        self.contexts = contexts
        self.fences = fences
        self.deny = deny

    def acceptable(self, hart, request, accept_cycle, response_cycle):
        """Return the set of acceptable Outcomes."""
        return {walk.outcome for walk in self.walks(hart, request, accept_cycle, response_cycle)}

    def walks(self, hart, request, accept_cycle, response_cycle):
        """Return every legal Walk (outcome, PTE uses, A/D updates) of the request."""
        history = self.contexts[hart] if isinstance(self.contexts, dict) else self.contexts
        fences = self.fences.reaching(hart, response_cycle)
        reset = self.fences.last_reset(response_cycle)
        current = history.between(accept_cycle, response_cycle)
        legal = []
        tried = set()
        for context in current:
            floor = self._floors(fences, request.virt, context, reset)
            old_roots, own_roots = self._roots(history, current, context, hart, request, fences, reset, response_cycle)
            roots = {stage: own_roots[stage] + list(old_roots[stage]) for stage in own_roots}

            def candidates(pa, stage, floor=floor):
                return self.memory.versions_between(pa, floor[stage], response_cycle)

            # Add the PBMTE values that entries made since the last full flush may still carry
            first = min(floor.values()) if request.virt else floor[STAGE_S1]
            variants = [context] + [
                replace(context, menvcfg=(context.menvcfg & ~ENVCFG_PBMTE) | (old.menvcfg & ENVCFG_PBMTE),
                        henvcfg=(context.henvcfg & ~ENVCFG_PBMTE) | (old.henvcfg & ENVCFG_PBMTE))
                for old in history.between(max(first, BEFORE_TIME + 1), response_cycle)]
            for variant in variants:
                if variant in tried:
                    continue
                tried.add(variant)
                for walk in _Explorer(candidates).run(request, variant, self.deny, roots=roots):
                    older = [old_roots[stage][root] for stage, root in walk.roots if root in old_roots[stage]]
                    if self._legal(walk, fences, hart, request, variant, response_cycle, reset, older):
                        legal.append(walk)

        # Add global mappings made under another ASID of the same modes and VMID
        for donor in history.between(reset, response_cycle):
            if donor in tried or not any(self._same_space(donor, context, request.virt) for context in current):
                continue
            tried.add(donor)
            floor = self._floors(fences, request.virt, donor, reset)

            def candidates(pa, stage, floor=floor):
                return self.memory.versions_between(pa, floor[stage], response_cycle)

            for walk in _Explorer(candidates).run(request, donor, self.deny):
                if not walk.global_mapping or walk.outcome.fault:
                    continue
                if not self._legal(walk, fences, hart, request, donor, response_cycle, reset):
                    continue

                # The entry must have been made while the donor was in force after the last covering fence
                start = next((fence.accept_cycle for fence in reversed(fences) for use in walk.uses
                              if fence_covers_use(fence, hart, request.virt, donor, use, True)), reset)
                start = max(start, reset)
                if history.held(donor, start, response_cycle):
                    legal.append(walk)
        return legal

    def _roots(self, history, current, context, hart, request, fences, reset, response_cycle):
        """Return per stage the older roots as {root: pseudo PTE use} and the request's own roots as a list.

        Both hold only roots that the hart held under the tag of context since the last reset. A
        root is the request's own if the hart held it between the request's acceptance and its
        response, because a retry may have used it, and older otherwise. An older root that a
        fence has ruled out whatever the walk finds is left out.
        """
        virt = bool(request.virt) and request.priv != PRIV_M
        accepts = [fence.accept_cycle for fence in fences]
        older = {}
        own = {}
        for stage in (STAGE_S1, STAGE_G) if virt else (STAGE_S1,):
            tag = root_tag(context, stage, virt)
            older[stage] = {}
            own[stage] = []
            if tag[0] == 0:
                continue

            def key(other, stage=stage, tag=tag):
                return stage_root(other, stage, virt) if root_tag(other, stage, virt) == tag else None

            own[stage] = [root for root in dict.fromkeys(key(held) for held in current) if root is not None]
            for root, (start, end) in history.spans(key, reset, response_cycle).items():
                if root in own[stage]:
                    continue
                use = PteUse(stage, -1, (root & PTE_PPN_MASK) << 12, root, start, end, 0, False, 0)
                if not self._stale(use, fences, accepts, hart, request, context, True, reset):
                    older[stage][root] = use
        return older, own

    @staticmethod
    def _same_space(donor, context, virt):
        """True when a global entry made under donor can serve a request under context."""
        if virt:
            return (donor.vsatp >> 60 == context.vsatp >> 60 and donor.hgatp >> 60 == context.hgatp >> 60
                    and donor.vmid == context.vmid)
        return donor.satp >> 60 == context.satp >> 60

    def check(self, hart, request, accept_cycle, response_cycle, observed):
        """Return (accepted, acceptable outcomes) for an observed Outcome."""
        outcomes = self.acceptable(hart, request, accept_cycle, response_cycle)
        return observed in outcomes, outcomes

    def explain(self, hart, request, accept_cycle, response_cycle, observed):
        """Return lines that say which stale PTE versions an unacceptable outcome needs.

        Every walk under any context the hart held that gives the observed outcome from versions
        visible up to the response is listed, with each PTE version that a fence ruled out, and
        with each root that the hart had left before the request and that a fence ruled out.
        """
        history = self.contexts[hart] if isinstance(self.contexts, dict) else self.contexts
        fences = self.fences.reaching(hart, response_cycle)
        reset = self.fences.last_reset(response_cycle)
        current = history.between(accept_cycle, response_cycle)
        virt = bool(request.virt) and request.priv != PRIV_M
        lines = []
        for context in history.between(BEFORE_TIME + 1, response_cycle):
            def candidates(pa, stage):
                return self.memory.versions_between(pa, BEFORE_TIME, response_cycle)

            for walk in _Explorer(candidates).run(request, context, self.deny, limit=EXPLAIN_LIMIT):
                if walk.outcome != observed:
                    continue
                lines.append(f"walk under satp={context.satp:#x} vsatp={context.vsatp:#x} hgatp={context.hgatp:#x}")
                uses = list(walk.uses)

                # Judge the roots the hart had left like non-leaf PTEs
                for stage, root in dict.fromkeys(walk.roots):
                    tag = root_tag(context, stage, virt)

                    def key(other, stage=stage, tag=tag):
                        return stage_root(other, stage, virt) if root_tag(other, stage, virt) == tag else None

                    if root not in {key(held) for held in current}:
                        start, end = history.spans(key, BEFORE_TIME, response_cycle)[root]
                        uses.append(PteUse(stage, -1, (root & PTE_PPN_MASK) << 12, root, start, end, 0, False, 0))
                for use in uses:
                    covering = [fence for fence in fences
                                if use.version_end is not None and fence.accept_cycle >= use.version_end
                                and fence_covers_use(fence, hart, request.virt, context, use, walk.global_mapping)]
                    stale = use.version_end is not None and (covering or use.version_end <= reset)
                    text = (f"  {use.stage} level {use.level} pte {use.address:#x} = {use.value:#x} "
                            f"visible {use.version_start}..{use.version_end}")
                    if use.level < 0:
                        text = f"  {use.stage} root {use.value:#x} held {use.version_start}..{use.version_end}"
                    if covering:
                        fence = covering[-1]
                        text += (f", ruled out by fence type {fence.type} of hart {fence.hart} accepted "
                                 f"{fence.accept_cycle} done {fence.done_cycle}")
                    elif stale:
                        text += f", ruled out by the reset at {reset}"
                    lines.append(text)
        if not lines:
            lines.append("no walk over any version of any context gives this outcome")
        return lines

    @staticmethod
    def _floors(fences, virt, context, reset=BEFORE_TIME):
        """Return per stage the latest acceptance of a fence that covers every PTE of that stage."""
        floor = {STAGE_S1: reset, STAGE_G: reset}
        wanted = {STAGE_S1, STAGE_G} if virt else {STAGE_S1}
        for fence in reversed(fences):
            if not wanted or fence.accept_cycle <= reset:
                break
            if fence.use_addr or fence.use_asid:
                continue
            if fence.gstage:
                stages = wanted if virt and fence.vmid_matches(context.vmid) else set()
            elif bool(fence.on_virt) == bool(virt) and (not virt or fence.vmid_matches(context.vmid)):
                stages = wanted & {STAGE_S1}
            else:
                stages = set()
            for stage in stages:
                floor[stage] = fence.accept_cycle
            wanted = wanted - stages
        return floor

    def _updates_landed(self, walk, response_cycle):
        """Check that every A/D update of the walk landed on the version it read, before the response.

        An AtomicCompare that lands ends the version it compared with, and the next version
        holds the swap value. A walk whose update never landed did not give this response.
        """
        for address, old, new in walk.updates:
            use = next((use for use in reversed(walk.uses) if use.address == address and use.value == old), None)
            if use is None:
                continue
            if use.version_end is None or use.version_end > response_cycle:
                return False
            if self.memory.read(address, use.version_end) != new:
                return False
        return True

    def _legal(self, walk, fences, hart, request, context, response_cycle, reset=BEFORE_TIME, older=()):
        """Check every PTE use and older root against the fences, which are sorted by acceptance, and every update."""
        if not self._updates_landed(walk, response_cycle):
            return False
        accepts = [fence.accept_cycle for fence in fences]
        for use in list(walk.uses) + list(older):
            if use.version_start > response_cycle:
                return False
            if self._stale(use, fences, accepts, hart, request, context, walk.global_mapping, reset):
                return False
        return True

    @staticmethod
    def _stale(use, fences, accepts, hart, request, context, global_mapping, reset):
        """Return True if a reset, or a covering fence accepted at or after the version was replaced, rules it out."""
        if use.version_end is None:
            return False
        if use.version_end <= reset:
            return True
        return any(fence_covers_use(fence, hart, request.virt, context, use, global_mapping)
                   for fence in fences[bisect_left(accepts, use.version_end):])


def acceptable_outcomes(request, hart, accept_cycle, response_cycle, contexts, memory, fences, deny=None):
    """Return the set of Outcomes a response to request may carry."""
    return AcceptanceModel(memory, contexts, fences, deny).acceptable(hart, request, accept_cycle, response_cycle)
