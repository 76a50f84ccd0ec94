"""Fence starts that meet a walk's pointer check"""

import pyuvm
from cocotb.triggers import ClockCycles

from top_build import run_top
from model.pagetable import MODE_SV39, SIZE_4K
from env.bsw_config import FENCE_SFENCE_VMA, PRIV_S
from env.bsw_core import CoreRequest
from env.bsw_hart import FenceCommand, HartItemSeq
from env.bsw_pins import read_int
from env.bsw_tests import TopTest

ASID = 9
IDLE_ASID = 62
LATENCY = 8
WINDOW = (-2, -1, 0, 1, 2)


@pyuvm.test()
class FenceStartAtPointerCheck(TopTest):
    """An ASID fence starts in the cycle in which a walk's level-1 pointer read returns.

    The engine checks that pointer, and asks to cache it, in the cycle after the read returns, which
    is the cycle in which it judges the start. Software gave the 2 MiB region a new leaf table before
    the fence, so no walk may use the old pointer after done, from the walk cache or otherwise.
    """

    def setup_watch(self, slice_index):
        self.watched = slice_index
        self.starts = []
        self.returns = []
        self.env.pins.edge_hooks.append(self.watch)

    def watch(self, edge):
        if self.env.pins.in_reset:
            return
        walk = self.cfg.num_walk
        if (read_int(self.dut.obs_fence_start) >> self.watched) & 1:
            self.starts.append(edge)
        if (read_int(self.dut.obs_read_done) >> (self.watched * walk)) & ((1 << walk) - 1):
            self.returns.append(edge)

    def first_after(self, edges, start):
        return next((edge for edge in edges if edge > start), None)

    async def wait_until(self, edge):
        while self.edge < edge:
            await ClockCycles(self.dut.clk, 1)

    def region_in_slice(self, step):
        """Map two 4 KiB pages of one fresh 2 MiB region of the watched slice."""
        va = 0x7000_0000 + step * 0x20_0000
        while self.cfg.home_slice(va) != self.watched:
            va += 0x20_0000
            step += 1
        first = self.table.map(va + 0x1000, self.data_page(), SIZE_4K, r=1, w=1)
        second = self.table.map(va + 0x3000, self.data_page(), SIZE_4K, r=1, w=1)
        return step + 1, va, first, second

    def new_leaf_table(self, va):
        """Point the region of va at a new level-0 table and map both pages there to new pages."""
        self.table.new_table(va, 0, self.now())
        first = self.table.map(va + 0x1000, self.data_page(), SIZE_4K, r=1, w=1, cycle=self.now())
        second = self.table.map(va + 0x3000, self.data_page(), SIZE_4K, r=1, w=1, cycle=self.now())
        return first, second

    async def race(self, step, offset, asid):
        """Hold the pointer read of a walk, fence asid and release the read offset cycles after the start."""
        memory = self.env.slices[self.watched].memory
        step, va, first, second = self.region_in_slice(step)
        pointer = self.table.pte_address(first.va, 1)
        memory.hold(pointer)
        item = self.send(0, [CoreRequest(va=first.va | 0x8, priv=PRIV_S)])[0]
        for _ in range(400):
            if pointer in {entry[0] for entry in memory.held_reads}:
                break
            await self.edges(1)
        self.expect(pointer in {entry[0] for entry in memory.held_reads},
                    f"step {step}: the pointer read of {first.va:#x} was never issued")
        await self.edges(20)

        # give the region a new leaf table before the fence, as software must for a pointer change
        if asid == ASID:
            first, second = self.new_leaf_table(va)

        # present the fence late by its gap when the release must come first
        gap = max(0, -offset)
        fence = FenceCommand(kind=FENCE_SFENCE_VMA, rs2=asid, rs2_x0=False, gap=gap)
        issued = self.edge
        await HartItemSeq(items=[fence]).start(self.env.harts[0].sequencer)
        release = issued + self.lead + gap + offset
        await self.wait_until(release)
        memory.release(pointer)
        await self.wait_fence(fence)
        if fence.present_edge != issued + self.lead + gap:
            self.logger.info(f"step {step}: fence presented at edge {fence.present_edge}, "
                             f"{fence.present_edge - issued - gap} cycles after it was issued")
        await self.wait_answer(item)
        return step, fence, first, second, item, release

    async def check_after_done(self, label, fence, mappings, items):
        """Every answer after done and a fresh read of both pages on every port must give the new pages."""
        for item in items:
            want = [mapping for mapping in mappings if mapping.va >> 12 == item.va >> 12][0].translate(item.va)
            if item.response_edge > fence.done_edge:
                self.expect(not item.response["fault"] and item.response["pa"] == want,
                            f"{label}: {item} answered after done at edge {fence.done_edge}, expected pa {want:#x}")
        for mapping in reversed(mappings):
            for port in range(self.cfg.num_l1):
                again = await self.translate(port, mapping.va | 0x40, priv=PRIV_S)
                want = mapping.translate(again.va)
                self.expect(not again.response["fault"] and again.response["pa"] == want,
                            f"{label}: {again} after done, expected pa {want:#x}")

    async def scenario(self):
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency = slice_agent.memory.max_latency = LATENCY
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        self.table = self.single_table(MODE_SV39)
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=self.table.atp(ASID))
        await self.set_space([0] * self.cfg.num_harts)
        await self.set_broadcast((1 << self.cfg.num_harts) - 1)
        self.setup_watch(self.cfg.num_slices - 1)

        # time the start after presentation and the pointer's return after release with a fence of another ASID
        self.lead = 1
        step, fence, first, second, item, release = await self.race(0, 40, IDLE_ASID)
        start = self.first_after(self.starts, fence.present_edge - 1)
        back = self.first_after(self.returns, release - 1)
        self.expect(start is not None and back is not None,
                    f"calibration saw no fence start ({start}) or no pointer return ({back})")
        if start is None or back is None:
            return
        self.lead = fence.present_edge - (release - 40 - self.lead)
        reach = start - fence.present_edge
        answer = back - release
        self.logger.info(f"calibration: the start comes {reach} cycles after presentation, the pointer "
                         f"returns {answer} cycles after its release")

        # release the pointer so that it returns at each offset of the window from the start
        met = 0
        for target in WINDOW:
            offset = reach - answer + target
            step, fence, first, second, item, release = await self.race(step, offset, ASID)
            start = self.first_after(self.starts, fence.present_edge - 1)
            back = self.first_after(self.returns, start - 8) if start is not None else None
            self.logger.info(f"target {target:+d}: start at edge {start}, pointer back at edge {back}, "
                             f"done at edge {fence.done_edge}")
            if start is not None and back == start:
                met += 1
            await self.check_after_done(f"target {target:+d}", fence, (first, second), [item])
            await self.edges(30)
        self.expect(met > 0, "no fence start met the cycle in which the pointer returned")


def test_top_taint():
    run_top(__file__)
