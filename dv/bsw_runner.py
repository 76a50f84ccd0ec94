"""Build and run one cocotb testbench on Verilator."""

import contextlib
import fcntl
import os
import shutil
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parent.parent
RTL = REPO / "rtl"
INCLUDE = RTL / "include"

# Line coverage also counts both arms of every ?: as Verilator branch points,
# and user coverage counts the SVA cover properties
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# Run folders prepared in this process, oldest first
run_folders = []


def build_root():
    """Return the folder that holds every build."""
    return Path(os.environ.get("BSW_BUILD_DIR", REPO / "build"))


def jobs():
    """Return the job count that BSW_JOBS sets for every build step."""
    return max(1, int(os.environ.get("BSW_JOBS", "2")))


def coverage_on():
    """Tell whether models are built with coverage, which BSW_COVERAGE=0 turns off."""
    return os.environ.get("BSW_COVERAGE", "1") != "0"


def verilator_args(extra=None):
    """Return the Verilator options that every testbench build shares."""
    args = [
        "--assert",
        "-Wno-fatal",
        "-Wno-UNUSEDPARAM",
        "-Wno-UNUSEDSIGNAL",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-j", str(jobs()),
    ]
    if coverage_on():
        args += COVERAGE_ARGS

    # Compile each generated file alone in mutant runs, so that ccache rebuilds only the mutated module's files
    if os.environ.get("BSW_SPLIT_BUILD") == "1":
        args += ["--output-groups", "0"]
    return args + list(extra or [])


def read_filelist(name):
    """Return the sources of an .f file list, relative to the repository."""
    sources = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            sources.append(REPO / line)
    return sources


@contextlib.contextmanager
def build_lock(build_dir):
    """Hold a lock on one build folder while it is built.

    Parallel pytest workers that share a model wait here. The first one builds
    it, and the others find it up to date, because Verilator skips a run whose
    sources and outputs have not changed and make then has nothing to do.
    """
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(lock, fcntl.LOCK_UN)


def build_slots():
    """Return how many models may build at once.

    Allow one for every four jobs and at least two, so that the reduced top builds beside
    the full-size one on two cores, but no more than one for every 8 GB of memory, because
    the two compile jobs of the full-size model held about 4.6 GB together.
    """
    memory = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES")
    return max(1, min(max(2, jobs() // 4), memory // (8 << 30)))


@contextlib.contextmanager
def build_slot(root):
    """Hold one of the build slots while a model builds, so that the parallel workers
    do not run out of memory when every model starts building at once."""
    root.mkdir(parents=True, exist_ok=True)
    slots = [open(root / f".build_slot_{index}", "w") for index in range(build_slots())]
    try:
        while True:
            for slot in slots:
                try:
                    fcntl.flock(slot, fcntl.LOCK_EX | fcntl.LOCK_NB)
                except BlockingIOError:
                    continue
                try:
                    yield
                finally:
                    fcntl.flock(slot, fcntl.LOCK_UN)
                return
            time.sleep(1)
    finally:
        for slot in slots:
            slot.close()


def build(runner, build_dir, **arguments):
    """Build one model under its lock, with make taking BSW_JOBS jobs."""
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs()

    # Compile through ccache where it is installed, because the Verilator runtime
    # and the C++ of unchanged modules are the same in every build and mutant
    if "OBJCACHE" not in os.environ and shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
    with build_lock(Path(build_dir)), build_slot(Path(build_dir).parent):
        runner.build(build_dir=build_dir, **arguments)


def prepare_run(test_dir, cover_points=False):
    """Clear the coverage of an earlier run and record this one for make coverage.

    A run with cover_points writes the test plan's cover points as well. Return
    the plusargs that place the run's coverage file in its run folder.
    """
    test_dir = Path(test_dir)
    test_dir.mkdir(parents=True, exist_ok=True)
    run_folders.append(test_dir)
    for stale in [test_dir / "coverage.dat"] + list(test_dir.glob("coverage_*.xml")):
        stale.unlink(missing_ok=True)
    if not coverage_on():
        return []
    runs = build_root() / "coverage" / "runs"
    runs.mkdir(parents=True, exist_ok=True)
    record = f"folder={test_dir.resolve()}\ncover_points={'yes' if cover_points else 'no'}\n"
    (runs / f"{test_dir.name}.run").write_text(record)
    return [f"+verilator+coverage+file+{test_dir.resolve() / 'coverage.dat'}"]


def results_file(test_dir):
    """Return where cocotb writes its results, in BSW_RESULTS_DIR when that is set and in the run folder otherwise."""
    folder = os.environ.get("BSW_RESULTS_DIR")
    if not folder:
        return str(Path(test_dir).resolve() / "results.xml")
    Path(folder).mkdir(parents=True, exist_ok=True)
    return str(Path(folder).resolve() / f"{Path(test_dir).name}.result.xml")


def sweep_seed():
    """Return the seed that BSW_SEED sets for a sweep, or None in an ordinary run."""
    text = os.environ.get("BSW_SEED")
    return int(text) if text else None


def verilator_seed(seed):
    """Return the seed of the random initial state, which BSW_VERILATOR_SEED can set apart from the stimulus."""
    text = os.environ.get("BSW_VERILATOR_SEED")
    return int(text) if text else seed


def sweep_label(seed):
    """Return the suffix of a sweep run's folder, which names the initial state too when BSW_VERILATOR_SEED sets it."""
    label = f"_seed{seed}"
    if os.environ.get("BSW_VERILATOR_SEED"):
        label += f"_state{verilator_seed(seed)}"
    return label


def stimulus_seed(seed):
    """Return the stimulus seed of a unit case, moved by 1,000 for each step of BSW_SEED above 1.

    A unit case names its own seed, which it keeps when BSW_SEED is 1 or not set.
    """
    return seed + 1000 * ((sweep_seed() or 1) - 1)


def selected_case(testcase):
    """Return the test case to run, which BSW_TESTCASE can choose."""
    return testcase or os.environ.get("BSW_TESTCASE") or None


def case_outcomes(results):
    """Return the exception type and message of every case in a results file, with None for a passed case.

    cocotb writes the type only for a case that ended on an exception, so a case stopped in
    another way has None as its type.
    """
    outcomes = []
    for case in ElementTree.parse(results).iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        outcomes.append(None if failure is None else (failure.get("type"), failure.get("message", "")))
    return outcomes


def check_results(name, results):
    """Fail unless the results file holds at least one case and no failure."""
    outcomes = case_outcomes(results)
    failures = [outcome for outcome in outcomes if outcome is not None]
    assert outcomes, f"{name}: no test case ran"
    assert not failures, f"{name}: {len(failures)} of {len(outcomes)} test cases failed"


@contextlib.contextmanager
def known_failure(kind):
    """Raise kind in place of a failed run when every case that failed in the block ended on kind.

    A run with any other failure, such as a scoreboard error, a time-out, a checker that stopped
    the simulation, a crash or a missing results file, keeps its own exception, so an xfail mark
    with raises=kind never takes it for the known issue.
    """
    first = len(run_folders)
    try:
        yield
    except (AssertionError, SystemExit) as failure:
        # Read the results again, because under pytest cocotb's runner exits with code 1 on a failed case
        # before check_results runs. Any other code is not a case failure.
        if isinstance(failure, SystemExit) and failure.code != 1:
            raise
        outcomes = []
        for folder in run_folders[first:]:
            results = Path(results_file(folder))
            outcomes += case_outcomes(results) if results.is_file() else [("no results file", str(results))]
        failures = [outcome for outcome in outcomes if outcome is not None]
        if not failures or any(found != kind.__name__ for found, _ in failures):
            raise
        messages = "; ".join(message for _, message in failures)
        raise kind(f"{len(failures)} of {len(outcomes)} test cases failed on {kind.__name__}: {messages}") from failure


def run(name, toplevel, sources, test_module, parameters=None, defines=None,
        testcase=None, seed=12345, extra_env=None, build_args=None, test_dir=None):
    """Build the sources with assertions on and run the cocotb module; fail on any failed test.

    A sweep seed replaces the seed and gets a run folder of its own.
    """
    build_dir = build_root() / name
    test_dir = Path(test_dir or build_dir)
    if sweep_seed() is not None:
        seed = sweep_seed()
        test_dir = test_dir.with_name(test_dir.name + sweep_label(seed))
    runner = get_runner("verilator")
    build(
        runner,
        build_dir,
        sources=[str(s) for s in sources],
        includes=[str(INCLUDE)],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_args=verilator_args(build_args),
        timescale=("1ns", "1ps"),
        always=False,
    )
    plusargs = prepare_run(test_dir)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=selected_case(testcase),
        seed=seed,
        build_dir=build_dir,
        test_dir=test_dir,
        extra_env=dict(extra_env or {}),
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{verilator_seed(seed)}"] + plusargs,
        results_xml=results_file(test_dir),
    )
    check_results(name, results)
