"""Slice walk testbench: walk-cache lookups that meet a covering fence start"""

import os
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import slice_model as sm  # noqa: E402
from slice_model import FILL, FMSG, KIND_ENTRY, KIND_RETRY, MISS, SIZE_4K  # noqa: E402

PARAMS = dict(NUM_WALK=2, L2_ROWS=16, L2_WAYS=4, L2_CAM=8, MSHR_ENTRIES=4, PWC_ENTRIES=8)
READ_LATENCY = 6
MODE_SV48 = sm.D["BSW_MODE_SV48"]
FENCE_SFENCE, FENCE_GVMA = 0, 2

# PTE bits
PTE_V, PTE_R, PTE_W, PTE_U, PTE_A, PTE_D = 1, 2, 4, 16, 64, 128


def value(handle):
    raw = handle.value
    try:
        return raw.to_unsigned()
    except AttributeError:
        return int(raw)


class Tables:
    """Page tables of one four-level stage in the memory image, with the reads a walk must make."""

    def __init__(self, memory, alloc, root_pages=1, user=False):
        self.memory = memory
        self.leaf_bits = PTE_V | PTE_R | PTE_W | PTE_A | PTE_D | (PTE_U if user else 0)
        self.alloc = alloc
        self.root = alloc(root_pages)
        self.tables = {}

    @staticmethod
    def index(page, level):
        # The top level of an x4 root takes two more bits
        bits = 11 if level == 3 else 9
        return (page >> (9 * level)) & ((1 << bits) - 1)

    def table_of(self, page, level, root=None):
        """Return the table of a level for a page, making it on first use."""
        table = self.root if root is None else root
        for upper in range(3, level, -1):
            key = (table, self.index(page, upper))
            if key not in self.tables:
                self.tables[key] = self.alloc(1)
                self.memory[self.address(table, page, upper)] = (self.tables[key] << 10) | PTE_V
            table = self.tables[key]
        return table

    def address(self, table, page, level):
        return (table << 12) + 8 * self.index(page, level)

    def map(self, page, ppn):
        leaf = self.table_of(page, 0)
        self.memory[self.address(leaf, page, 0)] = (ppn << 10) | self.leaf_bits

    def reads(self, page, top=3):
        """PTE addresses of a walk that starts at the table of level top on the current image."""
        table = self.table_of(page, top)
        addresses = []
        for level in range(top, -1, -1):
            addresses.append(self.address(table, page, level))
            table = (self.memory[addresses[-1]] >> 10) & ((1 << 44) - 1)
        return addresses

    def replace_root_entry(self, page):
        """Point the root entry of a page at a fresh subtree, as software does before a fence."""
        old = self.tables.pop((self.root, self.index(page, 3)))
        self.tables = {key: table for key, table in self.tables.items() if key[0] != old}
        return old


class WalkBench:
    """Drives the ports of one slice, with the memory, PMA/PMP checker, L1 and shootdown unit as models."""

    def __init__(self, dut):
        self.dut = dut
        self.slice = dut.u_slice
        self.log = dut._log
        self.cycle = 0
        self.memory = {}
        self.next_page = 0x80000
        self.misses = []
        self.outstanding = {}
        self.answers = []
        self.free_ids = list(range(16))
        self.fences = []
        self.fence_at = {}
        self.next_seq = 1
        self.unacked = []
        self.finished = 0
        self.starts = []
        self.lookups = []
        self.checks = []
        self.reads = []
        self.pending_reads = []
        self.pending_checks = []
        self.errors = []
        self.accepted = {}
        self.in_reset = True

    def alloc(self, pages):
        # Align every table group to its own size, which an x4 root needs
        base = (self.next_page + pages - 1) // pages * pages
        self.next_page = base + pages
        return base

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    # Stimulus helpers
    def send_miss(self, fields, vpn):
        req = dict(fields, id=self.free_ids.pop(0), vpn=vpn, acc=sm.ACC_READ, priv=sm.PRIV_S, seq=self.finished)
        self.accepted.pop(req["id"], None)
        self.misses.append(req)
        return req

    def send_fence(self, at=None, **fields):
        fence = dict(nop=0, virt=0, gstage=0, use_addr=0, vpn=0, use_asid=0, asid=0, all_vmid=0, vmid=0,
                     type=FENCE_SFENCE, hart=0, bcast=0, seq=self.next_seq)
        fence.update(fields)
        self.next_seq = (self.next_seq + 1) % sm.SEQ_MOD
        if at is None:
            self.fences.append(fence)
        else:
            self.fence_at[at] = fence
        return fence

    # Cycle loop
    def drive_idle(self):
        dut = self.dut
        for name in ("miss_valid", "miss_msg", "fill_ready", "fence_valid", "fence_msg", "ac_hold",
                     "m_axi_rvalid", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_bvalid",
                     "m_axi_bid", "m_axi_bresp", "pmp_rsp_valid", "pmp_rsp_deny"):
            getattr(dut, name).value = 0
        for name in ("m_axi_arready", "m_axi_awready", "m_axi_wready", "pmp_req_ready"):
            getattr(dut, name).value = 1

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if self.in_reset:
                self.drive_idle()
                continue
            self.step()

    def step(self):
        dut, now = self.dut, self.cycle

        # Record fence starts and walk-cache lookups at the walk cache's own ports
        if value(self.slice.sf_start_valid):
            self.starts.append((now, FMSG.unpack(value(self.slice.sf_msg))["seq"]))
        if value(self.slice.u_pwc.pwc_lookup_valid):
            self.lookups.append((now, "vs"))
        if value(self.slice.u_pwc.pwc_glookup_valid):
            self.lookups.append((now, "g"))

        # Take acknowledgments in order
        if value(dut.fence_ack):
            if not self.unacked:
                self.error(f"cycle {now}: acknowledgment with no fence outstanding")
            else:
                self.finished = self.unacked.pop(0)

        # Answer every PMA/PMP check with an allow in the next cycle
        dut.pmp_rsp_valid.value = int(bool(self.pending_checks) and self.pending_checks[0] < now)
        if self.pending_checks and self.pending_checks[0] < now:
            self.pending_checks.pop(0)
        if value(dut.pmp_req_valid):
            self.checks.append((now, value(dut.pmp_req_pa)))
            self.pending_checks.append(now)

        # Serve reads in order after a fixed latency, one beat each
        head = self.pending_reads[0] if self.pending_reads and self.pending_reads[0][0] <= now else None
        dut.m_axi_rvalid.value = int(head is not None)
        if head is not None:
            _, read_id, address = head
            dut.m_axi_rid.value = read_id
            dut.m_axi_rdata.value = self.memory.get(address, 0)
            dut.m_axi_rlast.value = 1
            if value(dut.m_axi_rready):
                self.pending_reads.pop(0)
        if value(dut.m_axi_arvalid):
            address = value(dut.m_axi_araddr)
            self.reads.append((now, address))
            self.pending_reads.append((now + READ_LATENCY, value(dut.m_axi_arid), address))
        if value(dut.m_axi_awvalid):
            self.error(f"cycle {now}: AtomicCompare to {value(dut.m_axi_awaddr):#x}, but every leaf has A and D")

        # Take every answer
        dut.fill_ready.value = 1
        if value(dut.fill_valid):
            fill = FILL.unpack(value(dut.fill_msg))
            req = self.outstanding.pop(fill["id"], None)
            if req is None:
                self.error(f"cycle {now}: answer to ID {fill['id']} with nothing outstanding")
            else:
                self.answers.append((now, req, fill))
                self.free_ids.append(fill["id"])

        # Misses
        if self.misses:
            req = self.misses[0]
            dut.miss_valid.value = 1
            dut.miss_msg.value = MISS.pack(**{name: req.get(name, 0) for name, _, _ in MISS.fields})
            if value(dut.miss_ready):
                self.misses.pop(0)
                self.outstanding[req["id"]] = req
                self.accepted[req["id"]] = now
        else:
            dut.miss_valid.value = 0

        # Fences, a timed one first
        fence = self.fence_at.pop(now, None)
        if fence is None and self.fences and now not in self.fence_at:
            fence = self.fences.pop(0)
        dut.fence_valid.value = int(fence is not None)
        if fence is not None:
            dut.fence_msg.value = FMSG.pack(**fence)
            self.unacked.append(fence["seq"])
            fence["sent"] = now

    async def start(self):
        dut = self.dut
        self.drive_idle()
        dut.rst_n.value = 1
        await Timer(2500, unit="ps")
        dut.rst_n.value = 0
        await Timer(2500, unit="ps")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        cocotb.start_soon(self.run())
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        for _ in range(20):
            await FallingEdge(dut.clk)

    async def settle(self, limit=2000):
        for _ in range(limit):
            if not self.misses and not self.outstanding and not self.fences and not self.fence_at \
                    and not self.unacked and not self.pending_reads:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"slice not idle after {limit} cycles: {len(self.misses)} misses waiting, "
                             f"{len(self.outstanding)} open, fences {self.unacked} unacknowledged, timed fences "
                             f"{sorted(self.fence_at)}, reads {self.pending_reads} at cycle {self.cycle}")

    async def walk(self, fields, vpn):
        """Send one miss on an idle slice and return (answer, accept cycle, PTE reads, checks, lookups)."""
        marks = len(self.reads), len(self.checks), len(self.lookups)
        req = self.send_miss(fields, vpn)
        await self.settle()
        accept = self.accepted[req["id"]]
        answer = next(fill for _, sent, fill in self.answers if sent is req)
        return (answer, accept, [a for _, a in self.reads[marks[0]:]], self.checks[marks[1]:],
                self.lookups[marks[2]:])


LEVEL_NAMES = {2: "root pointer", 1: "middle level", 0: "leaf table"}


def neighbours(base, level):
    """Three pages that share the table of one level and differ in that level's index."""
    step = 1 << (9 * level)
    return base, base + step, base + 2 * step


async def lookup_meets_start(bench, number, level, lead, gstage):
    """Fill the walk caches under one context, change the root entry of a page, and start a covering fence
    lead cycles after that page's walk-cache lookup (lead -1, 0 or 1)."""
    stage = "G-stage" if gstage else "single-stage"
    label = f"{stage} {LEVEL_NAMES[level]}, fence start {lead:+d} from the lookup"
    # G-stage leaves need U, since every G-stage access is checked as a U-mode one
    tables = Tables(bench.memory, bench.alloc, root_pages=4 if gstage else 1, user=gstage)
    if gstage:
        fields = dict(space=0, virt=1, vmid=number, asid=0, s1_mode=0, s1_ppn=0, s2_mode=MODE_SV48,
                      s2_ppn=tables.root, s1_pbmte=1, s2_pbmte=1)
        fence_fields = dict(virt=1, gstage=1, vmid=number, type=FENCE_GVMA)
        kind = "g"
    else:
        fields = dict(space=0, virt=0, vmid=0, asid=number, s1_mode=MODE_SV48, s1_ppn=tables.root,
                      s2_mode=0, s2_ppn=0, s1_pbmte=1, s2_pbmte=1)
        fence_fields = dict(use_asid=1, asid=number)
        kind = "vs"

    # Map three pages that share the table of the level under test
    first, second, target = neighbours(0x1200000 * number + 0x3000, level)
    old_ppn = {page: bench.alloc(1) for page in (first, second, target)}
    for page, ppn in old_ppn.items():
        tables.map(page, ppn)

    # Walk the first page in full, which fills every level of the walk cache
    answer, _, reads, _, _ = await bench.walk(fields, first)
    expect = tables.reads(first)
    assert answer["kind"] == KIND_ENTRY and answer["ppn"] == old_ppn[first], f"{label}: first walk answered {answer}"
    assert reads == expect, f"{label}: first walk read {[hex(a) for a in reads]}, not {[hex(a) for a in expect]}"

    # Walk the second page, which must start at the cached table of the level
    answer, accept, reads, _, lookups = await bench.walk(fields, second)
    expect = tables.reads(second, top=level)
    assert answer["kind"] == KIND_ENTRY and answer["ppn"] == old_ppn[second], \
        f"{label}: second walk answered {answer}"
    assert reads == expect, f"{label}: second walk read {[hex(a) for a in reads]}, not the cached-level reads " \
                            f"{[hex(a) for a in expect]}"
    ours = [cycle for cycle, name in lookups if name == kind]
    assert ours, f"{label}: the second walk made no {stage} lookup"
    delay = ours[0] - accept
    bench.log.info(f"{label}: caches filled, lookup {delay} cycles after acceptance")

    # Give the target page a new subtree, so a stale entry would lead to the old one
    stale_reads = tables.reads(target, top=level)
    tables.replace_root_entry(target)
    new_ppn = bench.alloc(1)
    tables.map(target, new_ppn)
    fresh_reads = tables.reads(target)

    # Send the target's miss and time the fence start against its lookup
    marks = len(bench.checks), len(bench.reads), len(bench.lookups), len(bench.starts)
    req = bench.send_miss(fields, target)
    while req["id"] not in bench.accepted:
        await FallingEdge(bench.dut.clk)
    due = bench.accepted[req["id"]] + delay + lead - 1
    assert due > bench.cycle, f"{label}: fence due in cycle {due}, already past at {bench.cycle}"
    fence = bench.send_fence(at=due, **fence_fields)
    while not bench.answers or bench.answers[-1][1] is not req:
        await FallingEdge(bench.dut.clk)
    answer = bench.answers[-1][2]
    await bench.settle()

    # Prove the meeting from the lookup and the start at the walk cache's ports
    lookups = [cycle for cycle, name in bench.lookups[marks[2]:] if name == kind]
    starts = [cycle for cycle, seq in bench.starts[marks[3]:] if seq == fence["seq"]]
    assert lookups and starts, f"{label}: lookups {lookups}, starts {starts}"
    assert starts[0] - lookups[0] == lead, \
        f"{label}: fence {fence['seq']} started in cycle {starts[0]}, lookup in cycle {lookups[0]}"

    # Check every PTE access of the walk against the tables it may use
    # A lookup compared in the start cycle or later must miss the removed entry, so the walk can only begin
    # at the root. Only a lookup compared before the start may still take the cached table.
    checks = [address for cycle, address in bench.checks[marks[0]:] if cycle > lookups[0]]
    reads = [address for cycle, address in bench.reads[marks[1]:] if cycle > lookups[0]]
    allowed = [fresh_reads] if lead <= 0 else [fresh_reads, stale_reads]
    for name, seen in (("PTE checks", checks), ("PTE reads", reads)):
        assert any(seen == walk[:len(seen)] for walk in allowed), \
            f"{label}: {name} {[hex(x) for x in seen]} follow none of {[[hex(x) for x in w] for w in allowed]}"
    if lead == 0:
        assert checks, f"{label}: the walk made no PTE access before it was abandoned, so the case cannot " \
                       "tell which table its lookup chose"
    assert answer["kind"] == KIND_RETRY or (answer["kind"] == KIND_ENTRY and answer["ppn"] in (
        {new_ppn} if lead <= 0 else {new_ppn, old_ppn[target]})), f"{label}: answered {answer}"
    bench.log.info(f"{label}: lookup in cycle {lookups[0]}, fence {fence['seq']} start in cycle {starts[0]}, "
                   f"PTE checks {[hex(x) for x in checks]}, reads {[hex(x) for x in reads]} (root entry "
                   f"{fresh_reads[0]:#x}, cached table {stale_reads[0]:#x}), answer kind {answer['kind']}")

    # Walk the page again after done, which must read every level of the new subtree
    answer, _, reads, _, _ = await bench.walk(fields, target)
    assert answer["kind"] == KIND_ENTRY and answer["ppn"] == new_ppn and answer["size"] == SIZE_4K, \
        f"{label}: walk after done answered {answer}, not ppn {new_ppn:#x}"
    assert reads == fresh_reads, \
        f"{label}: walk after done read {[hex(a) for a in reads]}, not {[hex(a) for a in fresh_reads]}"
    assert not bench.errors, f"{label}: {bench.errors[0]}"


async def run_levels(dut, gstage):
    bench = WalkBench(dut)
    await bench.start()
    number = 1
    for level in (2, 1, 0):
        for lead in (-1, 0, 1):
            await lookup_meets_start(bench, number, level, lead, gstage)
            number += 1


@cocotb.test()
async def test_vs_lookup_meets_fence_start(dut):
    """A single-stage Sv48 walk looks up the non-leaf cache one cycle before, in and one cycle after the start
    of an SFENCE.VMA of its ASID, with the deepest cached pointer at each level. From the start on, the walk
    must begin at the root and never read through the removed pointer."""
    await run_levels(dut, gstage=False)


@cocotb.test()
async def test_gnode_lookup_meets_fence_start(dut):
    """A G-stage-only Sv48x4 walk looks up the G-stage non-leaf cache one cycle before, in and one cycle after
    the start of an HFENCE.GVMA of its VMID, with the deepest cached pointer at each level."""
    await run_levels(dut, gstage=True)


def test_slice_pwc():
    """Build the slice walk testbench with its bound checkers and the walk-cache fence twin, and run it."""
    from bsw_runner import REPO, build_root, read_filelist, run
    slice_units = ("common", "chk", "l2", "mshr", "walk", "pwc", "mem", "slice")
    sources = [path for path in read_filelist("bsw_full.f") if path.parent.name in slice_units]
    sources.append(HERE / "bsw_slice_walk_tb.v")

    # Fail rather than run without the checkers and the twins of the slice fence proofs
    sva_names = ["bsw_l2_sva.sv", "bsw_mshr_sva.sv", "bsw_bind_l2.sv", "bsw_walk_sva.sv", "bsw_walk_engine_sva.sv",
                 "bsw_walk_ad_sva.sv", "bsw_mem_sva.sv", "bsw_pwc_sva.sv", "bsw_bind_walk.sv",
                 "bsw_contract_slice.sv", "bsw_contract_mem.sv", "bsw_bind_contract_mem.sv",
                 "bsw_formal_twin_l2_fence.sv", "bsw_formal_twin_walk_fence.sv", "bsw_formal_twin_pwc_fence.sv",
                 "bsw_formal_twin_l2_stamp.sv", "bsw_formal_twin_l2_fenced.sv", "bsw_formal_twin_mshr_stamp.sv",
                 "bsw_formal_twin_bind_fence.sv"]
    sva = [REPO / "rtl" / "sva" / name for name in sva_names] + [HERE / "bsw_slice_walk_bind.sv"]
    missing = [path.name for path in sva if not path.exists()]
    assert not missing, f"slice checkers missing: {missing}"
    run_dir = build_root() / "slice_pwc_run"
    run_dir.mkdir(parents=True, exist_ok=True)
    path = os.pathsep.join(filter(None, [str(HERE), str(HERE.parents[1]), os.environ.get("PYTHONPATH", "")]))
    run("slice_walk", "bsw_slice_walk_tb", sources + sva, "test_slice_pwc", parameters=PARAMS,
        test_dir=str(run_dir), extra_env={"PYTHONPATH": path}, build_args=["-CFLAGS", "-O0"])
