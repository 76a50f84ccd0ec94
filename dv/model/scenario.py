"""Images shared by the second reference and the top-level tests"""

import random
from dataclasses import dataclass, field, replace

from .memory import BEFORE_TIME, Memory
from .pagetable import (
    FAULT_A_CLEAR, FAULT_D_CLEAR, FAULT_INVALID, FAULT_MISALIGNED, FAULT_NAPOT_ENCODING,
    FAULT_NAPOT_SUPERPAGE, FAULT_NONLEAF_A, FAULT_NONLEAF_D, FAULT_NONLEAF_N, FAULT_NONLEAF_PBMT,
    FAULT_NONLEAF_U, FAULT_PBMT_DISABLED, FAULT_PBMT_RESERVED, FAULT_POINTER_AT_LEAF_LEVEL,
    FAULT_RESERVED_BITS, FAULT_W_WITHOUT_R, FAULT_WX_WITHOUT_R, MODE_BARE, MODE_LEVELS, MODE_SV39,
    MODE_SV48, PBMT_IO, PBMT_NC, PBMT_PMA, PTE_D, PTE_N, PTE_R, PTE_W, PTE_X, SIZE_1G, SIZE_2M, SIZE_4K,
    SIZE_64K, SIZE_512G, GuestSpace, PageAllocator, PageTable, PhysicalSpace, make_envcfg, make_pte,
    pte_ppn,
)
from .refmodel import ACC_EXEC, ACC_READ, ACC_WRITE, PRIV_S, PRIV_U, STAGE_G, Context, Request, Translator, predict

# Physical layout inside the 128 MiB of RAM of QEMU's virt machine
RAM_BASE = 0x8000_0000
RAM_BYTES = 128 << 20
PROGRAM_TOP = 0x8010_0000
SUPERVISOR_CODE = 0x8000_8000
TABLE_FIRST_PPN = 0x80100
TABLE_LAST_PPN = 0x80FFF
DATA_BASE = 0x8100_0000
DATA_TOP = RAM_BASE + RAM_BYTES
ASID = 0x2A
ACC_NAMES = {ACC_READ: "load", ACC_WRITE: "store", ACC_EXEC: "execute"}
VMID = 0x15
GUEST_TABLE_FIRST_GPPN = 0x10000
GUEST_TABLE_LAST_GPPN = 0x1FFFF

FAULT_REGION_KINDS = (
    FAULT_INVALID, FAULT_RESERVED_BITS, FAULT_W_WITHOUT_R, FAULT_WX_WITHOUT_R,
    FAULT_NAPOT_ENCODING, FAULT_NAPOT_SUPERPAGE, FAULT_MISALIGNED, FAULT_NONLEAF_A,
    FAULT_NONLEAF_D, FAULT_NONLEAF_U, FAULT_NONLEAF_N, FAULT_NONLEAF_PBMT,
    FAULT_POINTER_AT_LEAF_LEVEL, FAULT_PBMT_RESERVED, FAULT_PBMT_DISABLED, FAULT_A_CLEAR,
    FAULT_D_CLEAR,
)


@dataclass
class Scenario:
    """A page-table image, a list of S-mode loads and the outcome the model predicts for each."""

    name: str
    mode: int
    memory: Memory
    table: PageTable
    context: Context
    accesses: list = field(default_factory=list)
    labels: list = field(default_factory=list)
    expected: list = field(default_factory=list)
    denied_pages: set = field(default_factory=set)
    gstage: PageTable = None
    virt: int = 0
    status: dict = field(default_factory=dict)
    priv: int = PRIV_S
    extra_pages: set = field(default_factory=set)

    def deny(self, pa, write):
        """PMA/PMP model of the scenario: the denied pages refuse every implicit access."""
        return (pa >> 12) in self.denied_pages

    def add(self, label, va, acc=ACC_READ):
        self.labels.append(label)
        fields = dict(self.status)
        if acc != ACC_READ:
            fields["hlvx"] = 0
        self.accesses.append(Request(va, priv=self.priv, acc=acc, virt=self.virt, **fields))

    def predict(self):
        self.expected = [predict(request, self.context, self.memory, deny=self.deny) for request in self.accesses]
        return self.expected

    def install(self, memory, cycle=BEFORE_TIME):
        """Copy the image into another Memory, versioned at cycle.

        Words left in the image's table pages by an earlier image are cleared, so several images
        can be installed one after another (with a full fence before the next one is used).
        """
        words = self.memory.snapshot()
        for ppn in self.memory.table_pages():
            memory.add_table_page(ppn)
        table_pages = set(self.memory.table_pages())
        for pa in memory.written_addresses():
            if pa >> 12 in table_pages and pa not in words and memory.read(pa) != 0:
                memory.write(pa, 0, cycle)
        for pa, value in sorted(words.items()):
            if memory.read(pa) != value:
                memory.write(pa, value, cycle)

    def data_pages(self):
        """Return the physical pages that successful loads reach, and any extra pages to fill."""
        return sorted({outcome.pa >> 12 for outcome in self.expected if not outcome.fault} | self.extra_pages)


def _sign_extend(va, mode):
    top = 39 if mode == MODE_SV39 else 48
    if va >> (top - 1) & 1:
        va |= ((1 << 64) - 1) ^ ((1 << top) - 1)
    return va


def single_stage_scenario(mode=MODE_SV39, adue=False, pbmte=True, seed=1):
    """Build a single-stage Sv39 or Sv48 image with every page size and fault kind.

    Every physical page that a load reaches lies in [DATA_BASE, DATA_TOP), and the supervisor
    code page at SUPERVISOR_CODE is identity-mapped executable, so the image also runs in QEMU.
    """
    rng = random.Random(seed * 2 + (mode == MODE_SV48) * 7 + int(adue) * 3)
    memory = Memory()
    table = PageTable(PhysicalSpace(memory, PageAllocator(TABLE_FIRST_PPN, TABLE_LAST_PPN)), mode)
    context = Context(satp=table.atp(ASID), menvcfg=make_envcfg(adue=adue, pbmte=pbmte))
    name = f"{'sv39' if mode == MODE_SV39 else 'sv48'}_adue{int(adue)}_pbmte{int(pbmte)}"
    scenario = Scenario(name, mode, memory, table, context)
    data_pages = PageAllocator(DATA_BASE >> 12, (DATA_TOP >> 12) - 1)

    # Map the supervisor code
    table.map(SUPERVISOR_CODE, SUPERVISOR_CODE, SIZE_4K, r=1, x=1, g=1)

    # Map small pages of every memory type
    for index in range(12):
        va = 0x1000_0000 + rng.randrange(0, 1 << 16) * 4096
        if table.lookup(va) is not None:
            continue
        pa = data_pages.alloc() << 12
        pbmt = (PBMT_PMA, PBMT_NC, PBMT_IO)[index % 3]
        table.map(va, pa, SIZE_4K, r=1, w=index % 2, x=index % 4 == 3, g=index % 5 == 0, pbmt=pbmt)
        scenario.add(f"4k pbmt{pbmt}", va + 8 * rng.randrange(512))

    # Map an upper-half address
    upper = _sign_extend((1 << (38 if mode == MODE_SV39 else 47)) | 0x1234_5000, mode)
    table.map(upper, data_pages.alloc() << 12, SIZE_4K, r=1)
    scenario.add("4k upper half", upper + 0x7F8)

    # Map a NAPOT page
    napot_pa = data_pages.alloc(16, 16) << 12
    table.map(0x2000_0000, napot_pa, SIZE_64K, r=1, w=1)
    for offset in (0, 0x5008, 0xFFF8):
        scenario.add("64k napot", 0x2000_0000 + offset)

    # Map 2 MiB and 1 GiB pages
    mega_pa = data_pages.alloc(512, 512) << 12
    table.map(0x4060_0000, mega_pa, SIZE_2M, r=1, pbmt=PBMT_NC)
    for offset in (0x10, 0x1F_FFF8, 0xA_5008):
        scenario.add("2m", 0x4060_0000 + offset)
    table.map(0x1_4000_0000, RAM_BASE, SIZE_1G, r=1, g=1)
    for offset in (0x0350_1230, 0x07F0_0008):
        scenario.add("1g", 0x1_4000_0000 + offset)

    # Map a 512 GiB page
    if mode == MODE_SV48:
        table.map(0x80_0000_0000, 0, SIZE_512G, r=1)
        for offset in (RAM_BASE + 0x0420_3008, RAM_BASE + 0x07FF_FFF8):
            scenario.add("512g", 0x80_0000_0000 + offset)

    # Add permission faults
    table.map(0x3000_0000, data_pages.alloc() << 12, SIZE_4K, r=0, x=1)
    scenario.add("x only", 0x3000_0040)
    table.map(0x3000_1000, data_pages.alloc() << 12, SIZE_4K, r=1, u=1)
    scenario.add("user page from S", 0x3000_1040)

    # Add one faulty PTE of each kind, each in its own 2 MiB region
    for index, kind in enumerate(FAULT_REGION_KINDS):
        va = 0x6000_0000 + index * (1 << 21)
        if kind in (FAULT_NAPOT_SUPERPAGE, FAULT_MISALIGNED):
            pa = data_pages.alloc(512, 512) << 12
            mapping = table.map_faulty(va, pa, kind, SIZE_2M)
        else:
            mapping = table.map_faulty(va, data_pages.alloc(16, 16) << 12, kind, SIZE_4K)
        scenario.add(kind, mapping.va + 0x108)

    # Store to writable, read-only and dirty-clear pages
    writable = table.map(0x3000_2000, data_pages.alloc() << 12, SIZE_4K, r=1, w=1)
    scenario.add("store writable", writable.va + 0x80, ACC_WRITE)
    read_only = table.map(0x3000_3000, data_pages.alloc() << 12, SIZE_4K, r=1)
    scenario.add("store read-only", read_only.va + 0x40, ACC_WRITE)
    clean = table.map(0x3000_4000, data_pages.alloc() << 12, SIZE_4K, r=1, w=1, d=0)
    scenario.add("store dirty clear", clean.va + 0x88, ACC_WRITE)

    # Add unmapped and non-canonical addresses
    scenario.add("unmapped", 0x5000_0000)
    scenario.add("non-canonical", 1 << (39 if mode == MODE_SV39 else 48))

    # Deny one table page
    denied = table.map(0x7000_0000, data_pages.alloc() << 12, SIZE_4K, r=1)
    scenario.denied_pages.add(table.table_ppn(denied.va, 0))
    scenario.add("denied table page", 0x7000_0010)

    scenario.predict()
    for outcome in scenario.expected:
        if not outcome.fault:
            assert DATA_BASE <= outcome.pa < DATA_TOP, f"load at {outcome.pa:#x} leaves the data area"
    return scenario


def secondref_scenarios():
    """Return the scenarios that the second reference runs (Sv39 and Sv48, Svade and Svadu)."""
    return [
        single_stage_scenario(MODE_SV39, adue=False, pbmte=True),
        single_stage_scenario(MODE_SV39, adue=True, pbmte=False),
        single_stage_scenario(MODE_SV48, adue=False, pbmte=True),
        single_stage_scenario(MODE_SV48, adue=True, pbmte=False),
    ]


def nested_scenario(vs_mode=MODE_SV39, g_mode=MODE_SV39, adue=False, pbmte=True, seed=1):
    """Build a two-stage image (or a G-stage-only one when vs_mode is MODE_BARE) with its loads.

    The loads are VS-mode (V 1, privilege S) reads. They cover every VS and G-stage page size,
    the PBMT of both stages, G-stage faults of the final address, of an implicit VS-stage PTE
    read and (with ADUE) of an implicit A/D update, and an access fault on a G-stage table page.
    """
    rng = random.Random(seed * 5 + vs_mode * 11 + g_mode * 13 + int(adue))
    memory = Memory()
    host_tables = PageAllocator(TABLE_FIRST_PPN, TABLE_LAST_PPN)
    gstage = PageTable(PhysicalSpace(memory, host_tables), g_mode, gstage=True)
    data_pages = PageAllocator(DATA_BASE >> 12, (DATA_TOP >> 12) - 1)
    envcfg = make_envcfg(adue=adue, pbmte=pbmte)
    names = {MODE_BARE: "bare", MODE_SV39: "sv39", MODE_SV48: "sv48"}
    name = f"vs{names[vs_mode]}_g{names[g_mode]}x4_adue{int(adue)}_pbmte{int(pbmte)}"
    guest_only = vs_mode == MODE_BARE
    if guest_only:
        vs = None
        context = Context(hgatp=gstage.atp(VMID), menvcfg=envcfg, henvcfg=envcfg)
    else:
        guest_tables = PageAllocator(GUEST_TABLE_FIRST_GPPN, GUEST_TABLE_LAST_GPPN)
        vs = PageTable(GuestSpace(memory, gstage, guest_tables, host_tables), vs_mode)
        context = Context(vsatp=vs.atp(ASID), hgatp=gstage.atp(VMID), menvcfg=envcfg, henvcfg=envcfg)
    scenario = Scenario(name, vs_mode, memory, vs, context, gstage=gstage, virt=1)

    def guest_page(gpa, size=SIZE_4K, **flags):
        span = {SIZE_4K: 1, SIZE_64K: 16, SIZE_2M: 512}[size]
        pa = data_pages.alloc(span, span) << 12
        gstage.map(gpa, pa, size, **{"r": 1, "w": 1, "u": 1, **flags})
        return pa

    # Map the supervisor code through both stages
    gstage.map(SUPERVISOR_CODE, SUPERVISOR_CODE, SIZE_4K, r=1, x=1, u=1)
    if vs is not None:
        vs.map(SUPERVISOR_CODE, SUPERVISOR_CODE, SIZE_4K, r=1, x=1, g=1)

    # Map every G-stage page size
    gpa_4k = [0x2000_0000 + 0x1000 * rng.randrange(1, 256) for _ in range(4)]
    for gpa in sorted(set(gpa_4k)):
        guest_page(gpa, pbmt=PBMT_IO if gpa == gpa_4k[0] else PBMT_PMA)
    guest_page(0x2100_0000, SIZE_64K)
    guest_page(0x2120_0000, SIZE_2M, pbmt=PBMT_NC)
    gstage.map(0xC000_0000, RAM_BASE, SIZE_1G, r=1, w=1, u=1)
    if g_mode == MODE_SV48:
        gstage.map(0x80_0000_0000, 0, SIZE_512G, r=1, u=1)

    # Add G-stage faults of the final address
    guest_page(0x2200_0000, u=0)
    guest_page(0x2200_1000, r=0, w=0, x=1)
    guest_page(0x2200_2000, a=0, d=0)
    gstage.map_faulty(0x2240_0000, data_pages.alloc(512, 512) << 12, FAULT_MISALIGNED, SIZE_2M, u=1)
    gstage.map_faulty(0x2280_0000, data_pages.alloc() << 12, FAULT_RESERVED_BITS, SIZE_4K, u=1)

    if guest_only:
        for gpa in gpa_4k:
            scenario.add("g 4k", gpa + 8 * rng.randrange(512))
        scenario.add("g 64k", 0x2100_F008)
        scenario.add("g 2m nc", 0x2130_0010)
        scenario.add("g 1g", 0xC350_1230)
        if g_mode == MODE_SV48:
            scenario.add("g 512g", 0x80_8420_3008)
        for gpa, label in ((0x2200_0010, "g user clear"), (0x2200_1010, "g execute only"),
                           (0x2200_2010, "g access clear"), (0x2240_0010, "g misaligned"),
                           (0x2280_0010, "g reserved bits"), (0x2300_0000, "g unmapped"),
                           (1 << (41 if g_mode == MODE_SV39 else 50), "g too wide")):
            scenario.add(label, gpa)
        denied_gpa = 0x2340_0000
        guest_page(denied_gpa)
        scenario.denied_pages.add(gstage.table_ppn(denied_gpa, 0))
        scenario.add("g denied table page", denied_gpa + 0x20)
        scenario.predict()
        return scenario

    # Map VS-stage leaves over every G-stage size
    for index, gpa in enumerate(gpa_4k):
        va = 0x1000_0000 + 0x1000 * index
        vs.map(va, gpa, SIZE_4K, r=1, pbmt=PBMT_NC if index == 1 else PBMT_PMA)
        scenario.add("vs 4k over g 4k", va + 8 * rng.randrange(512))
    vs.map(0x3000_0000, 0x2100_0000, SIZE_64K, r=1)
    scenario.add("vs 64k over g 64k", 0x3000_A008)
    vs.map(0x3020_0000, 0x2120_0000, SIZE_2M, r=1)
    scenario.add("vs 2m over g 2m", 0x3031_0018)
    vs.map(0x2_4000_0000, 0xC000_0000, SIZE_1G, r=1)
    scenario.add("vs 1g over g 1g", 0x2_4350_1230)
    vs.map(0x8_0000_0000, 0, SIZE_1G, r=1)
    scenario.add("vs 1g over g 4k", 0x8_0000_0000 + gpa_4k[2] + 0x40)
    scenario.add("vs 1g over g hole", 0x8_0000_0000 + 0x2900_0000)
    if g_mode == MODE_SV48:
        vs.map(0x5000_0000, 0x80_8420_0000, SIZE_4K, r=1)
        scenario.add("vs 4k over g 512g", 0x5000_0FF8)
    if vs_mode == MODE_SV48:
        vs.map(0x100_0000_0000, 0, SIZE_512G, r=1)
        scenario.add("vs 512g over g 1g", 0x100_0000_0000 + 0xC000_0000 + 0x0420_3008)

    # Add VS-stage faults
    vs.map(0x5100_0000, 0x2000_0000 + 0x1000 * 300, SIZE_4K, r=1, u=1)
    scenario.add("vs user page", 0x5100_0008)
    vs.map_faulty(0x5120_0000, 0x2000_0000, FAULT_W_WITHOUT_R)
    scenario.add("vs w without r", 0x5120_0008)
    vs.map_faulty(0x5140_0000, gpa_4k[3], FAULT_A_CLEAR)
    scenario.add("vs access clear", 0x5140_0008)

    # Add G-stage faults of the final address
    for gpa, label in ((0x2200_0000, "g user clear"), (0x2200_1000, "g execute only"),
                       (0x2200_2000, "g access clear"), (0x2240_0000, "g misaligned"),
                       (0x2280_0000, "g reserved bits"), (0x2300_0000, "g unmapped"),
                       (1 << (41 if g_mode == MODE_SV39 else 50), "g too wide")):
        va = 0x6000_0000 + 0x1000 * len(scenario.accesses)
        vs.map(va, gpa, SIZE_4K, r=1)
        scenario.add(label, va + 0x10)

    # Point VS tables at guest pages that the G-stage leaves unmapped or without U
    va = 0x7000_0000
    vs.write_pte(va, 1, make_pte(0x1F000, a=0, d=0))
    scenario.add("implicit unmapped table", va + 0x3008)
    host = host_tables.alloc()
    memory.add_table_page(host)
    gstage.map(0x1F001 << 12, host << 12, SIZE_4K, r=1, w=1, u=0)
    va = 0x7020_0000
    vs.write_pte(va, 1, make_pte(0x1F001, a=0, d=0))
    scenario.add("implicit table without u", va + 0x5008)

    # Put an A-clear VS leaf in a table page that the G-stage maps read-only
    host = host_tables.alloc()
    memory.add_table_page(host)
    gstage.map(0x1F002 << 12, host << 12, SIZE_4K, r=1, w=0, u=1)
    va = 0x7040_0000
    vs.write_pte(va, 1, make_pte(0x1F002, a=0, d=0))
    memory.write((host << 12) + 8 * 7, make_pte(gpa_4k[0] >> 12, r=1, a=0, d=0))
    scenario.add("implicit a/d update to read-only table", va + 0x7008)

    # Store through a G-stage page without W, and through one with D clear
    vs.map(0x7080_0000, 0x2200_3000, SIZE_4K, r=1, w=1)
    guest_page(0x2200_3000, w=0)
    scenario.add("store g read-only", 0x7080_0010, ACC_WRITE)
    vs.map(0x7080_1000, 0x2200_4000, SIZE_4K, r=1, w=1)
    guest_page(0x2200_4000, d=0)
    scenario.add("store g dirty clear", 0x7080_1010, ACC_WRITE)

    # Deny a G-stage table page that the VS walk needs
    denied_gpa = 0x2340_0000
    guest_page(denied_gpa)
    vs.map(0x7060_0000, denied_gpa, SIZE_4K, r=1)
    scenario.denied_pages.add(gstage.table_ppn(denied_gpa, 0))
    scenario.add("denied g table page", 0x7060_0020)

    scenario.predict()
    return scenario


def nested_scenarios():
    """Return the two-stage and G-stage-only scenarios."""
    return [
        nested_scenario(MODE_SV39, MODE_SV39, adue=False, pbmte=True),
        nested_scenario(MODE_SV48, MODE_SV48, adue=True, pbmte=True),
        nested_scenario(MODE_SV39, MODE_SV48, adue=True, pbmte=False),
        nested_scenario(MODE_SV48, MODE_SV39, adue=False, pbmte=False),
        nested_scenario(MODE_BARE, MODE_SV39, adue=False, pbmte=True),
        nested_scenario(MODE_BARE, MODE_SV48, adue=True, pbmte=False),
    ]


def _random_leaf(rng, level, pools):
    """Return (PTE, span) of a random leaf at level whose aligned form reaches the data area."""
    span = 1 << (12 + 9 * level)
    if level == 0:
        napot = rng.random() < 0.15
        ppn = rng.choice(pools["napot"]) | 0x8 if napot else rng.choice(pools["page"])
        if napot and rng.random() < 0.3:
            ppn ^= rng.choice([0x8, 0xC, 0x9])
    elif level == 1:
        ppn = rng.choice(pools["mega"])
    else:
        ppn = (RAM_BASE if level == 2 else 0) >> 12
    if level and rng.random() < 0.15:
        ppn |= 1 << rng.randrange(9 * level)
    flags = dict(
        v=rng.random() < 0.93, r=rng.random() < 0.75, w=rng.random() < 0.4, x=rng.random() < 0.4,
        u=rng.random() < 0.2, g=rng.random() < 0.3, a=rng.random() < 0.85, d=rng.random() < 0.6,
        n=level == 0 and (ppn & 0xF) and rng.random() < 0.9 or (level > 0 and rng.random() < 0.05),
        pbmt=rng.choice([0, 0, 0, 1, 2, 3]) if rng.random() < 0.3 else 0,
        reserved=1 << rng.randrange(7) if rng.random() < 0.05 else 0, rsw=rng.randrange(4),
    )
    return make_pte(ppn, **flags), span


def _on_code_path(table, va, level):
    """True when the PTE at level for va is one the supervisor code's own walk reads."""
    return (va & ((1 << table.input_bits) - 1)) >> (12 + 9 * level) == SUPERVISOR_CODE >> (12 + 9 * level)


def random_single_stage_scenario(mode=MODE_SV39, seed=1, count=120):
    """Build a single-stage image of random leaves and pointers, some of them faulty, with one load each.

    SUM, MXR, ADUE and PBMTE are drawn once per image. Loads whose aligned leaf would leave the
    data area are dropped, so every successful load reaches a pattern page.
    """
    rng = random.Random(1000 * seed + mode)
    memory = Memory()
    table = PageTable(PhysicalSpace(memory, PageAllocator(TABLE_FIRST_PPN, TABLE_LAST_PPN)), mode)
    envcfg = make_envcfg(adue=rng.random() < 0.5, pbmte=rng.random() < 0.5)
    context = Context(satp=table.atp(ASID), menvcfg=envcfg)
    name = f"random_{'sv39' if mode == MODE_SV39 else 'sv48'}_seed{seed}"
    scenario = Scenario(name, mode, memory, table, context)
    scenario.status = dict(sum=int(rng.random() < 0.5), mxr=int(rng.random() < 0.5))
    data_pages = PageAllocator(DATA_BASE >> 12, (DATA_TOP >> 12) - 1)
    pools = dict(mega=[data_pages.alloc(512, 512) for _ in range(6)],
                 napot=[data_pages.alloc(16, 16) for _ in range(12)],
                 page=[data_pages.alloc() for _ in range(48)])
    table.map(SUPERVISOR_CODE, SUPERVISOR_CODE, SIZE_4K, r=1, x=1, g=1)
    levels = 3 if mode == MODE_SV39 else 4
    top_bits = 12 + 9 * levels

    for index in range(count):
        level = rng.choice([0, 0, 0, 1, 1, 2] + ([3] if levels == 4 else []))
        span = 1 << (12 + 9 * level)
        va = _sign_extend((rng.randrange(4, 1 << (top_bits - 1 - 21)) << 21) & ~(span - 1), mode)
        if _on_code_path(table, va, level):
            continue
        pte, span = _random_leaf(rng, level, pools)
        acc = rng.choice([ACC_READ] * 11 + [ACC_WRITE] * 6 + [ACC_EXEC] * 3)
        if acc == ACC_WRITE and rng.random() < 0.5:
            pte |= PTE_R | PTE_W | PTE_D
        if acc == ACC_EXEC and rng.random() < 0.5:
            pte |= PTE_X
        try:
            table.write_pte(va, level, pte)
        except ValueError:
            continue

        # Corrupt a pointer above the leaf now and then
        if level < levels - 1 and rng.random() < 0.08:
            upper = rng.randrange(level + 1, levels)
            if _on_code_path(table, va, upper):
                continue
            pointer = table.read_pte(va, upper)
            bits = rng.choice([1 << 6, 1 << 7, 1 << 4, 1 << 63, 1 << 61, 1 << 55, 1 << 5])
            table.write_pte(va, upper, pointer | bits)

        # Load one aligned word inside the leaf, in the data area for 1 GiB and 512 GiB leaves
        if level >= 2:
            base = RAM_BASE if level == 2 else 0
            offset = base + DATA_BASE - RAM_BASE + 8 * rng.randrange((DATA_TOP - DATA_BASE) >> 3) - base
        else:
            offset = 8 * rng.randrange(span >> 3)
        scenario.add(f"random level {level} {ACC_NAMES[acc]} pte {pte:#x}", va + offset, acc)

    scenario.predict()
    keep = [i for i, outcome in enumerate(scenario.expected)
            if outcome.fault or DATA_BASE <= outcome.pa < DATA_TOP]
    scenario.accesses = [scenario.accesses[i] for i in keep]
    scenario.labels = [scenario.labels[i] for i in keep]
    scenario.expected = [scenario.expected[i] for i in keep]
    return scenario


def random_nested_scenario(vs_mode=MODE_SV39, g_mode=MODE_SV39, seed=1, count=120, access="load"):
    """Build a two-stage image of random VS and G-stage leaves, some of them faulty, with one load each.

    The G-stage mappings of some VS table pages are weakened (U, R, W or A cleared), so implicit
    accesses fault as well. SUM and MXR of both status registers, ADUE and PBMTE are drawn once.
    access "hlv" or "hlvx" makes the loads HLV.D or HLVX.WU from HS-mode, with a random SPVP.
    """
    rng = random.Random(7000 * seed + 10 * vs_mode + g_mode + 3 * len(access))
    memory = Memory()
    host_tables = PageAllocator(TABLE_FIRST_PPN, TABLE_LAST_PPN)
    gstage = PageTable(PhysicalSpace(memory, host_tables), g_mode, gstage=True)
    guest_tables = PageAllocator(GUEST_TABLE_FIRST_GPPN, GUEST_TABLE_LAST_GPPN)
    vs = PageTable(GuestSpace(memory, gstage, guest_tables, host_tables), vs_mode)
    menvcfg = make_envcfg(adue=rng.random() < 0.6, pbmte=rng.random() < 0.6)
    henvcfg = make_envcfg(adue=rng.random() < 0.6, pbmte=rng.random() < 0.6)
    context = Context(vsatp=vs.atp(ASID), hgatp=gstage.atp(VMID), menvcfg=menvcfg, henvcfg=henvcfg)
    names = {MODE_SV39: "sv39", MODE_SV48: "sv48"}
    name = f"random_{access}_vs{names[vs_mode]}_g{names[g_mode]}x4_seed{seed}"
    scenario = Scenario(name, vs_mode, memory, vs, context, gstage=gstage, virt=1)
    scenario.status = {key: int(rng.random() < 0.5) for key in ("sum", "mxr", "vsum", "vmxr")}
    if access != "load":
        scenario.status.update(hlv=1, hlvx=int(access == "hlvx"))
        scenario.priv = rng.choice([PRIV_U, PRIV_S])
    data_pages = PageAllocator(DATA_BASE >> 12, (DATA_TOP >> 12) - 1)
    pools = dict(mega=[data_pages.alloc(512, 512) for _ in range(6)],
                 napot=[data_pages.alloc(16, 16) for _ in range(12)],
                 page=[data_pages.alloc() for _ in range(48)])
    gstage.map(SUPERVISOR_CODE, SUPERVISOR_CODE, SIZE_4K, r=1, x=1, u=1)
    vs.map(SUPERVISOR_CODE, SUPERVISOR_CODE, SIZE_4K, r=1, x=1, g=1)

    # Map guest-physical data regions with random G-stage leaves
    targets = []

    def g_leaf(gpa, level):
        pte, span = _random_leaf(rng, level, pools)
        if rng.random() < 0.6:
            pte = make_pte(pte_ppn(pte) if level < 2 else pte_ppn(pte) & ~((1 << (9 * level)) - 1),
                           r=1, w=1, x=rng.random() < 0.6, u=1,
                           n=level == 0 and bool(pte & PTE_N) and (pte_ppn(pte) & 0xF) == 0x8)
        elif rng.random() < 0.9:
            pte |= 1 << 4
        gstage.write_pte(gpa, level, pte)
        targets.append((gpa, span))

    for index in range(40):
        g_leaf(0x4000_0000 + 0x1_0000 * index, 0)
    for index in range(6):
        g_leaf(0x6000_0000 + (1 << 21) * index, 1)
    g_leaf(0xC000_0000, 2)
    if g_mode == MODE_SV48:
        g_leaf(0x80_0000_0000, 3)

    # Map guest virtual pages with random VS-stage leaves onto those regions
    levels = MODE_LEVELS[vs_mode]
    top_bits = 12 + 9 * levels
    for index in range(count):
        gpa_base, g_span = rng.choice(targets)
        if g_span >= 1 << 30:
            pa_base = RAM_BASE if g_span == 1 << 30 else 0
            target = gpa_base + DATA_BASE - pa_base + 8 * rng.randrange((DATA_TOP - DATA_BASE) >> 3)
        else:
            target = gpa_base + 8 * rng.randrange(g_span >> 3)
        if rng.random() < 0.1:
            target = 0x5000_0000 + 8 * rng.randrange(1 << 18)
        level = rng.choice([0, 0, 0, 1, 1, 2] + ([3] if levels == 4 else []))
        span = 1 << (12 + 9 * level)
        va = _sign_extend((rng.randrange(4, 1 << (top_bits - 1 - 21)) << 21) & ~(span - 1), vs_mode)
        if _on_code_path(vs, va, level):
            continue
        ppn = (target & ~(span - 1)) >> 12
        napot = level == 0 and rng.random() < 0.15
        if napot:
            ppn = ((target & ~0xFFFF) >> 12) | 0x8
            va |= target & 0xF000
        if level and rng.random() < 0.1:
            ppn |= 1 << rng.randrange(9 * level)
        choices = [ACC_READ] * 11 + [ACC_WRITE] * 6 + ([ACC_EXEC] * 3 if access == "load" else [])
        acc = rng.choice(choices)
        if rng.random() < 0.6:
            pte = make_pte(ppn, r=1, w=acc == ACC_WRITE, x=rng.random() < 0.6, u=scenario.priv == PRIV_U,
                           g=rng.random() < 0.2, n=napot)
        else:
            pte = make_pte(ppn, r=rng.random() < 0.85, w=rng.random() < 0.4, x=rng.random() < 0.3,
                           u=rng.random() < 0.25, g=rng.random() < 0.2, a=rng.random() < 0.8,
                           d=rng.random() < 0.6, v=rng.random() < 0.95, n=napot,
                           pbmt=rng.choice([0, 1, 2]) if rng.random() < 0.2 else 0,
                           reserved=1 << rng.randrange(7) if rng.random() < 0.03 else 0)
        try:
            vs.write_pte(va, level, pte)
        except ValueError:
            continue
        if level < levels - 1 and rng.random() < 0.05:
            upper = rng.randrange(level + 1, levels)
            if not _on_code_path(vs, va, upper):
                vs.write_pte(va, upper, vs.read_pte(va, upper) | rng.choice([1 << 6, 1 << 4, 1 << 63, 1 << 55]))
        offset = target & (span - 1) if not napot else target & 0xFFF
        scenario.add(f"random vs level {level} {ACC_NAMES[acc]} pte {pte:#x} gpa {target:#x}", va + offset, acc)

    # Weaken the G-stage mappings of some VS table pages, sparing those of the supervisor code
    code_tables = {vs.pte_address(SUPERVISOR_CODE, level) >> 12 for level in range(levels)}
    for mapping in list(gstage.mappings):
        in_window = GUEST_TABLE_FIRST_GPPN << 12 <= mapping.va <= GUEST_TABLE_LAST_GPPN << 12
        if in_window and mapping.va >> 12 not in code_tables and rng.random() < 0.12:
            change = rng.choice([dict(u=0), dict(r=0, w=0, x=1), dict(w=0), dict(a=0), dict(d=0)])
            gstage.remap(mapping, BEFORE_TIME, **change)

    scenario.predict()
    keep = [i for i, outcome in enumerate(scenario.expected)
            if outcome.fault or DATA_BASE <= outcome.pa < DATA_TOP]
    scenario.accesses = [scenario.accesses[i] for i in keep]
    scenario.labels = [scenario.labels[i] for i in keep]
    scenario.expected = [scenario.expected[i] for i in keep]

    # Fill the pages a load would reach if MXR applied to implicit reads, so a QEMU difference there is readable
    if scenario.status.get("mxr"):
        for request in scenario.accesses:
            walk = Translator(_readable_exec_reader(memory), scenario.deny).translate(request, context)
            if not walk.outcome.fault and DATA_BASE <= walk.outcome.pa < DATA_TOP:
                scenario.extra_pages.add(walk.outcome.pa >> 12)

    # Fill the pages an HLV would reach under menvcfg alone, so a QEMU difference there is readable
    if access != "load":
        swapped = replace(context, henvcfg=context.menvcfg)
        for request in scenario.accesses:
            outcome = predict(request, swapped, memory, deny=scenario.deny)
            if not outcome.fault and DATA_BASE <= outcome.pa < DATA_TOP:
                scenario.extra_pages.add(outcome.pa >> 12)
    return scenario


def _readable_exec_reader(memory):
    """Return a walk reader that shows every execute-only G-stage leaf as readable."""
    def reader(pa, stage):
        pte = memory.read(pa)
        if stage == STAGE_G and pte & (PTE_R | PTE_W | PTE_X) == PTE_X:
            pte |= PTE_R
        return pte, BEFORE_TIME, None
    return reader
