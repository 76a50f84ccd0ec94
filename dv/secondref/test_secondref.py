"""Second-reference comparison on Spike and QEMU"""

import functools
import logging
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.pagetable import MODE_SV39, MODE_SV48  # noqa: E402
from model.scenario import (  # noqa: E402
    nested_scenarios, random_nested_scenario, random_single_stage_scenario, secondref_scenarios,
)
from reference_runner import (  # noqa: E402
    DEVIATION_HLV_ENVCFG, DEVIATION_HLVX_CAUSE, DEVIATION_IMPLICIT_MXR, DEVIATION_IMPLICIT_WRITE, DEVIATION_NAPOT_UPDATE,
    compare,
    missing_tools, reference_of,
)

log = logging.getLogger("test_secondref")
RANDOM_SEEDS = range(1, 7)
SCENARIOS = {scenario.name: scenario for scenario in secondref_scenarios() + nested_scenarios()}
SCENARIOS.update({scenario.name: scenario for scenario in
                  (random_single_stage_scenario(mode, seed) for seed in RANDOM_SEEDS for mode in (MODE_SV39, MODE_SV48))})
SCENARIOS.update({scenario.name: scenario for scenario in
                  (random_nested_scenario(vs_mode, g_mode, seed) for seed in RANDOM_SEEDS[:3]
                   for vs_mode in (MODE_SV39, MODE_SV48) for g_mode in (MODE_SV39, MODE_SV48))})
SCENARIOS.update({scenario.name: scenario for scenario in
                  (random_nested_scenario(vs_mode, g_mode, seed, access=access)
                   for access in ("hlv", "hlvx") for seed in RANDOM_SEEDS[:2]
                   for vs_mode, g_mode in ((MODE_SV39, MODE_SV48), (MODE_SV48, MODE_SV48)))})
DEVIATIONS = (DEVIATION_IMPLICIT_WRITE, DEVIATION_NAPOT_UPDATE, DEVIATION_HLVX_CAUSE, DEVIATION_HLV_ENVCFG,
              DEVIATION_IMPLICIT_MXR)


@functools.lru_cache(maxsize=None)
def mismatches_of(name):
    missing = missing_tools(reference_of(SCENARIOS[name]))
    if missing:
        pytest.fail(f"second reference cannot run, missing: {', '.join(missing)}")
    return tuple(compare(SCENARIOS[name]))


def test_tools_present():
    missing = missing_tools()
    assert not missing, f"second reference cannot run, missing: {', '.join(missing)}"


@pytest.mark.parametrize("name", sorted(SCENARIOS))
def test_secondref(name):
    scenario = SCENARIOS[name]
    reference = reference_of(scenario)
    log.info("%s on %s: %d loads, %d faults expected", name, reference, len(scenario.accesses),
             sum(outcome.fault for outcome in scenario.expected))
    mismatches = mismatches_of(name)
    for mismatch in mismatches:
        if mismatch.deviation:
            log.warning("%s: known QEMU deviation (%s): %s", name, mismatch.deviation, mismatch.text)
        else:
            log.error("%s: %s", name, mismatch.text)
    unknown = [mismatch for mismatch in mismatches if not mismatch.deviation]
    log.info("%s: %d mismatches with %s, %d of them known deviations", name, len(mismatches), reference,
             len(mismatches) - len(unknown))
    assert not unknown, f"{len(unknown)} loads or table words differ from {reference}"


def deviations(reason):
    return [mismatch for name in sorted(SCENARIOS) for mismatch in mismatches_of(name) if mismatch.deviation == reason]


@pytest.mark.parametrize("reason", [pytest.param(reason, marks=pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason),
                                                 id=name)
                                    for reason, name in zip(DEVIATIONS, ("implicit_write", "napot_update",
                                                                         "hlvx_fetch", "hlv_envcfg", "implicit_mxr"))])
def test_secondref_known_deviation(reason):
    seen = deviations(reason)
    log.info("%d loads or table words show: %s", len(seen), reason)
    assert not seen
