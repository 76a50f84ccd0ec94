"""Shared-space acceptance model tests"""

import logging
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.memory import Memory  # noqa: E402
from model.pagetable import MODE_SV39, SIZE_4K, PageAllocator, PageTable, PhysicalSpace  # noqa: E402
from model.refmodel import (  # noqa: E402
    CAUSE_LOAD_PAGE, FENCE_SFENCE_VMA, AcceptanceModel, Context, ContextHistory, FenceHistory, Outcome, Request,
)
from model.spaces import SharedSpaceModel, SpaceHistory  # noqa: E402

log = logging.getLogger("test_spaces")
GLOBAL_VA = 0x4000_1000
PRIVATE_VA = 0x4000_3000


def two_harts():
    """Hart 0 maps GLOBAL_VA as global, hart 1 maps it elsewhere and not PRIVATE_VA."""
    memory = Memory()
    allocator = PageAllocator(0x80000, 0x8FFFF)
    first = PageTable(PhysicalSpace(memory, allocator), MODE_SV39)
    second = PageTable(PhysicalSpace(memory, allocator), MODE_SV39)
    first.map(GLOBAL_VA, 0x9000_2000, SIZE_4K, r=1, g=1)
    first.map(PRIVATE_VA, 0x9000_3000, SIZE_4K, r=1)
    second.map(GLOBAL_VA, 0x9000_1000, SIZE_4K, r=1)
    contexts = {0: ContextHistory(Context(satp=first.atp(2))), 1: ContextHistory(Context(satp=second.atp(1)))}
    return memory, contexts


def test_global_entry_of_another_hart():
    memory, contexts = two_harts()
    fences = FenceHistory()
    spaces = SpaceHistory(2)
    model = SharedSpaceModel(memory, contexts, fences, spaces)
    own = {Outcome.ok(0x9000_1008)}
    shared = {Outcome.ok(0x9000_1008), Outcome.ok(0x9000_2008)}

    # Keep harts apart while their SPACE values differ
    assert AcceptanceModel(memory, contexts, fences).acceptable(1, Request(GLOBAL_VA | 8), 10, 20) == own
    assert model.acceptable(1, Request(GLOBAL_VA | 8), 10, 20) == own
    log.info("separate spaces: hart 1 gets only its own mapping")

    # Share the global entry, and nothing else, once the values are equal
    spaces.write(30, [0, 0])
    assert model.acceptable(1, Request(GLOBAL_VA | 8), 40, 50) == shared
    assert model.check(1, Request(GLOBAL_VA | 8), 40, 50, Outcome.ok(0x9000_2008))[0]
    assert model.acceptable(1, Request(PRIVATE_VA | 8), 40, 50) == {Outcome.failed(CAUSE_LOAD_PAGE)}
    log.info("one space: hart 1 may get hart 0's global entry, never its private one")

    # Let hart 0 refill the entry after a covering fence of hart 1
    fences.accept(1, FENCE_SFENCE_VMA, rs1=GLOBAL_VA, rs1_x0=False, cycle=60)
    fences.done(1, 70)
    assert model.acceptable(1, Request(GLOBAL_VA | 8), 80, 90) == shared

    # Rule the entry out once hart 0 has left that context before the fence
    contexts[0].write(100, 0, 0)
    fences.accept(1, FENCE_SFENCE_VMA, rs1=GLOBAL_VA, rs1_x0=False, cycle=110)
    fences.done(1, 120)
    assert model.acceptable(1, Request(GLOBAL_VA | 8), 130, 140) == own
    log.info("a covering fence after hart 0 left its context removes the shared entry")


def test_space_change_after_the_walk():
    memory, contexts = two_harts()
    fences = FenceHistory()
    spaces = SpaceHistory(2)
    spaces.write(10, [0, 0])
    spaces.write(50, [0, 1])
    model = SharedSpaceModel(memory, contexts, fences, spaces)
    assert model.acceptable(1, Request(GLOBAL_VA | 8), 60, 70) == {Outcome.ok(0x9000_1008)}
    assert model.acceptable(1, Request(GLOBAL_VA | 8), 40, 70) == {Outcome.ok(0x9000_1008), Outcome.ok(0x9000_2008)}
    log.info("a request accepted after the spaces parted gets only its own mapping")
