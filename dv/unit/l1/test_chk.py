"""Permission check test against the model rules, run by test_l1.py in the L1 testbench"""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
REPO = DV.parent
for folder in (DV, HERE):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from bsw_runner import stimulus_seed  # noqa: E402
from l1_model import (  # noqa: E402
    CAUSE_ACCESS, CAUSE_GUEST, CAUSE_PAGE, Leaf, Request, gstage_permits, needs_ad, stage1_permits)

INPUTS = ["acc", "priv", "virt", "sum", "mxr", "vsum", "vmxr", "hlvx", "s1_on", "s2_on", "s1_adue", "s2_adue",
          "s1_r", "s1_w", "s1_x", "s1_u", "s1_a", "s1_d", "s2_r", "s2_w", "s2_x", "s2_u", "s2_a", "s2_d"]


def model(v):
    """Expected outputs of one input vector."""
    req = Request(0, 0, v["priv"], v["acc"], v["virt"], v["sum"], v["mxr"], v["vsum"], v["vmxr"], v["hlvx"])
    leaf1 = Leaf(0, "4K", r=v["s1_r"], w=v["s1_w"], x=v["s1_x"], u=v["s1_u"], a=v["s1_a"], d=v["s1_d"])
    leaf2 = Leaf(0, "4K", r=v["s2_r"], w=v["s2_w"], x=v["s2_x"], u=v["s2_u"], a=v["s2_a"], d=v["s2_d"])
    out = {}
    for stage, leaf, permits in ((1, leaf1, stage1_permits), (2, leaf2, gstage_permits)):
        on = v[f"s{stage}_on"]
        ok = permits(leaf, req)
        ad = needs_ad(leaf, v["acc"])
        adue = v[f"s{stage}_adue"]
        out[f"s{stage}_deny"] = int(on and (not ok or (ad and not adue)))
        out[f"s{stage}_update"] = int(on and ok and ad and bool(adue))
    out["qualify"] = int(not any(out.values()))
    out["cause_page"] = CAUSE_PAGE[v["acc"]]
    out["cause_guest"] = CAUSE_GUEST[v["acc"]]
    out["cause_access"] = CAUSE_ACCESS[v["acc"]]
    return out


async def apply(port, vector):
    """Drive one vector and return the outputs that differ from the model."""
    for name in INPUTS:
        getattr(port, f"chk_{name}").value = vector[name]
    await Timer(1, unit="ns")
    wrong = []
    for name, value in model(vector).items():
        seen = int(getattr(port, f"chk_{name}").value)
        if seen != value:
            wrong.append(f"chk_{name} is {seen}, expected {value}")
    return wrong


@cocotb.test()
async def mxr_sources(dut):
    """A load from an execute-only page under every combination of V, mstatus.MXR and vsstatus.MXR."""
    port = dut.u_chk_port
    failures = 0
    base = {name: 0 for name in INPUTS}
    base.update(acc=0, priv=1, s1_on=1, s1_x=1, s1_a=1, s1_d=1, s2_r=1, s2_w=1, s2_x=1, s2_u=1, s2_a=1, s2_d=1)
    for virt in (0, 1):
        for mxr in (0, 1):
            for vmxr in (0, 1):
                vector = dict(base, s2_on=virt, virt=virt, mxr=mxr, vmxr=vmxr)
                wrong = await apply(port, vector)
                port._log.info("V=%d MXR=%d VMXR=%d: stage-1 deny expected %d, %s", virt, mxr, vmxr,
                               model(vector)["s1_deny"], "; ".join(wrong) if wrong else "matches")
                failures += len(wrong)
    assert failures == 0, f"{failures} mismatches"


@cocotb.test()
async def random_vectors(dut):
    """Compare bsw_chk with the model on random and corner input vectors."""
    port = dut.u_chk_port
    seed = stimulus_seed(int(os.environ.get("CHK_SEED", "7")))
    port._log.info("stimulus seed %d", seed)
    rng = random.Random(seed)
    count = int(os.environ.get("CHK_VECTORS", "20000"))
    failures = 0
    for index in range(count):
        vector = {name: rng.randint(0, 1) for name in INPUTS}
        vector["acc"] = rng.choice([0, 1, 2])
        vector["priv"] = rng.choice([0, 1, 3])
        if index % 4 == 0:
            # make the common legal case frequent so both stages reach the A/D decision
            for stage in (1, 2):
                for bit in "rwxa":
                    vector[f"s{stage}_{bit}"] = 1
            vector["s2_u"] = 1
            vector["s1_u"] = int(vector["priv"] == 0)
        wrong = await apply(port, vector)
        for text in wrong:
            failures += 1
            if failures <= 10:
                port._log.error("vector %s: %s", vector, text)
        if index % 5000 == 4999:
            port._log.info("%d vectors checked, %d mismatches", index + 1, failures)
    assert failures == 0, f"{failures} mismatches"


def test_chk_unit():
    """Run the permission check test alone in the L1 testbench build."""
    from bsw_runner import build_root, run
    from test_l1 import sources
    path = os.pathsep.join([str(HERE), str(DV), os.environ.get("PYTHONPATH", "")])
    run("l1_unit", "bsw_l1_tb", sources(), "test_chk", seed=8, test_dir=str(build_root() / "chk_unit"),
        extra_env={"PYTHONPATH": path}, build_args=["-CFLAGS", "-O0"])
