"""Reference model of one L1 TLB and of the slice behind it"""

import re
from dataclasses import dataclass, field, replace
from pathlib import Path

from bsw_defines import active_text

INCLUDE = Path(__file__).resolve().parents[3] / "rtl" / "include" / "bsw_defs.vh"


def load_defs(path=INCLUDE):
    """Return the localparams of the shared definitions file as integers."""
    defs = {}
    pattern = re.compile(r"localparam(?:\s*\[[^\]]*\])?\s+(\w+)\s*=\s*([^;]+);")
    for name, expr in pattern.findall(active_text(path)):
        expr = re.sub(r"\d+'([dhb])([0-9a-fA-F_]+)",
                      lambda m: str(int(m.group(2).replace("_", ""), {"d": 10, "h": 16, "b": 2}[m.group(1)])),
                      expr)
        defs[name] = eval(expr, {}, dict(defs))  # noqa: S307 - numeric localparams only
    return defs


D = load_defs()
SEQ_MASK = (1 << D["BSW_SEQ_W"]) - 1

U, S, M = 0, 1, 3
READ, WRITE, EXEC = 0, 1, 2
BARE, SV39, SV48 = 0, 1, 2
ATP_CODE = {BARE: 0, SV39: 8, SV48: 9}
SIZE_CODE = {"4K": 0, "64K": 1, "2M": 2, "1G": 3, "512G": 4}
SIZE_PAGES = {"4K": 1, "64K": 16, "2M": 512, "1G": 1 << 18, "512G": 1 << 27}
SIZE_ORDER = ["4K", "64K", "2M", "1G", "512G"]
CAUSE_PAGE = {READ: 13, WRITE: 15, EXEC: 12}
CAUSE_GUEST = {READ: 21, WRITE: 23, EXEC: 20}
CAUSE_ACCESS = {READ: 5, WRITE: 7, EXEC: 1}
VPN_MASK = (1 << 38) - 1


def smaller(a, b):
    return a if SIZE_ORDER.index(a) <= SIZE_ORDER.index(b) else b


def pack(fields, prefix, values, width_name):
    """Pack a message from a dict of field name to value using the *_LSB and *_BIT names."""
    word = 0
    for name, value in values.items():
        if f"{prefix}_{name}_BIT" in fields:
            word |= (value & 1) << fields[f"{prefix}_{name}_BIT"]
        else:
            word |= value << fields[f"{prefix}_{name}_LSB"]
    assert word >> fields[width_name] == 0, f"{prefix} message overflows"
    return word


def field_of(word, name, width):
    if name.endswith("_BIT"):
        return (word >> D[name]) & 1
    return (word >> D[name]) & ((1 << width) - 1)


@dataclass(frozen=True)
class Leaf:
    """A leaf translation: page number at the page size and its PTE bits."""
    ppn: int
    size: str
    r: int = 1
    w: int = 1
    x: int = 0
    u: int = 1
    g: int = 0
    a: int = 1
    d: int = 1
    pbmt: int = 0


@dataclass(frozen=True)
class Context:
    """The hart's translation CSRs as the L1 shadows them."""
    satp: tuple = (BARE, 0, 0)
    vsatp: tuple = (BARE, 0, 0)
    hgatp: tuple = (BARE, 0, 0)
    menv: tuple = (0, 0)
    henv: tuple = (0, 0)

    def write(self, sel, data):
        mode = {8: SV39, 9: SV48}.get((data >> 60) & 0xF, BARE)
        if sel == 0:
            return replace(self, satp=(mode, (data >> 44) & 0xFFFF, data & ((1 << 44) - 1)))
        if sel == 1:
            return replace(self, vsatp=(mode, (data >> 44) & 0xFFFF, data & ((1 << 44) - 1)))
        if sel == 2:
            return replace(self, hgatp=(mode, (data >> 44) & 0x3FFF, data & ((1 << 44) - 4)))
        bits = ((data >> 61) & 1, (data >> 62) & 1)
        return replace(self, menv=bits) if sel == 3 else replace(self, henv=bits)

    def stages(self, virt):
        """Return (s1 mode, s1 root, asid, s2 mode, s2 root, vmid, s1 adue, s1 pbmte, s2 adue, s2 pbmte)."""
        if not virt:
            return (self.satp[0], self.satp[2], self.satp[1], BARE, 0, 0, self.menv[0], self.menv[1], 0, 0)
        return (self.vsatp[0], self.vsatp[2], self.vsatp[1], self.hgatp[0], self.hgatp[2], self.hgatp[1],
                self.henv[0] & self.menv[0], self.henv[1] & self.menv[1], self.menv[0], self.menv[1])


@dataclass
class Request:
    rid: int
    va: int
    priv: int
    acc: int
    virt: int
    sum: int = 0
    mxr: int = 0
    vsum: int = 0
    vmxr: int = 0
    hlvx: int = 0
    accept: int = 0
    context: Context = field(default_factory=Context)


@dataclass(frozen=True)
class Outcome:
    pa: int = 0
    pbmt: int = 0
    fault: int = 0
    cause: int = 0
    gpa: int = 0

    def __str__(self):
        if self.fault:
            return f"fault {self.cause} gpa 0x{self.gpa:x}"
        return f"pa 0x{self.pa:x} pbmt {self.pbmt}"


def stage1_permits(leaf, req):
    """VS-stage or single-stage permission check of the privileged specification."""
    sum_bit = req.vsum if req.virt else req.sum
    mxr = req.mxr or (req.virt and req.vmxr)
    if req.priv == U:
        if not leaf.u:
            return False
    elif leaf.u and (req.acc == EXEC or not sum_bit):
        return False
    if req.acc == EXEC:
        return bool(leaf.x)
    if req.acc == WRITE:
        return bool(leaf.w)
    return bool(leaf.x) if req.hlvx else bool(leaf.r or (mxr and leaf.x))


def gstage_permits(leaf, req):
    """G-stage check: every access is a user access, and only mstatus.MXR applies."""
    if not leaf.u:
        return False
    if req.acc == EXEC:
        return bool(leaf.x)
    if req.acc == WRITE:
        return bool(leaf.w)
    return bool(leaf.x) if req.hlvx else bool(leaf.r or (req.mxr and leaf.x))


def needs_ad(leaf, acc):
    return (not leaf.a) or (acc == WRITE and not leaf.d)


def sign_ok(va, mode):
    top = 38 if mode == SV39 else 47
    high = va >> top
    return high == 0 or high == (1 << (64 - top)) - 1


def address_check(req, ctx):
    """Return the outcome decided without a walk, or None when a translation is needed."""
    if req.priv == M or (not req.virt and ctx.satp[0] == BARE) or \
            (req.virt and ctx.vsatp[0] == BARE and ctx.hgatp[0] == BARE):
        if req.va >> 56:
            return Outcome(fault=1, cause=CAUSE_ACCESS[req.acc])
        return Outcome(pa=req.va & ((1 << 56) - 1))
    s1_mode = ctx.vsatp[0] if req.virt else ctx.satp[0]
    if s1_mode != BARE:
        if not sign_ok(req.va, s1_mode):
            return Outcome(fault=1, cause=CAUSE_PAGE[req.acc])
        return None
    limit = 41 if ctx.hgatp[0] == SV39 else 50
    if req.va >> limit:
        return Outcome(fault=1, cause=CAUSE_GUEST[req.acc], gpa=req.va & ((1 << 50) - 1))
    return None


class VersionedTable:
    """One page table as a set of leaves, each with its history of versions."""

    def __init__(self):
        self.keys = {}

    def add(self, base_vpn, leaf, cycle=0):
        self.keys[(base_vpn, leaf.size)] = [(cycle, leaf)]

    def update(self, key, leaf, cycle):
        self.keys[key].append((cycle, leaf))

    def find_key(self, vpn):
        for size in SIZE_ORDER:
            key = (vpn & ~(SIZE_PAGES[size] - 1) & VPN_MASK, size)
            if key in self.keys:
                return key
        return None

    def current(self, vpn):
        key = self.find_key(vpn)
        if key is None:
            return None, None
        return key, self.keys[key][-1][1]

    def versions(self, key, start, end):
        """Return the leaves of key that were current at some time in [start, end]."""
        history = self.keys[key]
        found = []
        for index, (begin, leaf) in enumerate(history):
            finish = history[index + 1][0] if index + 1 < len(history) else None
            if begin <= end and (finish is None or finish > start):
                found.append(leaf)
        return found


@dataclass
class Space:
    """A translation context as the slice sees it, with the tables it walks."""
    s1: VersionedTable = None
    s2: VersionedTable = None


def fill_kind_fault(cause, gpa=0):
    return {"KIND": D["BSW_FILL_FAULT"], "CAUSE": cause, "GPA": gpa}


CURRENT = object()


def first_stage_gpa(req, s1_leaf):
    """Guest physical page of a request after its first stage (the VA page when it is Bare)."""
    vpn = (req.va >> 12) & VPN_MASK
    if s1_leaf is None:
        return vpn
    pages = SIZE_PAGES[s1_leaf.size]
    return (s1_leaf.ppn & ~(pages - 1)) | (vpn & (pages - 1))


def walk(req_bits, s1_leaf, s2_table, stage, s2_leaf=CURRENT):
    """Combine a VS or single-stage leaf with the G-stage table; return fill fields.

    req_bits holds vpn, va offset, acc, priv, virt, sum, mxr, vsum, vmxr, hlvx and the stage tuple of
    the miss. s1_leaf is None when the first stage is Bare and the VA is the GPA.
    """
    req = req_bits["req"]
    s1_mode, _, _, s2_mode, _, _, s1_adue, _, s2_adue, _ = stage
    va = req.va
    a1 = d1 = 1
    if s1_mode != BARE:
        if s1_leaf is None:
            return fill_kind_fault(CAUSE_PAGE[req.acc])
        if not stage1_permits(s1_leaf, req):
            return fill_kind_fault(CAUSE_PAGE[req.acc])
        if needs_ad(s1_leaf, req.acc) and not s1_adue:
            return fill_kind_fault(CAUSE_PAGE[req.acc])
        pages = SIZE_PAGES[s1_leaf.size]
        gpa = ((s1_leaf.ppn & ~(pages - 1)) | ((va >> 12) & (pages - 1))) << 12 | (va & 0xFFF)
        size = s1_leaf.size
        a1 = 1
        d1 = 1 if (s1_leaf.d or req.acc == WRITE) else 0
    else:
        gpa = va & ((1 << 50) - 1)
        size = "512G"
    if s2_mode == BARE:
        pa_page = gpa >> 12
        leaf2 = None
    else:
        leaf2 = s2_table.current(gpa >> 12)[1] if s2_leaf is CURRENT else s2_leaf
        if leaf2 is None or not gstage_permits(leaf2, req) or (needs_ad(leaf2, req.acc) and not s2_adue):
            return fill_kind_fault(CAUSE_GUEST[req.acc], gpa & ((1 << 50) - 1))
        pages2 = SIZE_PAGES[leaf2.size]
        pa_page = (leaf2.ppn & ~(pages2 - 1)) | ((gpa >> 12) & (pages2 - 1))
        size = smaller(size, leaf2.size)
    fill = {"KIND": D["BSW_FILL_ENTRY"], "SIZE": SIZE_CODE[size],
            "VS_SIZE": SIZE_CODE[s1_leaf.size] if s1_leaf else SIZE_CODE[size], "PPN": pa_page,
            "PBMT": s1_leaf.pbmt if s1_leaf else 0}
    if s1_leaf:
        fill.update({"S1_R": s1_leaf.r, "S1_W": s1_leaf.w, "S1_X": s1_leaf.x, "S1_U": s1_leaf.u,
                     "S1_G": s1_leaf.g, "S1_A": a1, "S1_D": d1})
    if leaf2:
        fill.update({"S2_R": leaf2.r, "S2_W": leaf2.w, "S2_X": leaf2.x,
                     "S2_D": 1 if (leaf2.d or req.acc == WRITE) else 0})
    return fill


def expected(req, ctx, s1_leaf, s2_table, s2_leaf=CURRENT):
    """Outcome of a request under one context and one choice of first-stage leaf."""
    early = address_check(req, ctx)
    if early is not None:
        return early
    stage = ctx.stages(req.virt)
    fill = walk({"req": req}, s1_leaf, s2_table, stage, s2_leaf)
    if fill["KIND"] != D["BSW_FILL_ENTRY"]:
        return Outcome(fault=1, cause=fill["CAUSE"], gpa=fill.get("GPA", 0))
    pages = SIZE_PAGES[SIZE_ORDER[fill["SIZE"]]]
    vpn = (req.va >> 12) & VPN_MASK
    pa = (((fill["PPN"] & ~(pages - 1)) | (vpn & (pages - 1))) << 12) | (req.va & 0xFFF)
    return Outcome(pa=pa & ((1 << 56) - 1), pbmt=fill["PBMT"])


# Fences


@dataclass
class Fence:
    seq: int
    hart: int
    bcast: int = 0
    nop: int = 0
    virt: int = 0
    gstage: int = 0
    use_addr: int = 0
    vpn: int = 0
    use_asid: int = 0
    asid: int = 0
    all_vmid: int = 0
    vmid: int = 0
    sent: int = 0
    acked: int = None
    applied: int = None

    def message(self):
        return pack(D, "BSW_FMSG", {"SEQ": self.seq & SEQ_MASK, "TYPE": 0, "HART": self.hart, "BCAST": self.bcast,
                                    "NOP": self.nop, "VIRT": self.virt, "GSTAGE": self.gstage,
                                    "USE_ADDR": self.use_addr, "VPN": self.vpn, "USE_ASID": self.use_asid,
                                    "ASID": self.asid, "ALL_VMID": self.all_vmid, "VMID": self.vmid},
                    "BSW_FMSG_W")

    def in_scope(self, hart):
        return not self.nop and (self.bcast or self.hart == hart)

    def covers(self, virt, vmid, asid, g, vpn, size, vs_size=None):
        """Whether this fence covers a translation of that context, address and leaf size."""
        if self.nop or self.virt != virt:
            return False
        if self.virt and self.gstage:
            return bool(self.all_vmid or self.vmid == vmid)
        if self.virt and self.vmid != vmid:
            return False
        if self.use_asid and (g or self.asid != asid):
            return False
        if self.use_addr:
            span = size
            if virt and vs_size and SIZE_ORDER.index(vs_size) > SIZE_ORDER.index(size):
                span = vs_size
            pages = SIZE_PAGES[span]
            return (self.vpn & ~(pages - 1)) == (vpn & ~(pages - 1))
        return True

    @property
    def done(self):
        if self.acked is None or self.applied is None:
            return None
        return max(self.acked, self.applied)


# Fill judgement at the L1

# The L1 keeps the filters of its last eight fences and drops a fill stamped further behind its count
L1_FENCE_HISTORY = 8

# Resends of one miss slot that close the starvation guard
RETRY_LIMIT = 4


def fences_behind(count, seq):
    """Fences from seq up to count, counted modulo the sequence-number width."""
    return (count - seq) & SEQ_MASK


def fill_dropped(fill_seq, count, fences, hart, describe):
    """Whether an L1 at applied count drops an entry or fault fill stamped fill_seq and sends its miss again.

    A fill stamped at or ahead of the count is judged by nothing here. One more than eight fences behind is
    dropped whatever those fences are, and one within eight is dropped when a fence of the L1's scope applied
    after its stamp covers it. describe holds the covers() arguments of the fill.
    """
    behind = fences_behind(count, fill_seq)
    if behind == 0 or behind > SEQ_MASK >> 1:
        return False
    if behind > L1_FENCE_HISTORY:
        return True
    return any(fence.in_scope(hart) and 0 < fences_behind(fence.seq, fill_seq) <= behind and fence.covers(*describe)
               for fence in fences)
