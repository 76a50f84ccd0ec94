#!/usr/bin/env python3
"""Gate-level checks of the synthesized reduced top in Icarus"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

GATE = Path(__file__).resolve().parent
DV = GATE.parent
for folder in (DV, DV / "top", GATE):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from bsw_runner import INCLUDE, check_results  # noqa: E402
from env.bsw_config import SMALL_SIZE  # noqa: E402

CELL_GROUPS = ("AO", "INVBUF", "OA", "SEQ", "SIMPLE")
PORT_WIDTH_WARNING = re.compile(r"warning: Port .* expects \d+ bit")
OBSERVED_WIRE = re.compile(r"^(  wire (?:\[[^\]]+\] )?\w+) = u_top\.[\w.]+;$", re.MULTILINE)
TRACER_PROBE = re.compile(r"^ *assign obs_\w+[^;]*;\n", re.MULTILINE)


def size_params():
    """Return the reduced size as SYN_PARAMS pairs."""
    return " ".join(f"{name} {value}" for name, value in SMALL_SIZE.items())


def cell_models(folder):
    """Return the RVT cell models and the empty physical cells; fail if any is missing."""
    models = []
    for group in CELL_GROUPS:
        found = sorted(Path(folder).glob(f"asap7sc7p5t_{group}_RVT_*.v"))
        if len(found) != 1:
            raise SystemExit(f"gate: expected one {group} RVT model in {folder}, found {len(found)}")
        models += found
    empty = Path(folder) / "empty.v"
    if not empty.is_file():
        raise SystemExit(f"gate: {empty} is missing")
    return models + [empty]


def check_ports(netlist):
    """Fail unless the netlist's port widths match the reduced size."""
    text = netlist.read_text()
    expected = {"treq_valid": 2 * SMALL_SIZE["NUM_HARTS"], "fence_valid": SMALL_SIZE["NUM_HARTS"],
                "m_axi_arvalid": SMALL_SIZE["NUM_SLICES"]}
    for port, width in expected.items():
        match = re.search(rf"^\s*(?:input|output)\s+(?:\[(\d+):0\]\s+)?{port};", text, re.MULTILINE)
        if not match:
            raise SystemExit(f"gate: port {port} not found in {netlist}")
        seen = int(match.group(1)) + 1 if match.group(1) else 1
        if seen != width:
            raise SystemExit(f"gate: {port} is {seen} bits wide in {netlist}, the reduced size has {width}")
    print(f"gate: {netlist.name} has the port widths of the reduced size")


def run_logged(command, log):
    """Run a command into a log file and return its output; fail on a non-zero exit."""
    print("gate: " + " ".join(str(part) for part in command[:3]) + " ...", flush=True)
    result = subprocess.run([str(part) for part in command], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    log.write_text(result.stdout)
    if result.returncode != 0:
        print(result.stdout[-4000:])
        raise SystemExit(f"gate: {command[0]} failed with exit code {result.returncode}, log in {log}")
    return result.stdout


def reset_check(netlist, models, work):
    """Simulate reset from X with every input at zero and require every control output known."""
    work.mkdir(parents=True, exist_ok=True)
    image = work / "reset.vvp"
    commands = work / "reset_cmds.f"
    commands.write_text("+timescale+1ns/1ps\n")
    parameters = [f"-Pbsw_gate_reset_tb.{name}={SMALL_SIZE[name]}" for name in ("NUM_HARTS", "NUM_SLICES")]
    output = run_logged(["iverilog", "-g2012", "-o", image, "-s", "bsw_gate_reset_tb", "-f", commands,
                         f"-I{INCLUDE}", *parameters, GATE / "bsw_gate_reset_tb.v", GATE / "fakeram7_64x256.v",
                         netlist, *models], work / "reset_build.log")
    mismatches = [line for line in output.splitlines() if PORT_WIDTH_WARNING.search(line)]
    if mismatches:
        print("\n".join(mismatches[:10]))
        raise SystemExit("gate: port width mismatch between the reset testbench and the netlist")
    output = run_logged(["vvp", "-n", image], work / "reset_run.log")
    lines = [line for line in output.splitlines() if line.startswith("gate:")]
    print("\n".join(lines))
    if not any(line.startswith("gate: PASS") for line in lines) or any("FAIL" in line for line in lines):
        raise SystemExit("gate: reset check failed")


def testbench_wrapper(work):
    """Write the top-level testbench wrapper for the netlist.

    The parameter override is removed, because the netlist has none. Wires that observe internal
    nets of the top by hierarchical name are tied to zero, because the flattened netlist need not
    keep those nets. The gate-level case raises no aged hold, and with the hold tied to zero the A/D
    fence check only becomes stricter.
    """
    text = (DV / "top" / "bsw_tb_top.sv").read_text()
    pattern = re.compile(r"^  bsw_top #\(\n(?:      \.\w+\(\w+\),?\n)+  \) u_top \(", re.MULTILINE)
    text, count = pattern.subn("  bsw_top u_top (", text)
    if count != 1:
        raise SystemExit("gate: bsw_top instance with parameters not found in the testbench wrapper")

    # Tie off internal observations
    for match in OBSERVED_WIRE.finditer(text):
        print(f"gate: tying off {match.group(0).strip()} in the wrapper")
    text = OBSERVED_WIRE.sub(r"\1 = '0;", text)

    # Leave the miss tracer's probes undriven, since they name nets inside the slices
    text, probes = TRACER_PROBE.subn("", text)
    print(f"gate: leaving {probes} miss tracer probes undriven in the wrapper")
    if "u_top." in text:
        raise SystemExit("gate: the testbench wrapper still names a net inside u_top")
    wrapper = work / "bsw_tb_top_gate.sv"
    if not wrapper.is_file() or wrapper.read_text() != text:
        wrapper.write_text(text)
    return wrapper


def top_case(netlist, models, work, testcase):
    """Run the top-level case on the netlist against the reference model."""
    from cocotb_tools.runner import get_runner

    work.mkdir(parents=True, exist_ok=True)
    runner = get_runner("icarus")
    sources = [testbench_wrapper(work), GATE / "fakeram7_64x256.v", netlist, *models]
    print(f"gate: building {len(sources)} files in Icarus", flush=True)
    runner.build(
        sources=[str(source) for source in sources],
        includes=[str(INCLUDE)],
        hdl_toplevel="bsw_tb_top",
        parameters=dict(SMALL_SIZE),
        build_dir=work,
        timescale=("1ns", "1ps"),
        always=False,
    )
    print(f"gate: running {testcase}", flush=True)
    results = runner.test(
        test_module="gate_top_cases",
        hdl_toplevel="bsw_tb_top",
        testcase=testcase,
        seed=1,
        build_dir=work,
        test_dir=work,
        extra_env={"BSW_SIZE": "small", "BSW_COVERAGE": "0", "COCOTB_RESOLVE_X": "ZEROS"},
    )
    if not Path(results).is_file():
        raise SystemExit("gate: the simulation wrote no results, see the log above")
    check_results("gate", results)
    print(f"gate: PASS {testcase} on the netlist")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--size-params", action="store_true", help="print the reduced size as SYN_PARAMS")
    parser.add_argument("--netlist", type=Path)
    parser.add_argument("--cells", type=Path, help="folder of the ASAP7 cell models")
    parser.add_argument("--work", type=Path)
    parser.add_argument("--testcase", default="WalksHitAndFence")
    args = parser.parse_args()
    if args.size_params:
        print(size_params())
        return
    if not (args.netlist and args.cells and args.work):
        parser.error("--netlist, --cells and --work are needed")
    if not args.netlist.is_file():
        raise SystemExit(f"gate: no netlist at {args.netlist}")
    check_ports(args.netlist)
    models = cell_models(args.cells)
    reset_check(args.netlist, models, args.work / "reset")
    top_case(args.netlist, models, args.work / "top", args.testcase)
    print("gate: every gate-level check passed")


if __name__ == "__main__":
    main()
