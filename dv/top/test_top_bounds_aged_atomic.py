"""A/D update turns under the aged hold"""

import cocotb
import pyuvm

from top_build import run_top
from test_top_ad import ADUE_ON
from test_top_age import ASID, STALLED_SLICE, AgeTest
from model.pagetable import MODE_SV39
from env.bsw_config import ACC_READ, ACC_WRITE, PRIV_S
from env.bsw_core import CoreRequest

STREAM_LENGTH = 120
STALLED_PORT = 1
WRITE_PORT = 3
STREAM_HART = 1
HOLD_TIMEOUT = 6000
SLOW_ATOMIC = 5000


class AtomicUnderAgedHold(AgeTest):
    """Raise the aged hold with a stalled walk under a fence stream, then run an A/D update turn while it is high.

    Fences of the stream wait accepted in their queue while the hold is raised. An AtomicCompare may rise
    then, and the done of those fences waits until it has completed.
    """

    atomic_cycles = None

    async def until(self, condition, label, timeout):
        start = self.edge
        while not condition():
            if self.edge - start > timeout:
                raise AssertionError(f"{label}: not reached within {timeout} cycles")
            await self.edges(1)

    async def scenario(self):
        self.setup_watch()
        table = self.single_table(MODE_SV39)
        stalled = self.pages_of(table, STALLED_SLICE, 1, 0x4000_0000, dict(r=1, w=1))[0]
        clean = self.pages_of(table, 1 - STALLED_SLICE, 1, 0x8000_0000, dict(r=1, w=1, d=0))[0]
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=table.atp(ASID), menvcfg=ADUE_ON)
        held = self.env.slices[STALLED_SLICE].memory
        other = self.env.slices[1 - STALLED_SLICE].memory

        # Hold one walk on the stalled slice and stream local fences until it ages
        held.hold_every()
        stuck = CoreRequest(va=stalled | 0x10, priv=PRIV_S, acc=ACC_READ)
        self.send(STALLED_PORT, [stuck])
        await self.edges(40)
        stream = cocotb.start_soon(self.fence_stream(STREAM_HART, STREAM_LENGTH))
        await self.until(lambda: self.aged_run > 0, "aged hold raised", HOLD_TIMEOUT)
        waiting = [item for item in self.stream if item.accept_edge is not None and item.done_edge is None]
        self.logger.info(f"edge {self.edge}: aged hold raised with {self.accepted()} stream fences accepted, "
                         f"{len(waiting)} of them not done")

        # Store to a clean page of the other slice, so that its update runs a turn under the hold
        if self.atomic_cycles is not None:
            other.delay_atomic(self.atomic_cycles, self.atomic_cycles)
        write = CoreRequest(va=clean | 0x20, priv=PRIV_S, acc=ACC_WRITE)
        self.send(WRITE_PORT, [write])
        await self.until(lambda: other.atomic_log, "AtomicCompare presented", HOLD_TIMEOUT)
        record = other.atomic_log[0]
        self.logger.info(f"edge {self.edge}: {record} presented at edge {record.present_edge}, aged hold high "
                         f"for {self.aged_run} cycles")
        self.expect(self.aged_run > 0, "the aged hold fell before the AtomicCompare was presented")

        # Let the stalled walk finish, which drops the hold
        held.release_every()
        await self.until(lambda: self.aged_run == 0, "aged hold dropped", HOLD_TIMEOUT)
        drop = self.edge
        self.logger.info(f"edge {drop}: aged hold dropped, AtomicCompare outstanding: {record.end_edge is None}")

        # Wait for every fence and both requests
        await stream
        timeout = (self.atomic_cycles or 0) + 8000
        for item in self.stream:
            await self.wait_fence(item, timeout)
        await self.wait_answer(write, timeout)
        await self.wait_answer(stuck, timeout)
        await self.drain()

        # Require every fence open at the update's AW to be done after the update has completed
        self.logger.info(f"{record} ended at edge {record.end_edge}, {record.end_edge - drop} cycles after the "
                         f"hold dropped")
        self.expect(self.aged_rises > 0, "the aged hold never rose")
        open_at_aw = [item for item in self.stream if item.accept_edge is not None
                      and item.accept_edge < record.present_edge < item.done_edge]
        for item in open_at_aw:
            counted = item.done_edge - item.accept_edge - self.held_between(item.accept_edge, item.done_edge)
            self.logger.info(f"{item}: accepted {item.accept_edge}, done {item.done_edge}, {counted} cycles "
                             f"without the aged hold")
            self.expect(item.done_edge > record.end_edge,
                        f"{item} done at edge {item.done_edge}, before the update ended at edge {record.end_edge}")
        self.expect(open_at_aw, "no accepted fence was waiting when the update was presented")


@pyuvm.test()
class AtomicTurnUnderAgedHold(AtomicUnderAgedHold):
    """An update of normal latency runs its turn while accepted fences wait under the aged hold."""


@pyuvm.test()
class SlowAtomicOutlastsAgedHold(AtomicUnderAgedHold):
    """An update that the memory answers 5,000 cycles after its AW is still outstanding when the hold drops."""

    atomic_cycles = SLOW_ATOMIC


def test_top_bounds_aged_atomic():
    run_top(__file__, testcase="AtomicTurnUnderAgedHold", run_name="test_top_bounds_aged_atomic", narrow=True)


def test_top_bounds_aged_atomic_slow():
    run_top(__file__, testcase="SlowAtomicOutlastsAgedHold", run_name="test_top_bounds_aged_atomic_slow",
            narrow=True)
