"""Slice pipeline testbench: NAPOT installs under load, fences and reset"""

import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import slice_model as sm  # noqa: E402
from slice_model import KIND_ENTRY, SIZE_4K, SIZE_64K  # noqa: E402
from test_slice import CTX_A, CTX_B, ROW_STRIDE, SliceBench, run_slice_unit  # noqa: E402

# Regions have VPN bit 4 set, so their NAPOT entries sit in bank 0 at row VPN[8:5] and their 4 KiB
# entries in bank 1. The hot pages fill three ways of bank 0, row 0, which no region uses.
HOT_BASE = 0x130000
FIRST_GIB = 0x200000
SECOND_GIB = 0x240000
PROBE_PAGES = (0, 7, 15)
WALK_CONTEXT = ("space", "virt", "vmid", "asid")


def region_vpn(base, index, row):
    return base + 0x200 * index + 0x10 + 0x20 * row


class Probe:
    """One lookup of a page of a NAPOT range, sent at its due cycle and judged from its answer."""

    def __init__(self, ctx, vpn, due, expect_hit, ppn=None, label=""):
        self.ctx = ctx
        self.vpn = vpn
        self.due = due
        self.expect_hit = expect_hit
        self.ppn = ppn
        self.label = label
        self.req = None

    def send(self, bench):
        """Queue the probe right behind the miss being presented, so it reaches the slice when due."""
        if not bench.send_miss(self.ctx, self.vpn):
            return False
        self.sent_at = bench.cycle
        self.req = bench.misses.pop()
        bench.misses.insert(1, self.req)
        return True

    def judge(self, bench):
        answer = next(((now, fill) for now, req, fill in bench.answer_log if req is self.req), None)
        if answer is None:
            return f"{self.label}: probe of vpn {self.vpn:#x} sent in cycle {self.sent_at} was never answered"
        now, fill = answer
        context = tuple(self.ctx.fields[name] for name in WALK_CONTEXT)
        walked = any(self.sent_at <= cycle <= now and vpn == self.vpn and walk_context == context
                     for cycle, vpn, walk_context in bench.walk_log)
        if not self.expect_hit:
            if not walked:
                return f"{self.label}: vpn {self.vpn:#x} answered from the L2 in cycle {now} after a covering fence"
            return None
        if walked:
            return (f"{self.label}: vpn {self.vpn:#x} walked again, sent in cycle {self.sent_at}, "
                    f"{sm.INSTALL_BOUND} cycles after the NAPOT answer")
        if fill["kind"] != KIND_ENTRY or fill["size"] != SIZE_64K or fill["ppn"] != self.ppn | (self.vpn & 0xF):
            return (f"{self.label}: vpn {self.vpn:#x} answered kind {fill['kind']} size {fill['size']} "
                    f"ppn {fill['ppn']:#x}, not the NAPOT translation {self.ppn | (self.vpn & 0xF):#x}")
        return None


class NapotBench(SliceBench):
    """The slice bench with steady hot lookups, NAPOT walk leaders and probes timed from their answers."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.fill_ready_rate = 1.0
        self.walker.nocache_rate = 0.0
        self.walker.count = 4
        self.hot = []
        self.walk_log = []
        self.leaders = []
        self.probes = []
        self.extra = []
        accept = self.walker.accept

        # Log every walk with the context of its miss
        def logged(word, now, stamp):
            accept(word, now, stamp)
            req = self.walker.engines[-1]["req"]
            self.walk_log.append((now, req["vpn"], tuple(req[name] for name in WALK_CONTEXT)))

        self.walker.accept = logged

    async def warm(self):
        self.hot = [self.map_page(CTX_A, HOT_BASE + ROW_STRIDE * k, SIZE_4K, 0x1900000 + k) for k in range(3)]
        for page in self.hot:
            self.send_miss(CTX_A, page.vpn)
            await self.drain()

    def lead(self, page, vpn, delay=None, pages=PROBE_PAGES, ctx=CTX_A):
        """Send the miss that walks page at vpn, as soon as the queue takes it, and probe pages of its
        range once the bound has passed after its answer."""
        if delay is not None:
            self.walker.fixed[vpn] = delay
        self.leaders.append(dict(req=None, vpn=vpn, page=page, pages=pages, ctx=ctx, answered=None))
        self.send_leaders()

    def send_leaders(self):
        for leader in self.leaders:
            if leader["req"] is None:
                if not self.send_miss(leader["ctx"], leader["vpn"]):
                    return
                leader["req"] = self.misses[-1]

    def answered_at(self, req):
        if req is None:
            return None
        return next((now for now, answered, _ in self.answer_log if answered is req), None)

    def schedule(self):
        self.send_leaders()
        for leader in self.leaders:
            if leader["answered"] is not None:
                continue
            now = self.answered_at(leader["req"])
            if now is None:
                continue
            leader["answered"] = now
            page = leader["page"]
            for offset in leader["pages"]:
                self.probes.append(Probe(leader["ctx"], page.vpn + offset, now + sm.INSTALL_BOUND, True,
                                         page.ppn, f"range {page.vpn:#x}"))

    async def steady(self, cycles, until_done=False):
        """Keep four hot lookups queued in every cycle, and send every probe when it is due."""
        for _ in range(cycles):
            self.schedule()
            for probe in self.probes:
                if probe.req is None and self.cycle >= probe.due:
                    probe.send(self)
            for source in list(self.extra):
                source(self)
            while len(self.misses) < 4 and self.hot:
                if not self.send_miss(CTX_A, self.rng.choice(self.hot).vpn):
                    break
            await self.cycles(1)
            if until_done and self.settled():
                break

    def settled(self):
        if any(leader["answered"] is None for leader in self.leaders):
            return False
        return all(probe.req is not None and self.answered_at(probe.req) is not None for probe in self.probes)

    def verdicts(self):
        return [text for text in (probe.judge(self) for probe in self.probes) if text]

    def close(self, name):
        self.schedule()
        errors = self.verdicts()
        unanswered = [leader["page"].vpn for leader in self.leaders if leader["answered"] is None]
        errors += [f"NAPOT walk of range {vpn:#x} never answered" for vpn in unanswered]
        hits = sum(1 for probe in self.probes if probe.expect_hit)
        self.log.info(f"{name}: {len(self.leaders)} NAPOT walks, {len(self.probes)} probes ({hits} expected to hit), "
                      f"{len(errors)} failed")
        for text in errors[:8]:
            self.log.error(text)
        self.errors.extend(errors)


@cocotb.test()
async def test_napot_back_to_back(dut):
    """Four NAPOT results end in one cycle, then one or two cycles apart, then inside each other's scrubs."""
    bench = NapotBench(dut, 41)
    await bench.start()
    await bench.warm()
    for round_index, spacing in enumerate((0, 1, 9)):
        for slot in range(4):
            row = 1 + 4 * round_index + slot
            vpn = region_vpn(FIRST_GIB, round_index, row)
            page = bench.map_page(CTX_A, vpn, SIZE_64K, 0x2000000 + 0x100 * row)
            bench.lead(page, vpn + 1 + slot, delay=20 + spacing * slot)
        bench.log.info(f"round {round_index}: four NAPOT walks ending {spacing} cycles apart")
        await bench.steady(sm.INSTALL_BOUND + 200, until_done=True)
    await bench.steady(sm.INSTALL_BOUND + 100, until_done=True)
    bench.close("napot back to back")
    await bench.drain()
    bench.finish("napot back to back")


@cocotb.test()
async def test_napot_full_queue(dut):
    """Twelve NAPOT walks as fast as four engines allow, among 4 KiB fills and by-address fence probes."""
    bench = NapotBench(dut, 42)
    await bench.start()
    await bench.warm()
    for row in range(1, 13):
        vpn = region_vpn(FIRST_GIB, 0, row)
        page = bench.map_page(CTX_A, vpn, SIZE_64K, 0x2100000 + 0x100 * row)
        bench.lead(page, vpn + row % 16, delay=6)

    # 4 KiB fills in bank 1 outside every range, and fences of addresses nobody maps
    cold = [bench.map_page(CTX_A, 0x380010 + 0x20 * k + k, SIZE_4K, 0x2200000 + k) for k in range(8)]
    state = dict(cold=list(cold), fences=0)

    def mix(bench):
        if state["cold"] and bench.cycle % 3 == 0 and bench.send_miss(CTX_A, state["cold"][-1].vpn):
            state["cold"].pop()
        if state["fences"] < 10 and bench.cycle % 11 == 0:
            bench.send_fence(use_addr=1, vpn=0x7000000 + state["fences"])
            state["fences"] += 1

    bench.extra.append(mix)
    await bench.steady(120)
    await bench.steady(sm.INSTALL_BOUND + 1500, until_done=True)
    assert not state["cold"] and state["fences"] == 10, f"the mix did not finish: {state}"
    bench.close("napot full queue")
    await bench.drain()
    bench.finish("napot full queue")


@cocotb.test()
async def test_napot_fence_mid_scrub(dut):
    """A by-address fence covers a pending NAPOT install at points across its scrubs; a second range
    queued behind it stays uncovered."""
    bench = NapotBench(dut, 43)
    await bench.start()
    await bench.warm()
    for round_index, offset in enumerate((0, 3, 8, 17, 40, 90, 150, 240)):
        covered_vpn = region_vpn(FIRST_GIB, round_index, 1 + round_index % 7)
        kept_vpn = region_vpn(SECOND_GIB, round_index, 8 + round_index % 7)
        covered = bench.map_page(CTX_A, covered_vpn, SIZE_64K, 0x2300000 + 0x100 * round_index)
        kept = bench.map_page(CTX_A, kept_vpn, SIZE_64K, 0x2400000 + 0x100 * round_index)
        walker_first = len(bench.leaders)
        bench.lead(covered, covered_vpn + 1, delay=12, pages=())
        bench.lead(kept, kept_vpn + 2, delay=13)
        leader = bench.leaders[walker_first]
        while bench.answered_at(leader["req"]) is None:
            await bench.steady(1)
        fence_at = bench.answered_at(leader["req"]) + offset
        while bench.cycle < fence_at:
            await bench.steady(1)

        # Remap the covered range and fence one of its pages
        bench.remap(covered, ppn=covered.ppn + 0x10000)
        bench.send_fence(use_addr=1, vpn=covered_vpn + 7)
        while bench.fences or bench.unacked:
            await bench.steady(1)
        bench.log.info(f"round {round_index}: fence {offset} cycles after the NAPOT answer acknowledged "
                       f"in cycle {bench.cycle}")
        bench.probes.append(Probe(CTX_A, covered_vpn + 9, bench.cycle, False, label=f"covered {covered_vpn:#x}"))
        await bench.steady(sm.INSTALL_BOUND + 200, until_done=True)
    bench.close("napot fence mid-scrub")
    await bench.drain()
    bench.finish("napot fence mid-scrub")


@cocotb.test()
async def test_napot_over_l2_4k(dut):
    """4 KiB entries of a range, one of them global from another ASID, are in the L2 when a walk of the
    range returns NAPOT; lookups of them continue through the scrub."""
    bench = NapotBench(dut, 44)
    await bench.start()
    await bench.warm()
    for round_index in range(6):
        vpn = region_vpn(FIRST_GIB, round_index, 1 + round_index)
        old = [bench.map_page(CTX_A, vpn + k, SIZE_4K, 0x2500000 + 0x100 * round_index + k) for k in (3, 9)]
        old.append(bench.map_page(CTX_B, vpn + 12, SIZE_4K, 0x2600000 + round_index, glob=True))
        for page in old:
            bench.send_miss(CTX_A if not page.glob else CTX_B, page.vpn)
        await bench.drain()

        # Rewrite the range as one NAPOT page without a fence, as software may
        for page in old:
            bench.unmap(page)
        napot = bench.map_page(CTX_A, vpn, SIZE_64K, 0x2700000 + 0x100 * round_index)
        bench.lead(napot, vpn + 5, delay=10 + round_index, pages=(0, 3, 9, 12, 15))
        state = dict(left=60)

        def old_lookups(bench, vpn=vpn, state=state):
            if state["left"] and bench.cycle % 5 == 0:
                state["left"] -= 1
                choice = bench.rng.choice((3, 9, 12))
                bench.send_miss(CTX_B if choice == 12 and bench.rng.random() < 0.5 else CTX_A, vpn + choice)

        bench.extra = [old_lookups]
        await bench.steady(sm.INSTALL_BOUND + 300, until_done=True)
        bench.extra = []
    bench.close("napot over 4 KiB entries")
    await bench.drain()
    bench.finish("napot over 4 KiB entries")


@cocotb.test()
async def test_napot_reset_mid_scrub(dut):
    """Reset at points across a NAPOT install, then every page of the range must walk again and a new
    install of the range must land."""
    bench = NapotBench(dut, 45)
    await bench.start()
    for round_index, offset in enumerate((0, 2, 5, 11, 30, 70, 150, 260)):
        await bench.warm()
        vpn = region_vpn(FIRST_GIB, 0, 3)
        old = bench.map_page(CTX_A, vpn + 4, SIZE_4K, 0x2800000 + round_index)
        bench.send_miss(CTX_A, old.vpn)
        await bench.drain()
        bench.unmap(old)
        napot = bench.map_page(CTX_A, vpn, SIZE_64K, 0x2900000 + 0x100 * round_index)
        bench.lead(napot, vpn + 1, delay=8, pages=())
        leader = bench.leaders[-1]
        while bench.answered_at(leader["req"]) is None:
            await bench.steady(1)
        reset_at = bench.answered_at(leader["req"]) + offset
        while bench.cycle < reset_at:
            await bench.steady(1)
        bench.log.info(f"round {round_index}: reset {offset} cycles after the NAPOT answer, cycle {bench.cycle}")
        bench.close(f"napot reset round {round_index}")
        assert not bench.errors, f"{len(bench.errors)} errors before reset, first: {bench.errors[0]}"

        # Reset, and a fresh model that knows nothing installed before it
        dut.rst_n.value = 0
        bench.in_reset = True
        await bench.cycles(3)
        bench.stopped = True
        fresh = NapotBench(dut, 50 + round_index)
        fresh.cycle = bench.cycle
        small = [fresh.map_page(CTX_A, vpn + k, SIZE_4K, 0x2A00000 + 0x100 * round_index + k) for k in range(16)]
        fresh.probes = [Probe(CTX_A, page.vpn, 0, False, label=f"after reset {round_index}") for page in small]
        assert fresh.probes[0].send(fresh), "the first-cycle probe could not be queued"
        cocotb.start_soon(fresh.run())
        await fresh.cycles(1)
        dut.rst_n.value = 1
        fresh.in_reset = False
        await fresh.steady(400, until_done=True)

        # Install the range again as NAPOT after reset, under steady lookups
        await fresh.warm()
        for page in small:
            fresh.unmap(page)
        again = fresh.map_page(CTX_A, vpn, SIZE_64K, 0x2B00000 + 0x100 * round_index)
        fresh.send_fence(use_asid=1, asid=CTX_A.fields["asid"])
        await fresh.drain()
        fresh.lead(again, vpn + 2, delay=8)
        await fresh.steady(sm.INSTALL_BOUND + 200, until_done=True)
        fresh.close(f"napot after reset {round_index}")
        await fresh.drain()
        fresh.finish(f"napot reset mid-scrub {round_index}")
        bench = fresh
        bench.leaders, bench.probes = [], []


CASES = ["test_napot_back_to_back", "test_napot_full_queue", "test_napot_fence_mid_scrub", "test_napot_over_l2_4k",
         "test_napot_reset_mid_scrub"]


@pytest.mark.parametrize("case", [pytest.param(name, id=name.removeprefix("test_")) for name in CASES])
def test_slice_napot(case):
    """Build the slice pipeline testbench and run one NAPOT case."""
    run_slice_unit("test_slice_napot", f"slice_{case.removeprefix('test_')}", testcase=case)
