"""Slice pipeline testbench: NAPOT installs next to 4 KiB fills of the range and behind many fences"""

import sys
from pathlib import Path

import cocotb

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import slice_model as sm  # noqa: E402
from slice_model import KIND_ENTRY, SIZE_4K, SIZE_64K  # noqa: E402
from test_slice import CTX_A, CTX_B, PARAMS, Context, SliceBench, hold_walks, run_slice_unit, value  # noqa: E402

ROW_BITS = PARAMS["L2_ROWS"].bit_length() - 1
TAG_LSB = ROW_BITS + 1
RANGE_HASH_W = 6


def fold(word, width):
    """XOR every bit i of word into bit i mod width."""
    folded = 0
    while word:
        folded ^= word & ((1 << width) - 1)
        word >>= width
    return folded


def asid_hash(asid):
    return fold(asid, 4)


def vmid_hash(vmid):
    return fold(vmid, 4)


def range_hash(vpn, ctx):
    """The range hash of a 4 KiB or NAPOT entry, from the entry layout of the design description."""
    fields = ctx.fields
    tag = vpn >> TAG_LSB
    tag_w = sm.D["BSW_VPN_W"] - TAG_LSB
    space_w = sm.D["BSW_SPACE_W"]
    mode_w = sm.D["BSW_MODE_W"]
    mode_tag = fields["s1_mode"] | ((fields["s2_mode"] if fields["virt"] else 0) << mode_w)
    vmid = fields["vmid"] if fields["virt"] else 0
    word = tag | (fields["space"] << tag_w) | (mode_tag << (tag_w + space_w))
    word |= vmid << (tag_w + space_w + 2 * mode_w)
    return fold(word, RANGE_HASH_W)


def range_clear_may_match(entry_vpn, entry_ctx, napot_vpn, napot_ctx):
    """Whether a NAPOT install's range clear reaches a private 4 KiB entry, by the rules of the design
    description."""
    a, b = entry_ctx.fields, napot_ctx.fields
    groups = PARAMS["L2_ROWS"] // 16
    rows_ok = (entry_vpn >> 4) & 1 == (napot_vpn >> 4) & 1 and (entry_vpn >> 5) % groups == (napot_vpn >> 5) % groups
    context_ok = a["virt"] == b["virt"] and (not a["virt"] or vmid_hash(a["vmid"]) == vmid_hash(b["vmid"])) and \
        asid_hash(a["asid"]) == asid_hash(b["asid"])
    return rows_ok and context_ok and range_hash(entry_vpn, entry_ctx) == range_hash(napot_vpn, napot_ctx)


def colliding_vpn(napot_vpn, napot_ctx, entry_ctx, offset, want):
    """Find a 4 KiB page outside the range, in the bank of its 4 KiB entries, whose range hash does or does not
    equal the install's."""
    for step in range(1, 1 << 12):
        vpn = (napot_vpn ^ (step << TAG_LSB)) + offset
        if range_clear_may_match(vpn, entry_ctx, napot_vpn, napot_ctx) == want:
            return vpn
    raise AssertionError("no page with the wanted range hash")


class CheckerEvents:
    """Samples the meetings of a NAPOT install and a 4 KiB fill of its range, as the L2 checker reports them."""

    def __init__(self, bench):
        self.checker = bench.dut.u_l2.u_l2_sva
        self.meetings = []
        step = bench.step

        # Sample before the bench drives the cycle
        def sampled():
            if value(self.checker.napot_meet):
                self.meetings.append((bench.cycle, self.checker.napot_meet_gap.value.to_signed()))
            step()

        bench.step = sampled

    def collisions(self):
        return value(self.checker.range_collisions)


def last_answer(bench, ctx, vpn):
    """Return the fill of the last answer to a miss of ctx at vpn."""
    return next(fill for _, req, fill in reversed(bench.answer_log)
                if req is not None and req["vpn"] == vpn and req["ctx"] is ctx)


async def lookup(bench, ctx, vpn):
    """Send one miss, wait for its answer and return (answer, hit in the L2, walked)."""
    walked = len(bench.walker.walked)
    hits = bench.hits
    bench.send_miss(ctx, vpn)
    await bench.drain()
    return last_answer(bench, ctx, vpn), bench.hits == hits + 1, len(bench.walker.walked) > walked


@cocotb.test()
async def test_range_fill_next_to_install(dut):
    """A global 4 KiB fill of another ASID inside a NAPOT range ends a few cycles before or after the
    NAPOT walk, so the two reach P3 three to five cycles apart in either order; both contexts then look
    up the page."""
    bench = SliceBench(dut, 61)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    for round_index, gap in enumerate(range(-6, 7)):
        region = 0x300000 + 0x100 * round_index
        inside = region + 3 + (round_index % 12)
        napot = bench.map_page(CTX_A, region, SIZE_64K, 0x3000000 + 0x10 * round_index)
        small = bench.map_page(CTX_B, inside, SIZE_4K, 0x3100000 + round_index, glob=True)

        # Walk both, with the 4 KiB walk ending gap cycles after the NAPOT walk
        bench.walker.fixed = {region + 1: 20, inside: 20 + gap}
        bench.send_miss(CTX_A, region + 1)
        bench.send_miss(CTX_B, inside)
        await bench.drain()
        bench.walker.fixed = {}
        bench.log.info(f"round {round_index}: 4 KiB walk ended {gap} cycles after the NAPOT walk")

        # Look the page up from both contexts; the later install must be the only match
        for ctx in (CTX_A, CTX_B, CTX_A, CTX_B):
            bench.send_miss(ctx, inside)
            await bench.drain()
        bench.unmap(napot)
        bench.unmap(small)
        bench.send_fence()
        await bench.drain()
    bench.finish("range fill next to install")


@cocotb.test()
async def test_old_result_installed(dut):
    """A NAPOT walk result waits to be taken by the MSHR, which cannot answer while fill_ready is low, as
    twelve fences of another ASID start; once taken it must still be installed, and the range must hit.
    The walker holds a shown result's stamp, as bsw_walk does, so the fill arrives 12 fences behind."""
    bench = SliceBench(dut, 62)
    await bench.start()
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    bench.walker.judge_presented = False
    for round_index in range(3):
        region = 0x340000 + 0x100 * round_index
        napot = bench.map_page(CTX_A, region, SIZE_64K, 0x3200000 + 0x10 * round_index)
        small = [bench.map_page(CTX_A, 0x360000 + 0x40 * round_index + 0x20 * k, SIZE_4K,
                                0x3300000 + 0x10 * round_index + k) for k in range(3)]

        # Hold the answers: the first two fill the output registers and the third keeps the MSHR busy,
        # so the NAPOT result waits as shown
        bench.fill_ready_rate = 0.0
        bench.walker.fixed = {small[0].vpn: 3, small[1].vpn: 4, small[2].vpn: 5, region + 2: 14}
        for page in small:
            bench.send_miss(CTX_A, page.vpn)
        bench.send_miss(CTX_A, region + 2)
        await bench.cycles(30)
        for _ in range(12):
            bench.send_fence(use_asid=1, asid=CTX_B.fields["asid"])
        while bench.fences or bench.unacked:
            await bench.cycles(1)
        bench.log.info(f"round {round_index}: 12 fences done in cycle {bench.cycle} with the NAPOT result held")
        bench.fill_ready_rate = 1.0
        await bench.drain()
        bench.walker.fixed = {}

        # Every other page of the range must now be answered from the L2
        walks = len(bench.walker.walked)
        hits = bench.hits
        for k in (0, 5, 9, 15):
            bench.send_miss(CTX_A, region + k)
            await bench.drain()
        again = [vpn for vpn in bench.walker.walked[walks:] if region <= vpn < region + 16]
        bench.log.info(f"round {round_index}: {bench.hits - hits} of 4 lookups hit, walks {again}")
        assert not again, f"round {round_index}: range {region:#x} walked again at {[hex(v) for v in again]}"
        bench.unmap(napot)
        for page in small:
            bench.unmap(page)
        bench.send_fence()
        await bench.drain()
    bench.finish("old result installed")


@cocotb.test()
async def test_old_result_hashed_context(dut):
    """A NAPOT walk result waits to be taken while twelve fences start in the slice. When a fence older than the
    last eight has the result's V and its VMID or ASID hash, the install is dropped: the waiting miss is still
    answered with the walk's translation, and the next miss to the range walks again. This holds for by-address
    fences too, whose address the short form does not keep. When such fences are only among the last eight,
    which are compared in full, the result is installed."""
    bench = SliceBench(dut, 65)
    await bench.start()
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    bench.walker.judge_presented = False
    guest = Context(space=0, virt=1, vmid=5, asid=1)
    asid_twin = dict(use_asid=1, asid=0x111)
    vmid_twin = dict(virt=1, vmid=0x115, type=1)
    other = dict(use_asid=1, asid=CTX_B.fields["asid"])
    assert asid_hash(0x111) == asid_hash(CTX_A.fields["asid"]) and vmid_hash(0x115) == vmid_hash(5)

    # By-address SFENCE.VMA with an ASID: one on a page of the range under the result's own ASID, and one
    # outside the range under an ASID of the same hash
    def by_address(round_index, inside, asid):
        vpn = 0x540000 + 0x100 * round_index + (7 if inside else 0x80)
        return dict(use_addr=1, vpn=vpn, use_asid=1, asid=asid)

    variants = [
        ("ASID hash among the older fences", CTX_A, [asid_twin] * 4 + [other] * 8, True),
        ("ASID hash among the last eight", CTX_A, [other] * 4 + [asid_twin] * 8, False),
        ("VMID hash among the older fences", guest, [vmid_twin] * 4 + [other] * 8, True),
        ("VMID hash among the last eight", guest, [other] * 4 + [vmid_twin] * 8, False),
        ("by-address fence of the range among the older fences", CTX_A,
         [by_address(4, True, CTX_A.fields["asid"])] + [other] * 11, True),
        ("by-address fence with the ASID hash among the older fences", CTX_A,
         [by_address(5, False, 0x111)] + [other] * 11, True),
        ("V=0 fence with the ASID hash and another VMID hash among the older fences", CTX_A,
         [dict(asid_twin, vmid=0x3)] + [other] * 11, True),
    ]
    for round_index, (name, ctx, fences, dropped) in enumerate(variants):
        region = 0x540000 + 0x100 * round_index
        napot = bench.map_page(ctx, region, SIZE_64K, 0x3A00000 + 0x10 * round_index)
        small = [bench.map_page(CTX_A, 0x560000 + 0x40 * round_index + 0x20 * k, SIZE_4K,
                                0x3B00000 + 0x10 * round_index + k) for k in range(3)]

        # Hold the answers, so that the NAPOT result waits as shown while the fences start
        bench.fill_ready_rate = 0.0
        bench.walker.fixed = {small[0].vpn: 3, small[1].vpn: 4, small[2].vpn: 5, region + 2: 14}
        for page in small:
            bench.send_miss(CTX_A, page.vpn)
        bench.send_miss(ctx, region + 2)
        await bench.cycles(30)
        for fence in fences:
            bench.send_fence(**fence)
        while bench.fences or bench.unacked:
            await bench.cycles(1)
        bench.fill_ready_rate = 1.0
        await bench.drain()
        await bench.cycles(30)
        bench.walker.fixed = {}
        answer = last_answer(bench, ctx, region + 2)
        assert answer["kind"] == KIND_ENTRY and answer["ppn"] == napot.fill_fields(region + 2)["ppn"], \
            f"{name}: the waiting miss was answered {answer}"

        # The next miss to the range walks again only if the install was dropped
        answer, hit, walked = await lookup(bench, ctx, region + 9)
        bench.log.info(f"round {round_index}, {name}: next miss to the range "
                       f"{'walked' if walked else 'hit the L2'}")
        assert walked == dropped and hit != dropped, \
            f"{name}: the install was {'kept' if hit else 'dropped'}, expected it {'dropped' if dropped else 'kept'}"
        await bench.cycles(30)
        for k in (0, 5, 15):
            answer, hit, walked = await lookup(bench, ctx, region + k)
            assert hit and answer["ppn"] == napot.fill_fields(region + k)["ppn"], \
                f"{name}: {region + k:#x} answered {answer} after the refill"
        for page in [napot] + small:
            bench.unmap(page)
        bench.send_fence()
        bench.send_fence(virt=1, gstage=1, all_vmid=1, type=2)
        await bench.drain()
    bench.finish("old result with a hashed context")


@cocotb.test()
async def test_range_fill_meets_install(dut):
    """A 4 KiB fill of a page in a NAPOT range aims at P3 one cycle before, in the same cycle as and one cycle
    after the install of the range. The later of the two must be the one that stays."""
    bench = SliceBench(dut, 63)
    events = CheckerEvents(bench)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    gaps = []
    round_index = 0
    for same_asid in (False, True):
        for blocker in (True, False):
            for lead in range(-3, 4):
                region = 0x400000 + 0x100 * round_index
                inside = region + 3 + round_index % 12
                ctx_small = CTX_A if same_asid else CTX_B

                # Map the 4 KiB page first, so that its walk returns it and not the NAPOT page
                small = bench.map_page(ctx_small, inside, SIZE_4K, 0x3400000 + round_index, glob=not same_asid)
                napot = bench.map_page(CTX_A, region, SIZE_64K, 0x3500000 + 0x10 * round_index)
                block = bench.map_page(CTX_A, inside + 0x200, SIZE_4K, 0x3600000 + round_index)

                # A blocker fill of the same 4 KiB row holds the small fill until the NAPOT result is queued
                walks = [(ctx_small, inside), (CTX_A, region + 1)]
                if blocker:
                    walks.insert(0, (CTX_A, block.vpn))
                bench.walker.fixed = {vpn: 500 for _, vpn in walks}
                for ctx, vpn in walks:
                    bench.send_miss(ctx, vpn)
                first = bench.cycle + 40
                ends = [first, first + 1, first + 1 + lead] if blocker else [first, first + lead]
                await hold_walks(bench, [vpn for _, vpn in walks], ends)
                bench.walker.fixed = {}
                mark = len(events.meetings)
                await bench.drain()

                # Answers leave before the installs, so give the fill queue time to empty
                await bench.cycles(30)
                met = events.meetings[mark:]
                assert len(met) == 1, f"round {round_index}: the checker saw {len(met)} meetings: {met}"
                gap = met[0][1]
                gaps.append(gap)
                bench.log.info(f"round {round_index}: NAPOT walk ended {lead:+d} cycles from the 4 KiB walk, "
                               f"blocker {blocker}, same ASID {same_asid}: the fill reached P3 {gap:+d} cycles "
                               f"from the install, in cycle {met[0][0]}")

                # The later of the two answers its own context from the L2
                later_ctx, later = (CTX_A, napot) if gap < 0 else (ctx_small, small)
                fill, hit, walked = await lookup(bench, later_ctx, inside)
                assert hit and not walked, \
                    f"round {round_index}: the later install did not answer vpn {inside:#x} from the L2"
                assert fill["kind"] == KIND_ENTRY and fill["size"] == later.size and \
                    fill["ppn"] == later.fill_fields(inside)["ppn"], \
                    f"round {round_index}: vpn {inside:#x} answered {fill}, not the later install"

                # Both contexts then look the page up
                for ctx in (CTX_A, ctx_small, CTX_A, ctx_small):
                    bench.send_miss(ctx, inside)
                    await bench.drain()
                for page in (small, napot, block):
                    bench.unmap(page)
                bench.send_fence()
                await bench.drain()
                round_index += 1

    # The row interlock holds a fill that follows the install until the install has left P3
    bench.log.info(f"distances from install to fill seen by the checker: {sorted(set(gaps))}")
    assert -1 in gaps, "no 4 KiB fill reached P3 one cycle before the install of its range"
    assert not [gap for gap in gaps if 0 <= gap < 4], "a 4 KiB fill passed the row interlock of an install"
    assert 4 in gaps, "no 4 KiB fill reached P3 right after the row interlock released it"
    bench.finish("range fill meets install")


@cocotb.test()
async def test_range_hash_collision(dut):
    """4 KiB entries outside a NAPOT range, or of another ASID inside it, whose range hash and context hashes
    equal the install's are cleared by the install, walked again and refilled with the current translation."""
    bench = SliceBench(dut, 64)
    events = CheckerEvents(bench)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    sv48 = Context(space=0, virt=0, vmid=0, asid=1)
    sv48.fields["s1_mode"] = 2
    guest = Context(space=0, virt=1, vmid=5, asid=1)
    variants = [
        ("tag", CTX_A, CTX_A),
        ("SPACE", CTX_A, Context(space=1, virt=0, vmid=0, asid=1)),
        ("mode", CTX_A, sv48),
        ("VMID", guest, Context(space=0, virt=1, vmid=0x115, asid=1)),
        ("ASID hash", CTX_A, Context(space=0, virt=0, vmid=0, asid=0x111)),
    ]
    for round_index, (name, napot_ctx, entry_ctx) in enumerate(variants):
        region = 0x500010 + 0x1000 * round_index
        if name == "ASID hash":
            victim_vpn = region + 9
        else:
            victim_vpn = colliding_vpn(region, napot_ctx, entry_ctx, 9, True)
        keeper_vpn = colliding_vpn(region, napot_ctx, entry_ctx, 6, False)
        assert range_clear_may_match(victim_vpn, entry_ctx, region, napot_ctx)
        bench.log.info(f"round {round_index}, {name}: NAPOT {region:#x} range hash {range_hash(region, napot_ctx)}, "
                       f"entry {victim_vpn:#x} range hash {range_hash(victim_vpn, entry_ctx)}, "
                       f"neighbour {keeper_vpn:#x} range hash {range_hash(keeper_vpn, entry_ctx)}")
        victim = bench.map_page(entry_ctx, victim_vpn, SIZE_4K, 0x3700000 + 0x10 * round_index)
        keeper = bench.map_page(entry_ctx, keeper_vpn, SIZE_4K, 0x3800000 + 0x10 * round_index)
        napot = bench.map_page(napot_ctx, region, SIZE_64K, 0x3900000 + 0x100 * round_index)

        # Install both 4 KiB entries and see the victim hit
        for page in (victim, keeper, victim):
            await lookup(bench, entry_ctx, page.vpn)
            await bench.cycles(30)
        _, hit, _ = await lookup(bench, entry_ctx, victim_vpn)
        assert hit, f"{name}: the 4 KiB entry {victim_vpn:#x} was not in the L2 before the install"

        # Install the NAPOT page and read the checker's count of clears outside the overlap
        before = events.collisions()
        await lookup(bench, napot_ctx, region + 1)
        await bench.cycles(30)
        cleared = events.collisions() - before
        assert cleared == 1, f"{name}: the checker saw {cleared} range clears without overlap, not 1"

        # Change the victim's mapping without a fence; a cleared entry must walk and answer the new one
        victim = bench.remap(victim, ppn=victim.ppn + 0x1000)
        answer, hit, walked = await lookup(bench, entry_ctx, victim_vpn)
        assert walked and not hit, f"{name}: {victim_vpn:#x} was answered from the L2 after the range clear"
        assert answer["kind"] == KIND_ENTRY and answer["ppn"] == victim.fill_fields(victim_vpn)["ppn"], \
            f"{name}: {victim_vpn:#x} answered {answer}, not the new translation {victim.ppn:#x}"
        await bench.cycles(30)

        # The refill, its neighbour and the NAPOT page all hit
        for ctx, page, vpn in ((entry_ctx, victim, victim_vpn), (entry_ctx, keeper, keeper_vpn),
                               (napot_ctx, napot, region + 12)):
            answer, hit, walked = await lookup(bench, ctx, vpn)
            assert hit and not walked, f"{name}: {vpn:#x} missed the L2 after the install"
            assert answer["kind"] == KIND_ENTRY and answer["ppn"] == page.fill_fields(vpn)["ppn"], \
                f"{name}: {vpn:#x} answered {answer}"
        for page in (victim, keeper, napot):
            bench.unmap(page)
        bench.send_fence()
        bench.send_fence(virt=1, gstage=1, all_vmid=1, type=2)
        await bench.drain()
    bench.finish("range hash collision")


def test_slice_range():
    """Build the slice pipeline testbench and run the range cases."""
    run_slice_unit("test_slice_range", "slice_range_run")
