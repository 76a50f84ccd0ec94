"""Test order and worker folders for parallel runs"""

import os
from pathlib import Path

DV = Path(__file__).resolve().parent

# Files whose models take longest to build and run, longest first
LONGEST = ["top/test_top_targets.py", "top/test_top_perf.py"]


def weight(item):
    """Rank a test by how long it runs: 0 for the longest, 3 for a quick one."""
    try:
        relative = Path(item.path).resolve().relative_to(DV).as_posix()
    except ValueError:
        return 3
    if relative in LONGEST:
        return LONGEST.index(relative) * 0.1
    if relative.startswith("top/") or relative.startswith("unit/"):
        return 1
    return 3


def pytest_collection_modifyitems(session, config, items):
    """Start the simulations first and give each one a quick test to queue behind it.

    Every pytest-xdist worker holds one test in hand besides the one it runs.
    Pairing each simulation with a quick test keeps a second simulation from
    waiting behind the first on a busy worker while other workers are idle.
    """
    simulations = sorted((item for item in items if weight(item) < 3), key=weight)
    quick = [item for item in items if weight(item) >= 3]
    ordered = []
    for simulation in simulations:
        ordered.append(simulation)
        if quick:
            ordered.append(quick.pop(0))
    items[:] = ordered + quick


def pytest_configure(config):
    """Give every worker its own second-reference folder, because the known-deviation
    tests rebuild every image that the per-image tests build."""
    worker = os.environ.get("PYTEST_XDIST_WORKER")
    if worker and "BSW_SECONDREF_DIR" not in os.environ:
        root = Path(os.environ.get("BSW_BUILD_DIR", DV.parent / "build"))
        os.environ["BSW_SECONDREF_DIR"] = str(root / f"secondref_{worker}")


def targets_file():
    return Path(os.environ.get("BSW_BUILD_DIR", DV.parent / "build")) / "targets.txt"


def pytest_sessionstart(session):
    """Clear the target lines of an earlier run, once, in the controlling process."""
    if not os.environ.get("PYTEST_XDIST_WORKER") and targets_file().is_file():
        targets_file().unlink()


def pytest_terminal_summary(terminalreporter):
    """Print the measured targets, which the passing tests' logs do not show."""
    if targets_file().is_file():
        terminalreporter.section("measured targets")
        for line in targets_file().read_text().splitlines():
            terminalreporter.write_line(line)
