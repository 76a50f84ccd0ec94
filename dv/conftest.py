"""Test order and worker folders for parallel runs"""

import functools
import os
from pathlib import Path

DV = Path(__file__).resolve().parent

# Seconds of the longest pytest items, without the builds of the reduced and full-size tops and with those of
# the other models. The reduced-top items were measured one file at a time, the unit items on two cores. The
# full-size items are their times in an eight-core run at -O0 divided by 2.3, the speed-up that -Og gave the
# reduced top.
SECONDS = {
    "top/test_top_targets.py::test_top_targets_fence_stream": 190,
    "top/test_top_perf.py::test_top_perf_warm": 160,
    "top/test_top_smoke.py::test_top_smoke": 125,
    "top/test_top_targets.py::test_top_targets": 80,
    "unit/net/test_net.py::test_net_unit_full": 60,
    "unit/slice/test_slice_limits.py::test_slice_limits": 60,
    "top/test_top_perf.py::test_top_perf_napot": 57,
    "unit/slice/test_slice.py::test_slice_unit": 41,
    "top/test_top_modes.py::test_top_modes": 38,
    "top/test_top_ad.py::test_top_ad": 37,
    "top/test_top_fences.py::test_top_fences": 34,
    "top/test_top_gvma.py::test_top_gvma_address[sv48]": 34,
    "unit/l1/test_chk.py::test_chk_unit": 32,
    "unit/slice/test_slice_pwc.py::test_slice_pwc": 30,
    "top/test_top_gvma.py::test_top_gvma_mixed[sv39]": 24,
    "top/test_top_ad.py::test_top_ad_random": 24,
    "top/test_top_gvma.py::test_top_gvma_address[sv39]": 22,
    "top/test_top_gvma.py::test_top_gvma_faults[sv48]": 19,
    "top/test_top_gvma.py::test_top_gvma_mixed[sv48]": 19,
    "top/test_top_answer.py::test_top_answer": 18,
    "top/test_top_hyper.py::test_top_hyper_adue": 18,
    "top/test_top_gvma.py::test_top_gvma_whole[sv39]": 17,
    "top/test_top_gvma.py::test_top_gvma_whole[sv48]": 17,
    "top/test_top_limits.py::test_top_limits_random": 16,
    "top/test_top_gvma.py::test_top_gvma_faults[sv39]": 15,
    "top/test_top_review.py::test_top_review": 14,
    "top/test_top_faults.py::test_top_faults": 11,
    "top/test_top_reuse.py::test_top_reuse_spaces": 11,
}
SIMULATION_SECONDS = 10

# Seconds to build the full-size model beside a simulation on two cores, which the first full-size item waits
# for. It is estimated from the compile times of the model's parts.
FULL_BUILD_SECONDS = 450


def relative_path(item):
    """Return the item's file relative to dv, or None for a file outside it."""
    try:
        return Path(item.path).resolve().relative_to(DV).as_posix()
    except ValueError:
        return None


def is_simulation(item):
    relative = relative_path(item)
    return bool(relative) and relative.startswith(("top/", "unit/"))


@functools.cache
def full_size(path):
    """Tell whether a test file runs on the full-size build."""
    return 'size="full"' in Path(path).read_text()


def seconds(item):
    return SECONDS.get(f"{relative_path(item)}::{item.name}", SIMULATION_SECONDS)


def pytest_collection_modifyitems(session, config, items):
    """Start the longest full-size run first, keep the other worker on the reduced top meanwhile,
    and give each simulation a quick test to queue behind it.

    The first full-size item builds the full-size model. The other full-size items are placed
    after about that build's time of other simulations, so that the worker that takes them
    finds the model built instead of waiting for it. Every pytest-xdist worker holds one test
    in hand besides the one it runs, and a quick test there keeps a second simulation from
    waiting behind the first on a busy worker while the other worker is idle.
    """
    simulations = sorted((item for item in items if is_simulation(item)), key=lambda item: -seconds(item))
    full = [item for item in simulations if full_size(item.path)]
    reduced = [item for item in simulations if not full_size(item.path)]

    # Hold the later full-size items back by the full-size build time
    ahead = []
    queued = 0
    while reduced and queued < FULL_BUILD_SECONDS:
        queued += seconds(reduced[0])
        ahead.append(reduced.pop(0))
    simulations = full[:1] + ahead + full[1:] + reduced

    quick = [item for item in items if not is_simulation(item)]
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
