"""Scoreboard fence judgement without the simulator"""

import itertools
import logging
import sys
from pathlib import Path
from types import SimpleNamespace

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from pyuvm import ConfigDB  # noqa: E402

from env.bsw_memory import Platform  # noqa: E402
from env.bsw_scoreboard import BswScoreboard  # noqa: E402
from model.memory import BEFORE_TIME, Memory  # noqa: E402
from model.pagetable import make_pte  # noqa: E402
from model.refmodel import (  # noqa: E402
    CTX_HENVCFG, CTX_HGATP, CTX_MENVCFG, CTX_SATP, CTX_VSATP, ENVCFG_ADUE, FENCE_HFENCE_GVMA, FENCE_HFENCE_VVMA,
    FENCE_HINVAL_GVMA, FENCE_HINVAL_VVMA, FENCE_SFENCE_VMA, PRIV_S, PRIV_U, Outcome,
)

log = logging.getLogger("test_scoreboard")

SV39 = 8 << 60
VMID = 5
ASID = 3
VA = 0x4020_3ABC
GPA = 0x4034_5ABC
OLD_PA = 0x3_0034_5ABC
names = itertools.count()


def pointer(ppn):
    return make_pte(ppn, a=0, d=0)


def leaf(ppn, **flags):
    return make_pte(ppn, **{"r": 1, "w": 1, "u": 1, **flags})


def nested_memory():
    """Return memory holding one nested Sv39 over Sv39x4 mapping of VA.

    The G-stage maps GPA 0 to 1 GiB at PA 0x2_0000_0000 and 1 to 2 GiB at 0x3_0000_0000 with
    1 GiB leaves. The VS-stage tables sit at GPA 0x1000_0000 to 0x1000_2FFF, and VA maps to GPA.
    """
    memory = Memory()
    for ppn in list(range(0xA0000, 0xA0004)) + [0x210000, 0x210001, 0x210002]:
        memory.add_table_page(ppn)
    memory.write(0xA000_0000, make_pte(0x200000, r=1, w=1, x=1, u=1), BEFORE_TIME)
    memory.write(0xA000_0008, make_pte(0x300000, r=1, w=1, x=1, u=1), BEFORE_TIME)
    memory.write(0x2_1000_0008, pointer(0x10001), BEFORE_TIME)
    memory.write(0x2_1000_1008, pointer(0x10002), BEFORE_TIME)
    memory.write(0x2_1000_2018, leaf(0x40345), BEFORE_TIME)
    return memory


def make_scoreboard(memory):
    """Build a scoreboard of two harts over memory, with coverage off."""
    ConfigDB().set(None, "*", "cfg", SimpleNamespace(num_harts=2))
    ConfigDB().set(None, "*", "memory", memory)
    ConfigDB().set(None, "*", "platform", Platform())
    scoreboard = BswScoreboard(f"scoreboard{next(names)}", None)
    scoreboard.build_phase()
    scoreboard.sample_coverage = False
    return scoreboard


def write_context(scoreboard, edge, sel, data, hart=0):
    scoreboard.on_context({"hart": hart, "edge": edge, "sel": sel, "data": data})


def guest_scoreboard(memory):
    scoreboard = make_scoreboard(memory)
    write_context(scoreboard, 0, CTX_VSATP, SV39 | (ASID << 44) | 0x10000)
    write_context(scoreboard, 0, CTX_HGATP, SV39 | (VMID << 44) | 0xA0000)
    return scoreboard


def fence(scoreboard, accept, done, kind, hart=0, **operands):
    item = SimpleNamespace(hart=hart, kind=kind, rs1=0, rs2=0, rs1_x0=1, rs2_x0=1, virt=0, vmid=VMID,
                           accept_edge=accept, done_edge=done)
    for name, value in operands.items():
        setattr(item, name, value)
    scoreboard.on_fence(("accept", item))
    scoreboard.on_fence(("done", item))


def respond(scoreboard, accept, response, pa, va=VA, virt=1, priv=PRIV_U, port=1):
    """Present one translation that ends at pa and return True if the scoreboard accepted it."""
    errors = len(scoreboard.errors)
    record = {"port": port, "va": va, "priv": priv, "acc": 0, "virt": virt, "sum": 0, "mxr": 0, "vsum": 0,
              "vmxr": 0, "hlv": 0, "hlvx": 0, "accept_edge": accept}
    row = {"response_edge": response, "pa": pa, "pbmt": 0, "fault": 0, "cause": 0, "gpa": 0, "implicit": 0,
           "implicit_write": 0}
    scoreboard.on_response((record, row))
    return len(scoreboard.errors) == errors


# Stale parts of one nested translation, each with the PA it gives afterwards

def stale_vs_leaf(memory):
    memory.write(0x2_1000_2018, leaf(0x40346), 100)
    return 0x3_0034_6ABC


def stale_final_gstage_leaf(memory):
    memory.write(0xA000_0008, make_pte(0x340000, r=1, w=1, x=1, u=1), 100)
    return 0x3_4034_5ABC


def stale_table_gstage_leaf(memory):
    """Move the guest page of the VS-stage tables, with copies of the tables, and remap VA there."""
    for ppn in (0x250000, 0x250001, 0x250002):
        memory.add_table_page(ppn)
    memory.write(0x2_5000_0008, pointer(0x10001), 100)
    memory.write(0x2_5000_1008, pointer(0x10002), 100)
    memory.write(0x2_5000_2018, leaf(0x40347), 100)
    memory.write(0xA000_0000, make_pte(0x240000, r=1, w=1, x=1, u=1), 100)
    return 0x3_0034_7ABC


GVMA_CASES = {
    "gvma-all": (stale_vs_leaf, dict(kind=FENCE_HFENCE_GVMA)),
    "gvma-vmid": (stale_vs_leaf, dict(kind=FENCE_HFENCE_GVMA, rs2=VMID, rs2_x0=0)),
    "hinval-gvma-vmid": (stale_vs_leaf, dict(kind=FENCE_HINVAL_GVMA, rs2=VMID, rs2_x0=0)),
    "gvma-all-final-leaf": (stale_final_gstage_leaf, dict(kind=FENCE_HFENCE_GVMA)),
    "gvma-gpa": (stale_final_gstage_leaf, dict(kind=FENCE_HFENCE_GVMA, rs1=GPA >> 2, rs1_x0=0)),
    "gvma-gpa-vmid": (stale_final_gstage_leaf, dict(kind=FENCE_HFENCE_GVMA, rs1=GPA >> 2, rs1_x0=0, rs2=VMID,
                                                    rs2_x0=0)),
    "gvma-table-gpa": (stale_table_gstage_leaf, dict(kind=FENCE_HFENCE_GVMA, rs1=0x1000_1000 >> 2, rs1_x0=0)),
    "gvma-table-gpa-vmid": (stale_table_gstage_leaf, dict(kind=FENCE_HFENCE_GVMA, rs1=0x1000_0000 >> 2, rs1_x0=0,
                                                          rs2=VMID, rs2_x0=0)),
}

VVMA_CASES = {
    "vvma-all": dict(kind=FENCE_HFENCE_VVMA),
    "vvma-asid": dict(kind=FENCE_HFENCE_VVMA, rs2=ASID, rs2_x0=0),
    "vvma-va": dict(kind=FENCE_HFENCE_VVMA, rs1=VA, rs1_x0=0),
    "vvma-va-asid": dict(kind=FENCE_HFENCE_VVMA, rs1=VA & ~0xFFF, rs1_x0=0, rs2=ASID, rs2_x0=0),
    "hinval-vvma-va": dict(kind=FENCE_HINVAL_VVMA, rs1=VA, rs1_x0=0),
    "sfence-virt": dict(kind=FENCE_SFENCE_VMA, virt=1),
}


def run_stale_case(stale, operands):
    """Return (old accepted before done, old accepted after done, new accepted after done)."""
    memory = nested_memory()
    scoreboard = guest_scoreboard(memory)
    new_pa = stale(memory)
    before = respond(scoreboard, 102, 110, OLD_PA)
    fence(scoreboard, 105, 115, **operands)
    after = respond(scoreboard, 120, 130, OLD_PA)
    current = respond(scoreboard, 120, 130, new_pa)
    return before, after, current


@pytest.mark.parametrize("case", list(GVMA_CASES))
def test_gvma_rejects_a_stale_combined_translation(case):
    stale, operands = GVMA_CASES[case]
    before, after, current = run_stale_case(stale, operands)
    log.info("%s: stale before done %s, stale after done %s, current after done %s", case,
             "accepted" if before else "rejected", "accepted" if after else "rejected",
             "accepted" if current else "rejected")
    assert before and not after and current


@pytest.mark.parametrize("case", list(VVMA_CASES))
def test_vvma_rejects_a_stale_vs_leaf(case):
    before, after, current = run_stale_case(stale_vs_leaf, VVMA_CASES[case])
    log.info("%s: stale before done %s, stale after done %s, current after done %s", case,
             "accepted" if before else "rejected", "accepted" if after else "rejected",
             "accepted" if current else "rejected")
    assert before and not after and current


@pytest.mark.parametrize("case, stale, operands", [
    ("gvma-other-vmid", stale_vs_leaf, dict(kind=FENCE_HFENCE_GVMA, rs2=VMID + 1, rs2_x0=0)),
    ("gvma-gpa-vs-leaf", stale_vs_leaf, dict(kind=FENCE_HFENCE_GVMA, rs1=GPA >> 2, rs1_x0=0)),
    ("gvma-other-gpa", stale_final_gstage_leaf, dict(kind=FENCE_HFENCE_GVMA, rs1=0x1000_0000 >> 2, rs1_x0=0)),
    ("vvma-gstage-leaf", stale_final_gstage_leaf, dict(kind=FENCE_HFENCE_VVMA)),
    ("vvma-other-vmid", stale_vs_leaf, dict(kind=FENCE_HFENCE_VVMA, vmid=VMID + 1)),
    ("vvma-other-asid", stale_vs_leaf, dict(kind=FENCE_HFENCE_VVMA, rs2=ASID + 1, rs2_x0=0)),
    ("sfence-v0", stale_vs_leaf, dict(kind=FENCE_SFENCE_VMA)),
])
def test_fence_that_does_not_cover_keeps_the_stale_translation(case, stale, operands):
    before, after, current = run_stale_case(stale, operands)
    log.info("%s: stale after done %s, current %s", case, "accepted" if after else "rejected",
             "accepted" if current else "rejected")
    assert before and after and current


def test_fence_of_another_hart_without_broadcast():
    before, after, current = run_stale_case(stale_vs_leaf, dict(kind=FENCE_HFENCE_GVMA, hart=1))
    assert before and after and current


# Root changes under one ASID or VMID

def second_vs_root(memory):
    """Copy the VS-stage root table to GPA 0x1000_3000 with VA's upper pointer sent to a new table chain."""
    for ppn in (0x210003, 0x210004, 0x210005):
        memory.add_table_page(ppn)
    memory.write(0x2_1000_3008, pointer(0x10004), 50)
    memory.write(0x2_1000_4008, pointer(0x10005), 50)
    memory.write(0x2_1000_5018, leaf(0x40348), 50)
    return 0x10003, 0x3_0034_8ABC


def second_gstage_root(memory):
    """Build a second G-stage root at PA 0xA000_4000 that maps guest 1 to 2 GiB elsewhere."""
    for ppn in range(0xA0004, 0xA0008):
        memory.add_table_page(ppn)
    memory.write(0xA000_4000, make_pte(0x200000, r=1, w=1, x=1, u=1), 50)
    memory.write(0xA000_4008, make_pte(0x380000, r=1, w=1, x=1, u=1), 50)
    return 0xA0004, 0x3_8034_5ABC


@pytest.mark.parametrize("stage", ["vs", "g"])
def test_old_root_serves_until_the_fence_is_done(stage):
    memory = nested_memory()
    scoreboard = guest_scoreboard(memory)
    if stage == "vs":
        root, new_pa = second_vs_root(memory)
        write_context(scoreboard, 98, CTX_VSATP, SV39 | (ASID << 44) | root)
        covering = dict(kind=FENCE_HFENCE_VVMA)
    else:
        root, new_pa = second_gstage_root(memory)
        write_context(scoreboard, 98, CTX_HGATP, SV39 | (VMID << 44) | root)
        covering = dict(kind=FENCE_HFENCE_GVMA, rs2=VMID, rs2_x0=0)

    # The old root serves a request made after the change, and so does the new one
    assert respond(scoreboard, 110, 120, OLD_PA)
    assert respond(scoreboard, 110, 120, new_pa)

    # A by-address fence leaves the root change alone
    fence(scoreboard, 121, 125, FENCE_HFENCE_VVMA, rs1=VA, rs1_x0=0)
    fence(scoreboard, 126, 128, FENCE_HFENCE_GVMA, rs1=GPA >> 2, rs1_x0=0)
    assert respond(scoreboard, 130, 132, OLD_PA)

    # A covering fence accepted after the change rules the old root out from its done on
    fence(scoreboard, 140, 150, **covering)
    assert respond(scoreboard, 135, 149, OLD_PA)
    assert not respond(scoreboard, 145, 151, OLD_PA)
    assert respond(scoreboard, 145, 151, new_pa)
    log.info("%s-stage root change: old root accepted until done, rejected after", stage)


def test_old_satp_root_and_its_fences():
    memory = Memory()
    for ppn in range(0x80000, 0x80006):
        memory.add_table_page(ppn)
    memory.write(0x8000_0008, pointer(0x80001), BEFORE_TIME)
    memory.write(0x8000_1008, pointer(0x80002), BEFORE_TIME)
    memory.write(0x8000_2018, leaf(0x12345, u=0), BEFORE_TIME)
    memory.write(0x8000_3008, pointer(0x80004), BEFORE_TIME)
    memory.write(0x8000_4008, pointer(0x80005), BEFORE_TIME)
    memory.write(0x8000_5018, leaf(0x12346, u=0), BEFORE_TIME)
    scoreboard = make_scoreboard(memory)
    write_context(scoreboard, 0, CTX_SATP, SV39 | (7 << 44) | 0x80000)
    write_context(scoreboard, 98, CTX_SATP, SV39 | (7 << 44) | 0x80003)
    old, new = 0x1234_5ABC, 0x1234_6ABC
    assert respond(scoreboard, 110, 120, old, virt=0, priv=PRIV_S)
    assert respond(scoreboard, 110, 120, new, virt=0, priv=PRIV_S)

    # Fences of another ASID and of the V=1 translations leave the old root in place
    fence(scoreboard, 121, 125, FENCE_SFENCE_VMA, rs2=8, rs2_x0=0)
    fence(scoreboard, 126, 128, FENCE_HFENCE_GVMA)
    assert respond(scoreboard, 130, 132, old, virt=0, priv=PRIV_S)

    fence(scoreboard, 140, 150, FENCE_SFENCE_VMA, rs2=7, rs2_x0=0)
    assert not respond(scoreboard, 145, 151, old, virt=0, priv=PRIV_S)
    assert respond(scoreboard, 145, 151, new, virt=0, priv=PRIV_S)


def test_old_root_of_another_asid_is_never_used():
    memory = nested_memory()
    scoreboard = guest_scoreboard(memory)
    root, new_pa = second_vs_root(memory)
    write_context(scoreboard, 98, CTX_VSATP, SV39 | ((ASID + 1) << 44) | root)
    assert not respond(scoreboard, 110, 120, OLD_PA)
    assert respond(scoreboard, 110, 120, new_pa)


def test_gvma_rules_out_an_old_vs_root():
    memory = nested_memory()
    scoreboard = guest_scoreboard(memory)
    root, new_pa = second_vs_root(memory)
    write_context(scoreboard, 98, CTX_VSATP, SV39 | (ASID << 44) | root)
    fence(scoreboard, 140, 150, FENCE_HFENCE_GVMA)
    assert respond(scoreboard, 135, 149, OLD_PA)
    assert not respond(scoreboard, 145, 151, OLD_PA)
    assert respond(scoreboard, 145, 151, new_pa)


def test_explain_names_the_fence_that_ended_an_old_root():
    memory = nested_memory()
    scoreboard = guest_scoreboard(memory)
    root, _ = second_vs_root(memory)
    write_context(scoreboard, 98, CTX_VSATP, SV39 | (ASID << 44) | root)
    fence(scoreboard, 140, 150, FENCE_HFENCE_VVMA)
    assert not respond(scoreboard, 145, 151, OLD_PA)
    record = scoreboard.mismatches[-1][0]
    lines = scoreboard.model.explain(0, scoreboard.request_of(record), 145, 151, Outcome.ok(OLD_PA))
    log.info("\n".join(lines))
    assert any("s1 root" in line and "ruled out by fence type 1" in line for line in lines)


# A/D updates made from a PTE version that ended before the update

VS_LEAF = 0x2_1000_2018
TABLE_GSTAGE_LEAF = 0xA000_0000


def update_after_table_protect(land):
    """Open and protect again the guest page of the VS tables around a read of VA, then land its A update.

    The G-stage leaf of the table page is read-only at the request's acceptance and just before
    the update, and writable only from edge 200 to 300. A by-address HFENCE.GVMA of the table
    page is accepted at edge 400 and done at 410. Return the errors of the AtomicCompare check.
    """
    memory = nested_memory()
    memory.write(VS_LEAF, leaf(0x40345, a=0, d=0), BEFORE_TIME)
    memory.write(TABLE_GSTAGE_LEAF, make_pte(0x200000, r=1, x=1, u=1), BEFORE_TIME)
    scoreboard = guest_scoreboard(memory)
    write_context(scoreboard, 0, CTX_MENVCFG, ENVCFG_ADUE)
    write_context(scoreboard, 0, CTX_HENVCFG, ENVCFG_ADUE)
    scoreboard.on_request({"port": 1, "va": VA, "priv": PRIV_U, "acc": 0, "virt": 1, "sum": 0, "mxr": 0,
                           "vsum": 0, "vmxr": 0, "hlv": 0, "hlvx": 0, "accept_edge": 100})

    # Open the table page, then protect it again
    memory.write(TABLE_GSTAGE_LEAF, make_pte(0x200000, r=1, w=1, x=1, u=1), 200)
    fence(scoreboard, 201, 205, FENCE_HFENCE_GVMA, rs1=0x1000_2000 >> 2, rs1_x0=0)
    memory.write(TABLE_GSTAGE_LEAF, make_pte(0x200000, r=1, x=1, u=1), 300)
    fence(scoreboard, 400, 410, FENCE_HFENCE_GVMA, rs1=0x1000_2000 >> 2, rs1_x0=0)

    # Land the A update of the VS-stage leaf
    compare = leaf(0x40345, a=0, d=0)
    swap = leaf(0x40345, a=1, d=0)
    memory.write(VS_LEAF, swap, land)
    atomic = SimpleNamespace(pa=VS_LEAF, compare=compare, swap=swap, landed=True, land_edge=land)
    return scoreboard.check_atomics([atomic])


def test_update_from_a_cached_table_permission_before_its_fence():
    errors = update_after_table_protect(350)
    log.info("update at edge 350 from the writable table page: %s", errors or "accepted")
    assert not errors


def test_update_from_a_table_permission_ended_by_a_done_fence():
    errors = update_after_table_protect(450)
    log.info("update at edge 450 after the fence's done: %s", errors or "accepted")
    assert len(errors) == 1
