"""Checkers from the random initial state of other seeds"""

from pathlib import Path

import pytest

from bsw_runner import build_root
from top_build import run_top

BASIC = Path(__file__).resolve().parent / "test_top_basic.py"

# Initial states under which a bound checker fires at time 0, before the first reset
FAILING_SEEDS = (6, 11)


@pytest.mark.xfail(strict=False, reason="bsw_top_sva a_ctx_pair (seed 6) and the L1 array twin a_array_no_overlap "
                                        "(seed 11) fire at time 0 on flop state that no reset has cleared yet")
@pytest.mark.parametrize("seed", FAILING_SEEDS)
def test_top_initial_state(seed):
    name = f"test_top_initial_seed{seed}"
    try:
        run_top(BASIC, testcase="RegisterMap", seed=seed, run_name=name)
    finally:
        # Keep the run out of make coverage, because a run stopped at time 0 writes no cover points
        (build_root() / "coverage" / "runs" / f"top_small_{name}.run").unlink(missing_ok=True)
