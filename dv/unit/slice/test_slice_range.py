"""Slice pipeline testbench: NAPOT installs next to 4 KiB fills of the range and behind many fences"""

import os
import sys
from pathlib import Path

import cocotb

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

from slice_model import SIZE_4K, SIZE_64K  # noqa: E402
from test_slice import CTX_A, CTX_B, PARAMS, SliceBench  # noqa: E402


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


def test_slice_range():
    """Build the slice pipeline testbench and run the range cases."""
    from bsw_runner import REPO, build_root, run
    sources = [HERE / "bsw_slice_unit_tb.v"]
    sources += sorted((REPO / "rtl" / "l2").glob("*.v"))
    sources += sorted((REPO / "rtl" / "mshr").glob("*.v"))
    sources += [REPO / "rtl" / "chk" / "bsw_chk.v"]
    sources += sorted((REPO / "rtl" / "common").glob("*.v"))
    sources += [REPO / "rtl" / "sva" / name for name in ("bsw_l2_sva.sv", "bsw_mshr_sva.sv", "bsw_bind_l2.sv")]
    run_dir = build_root() / "slice_range_run"
    run_dir.mkdir(parents=True, exist_ok=True)
    path = os.pathsep.join(filter(None, [str(HERE), str(HERE.parents[1]), os.environ.get("PYTHONPATH", "")]))
    run("slice_unit", "bsw_slice_unit_tb", sources, "test_slice_range", parameters=PARAMS,
        test_dir=str(run_dir), extra_env={"PYTHONPATH": path}, build_args=["-CFLAGS", "-O0"])
