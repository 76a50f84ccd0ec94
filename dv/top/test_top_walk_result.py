"""Fences that meet a walk result at the walk unit's result port"""

import pyuvm
from cocotb.triggers import ClockCycles

from top_build import run_top
from model.pagetable import MODE_SV39, SIZE_4K
from env.bsw_config import FENCE_SFENCE_VMA, PRIV_S
from env.bsw_core import CoreRequest
from env.bsw_hart import FenceCommand, HartItemSeq
from env.bsw_pins import read_int
from env.bsw_tests import TopTest

ASID = 6
IDLE_ASID = 61
LATENCY = 8
KIND_NAMES = {0: "entry", 1: "fault", 2: "retry", 3: "unknown"}
RELATIONS = ("before load", "held", "taken")


class WalkResultTest(TopTest):
    """Places a covering fence's finish on one cycle of the walk result port of the last slice.

    Walk A has a miss from every port joined to it, so the MSHR is busy waking its waiters while
    walk B, released one cycle later, waits at the port.
    """

    window = ()
    relation = None

    def setup_watch(self, slice_index):
        self.watched = slice_index
        self.meets = {name: [] for name in RELATIONS}
        self.finishes = []
        self.loads = []
        self.last = (0, 0)
        self.natural = ()
        self.env.pins.edge_hooks.append(self.watch)

    def port_bit(self, handle, width=1):
        return (read_int(handle) >> (self.watched * width)) & ((1 << width) - 1)

    def watch(self, edge):
        if self.env.pins.in_reset:
            return
        valid = self.port_bit(self.dut.obs_walk_rsp_valid)
        ready = self.port_bit(self.dut.obs_walk_rsp_ready)
        finish = self.port_bit(self.dut.obs_walk_fence_finish)
        kind = KIND_NAMES[self.port_bit(self.dut.obs_walk_rsp_kind, 2)]
        last_valid, last_ready = self.last

        # note a result that is new at the port, and a finish in the cycle before it
        # An abandoned walk shows its RETRY before the walk could have ended, so only a result shown
        # when the walk ends unfenced counts.
        if valid and (not last_valid or last_ready):
            self.loads.append(edge)
            if self.finishes and self.finishes[-1] == edge - 1 and edge in self.natural:
                self.meet("before load", edge - 1, kind)

        # sort a finish by what the port holds in its cycle
        if finish:
            self.finishes.append(edge)
            if valid and ready:
                self.meet("taken", edge, kind)
            elif valid and last_valid and not last_ready:
                self.meet("held", edge, kind)
        self.last = (valid, ready)

    def meet(self, name, edge, kind):
        self.meets[name].append(edge)
        self.logger.info(f"edge {edge}: fence finish at slice {self.watched} meets the result port "
                         f"({name}, {kind} result shown)")

    def first_after(self, edges, start):
        return next((edge for edge in edges if edge > start), None)

    async def wait_until(self, edge):
        while self.edge < edge:
            await ClockCycles(self.dut.clk, 1)

    def pair_in_slice(self, step):
        """Map walk A and walk B, two 4 KiB pages of one fresh 2 MiB region of the watched slice."""
        va = 0x6000_0000 + step * 0x20_0000
        while self.cfg.home_slice(va) != self.watched:
            va += 0x20_0000
            step += 1
        first = self.table.map(va + 0x1000, self.data_page(), SIZE_4K, r=1, w=1)
        second = self.table.map(va + 0x5000, self.data_page(), SIZE_4K, r=1, w=1)
        return step + 1, first, second

    async def race(self, step, offset, asid):
        """Hold both leaf reads, present an SFENCE.VMA of asid and release the reads offset cycles after it.

        Returns the next region step, the fence, the two mappings, the release edge and every request.
        """
        memory = self.env.slices[self.watched].memory
        step, first, second = self.pair_in_slice(step)
        leaves = (first.pte_addresses[0], second.pte_addresses[0])
        for pa in leaves:
            memory.hold(pa)

        # send A from every port and B from port 0, then wait for both leaf reads
        items = []
        for port in range(self.cfg.num_l1):
            items += self.send(port, [CoreRequest(va=first.va | (8 * port), priv=PRIV_S)])
        items += self.send(0, [CoreRequest(va=second.va | 0x40, priv=PRIV_S)])
        for _ in range(400):
            held = {entry[0] for entry in memory.held_reads}
            if all(pa in held for pa in leaves):
                break
            await self.edges(1)
        self.expect(all(pa in {entry[0] for entry in memory.held_reads} for pa in leaves),
                    f"step {step}: the leaf reads of {first.va:#x} and {second.va:#x} were never issued")
        await self.edges(20)

        # replace both leaves, then fence and release the walks around the fence
        if asid == ASID:
            self.table.remap(first, self.now(), pa=self.data_page())
            self.table.remap(second, self.now(), pa=self.data_page())

        # present the fence late by its gap when the release must come first
        gap = max(0, -offset)
        fence = FenceCommand(kind=FENCE_SFENCE_VMA, rs2=asid, rs2_x0=False, gap=gap)
        issued = self.issued = self.edge
        await HartItemSeq(items=[fence]).start(self.env.harts[0].sequencer)
        release = issued + self.lead + gap + offset
        await self.wait_until(release)
        if self.answer is not None:
            self.natural = (release + self.answer, release + self.answer + 1)
        memory.release(leaves[0])
        await self.edges(1)
        memory.release(leaves[1])
        await self.wait_fence(fence)
        if fence.present_edge != issued + self.lead + gap:
            self.logger.info(f"step {step}: fence presented at edge {fence.present_edge}, "
                             f"{fence.present_edge - issued - gap} cycles after it was issued")
        for item in items:
            await self.wait_answer(item)
        return step, fence, first, second, release, items

    async def check_after_done(self, label, fence, mappings, items):
        """Every answer after done and a fresh read on every port must give the model's new page."""
        for item in items:
            want = [mapping for mapping in mappings if mapping.va >> 12 == item.va >> 12][0].translate(item.va)
            if item.response_edge > fence.done_edge:
                self.expect(not item.response["fault"] and item.response["pa"] == want,
                            f"{label}: {item} answered after done at edge {fence.done_edge}, "
                            f"expected pa {want:#x}")
        for mapping in mappings:
            for port in range(self.cfg.num_l1):
                again = await self.translate(port, mapping.va | 0x80, priv=PRIV_S)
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

        # time the fence finish and A's first cycle at the port with a fence that covers nothing
        self.lead = 1
        self.answer = None
        step, fence, first, second, release, items = await self.race(0, 40, IDLE_ASID)
        finish = self.first_after(self.finishes, fence.present_edge)
        shown = self.first_after(self.loads, release)
        self.expect(finish is not None and shown is not None,
                    f"calibration saw no fence finish ({finish}) or no walk result ({shown}) at slice "
                    f"{self.watched}")
        if finish is None or shown is None:
            return
        reach = finish - fence.present_edge
        answer = shown - release
        self.answer = answer
        self.lead = fence.present_edge - self.issued
        self.logger.info(f"calibration: fence finishes {reach} cycles after it is presented, walk A reaches "
                         f"the port {answer} cycles after its leaf read is released")
        await self.check_after_done("calibration", fence, (first, second), items)
        for name in RELATIONS:
            self.meets[name].clear()

        # place the finish at each offset of the window from A's first cycle at the port
        for target in self.window:
            offset = reach - answer - target
            step, fence, first, second, release, items = await self.race(step, offset, ASID)
            shown = self.first_after(self.loads, release)
            finish = self.first_after(self.finishes, fence.present_edge)
            self.logger.info(f"target {target:+d}: release at edge {release}, A shown at edge {shown}, "
                             f"finish at edge {finish}, done at edge {fence.done_edge}")
            await self.check_after_done(f"target {target:+d}", fence, (first, second), items)
            await self.edges(30)

        # prove that the relation under test happened
        counts = {name: len(edges) for name, edges in self.meets.items()}
        self.logger.info(f"fence finishes that met the result port: {counts}")
        self.expect(counts[self.relation] > 0,
                    f"no covering fence finished {self.relation} at the result port of slice {self.watched}")


@pyuvm.test()
class FenceFinishBeforeResultLoad(WalkResultTest):
    """A covering fence finishes in the cycle before a walk result reaches the result port."""

    window = (-3, -2, -1, 0, 1)
    relation = "before load"


@pyuvm.test()
class FenceFinishOnHeldResult(WalkResultTest):
    """A covering fence finishes while the result port holds a walk result that the MSHR is not ready for."""

    window = (1, 2, 3, 4, 5, 6)
    relation = "held"


@pyuvm.test()
class FenceFinishInResultTake(WalkResultTest):
    """A covering fence finishes in the cycle in which the MSHR takes a walk result."""

    window = (-1, 0, 1, 4, 5, 6, 7)
    relation = "taken"


def test_top_walk_result():
    run_top(__file__)
