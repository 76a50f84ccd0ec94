"""Retries for fences of other contexts at the top level"""

import cocotb
import pytest
import pyuvm

from top_build import run_top
from bsw_runner import known_failure
from test_top_age import CORE_STALL, LAT_PMP, LAT_READ, WALK_READS
from model.pagetable import MODE_SV39, SIZE_4K
from env.bsw_config import ACC_READ, FENCE_HFENCE_GVMA, FENCE_SFENCE_VMA, PRIV_S
from env.bsw_core import CoreRequest
from env.bsw_hart import FenceCommand, HartItemSeq
from env.bsw_pins import read_int
from env.bsw_tests import TopTest
from env.bsw_trace import ID_W, KIND_NAMES, VPN_W, field

# The slice's 4-bit ASID and VMID hashes have no function defined at the ports. Each colliding pair has the
# same low nibble and the same upper nibbles in another order, so it collides under the XOR of the nibbles,
# the low nibble, the sum of the nibbles and the value modulo 15, and each neutral value differs under all four.
ASID_REQUEST = 0x0120
ASID_COLLIDE = 0x0210
ASID_NEUTRAL = 0x0125
ASID_BLOCK = 0x0007
VMID_REQUEST = 0x0120
VMID_COLLIDE = 0x0210
VMID_NEUTRAL = 0x0125

SLICE = 1
BLOCK_BASE = 0x4000_0000
REQUEST_BASE = 0x5000_0000
MSHR_COUNT_W = 5
RETRY_LIMIT = 4
FENCE_RUN = 10
LATENCY = (10, 30)
KIND_RETRY = 2


class NoLateFillDropped(AssertionError):
    """No fill reached its L1 more than eight fences after its count, so none was dropped."""


def hash_readings(value):
    """Return the value's 4-bit hash under each plausible reading of the specification."""
    nibbles = [(value >> shift) & 0xF for shift in range(0, 16, 4)]
    fold = 0
    for nibble in nibbles:
        fold ^= nibble
    return {"xor of nibbles": fold, "low nibble": nibbles[0], "sum of nibbles": sum(nibbles) & 0xF,
            "modulo 15": value % 15}


def attempt_cycles(cfg):
    """Return Ttry of the interface specification (Answer bound) for an Sv39 or Sv39x4 walk here."""
    walk = WALK_READS * (LAT_PMP + 2 * LAT_READ + 8)
    entry_walks = -(-(cfg.num_l1 + 8) // cfg.num_walk)
    issue_walks = -(-cfg.sizes["MSHR_ENTRIES"] // cfg.num_walk)
    return (entry_walks + 2 * issue_walks + 2) * walk + 136


class HashedTest(TopTest):
    """Watches every miss, fill and fence start at the unit boundaries and the fence ports."""

    def setup_watch(self):
        self.sends = [[] for _ in range(self.cfg.num_l1)]
        self.fills = [[] for _ in range(self.cfg.num_l1)]
        self.starts = []
        self.ready_low = []
        self.axi = self.env.slices[SLICE].memory
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency, slice_agent.memory.max_latency = LATENCY
        self.env.pins.edge_hooks.append(self.watch)

    def watch(self, edge):
        if self.env.pins.in_reset:
            return
        dut = self.dut
        fire = read_int(dut.obs_l1_miss_valid) & read_int(dut.obs_l1_miss_ready)
        if fire:
            ids = read_int(dut.obs_l1_miss_id)
            vpns = read_int(dut.obs_l1_miss_vpn)
            for l1 in range(self.cfg.num_l1):
                if (fire >> l1) & 1:
                    self.sends[l1].append((edge, field(ids, l1, ID_W), field(vpns, l1, VPN_W)))
        fills = read_int(dut.obs_l1_fill_valid)
        if fills:
            ids = read_int(dut.obs_l1_fill_id)
            kinds = read_int(dut.obs_l1_fill_kind)
            for l1 in range(self.cfg.num_l1):
                if (fills >> l1) & 1:
                    self.fills[l1].append((edge, field(ids, l1, ID_W), field(kinds, l1, 2)))
        if (read_int(dut.obs_fence_start) >> SLICE) & 1:
            self.starts.append(edge)
        ready = self.env.pins.fence_ready.sample()
        if ready != (1 << self.cfg.num_harts) - 1:
            self.ready_low.append((edge, ready))

    # Observation

    def mshr_free(self):
        return field(read_int(self.dut.obs_mshr_free), SLICE, MSHR_COUNT_W)

    def parked(self):
        return field(read_int(self.dut.obs_park_count), SLICE, 3)

    def sends_of(self, item):
        """Return the miss transfers of a request's page from its L1 while it was outstanding."""
        if item.accept_edge is None:
            return []
        vpn = (item.va >> 12) & ((1 << VPN_W) - 1)
        end = item.valid_edge if item.valid_edge is not None else self.edge
        return [(edge, miss) for edge, miss, page in self.sends[item.port]
                if page == vpn and item.accept_edge <= edge <= end]

    def fills_of(self, item):
        """Return the fills that reached a request's miss slot between its first miss and its answer."""
        sends = self.sends_of(item)
        if not sends:
            return []
        miss = sends[0][1]
        end = item.valid_edge if item.valid_edge is not None else self.edge
        return [(edge, kind) for edge, slot, kind in self.fills[item.port] if slot == miss and sends[0][0] < edge <= end]

    def resends(self, port, items, first, last):
        """Return the misses that a slot of port sent again without answering them, with the fills between.

        A send repeats the slot's previous send when it names the same page and no request of that page
        on the port was answered in between.
        """
        found = []
        previous = {}
        for edge, slot, page in self.sends[port]:
            if not first <= edge <= last:
                continue
            before = previous.get(slot)
            previous[slot] = (edge, page)
            if before is None or before[1] != page:
                continue
            answered = any(item.valid_edge is not None and before[0] <= item.valid_edge <= edge
                           and (item.va >> 12) & ((1 << VPN_W) - 1) == page for item in items)
            if not answered:
                kinds = [kind for fill_edge, fill_slot, kind in self.fills[port]
                         if fill_slot == slot and before[0] < fill_edge <= edge]
                found.append((edge, page, kinds))
        return found

    def starts_between(self, first, last):
        return sum(1 for edge in self.starts if first < edge <= last)

    async def until(self, condition, label, timeout=3000):
        start = self.edge
        while not condition():
            if self.edge - start > timeout:
                self.expect(False, f"{label}: not reached within {timeout} cycles")
                return False
            await self.edges(1)
        return True

    # Stimulus

    def page_in_slice(self, table, base, count, home=SLICE, **flags):
        """Map count fresh 4 KiB pages of one 2 MiB region homed at a slice, the watched one unless named."""
        while self.cfg.home_slice(base) != home:
            base += 0x20_0000
        pages = [table.map(base + index * 0x1000, self.data_page(), SIZE_4K, r=1, w=1, **flags)
                 for index in range(count)]
        return pages, base + 0x20_0000

    async def fence_run(self, hart, fences):
        """Present fences back to back and wait for every done."""
        items = [FenceCommand(kind=kind, **args) for kind, args in fences]
        await HartItemSeq(items=items).start(self.env.harts[hart].sequencer)
        for item in items:
            await self.wait_fence(item)
        return items

    async def fill_mshr(self):
        """Send eight misses from hart 1 whose leaf reads are held, so every MSHR entry of the slice walks or waits."""
        pages, self.block_base = self.page_in_slice(self.block_table, self.block_base, 8)
        for mapping in pages:
            self.axi.hold(mapping.pte_addresses[0])
        items = []
        for index, mapping in enumerate(pages):
            items += self.send(2 + index % 2, [CoreRequest(va=mapping.va | 0x10, priv=PRIV_S)])
        leaves = {mapping.pte_addresses[0] for mapping in pages}

        def full():
            held = sum(1 for entry in self.axi.held_reads if entry[0] in leaves)
            return all(item.accept_edge is not None for item in items) and held == self.cfg.num_walk \
                and self.mshr_free() == 0

        await self.until(full, "every MSHR entry taken by a held walk")
        self.logger.info(f"edge {self.edge}: MSHR of slice {SLICE} full, {self.cfg.num_walk} leaf reads held")
        return pages, items

    def release(self, pages):
        for mapping in pages:
            self.axi.release(mapping.pte_addresses[0])

    def check_bound(self, label, item, release_edge, retries):
        """Check an answer against the recovery rule of the interface specification (Fence wait and recovery)."""
        attempt = attempt_cycles(self.cfg)
        figure = (2 + retries) * attempt + 16 * CORE_STALL
        after = item.valid_edge - release_edge
        self.logger.info(f"{label}: answered {after} cycles after the release (figure {figure})")
        self.expect(after <= figure, f"{label}: {item} answered {after} cycles after the release, beyond {figure}")

    async def setup_contexts(self):
        self.setup_watch()
        for name, readings in (("ASID", (ASID_REQUEST, ASID_COLLIDE, ASID_NEUTRAL)),
                               ("VMID", (VMID_REQUEST, VMID_COLLIDE, VMID_NEUTRAL))):
            request, collide, neutral = (hash_readings(value) for value in readings)
            self.logger.info(f"{name} hashes of request, colliding and neutral contexts: {request}, {collide}, "
                             f"{neutral}")
            self.expect(request == collide, f"{name} {readings[1]:#x} does not collide with {readings[0]:#x}")
            self.expect(all(request[key] != neutral[key] for key in request),
                        f"{name} {readings[2]:#x} collides with {readings[0]:#x} under some reading")
        self.block_table = self.single_table(MODE_SV39)
        self.request_table = self.single_table(MODE_SV39)
        self.guest_table = self.gstage_table(MODE_SV39)
        self.block_base = BLOCK_BASE
        self.request_base = REQUEST_BASE
        await self.set_context(0, satp=self.request_table.atp(ASID_REQUEST), vsatp=0,
                               hgatp=self.guest_table.atp(VMID_REQUEST))
        await self.set_context(1, satp=self.block_table.atp(ASID_BLOCK))
        await self.set_broadcast((1 << self.cfg.num_harts) - 1)


def sfence(asid, rs1=None):
    return FENCE_SFENCE_VMA, dict(rs1=rs1 or 0, rs1_x0=rs1 is None, rs2=asid, rs2_x0=False)


def gvma(vmid):
    return FENCE_HFENCE_GVMA, dict(rs2=vmid, rs2_x0=False)


@pyuvm.test()
class ParkedMissHashedHistory(HashedTest):
    """A miss parked behind a full MSHR waits across more than eight fences of other contexts.

    Each round fills the home slice's MSHR with walks whose leaf reads are held, parks one request of
    hart 0 behind them, runs ten fences from hart 0 and then releases the walks. The request must be
    retried once when the oldest of the ten collides with its hashed context and is an rs1 = x0 form of
    its V, and never otherwise.
    """

    async def scenario(self):
        await self.setup_contexts()
        rounds = [
            ("V=0, neutral ASIDs only", 0, [sfence(ASID_NEUTRAL)] * FENCE_RUN, 0),
            ("V=0, colliding ASID beyond the last eight", 0,
             [sfence(ASID_COLLIDE)] + [sfence(ASID_NEUTRAL)] * (FENCE_RUN - 1), 1),
            ("V=0, colliding ASID among the last eight", 0,
             [sfence(ASID_COLLIDE)] + [sfence(ASID_NEUTRAL)] * 7, 0),
            ("V=0, colliding ASID by address beyond the last eight", 0,
             [sfence(ASID_COLLIDE, rs1=0x7000_0000)] + [sfence(ASID_NEUTRAL)] * (FENCE_RUN - 1), 0),
            ("V=1, neutral VMIDs only", 1, [gvma(VMID_NEUTRAL)] * FENCE_RUN, 0),
            ("V=1, colliding VMID beyond the last eight", 1,
             [gvma(VMID_COLLIDE)] + [gvma(VMID_NEUTRAL)] * (FENCE_RUN - 1), 1),
            ("V=1 request, V=0 fence of its ASID beyond the last eight", 1,
             [sfence(0)] + [gvma(VMID_NEUTRAL)] * (FENCE_RUN - 1), 0),
        ]
        for label, virt, fences, expected in rounds:
            await self.parked_round(label, virt, fences, expected)
        await self.drain()

    async def parked_round(self, label, virt, fences, expected):
        blockers, block_items = await self.fill_mshr()
        if virt:
            pages, self.request_base = self.page_in_slice(self.guest_table, self.request_base, 1, u=1)
        else:
            pages, self.request_base = self.page_in_slice(self.request_table, self.request_base, 1)
        item = CoreRequest(va=pages[0].va | 0x28, priv=PRIV_S, acc=ACC_READ, virt=virt)
        self.send(1, [item])
        await self.until(lambda: self.sends_of(item) and self.parked() >= 1, f"{label}: request parked")
        first = self.sends_of(item)[0][0]

        # Fence from the request's own hart while it waits, then let the MSHR drain
        await self.fence_run(0, fences)
        waited = self.starts_between(first, self.edge)
        release_edge = self.edge
        self.release(blockers)
        await self.wait_answer(item)
        for blocker in block_items:
            await self.wait_answer(blocker)

        sends = self.sends_of(item)
        retries = [kind for _, kind in self.fills_of(item) if kind == KIND_RETRY]
        self.logger.info(f"{label}: {item} waited across {waited} fence starts at slice {SLICE}, sent "
                         f"{len(sends)} times, fills {[KIND_NAMES[kind] for _, kind in self.fills_of(item)]}")
        self.expect(waited >= len(fences), f"{label}: the request waited across only {waited} of its {len(fences)} "
                                           f"fences at its slice")
        self.expect(len(sends) == expected + 1 and len(retries) == expected,
                    f"{label}: request sent {len(sends)} times with {len(retries)} RETRY fills, expected "
                    f"{expected} retries")
        self.check_bound(label, item, release_edge, len(sends) - 1)
        await self.edges(20)


@pyuvm.test()
class HashedRetriesCloseGuard(HashedTest):
    """Four requests parked behind a full MSHR are retried by colliding fences until the starvation guard closes.

    Each step runs ten colliding fences from hart 1 and releases one held walk, so the freed MSHR entry
    is taken by one request while every other parked request is retried. Once a slot has been retried
    four times, fence_ready must be low on every hart until that request is answered.
    """

    async def scenario(self):
        await self.setup_contexts()
        blockers, block_items = await self.fill_mshr()
        pages, self.request_base = self.page_in_slice(self.request_table, self.request_base, 4)
        items = [CoreRequest(va=mapping.va | 0x30, priv=PRIV_S, acc=ACC_READ) for mapping in pages]
        self.send(1, items)
        await self.until(lambda: self.parked() >= len(items), "four requests parked")

        # Release one held walk after each run of colliding fences until a slot has four retries
        released = 0
        closing = None
        self.storm_start = self.edge
        for step in range(8):
            await self.fence_run(1, [sfence(ASID_COLLIDE)] * FENCE_RUN)
            held = [entry[0] for entry in self.axi.held_reads]
            if not held:
                break
            self.axi.release(held[0])
            released += 1
            await self.edges(100)
            counts = self.retry_counts(items)
            self.logger.info(f"step {step}: {released} walks released, retries per request {counts}")
            closing = self.fourth_retry(items)
            if closing is not None:
                break
        self.expect(closing is not None, "no request was retried four times, so the guard was never tested")

        # A fence presented while the guard is closed must wait for the answer
        probe = FenceCommand(kind=FENCE_SFENCE_VMA, rs2=ASID_NEUTRAL, rs2_x0=False)
        await HartItemSeq(items=[probe]).start(self.env.harts[0].sequencer)
        await self.edges(50)
        release_edge = self.edge
        self.release(blockers)
        for item in items + block_items:
            await self.wait_answer(item, timeout=8000)
        await self.wait_fence(probe)
        counts = self.retry_counts(items)
        self.logger.info(f"retries per request {counts}, probe fence accepted at edge {probe.accept_edge}")
        for item, count in zip(items, counts):
            self.check_bound(f"request {item}", item, release_edge, count)
        if closing is not None:
            self.check_guard(closing, probe)
        await self.drain()

    def retry_counts(self, items):
        return [max(0, len(self.sends_of(item)) - 1) for item in items]

    def fourth_retry(self, items):
        """Return (request, edge of its fourth RETRY fill, edge of the resend) once a request has four."""
        for item in items:
            retries = [edge for edge, kind in self.fills_of(item) if kind == KIND_RETRY]
            sends = self.sends_of(item)
            if len(retries) >= RETRY_LIMIT and len(sends) > RETRY_LIMIT:
                return item, retries[RETRY_LIMIT - 1], sends[RETRY_LIMIT][0]
        return None

    def check_guard(self, closing, probe):
        """fence_ready is low on every hart from two cycles after the fourth retry until the answer."""
        item, fill_edge, send_edge = closing
        low_all = [edge for edge, ready in self.ready_low if ready == 0]
        first_low = next((edge for edge in low_all if edge > fill_edge), None)
        self.logger.info(f"fourth RETRY of {item} reached its L1 at edge {fill_edge} and was sent again at edge "
                         f"{send_edge}, fence_ready low on every hart from edge {first_low}, answer at edge "
                         f"{item.valid_edge}, probe accepted at edge {probe.accept_edge}")
        self.expect(first_low is not None and fill_edge < first_low <= send_edge + 2,
                    f"fence_ready low on every hart from edge {first_low}, expected after the fourth RETRY at edge "
                    f"{fill_edge} and by two cycles after the resend at edge {send_edge}")
        if first_low is None:
            return
        low_edges = {edge for edge in low_all}
        gaps = [edge for edge in range(first_low, item.valid_edge) if edge not in low_edges]
        self.expect(not gaps, f"fence_ready rose on some hart while the guard was closed, at edges {gaps[:8]}")
        before = [edge for edge, ready in self.ready_low if self.storm_start <= edge < fill_edge and not ready & 1]
        self.expect(not before, f"hart 0, which presented no fence, saw fence_ready low before the fourth retry, at "
                                f"edges {before[:8]}")
        self.expect(probe.accept_edge is not None and probe.accept_edge >= item.valid_edge,
                    f"the probe fence was accepted at edge {probe.accept_edge}, before the answer at edge "
                    f"{item.valid_edge}")


@pyuvm.test()
class WaitingResultBehindFences(HashedTest):
    """A walk result waits in the walk unit's output register while fences of another ASID stream.

    Walk A has misses from every port joined to it, so the MSHR is busy answering them while walk B,
    released a few cycles later, waits to be taken. Walk C of the other slice, released with A, has
    a miss from every port too, so its answers meet A's at the L1s. Both harts present SFENCE.VMA of a neutral ASID
    back to back throughout. A fill that reaches its L1 more than eight fences after its count must
    be dropped and its miss sent again, and every request must still be answered as the model
    predicts.
    """

    async def scenario(self):
        await self.setup_contexts()
        harts = self.cfg.num_harts
        for hart in range(harts):
            await self.set_context(hart, satp=self.request_table.atp(ASID_REQUEST))
        await self.set_space([0] * harts)
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        self.loads = []
        self.last_port = (0, 0)
        self.env.pins.edge_hooks.append(self.watch_result_port)
        self.drops = []
        self.worst = 0
        for trial, offset in enumerate((0, 1, 2, 3, 4, 6, 8, 10)):
            trial_start = self.edge
            pages, self.request_base = self.page_in_slice(self.request_table, self.request_base, 2)
            first, second = pages
            other, self.request_base = self.page_in_slice(self.request_table, self.request_base, 1, home=1 - SLICE)
            other_axi = self.env.slices[1 - SLICE].memory
            for mapping in pages:
                self.axi.hold(mapping.pte_addresses[0])
            other_axi.hold(other[0].pte_addresses[0])
            late = self.send(0, [CoreRequest(va=second.va | 0x40, priv=PRIV_S)])
            await self.until(lambda: second.pte_addresses[0] in {entry[0] for entry in self.axi.held_reads},
                             f"trial {trial}: leaf read of walk B held")
            # Join two misses of every port to A, and two to walk C of the other slice, whose answers meet A's
            # at the L1s
            joined = []
            for port in range(self.cfg.num_l1):
                targets = (first, other[0], first) if port else (first, other[0])
                joined += self.send(port, [CoreRequest(va=mapping.va | (0x100 * index + 8 * port), priv=PRIV_S)
                                           for index, mapping in enumerate(targets)])
            await self.until(lambda: first.pte_addresses[0] in {entry[0] for entry in self.axi.held_reads},
                             f"trial {trial}: leaf read of walk A held")
            await self.edges(40)

            # Stream fences from both harts and release A, then B, inside the stream
            streams = [cocotb.start_soon(self.fence_run(hart, [sfence(ASID_NEUTRAL)] * 24)) for hart in range(harts)]
            await self.edges(30)
            self.axi.release(first.pte_addresses[0])
            other_axi.release(other[0].pte_addresses[0])
            await self.edges(offset)
            self.axi.release(second.pte_addresses[0])
            for item in late + joined:
                await self.wait_answer(item)
            for stream in streams:
                await stream

            # Count the fills that were dropped and sent again, and the fences that B's fill trailed
            for port in range(self.cfg.num_l1):
                for edge, page, kinds in self.resends(port, late + joined, trial_start, self.edge):
                    if kinds and KIND_RETRY not in kinds:
                        self.drops.append((trial, port, edge, page << 12, [KIND_NAMES[kind] for kind in kinds]))
            fills = self.fills_of(late[0])
            if fills:
                load = max((edge for edge in self.loads if edge < fills[0][0]), default=fills[0][0])
                gap = self.starts_between(load, fills[0][0])
                self.worst = max(self.worst, gap)
                self.logger.info(f"trial {trial} (B released {offset} cycles after A): B shown at the result port at "
                                 f"edge {load}, its fill reached the L1 at edge {fills[0][0]} after {gap} fence "
                                 f"starts, sent {len(self.sends_of(late[0]))} times")
            await self.edges(40)
        self.logger.info(f"fills dropped and sent again (trial, port, edge, page, fills) {self.drops}, at most "
                         f"{self.worst} fence starts between B shown and its fill")
        await self.drain()

    def check(self):
        super().check()

        # Raise the missing drop only once every other check has passed, because the pytest case expects this type alone
        if not self.drops:
            raise NoLateFillDropped(f"no fill was dropped for trailing the L1 by more than eight fences (at most "
                                    f"{self.worst} fence starts at slice {SLICE} between walk B shown and its fill "
                                    f"at the L1)")

    def watch_result_port(self, edge):
        if self.env.pins.in_reset:
            return
        valid = (read_int(self.dut.obs_walk_rsp_valid) >> SLICE) & 1
        ready = (read_int(self.dut.obs_walk_rsp_ready) >> SLICE) & 1
        last_valid, last_ready = self.last_port
        if valid and (not last_valid or last_ready):
            self.loads.append(edge)
        self.last_port = (valid, ready)


def test_top_hashed_parked():
    run_top(__file__, testcase="ParkedMissHashedHistory", run_name="test_top_hashed_parked")


def test_top_hashed_guard():
    run_top(__file__, testcase="HashedRetriesCloseGuard", run_name="test_top_hashed_guard")


@pytest.mark.xfail(strict=True, raises=NoLateFillDropped,
                   reason="On the reduced build a walk result waits in the walk unit's output register across at "
                          "most four fence starts, so no fill reaches its L1 more than eight fences after its count")
def test_top_hashed_late_fill():
    with known_failure(NoLateFillDropped):
        run_top(__file__, testcase="WaitingResultBehindFences", run_name="test_top_hashed_late_fill")
