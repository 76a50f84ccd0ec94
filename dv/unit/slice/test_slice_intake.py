"""Slice pipeline testbench: misses that wait in the L2's intake buffer"""

import sys
from pathlib import Path

import cocotb

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import slice_model as sm  # noqa: E402
from slice_model import FMSG, KIND_ENTRY, KIND_RETRY, MISS, SIZE_2M, SIZE_4K  # noqa: E402
from test_slice import (CTX_A, CTX_B, CTX_V, PARAMS, SliceBench, answer_of, hold_walks,  # noqa: E402
                        run_slice_unit, value)
from test_slice_pipeline import OPS, watch  # noqa: E402
from test_slice_range import lookup  # noqa: E402

INTAKE_DEPTH = 2


def new_bench(dut, seed):
    bench = SliceBench(dut, seed)
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    return bench


class IntakeWatch:
    """Records, from the pipeline registers, every miss that enters P1 from the intake, the fence starts and
    finishes at the slice, and how often P0 went to a fill or probe while the intake was full."""

    def __init__(self, bench):
        self.bench = bench
        self.looked = []
        self.looked_at = {}
        self.starts = {}
        self.finishes = {}
        self.full_fill = 0
        self.full_probe = 0
        self.feed = None
        watch(bench, self.sample)

    def sample(self, now):
        dut = self.bench.dut
        l2 = dut.u_l2
        if self.feed is not None:
            self.feed()
        if value(l2.p1_valid) and value(l2.p1_op) == OPS["LOOK"] and not value(l2.p1_parked):
            miss_id = MISS.unpack(value(l2.p1_miss))["id"]
            self.looked.append(miss_id)
            self.looked_at.setdefault(miss_id, []).append(now)
        if value(dut.sf_start_valid):
            self.starts[FMSG.unpack(value(dut.sf_msg))["seq"]] = now
        if value(dut.sf_finish_valid):
            self.finishes[FMSG.unpack(value(dut.sf_msg))["seq"]] = now
        if value(l2.u_intake.intake_fill) == INTAKE_DEPTH:
            if value(l2.issue_fill) or value(l2.issue_cam_fill):
                self.full_fill += 1
            if value(l2.issue_probe):
                self.full_probe += 1

    def waiting(self, miss_id, since):
        """A miss waits in the intake when the slice accepted it and it has not entered P1 since."""
        accepted = any(req_id == miss_id and at >= since for req_id, _, at in self.bench.accept_log)
        return accepted and not any(at >= since for at in self.looked_at.get(miss_id, []))


async def accepted(bench, miss_id, limit=50):
    for _ in range(limit):
        if miss_id in bench.board.outstanding:
            return
        await bench.cycles(1)
    raise AssertionError(f"miss ID {miss_id} was not accepted within {limit} cycles")


async def block_intake(bench, intake, ctx, vpn, limit=20):
    """Hold the answers and send hits until one of them stays in the intake, because the response queue has no
    room for another lookup. Return the ID of that hit."""
    bench.fill_ready_rate = 0.0
    for _ in range(limit):
        since = bench.cycle
        bench.send_miss(ctx, vpn)
        miss_id = bench.misses[-1]["id"]
        await accepted(bench, miss_id)
        await bench.cycles(4)
        if intake.waiting(miss_id, since):
            return miss_id
    raise AssertionError(f"no hit stayed in the intake after {limit} hits with the answers held")


@cocotb.test()
async def test_intake_behind_fills_and_probes(dut):
    """Walk results and the probes of by-address fences of another ASID take P0 while a hit arrives in every
    cycle. The intake fills, every miss enters P1 in the order in which the slice accepted it, and every answer
    matches the model."""
    bench = new_bench(dut, 81)
    await bench.start()
    bench.walker.count = PARAMS["MSHR_ENTRIES"]
    intake = IntakeWatch(bench)
    hot = [bench.map_page(CTX_A, 0x7A0003 + 0x40 * k, SIZE_4K, 0x4A00000 + k) for k in range(2)]
    for page in hot:
        await lookup(bench, CTX_A, page.vpn)
    await bench.cycles(sm.INSTALL_BOUND)

    # Keep three hits queued at the port while a round is active
    state = dict(active=False, turn=0)

    def feed():
        while state["active"] and len(bench.misses) < 3:
            bench.send_miss(CTX_A, hot[state["turn"] % 2].vpn)
            state["turn"] += 1

    intake.feed = feed
    for round_index in range(8):
        base = 0x7B0000 + 0x1000 * round_index
        walked = [bench.map_page(CTX_A, base + 0x20 * k + 1, SIZE_4K, 0x4B00000 + 0x10 * round_index + k)
                  for k in range(3)]
        walked.append(bench.map_page(CTX_A, 0x8000000 + 0x200 * round_index, SIZE_2M, 0x4C00000))

        # Start four walks and end them together, a few cycles after the hits start
        vpns = [page.vpn for page in walked]
        bench.walker.fixed = {vpn: 1000 for vpn in vpns}
        for vpn in vpns:
            bench.send_miss(CTX_A, vpn)
        end = bench.cycle + 30
        await hold_walks(bench, vpns, [end + (k % 2) * (round_index % 3) for k in range(len(vpns))])
        bench.walker.fixed = {}
        while bench.cycle < end - 4:
            await bench.cycles(1)

        # Send by-address fences of another ASID, whose probes take P0 among the fills
        state["active"] = True
        for cycle in range(end - 4, end + 24):
            while bench.cycle < cycle:
                await bench.cycles(1)
            if cycle - end in (round_index % 4, 4 + round_index % 5, 9):
                bench.send_fence(use_addr=1, vpn=0x7F0000 + cycle, use_asid=1, asid=CTX_B.fields["asid"])
        state["active"] = False
        await bench.drain()
        bench.log.info(f"round {round_index}: P0 went to a fill {intake.full_fill} times and to a probe "
                       f"{intake.full_probe} times with the intake full so far")
        for page in walked:
            bench.unmap(page)
        bench.send_fence(use_addr=1, vpn=walked[-1].vpn)
        for page in walked[:-1]:
            bench.send_fence(use_addr=1, vpn=page.vpn)
        await bench.drain()

    # Expect lookups in acceptance order, as the testbench recorded it
    order = [req_id for req_id, _, _ in bench.accept_log]
    first = next((index for index, (ours, theirs) in enumerate(zip(order, intake.looked)) if ours != theirs), None)
    bench.log.info(f"{len(order)} misses accepted, {len(intake.looked)} entered P1 from the intake")
    assert intake.looked == order, \
        f"misses entered P1 out of acceptance order, first difference at miss {first}"
    assert intake.full_fill > 0, "P0 never went to a fill while the intake was full"
    assert intake.full_probe > 0, "P0 never went to a probe while the intake was full"
    bench.finish("intake behind fills and probes")


# Covering fence forms for a V=0 page of CTX_A, which leave the V=1 hits that hold the answers alone
FENCE_FORMS = [
    ("SFENCE.VMA by ASID", lambda page: dict(use_asid=1, asid=CTX_A.fields["asid"])),
    ("SFENCE.VMA by address", lambda page: dict(use_addr=1, vpn=page.vpn)),
    ("SFENCE.VMA by address and ASID", lambda page: dict(use_addr=1, vpn=page.vpn, use_asid=1,
                                                         asid=CTX_A.fields["asid"])),
    ("SFENCE.VMA of everything", lambda page: dict()),
]


@cocotb.test()
async def test_intake_fence_while_waiting(dut):
    """A miss to a page in the L2 waits in the intake behind held answers while the page is remapped and a
    covering fence starts at the slice. The answers are released when the fence starts, or only after it has
    finished. The miss must be retried when the model says the fence retries it, and otherwise answered with
    the new translation, or with the old one stamped before the fence."""
    bench = new_bench(dut, 82)
    await bench.start()
    bench.resend = False
    intake = IntakeWatch(bench)
    filler = bench.map_page(CTX_V, 0x7C0005, SIZE_4K, 0x4D00000)
    await lookup(bench, CTX_V, filler.vpn)
    round_index = 0
    for name, form in FENCE_FORMS:
        for release in ("start", "finish"):
            label = f"{name}, answers released at the fence's {release}"
            page = bench.map_page(CTX_A, 0x7D0002 + 0x40 * round_index, SIZE_4K, 0x4E00000 + 0x10 * round_index)
            await lookup(bench, CTX_A, page.vpn)
            await bench.cycles(sm.INSTALL_BOUND)
            _, hit, _ = await lookup(bench, CTX_A, page.vpn)
            assert hit, f"{label}: {page.vpn:#x} was not in the L2 before the fence"
            old_ppn = page.fill_fields(page.vpn)["ppn"]

            # Fill the response path, then queue the miss in the intake behind a held hit
            await block_intake(bench, intake, CTX_V, filler.vpn)
            since = bench.cycle
            bench.send_miss(CTX_A, page.vpn)
            req = bench.misses[-1]
            await accepted(bench, req["id"])
            await bench.cycles(2)
            assert intake.waiting(req["id"], since), f"{label}: miss ID {req['id']} is not in the intake"

            # Remap the page and fence it while the miss waits
            page = bench.remap(page)
            fence_seq = (bench.next_seq + len(bench.fences)) % sm.SEQ_MOD
            bench.send_fence(**form(page))
            for _ in range(50):
                if fence_seq in intake.starts and intake.starts[fence_seq] >= since:
                    break
                await bench.cycles(1)
            assert fence_seq in intake.starts, f"{label}: fence {fence_seq} never started"
            assert intake.waiting(req["id"], since), f"{label}: the miss left the intake before the fence started"
            if release == "finish":
                for _ in range(200):
                    if not bench.unacked:
                        break
                    await bench.cycles(1)
                assert not bench.unacked, f"{label}: fence {fence_seq} was not acknowledged with the answers held"
                assert intake.waiting(req["id"], since), \
                    f"{label}: the miss left the intake before the fence finished"
            waited = bench.cycle - since
            bench.fill_ready_rate = 1.0
            await bench.drain()

            # Expect the outcome that the model gives for the fence
            taken = answer_of(bench, req["id"], since)
            assert taken is not None, f"{label}: miss ID {req['id']} was not answered"
            fill = taken[1]
            fence = bench.board.fences[fence_seq][0]
            retry = sm.fence_retries_lookup(fence, req)
            new_ppn = page.fill_fields(page.vpn)["ppn"]
            stamped_before = 0 < (fence_seq - fill["seq"]) % sm.SEQ_MOD < sm.SEQ_MOD // 2
            kind = {KIND_ENTRY: "an entry", KIND_RETRY: "a retry"}.get(fill["kind"], "a fault")
            bench.log.info(f"{label}: miss waited {waited} cycles in the intake, answered with {kind} "
                           f"stamped {fill['seq']}, the model expects {'a retry' if retry else 'no retry'}")
            if retry:
                assert fill["kind"] == KIND_RETRY, f"{label}: answered {fill}, the model expects a retry"
            else:
                assert fill["kind"] == KIND_ENTRY, f"{label}: answered {fill}, the model expects an entry"
                assert fill["ppn"] == new_ppn or (fill["ppn"] == old_ppn and stamped_before), \
                    f"{label}: answered ppn {fill['ppn']:#x} stamped {fill['seq']}, new translation {new_ppn:#x}"
                if release == "finish":
                    assert fill["ppn"] == new_ppn, \
                        f"{label}: answered the old translation {fill['ppn']:#x} after the fence finished"
            bench.unmap(page)
            bench.send_fence()
            await bench.drain()
            round_index += 1
    bench.finish("intake fence while waiting")


@cocotb.test()
async def test_intake_reset_holding_miss(dut):
    """Reset while misses wait in the intake, then a miss presented in the first cycle after reset. miss_ready
    must be low in reset and in that first cycle, the new miss must be taken in the second cycle, and nothing
    accepted before reset may be answered after it."""
    bench = new_bench(dut, 83)
    await bench.start()
    l2 = dut.u_l2
    intake = IntakeWatch(bench)
    filler = bench.map_page(CTX_V, 0x7E0006, SIZE_4K, 0x4F00000)
    await lookup(bench, CTX_V, filler.vpn)
    await bench.cycles(sm.INSTALL_BOUND)
    await block_intake(bench, intake, CTX_V, filler.vpn)
    bench.send_miss(CTX_V, filler.vpn)
    await accepted(bench, bench.misses[-1]["id"])
    await bench.cycles(2)
    held = value(l2.u_intake.intake_fill)
    assert held == INTAKE_DEPTH, f"the intake holds {held} misses before reset, not {INTAKE_DEPTH}"
    open_ids = set(bench.board.outstanding)

    # Reset for three cycles with the intake full
    dut.rst_n.value = 0
    bench.in_reset = True
    low = []
    for _ in range(3):
        await bench.cycles(1)
        low.append(value(dut.miss_ready))
    assert not any(low), f"miss_ready {low} in reset"
    bench.stopped = True

    # Present a miss in the first cycle after reset, with IDs that the old misses do not use
    fresh = new_bench(dut, 84)
    fresh.cycle = bench.cycle
    fresh.free_ids = [miss_id for miss_id in fresh.free_ids if miss_id not in open_ids]
    fresh.map_page(CTX_V, filler.vpn, SIZE_4K, 0x4F00000)
    page = fresh.map_page(CTX_A, 0x7E1000, SIZE_4K, 0x5000000)
    fresh.send_miss(CTX_A, page.vpn)
    first = fresh.misses[0]
    first_cycle = fresh.cycle
    dut.rst_n.value = 1
    dut.miss_valid.value = 1
    dut.miss_msg.value = MISS.pack(**{name: first[name] for name, _, _ in MISS.fields})
    ready_first = value(dut.miss_ready)

    # Let the new bench drive from the second cycle after reset
    readies = {}
    watch(fresh, lambda now: readies.setdefault(now, value(dut.miss_ready)))
    fresh.in_reset = False
    cocotb.start_soon(fresh.run())
    await fresh.cycles(3)
    taken_at = next((at for req_id, _, at in fresh.accept_log if req_id == first["id"]), None)
    fresh.log.info(f"reset with {held} misses in the intake; miss_ready {ready_first} in the first cycle after "
                   f"reset, first miss taken {None if taken_at is None else taken_at - first_cycle} cycles later")
    assert ready_first == 0, "miss_ready high in the first cycle after reset"
    assert taken_at == first_cycle + 1, f"the first miss was taken in cycle {taken_at}, not {first_cycle + 1}"
    assert readies.get(first_cycle + 1) == 1, f"miss_ready {readies} after reset"

    # Run traffic after reset; an answer to an old ID has nothing outstanding in the new scoreboard
    fresh.send_miss(CTX_V, filler.vpn)
    for vpn in (page.vpn, page.vpn + 1, filler.vpn):
        fresh.send_miss(CTX_A if vpn != filler.vpn else CTX_V, vpn)
    await fresh.drain()
    answer = answer_of(fresh, first["id"], first_cycle)
    assert answer is not None and answer[1]["kind"] == KIND_ENTRY and \
        answer[1]["ppn"] == page.fill_fields(page.vpn)["ppn"], f"the first miss after reset answered {answer}"
    fresh.finish("intake reset holding a miss")


def test_slice_intake():
    """Build the slice pipeline testbench and run the intake cases."""
    run_slice_unit("test_slice_intake", "slice_intake_run")
