"""Build and run helper of the top-level tests"""

import sys
from pathlib import Path

from cocotb_tools.runner import Verilator

DV = Path(__file__).resolve().parents[1]
REPO = DV.parent
for folder in (DV, DV / "top"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from bsw_runner import (  # noqa: E402
    INCLUDE, build, build_root, check_results, prepare_run, read_filelist, results_file, selected_case,
    sweep_label, sweep_seed, verilator_args, verilator_seed)
from bsw_defines import NARROW  # noqa: E402
from env.bsw_config import FULL_SIZE, SMALL_SIZE  # noqa: E402


class TopVerilator(Verilator):
    """Verilator runner that makes only the testbench wrapper public and compiles the model at -Og.

    The tests reach every signal through the wrapper's ports. Making the whole design public triples the
    generated C++, so it is turned off here. Most of a top-level run is spent evaluating the model, which
    -Og makes more than twice as fast as -O0 for 1.8 times its compile time. -Os and -O2 run no faster
    than -Og and take six times as long as -O0 to compile.
    """

    def _build_command(self):
        verilate, make = super()._build_command()
        verilate = [arg for arg in verilate if arg != "--public-flat-rw"] + ["--public-depth", "1"]
        return [verilate, make + ["OPT_FAST=-Og"]]


def top_sources():
    """Return the RTL, the bound checkers and the testbench wrapper."""
    return read_filelist("bsw_full.f") + read_filelist("bsw_sva.f") + [DV / "top" / "bsw_tb_top.sv"]


def run_top(test_file, size="small", testcase=None, seed=1, sources=None, run_name=None, narrow=False):
    """Build the small or the full top with its checkers and run the cocotb tests of one file.

    A narrow run builds the top with 8-bit fence numbers (BSW_SEQ_NARROW) in a folder of its own, so that the
    age tests can reach the aged limit in a test's time.

    Two runs of one file need their own run_name, because each run folder keeps one run's coverage.
    A sweep seed replaces the seed and gets a run folder of its own, named with the initial state as well
    when BSW_VERILATOR_SEED sets it.
    """
    if sweep_seed() is not None:
        seed = sweep_seed()
        run_name = f"{run_name or Path(test_file).stem}{sweep_label(seed)}"
    sizes = FULL_SIZE if size == "full" else SMALL_SIZE
    module = Path(test_file).stem
    build_name = f"top_{size}_narrow" if narrow else f"top_{size}"
    build_dir = build_root() / build_name
    test_dir = build_root() / f"{build_name}_{run_name or module}"
    runner = TopVerilator()
    build(
        runner,
        build_dir,
        sources=[str(source) for source in (sources or top_sources())],
        includes=[str(INCLUDE)],
        hdl_toplevel="bsw_tb_top",
        parameters=dict(sizes),
        defines={NARROW: 1} if narrow else {},
        build_args=verilator_args(),
        timescale=("1ns", "1ps"),
        always=False,
    )
    plusargs = prepare_run(test_dir, cover_points=True)
    results = runner.test(
        test_module=module,
        hdl_toplevel="bsw_tb_top",
        testcase=selected_case(testcase),
        seed=seed,
        build_dir=build_dir,
        test_dir=test_dir,
        extra_env={"BSW_SIZE": size, **({NARROW: "1"} if narrow else {})},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{verilator_seed(seed)}"] + plusargs,
        results_xml=results_file(test_dir),
    )
    check_results(module, results)
