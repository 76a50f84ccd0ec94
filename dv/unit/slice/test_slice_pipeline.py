"""Slice pipeline testbench: fences, fills and lookups that meet in one pipeline cycle"""

import re
import sys
from pathlib import Path

import cocotb

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import slice_model as sm  # noqa: E402
from slice_model import FMSG, KIND_ENTRY, MISS, SIZE_2M, SIZE_4K  # noqa: E402
from test_slice import CTX_A, CTX_V, SliceBench, run_slice_unit, value  # noqa: E402
from test_slice_range import lookup  # noqa: E402

OPS = {name: int(code) for name, code in
       re.findall(r"BSW_L2_OP_(\w+)\s*=\s*3'd(\d+)", (sm.DEFS_FILE.parent / "bsw_l2.vh").read_text())}


def watch(bench, action):
    """Call action at every cycle, after the rising edge and before the bench drives its inputs. Return the
    bench's own step, to put back when the case is done."""
    step = bench.step

    def watched():
        action(bench.cycle)
        step()

    bench.step = watched
    return step


def stage(bench, index):
    """Return (op, vpn) of a pipeline stage, or None when it is empty."""
    l2 = bench.dut.u_l2
    if not value(getattr(l2, f"p{index}_valid")):
        return None
    return value(getattr(l2, f"p{index}_op")), value(getattr(l2, f"p{index}_vpn"))


def new_bench(dut, seed):
    bench = SliceBench(dut, seed)
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    return bench


async def fence_meets_fill(bench, fill_stage, name):
    """Start an ASID fence that covers a walk result in the cycle the result's fill is in fill_stage (1 or 2)
    of the pipeline, then look the page up after the fence is done."""
    cases = [(SIZE_4K, 0x170000, 0x4000000, 0, OPS["FILL"]), (SIZE_2M, 0x1800000, 0x4200000, 7, OPS["CAMFILL"])]
    for round_index, (size, base, ppn, offset, op) in enumerate(cases * 2):
        page = bench.map_page(CTX_A, base + 0x1000 * round_index, size, ppn + 0x1000 * round_index)
        vpn = page.vpn + offset
        state = dict(page=page, sent=None, met=None, flash=None)

        # Send the fence one cycle ahead, so that it starts when the fill is in the stage
        def action(now, vpn=vpn, op=op, state=state):
            l2 = bench.dut.u_l2
            if state["sent"] is None:
                if fill_stage == 2:
                    due = stage(bench, 1) == (op, vpn)
                else:
                    due = (value(l2.issue_fill) or value(l2.issue_cam_fill)) and value(l2.fq_vpn) == vpn
                if due:
                    state["page"] = bench.remap(state["page"], ppn=state["page"].ppn + 0x800000)
                    bench.send_fence(use_asid=1, asid=CTX_A.fields["asid"])
                    state["sent"] = now
            elif state["met"] is None and value(bench.dut.sf_start_valid):
                state["met"] = (now, stage(bench, fill_stage))
            elif state["flash"] is None and value(l2.fence_flash):
                state["flash"] = (now, stage(bench, fill_stage + 1))

        step = watch(bench, action)
        bench.send_miss(CTX_A, vpn)
        for _ in range(200):
            if state["sent"] is not None:
                break
            await bench.cycles(1)
        await bench.drain()
        bench.step = step

        # Prove the meeting from the pipeline registers
        assert state["sent"] is not None, f"{name}: the fill of {vpn:#x} never issued"
        assert state["met"] is not None, f"{name}: the fence sent in cycle {state['sent']} never started"
        met_cycle, held = state["met"]
        assert met_cycle == state["sent"] + 1 and held == (op, vpn), \
            f"{name}: fence started in cycle {met_cycle} with P{fill_stage} holding {held}, not the fill of {vpn:#x}"
        assert state["flash"] == (met_cycle + 1, (op, vpn)), \
            f"{name}: flash clear in cycle and stage {state['flash']}, not with the fill in P{fill_stage + 1}"
        bench.log.info(f"{name}, round {round_index}: fence started in cycle {met_cycle} with the fill of "
                       f"{vpn:#x} in P{fill_stage}, flash clear with the fill in P{fill_stage + 1}")

        # Look the page up after done, which must walk
        answer, hit, walked = await lookup(bench, CTX_A, vpn)
        expect = state["page"].fill_fields(vpn)["ppn"]
        assert walked and not hit, f"{name}: {vpn:#x} was answered from the L2 after the fence was done"
        assert answer["kind"] == KIND_ENTRY and answer["ppn"] == expect, \
            f"{name}: {vpn:#x} answered {answer}, not the new translation {expect:#x}"
        bench.unmap(state["page"])
        bench.send_fence()
        await bench.drain()
    bench.finish(name)


@cocotb.test()
async def test_flash_against_fill_commit(dut):
    """A fill is in P2 when an ASID fence starts, so the fill reaches P3 in the flash clear cycle. The fill
    must not be installed."""
    bench = new_bench(dut, 71)
    await bench.start()
    await fence_meets_fill(bench, 2, "flash against fill commit")


@cocotb.test()
async def test_fence_start_in_fill_p1(dut):
    """An ASID fence starts in the P1 cycle of a fill, after the fill's rule-2 check read the started count.
    The fill must not be installed."""
    bench = new_bench(dut, 72)
    await bench.start()
    await fence_meets_fill(bench, 1, "fence start in fill P1")


@cocotb.test()
async def test_lookup_bubble_after_fill(dut):
    """Lookups of two pages with one tag in adjacent rows wait at P0 every cycle while fills of a third row
    pass. No lookup may read the RAM in a fill's write cycle, and every lookup hits its own page."""
    bench = new_bench(dut, 73)
    await bench.start()
    l2 = dut.u_l2
    base = 0x190000
    pages = [bench.map_page(CTX_A, base + k, SIZE_4K, 0x4400000 + 0x10 * k) for k in (1, 2)]

    # Install both pages in way 0 of their rows
    for page in pages:
        await lookup(bench, CTX_A, page.vpn)
    await bench.cycles(30)
    for page in pages:
        _, hit, _ = await lookup(bench, CTX_A, page.vpn)
        assert hit, f"{page.vpn:#x} was not in the L2 before the fills"

    # Keep lookups waiting, record fills in P2 that hold one back, and any RAM read in a write cycle
    state = dict(active=True, turn=0, meetings=[], collisions=[])

    def action(now):
        while state["active"] and len(bench.misses) < 3:
            bench.send_miss(CTX_A, pages[state["turn"] % 2].vpn)
            state["turn"] += 1
        held = stage(bench, 2)
        if held is not None and held[0] == OPS["FILL"] and value(l2.intake_valid) and \
                not value(l2.slot_taken) and not value(l2.issue_park) and value(l2.rsp_room) and \
                value(l2.park_room):
            state["meetings"].append(now)
        if value(l2.sa_read_p1) and value(l2.u_sa.ram_write):
            state["collisions"].append(now)

    watch(bench, action)
    for round_index in range(4):
        other = bench.map_page(CTX_A, base + 0x40 * (round_index + 1) + 5, SIZE_4K, 0x4500000 + round_index)
        bench.walker.fixed = {other.vpn: 16}
        mark = len(state["meetings"])
        bench.send_miss(CTX_A, other.vpn)
        await bench.cycles(60)
        met = state["meetings"][mark:]
        bench.log.info(f"round {round_index}: fill of {other.vpn:#x} in P2 with a lookup waiting in cycles {met}")
        assert met, f"round {round_index}: the fill of {other.vpn:#x} never reached P2 with a lookup waiting"
    state["active"] = False
    await bench.drain()
    assert not state["collisions"], f"RAM read and written in one cycle in cycles {state['collisions']}"
    bench.finish("lookup bubble after fill")


@cocotb.test()
async def test_lookup_stamp_at_p1(dut):
    """Lookups of a page follow a by-address fence's probe through the pipeline, one cycle behind it. The
    lookup in P2 when the probe clears the entry hits the old translation and must carry the finished count
    of its P1 cycle, which is the count before the fence."""
    bench = new_bench(dut, 74)
    await bench.start()
    l2 = dut.u_l2
    for round_index in range(3):
        page = bench.map_page(CTX_A, 0x1A0003 + 0x40 * round_index, SIZE_4K, 0x4600000 + 0x10 * round_index)
        await lookup(bench, CTX_A, page.vpn)
        await bench.cycles(30)
        _, hit, _ = await lookup(bench, CTX_A, page.vpn)
        assert hit, f"{page.vpn:#x} was not in the L2 before the fence"

        # Keep lookups of the page flowing and note the one in P2 when the probe finishes the fence
        state = dict(active=True, met=None)

        def action(now, vpn=page.vpn, state=state):
            while state["active"] and len(bench.misses) < 3:
                bench.send_miss(CTX_A, vpn)
            if value(dut.sf_finish_valid) and stage(bench, 3) is not None and \
                    stage(bench, 3)[0] == OPS["PROBE"] and stage(bench, 2) == (OPS["LOOK"], vpn) and \
                    value(l2.sa_hit_p2):
                state["met"] = (now, MISS.unpack(value(l2.p2_miss))["id"])

        step = watch(bench, action)
        await bench.cycles(5)
        before = bench.finished
        old = page
        page = bench.remap(page, ppn=page.ppn + 0x800000)
        bench.send_fence(use_addr=1, vpn=page.vpn)
        while bench.fences or bench.unacked:
            await bench.cycles(1)
        state["active"] = False
        await bench.drain()
        bench.step = step

        # Check that the lookup that met the probe has the old translation and the count before the fence
        assert state["met"] is not None, f"round {round_index}: no lookup hit in P2 in the probe's finish cycle"
        met_cycle, miss_id = state["met"]
        fill = next(fill for now, _, fill in bench.answer_log if now > met_cycle and fill["id"] == miss_id)
        bench.log.info(f"round {round_index}: lookup {miss_id} in P2 at the finish in cycle {met_cycle}, "
                       f"answered ppn {fill['ppn']:#x} stamp {fill['seq']}, count before the fence {before}")
        assert fill["kind"] == KIND_ENTRY and fill["ppn"] == old.fill_fields(old.vpn)["ppn"], \
            f"round {round_index}: the lookup that met the probe answered {fill}"
        assert fill["seq"] == before, \
            f"round {round_index}: the old translation carries stamp {fill['seq']}, not {before}"

        # Look the page up after done
        answer, _, _ = await lookup(bench, CTX_A, page.vpn)
        assert answer["kind"] == KIND_ENTRY and answer["ppn"] == page.fill_fields(page.vpn)["ppn"], \
            f"round {round_index}: {page.vpn:#x} answered {answer} after the fence"
        bench.unmap(page)
    bench.finish("lookup stamp at P1")


# Covering fence forms and the fill that each one meets
AROUND_P2_FORMS = [
    ("SFENCE.VMA by ASID over a 4 KiB fill", CTX_A, SIZE_4K, 0x1B0000, 0, "FILL",
     lambda vpn: dict(use_asid=1, asid=CTX_A.fields["asid"])),
    ("SFENCE.VMA by address over a 4 KiB fill", CTX_A, SIZE_4K, 0x1B4000, 0, "FILL",
     lambda vpn: dict(use_addr=1, vpn=vpn)),
    ("SFENCE.VMA by address over a 2 MiB fill", CTX_A, SIZE_2M, 0x2000000, 5, "CAMFILL",
     lambda vpn: dict(use_addr=1, vpn=vpn)),
    ("SFENCE.VMA of everything over a 2 MiB fill", CTX_A, SIZE_2M, 0x2400000, 9, "CAMFILL",
     lambda vpn: dict()),
    ("HFENCE.GVMA by guest address over a guest 4 KiB fill", CTX_V, SIZE_4K, 0x1B8000, 0, "FILL",
     lambda vpn: dict(virt=1, gstage=1, vmid=CTX_V.fields["vmid"], use_addr=1, vpn=vpn, type=2)),
]


@cocotb.test()
async def test_fence_start_around_fill_p2(dut):
    """A covering fence starts at the slice one cycle before a walk result's fill reaches P2, in its P2
    cycle, and one cycle after, for fence forms that clear by flash and by probe. The page must walk and
    answer its new translation after the fence is done."""
    bench = new_bench(dut, 75)
    await bench.start()
    round_index = 0
    for name, ctx, size, base, offset, op_name, fence_fields in AROUND_P2_FORMS:
        op = OPS[op_name]
        for lead in (-1, 0, 1):
            page = bench.map_page(ctx, base + 0x1000 * round_index, size, 0x4800000 + 0x1000 * round_index)
            vpn = page.vpn + offset
            target = 2 + lead
            fence_seq = (bench.next_seq + len(bench.fences)) % sm.SEQ_MOD
            state = dict(page=page, sent=None, p2=None, start=None, held=None)

            # Send the fence one cycle ahead of the stage it must meet, and note the fill's P2 cycle
            def action(now, vpn=vpn, op=op, target=target, fence_seq=fence_seq, state=state):
                l2 = bench.dut.u_l2
                if stage(bench, 2) == (op, vpn) and state["p2"] is None:
                    state["p2"] = now
                if value(bench.dut.sf_start_valid) and state["start"] is None:
                    if FMSG.unpack(value(bench.dut.sf_msg))["seq"] == fence_seq:
                        state["start"] = now
                        state["held"] = stage(bench, target)
                if state["sent"] is None:
                    if target == 1:
                        due = (value(l2.issue_fill) or value(l2.issue_cam_fill)) and value(l2.fq_vpn) == vpn
                    else:
                        due = stage(bench, target - 1) == (op, vpn)
                    if due:
                        state["page"] = bench.remap(state["page"], ppn=state["page"].ppn + 0x800000)
                        bench.send_fence(**fence_fields(vpn))
                        state["sent"] = now

            step = watch(bench, action)
            bench.send_miss(ctx, vpn)
            for _ in range(200):
                if state["sent"] is not None:
                    break
                await bench.cycles(1)
            await bench.drain()
            bench.step = step

            # Check the cycle relation from the fill's P2 cycle and the fence's start at the slice port
            label = f"{name}, start {lead:+d} from P2"
            assert state["sent"] is not None, f"{label}: the fill of {vpn:#x} never issued"
            assert state["p2"] is not None, f"{label}: the fill of {vpn:#x} never reached P2"
            assert state["start"] is not None, f"{label}: fence {fence_seq} never started"
            assert state["start"] - state["p2"] == lead and state["held"] == (op, vpn), \
                f"{label}: fence started in cycle {state['start']} with P{target} holding {state['held']}, " \
                f"fill in P2 in cycle {state['p2']}"
            bench.log.info(f"{label}: fence {fence_seq} started in cycle {state['start']}, fill of {vpn:#x} "
                           f"in P2 in cycle {state['p2']}")

            # Look the page up after done, which must walk and get the new translation
            answer, hit, walked = await lookup(bench, ctx, vpn)
            expect = state["page"].fill_fields(vpn)["ppn"]
            assert walked and not hit, f"{label}: {vpn:#x} was answered from the L2 after the fence was done"
            assert answer["kind"] == KIND_ENTRY and answer["ppn"] == expect, \
                f"{label}: {vpn:#x} answered {answer}, not the new translation {expect:#x}"

            # Empty the context for the next round
            bench.unmap(state["page"])
            if ctx.fields["virt"]:
                bench.send_fence(virt=1, vmid=ctx.fields["vmid"], type=1)
            else:
                bench.send_fence()
            await bench.drain()
            round_index += 1
    bench.finish("fence start around fill P2")


def test_slice_pipeline():
    """Build the slice pipeline testbench and run the pipeline meeting cases."""
    run_slice_unit("test_slice_pipeline", "slice_pipeline_run")
