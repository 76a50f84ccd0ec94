"""Test order and worker folders for parallel runs"""

import functools
import os
from pathlib import Path

DV = Path(__file__).resolve().parent

# Seconds of the longest pytest items on two cores, measured one file at a time. They leave out the builds
# of the reduced and full-size tops and include those of the other models.
SECONDS = {
    "top/test_top_perf.py::test_top_perf_warm": 390,
    "top/test_top_targets.py::test_top_targets_fence_stream": 310,
    "top/test_top_answer.py::test_top_answer": 190,
    "top/test_top_targets.py::test_top_targets": 175,
    "top/test_top_perf.py::test_top_perf_napot": 130,
    "top/test_top_smoke.py::test_top_smoke": 125,
    "top/test_top_ad.py::test_top_ad": 110,
    "top/test_top_modes.py::test_top_modes": 105,
    "top/test_top_fences.py::test_top_fences": 95,
    "top/test_top_gvma.py::test_top_gvma_address[sv39]": 87,
    "top/test_top_gvma.py::test_top_gvma_address[sv48]": 77,
    "top/test_top_age.py::test_top_age_network": 70,
    "top/test_top_gvma.py::test_top_gvma_whole[sv39]": 67,
    "top/test_top_gvma.py::test_top_gvma_mixed[sv39]": 60,
    "unit/net/test_net.py::test_net_unit_full": 60,
    "top/test_top_ad.py::test_top_ad_random": 55,
    "top/test_top_gvma.py::test_top_gvma_faults[sv48]": 55,
    "top/test_top_gvma.py::test_top_gvma_faults[sv39]": 53,
    "top/test_top_gvma.py::test_top_gvma_whole[sv48]": 50,
    "unit/slice/test_slice.py::test_slice_unit": 41,
    "unit/slice/test_slice_limits.py::test_slice_limits": 60,
    "top/test_top_limits.py::test_top_limits_random": 30,
    "top/test_top_gvma.py::test_top_gvma_mixed[sv48]": 40,
    "top/test_top_review.py::test_top_review": 33,
    "unit/l1/test_chk.py::test_chk_unit": 32,
    "top/test_top_hyper.py::test_top_hyper_adue": 31,
    "top/test_top_hashed.py::test_top_hashed_parked": 30,
    "unit/slice/test_slice_pwc.py::test_slice_pwc": 30,
}
SIMULATION_SECONDS = 20

# Seconds to build the full-size model, which the first full-size item waits for
FULL_BUILD_SECONDS = 430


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
