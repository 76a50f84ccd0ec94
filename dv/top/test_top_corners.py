"""Walk-cache, fence and register corners at the top level"""

import pyuvm
from cocotb.triggers import ClockCycles, Event, First

from top_build import run_top
from model.pagetable import MODE_LEVELS, MODE_SV39, MODE_SV48, SIZE_2M, SIZE_4K, GuestSpace, PageAllocator, PageTable
from env.bsw_config import (
    FENCE_HFENCE_GVMA,
    FENCE_HFENCE_VVMA,
    FENCE_SFENCE_VMA,
    PRIV_S,
    PRIV_U,
    REG_L2_HITS,
    REG_L2_MISSES,
    REG_SHOOT_LAST,
    REG_SHOOT_MAX,
    REG_SLICE_BASE,
    REG_SLICE_STRIDE,
    REG_WALK_READS,
)
from env.bsw_core import CoreRequest
from env.bsw_tests import TopTest

MODE_NAMES = {MODE_SV39: "Sv39", MODE_SV48: "Sv48"}
REGION_PAGES = 512
TABLE_OFFSET_PAGES = 37


class SuperpageGuestSpace(GuestSpace):
    """Guest table storage where every table page has a 2 MiB guest region of its own.

    Each region is mapped by one 2 MiB G-stage leaf, and the table page sits at the same
    offset in every region. A G-stage leaf-cache hit on the wrong region therefore lands on
    another table at the same index, which holds a valid PTE.
    """

    def alloc_table(self, pages=1):
        guest_region = self.guest_allocator.alloc(REGION_PAGES, align=REGION_PAGES)
        host_region = self.host_allocator.alloc(REGION_PAGES, align=REGION_PAGES)
        self.gstage.map(guest_region << 12, host_region << 12, SIZE_2M, r=1, w=1, u=1, cycle=self.cycle)
        for index in range(pages):
            self.memory.add_table_page(host_region + TABLE_OFFSET_PAGES + index)
        return guest_region + TABLE_OFFSET_PAGES


class CornerTest(TopTest):
    def slice_register(self, index, offset):
        return REG_SLICE_BASE + index * REG_SLICE_STRIDE + offset

    def reads_between(self, first, last):
        return [(slice_agent.index, edge, pa) for slice_agent in self.env.slices
                for edge, pa in slice_agent.memory.read_log if first <= edge <= last]

    async def miss_count(self, index):
        hits = await self.reg_read(self.slice_register(index, REG_L2_HITS))
        misses = await self.reg_read(self.slice_register(index, REG_L2_MISSES))
        return hits + misses


@pyuvm.test()
class NestedTablePagesInSuperpages(CornerTest):
    """Nested walks whose guest table pages lie in separate 2 MiB guest regions, cold and from the leaf cache."""

    async def scenario(self):
        for vmid, mode in ((2, MODE_SV39), (3, MODE_SV48)):
            name = f"{MODE_NAMES[mode]} over {MODE_NAMES[mode]}x4"
            gstage = self.gstage_table(mode)
            space = SuperpageGuestSpace(self.memory, gstage, PageAllocator(0x40000, 0xFFFFF), self.table_pages)
            guest = PageTable(space, mode)
            data_gpas = PageAllocator(0x200000, 0x2FFFFF)

            # map three pages under each of three level-1 regions
            bases = [0x1000_0000 + index * 0x4000_0000 for index in range(3)]
            expected = {}
            for base in bases:
                for va in (base + 0x3000, base + 0x4000, base + 0x5000):
                    gpa = data_gpas.alloc() << 12
                    guest.map(va, gpa, SIZE_4K, r=1, w=1, u=0)
                    expected[va] = gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, u=1).pa
            regions = sorted({mapping.va >> 21 for mapping in gstage.mappings if mapping.size == SIZE_2M})
            self.logger.info(f"{name}: {len(regions)} guest table pages, each in its own 2 MiB G-stage leaf")
            await self.set_context(0, vsatp=guest.atp(1), hgatp=gstage.atp(vmid))

            # walk cold, then twice more in other orders so that table pages come from the leaf cache
            rounds = (("cold", [base + 0x3000 for base in bases]),
                      ("warm", [base + 0x4000 for base in reversed(bases)]),
                      ("warm again", [bases[1] + 0x5000, bases[2] + 0x5000, bases[0] + 0x5000]))
            for label, addresses in rounds:
                start = self.edge
                items = [await self.translate(1, va | 0x18, priv=PRIV_S, virt=1) for va in addresses]
                reads = len(self.reads_between(start, self.edge))
                self.logger.info(f"{name} {label}: {len(items)} misses answered with {reads} PTE reads")
                for item in items:
                    want = expected[item.va & ~0xFFF] | (item.va & 0xFFF)
                    seen = None if item.response["fault"] else item.response["pa"]
                    self.expect(seen == want, f"{name} {label}: {item}, expected pa {want:#x}")


@pyuvm.test()
class AddressFenceOutsideWalkRegion(CornerTest):
    """A by-address fence outside the 2 MiB region of a walk in flight leaves the walk running."""

    async def scenario(self):
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency = slice_agent.memory.max_latency = 100
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        asid = 3
        table = self.single_table(MODE_SV39)
        control = table.map(0x4000_0000, self.data_page(1 << 21), SIZE_2M, r=1, w=1)
        target = table.map(0x8000_0000, self.data_page(1 << 21), SIZE_2M, r=1, w=1)
        elsewhere = 0xC000_0000 + 0x20_0000
        await self.set_context(0, satp=table.atp(asid))

        # time the same kind of miss without a fence
        start = self.edge
        item = await self.translate(1, control.va | 0x1238, priv=PRIV_S)
        control_reads = len(self.reads_between(start, item.response_edge))
        expected_reads = MODE_LEVELS[MODE_SV39] - control.level
        self.logger.info(f"miss without a fence: {control_reads} PTE reads in {item.latency} cycles")
        self.expect(control_reads == expected_reads, f"miss without a fence made {control_reads} PTE reads, "
                                                     f"the table needs {expected_reads}")

        # fence another region once the leaf read of the target is on the bus
        leaf_read = Event()
        for slice_agent in self.env.slices:
            slice_agent.memory.watch[target.pte_addresses[0]] = lambda edge: leaf_read.set()
        home = self.cfg.home_slice(target.va)
        misses_before = await self.miss_count(home)
        start = self.edge
        flight = CoreRequest(va=target.va | 0x5678, priv=PRIV_S)
        self.send(1, [flight])
        await First(leaf_read.wait(), ClockCycles(self.dut.clk, 3000))
        self.expect(leaf_read.is_set(), f"the miss never read its leaf PTE at {target.pte_addresses[0]:#x}")
        fence = await self.fence(0, FENCE_SFENCE_VMA, rs1=elsewhere, rs1_x0=False, rs2=asid, rs2_x0=False)
        await self.wait_answer(flight)
        self.logger.info(f"{fence} accepted at edge {fence.accept_edge}, done at {fence.done_edge}; "
                         f"leaf read seen, miss answered at edge {flight.response_edge}")
        self.expect(fence.done_edge < flight.response_edge, "the fence was done only after the walk ended")

        # compare reads and slice accepts with the miss without a fence
        reads = len(self.reads_between(start, flight.response_edge))
        misses = await self.miss_count(home) - misses_before
        self.logger.info(f"miss under the fence: {reads} PTE reads, slice {home} accepted it {misses} times")
        self.expect(reads == control_reads, f"{reads} PTE reads under a fence outside the walk's region, "
                                            f"{control_reads} without it")
        self.expect(misses == 1, f"slice {home} accepted the miss {misses} times, so the walk was retried")
        want = target.translate(flight.va)
        self.expect(not flight.response["fault"] and flight.response["pa"] == want,
                    f"miss under the fence got {flight}, expected pa {want:#x}")


@pyuvm.test()
class SingleStageWalkCacheReuse(CornerTest):
    """A second miss in a 2 MiB region reads only its leaf, because the pointer comes from the walk cache."""

    async def scenario(self):
        for asid, mode in ((4, MODE_SV39), (5, MODE_SV48)):
            name = MODE_NAMES[mode]
            table = self.single_table(mode)
            base = 0x5_4000_0000 if mode == MODE_SV48 else 0x2_4000_0000
            first = table.map(base + 0x2000, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            second = table.map(base + 0x1F_7000, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            await self.set_context(0, satp=table.atp(asid))
            home = self.cfg.home_slice(base)
            counter = self.slice_register(home, REG_WALK_READS)
            await self.reg_write(counter, 0)
            cleared = self.edge

            # miss cold, then on another page of the region
            for label, mapping, expected in (("first", first, MODE_LEVELS[mode]), ("second", second, 1)):
                start = self.edge
                item = await self.translate(1, mapping.va | 0x2A8, priv=PRIV_U)
                reads = [pa for _, _, pa in self.reads_between(start, item.response_edge)]
                self.logger.info(f"{name} {label} miss: {item}, {len(reads)} PTE reads")
                self.expect(len(reads) == expected, f"{name} {label} miss made {len(reads)} PTE reads, "
                                                    f"expected {expected}")
                if label == "second":
                    self.expect(reads == mapping.pte_addresses,
                                f"{name} second miss read {[hex(pa) for pa in reads]}, expected only its leaf "
                                f"{mapping.pte_addresses[0]:#x}")
                want = mapping.translate(item.va)
                self.expect(not item.response["fault"] and item.response["pa"] == want,
                            f"{name} {label} miss got {item}, expected pa {want:#x}")

            # match the counter with the reads the memory model saw
            register = await self.reg_read(counter)
            seen = sum(1 for edge, _ in self.env.slices[home].memory.read_log if edge >= cleared)
            self.logger.info(f"{name}: WALK_READS of slice {home} reads {register}, memory model saw {seen}")
            self.expect(register == seen, f"{name}: WALK_READS of slice {home} reads {register}, "
                                          f"{seen} reads on its AXI port")


@pyuvm.test()
class ShootdownLatencyRegisters(CornerTest):
    """SHOOT_LAST and SHOOT_MAX of every slice after fences, idle and under traffic."""

    async def scenario(self):
        await self.map_identity_sv39()
        slices = range(self.cfg.num_slices)
        for index in slices:
            await self.reg_write(self.slice_register(index, REG_SHOOT_MAX), 0)
        forms = [
            (0, FENCE_SFENCE_VMA, {}),
            (1 % self.cfg.num_harts, FENCE_SFENCE_VMA, dict(rs1=self.sv39_pages[3], rs1_x0=False)),
            (0, FENCE_SFENCE_VMA, dict(rs2=1, rs2_x0=False)),
            (1 % self.cfg.num_harts, FENCE_HFENCE_VVMA, dict(virt=1, vmid=2)),
            (0, FENCE_HFENCE_GVMA, dict(rs2=2, rs2_x0=False, virt=1)),
        ]
        longest = 0
        for busy in (False, True):
            await self.set_broadcast((1 << self.cfg.num_harts) - 1 if busy else 0)
            traffic = []
            if busy:
                traffic = [self.random_traffic(port, 200, self.sv39_pages, max_gap=2)
                           for port in range(self.cfg.num_l1)]
                await self.edges(100)

            # fence, then read both registers of every slice
            for hart, kind, operands in forms:
                if busy:
                    await self.edges(40)
                fence = await self.fence(hart, kind, **operands)
                longest = max(longest, fence.latency)
                for index in slices:
                    last = await self.reg_read(self.slice_register(index, REG_SHOOT_LAST))
                    largest = await self.reg_read(self.slice_register(index, REG_SHOOT_MAX))
                    self.logger.info(f"{fence} done in {fence.latency} cycles (busy {busy}): slice {index} "
                                     f"SHOOT_LAST {last}, SHOOT_MAX {largest}")
                    self.expect(1 <= last <= fence.latency, f"slice {index} SHOOT_LAST {last} after {fence}, "
                                                            f"which took {fence.latency} cycles at the hart port")
                    self.expect(last <= largest <= longest, f"slice {index} SHOOT_MAX {largest}, SHOOT_LAST {last}, "
                                                           f"longest fence so far {longest} cycles")
            await self.stop_traffic(traffic)
            await self.drain()


def test_top_corners():
    run_top(__file__)
