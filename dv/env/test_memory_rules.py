"""AtomicCompare checks of the AXI memory model, driven pin by pin"""

import logging
import random
import sys
from collections import deque
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env.bsw_memory import (  # noqa: E402
    ATOP_COMPARE, AXI_CACHE, AXI_PROT, AtomicFenceCheck, AtomicRecord, AxiMemory, FenceHoldLog, Platform,
    RESP_SLVERR,
)
from model.memory import BEFORE_TIME, Memory  # noqa: E402
from model.pagetable import make_pte  # noqa: E402

PTE_ADDRESS = 0x8000_2018
OLD = make_pte(0x12345, r=1, w=1, a=0, d=0)
NEW = OLD | (1 << 6) | (1 << 7)


class Pin:
    def __init__(self, value=0):
        self.value = value


class Queue:
    def __init__(self):
        self.sent = []

    def send_nowait(self, item):
        self.sent.append(item)

    def empty(self):
        return True


class BareMemory(AxiMemory):
    logger = logging.getLogger("memory")


def make_memory():
    """Return an AxiMemory with plain pins in place of the simulator."""
    memory = BareMemory.__new__(BareMemory)
    store = Memory()
    store.add_table_page(PTE_ADDRESS >> 12)
    store.write(PTE_ADDRESS, OLD, BEFORE_TIME)
    memory.index = 0
    memory.platform = Platform()
    memory.store = store
    memory.rng = random.Random(1)
    memory.min_latency = memory.max_latency = 5
    memory.aw_ready_chance = memory.w_ready_chance = 1.0
    memory.response_order = "random"
    for name in ("scheduled", "errors", "read_log", "atomic_log", "atomic_listeners", "held_reads"):
        setattr(memory, name, [])
    for name in ("reads", "atomics", "atomics_lost", "errors_sent", "outstanding", "max_outstanding", "max_ids_busy",
                 "sequence", "edge", "aw_ready", "w_ready"):
        setattr(memory, name, 0)
    memory.last_sent_order = -1
    memory.id_due, memory.watch, memory.before_atomic, memory.busy_ids = {}, {}, {}, {}
    memory.held = set()
    memory.w_pending, memory.executing = deque(), deque()
    memory.aw_current = memory.w_beat = memory.pmp = None
    memory.pins = {name: Pin() for name in (
        "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awatop", "wdata", "wstrb",
        "wlast", "awvalid", "awready", "wvalid", "wready", "arvalid", "arready", "arid", "rvalid", "rready", "rid",
        "bvalid", "bready", "bid")}
    memory.ar_sink, memory.r_source, memory.b_source = Queue(), Queue(), Queue()
    return memory


def present_aw(memory, address=PTE_ADDRESS, axi_id=3, **changes):
    fields = dict(awid=axi_id, awaddr=address, awlen=1, awsize=3, awburst=2 if address & 8 else 1, awlock=0,
                  awcache=AXI_CACHE, awprot=AXI_PROT, awatop=ATOP_COMPARE)
    fields.update(changes)
    for name, value in fields.items():
        memory.pins[name].value = value
    memory.pins["awvalid"].value = 1


def present_w(memory, data, last):
    memory.pins["wvalid"].value = 1
    memory.pins["wdata"].value = data
    memory.pins["wstrb"].value = 0xFF
    memory.pins["wlast"].value = last


def idle(memory):
    memory.pins["awvalid"].value = 0
    memory.pins["wvalid"].value = 0


def step(memory, edge):
    memory.edge = edge
    memory.observe_responses()
    memory.observe_reads()
    memory.observe_aw()
    memory.observe_w()
    memory.execute_atomics()
    memory.aw_ready = memory.w_ready = 1


def run_compare(memory, first_edge=1, axi_id=3, swap=NEW):
    present_aw(memory, axi_id=axi_id)
    present_w(memory, OLD, 0)
    step(memory, first_edge)
    idle(memory)
    present_w(memory, swap, 1)
    step(memory, first_edge + 1)
    idle(memory)


def answer(memory, record, edge):
    for name, value in (("rvalid", 1), ("rready", 1), ("rid", record.axi_id), ("bvalid", 1), ("bready", 1),
                        ("bid", record.axi_id)):
        memory.pins[name].value = value
    step(memory, edge)
    for name in ("rvalid", "bvalid"):
        memory.pins[name].value = 0


def test_atomic_compare_lands():
    memory = make_memory()
    memory.aw_ready = memory.w_ready = 1
    run_compare(memory)
    record = memory.atomic_log[0]
    assert not memory.errors, memory.errors
    assert record.landed and record.land_edge == 2
    assert memory.store.read(PTE_ADDRESS) == NEW
    answer(memory, record, 10)
    assert record.done and not memory.busy_ids


def test_atomic_compare_loses_to_a_store():
    memory = make_memory()
    memory.aw_ready = memory.w_ready = 1
    memory.store_before_atomic(PTE_ADDRESS, OLD | (1 << 40))
    run_compare(memory)
    assert memory.atomic_log[0].lost and memory.atomics_lost == 1
    assert memory.store.read(PTE_ADDRESS) == OLD | (1 << 40)


def test_encoding_errors_are_reported():
    memory = make_memory()
    memory.aw_ready = memory.w_ready = 1
    present_aw(memory, awburst=1, awcache=0)
    step(memory, 1)
    assert any("awburst" in text and "awcache" in text for text in memory.errors)

    # Present W ahead of its AW
    memory = make_memory()
    memory.aw_ready = memory.w_ready = 1
    present_w(memory, OLD, 0)
    step(memory, 1)
    assert any("before the awvalid" in text for text in memory.errors)

    # Send a wrong wlast on an ID that a read still holds
    memory = make_memory()
    memory.aw_ready = memory.w_ready = 1
    memory.pins["arvalid"].value = memory.pins["arready"].value = 1
    memory.pins["arid"].value = 3
    step(memory, 1)
    memory.pins["arvalid"].value = 0
    present_aw(memory)
    present_w(memory, OLD, 1)
    step(memory, 2)
    assert any("wlast" in text for text in memory.errors)
    assert any("outstanding read" in text for text in memory.errors)


def test_errors_on_r_or_b_leave_the_pte():
    for channel in ("r", "b"):
        memory = make_memory()
        memory.aw_ready = memory.w_ready = 1
        memory.platform.atomic_fault(PTE_ADDRESS, RESP_SLVERR, channel)
        run_compare(memory)
        record = memory.atomic_log[0]
        assert not record.landed and memory.store.read(PTE_ADDRESS) == OLD
        assert (record.resp_r, record.resp_b) == ((RESP_SLVERR, 0) if channel == "r" else (0, RESP_SLVERR))
        assert memory.platform.deny(PTE_ADDRESS, write=True) and not memory.platform.deny(PTE_ADDRESS)


def fence(present, accept, done, kind=2, rs1=0, rs2=0, rs1_x0=True, rs2_x0=True):
    return SimpleNamespace(present_edge=present, accept_edge=accept, done_edge=done, kind=kind, rs1=rs1, rs2=rs2,
                           rs1_x0=rs1_x0, rs2_x0=rs2_x0, hart=0)


def record(present, end, land=None, pa=PTE_ADDRESS):
    item = AtomicRecord(0, 1, pa, present, {})
    item.end_edge = end
    item.land_edge = land
    item.landed = land is not None
    return item


def test_fence_rules():
    check = AtomicFenceCheck(Memory())

    # Accept while an AtomicCompare is outstanding or in its last cycle
    assert check.check([record(10, 50)], [fence(5, 30, 60)])
    assert check.check([record(10, 50)], [fence(5, 50, 60)])
    assert not check.check([record(10, 50)], [fence(40, 51, 60)])

    # Start between acceptance and done, also of a fence that a reset ended
    assert check.check([record(55, 80)], [fence(40, 51, 60)])
    assert not check.check([record(61, 80)], [fence(40, 51, 60)])
    assert check.check([record(55, 80)], [fence(40, 51, None)], resets=[70])
    assert not check.check([record(75, 80)], [fence(40, 51, None)], resets=[70])


def hold_log(hold, ready):
    log = FenceHoldLog()
    for edge in range(200):
        log.sample(edge, edge in hold, edge in ready)
    return log


def test_fence_rules_under_aged_hold():
    check = AtomicFenceCheck(Memory())
    fence_ports_open = set(range(0, 51))

    # Start under the hold and complete before the done
    holds = hold_log(range(52, 70), fence_ports_open)
    assert not check.check([record(60, 80)], [fence(40, 50, 100)], holds=holds)

    # Start after the hold while the fence ports stay closed
    assert not check.check([record(90, 95)], [fence(40, 50, 100)], holds=holds)

    # Complete at or after the done, or never
    assert check.check([record(60, 100)], [fence(40, 50, 100)], holds=holds)
    assert check.check([record(60, None)], [fence(40, 50, 100)], holds=holds)

    # Start after a fence port has opened again since the hold
    holds = hold_log(range(52, 70), fence_ports_open | {75})
    assert check.check([record(90, 95)], [fence(40, 50, 100)], holds=holds)

    # Start with the hold raised only before the acceptance
    holds = hold_log(range(20, 30), set(range(30, 51)))
    assert check.check([record(60, 80)], [fence(40, 50, 100)], holds=holds)

    # Keep the acceptance rule under the hold
    holds = hold_log(range(0, 70), set())
    assert check.check([record(45, 80)], [fence(40, 50, 100)], holds=holds)


def test_guarded_page_after_gvma():
    memory = Memory()
    gpte = 0xA000_0000
    host = 0x8001_0000
    memory.write(gpte, make_pte(host >> 12, r=1, w=1, u=1), BEFORE_TIME)
    memory.write(gpte, make_pte(host >> 12, r=1, w=0, u=1), 100)
    check = AtomicFenceCheck(memory)
    check.guard(host, 0x1_0000, gpte, 9)
    gvma = fence(101, 102, 120, rs1=0x1_0000 >> 2, rs2=9, rs1_x0=False, rs2_x0=False)
    assert not check.check_guards([record(90, 115, land=110, pa=host + 8)], [gvma])
    assert check.check_guards([record(90, 130, land=125, pa=host + 8)], [gvma])
    other_vmid = fence(101, 102, 120, rs2=8, rs2_x0=False)
    assert not check.check_guards([record(90, 130, land=125, pa=host + 8)], [other_vmid])


def test_w_with_the_first_awvalid_and_one_at_a_time():
    memory = make_memory()
    memory.aw_ready, memory.w_ready = 1, 0
    present_aw(memory)
    step(memory, 1)
    memory.w_ready = 0
    idle(memory)
    present_w(memory, OLD, 0)
    step(memory, 2)
    assert any("not with its first awvalid" in text for text in memory.errors)
    present_aw(memory, axi_id=4)
    step(memory, 3)
    assert any("before both W beats" in text for text in memory.errors)
