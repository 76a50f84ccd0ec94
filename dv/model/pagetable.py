"""Page-table image builder"""

from dataclasses import dataclass, field

from .memory import BEFORE_TIME

# PTE fields
PTE_V = 1 << 0
PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_X = 1 << 3
PTE_U = 1 << 4
PTE_G = 1 << 5
PTE_A = 1 << 6
PTE_D = 1 << 7
PTE_PPN_SHIFT = 10
PTE_PPN_MASK = (1 << 44) - 1
PTE_RESERVED_MASK = ((1 << 7) - 1) << 54
PTE_PBMT_SHIFT = 61
PTE_N = 1 << 63

# Page sizes, encoded as in the shared definitions
SIZE_4K = 0
SIZE_64K = 1
SIZE_2M = 2
SIZE_1G = 3
SIZE_512G = 4
SIZE_BYTES = {SIZE_4K: 1 << 12, SIZE_64K: 1 << 16, SIZE_2M: 1 << 21, SIZE_1G: 1 << 30, SIZE_512G: 1 << 39}
SIZE_LEVEL = {SIZE_4K: 0, SIZE_64K: 0, SIZE_2M: 1, SIZE_1G: 2, SIZE_512G: 3}
LEVEL_SIZE = {0: SIZE_4K, 1: SIZE_2M, 2: SIZE_1G, 3: SIZE_512G}

# Stage modes, encoded as in the shared definitions
MODE_BARE = 0
MODE_SV39 = 1
MODE_SV48 = 2
MODE_LEVELS = {MODE_SV39: 3, MODE_SV48: 4}
ATP_MODE = {MODE_BARE: 0, MODE_SV39: 8, MODE_SV48: 9}

# Page-based memory types
PBMT_PMA = 0
PBMT_NC = 1
PBMT_IO = 2
PBMT_RESERVED = 3

# Deliberately faulty PTEs
FAULT_INVALID = "invalid"
FAULT_RESERVED_BITS = "reserved_bits"
FAULT_W_WITHOUT_R = "w_without_r"
FAULT_WX_WITHOUT_R = "wx_without_r"
FAULT_NAPOT_ENCODING = "napot_encoding"
FAULT_NAPOT_SUPERPAGE = "napot_superpage"
FAULT_MISALIGNED = "misaligned_superpage"
FAULT_NONLEAF_A = "nonleaf_a"
FAULT_NONLEAF_D = "nonleaf_d"
FAULT_NONLEAF_U = "nonleaf_u"
FAULT_NONLEAF_N = "nonleaf_n"
FAULT_NONLEAF_PBMT = "nonleaf_pbmt"
FAULT_POINTER_AT_LEAF_LEVEL = "pointer_at_leaf_level"
FAULT_PBMT_RESERVED = "pbmt_reserved"
FAULT_PBMT_DISABLED = "pbmt_disabled"
FAULT_A_CLEAR = "a_clear"
FAULT_D_CLEAR = "d_clear"
FAULT_KINDS = (
    FAULT_INVALID, FAULT_RESERVED_BITS, FAULT_W_WITHOUT_R, FAULT_WX_WITHOUT_R,
    FAULT_NAPOT_ENCODING, FAULT_NAPOT_SUPERPAGE, FAULT_MISALIGNED,
    FAULT_NONLEAF_A, FAULT_NONLEAF_D, FAULT_NONLEAF_U, FAULT_NONLEAF_N, FAULT_NONLEAF_PBMT,
    FAULT_POINTER_AT_LEAF_LEVEL, FAULT_PBMT_RESERVED, FAULT_PBMT_DISABLED,
    FAULT_A_CLEAR, FAULT_D_CLEAR,
)


def make_pte(ppn, r=0, w=0, x=0, u=0, g=0, a=1, d=1, v=1, n=0, pbmt=0, reserved=0, rsw=0):
    """Return a PTE value built from its fields."""
    value = (ppn & PTE_PPN_MASK) << PTE_PPN_SHIFT
    value |= (v and PTE_V) | (r and PTE_R) | (w and PTE_W) | (x and PTE_X)
    value |= (u and PTE_U) | (g and PTE_G) | (a and PTE_A) | (d and PTE_D)
    value |= (rsw & 3) << 8
    value |= (reserved & 0x7F) << 54
    value |= (pbmt & 3) << PTE_PBMT_SHIFT
    value |= PTE_N if n else 0
    return value


def pte_ppn(pte):
    return (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK


def pte_pbmt(pte):
    return (pte >> PTE_PBMT_SHIFT) & 3


def make_atp(mode, root_ppn, asid_or_vmid=0, gstage=False):
    """Return a satp, vsatp or hgatp value (VMID for hgatp, ASID otherwise)."""
    if mode == MODE_BARE:
        return 0
    tag_width = 14 if gstage else 16
    return (ATP_MODE[mode] << 60) | ((asid_or_vmid & ((1 << tag_width) - 1)) << 44) | (root_ppn & PTE_PPN_MASK)


def make_envcfg(adue=0, pbmte=0):
    return (int(bool(adue)) << 61) | (int(bool(pbmte)) << 62)


class PageAllocator:
    """Hands out physical (or guest-physical) pages from a window, never twice."""

    def __init__(self, first_ppn, last_ppn):
        self.first_ppn = first_ppn
        self.last_ppn = last_ppn
        self._next = first_ppn
        self._taken = []

    def alloc(self, count=1, align=1):
        """Return the first page number of count free pages aligned to align pages."""
        ppn = -(-self._next // align) * align
        while self._overlaps(ppn, count):
            ppn += align
        if ppn + count - 1 > self.last_ppn:
            raise MemoryError("page allocator window exhausted")
        self._taken.append((ppn, count))
        self._next = ppn + count
        return ppn

    def reserve(self, ppn, count=1):
        """Mark pages as taken, for data pages placed by hand."""
        if self._overlaps(ppn, count):
            raise ValueError(f"pages {ppn:#x}+{count} already taken")
        self._taken.append((ppn, count))

    def _overlaps(self, ppn, count):
        return any(ppn < start + length and start < ppn + count for start, length in self._taken)


class PhysicalSpace:
    """Table storage in physical memory (single stage or G-stage tables)."""

    def __init__(self, memory, allocator):
        self.memory = memory
        self.allocator = allocator

    def alloc_table(self, pages=1):
        ppn = self.allocator.alloc(pages, pages)
        for index in range(pages):
            self.memory.add_table_page(ppn + index)
        return ppn

    def write(self, address, value, cycle):
        self.memory.write(address, value, cycle)

    def read(self, address, cycle=None):
        return self.memory.read(address, cycle)

    def physical(self, address):
        return address


class GuestSpace:
    """Table storage in guest-physical memory, reached through a G-stage table.

    Every VS-stage table page gets its own host page, mapped by the G-stage table with
    R, W, U, A and D set.
    """

    def __init__(self, memory, gstage_table, guest_allocator, host_allocator, cycle=BEFORE_TIME):
        self.memory = memory
        self.gstage = gstage_table
        self.guest_allocator = guest_allocator
        self.host_allocator = host_allocator
        self.cycle = cycle

    def alloc_table(self, pages=1):
        gppn = self.guest_allocator.alloc(pages, pages)
        for index in range(pages):
            hppn = self.host_allocator.alloc()
            self.memory.add_table_page(hppn)
            self.gstage.map((gppn + index) << 12, hppn << 12, SIZE_4K, r=1, w=1, u=1, cycle=self.cycle)
        return gppn

    def physical(self, address):
        pa = self.gstage.lookup(address)
        if pa is None:
            raise KeyError(f"guest-physical address {address:#x} is not mapped by the G-stage table")
        return pa

    def write(self, address, value, cycle):
        self.memory.write(self.physical(address), value, cycle)

    def read(self, address, cycle=None):
        return self.memory.read(self.physical(address), cycle)


@dataclass
class Mapping:
    """One leaf written by the builder, as software intended it."""

    va: int
    pa: int
    size: int
    level: int
    pte: int
    pte_addresses: list
    fault: str = None
    flags: dict = field(default_factory=dict)

    def contains(self, address):
        base = self.va & ~(SIZE_BYTES[self.size] - 1)
        return base <= address < base + SIZE_BYTES[self.size]

    def translate(self, address):
        span = SIZE_BYTES[self.size]
        return (self.pa & ~(span - 1)) | (address & (span - 1))


class PageTable:
    """One translation stage: Sv39 or Sv48, or Sv39x4 or Sv48x4 when gstage is set."""

    def __init__(self, space, mode, gstage=False, cycle=BEFORE_TIME):
        self.space = space
        self.mode = mode
        self.gstage = gstage
        self.levels = MODE_LEVELS[mode]
        self.cycle = cycle
        self.root_pages = 4 if gstage else 1
        self.root_ppn = space.alloc_table(self.root_pages)
        self.mappings = []
        self._tables = {(self.levels - 1, 0): self.root_ppn}
        self._leaves = set()

    # Geometry

    @property
    def input_bits(self):
        return 12 + 9 * self.levels + (2 if self.gstage else 0)

    def index(self, address, level):
        bits = 11 if (self.gstage and level == self.levels - 1) else 9
        return (address >> (12 + 9 * level)) & ((1 << bits) - 1)

    def atp(self, tag=0):
        return make_atp(self.mode, self.root_ppn, tag, self.gstage)

    def _prefix(self, address, level):
        return (address & ((1 << self.input_bits) - 1)) >> (12 + 9 * (level + 1)) if level < self.levels - 1 else 0

    # Table structure

    def table_ppn(self, address, level, create=True, pointer_flags=None):
        """Return the page of the table at level that the walk for address reads."""
        key = (level, self._prefix(address, level))
        if key in self._tables:
            return self._tables[key]
        if not create:
            return None
        for upper in range(level + 1, self.levels):
            if (upper, self._page(address, upper)) in self._leaves:
                raise ValueError(f"{address:#x} lies in a leaf already mapped at level {upper}")
        parent = self.table_ppn(address, level + 1, True, pointer_flags)
        ppn = self.space.alloc_table()
        self._tables[key] = ppn
        flags = dict(pointer_flags or {})
        pointer = make_pte(ppn, a=flags.pop("a", 0), d=flags.pop("d", 0), **flags)
        self.space.write(self.pte_address_in(parent, address, level + 1), pointer, self.cycle)
        return ppn

    def new_table(self, address, level, cycle=None):
        """Point the walk for address at a new empty table at level, and return the table's page."""
        cycle = self.cycle if cycle is None else cycle
        parent = self.table_ppn(address, level + 1)
        ppn = self.space.alloc_table()
        self._tables[(level, self._prefix(address, level))] = ppn
        self.space.write(self.pte_address_in(parent, address, level + 1), make_pte(ppn, a=0, d=0), cycle)
        return ppn

    def _page(self, address, level):
        return (address & ((1 << self.input_bits) - 1)) >> (12 + 9 * level)

    def _claim_leaf(self, address, level):
        """Record a leaf so that no table is later built beneath it, nor a leaf over a table."""
        if level > 0 and (level - 1, self._prefix(address, level - 1)) in self._tables:
            raise ValueError(f"{address:#x} already has a table below level {level}")
        self._leaves.add((level, self._page(address, level)))

    def pte_address_in(self, table_ppn, address, level):
        return (table_ppn << 12) + 8 * self.index(address, level)

    def pte_address(self, address, level):
        """Return the address (in this table's space) of the PTE at level for address."""
        return self.pte_address_in(self.table_ppn(address, level), address, level)

    def write_pte(self, address, level, value, cycle=None):
        """Write a raw PTE at level for address, building pointers above it as needed."""
        cycle = self.cycle if cycle is None else cycle
        pte_address = self.pte_address(address, level)
        self.space.write(pte_address, value, cycle)
        return pte_address

    def read_pte(self, address, level, cycle=None):
        return self.space.read(self.pte_address(address, level), cycle)

    # Leaves

    def map(self, va, pa, size=SIZE_4K, r=1, w=0, x=0, u=0, g=0, a=1, d=1, pbmt=PBMT_PMA,
            rsw=0, cycle=None):
        """Map the page of size that holds va to the page that holds pa, and return the mapping."""
        cycle = self.cycle if cycle is None else cycle
        span = SIZE_BYTES[size]
        level = SIZE_LEVEL[size]
        ppn = (pa & ~(span - 1)) >> 12
        flags = dict(r=r, w=w, x=x, u=u, g=g, a=a, d=d, pbmt=pbmt, rsw=rsw)
        self._claim_leaf(va, level)
        if size == SIZE_64K:
            pte = make_pte(ppn | 0x8, n=1, **flags)
            base = va & ~(span - 1)
            addresses = [self.write_pte(base + 4096 * i, 0, pte, cycle) for i in range(16)]
        else:
            pte = make_pte(ppn, **flags)
            addresses = [self.write_pte(va, level, pte, cycle)]
        mapping = Mapping(va & ~(span - 1), pa & ~(span - 1), size, level, pte, addresses, None, flags)
        self.mappings.append(mapping)
        return mapping

    def remap(self, mapping, cycle, **changes):
        """Rewrite every PTE of a mapping at cycle with changed fields (pa, r, w, x, u, g, a, d, pbmt)."""
        flags = dict(mapping.flags)
        pa = changes.pop("pa", mapping.pa)
        flags.update(changes)
        span = SIZE_BYTES[mapping.size]
        ppn = (pa & ~(span - 1)) >> 12
        if mapping.size == SIZE_64K:
            pte = make_pte(ppn | 0x8, n=1, **flags)
        else:
            pte = make_pte(ppn, **flags)
        for pte_address in mapping.pte_addresses:
            self.space.write(pte_address, pte, cycle)
        mapping.pa = pa & ~(span - 1)
        mapping.pte = pte
        mapping.flags = flags
        return mapping

    def unmap(self, mapping, cycle):
        for pte_address in mapping.pte_addresses:
            self.space.write(pte_address, 0, cycle)
        mapping.fault = FAULT_INVALID

    def lookup(self, address):
        """Return where software mapped address, from the builder's own records, or None."""
        for mapping in reversed(self.mappings):
            if mapping.contains(address) and mapping.fault is None:
                return mapping.translate(address)
        return None

    # Faulty entries

    def map_faulty(self, va, pa, kind, size=SIZE_4K, r=1, w=0, x=0, u=0, g=0, cycle=None):
        """Map va with a deliberately faulty PTE of the given kind and return the mapping.

        FAULT_PBMT_DISABLED faults only while PBMTE is clear, FAULT_A_CLEAR only while ADUE is
        clear, and FAULT_D_CLEAR only for a store while ADUE is clear.
        """
        cycle = self.cycle if cycle is None else cycle
        if kind in (FAULT_NAPOT_ENCODING,):
            size = SIZE_4K
        if kind == FAULT_NAPOT_SUPERPAGE and size in (SIZE_4K, SIZE_64K):
            size = SIZE_2M
        if kind == FAULT_MISALIGNED and size in (SIZE_4K, SIZE_64K):
            size = SIZE_2M
        span = SIZE_BYTES[size]
        level = SIZE_LEVEL[size]
        ppn = (pa & ~(span - 1)) >> 12
        leaf = dict(r=r, w=w, x=x, u=u, g=g, a=1, d=1)
        nonleaf_kinds = {
            FAULT_NONLEAF_A: dict(a=1), FAULT_NONLEAF_D: dict(d=1), FAULT_NONLEAF_U: dict(u=1),
            FAULT_NONLEAF_N: dict(n=1), FAULT_NONLEAF_PBMT: dict(pbmt=PBMT_NC),
        }
        if kind in nonleaf_kinds:
            if level >= self.levels - 1:
                raise ValueError("a faulty pointer needs a level above the leaf")
            if self.table_ppn(va, level, create=False) is not None:
                raise ValueError("a faulty pointer needs a region with no table below it yet")
            table = self.table_ppn(va, level)
            pointer = make_pte(table, **{"a": 0, "d": 0, **nonleaf_kinds[kind]})
            address = self.pte_address_in(self.table_ppn(va, level + 1), va, level + 1)
            self.space.write(address, pointer, cycle)
            self.space.write(self.pte_address_in(table, va, level), make_pte(ppn, **leaf), cycle)
            mapping = Mapping(va & ~(span - 1), pa & ~(span - 1), size, level, pointer, [address], kind, leaf)
            self.mappings.append(mapping)
            return mapping
        if kind == FAULT_POINTER_AT_LEAF_LEVEL:
            pte = make_pte(ppn, a=0, d=0)
            address = self.write_pte(va, 0, pte, cycle)
            mapping = Mapping(va & ~4095, pa & ~4095, SIZE_4K, 0, pte, [address], kind, leaf)
            self.mappings.append(mapping)
            return mapping
        if kind == FAULT_INVALID:
            pte = make_pte(ppn, v=0, **leaf)
        elif kind == FAULT_RESERVED_BITS:
            pte = make_pte(ppn, reserved=0x01, **leaf)
        elif kind == FAULT_W_WITHOUT_R:
            pte = make_pte(ppn, **{**leaf, "r": 0, "w": 1, "x": 0})
        elif kind == FAULT_WX_WITHOUT_R:
            pte = make_pte(ppn, **{**leaf, "r": 0, "w": 1, "x": 1})
        elif kind == FAULT_NAPOT_ENCODING:
            pte = make_pte((ppn & ~0xF) | 0x4, n=1, **leaf)
        elif kind == FAULT_NAPOT_SUPERPAGE:
            pte = make_pte(ppn | 0x8, n=1, **leaf)
        elif kind == FAULT_MISALIGNED:
            pte = make_pte(ppn | 1, **leaf)
        elif kind == FAULT_PBMT_RESERVED:
            pte = make_pte(ppn, pbmt=PBMT_RESERVED, **leaf)
        elif kind == FAULT_PBMT_DISABLED:
            pte = make_pte(ppn, pbmt=PBMT_IO, **leaf)
        elif kind == FAULT_A_CLEAR:
            pte = make_pte(ppn, **{**leaf, "a": 0, "d": 0})
        elif kind == FAULT_D_CLEAR:
            pte = make_pte(ppn, **{**leaf, "d": 0})
        else:
            raise ValueError(f"unknown fault kind {kind}")
        self._claim_leaf(va, level)
        address = self.write_pte(va, level, pte, cycle)
        mapping = Mapping(va & ~(span - 1), pa & ~(span - 1), size, level, pte, [address], kind, leaf)
        self.mappings.append(mapping)
        return mapping
