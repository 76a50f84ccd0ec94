"""Answer of one walk against fills that collide at the L1s"""

import pytest
import pyuvm

from top_build import run_top
from model.pagetable import MODE_SV39, SIZE_4K
from env.bsw_config import ACC_READ, PRIV_U, REG_L2_HITS, REG_L2_MISSES, REG_SLICE_BASE, REG_SLICE_STRIDE
from env.bsw_core import CoreRequest
from env.bsw_pins import read_int
from env.bsw_tests import TopTest, record_target

ID_W = 6
VPN_W = 38
ENTRY_W = 4
SLOT_W = 2

# Path row of the answer bound from the walk's end on: walk end to answer 4, answer to L1 fill 2
# and fill to trsp_valid 3
PATH_AFTER_WALK = 4 + 2 + 3

# Fills of the three lower-numbered miss slots of one L1, each with its own self-answer
EARLIER_FILLS = 6

STREAM_PAGES = 96
WARM_TIMEOUT = 40000
JOIN_TIMEOUT = 2000


def answer_row(cfg):
    """Return the answer row of the interface specification, (4 * Q + 9) * NUM_SLICES."""
    return (4 * cfg.sizes["MSHR_ENTRIES"] + 9) * cfg.num_slices


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class AnswerRound:
    """One walk to which every L1 misses, answered while the other slices keep filling the same L1s."""

    def __init__(self, home, vpn):
        self.home = home
        self.vpn = vpn
        self.arrived = set()
        self.waiters = set()
        self.entry = None
        self.walk_end = None
        self.handovers = {}
        self.handover_edges = []
        self.presented = {}
        self.items = []


class AnswerTest(TopTest):
    def setup_watch(self):
        self.miss_vpn = {}
        self.round = None
        self.env.pins.edge_hooks.append(self.watch)

    def wire(self, name):
        return read_int(getattr(self.dut, name))

    def watch(self, edge):
        if self.env.pins.in_reset:
            return

        # remember the page of every miss an L1 hands over
        sent = self.wire("obs_l1_miss_valid") & self.wire("obs_l1_miss_ready")
        if sent:
            ids = self.wire("obs_l1_miss_id")
            vpns = self.wire("obs_l1_miss_vpn")
            for port in range(self.cfg.num_l1):
                if (sent >> port) & 1:
                    self.miss_vpn[field(ids, port, ID_W)] = field(vpns, port, VPN_W)

        watched = self.round
        if watched is None:
            return
        home = watched.home

        # count the misses of the watched page that reach their home slice
        if ((self.wire("obs_sl_miss_valid") & self.wire("obs_sl_miss_ready")) >> home) & 1:
            miss = field(self.wire("obs_sl_miss_id"), home, ID_W)
            if self.miss_vpn.get(miss) == watched.vpn:
                watched.arrived.add(miss)

        # find the MSHR entry of the watched walk and the first cycle its result is shown
        if watched.entry is None and (self.wire("obs_walk_issue") >> home) & 1:
            miss = field(self.wire("obs_walk_issue_id"), home, ID_W)
            if self.miss_vpn.get(miss) == watched.vpn:
                watched.entry = field(self.wire("obs_walk_issue_entry"), home, ENTRY_W)
        if watched.entry is not None and watched.walk_end is None and (self.wire("obs_walk_rsp_valid") >> home) & 1:
            if field(self.wire("obs_walk_done_entry"), home, ENTRY_W) == watched.entry:
                watched.walk_end = edge

        # note each fill of the watched page that the home slice hands to the network
        if watched.walk_end is not None and (self.wire("obs_sl_fill_fire") >> home) & 1:
            miss = field(self.wire("obs_sl_fill_id"), home, ID_W)
            if self.miss_vpn.get(miss) == watched.vpn and miss not in watched.handovers:
                watched.handovers[miss] = edge
                watched.handover_edges.append(edge)

        # note when each of those fills is presented to its L1
        shown = self.wire("obs_l1_fill_valid")
        if shown and watched.handovers:
            ids = self.wire("obs_l1_fill_id")
            for port in range(self.cfg.num_l1):
                if (shown >> port) & 1:
                    miss = field(ids, port, ID_W)
                    if miss in watched.handovers and miss not in watched.presented:
                        watched.presented[miss] = edge

    def stream_pages(self, table):
        """Map pages in 2 MiB regions spread over every slice, and spare pages of each slice."""
        stream = []
        spare = {}
        for index in range(STREAM_PAGES + 16 * 4):
            region = index % 16
            va = 0x4000_0000 + region * 0x20_0000 + (index // 16) * 0x1000
            mapping = table.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1, a=1, d=1)
            if index < STREAM_PAGES:
                stream.append(va)
            else:
                spare.setdefault(self.cfg.home_slice(va), []).append(mapping)
        return stream, spare

    async def l2_counts(self):
        counts = []
        for index in range(self.cfg.num_slices):
            base = REG_SLICE_BASE + REG_SLICE_STRIDE * index
            counts.append((await self.reg_read(base + REG_L2_HITS), await self.reg_read(base + REG_L2_MISSES)))
        return counts

    async def warm(self, pages):
        """Walk every stream page once, so that later misses to it hit in the L2."""
        pairs = [(index % self.cfg.num_l1, CoreRequest(va=va, priv=PRIV_U, acc=ACC_READ))
                 for index, va in enumerate(pages)]
        await self.run_batch(pairs, timeout=WARM_TIMEOUT)
        self.logger.info(f"walked {len(pages)} stream pages by edge {self.edge}")

    async def answer_round(self, mapping):
        """Miss on one page at every L1 at once and wait for every answer.

        The leaf read of the walk is held until the miss of every L1 has reached the home slice, so
        that all of them wait for the same walk.
        """
        va = mapping.va
        watched = AnswerRound(self.cfg.home_slice(va), (va >> 12) & ((1 << VPN_W) - 1))
        memory = self.env.slices[watched.home].memory
        leaf = mapping.pte_addresses[0]
        memory.hold(leaf)
        self.round = watched
        for port in range(self.cfg.num_l1):
            item = CoreRequest(va=va | (port * 8), priv=PRIV_U, acc=ACC_READ)
            watched.items.append(item)
            self.send(port, [item])

        # release the leaf once every L1's miss has arrived
        start = self.edge
        while len(watched.arrived) < self.cfg.num_l1 and self.edge - start < JOIN_TIMEOUT:
            await self.edges(1)
        self.logger.info(f"{len(watched.arrived)} misses reached slice {watched.home} by edge {self.edge}, "
                         f"releasing the leaf read")
        watched.waiters = {miss >> SLOT_W for miss in watched.arrived}
        memory.release(leaf)
        for item in watched.items:
            await self.wait_answer(item, timeout=20000)
        await self.edges(2 * self.cfg.num_slices + 2)
        self.round = None
        return watched

    def judge(self, watched):
        """Report one round against the spec's answer row and the network's fill bound."""
        fill_bound = 2 * self.cfg.num_slices
        row = PATH_AFTER_WALK + answer_row(self.cfg) + EARLIER_FILLS
        self.expect(watched.walk_end is not None, f"no walk result of page {watched.vpn:#x} was seen")
        if watched.walk_end is None:
            return None
        # judge only the requests whose misses waited for the walk
        waiting = [item for port, item in enumerate(watched.items) if port in watched.waiters]
        answer = max((item.valid_edge - watched.walk_end for item in waiting), default=0)
        delays = {miss: watched.presented[miss] - edge for miss, edge in watched.handovers.items()
                  if miss in watched.presented}
        edges = sorted(watched.handover_edges)
        gaps = [later - earlier for earlier, later in zip(edges, edges[1:])]
        longest = max(delays.values(), default=0)
        collided = sum(1 for delay in delays.values() if delay > 2)
        missing = sorted(set(watched.handovers) - set(delays))
        self.expect(not missing, f"fills {missing} of page {watched.vpn:#x} never reached their L1")
        self.logger.info(f"slice {watched.home}, page {watched.vpn:#x}: walk result shown at edge {watched.walk_end}, "
                         f"{len(waiting)} waiters, {len(edges)} fills handed over, {collided} waited at the fill buffer head, "
                         f"longest handover {longest} of {fill_bound} cycles, longest gap between handovers "
                         f"{max(gaps, default=0)} cycles, last response {answer} cycles after the walk end "
                         f"(row {row})")
        self.expect(longest <= fill_bound,
                    f"a fill of page {watched.vpn:#x} took {longest} cycles from handover to its L1, "
                    f"bound {fill_bound}")
        self.expect(answer <= row, f"the answer of page {watched.vpn:#x} took {answer} cycles, row {row}")
        return answer, longest, max(gaps, default=0), len(edges), collided


@pyuvm.test()
class CollidingAnswers(AnswerTest):
    """Each L1 streams L2 hits from every slice while all sixteen miss on one page of one slice."""

    async def scenario(self):
        self.setup_watch()
        table = self.single_table(MODE_SV39)
        stream, spare = self.stream_pages(table)
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=table.atp(1))
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        await self.warm(stream)
        before = await self.l2_counts()

        # keep every L1 missing on stream pages, which hit in the L2 of all slices
        traffic = [self.random_traffic(port, 100000, stream, privs=(PRIV_U,), accs=(ACC_READ,), max_gap=0)
                   for port in range(self.cfg.num_l1)]
        await self.edges(400)
        after = await self.l2_counts()
        self.logger.info("L2 hits and misses of each slice in the first 400 cycles of the stream: " + ", ".join(
            f"{hits - old_hits}/{misses - old_misses}" for (old_hits, old_misses), (hits, misses) in zip(before, after)))

        # walk one fresh page of each slice in turn, with a miss from every L1 joining it
        results = []
        for home in range(self.cfg.num_slices):
            mapping = spare[home][0]
            self.logger.info(f"round at slice {home}: every L1 misses on {mapping.va:#x} from edge {self.edge}")
            results.append(self.judge(await self.answer_round(mapping)))
            await self.edges(200)
        await self.stop_traffic(traffic)
        await self.drain()

        results = [result for result in results if result is not None]
        if results:
            row = PATH_AFTER_WALK + answer_row(self.cfg) + EARLIER_FILLS
            answer = max(result[0] for result in results)
            handover = max(result[1] for result in results)
            gap = max(result[2] for result in results)
            fills = sum(result[3] for result in results)
            collided = sum(result[4] for result in results)
            verdict = "PASS" if answer <= row and handover <= 2 * self.cfg.num_slices else "FAIL"
            line = (f"ANSWER walk end to last response: measured {answer} cycles, row {row}: {verdict} "
                    f"(longest handover {handover} of {2 * self.cfg.num_slices} cycles, longest gap between "
                    f"handovers {gap} cycles, {collided} of {fills} fills waited at the fill buffer head)")
            self.logger.info(line)
            record_target(line)
            self.expect(collided > 0, "no fill of the watched walks waited at the fill buffer head, so no fills collided")
        else:
            self.expect(False, "no round was measured")


@pytest.mark.xfail(strict=True, reason="The stream misses of the case walk instead of hitting in the L2, so the MSHRs "
                   "are full of stream walks, misses of the watched page park instead of joining its walk, and no "
                   "fill of the watched walk waits at the fill buffer head")
def test_top_answer():
    run_top(__file__, size="full")
