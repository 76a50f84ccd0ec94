"""Checkers from the random initial state of other seeds"""

from pathlib import Path

import pytest

from top_build import run_top

BASIC = Path(__file__).resolve().parent / "test_top_basic.py"

# Initial states under which the bound checkers fired at time 0, before the testbench held the
# block's clock low until reset
SEEDS = (6, 11)


@pytest.mark.parametrize("seed", SEEDS)
def test_top_initial_state(seed):
    run_top(BASIC, testcase="RegisterMap", seed=seed, run_name=f"test_top_initial_seed{seed}")
