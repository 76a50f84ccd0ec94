"""Reference model unit tests"""

import logging
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.memory import BEFORE_TIME, Memory, pattern_page, pattern_word  # noqa: E402
from model.pagetable import (  # noqa: E402
    FAULT_A_CLEAR, FAULT_D_CLEAR, FAULT_KINDS, FAULT_PBMT_DISABLED, MODE_SV39, MODE_SV48,
    PBMT_IO, PBMT_NC, SIZE_1G, SIZE_2M, SIZE_4K, SIZE_64K, SIZE_512G, GuestSpace, PageAllocator,
    PageTable, PhysicalSpace, make_envcfg, make_pte,
)
from model.refmodel import (  # noqa: E402
    ACC_EXEC, ACC_WRITE, CAUSE_INST_GUEST, CAUSE_INST_PAGE, CAUSE_LOAD_ACCESS,
    CAUSE_LOAD_GUEST, CAUSE_LOAD_PAGE, CAUSE_STORE_ACCESS, CAUSE_STORE_GUEST, CAUSE_STORE_PAGE,
    CTX_HGATP, CTX_SATP, CTX_VSATP, FENCE_HFENCE_GVMA, FENCE_HFENCE_VVMA, FENCE_SFENCE_VMA, FENCE_SINVAL_VMA,
    FENCE_HINVAL_VVMA, FENCE_W_INVAL, MAYBE, PRIV_M, PRIV_S, PRIV_U, AcceptanceModel, CachedEntry, Context,
    ContextHistory, FenceHistory, Outcome, Request, fence_removes, predict, translate,
)

log = logging.getLogger("test_model")

SV39 = 8 << 60
SV48 = 9 << 60
ADUE = 1 << 61
PBMTE = 1 << 62


def leaf(ppn, **flags):
    return make_pte(ppn, **{"r": 1, **flags})


def pointer(ppn):
    return make_pte(ppn, a=0, d=0)


# Hand-built Sv39 image: root 0x80000, VA 0x4020_3ABC walks 0x80000008, 0x80001008, 0x80002018

@pytest.fixture
def sv39():
    memory = Memory()
    for ppn in (0x80000, 0x80001, 0x80002):
        memory.add_table_page(ppn)
    memory.write(0x8000_0008, pointer(0x80001), BEFORE_TIME)
    memory.write(0x8000_1008, pointer(0x80002), BEFORE_TIME)
    memory.write(0x8000_2018, leaf(0x12345, w=1), BEFORE_TIME)
    return memory, Context(satp=SV39 | (7 << 44) | 0x80000)


def test_sv39_4k_walk(sv39):
    memory, context = sv39
    walk = translate(Request(0x4020_3ABC), context, memory.read)
    log.info("Sv39 4 KiB: %s through %s", walk.outcome, [hex(u.address) for u in walk.uses])
    assert walk.outcome == Outcome.ok(0x1234_5ABC)
    assert [u.address for u in walk.uses] == [0x8000_0008, 0x8000_1008, 0x8000_2018]
    assert walk.updates == []


def test_sv39_unmapped_and_canonical(sv39):
    memory, context = sv39
    assert predict(Request(0x4020_4000), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    assert predict(Request(0x40_0000_0000), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    assert predict(Request(0x40_0000_0000, acc=ACC_WRITE), context, memory) == Outcome.failed(CAUSE_STORE_PAGE)
    upper = 0xFFFF_FFC0_0000_0000
    memory.write(0x8000_0000 + 8 * 256, leaf(0x40000, x=1), BEFORE_TIME)
    assert predict(Request(upper + 0x123, acc=ACC_EXEC), context, memory) == Outcome.ok(0x4000_0123)


def test_bare_and_machine(sv39):
    memory, context = sv39
    assert predict(Request(0x4020_3ABC, priv=PRIV_M), context, memory) == Outcome.ok(0x4020_3ABC)
    assert predict(Request(0x0100_0000_0000_0000, priv=PRIV_M), context, memory) == Outcome.failed(CAUSE_LOAD_ACCESS)
    bare = Context()
    assert predict(Request(0x00FF_0000_1234_5678), bare, memory) == Outcome.ok(0x00FF_0000_1234_5678)
    assert predict(Request(0x8000_0000_0000_0000, acc=ACC_WRITE), bare, memory) == Outcome.failed(CAUSE_STORE_ACCESS)
    assert predict(Request(0x1000, virt=1), bare, memory) == Outcome.ok(0x1000)


def test_superpages_and_alignment(sv39):
    memory, context = sv39
    # 1 GiB at VPN[2] = 2, 2 MiB at VPN[2] = 1, VPN[1] = 2
    memory.write(0x8000_0010, leaf(0x40000 << 0), BEFORE_TIME)
    assert predict(Request(0x8765_4321), context, memory) == Outcome.ok(0x4765_4321)
    memory.write(0x8000_1010, leaf(0x00600), BEFORE_TIME)
    assert predict(Request(0x4041_2345), context, memory) == Outcome.ok(0x0061_2345)
    memory.write(0x8000_1010, leaf(0x00601), BEFORE_TIME)
    assert predict(Request(0x4041_2345), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    memory.write(0x8000_0010, leaf(0x40000 | 0x200), BEFORE_TIME)
    assert predict(Request(0x8765_4321), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)


def test_sv48_512g_page():
    memory = Memory()
    memory.add_table_page(0x90000)
    memory.write(0x9000_0000 + 8 * 3, leaf(0x8000000, w=1), BEFORE_TIME)
    context = Context(satp=SV48 | 0x90000)
    va = (3 << 39) | 0x12_3456_789A
    assert predict(Request(va), context, memory) == Outcome.ok((0x8000000 << 12) | 0x12_3456_789A)
    memory.write(0x9000_0000 + 8 * 3, leaf(0x8000000 | 0x1000), BEFORE_TIME)
    assert predict(Request(va), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    assert predict(Request(1 << 47), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)


def test_napot(sv39):
    memory, context = sv39
    base = 0x4020_0000
    for index in range(16):
        memory.write(0x8000_2000 + 8 * index, make_pte(0x55558, r=1, n=1), BEFORE_TIME)
    assert predict(Request(base + 0x3ABC), context, memory) == Outcome.ok(0x5555_3ABC)
    assert predict(Request(base + 0xF008), context, memory) == Outcome.ok(0x5555_F008)
    memory.write(0x8000_2000, make_pte(0x55554, r=1, n=1), BEFORE_TIME)
    assert predict(Request(base), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    memory.write(0x8000_1010, make_pte(0x00608, r=1, n=1), BEFORE_TIME)
    assert predict(Request(0x4040_0000), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)


@pytest.mark.parametrize("bits,name", [
    (dict(r=0, w=1), "W without R"),
    (dict(r=0, w=1, x=1), "WX without R"),
    (dict(reserved=0x40), "bit 60"),
    (dict(reserved=0x01), "bit 54"),
    (dict(pbmt=3), "PBMT 3"),
    (dict(pbmt=1), "PBMT with PBMTE clear"),
    (dict(v=0), "invalid"),
])
def test_leaf_rules(sv39, bits, name):
    memory, context = sv39
    memory.write(0x8000_2018, make_pte(0x12345, **{"r": 1, **bits}), BEFORE_TIME)
    outcome = predict(Request(0x4020_3ABC), context, memory)
    log.info("leaf %s: %s", name, outcome)
    assert outcome == Outcome.failed(CAUSE_LOAD_PAGE)


@pytest.mark.parametrize("bits", [dict(a=1), dict(d=1), dict(u=1), dict(n=1), dict(pbmt=1), dict(reserved=2)])
def test_nonleaf_rules(sv39, bits):
    memory, context = sv39
    memory.write(0x8000_1008, make_pte(0x80002, **{"a": 0, "d": 0, **bits}), BEFORE_TIME)
    context = Context(satp=context.satp, menvcfg=PBMTE)
    assert predict(Request(0x4020_3ABC), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)


def test_pointer_at_level_zero(sv39):
    memory, context = sv39
    memory.write(0x8000_2018, pointer(0x80003), BEFORE_TIME)
    assert predict(Request(0x4020_3ABC, acc=ACC_EXEC), context, memory) == Outcome.failed(CAUSE_INST_PAGE)


def test_pbmt(sv39):
    memory, context = sv39
    memory.write(0x8000_2018, leaf(0x12345, pbmt=PBMT_IO), BEFORE_TIME)
    assert predict(Request(0x4020_3ABC), context, memory).fault
    enabled = Context(satp=context.satp, menvcfg=PBMTE)
    assert predict(Request(0x4020_3ABC), enabled, memory) == Outcome.ok(0x1234_5ABC, PBMT_IO)


def test_access_and_dirty(sv39):
    memory, context = sv39
    memory.write(0x8000_2018, leaf(0x12345, w=1, a=0, d=0), BEFORE_TIME)
    assert predict(Request(0x4020_3ABC), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    hardware = Context(satp=context.satp, menvcfg=ADUE)
    walk = translate(Request(0x4020_3ABC), hardware, memory.read)
    assert walk.outcome == Outcome.ok(0x1234_5ABC)
    assert walk.updates == [(0x8000_2018, leaf(0x12345, w=1, a=0, d=0), leaf(0x12345, w=1, a=1, d=0))]
    walk = translate(Request(0x4020_3ABC, acc=ACC_WRITE), hardware, memory.read)
    assert walk.updates == [(0x8000_2018, leaf(0x12345, w=1, a=0, d=0), leaf(0x12345, w=1, a=1, d=1))]

    # Permission comes before any update
    memory.write(0x8000_2018, leaf(0x12345, a=0, d=0), BEFORE_TIME)
    walk = translate(Request(0x4020_3ABC, acc=ACC_WRITE), hardware, memory.read)
    assert walk.outcome == Outcome.failed(CAUSE_STORE_PAGE) and walk.updates == []

    memory.write(0x8000_2018, leaf(0x12345, w=1, d=0), BEFORE_TIME)
    assert predict(Request(0x4020_3ABC), context, memory) == Outcome.ok(0x1234_5ABC)
    assert predict(Request(0x4020_3ABC, acc=ACC_WRITE), context, memory) == Outcome.failed(CAUSE_STORE_PAGE)


def test_privilege_rules(sv39):
    memory, context = sv39
    memory.write(0x8000_2018, leaf(0x12345, w=1, x=1, u=1), BEFORE_TIME)
    request = Request(0x4020_3ABC, priv=PRIV_S)
    assert predict(request, context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    assert predict(Request(0x4020_3ABC, priv=PRIV_S, sum=1), context, memory) == Outcome.ok(0x1234_5ABC)
    assert predict(Request(0x4020_3ABC, priv=PRIV_S, sum=1, acc=ACC_EXEC), context, memory) == Outcome.failed(CAUSE_INST_PAGE)
    assert predict(Request(0x4020_3ABC, priv=PRIV_U, acc=ACC_EXEC), context, memory) == Outcome.ok(0x1234_5ABC)
    memory.write(0x8000_2018, leaf(0x12345, r=0, x=1), BEFORE_TIME)
    assert predict(Request(0x4020_3ABC, priv=PRIV_U), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    assert predict(Request(0x4020_3ABC), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    assert predict(Request(0x4020_3ABC, mxr=1), context, memory) == Outcome.ok(0x1234_5ABC)
    assert predict(Request(0x4020_3ABC, acc=ACC_WRITE, mxr=1), context, memory) == Outcome.failed(CAUSE_STORE_PAGE)


def test_access_fault_on_pte_read(sv39):
    memory, context = sv39

    def deny(pa, write):
        return pa == 0x8000_1008

    assert predict(Request(0x4020_3ABC, acc=ACC_EXEC), context, memory, deny=deny) == Outcome(True, cause=1)
    assert predict(Request(0x4020_3ABC, acc=ACC_WRITE), context, memory, deny=deny) == Outcome(True, cause=7)
    hardware = Context(satp=context.satp, menvcfg=ADUE)
    memory.write(0x8000_2018, leaf(0x12345, w=1, d=0), BEFORE_TIME)
    assert predict(Request(0x4020_3ABC, acc=ACC_WRITE), hardware, memory,
                   deny=lambda pa, write: write) == Outcome(True, cause=7)


# Two-stage images, built by hand
# G-stage Sv39x4 root 0xA0000 (16 KiB), one 1 GiB G leaf per GPA gigabyte index.
# VS-stage Sv39 root at GPA 0x1000_0000, tables at GPA 0x1000_1000 and 0x1000_2000.

def nested_image(gpa_gig_flags=None):
    memory = Memory()
    for ppn in range(0xA0000, 0xA0004):
        memory.add_table_page(ppn)
    g_flags = dict(r=1, w=1, x=1, u=1)
    g_flags.update(gpa_gig_flags or {})
    memory.write(0xA000_0000 + 8 * 0, make_pte(0x200000, **g_flags), BEFORE_TIME)
    memory.write(0xA000_0000 + 8 * 1, make_pte(0x300000, **dict(r=1, w=1, x=1, u=1)), BEFORE_TIME)
    for ppn in (0x210000, 0x210001, 0x210002):
        memory.add_table_page(ppn)
    memory.write(0x2_1000_0008, pointer(0x10001), BEFORE_TIME)
    memory.write(0x2_1000_1008, pointer(0x10002), BEFORE_TIME)
    memory.write(0x2_1000_2018, leaf(0x40345, w=1, u=1), BEFORE_TIME)
    context = Context(vsatp=SV39 | (3 << 44) | 0x10000, hgatp=SV39 | (5 << 44) | 0xA0000)
    return memory, context


def test_nested_translation():
    memory, context = nested_image()
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U)
    walk = translate(request, context, memory.read)
    log.info("nested: %s in %d reads", walk.outcome, len(walk.uses))
    assert walk.outcome == Outcome.ok(0x3_0034_5ABC)
    assert len(walk.uses) == 3 * 1 + 3 + 1
    assert walk.gpa == 0x4034_5ABC


def test_gstage_only():
    memory, context = nested_image()
    gonly = Context(hgatp=context.hgatp)
    assert predict(Request(0x4034_5ABC, virt=1), gonly, memory) == Outcome.ok(0x3_0034_5ABC)
    assert predict(Request(1 << 41, virt=1), gonly, memory) == Outcome.failed(CAUSE_LOAD_GUEST, 1 << 41)
    assert predict(Request(0x8000_0000, virt=1, acc=ACC_EXEC), gonly, memory) == Outcome.failed(CAUSE_INST_GUEST, 0x8000_0000)
    assert predict(Request(0x1FF_FFFF_F000, virt=1), gonly, memory) == Outcome.failed(CAUSE_LOAD_GUEST, 0x1FF_FFFF_F000)


def test_gstage_user_bit_and_implicit_fault():
    memory, context = nested_image(dict(u=0))
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U, acc=ACC_WRITE)
    expected = Outcome.failed(CAUSE_STORE_GUEST, 0x1000_0008, implicit=1)
    assert predict(request, context, memory) == expected


def test_implicit_write_fault():
    memory, context = nested_image(dict(w=0))
    memory.write(0x2_1000_2018, leaf(0x40345, w=1, u=1, a=0, d=0), BEFORE_TIME)
    hardware = Context(vsatp=context.vsatp, hgatp=context.hgatp, menvcfg=ADUE, henvcfg=ADUE)
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U)
    assert predict(request, hardware, memory) == Outcome.failed(CAUSE_LOAD_GUEST, 0x1000_2018, 1, 1)
    only_g = Context(vsatp=context.vsatp, hgatp=context.hgatp, menvcfg=ADUE)
    assert predict(request, only_g, memory) == Outcome.failed(CAUSE_LOAD_PAGE)


def test_final_gstage_fault_and_pbmt():
    memory, context = nested_image()
    memory.write(0x2_1000_2018, leaf(0x80345, u=1), BEFORE_TIME)
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U)
    assert predict(request, context, memory) == Outcome.failed(CAUSE_LOAD_GUEST, 0x8034_5ABC)
    memory.write(0x2_1000_2018, leaf(0x40345, u=1, pbmt=PBMT_NC), BEFORE_TIME)
    memory.write(0xA000_0008, make_pte(0x300000, r=1, u=1, pbmt=PBMT_IO), BEFORE_TIME)
    both = Context(vsatp=context.vsatp, hgatp=context.hgatp, menvcfg=PBMTE, henvcfg=PBMTE)
    assert predict(request, both, memory) == Outcome.ok(0x3_0034_5ABC, PBMT_NC)
    memory.write(0x2_1000_2018, leaf(0x40345, u=1), BEFORE_TIME)
    assert predict(request, both, memory) == Outcome.ok(0x3_0034_5ABC, PBMT_IO)
    g_only_enable = Context(vsatp=context.vsatp, hgatp=context.hgatp, menvcfg=PBMTE)
    memory.write(0x2_1000_2018, leaf(0x40345, u=1, pbmt=PBMT_NC), BEFORE_TIME)
    assert predict(request, g_only_enable, memory) == Outcome.failed(CAUSE_LOAD_PAGE)


def test_mxr_per_stage():
    memory, context = nested_image()
    memory.write(0xA000_0008, make_pte(0x300000, x=1, u=1), BEFORE_TIME)
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U, vmxr=1)
    assert predict(request, context, memory) == Outcome.failed(CAUSE_LOAD_GUEST, 0x4034_5ABC)
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U, mxr=1)
    assert predict(request, context, memory) == Outcome.ok(0x3_0034_5ABC)
    hlvx = Request(0x4020_3ABC, virt=1, priv=PRIV_U, hlv=1, hlvx=1)
    assert predict(hlvx, context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    memory.write(0x2_1000_2018, leaf(0x40345, r=0, x=1, u=1), BEFORE_TIME)
    assert predict(hlvx, context, memory) == Outcome.ok(0x3_0034_5ABC)


def test_mxr_not_for_implicit_pte_read():
    # Make the guest gigapage that holds the VS-stage tables execute-only
    memory, context = nested_image(dict(r=0, w=0, x=1))
    expected = Outcome.failed(CAUSE_LOAD_GUEST, 0x1000_0008, implicit=1)
    for mxr, vmxr in ((0, 0), (1, 0), (0, 1), (1, 1)):
        request = Request(0x4020_3ABC, virt=1, priv=PRIV_U, mxr=mxr, vmxr=vmxr)
        walk = translate(request, context, memory.read)
        log.info("implicit read with MXR %d, VMXR %d: %s", mxr, vmxr, walk.outcome)
        assert walk.outcome == expected
        assert [use.address for use in walk.uses] == [0xA000_0000]


def test_outcome_normalization():
    assert Outcome.from_response(0x1234, 1, False, 13, 0x55, 1, 1) == Outcome.ok(0x1234, 1)
    assert Outcome.from_response(0x1234, 1, True, 13, 0x55, 1, 1) == Outcome.failed(13)
    assert Outcome.from_response(0, 0, True, 21, (1 << 52) | 0x55, 1, 1) == Outcome.failed(21, 0x55, 1, 1)
    assert Outcome.from_response(0, 0, True, 21, 0x55, 0, 1) == Outcome.failed(21, 0x55, 0, 0)


# Builder

@pytest.mark.parametrize("mode", [MODE_SV39, MODE_SV48])
def test_builder_single_stage(mode):
    memory = Memory()
    allocator = PageAllocator(0x80000, 0x8FFFF)
    table = PageTable(PhysicalSpace(memory, allocator), mode)
    context = Context(satp=table.atp(9), menvcfg=make_envcfg(pbmte=1))
    pages = [(0x1000_0000, 0x9_0000_1000, SIZE_4K), (0x2001_0000, 0x9_0012_0000, SIZE_64K),
             (0x4000_0000 + (3 << 21), 0x9_0060_0000, SIZE_2M), (0x1_4000_0000, 0x40_0000_0000, SIZE_1G)]
    if mode == MODE_SV48:
        pages.append((0x80_0000_0000, 0x100_0000_0000, SIZE_512G))
    for va, pa, size in pages:
        mapping = table.map(va, pa, size, r=1, w=1, pbmt=PBMT_NC)
        for offset in (0, 0x1238, (1 << 12) * 3 + 8):
            address = va + offset % (1 << {0: 12, 1: 16, 2: 21, 3: 30, 4: 39}[size])
            outcome = predict(Request(address), context, memory)
            assert outcome == Outcome.ok(mapping.translate(address), PBMT_NC), hex(address)
    log.info("builder mode %d: %d mappings, %d table pages", mode, len(table.mappings), len(memory.table_pages()))


@pytest.mark.parametrize("kind", FAULT_KINDS)
def test_builder_fault_kinds(kind):
    memory = Memory()
    allocator = PageAllocator(0x80000, 0x8FFFF)
    table = PageTable(PhysicalSpace(memory, allocator), MODE_SV48)
    mapping = table.map_faulty(0x1234_5000, 0x9_0000_0000, kind, SIZE_4K, r=1, w=1)
    address = mapping.va + 0x18
    plain = Context(satp=table.atp(1))
    enabled = Context(satp=table.atp(1), menvcfg=make_envcfg(adue=1, pbmte=1))
    load = predict(Request(address), plain, memory)
    store = predict(Request(address, acc=ACC_WRITE), plain, memory)
    log.info("fault kind %s: load %s, store %s", kind, load, store)
    if kind == FAULT_D_CLEAR:
        assert not load.fault and store == Outcome.failed(CAUSE_STORE_PAGE)
    else:
        assert load == Outcome.failed(CAUSE_LOAD_PAGE)
    if kind in (FAULT_A_CLEAR, FAULT_D_CLEAR, FAULT_PBMT_DISABLED):
        assert not predict(Request(address, acc=ACC_WRITE), enabled, memory).fault
    else:
        assert predict(Request(address), enabled, memory).fault


def test_builder_nested():
    memory = Memory()
    host = PageAllocator(0x80000, 0x8FFFF)
    guest = PageAllocator(0x100, 0xFFF)
    gstage = PageTable(PhysicalSpace(memory, host), MODE_SV48, gstage=True)
    vs = PageTable(GuestSpace(memory, gstage, guest, host), MODE_SV39)
    vs.map(0x7000_0000, 0x4000_0000, SIZE_2M, r=1, w=1, u=1)
    gstage.map(0x4000_0000, 0x1_4000_0000, SIZE_1G, r=1, w=1, u=1)
    context = Context(vsatp=vs.atp(3), hgatp=gstage.atp(7))
    assert gstage.root_ppn % 4 == 0
    request = Request(0x7001_2345, virt=1, priv=PRIV_U)
    assert predict(request, context, memory) == Outcome.ok(0x1_4001_2345)
    with pytest.raises(ValueError):
        gstage.map(0x2000_0000, 0x1_0000_0000, SIZE_1G, r=1, u=1)


# Memory

def test_memory_versions_and_pattern():
    memory = Memory()
    assert memory.read(0x1234_5678) == pattern_word(0x1234_5678)
    assert pattern_page(memory.read(0x1234_5678)) == 0x12345
    memory.add_table_page(0x80000)
    memory.write(0x8000_0010, 5, 10)
    memory.write(0x8000_0010, 6, 20)
    assert [memory.read(0x8000_0010, cycle) for cycle in (0, 10, 19, 20, None)] == [0, 5, 5, 6, 6]
    assert [v.value for v in memory.versions_between(0x8000_0010, 12, 15)] == [5]
    assert [v.value for v in memory.versions_between(0x8000_0010, 0, 25)] == [0, 5, 6]
    assert memory.compare_swap(0x8000_0010, 5, 7, 30) == 6
    assert memory.compare_swap(0x8000_0010, 6, 7, 30) == 6
    assert memory.read(0x8000_0010) == 7


# Fences and acceptance

def test_fence_removes_forms():
    page = CachedEntry(virt=0, va=0x4020_3000, size=SIZE_4K, asid=7)
    glob = CachedEntry(virt=0, va=0x4020_3000, size=SIZE_4K, asid=7, g=True)
    guest = CachedEntry(virt=1, va=0x4020_3000, size=SIZE_4K, asid=7, vmid=5, vs_size=SIZE_2M)
    history = FenceHistory()
    full = history.accept(0, FENCE_SFENCE_VMA)
    by_asid = history.accept(0, FENCE_SFENCE_VMA, rs2=7, rs2_x0=False)
    by_other_asid = history.accept(0, FENCE_SINVAL_VMA, rs2=8, rs2_x0=False)
    by_addr = history.accept(0, FENCE_SFENCE_VMA, rs1=0x4020_3FF8, rs1_x0=False)
    by_other_addr = history.accept(0, FENCE_SFENCE_VMA, rs1=0x4020_4000, rs1_x0=False)
    vvma = history.accept(0, FENCE_HFENCE_VVMA, rs1=0x4021_0000, rs1_x0=False, vmid=5)
    vvma_other = history.accept(0, FENCE_HFENCE_VVMA, vmid=6)
    virt_sfence = history.accept(0, FENCE_SFENCE_VMA, virt=1, vmid=5)
    gvma = history.accept(0, FENCE_HFENCE_GVMA, rs1=0x1000, rs1_x0=False, rs2=5, rs2_x0=False)
    gvma_all = history.accept(1, FENCE_HFENCE_GVMA, rs1=0x1000, rs1_x0=False, bcast=True)
    nop = history.accept(0, FENCE_W_INVAL)
    assert fence_removes(full, page) and fence_removes(full, glob) and not fence_removes(full, guest)
    assert fence_removes(by_asid, page) and not fence_removes(by_asid, glob)
    assert not fence_removes(by_other_asid, page)
    assert fence_removes(by_addr, page) and fence_removes(by_addr, glob)
    assert not fence_removes(by_other_addr, page)
    assert fence_removes(vvma, guest) and not fence_removes(vvma, page)
    assert not fence_removes(vvma_other, guest)
    assert fence_removes(virt_sfence, guest) and not fence_removes(virt_sfence, page)
    assert fence_removes(gvma, guest) and fence_removes(gvma_all, guest)
    assert not fence_removes(nop, page)
    assert not fence_removes(full, page, l1_hart=1) and fence_removes(full, page, l1_hart=0)
    assert fence_removes(gvma_all, guest, l1_hart=3)


def remap_scenario():
    memory = Memory()
    allocator = PageAllocator(0x80000, 0x8FFFF)
    table = PageTable(PhysicalSpace(memory, allocator), MODE_SV39)
    mapping = table.map(0x4000_1000, 0x9000_5000, SIZE_4K, r=1, w=1)
    table.map(0x4000_2000, 0x9000_6000, SIZE_4K, r=1, w=1, g=1)
    context = Context(satp=table.atp(5))
    contexts = {0: ContextHistory(context), 1: ContextHistory(context)}
    return memory, table, mapping, contexts


def test_acceptance_window():
    memory, table, mapping, contexts = remap_scenario()
    fences = FenceHistory()
    table.remap(mapping, 100, pa=0x9000_7000)
    fences.accept(0, FENCE_SFENCE_VMA, rs1=0x4000_1000, rs1_x0=False, cycle=105)
    fences.done(0, 120)
    model = AcceptanceModel(memory, contexts, fences)
    old, new = Outcome.ok(0x9000_5008), Outcome.ok(0x9000_7008)
    request = Request(0x4000_1008)
    assert model.acceptable(0, request, 80, 90) == {old}
    assert model.acceptable(0, request, 100, 119) == {old, new}
    assert model.acceptable(0, request, 110, 121) == {new}
    assert model.acceptable(1, request, 110, 121) == {old, new}
    ok, _ = model.check(0, request, 110, 130, old)
    assert not ok


def test_acceptance_store_during_fence_is_not_covered():
    memory, table, mapping, contexts = remap_scenario()
    fences = FenceHistory()
    fences.accept(0, FENCE_SFENCE_VMA, cycle=100)
    table.remap(mapping, 103, pa=0x9000_7000)
    fences.done(0, 110)
    model = AcceptanceModel(memory, contexts, fences)
    assert model.acceptable(0, Request(0x4000_1008), 115, 120) == {Outcome.ok(0x9000_5008), Outcome.ok(0x9000_7008)}


def test_acceptance_asid_and_global():
    memory, table, mapping, contexts = remap_scenario()
    global_mapping = table.mappings[1]
    fences = FenceHistory()
    table.remap(mapping, 100, pa=0x9000_7000)
    table.remap(global_mapping, 100, pa=0x9000_8000)
    fences.accept(0, FENCE_SFENCE_VMA, rs2=5, rs2_x0=False, cycle=105)
    fences.done(0, 120)
    model = AcceptanceModel(memory, contexts, fences)
    assert model.acceptable(0, Request(0x4000_1008), 125, 130) == {Outcome.ok(0x9000_7008)}
    assert model.acceptable(0, Request(0x4000_2008), 125, 130) == {Outcome.ok(0x9000_6008), Outcome.ok(0x9000_8008)}


def test_acceptance_nonleaf_needs_full_fence():
    memory, table, mapping, contexts = remap_scenario()
    fences = FenceHistory()
    pointer_address = table.pte_address(0x4000_1000, 1)
    table.write_pte(0x4000_1000, 1, 0, cycle=100)
    fences.accept(0, FENCE_SFENCE_VMA, rs1=0x4000_1000, rs1_x0=False, cycle=105)
    fences.done(0, 120)
    model = AcceptanceModel(memory, contexts, fences)
    assert memory.read(pointer_address) == 0
    assert model.acceptable(0, Request(0x4000_1008), 125, 130) == {Outcome.ok(0x9000_5008), Outcome.failed(CAUSE_LOAD_PAGE)}
    fences.accept(0, FENCE_SFENCE_VMA, cycle=140)
    fences.done(0, 150)
    assert model.acceptable(0, Request(0x4000_1008), 155, 160) == {Outcome.failed(CAUSE_LOAD_PAGE)}


def test_acceptance_retry_context():
    memory, table, mapping, contexts = remap_scenario()
    other = PageTable(PhysicalSpace(memory, PageAllocator(0x81000, 0x81FFF)), MODE_SV39)
    other.map(0x4000_1000, 0x9100_0000, SIZE_4K, r=1)
    contexts[0].write(200, CTX_SATP, other.atp(6))
    model = AcceptanceModel(memory, contexts, FenceHistory())
    request = Request(0x4000_1008)
    assert model.acceptable(0, request, 190, 201) == {Outcome.ok(0x9000_5008)}
    assert model.acceptable(0, request, 190, 210) == {Outcome.ok(0x9000_5008), Outcome.ok(0x9100_0008)}
    assert model.acceptable(0, request, 202, 210) == {Outcome.ok(0x9100_0008)}


def test_acceptance_gstage_fences():
    memory, context = nested_image()
    contexts = {0: ContextHistory(context)}
    fences = FenceHistory()
    memory.write(0xA000_0008, make_pte(0x340000, r=1, w=1, u=1), 100)
    memory.write(0x2_1000_2018, leaf(0x40346, w=1, u=1), 100)
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U)
    model = AcceptanceModel(memory, contexts, fences)
    assert len(model.acceptable(0, request, 120, 130)) == 4
    fences.accept(0, FENCE_HFENCE_GVMA, rs1=0x4034_5000 >> 2, rs1_x0=False, rs2=5, rs2_x0=False, cycle=105)
    fences.done(0, 115)
    assert model.acceptable(0, request, 120, 130) == {Outcome.ok(0x3_4034_5ABC), Outcome.ok(0x3_4034_6ABC)}
    fences.accept(0, FENCE_HFENCE_VVMA, vmid=5, cycle=140)
    fences.done(0, 150)
    assert model.acceptable(0, request, 160, 170) == {Outcome.ok(0x3_4034_6ABC)}


def test_acceptance_pbmte_change():
    memory, table, mapping, contexts = remap_scenario()
    table.remap(mapping, BEFORE_TIME, pbmt=PBMT_NC)
    contexts[0] = ContextHistory(Context(satp=table.atp(5), menvcfg=PBMTE))
    contexts[0].write(100, 3, 0)
    fences = FenceHistory()
    model = AcceptanceModel(memory, contexts, fences)
    request = Request(0x4000_1008)
    assert model.acceptable(0, request, 110, 120) == {Outcome.ok(0x9000_5008, PBMT_NC), Outcome.failed(CAUSE_LOAD_PAGE)}
    fences.accept(0, FENCE_SFENCE_VMA, cycle=130)
    fences.done(0, 140)
    assert model.acceptable(0, request, 150, 160) == {Outcome.failed(CAUSE_LOAD_PAGE)}


def test_acceptance_maybe_denied():
    memory, table, mapping, contexts = remap_scenario()
    model = AcceptanceModel(memory, contexts, FenceHistory(), deny=lambda pa, write: MAYBE)
    assert model.acceptable(0, Request(0x4000_1008), 10, 20) == {Outcome.ok(0x9000_5008), Outcome.failed(CAUSE_LOAD_ACCESS)}


def test_legal_ad_update():
    from model.refmodel import legal_ad_update
    base = leaf(0x12345, w=1, a=0, d=0)
    assert legal_ad_update(base, base | (1 << 6))
    assert legal_ad_update(base, base | (1 << 6) | (1 << 7))
    assert not legal_ad_update(base, base | (1 << 7))
    assert not legal_ad_update(leaf(0x12345, a=0, d=0), leaf(0x12345, a=1, d=1))
    assert not legal_ad_update(pointer(0x80001), pointer(0x80001) | (1 << 6))
    assert not legal_ad_update(base, base)


# Random fences against a simple TLB that follows the fence rules

FENCE_FORMS = [dict(), dict(rs2_x0=False), dict(rs1_x0=False), dict(rs1_x0=False, rs2_x0=False)]


def run_simple_tlb(seed, obey_fences=True, steps=1500):
    """Simulate two harts with private TLBs over random remaps, fences and requests.

    Return (responses checked, responses rejected by the acceptance model).
    """
    import random
    rng = random.Random(seed)
    memory = Memory()
    table = PageTable(PhysicalSpace(memory, PageAllocator(0x80000, 0x8FFFF)), MODE_SV39)
    mappings = [table.map(0x4000_0000 + 0x1000 * index, 0x9000_0000 + 0x1000 * index, SIZE_4K, r=1, g=index == 0)
                for index in range(6)]
    mappings.append(table.map(0x4060_0000, 0xA000_0000, SIZE_2M, r=1))
    context = Context(satp=table.atp(5))
    contexts = {hart: ContextHistory(context) for hart in range(2)}
    fences = FenceHistory()
    model = AcceptanceModel(memory, contexts, fences)
    caches = {0: {}, 1: {}}
    pending_invalidations = []
    checked = rejected = 0

    for cycle in range(0, steps * 4, 4):
        # Apply invalidations whose time has come
        for item in [item for item in pending_invalidations if item[0] <= cycle]:
            _, fence, holders = item
            for hart in holders:
                for key, entry in list(caches[hart].items()):
                    if fence_removes(fence, entry[1], l1_hart=hart):
                        del caches[hart][key]
            pending_invalidations.remove(item)
        for fence in fences.open_fences():
            if fence.accept_cycle + 12 <= cycle and not any(item[1] is fence for item in pending_invalidations):
                fences.done(fence.hart, cycle)

        choice = rng.random()
        if choice < 0.15:
            mapping = rng.choice(mappings)
            table.remap(mapping, cycle, pa=mapping.pa ^ (rng.randrange(1, 8) << (12 if mapping.size == SIZE_4K else 21)))
        elif choice < 0.3 and len(fences.open_fences()) < 2:
            hart = rng.randrange(2)
            form = dict(rng.choice(FENCE_FORMS))
            target = rng.choice(mappings)
            fence = fences.accept(hart, rng.choice([FENCE_SFENCE_VMA, FENCE_SINVAL_VMA]),
                                  rs1=target.va + rng.randrange(4096) if "rs1_x0" in form else 0,
                                  rs2=rng.choice([5, 6]) if "rs2_x0" in form else 0,
                                  bcast=rng.random() < 0.5, cycle=cycle, **form)
            holders = [0, 1] if fence.bcast else [hart]
            if obey_fences or not fence.use_addr:
                pending_invalidations.append((cycle + rng.randrange(1, 10), fence, holders))
        else:
            hart = rng.randrange(2)
            mapping = rng.choice(mappings)
            va = mapping.va + 8 * rng.randrange(512)
            key = va >> 12 if mapping.size == SIZE_4K else va >> 21
            request = Request(va)
            accept = cycle
            span = 4096 if mapping.size == SIZE_4K else 1 << 21
            if key in caches[hart]:
                cached, _ = caches[hart][key]
                outcome = Outcome.ok((cached.pa & ~(span - 1)) | (va & (span - 1)), cached.pbmt)
                response = accept + 2
            else:
                # Walk at once, because the loop has not yet made the stores of later cycles
                response = accept + 2
                walk = translate(request, context, lambda pa: memory.read(pa, accept))
                outcome = walk.outcome
                if not outcome.fault:
                    entry = CachedEntry(virt=0, va=va, size=walk.size, asid=5, g=walk.global_mapping)
                    caches[hart][key] = (outcome, entry)
            ok, allowed = model.check(hart, request, accept, response, outcome)
            checked += 1
            rejected += int(not ok)
    return checked, rejected


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_random_fence_rules_accept_a_correct_tlb(seed):
    checked, rejected = run_simple_tlb(seed)
    log.info("seed %d: %d responses of a correct TLB, %d rejected", seed, checked, rejected)
    assert checked > 500 and rejected == 0


def test_random_fence_rules_catch_a_tlb_that_skips_fences():
    checked, rejected = run_simple_tlb(4, obey_fences=False)
    log.info("TLB that skips by-address fences: %d responses, %d rejected", checked, rejected)
    assert rejected > 0


def test_reset_empties_every_cache():
    memory, table, mapping, contexts = remap_scenario()
    fences = FenceHistory()
    fences.accept(1, FENCE_SFENCE_VMA, cycle=50)
    table.remap(mapping, 100, pa=0x9000_7000)
    fences.reset(110)
    contexts[0].set(110, contexts[0].at(0))
    model = AcceptanceModel(memory, contexts, fences)
    assert fences.open_fences() == []
    assert model.acceptable(1, Request(0x4000_1008), 100, 105) == {Outcome.ok(0x9000_5008), Outcome.ok(0x9000_7008)}
    assert model.acceptable(1, Request(0x4000_1008), 120, 125) == {Outcome.ok(0x9000_7008)}


def test_global_mapping_from_another_asid():
    memory = Memory()
    allocator = PageAllocator(0x80000, 0x8FFFF)
    first = PageTable(PhysicalSpace(memory, allocator), MODE_SV39)
    second = PageTable(PhysicalSpace(memory, allocator), MODE_SV39)
    first.map(0x4000_1000, 0x9000_1000, SIZE_4K, r=1)
    second.map(0x4000_1000, 0x9000_2000, SIZE_4K, r=1, g=1)
    second.map(0x4000_3000, 0x9000_3000, SIZE_4K, r=1)
    contexts = {0: ContextHistory(Context(satp=second.atp(2)))}
    contexts[0].write(100, CTX_SATP, first.atp(1))
    fences = FenceHistory()
    model = AcceptanceModel(memory, contexts, fences)
    assert model.acceptable(0, Request(0x4000_1008), 110, 120) == {Outcome.ok(0x9000_1008), Outcome.ok(0x9000_2008)}
    assert model.acceptable(0, Request(0x4000_3008), 110, 120) == {Outcome.failed(CAUSE_LOAD_PAGE)}
    fences.accept(0, FENCE_SFENCE_VMA, rs2=2, rs2_x0=False, cycle=130)
    fences.done(0, 140)
    assert model.acceptable(0, Request(0x4000_1008), 150, 160) == {Outcome.ok(0x9000_1008), Outcome.ok(0x9000_2008)}
    fences.accept(0, FENCE_SFENCE_VMA, cycle=170)
    fences.done(0, 180)
    assert model.acceptable(0, Request(0x4000_1008), 190, 200) == {Outcome.ok(0x9000_1008)}


def test_guest_global_mapping_under_an_older_gstage_root():
    memory, context = nested_image()
    memory.write(0x2_1000_2018, leaf(0x40345, w=1, u=1, g=1), BEFORE_TIME)

    # Give ASID 4 an empty VS-stage root and VMID 5 a second G-stage root
    for ppn in (0x210003, 0xA0004, 0xA0005, 0xA0006, 0xA0007):
        memory.add_table_page(ppn)
    memory.write(0xA000_4000, make_pte(0x200000, r=1, w=1, x=1, u=1), BEFORE_TIME)
    memory.write(0xA000_4008, make_pte(0x380000, r=1, w=1, x=1, u=1), BEFORE_TIME)
    contexts = {0: ContextHistory(context)}
    contexts[0].write(98, CTX_VSATP, SV39 | (4 << 44) | 0x10003)
    contexts[0].write(98, CTX_HGATP, SV39 | (5 << 44) | 0xA0004)
    fences = FenceHistory()
    model = AcceptanceModel(memory, contexts, fences)
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U)
    fault, shared = Outcome.failed(CAUSE_LOAD_PAGE), Outcome.ok(0x3_0034_5ABC)
    assert model.acceptable(0, request, 110, 120) == {fault, shared}
    fences.accept(0, FENCE_HFENCE_VVMA, rs2=4, rs2_x0=False, vmid=5, cycle=121)
    fences.done(0, 125)
    assert model.acceptable(0, request, 130, 135) == {fault, shared}
    fences.accept(0, FENCE_HFENCE_GVMA, rs2=5, rs2_x0=False, cycle=140)
    fences.done(0, 150)
    assert model.acceptable(0, request, 155, 160) == {fault}


def test_widened_gstage_root_index():
    memory = Memory()
    for ppn in range(0xA0000, 0xA0004):
        memory.add_table_page(ppn)
    # GPA 0x1_C000_1234 has GPA[40:30] = 7 for Sv39x4; GPA 0x3_0000_0000_1234 has GPA[49:39] = 0x600 for Sv48x4
    memory.write(0xA000_0000 + 8 * 7, make_pte(0x40000, r=1, u=1), BEFORE_TIME)
    sv39x4 = Context(hgatp=SV39 | 0xA0000)
    assert predict(Request(0x1_C000_1238, virt=1), sv39x4, memory) == Outcome.ok(0x4000_1238)
    memory.write(0xA000_0000 + 8 * 0x600, make_pte(0x8000000, r=1, u=1), BEFORE_TIME)
    sv48x4 = Context(hgatp=SV48 | 0xA0000 | 3)
    assert predict(Request(0x3_0000_0000_1238, virt=1), sv48x4, memory) == Outcome.ok((0x8000000 << 12) | 0x1238)
    assert predict(Request(0x4_0000_0000_1238, virt=1), sv48x4, memory) == Outcome.failed(CAUSE_LOAD_GUEST, 0x4_0000_0000_1238)


def test_hlv_with_user_spvp():
    memory, context = nested_image()
    hlv_user = Request(0x4020_3ABC, virt=1, priv=PRIV_U, hlv=1)
    hlv_super = Request(0x4020_3ABC, virt=1, priv=PRIV_S, hlv=1)
    hsv_super = Request(0x4020_3ABC, virt=1, priv=PRIV_S, hlv=1, acc=ACC_WRITE, vsum=1)
    assert predict(hlv_user, context, memory) == Outcome.ok(0x3_0034_5ABC)
    assert predict(hlv_super, context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)
    assert predict(hsv_super, context, memory) == Outcome.ok(0x3_0034_5ABC)
    assert predict(Request(0x4020_3ABC, virt=1, priv=PRIV_S, sum=1), context, memory) == Outcome.failed(CAUSE_LOAD_PAGE)


def test_gstage_napot_and_vs_superpage_split():
    memory, context = nested_image()
    # VS 2 MiB leaf at VPN[2] = 1, VPN[1] = 2 onto GPA 0x4060_0000, G-stage 64 KiB NAPOT pieces under it
    memory.write(0x2_1000_1010, leaf(0x40600, u=1), BEFORE_TIME)
    memory.add_table_page(0x220000)
    memory.add_table_page(0x220001)
    memory.write(0xA000_0008, pointer(0x220000), BEFORE_TIME)
    memory.write(0x2_2000_0000 + 8 * 3, pointer(0x220001), BEFORE_TIME)
    for index in range(16):
        memory.write(0x2_2000_1000 + 8 * (0x10 + index), make_pte(0x77718, r=1, u=1, n=1), BEFORE_TIME)
    walk = translate(Request(0x4041_5678, virt=1, priv=PRIV_U), context, memory.read)
    assert walk.outcome == Outcome.ok(0x7771_5678)
    assert walk.vs_size == SIZE_2M and walk.size == SIZE_64K


def test_fence_in_napot_range_covers_the_whole_page():
    memory, table, mapping, contexts = remap_scenario()
    napot = table.map(0x4010_0000, 0x9100_0000, SIZE_64K, r=1)
    fences = FenceHistory()
    table.remap(napot, 100, pa=0x9200_0000)
    fences.accept(0, FENCE_SFENCE_VMA, rs1=0x4010_F000, rs1_x0=False, cycle=105)
    fences.done(0, 120)
    model = AcceptanceModel(memory, contexts, fences)
    assert model.acceptable(0, Request(0x4010_1008), 125, 130) == {Outcome.ok(0x9200_1008)}


def run_simple_guest_tlb(seed, obey_gvma=True, steps=1200):
    """Simulate two harts with combined two-stage TLBs over random VS and G-stage remaps and fences."""
    import random
    rng = random.Random(seed)
    memory = Memory()
    host = PageAllocator(0x80000, 0x8FFFF)
    gstage = PageTable(PhysicalSpace(memory, host), MODE_SV39, gstage=True)
    vs = PageTable(GuestSpace(memory, gstage, PageAllocator(0x100, 0xFFF), host), MODE_SV39)
    g_maps = [gstage.map(0x4000_0000 + 0x1000 * index, 0x9_0000_0000 + 0x1000 * index, SIZE_4K, r=1, u=1)
              for index in range(8)]
    vs_maps = [vs.map(0x7000_0000 + 0x1000 * index, 0x4000_0000 + 0x1000 * index, SIZE_4K, r=1, g=index == 0)
               for index in range(8)]
    vs_maps.append(vs.map(0x7020_0000, 0x4000_0000, SIZE_2M, r=1))
    context = Context(vsatp=vs.atp(3), hgatp=gstage.atp(9))
    contexts = {hart: ContextHistory(context) for hart in range(2)}
    fences = FenceHistory()
    model = AcceptanceModel(memory, contexts, fences)
    caches = {0: {}, 1: {}}
    pending = []
    checked = rejected = 0

    for cycle in range(0, steps * 4, 4):
        # Apply due invalidations and complete fences
        for item in [item for item in pending if item[0] <= cycle]:
            _, fence, holders = item
            for hart in holders:
                for key, entry in list(caches[hart].items()):
                    if fence_removes(fence, entry[1], l1_hart=hart):
                        del caches[hart][key]
            pending.remove(item)
        for fence in fences.open_fences():
            if fence.accept_cycle + 12 <= cycle and not any(item[1] is fence for item in pending):
                fences.done(fence.hart, cycle)

        choice = rng.random()
        if choice < 0.08:
            mapping = rng.choice(g_maps)
            gstage.remap(mapping, cycle, pa=0x9_0000_0000 + 0x1000 * rng.randrange(64))
        elif choice < 0.16:
            mapping = rng.choice(vs_maps[:8])
            vs.remap(mapping, cycle, pa=0x4000_0000 + 0x1000 * rng.randrange(8))
        elif choice < 0.3 and len(fences.open_fences()) < 2:
            hart = rng.randrange(2)
            if rng.random() < 0.5:
                form = dict(rng.choice(FENCE_FORMS))
                target = rng.choice(vs_maps)
                fence = fences.accept(hart, FENCE_HFENCE_VVMA, rs1=target.va + rng.randrange(4096) if "rs1_x0" in form else 0,
                                      rs2=3, vmid=9, bcast=rng.random() < 0.5, cycle=cycle, **form)
            else:
                target = rng.choice(g_maps)
                fence = fences.accept(hart, FENCE_HFENCE_GVMA, rs1=target.va >> 2, rs1_x0=rng.random() < 0.3,
                                      rs2=9, rs2_x0=rng.random() < 0.5, bcast=rng.random() < 0.5, cycle=cycle)
            holders = [0, 1] if fence.bcast else [hart]
            if obey_gvma or not fence.gstage:
                pending.append((cycle + rng.randrange(1, 10), fence, holders))
        else:
            hart = rng.randrange(2)
            mapping = rng.choice(vs_maps)
            va = mapping.va + 8 * rng.randrange(512)
            request = Request(va, virt=1)
            key = va >> 12
            if key in caches[hart]:
                outcome = caches[hart][key][0]
                outcome = Outcome.ok((outcome.pa & ~0xFFF) | (va & 0xFFF), outcome.pbmt)
            else:
                walk = translate(request, context, lambda pa: memory.read(pa, cycle))
                outcome = walk.outcome
                if not outcome.fault:
                    entry = CachedEntry(virt=1, va=va, size=walk.size, asid=3, vmid=9, g=walk.global_mapping,
                                        vs_size=walk.vs_size)
                    caches[hart][key] = (outcome, entry)
            ok, _ = model.check(hart, request, cycle, cycle + 2, outcome)
            checked += 1
            rejected += int(not ok)
    return checked, rejected


@pytest.mark.parametrize("seed", [1, 2])
def test_random_guest_fences_accept_a_correct_tlb(seed):
    checked, rejected = run_simple_guest_tlb(seed)
    log.info("seed %d: %d guest responses of a correct TLB, %d rejected", seed, checked, rejected)
    assert checked > 400 and rejected == 0


def test_random_guest_fences_catch_a_tlb_that_skips_gvma():
    checked, rejected = run_simple_guest_tlb(3, obey_gvma=False)
    log.info("TLB that skips HFENCE.GVMA: %d guest responses, %d rejected", checked, rejected)
    assert rejected > 0


def test_scenario_install_replaces_an_earlier_image():
    from model.scenario import random_single_stage_scenario, single_stage_scenario
    target = Memory()
    first = single_stage_scenario(MODE_SV39)
    second = random_single_stage_scenario(MODE_SV48, seed=2, count=40)
    first.install(target)
    assert [predict(r, first.context, target, deny=first.deny) for r in first.accesses] == first.expected
    second.install(target, cycle=1000)
    assert [predict(r, second.context, target, deny=second.deny) for r in second.accesses] == second.expected
    assert [predict(r, first.context, target, cycle=999, deny=first.deny) for r in first.accesses] == first.expected


def test_explain_names_the_fence():
    memory, table, mapping, contexts = remap_scenario()
    fences = FenceHistory()
    table.remap(mapping, 100, pa=0x9000_7000)
    fences.accept(0, FENCE_SFENCE_VMA, rs1=0x4000_1000, rs1_x0=False, cycle=105)
    fences.done(0, 120)
    model = AcceptanceModel(memory, contexts, fences)
    lines = model.explain(0, Request(0x4000_1008), 125, 130, Outcome.ok(0x9000_5008))
    log.info("\n".join(lines))
    assert any("ruled out by fence type 0 of hart 0 accepted 105 done 120" in line for line in lines)
    assert model.explain(0, Request(0x4000_1008), 125, 130, Outcome.ok(0x1234_5008)) == [
        "no walk over any version of any context gives this outcome"]


def test_gvma_by_address_covers_implicit_table_reads():
    memory, context = nested_image()
    contexts = {0: ContextHistory(context)}
    fences = FenceHistory()
    memory.write(0xA000_0000, 0, 100)
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U)
    model = AcceptanceModel(memory, contexts, fences)
    implicit_fault = Outcome.failed(CAUSE_LOAD_GUEST, 0x1000_0008, implicit=1)

    # Each level's table read translates again, so the walk can meet the store between two levels
    later_faults = {Outcome.failed(CAUSE_LOAD_GUEST, gpa, implicit=1) for gpa in (0x1000_1008, 0x1000_2018)}
    assert model.acceptable(0, request, 110, 120) == {Outcome.ok(0x3_0034_5ABC), implicit_fault} | later_faults
    fences.accept(0, FENCE_HFENCE_GVMA, rs1=0x3FFF_F000 >> 2, rs1_x0=False, rs2=5, rs2_x0=False, cycle=125)
    fences.done(0, 130)
    assert model.acceptable(0, request, 135, 140) == {implicit_fault}


def test_vvma_asid_filter_and_other_vmid():
    memory, context = nested_image()
    contexts = {0: ContextHistory(context)}
    fences = FenceHistory()
    memory.write(0x2_1000_2018, leaf(0x40346, w=1, u=1), 100)
    request = Request(0x4020_3ABC, virt=1, priv=PRIV_U)
    both = {Outcome.ok(0x3_0034_5ABC), Outcome.ok(0x3_0034_6ABC)}
    model = AcceptanceModel(memory, contexts, fences)
    fences.accept(0, FENCE_HINVAL_VVMA, rs2=4, rs2_x0=False, vmid=5, cycle=110)
    fences.done(0, 115)
    fences.accept(0, FENCE_HFENCE_VVMA, vmid=6, cycle=120)
    fences.done(0, 125)
    fences.accept(0, FENCE_SFENCE_VMA, cycle=130)
    fences.done(0, 135)
    assert model.acceptable(0, request, 140, 150) == both
    fences.accept(0, FENCE_SFENCE_VMA, virt=1, vmid=5, rs1=0x4020_3000, rs1_x0=False, rs2=3, rs2_x0=False, cycle=160)
    fences.done(0, 165)
    assert model.acceptable(0, request, 170, 180) == {Outcome.ok(0x3_0034_6ABC)}


def test_vs_fences_spare_gstage_only_entries():
    gonly = CachedEntry(virt=1, va=0x4000_0000, size=SIZE_4K, vmid=5)
    history = FenceHistory()
    assert not fence_removes(history.accept(0, FENCE_HFENCE_VVMA, vmid=5), gonly)
    assert fence_removes(history.accept(0, FENCE_HFENCE_GVMA, rs2=5, rs2_x0=False), gonly)


def test_nested_updates_in_both_stages():
    memory, context = nested_image(dict(a=0, d=0))
    memory.write(0xA000_0008, make_pte(0x300000, r=1, w=1, x=1, u=1, a=0, d=0), BEFORE_TIME)
    memory.write(0x2_1000_2018, leaf(0x40345, w=1, u=1, a=0, d=0), BEFORE_TIME)
    hardware = Context(vsatp=context.vsatp, hgatp=context.hgatp, menvcfg=ADUE, henvcfg=ADUE)
    walk = translate(Request(0x4020_3ABC, virt=1, priv=PRIV_U), hardware, memory.read)
    log.info("nested updates: %s", list(zip(walk.update_stages, [hex(u[0]) for u in walk.updates])))
    assert walk.outcome == Outcome.ok(0x3_0034_5ABC)
    assert walk.update_stages == ["g-implicit-read"] * 3 + ["g-implicit-write", "vs", "g-final"]
    table_leaf = memory.read(0xA000_0000)
    assert walk.updates[3] == (0xA000_0000, table_leaf, table_leaf | (3 << 6))
    assert walk.updates[4][0] == 0x2_1000_2018
    assert walk.updates[5] == (0xA000_0008, memory.read(0xA000_0008), memory.read(0xA000_0008) | (1 << 6))

    # A store sets D in the final G-stage leaf too
    walk = translate(Request(0x4020_3ABC, virt=1, priv=PRIV_U, acc=ACC_WRITE), hardware, memory.read)
    assert walk.updates[-1][2] & (3 << 6) == 3 << 6

    # The VS-stage update needs the G-stage write check of its PTE's page, which a denial turns into an access fault
    walk = translate(Request(0x4020_3ABC, virt=1, priv=PRIV_U), hardware, memory.read,
                     deny=lambda pa, write: write and pa == 0x2_1000_2018)
    assert walk.outcome == Outcome.failed(CAUSE_LOAD_ACCESS)
    assert "vs" not in walk.update_stages


def test_lost_compare_answers_from_the_new_pte():
    memory, table, mapping, contexts = remap_scenario()
    table.remap(mapping, BEFORE_TIME, a=0, d=0)
    contexts[0] = ContextHistory(Context(satp=table.atp(5), menvcfg=ADUE))
    fences = FenceHistory()
    model = AcceptanceModel(memory, contexts, fences)
    request = Request(0x4000_1008)

    # A response from a PTE without A is legal only once the update has landed
    assert model.acceptable(0, request, 10, 20) == set()

    # Another hart stores a new PTE while the walk runs, and the update lands on the new one
    table.remap(mapping, 30, pa=0x9000_7000)
    memory.write(mapping.pte_addresses[0], memory.read(mapping.pte_addresses[0]) | (1 << 6), 40)
    assert model.acceptable(0, request, 10, 39) == set()
    assert model.acceptable(0, request, 25, 50) == {Outcome.ok(0x9000_7008)}
    fences.accept(0, FENCE_SFENCE_VMA, cycle=42)
    fences.done(0, 44)
    assert model.acceptable(0, request, 45, 50) == {Outcome.ok(0x9000_7008)}
    address = mapping.pte_addresses[0]
    walks = model.walks(0, request, 25, 41)
    assert [walk.updates for walk in walks if walk.updates] == [[(address, memory.read(address, 35),
                                                                  memory.read(address, 45))]]
