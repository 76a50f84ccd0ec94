"""Fence starts swept across the L2 fill of a walk result"""

import pyuvm
from cocotb.triggers import ClockCycles

from top_build import run_top
from model.pagetable import MODE_SV39, SIZE_2M, SIZE_4K, SIZE_BYTES
from model.refmodel import Outcome, Request, predict
from env.bsw_config import FENCE_SFENCE_VMA, PRIV_S
from env.bsw_core import CoreRequest
from env.bsw_hart import FenceCommand, HartItemSeq
from env.bsw_pins import read_int
from env.bsw_tests import TopTest

ASID = 7
IDLE_ASID = 62
LATENCY = 8
FENCE_HART = 0
MISS_PORT = 2
TARGETS = (-2, -1, 0, 1, 2)
FORMS = (
    ("by ASID over a 4 KiB page", SIZE_4K, lambda va: dict(rs2=ASID, rs2_x0=False)),
    ("by address over a 2 MiB page", SIZE_2M, lambda va: dict(rs1=va, rs1_x0=False)),
    ("by address over a 4 KiB page", SIZE_4K, lambda va: dict(rs1=va, rs1_x0=False)),
)


def idle_fence(va):
    return dict(rs2=IDLE_ASID, rs2_x0=False)


def outcome_of(item):
    response = item.response
    return Outcome.from_response(response["pa"], response["pbmt"], response["fault"], response["cause"],
                                 response["gpa"], response["implicit"], response["implicit_write"])


@pyuvm.test()
class FenceStartAcrossFill(TopTest):
    """Start an SFENCE.VMA of hart 0 at the home slice in the cycles around the L2 fill of a miss of hart 1.

    The miss's leaf read is held until the PTE has been rewritten, so its walk result carries the old
    PTE, and the release is placed so that the fence starts from two cycles before the fill's P2 cycle
    to two cycles after it, in each slice and for each fence form. After done, every port must get the
    reference model's new translation.
    """

    def watch(self, edge):
        if self.env.pins.in_reset:
            return
        starts = read_int(self.dut.obs_fence_start)
        fills = read_int(self.dut.obs_fill_p2)
        if not (starts or fills) or self.watched is None:
            return
        slice_index, vpn = self.watched
        start = (starts >> slice_index) & 1
        fill = (fills >> slice_index) & 1
        if fill:
            p2_vpn = (read_int(self.dut.obs_fill_p2_vpn) >> (slice_index * self.vpn_width)) & self.vpn_mask
            fill = p2_vpn == vpn
        if start:
            self.start_edges.append(edge)
        if fill:
            self.fill_edges.append(edge)
        if start and fill:
            self.meetings += 1
            self.logger.info(f"edge {edge}: fence start meets the fill of {vpn << 12:#x} in its P2 cycle at "
                             f"slice {slice_index} ({self.meetings} so far)")

    def first_after(self, edges, start):
        return next((edge for edge in edges if edge > start), None)

    async def wait_until(self, edge):
        while self.edge < edge:
            await ClockCycles(self.dut.clk, 1)

    def page_in_slice(self, slice_index, size):
        """Map a page in a fresh 2 MiB region homed at slice_index."""
        while True:
            region = 0x7000_0000 + self.region * 0x20_0000
            self.region += 1
            if self.cfg.home_slice(region) == slice_index:
                break
        va = region if size == SIZE_2M else region + 0x3000
        return self.table.map(va, self.data_page(SIZE_BYTES[size]), size, r=1, w=1)

    async def race(self, slice_index, size, fence_fields, offset, covering):
        """Hold the leaf read of a miss, rewrite the PTE, and release the read offset cycles after the fence.

        Returns the mapping, the fence, the release edge and the miss.
        """
        memory = self.env.slices[slice_index].memory
        mapping = self.page_in_slice(slice_index, size)
        leaf = mapping.pte_addresses[0]
        memory.hold(leaf)
        miss = CoreRequest(va=mapping.va | (0x1_2048 if size == SIZE_2M else 0x48), priv=PRIV_S)
        self.watched = (slice_index, (miss.va >> 12) & self.vpn_mask)
        self.start_edges.clear()
        self.fill_edges.clear()
        self.send(MISS_PORT, [miss])

        # wait for the leaf read, then rewrite the leaf so that the held beat is stale
        for _ in range(400):
            if any(entry[0] == leaf for entry in memory.held_reads):
                break
            await self.edges(1)
        self.expect(any(entry[0] == leaf for entry in memory.held_reads),
                    f"the leaf read of {mapping.va:#x} at slice {slice_index} was never issued")
        await self.edges(20)
        if covering:
            self.table.remap(mapping, self.now(), pa=self.data_page(SIZE_BYTES[size]))

        # present the fence, late by its gap when the release must come first
        gap = max(0, -offset)
        fence = FenceCommand(kind=FENCE_SFENCE_VMA, gap=gap, **fence_fields(miss.va))
        issued = self.issued = self.edge
        await HartItemSeq(items=[fence]).start(self.env.harts[FENCE_HART].sequencer)
        release = issued + self.lead + gap + offset
        await self.wait_until(release)
        memory.release(leaf)
        await self.wait_fence(fence)
        await self.wait_answer(miss)
        if fence.present_edge != issued + self.lead + gap:
            self.logger.info(f"fence presented at edge {fence.present_edge}, "
                             f"{fence.present_edge - issued - gap} cycles after it was issued")
        return mapping, fence, release, miss

    def expected(self, item):
        context = self.scoreboard.contexts[item.port // 2].at(item.accept_edge)
        return predict(Request(va=item.va, priv=item.priv, acc=item.acc), context, self.memory, None,
                       self.platform.deny)

    async def check_after_done(self, label, mapping, fence, miss):
        """The miss if answered after done, and a fresh read on every port, must give the model's translation."""
        wrong = []
        if miss.response_edge > fence.done_edge:
            want = self.expected(miss)
            if outcome_of(miss) != want:
                wrong.append(f"{miss}, expected {want}")
        reads = [(port, CoreRequest(va=mapping.va | 0x80, priv=PRIV_S)) for port in range(self.cfg.num_l1)]
        for item in await self.run_batch(reads):
            want = self.expected(item)
            if want.fault or want.pa != mapping.translate(item.va) or outcome_of(item) != want:
                wrong.append(f"{item}, expected {want}")
        self.expect(not wrong, f"{label}: {len(wrong)} answers after done at edge {fence.done_edge} differ from "
                               f"the model: {wrong[:3]}")

    async def calibrate(self, size):
        """Time the fence start and the fill's P2 cycle with a fence of another ASID."""
        mapping, fence, release, miss = await self.race(0, size, idle_fence, 40, False)
        start = self.first_after(self.start_edges, fence.present_edge)
        fill = self.first_after(self.fill_edges, release)
        self.expect(start is not None and fill is not None,
                    f"calibration saw no fence start ({start}) or no fill in P2 ({fill}) at slice 0")
        if start is None or fill is None:
            return None
        await self.check_after_done("calibration", mapping, fence, miss)
        self.lead = fence.present_edge - self.issued
        return start - fence.present_edge, fill - release

    async def scenario(self):
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency = slice_agent.memory.max_latency = LATENCY
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        self.vpn_width = len(self.dut.obs_fill_p2_vpn) // self.cfg.num_slices
        self.vpn_mask = (1 << self.vpn_width) - 1
        self.table = self.single_table(MODE_SV39)
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=self.table.atp(ASID))
        await self.set_space([0] * self.cfg.num_harts)
        await self.set_broadcast((1 << self.cfg.num_harts) - 1)
        self.region = 0
        self.watched = None
        self.start_edges = []
        self.fill_edges = []
        self.meetings = 0
        self.lead = 1
        self.env.pins.edge_hooks.append(self.watch)

        relations = {}
        for name, size, fence_fields in FORMS:
            timing = await self.calibrate(size)
            if timing is None:
                return
            reach, answer = timing
            self.logger.info(f"{name}: the fence starts {reach} cycles after it is presented, the fill reaches P2 "
                             f"{answer} cycles after the leaf read is released")

            # sweep the start over the cycles around the fill's P2 cycle, in every slice
            for slice_index in range(self.cfg.num_slices):
                for target in TARGETS:
                    label = f"{name}, slice {slice_index}, target {target:+d}"
                    before = self.meetings
                    mapping, fence, release, miss = await self.race(slice_index, size, fence_fields,
                                                                    reach - answer - target, True)
                    start = self.first_after(self.start_edges, fence.present_edge)
                    fill = self.first_after(self.fill_edges, release)
                    relation = None if start is None or fill is None else start - fill
                    relations[relation] = relations.get(relation, 0) + 1
                    self.logger.info(f"{label}: start at edge {start}, fill in P2 at edge {fill}, "
                                     f"done at edge {fence.done_edge}, miss answered at edge {miss.response_edge}, "
                                     f"{self.meetings - before} meetings")
                    await self.check_after_done(label, mapping, fence, miss)
                    await self.edges(20)

        # prove that some fence start met a fill in its P2 cycle
        self.logger.info(f"fence start minus fill P2 edge, by count: {relations}")
        self.logger.info(f"fence starts that met the fill in its P2 cycle: {self.meetings}")
        self.expect(self.meetings > 0, "no fence start met the fill of its page in the fill's P2 cycle")


def test_top_fence_timing():
    run_top(__file__)
