"""Sequence-number limit at the top level"""

import bisect

import cocotb
import pyuvm

from top_build import run_top
from model.pagetable import MODE_SV39, SIZE_4K
from env.bsw_config import ACC_READ, FENCE_SFENCE_VMA, PRIV_S, PRIV_U
from env.bsw_core import CoreRequest
from env.bsw_pins import read_int
from env.bsw_tests import TopTest

STREAM_FENCES = 160
ASID = 1
IDLE_ASID = 7
STALLED_SLICE = 1
FLAG_HOLD_CYCLES = 400
STALL_LIMIT_CYCLES = 6000
QUIET_LIMIT_CYCLES = 1500

# Terms of the answer bound for these tests: Sv39 single stage with A and D set, reads of 60 to 120
# cycles, PMA/PMP answers within 6 cycles, core stalls of up to 16 cycles and fence latency D of 128
LAT_READ = 120
LAT_PMP = 6
CORE_STALL = 16
FENCE_LATENCY = 128
WALK_READS = 3


def recovery_figures(cfg):
    """Return the fence figure and the request figure of the interface specification's recovery rules.

    A presented fence is done within 2 * D + 2 cycles, not counting cycles with the aged hold raised.
    A request is answered within 2 * Ttry + 16 * S of the cycle in which its slice's reads are answered
    within Lr again.
    """
    walk = WALK_READS * (LAT_PMP + 2 * LAT_READ + 8)
    entry_walks = -(-(cfg.num_l1 + 8) // cfg.num_walk)
    issue_walks = -(-cfg.sizes["MSHR_ENTRIES"] // cfg.num_walk)
    attempt = (entry_walks + 2 * issue_walks + 2) * walk + 386
    return 2 * FENCE_LATENCY + 2, 2 * attempt + 16 * CORE_STALL


class AgeTest(TopTest):
    """Stalls the R channel of one slice under a stream of local fences and watches the aged hold."""

    def setup_watch(self):
        self.aged_edges = []
        self.fall_edges = []
        self.net_aged_edges = 0
        self.release_edge = None
        self.aged_run = 0
        self.aged_rises = 0
        self.held_edges = 0
        self.recent = [0, 0]
        self.taken_under_hold = []
        self.stream = []
        self.env.pins.edge_hooks.append(self.watch)

    def watch(self, edge):
        pins = self.env.pins
        if pins.in_reset:
            return
        aged = read_int(self.dut.obs_aged_hold)
        self.net_aged_edges += read_int(self.dut.obs_net_aged)
        taken = pins.fence_valid_driven & pins.fence_ready.sample()

        # Check that no fence is accepted once the hold has been high for two cycles
        if taken and aged and all(self.recent):
            self.taken_under_hold.append(edge)
        self.recent = [self.recent[1], aged]
        if aged:
            if not self.aged_run:
                self.aged_rises += 1
                self.logger.info(f"edge {edge}: aged hold rises, {self.accepted()} stream fences accepted")
            self.aged_run += 1
            self.aged_edges.append(edge)
        elif self.aged_run:
            self.logger.info(f"edge {edge}: aged hold falls after {self.aged_run} cycles")
            self.fall_edges.append(edge)
            self.aged_run = 0
        if pins.fence_valid_driven & ~pins.fence_ready.sample():
            self.held_edges += 1

    def accepted(self):
        return sum(1 for item in self.stream if item.accept_edge is not None)

    def pages_of(self, table, slice_index, count, base, perms):
        """Map count 4 KiB pages whose home slice is slice_index, one per 2 MiB region."""
        pages = []
        va = base
        while len(pages) < count:
            if self.cfg.home_slice(va) == slice_index:
                pages.append(table.map(va, self.data_page(), SIZE_4K, **perms).va)
            va += 0x20_0000
        return pages

    async def fence_stream(self, hart, count):
        """Present local fences of an ASID that no translation uses, as fast as the port takes them."""
        for _ in range(count):
            item = await self.fence(hart, FENCE_SFENCE_VMA, rs2=IDLE_ASID, rs2_x0=False, wait=False)
            self.stream.append(item)

    async def stall_until_held(self, *memory):
        """Release the stalled slice once the hold has been high for a while, the fence stream has
        ended or stopped without it, or the stall limit has passed."""
        start = self.edge
        last_count, last_edge = 0, self.edge
        reason = "stall limit"
        while self.edge - start < STALL_LIMIT_CYCLES:
            await self.edges(16)
            count = self.accepted()
            if count != last_count:
                last_count, last_edge = count, self.edge
            if self.aged_run >= FLAG_HOLD_CYCLES:
                reason = f"aged hold high for {self.aged_run} cycles"
                break
            if count == STREAM_FENCES:
                reason = "fence stream accepted in full"
                break
            if self.edge - last_edge >= QUIET_LIMIT_CYCLES:
                reason = f"no fence accepted for {QUIET_LIMIT_CYCLES} cycles"
                break
        self.logger.info(f"edge {self.edge}: releasing {' and '.join(f'slice {item.index}' for item in memory)} "
                         f"({reason}), {self.accepted()} of {STREAM_FENCES} stream fences accepted")
        self.release_edge = self.edge
        for item in memory:
            item.release_every()

    async def finish_stream(self, task):
        await task
        missing = []
        for item in self.stream:
            try:
                await self.wait_fence(item, timeout=8000)
            except AssertionError:
                missing.append(item)
        self.expect(not missing, f"{len(missing)} of {len(self.stream)} stream fences never reached done")

    def held_between(self, start, end):
        """Count the cycles from start to end in which the aged hold was raised."""
        return bisect.bisect_right(self.aged_edges, end) - bisect.bisect_left(self.aged_edges, start)

    def check_answer(self, label, item):
        """Check a request against the request figure, counted from the release of the stalled slice."""
        _, request_figure = recovery_figures(self.cfg)
        answer_edge = item.valid_edge
        after = answer_edge - self.release_edge
        self.logger.info(f"{label}: {item} answered {after} cycles after the release of the stalled slice "
                         f"(figure {request_figure})")
        self.expect(after <= request_figure, f"{label}: {item} answered {after} cycles after the release, "
                                             f"beyond the figure of {request_figure}")

    def report(self, label):
        fence_figure, _ = recovery_figures(self.cfg)
        late = []
        worst = 0
        under, other = [], []
        for item in self.stream:
            if item.done_edge is None:
                continue
            start = item.present_edge if item.present_edge is not None else item.accept_edge
            first = bisect.bisect_left(self.aged_edges, start)
            raised = first < len(self.aged_edges) and self.aged_edges[first] <= item.done_edge
            presented = item.done_edge - item.present_edge if item.present_edge is not None else item.latency
            (under if raised else other).append((item.latency, presented))

            # Check the wait against the fence figure, without the cycles of the aged hold
            waited = item.done_edge - start - self.held_between(start, item.done_edge)
            worst = max(worst, waited)
            if waited > fence_figure:
                late.append((start, item.done_edge, waited))
        for name, values in (("while the aged hold was raised", under), ("otherwise", other)):
            if not values:
                self.logger.info(f"{label}: no fence {name}")
                continue
            accepted = [value for value, _ in values]
            presented = [value for _, value in values]
            self.logger.info(f"{label}: {len(values)} fences {name}, acceptance to done {min(accepted)} to "
                             f"{max(accepted)} cycles (mean {sum(accepted) / len(accepted):.1f}), presentation "
                             f"to done {min(presented)} to {max(presented)} cycles")
        self.logger.info(f"{label}: aged hold rose {self.aged_rises} times and was high for "
                         f"{len(self.aged_edges)} cycles, a presented fence was held for {self.held_edges} cycles")
        self.expect(self.aged_rises > 0, f"{label}: the aged hold never rose, so the fence stream was not held by "
                                         f"the sequence-number limit")
        self.expect(not self.taken_under_hold, f"{label}: fences accepted while the aged hold was high, at edges "
                                               f"{self.taken_under_hold[:8]}")
        self.logger.info(f"{label}: longest fence wait without the aged hold {worst} cycles (figure {fence_figure})")
        self.expect(not late, f"{label}: {len(late)} fences waited longer than {fence_figure} cycles from "
                              f"presentation to done without the aged hold, (presented, done, cycles) "
                              f"{late[:4]}")


@pyuvm.test()
class AgedMissInNetwork(AgeTest):
    """Every port misses into a slice whose reads are stalled and into the other slice while hart 0 streams
    local fences, so misses wait in the L1s, the network, the park buffer and the MSHR."""

    async def scenario(self):
        self.setup_watch()
        table = self.single_table(MODE_SV39)
        perms = dict(r=1, w=1, x=1, u=1)
        stalled = self.pages_of(table, STALLED_SLICE, 24, 0x4000_0000, perms)
        other = self.pages_of(table, 1 - STALLED_SLICE, 24, 0x8000_0000, perms)
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=table.atp(ASID))

        # Fill the slice with misses while its reads are stalled, then stream fences
        memory = self.env.slices[STALLED_SLICE].memory
        memory.hold_every()
        traffic = [self.random_traffic(port, 10 ** 6, stalled + other, privs=(PRIV_S, PRIV_U), max_gap=4)
                   for port in range(self.cfg.num_l1)]
        await self.edges(200)
        self.logger.info(f"edge {self.edge}: {len(memory.held_reads)} reads held on slice {STALLED_SLICE}, "
                         f"streaming {STREAM_FENCES} local fences from hart 0")
        task = cocotb.start_soon(self.fence_stream(0, STREAM_FENCES))
        await self.stall_until_held(memory)
        await self.finish_stream(task)

        # Keep the traffic running after the stream, so translations after the hold are checked too
        await self.edges(1000)
        await self.stop_traffic(traffic)
        await self.drain()
        self.report("misses across the network")


@pyuvm.test()
class AgedMissInL1(AgeTest):
    """Hart 0's DTLB holds four misses to a stalled slice and a fifth in its replay register while hart 1
    streams local fences and the other ports miss into the other slice."""

    async def scenario(self):
        self.setup_watch()
        table = self.single_table(MODE_SV39)
        perms = dict(r=1, w=1, x=1, u=1)
        stalled = self.pages_of(table, STALLED_SLICE, 4, 0x4000_0000, perms)
        other = self.pages_of(table, 1 - STALLED_SLICE, 24, 0x8000_0000, perms)
        fifth_va = self.pages_of(table, 1 - STALLED_SLICE, 1, 0xC000_0000, perms)[0]
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=table.atp(ASID))

        # Four misses out and a fifth waiting inside the DTLB
        memory = self.env.slices[STALLED_SLICE].memory
        memory.hold_every()
        stuck = self.send(1, [CoreRequest(va=va | 0x20, priv=PRIV_S, acc=ACC_READ) for va in stalled])
        await self.edges(40)
        fifth = CoreRequest(va=fifth_va | 0x28, priv=PRIV_S, acc=ACC_READ)
        self.send(1, [fifth])
        await self.edges(20)
        self.logger.info(f"edge {self.edge}: fifth miss accepted at edge {fifth.accept_edge}")
        self.expect(fifth.accept_edge is not None, "the fifth miss was not accepted while four misses were out")

        # Misses into the other slice on every other port while hart 1 streams fences
        traffic = [self.random_traffic(port, 10 ** 6, other, privs=(PRIV_S, PRIV_U), max_gap=4)
                   for port in (0, 2, 3)]
        task = cocotb.start_soon(self.fence_stream(1, STREAM_FENCES))
        await self.stall_until_held(memory)
        await self.finish_stream(task)
        await self.stop_traffic(traffic)

        # The fifth miss must still be answered, and as the model predicts
        try:
            await self.wait_answer(fifth, timeout=8000)
        except AssertionError as error:
            self.expect(False, f"fifth miss {fifth} never answered: {error}")
        else:
            self.logger.info(f"fifth miss answered after {fifth.latency} cycles, with {self.accepted()} "
                             f"stream fences accepted")
            self.check_answer("miss in the L1 replay register", fifth)
            for item in stuck:
                await self.wait_answer(item, timeout=8000)
            await self.drain()
        self.report("miss in the L1 replay register")


@pyuvm.test()
class AgedMissInNetworkBuffer(AgeTest):
    """Every port misses into one slice while the reads of every slice are stalled and hart 0 streams
    local fences, so the slice's MSHR and park buffer fill, its miss_ready stays low and misses age in
    the network itself."""

    async def scenario(self):
        self.setup_watch()
        table = self.single_table(MODE_SV39)
        perms = dict(r=1, w=1, x=1, u=1)
        pages = self.pages_of(table, STALLED_SLICE, 32, 0x4000_0000, perms)
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=table.atp(ASID))

        # Stall every slice's reads and fill the one slice beyond its MSHR and park buffer
        memory = [item.memory for item in self.env.slices]
        for item in memory:
            item.hold_every()
        traffic = [self.random_traffic(port, 10 ** 6, pages, privs=(PRIV_S, PRIV_U), max_gap=2)
                   for port in range(self.cfg.num_l1)]
        await self.edges(100)
        self.logger.info(f"edge {self.edge}: {len(memory[STALLED_SLICE].held_reads)} reads held on slice "
                         f"{STALLED_SLICE}, streaming {STREAM_FENCES} local fences from hart 0")
        task = cocotb.start_soon(self.fence_stream(0, STREAM_FENCES))
        await self.stall_until_held(*memory)
        self.logger.info(f"edge {self.edge}: the network reported an aged miss in {self.net_aged_edges} cycles")
        self.expect(self.net_aged_edges > 0, "no miss waited 64 fences in the network, so the case did not "
                                             "reach its subject")
        await self.finish_stream(task)

        # Keep the traffic running after the stream, so translations after the hold are checked too
        await self.edges(1000)
        await self.stop_traffic(traffic)
        await self.drain()
        self.report("misses in the network buffers")


def test_top_age_network():
    run_top(__file__, testcase="AgedMissInNetwork", run_name="test_top_age_network", narrow=True)


def test_top_age_l1():
    run_top(__file__, testcase="AgedMissInL1", run_name="test_top_age_l1", narrow=True)


def test_top_age_network_buffer():
    run_top(__file__, testcase="AgedMissInNetworkBuffer", run_name="test_top_age_network_buffer", narrow=True)
