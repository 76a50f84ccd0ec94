"""Answer of one walk against fills that collide at the L1s"""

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
STREAM_CHECK = 200
ROUND_GAP = 100
WARM_TIMEOUT = 40000
JOIN_TIMEOUT = 1000

WIRES = (
    "obs_l1_miss_valid", "obs_l1_miss_ready", "obs_l1_miss_id", "obs_l1_miss_vpn", "obs_l1_fill_valid",
    "obs_l1_fill_id", "obs_mshr_alloc", "obs_p3_id", "obs_walk_issue", "obs_walk_issue_id", "obs_walk_issue_entry",
    "obs_walk_rsp_valid", "obs_walk_done_entry", "obs_sl_fill_fire", "obs_sl_fill_id",
)


def answer_row(cfg):
    """Return the answer row of the interface specification, (4 * Q + 9) * NUM_SLICES."""
    return (4 * cfg.sizes["MSHR_ENTRIES"] + 9) * cfg.num_slices


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class HomeFill:
    """One fill of a watched slice, from its handover to the network until its L1 is shown it."""

    def __init__(self, miss, handover, own):
        self.miss = miss
        self.handover = handover
        self.own = own
        self.presented = None
        self.head_wait = 0


class AnswerRound:
    """One walk to which every L1 misses, answered while the other slices keep filling the same L1s."""

    def __init__(self, home, vpn):
        self.home = home
        self.vpn = vpn
        self.allocated = set()
        self.answered = set()
        self.walks = 0
        self.entry = None
        self.walk_end = None
        self.fills = []
        self.pending = {}
        self.items = []


class AnswerTest(TopTest):
    def setup_watch(self):
        self.miss_vpn = {}
        self.rounds = []
        self.handles = {name: getattr(self.dut, name) for name in WIRES}
        self.env.pins.edge_hooks.append(self.watch)

    def watch(self, edge):
        if self.env.pins.in_reset:
            return
        wire = {name: read_int(handle) for name, handle in self.handles.items()}

        # remember the page of every miss an L1 hands over
        sent = wire["obs_l1_miss_valid"] & wire["obs_l1_miss_ready"]
        for port in range(self.cfg.num_l1):
            if (sent >> port) & 1:
                self.miss_vpn[field(wire["obs_l1_miss_id"], port, ID_W)] = field(wire["obs_l1_miss_vpn"], port, VPN_W)

        for watched in self.rounds:
            self.watch_round(watched, edge, wire)

    def watch_round(self, watched, edge, wire):
        home = watched.home

        # count the misses of the watched page that the MSHR takes before the walk ends
        if watched.walk_end is None and (wire["obs_mshr_alloc"] >> home) & 1:
            miss = field(wire["obs_p3_id"], home, ID_W)
            if self.miss_vpn.get(miss) == watched.vpn:
                watched.allocated.add(miss)

        # count the walks of the watched page and find the first cycle its result is shown
        if (wire["obs_walk_issue"] >> home) & 1:
            miss = field(wire["obs_walk_issue_id"], home, ID_W)
            if self.miss_vpn.get(miss) == watched.vpn:
                watched.walks += 1
                if watched.entry is None:
                    watched.entry = field(wire["obs_walk_issue_entry"], home, ENTRY_W)
        if watched.entry is not None and watched.walk_end is None and (wire["obs_walk_rsp_valid"] >> home) & 1:
            if field(wire["obs_walk_done_entry"], home, ENTRY_W) == watched.entry:
                watched.walk_end = edge

        # note every fill that the home slice hands to the network, in order
        if (wire["obs_sl_fill_fire"] >> home) & 1:
            miss = field(wire["obs_sl_fill_id"], home, ID_W)
            own = watched.walk_end is not None and miss in watched.allocated - watched.answered
            if own:
                watched.answered.add(miss)
            fill = HomeFill(miss, edge, own)
            watched.pending[miss] = fill
            watched.fills.append(fill)

        # note when each of those fills is presented to its L1
        shown = wire["obs_l1_fill_valid"]
        if shown and watched.pending:
            for port in range(self.cfg.num_l1):
                if (shown >> port) & 1:
                    fill = watched.pending.pop(field(wire["obs_l1_fill_id"], port, ID_W), None)
                    if fill is not None:
                        fill.presented = edge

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

    async def answer_rounds(self, mappings):
        """Miss on each page from every L1 at once and wait for every answer.

        Each page has its own home slice. The leaf reads of the walks are held until the MSHRs have taken the
        miss of every L1, so that all of them wait for one walk per page, and the walks then end together.
        """
        rounds = []
        for mapping in mappings:
            watched = AnswerRound(self.cfg.home_slice(mapping.va), (mapping.va >> 12) & ((1 << VPN_W) - 1))
            self.env.slices[watched.home].memory.hold(mapping.pte_addresses[0])
            rounds.append(watched)
        self.rounds = rounds
        for port in range(self.cfg.num_l1):
            for mapping, watched in zip(mappings, rounds):
                item = CoreRequest(va=mapping.va | (port * 8), priv=PRIV_U, acc=ACC_READ)
                watched.items.append(item)
                self.send(port, [item])

        # release the leaves once the MSHRs hold every L1's misses
        start = self.edge
        while (any(len(watched.allocated) < self.cfg.num_l1 for watched in rounds)
               and self.edge - start < JOIN_TIMEOUT):
            await self.edges(1)
        for mapping, watched in zip(mappings, rounds):
            self.logger.info(f"MSHR of slice {watched.home} took {len(watched.allocated)} misses of page "
                             f"{watched.vpn:#x} in {self.edge - start} cycles, releasing the leaf read")
            self.env.slices[watched.home].memory.release(mapping.pte_addresses[0])
        for watched in rounds:
            for item in watched.items:
                await self.wait_answer(item, timeout=20000)
        await self.edges(2 * self.cfg.num_slices + 2)
        self.rounds = []
        return rounds

    def judge(self, watched):
        """Report one walk against the answer row and the network's fill bound."""
        fill_bound = 2 * self.cfg.num_slices
        row = PATH_AFTER_WALK + answer_row(self.cfg) + EARLIER_FILLS
        self.expect(watched.walk_end is not None, f"no walk result of page {watched.vpn:#x} was seen")
        if watched.walk_end is None:
            return None
        self.expect(len(watched.allocated) == self.cfg.num_l1,
                    f"only {len(watched.allocated)} of {self.cfg.num_l1} misses of page {watched.vpn:#x} "
                    f"reached the MSHR before its walk ended")
        self.expect(watched.walks == 1, f"page {watched.vpn:#x} was walked {watched.walks} times, not once")

        # find the cycles that each fill of the home slice lost at the head of the fill buffer
        previous = None
        for fill in watched.fills:
            if fill.presented is not None:
                earliest = fill.handover + 2
                if previous is not None and previous.presented is not None:
                    earliest = max(earliest, previous.presented + 1)
                fill.head_wait = fill.presented - earliest
            previous = fill

        # judge only the requests whose misses waited for the walk
        waiters = {miss >> SLOT_W for miss in watched.allocated}
        waiting = [item for port, item in enumerate(watched.items) if port in waiters]
        answer = max((item.valid_edge - watched.walk_end for item in waiting), default=0)
        own = [fill for fill in watched.fills if fill.own]
        missing = [fill.miss for fill in own if fill.presented is None]
        self.expect(not missing, f"fills {missing} of page {watched.vpn:#x} never reached their L1")
        shown = [fill for fill in own if fill.presented is not None]
        longest = max((fill.presented - fill.handover for fill in shown), default=0)
        delayed = sum(1 for fill in shown if fill.presented - fill.handover > 2)
        at_head = sum(1 for fill in shown if fill.head_wait > 0)
        edges = [fill.handover for fill in own]
        gap = max((later - earlier for earlier, later in zip(edges, edges[1:])), default=0)
        self.logger.info(f"slice {watched.home}, page {watched.vpn:#x}: walk result shown at edge {watched.walk_end}, "
                         f"{len(waiting)} waiters, {len(own)} of its fills among {len(watched.fills)} of the slice, "
                         f"{delayed} took more than 2 cycles and {at_head} lost at the fill buffer head, longest "
                         f"handover {longest} of {fill_bound} cycles, longest gap between handovers {gap} cycles, "
                         f"last response {answer} cycles after the walk end (row {row})")
        self.expect(longest <= fill_bound,
                    f"a fill of page {watched.vpn:#x} took {longest} cycles from handover to its L1, "
                    f"bound {fill_bound}")
        self.expect(answer <= row, f"the answer of page {watched.vpn:#x} took {answer} cycles, row {row}")
        return answer, longest, gap, len(own), delayed, at_head


@pyuvm.test()
class CollidingAnswers(AnswerTest):
    """Each L1 streams L2 hits from every slice while all sixteen miss on one page of one slice, then on one
    page of every slice at once."""

    async def scenario(self):
        self.setup_watch()
        table = self.single_table(MODE_SV39)
        stream, spare = self.stream_pages(table)
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=table.atp(1))

        # Put every hart in one address space, because they all run one table under one ASID. At reset each hart
        # has its own SPACE value, so no miss would hit another hart's L2 entries or join its walk.
        await self.set_space([0] * self.cfg.num_harts)
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        await self.warm(stream)
        before = await self.l2_counts()

        # keep every L1 missing on stream pages, which hit in the L2 of all slices
        traffic = [self.random_traffic(port, 100000, stream, privs=(PRIV_U,), accs=(ACC_READ,), max_gap=0)
                   for port in range(self.cfg.num_l1)]
        await self.edges(STREAM_CHECK)
        after = await self.l2_counts()
        counts = [(hits - old_hits, misses - old_misses)
                  for (old_hits, old_misses), (hits, misses) in zip(before, after)]
        self.logger.info(f"L2 hits and misses of each slice in the first {STREAM_CHECK} cycles of the stream: "
                         + ", ".join(f"{hits}/{misses}" for hits, misses in counts))
        self.expect(all(hits > 0 and misses == 0 for hits, misses in counts),
                    f"the stream of walked pages did not hit in the L2 of every slice: {counts}")

        # walk one fresh page of each slice in turn, with a miss from every L1 joining it
        results = []
        for home in range(self.cfg.num_slices):
            mapping = spare[home][0]
            self.logger.info(f"round at slice {home}: every L1 misses on {mapping.va:#x} from edge {self.edge}")
            results += [self.judge(watched) for watched in await self.answer_rounds([mapping])]
            await self.edges(ROUND_GAP)

        # walk one fresh page of every slice at once, so that the answers of all four walks meet at the L1s
        mappings = [spare[home][1] for home in range(self.cfg.num_slices)]
        self.logger.info(f"round at every slice: every L1 misses on {', '.join(f'{m.va:#x}' for m in mappings)} "
                         f"from edge {self.edge}")
        results += [self.judge(watched) for watched in await self.answer_rounds(mappings)]
        await self.stop_traffic(traffic)
        await self.drain()

        results = [result for result in results if result is not None]
        if not results:
            self.expect(False, "no round was measured")
            return
        row = PATH_AFTER_WALK + answer_row(self.cfg) + EARLIER_FILLS
        fill_bound = 2 * self.cfg.num_slices
        answer = max(result[0] for result in results)
        handover = max(result[1] for result in results)
        gap = max(result[2] for result in results)
        fills = sum(result[3] for result in results)
        delayed = sum(result[4] for result in results)
        at_head = sum(result[5] for result in results)
        verdict = "PASS" if answer <= row and handover <= fill_bound and at_head > 0 else "FAIL"
        line = (f"ANSWER walk end to last response: measured {answer} cycles, row {row}: {verdict} "
                f"(longest handover {handover} of {fill_bound} cycles, {delayed} of {fills} fills took more "
                f"than 2 cycles and {at_head} lost at the fill buffer head, longest gap between handovers "
                f"{gap} cycles)")
        self.logger.info(line)
        record_target(line)
        self.expect(at_head > 0, "no fill of the watched walks lost at the fill buffer head, so no fills collided")


def test_top_answer():
    run_top(__file__, size="full")
