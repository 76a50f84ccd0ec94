"""Memory port unit test against a model of the AXI and PMA/PMP rules"""

import heapq
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from bsw_runner import stimulus_seed  # noqa: E402

NUM_WALK = 8
PA_W = 56
DATA_W = 64
NUM_IDS = 8
MASK64 = (1 << 64) - 1
PTE_A = 1 << 6
PTE_D = 1 << 7
ATOP_COMPARE = 0b110001
BURST_INCR = 1
BURST_WRAP = 2
OKAY, SLVERR, DECERR = 0, 2, 3
CACHE_PTE = 0b0010
PROT_PTE = 0b011


def value_of(handle):
    raw = handle.value
    try:
        return raw.to_unsigned()
    except AttributeError:
        return int(raw)


class Request:
    """One engine request as the engine sees it."""

    def __init__(self, engine, addr, atomic, compare=0, set_d=0):
        self.engine = engine
        self.addr = addr
        self.atomic = atomic
        self.compare = compare
        self.set_d = set_d
        self.accepted = None
        self.abandoned = None
        self.answered = None


class Transaction:
    """One access as the subordinate sees it."""

    def __init__(self, axi_id, addr, atomic, first_valid):
        self.axi_id = axi_id
        self.addr = addr
        self.atomic = atomic
        self.first_valid = first_valid
        self.beats = []
        self.data = 0
        self.rresp = OKAY
        self.bresp = OKAY
        self.r_done = None
        self.b_done = None if atomic else 0


class Bench:
    """Cycle-stepped engines, PMA/PMP checker and AXI subordinate around bsw_mem."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(stimulus_seed(seed))
        self.log = dut._log
        self.log.info(f"memory port bench with stimulus seed {stimulus_seed(seed)}")
        self.cycle = 0
        self.errors = []
        self.memory = {}
        self.next_line = 0x100

        # stimulus knobs
        self.ar_ready_chance = 0.8
        self.aw_ready_chance = 0.7
        self.w_ready_chance = 0.7
        self.pmp_ready_chance = 0.8
        self.pmp_latency = (1, 5)
        self.r_latency = (2, 30)
        self.b_latency = (2, 30)
        self.request_chance = 0.5
        self.atomic_chance = 0.4
        self.abandon_chance = 0.01
        self.store_chance = 0.3
        self.error_chance = 0.05
        self.error_split = None
        self.hold_mode = "random"
        self.hold_level = 0
        self.hold_left = 0

        self.deny_read = set()
        self.deny_write = set()
        self.axi_error = {}
        self.reset_state()
        self.counts = dict(reads=0, atomics=0, landed=0, lost=0, denied=0, faults=0, abandon_before=0,
                           abandon_after=0, r_first=0, b_first=0, rb_same=0, wrap=0, incr=0, w_before_aw=0,
                           aw_stall=0, w_stall=0, hold_blocked=0, full_ids=0, id_reuse_after_ac=0)

    def reset_state(self):
        self.engines = [dict(request=None, presented=False, abandon=False) for _ in range(NUM_WALK)]
        self.pmp_pending = []
        self.pmp_allowed = {}
        self.outstanding = {}
        self.retired_ac_ids = set()
        self.aw_queue = []
        self.w_beats = []
        self.scheduled = []
        self.r_queue = []
        self.b_queue = []
        self.r_drive = None
        self.b_drive = None
        self.sequence = 0
        self.prev = {}
        self.in_flight = {}
        self.pmp_ready = 0
        self.pmp_rsp = (0, 0)
        self.ar_ready = 0
        self.aw_ready = 0
        self.w_ready = 0
        self.w_seen_for = None
        self.first_cycle = True

    def error(self, text):
        text = f"cycle {self.cycle}: {text}"
        self.errors.append(text)
        self.log.error(text)

    # Memory and addresses

    def read_memory(self, addr):
        if addr not in self.memory:
            self.memory[addr] = self.rng.getrandbits(64) & ~(PTE_A if self.rng.random() < 0.7 else 0)
        return self.memory[addr]

    def fresh_addr(self, upper=None):
        line = self.next_line
        self.next_line += 1
        if upper is None:
            upper = self.rng.random() < 0.5
        return (line << 4) | (8 if upper else 0)

    # Drive one cycle

    def drive(self):
        dut = self.dut
        rng = self.rng

        valid = 0
        abandon = 0
        atomic = 0
        set_d = 0
        addr_word = 0
        pte_word = 0
        for index, engine in enumerate(self.engines):
            request = engine["request"]
            if engine["abandon"]:
                abandon |= 1 << index
            if request is not None and engine["presented"]:
                valid |= 1 << index
                atomic |= int(request.atomic) << index
                set_d |= request.set_d << index
                addr_word |= request.addr << (index * PA_W)
                pte_word |= request.compare << (index * DATA_W)
        dut.mem_req_valid.value = valid
        dut.mem_req_addr.value = addr_word
        dut.mem_req_atomic.value = atomic
        dut.mem_req_set_d.value = set_d
        dut.mem_req_pte.value = pte_word
        dut.mem_req_abandon.value = abandon

        # fence hold
        if self.hold_mode == "random":
            if self.hold_left == 0:
                self.hold_level ^= 1
                self.hold_left = rng.randint(1, 25)
            self.hold_left -= 1
        elif self.hold_mode == "high":
            self.hold_level = 1
        else:
            self.hold_level = 0
        dut.ac_hold.value = self.hold_level

        # PMA/PMP checker
        self.pmp_ready = int(rng.random() < self.pmp_ready_chance)
        dut.pmp_req_ready.value = self.pmp_ready
        self.pmp_rsp = (0, 0)
        if self.pmp_pending and self.pmp_pending[0][0] <= self.cycle:
            _, deny, addr, write = self.pmp_pending.pop(0)
            self.pmp_rsp = (1, deny)
            if not deny:
                key = (addr, write)
                self.pmp_allowed[key] = self.pmp_allowed.get(key, 0) + 1
        dut.pmp_rsp_valid.value = self.pmp_rsp[0]
        dut.pmp_rsp_deny.value = self.pmp_rsp[1]

        # AXI ready and response channels
        self.ar_ready = int(rng.random() < self.ar_ready_chance)
        self.aw_ready = int(rng.random() < self.aw_ready_chance)
        self.w_ready = int(rng.random() < self.w_ready_chance)
        dut.m_axi_arready.value = self.ar_ready
        dut.m_axi_awready.value = self.aw_ready
        dut.m_axi_wready.value = self.w_ready
        while self.scheduled and self.scheduled[0][0] <= self.cycle:
            _, _, channel, axi_id = heapq.heappop(self.scheduled)
            (self.r_queue if channel == "r" else self.b_queue).append(axi_id)
        if self.r_drive is None and self.r_queue:
            self.r_drive = self.r_queue.pop(0)
        if self.b_drive is None and self.b_queue:
            self.b_drive = self.b_queue.pop(0)
        if self.r_drive is not None:
            entry = self.outstanding[self.r_drive]
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = self.r_drive
            dut.m_axi_rdata.value = entry.data
            dut.m_axi_rresp.value = entry.rresp
            dut.m_axi_rlast.value = 1
        else:
            dut.m_axi_rvalid.value = 0
            dut.m_axi_rid.value = rng.getrandbits(3)
            dut.m_axi_rdata.value = rng.getrandbits(64)
            dut.m_axi_rresp.value = rng.getrandbits(2)
            dut.m_axi_rlast.value = rng.getrandbits(1)
        if self.b_drive is not None:
            entry = self.outstanding[self.b_drive]
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bid.value = self.b_drive
            dut.m_axi_bresp.value = entry.bresp
        else:
            dut.m_axi_bvalid.value = 0
            dut.m_axi_bid.value = rng.getrandbits(3)
            dut.m_axi_bresp.value = rng.getrandbits(2)

    # Observe the settled cycle

    def sample(self):
        dut = self.dut
        names = ["mem_req_ready", "mem_rsp_valid", "mem_rsp_fault", "mem_rsp_data", "ac_issued", "ac_waiting",
                 "pmp_req_valid", "pmp_req_pa", "pmp_req_write", "m_axi_arvalid", "m_axi_arid", "m_axi_araddr",
                 "m_axi_arlen", "m_axi_arsize", "m_axi_arburst", "m_axi_arlock", "m_axi_arcache",
                 "m_axi_arprot", "m_axi_rready", "m_axi_awvalid", "m_axi_awid", "m_axi_awaddr", "m_axi_awlen",
                 "m_axi_awsize", "m_axi_awburst", "m_axi_awlock", "m_axi_awcache", "m_axi_awprot",
                 "m_axi_awatop", "m_axi_wvalid", "m_axi_wdata", "m_axi_wstrb", "m_axi_wlast", "m_axi_bready",
                 "cnt_walk_read", "cnt_ac_issue"]
        return {name: value_of(getattr(dut, name)) for name in names}

    def observe(self, now):
        rng = self.rng
        prev = self.prev
        busy = any(t.atomic for t in self.outstanding.values())

        # ports open from the second cycle after reset
        if self.first_cycle:
            if now["m_axi_rready"] or now["m_axi_bready"] or now["mem_req_ready"]:
                self.error("a ready is high in the first cycle after reset")
        elif not (now["m_axi_rready"] and now["m_axi_bready"]):
            self.error("rready or bready low outside reset")

        # engine responses
        for index, engine in enumerate(self.engines):
            if not (now["mem_rsp_valid"] >> index) & 1:
                continue
            request = engine["request"]
            if request is None or request.accepted is None:
                self.error(f"engine {index} answered without a live request")
                continue
            self.check_answer(request, (now["mem_rsp_fault"] >> index) & 1, now["mem_rsp_data"])
            engine["request"] = None

        # engine handshakes
        for index, engine in enumerate(self.engines):
            request = engine["request"]
            if request is not None and engine["presented"] and (now["mem_req_ready"] >> index) & 1:
                request.accepted = self.cycle
                engine["presented"] = False
                if engine["abandon"]:
                    request.abandoned = self.cycle
            elif now["mem_req_ready"] >> index & 1:
                self.error(f"mem_req_ready high for idle engine {index}")
            if engine["abandon"]:
                if request is not None:
                    request.abandoned = request.abandoned or self.cycle
                    self.in_flight.setdefault(request.addr, request)
                    engine["request"] = None
                    engine["presented"] = False
                engine["abandon"] = False

        # PMA/PMP requests
        if prev.get("pmp_req_valid") and not prev["pmp_fire"]:
            if not now["pmp_req_valid"] or (now["pmp_req_pa"], now["pmp_req_write"]) != prev["pmp_key"]:
                self.error("PMA/PMP request changed before it was taken")
        now["pmp_key"] = (now["pmp_req_pa"], now["pmp_req_write"])
        now["pmp_fire"] = now["pmp_req_valid"] and self.pmp_ready
        if now["pmp_fire"]:
            addr, write = now["pmp_key"]
            deny = int(addr in (self.deny_write if write else self.deny_read))
            last_due = self.pmp_pending[-1][0] if self.pmp_pending else self.cycle
            due = max(last_due + 1, self.cycle + rng.randint(*self.pmp_latency))
            self.pmp_pending.append((due, deny, addr, write))

        self.observe_ar(now)
        self.observe_aw(now)
        self.observe_w(now)
        self.observe_responses(now)

        # fence hold and AtomicCompare state
        aw_new = now["m_axi_awvalid"] and not prev.get("aw_waiting", False)
        if aw_new and prev.get("hold", 0):
            self.error("awvalid raised for an AtomicCompare decided while ac_hold was high")
        if now["ac_issued"] != int(bool(now["m_axi_awvalid"]) or busy):
            self.error(f"ac_issued {now['ac_issued']} with awvalid {now['m_axi_awvalid']} and "
                       f"AtomicCompares outstanding {busy}")
        if self.hold_level and now["ac_waiting"] and not now["m_axi_awvalid"]:
            self.counts["hold_blocked"] += 1
        if now["cnt_walk_read"] != int(bool(now["m_axi_arvalid"] and self.ar_ready)):
            self.error("cnt_walk_read out of step with AR")
        if now["cnt_ac_issue"] != int(bool(now["m_axi_awvalid"] and self.aw_ready)):
            self.error("cnt_ac_issue out of step with AW")
        if len(self.outstanding) == NUM_IDS:
            self.counts["full_ids"] += 1

        now["aw_waiting"] = now["m_axi_awvalid"] and not self.aw_ready
        now["hold"] = self.hold_level
        self.prev = now
        self.first_cycle = False

    def check_address(self, addr, write, channel):
        key = (addr, write)
        if not self.pmp_allowed.get(key):
            self.error(f"{channel} at {addr:#x} issued without an allowed PMA/PMP check")
            return
        self.pmp_allowed[key] -= 1
        request = self.in_flight.get(addr)
        if request is not None and request.abandoned is not None:
            return
        owner = self.find_request(addr)
        if owner is None:
            self.error(f"{channel} at {addr:#x} matches no request")

    def find_request(self, addr):
        for engine in self.engines:
            request = engine["request"]
            if request is not None and request.addr == addr:
                return request
        return self.in_flight.get(addr)

    def take_id(self, axi_id, channel):
        if axi_id in self.outstanding:
            self.error(f"{channel} reuses ID {axi_id} while it is outstanding")
        if axi_id in self.retired_ac_ids:
            self.counts["id_reuse_after_ac"] += 1
            self.retired_ac_ids.discard(axi_id)

    def observe_ar(self, now):
        prev = self.prev
        if prev.get("m_axi_arvalid") and not prev["ar_fire"]:
            if not now["m_axi_arvalid"] or (now["m_axi_arid"], now["m_axi_araddr"]) != prev["ar_key"]:
                self.error("AR changed before it was taken")
        now["ar_key"] = (now["m_axi_arid"], now["m_axi_araddr"])
        now["ar_fire"] = bool(now["m_axi_arvalid"] and self.ar_ready)
        if now["m_axi_arvalid"] and not (prev.get("m_axi_arvalid") and not prev["ar_fire"]):
            self.check_launch(now["m_axi_araddr"], "read")
        if not now["ar_fire"]:
            return
        addr = now["m_axi_araddr"]
        fields = (now["m_axi_arlen"], now["m_axi_arsize"], now["m_axi_arburst"], now["m_axi_arlock"],
                  now["m_axi_arcache"], now["m_axi_arprot"])
        if fields != (0, 3, BURST_INCR, 0, CACHE_PTE, PROT_PTE) or addr & 7:
            self.error(f"read at {addr:#x} has fields {fields}")
        self.check_address(addr, 0, "read")
        self.take_id(now["m_axi_arid"], "AR")
        entry = Transaction(now["m_axi_arid"], addr, False, self.cycle)
        entry.rresp = self.axi_error.get(addr, OKAY)
        entry.data = 0 if entry.rresp else self.read_memory(addr)
        self.outstanding[entry.axi_id] = entry
        self.schedule("r", entry.axi_id, self.r_latency)
        self.counts["reads"] += 1

    def check_launch(self, addr, kind):
        """A request abandoned at or before the cycle its valid first rises must not be issued."""
        request = self.find_request(addr)
        if request is not None and request.abandoned is not None and request.abandoned < self.cycle:
            self.error(f"{kind} at {addr:#x} raised in cycle {self.cycle} after its abandon in {request.abandoned}")

    def observe_aw(self, now):
        prev = self.prev
        keys = ("m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst", "m_axi_awatop",
                "m_axi_awlock", "m_axi_awcache", "m_axi_awprot")
        now["aw_key"] = tuple(now[k] for k in keys)
        waiting = prev.get("m_axi_awvalid") and not prev["aw_fire"]
        if waiting and (not now["m_axi_awvalid"] or now["aw_key"] != prev["aw_key"]):
            self.error("AW changed before it was taken")
        now["aw_fire"] = bool(now["m_axi_awvalid"] and self.aw_ready)
        if now["m_axi_awvalid"] and not waiting:
            self.check_launch(now["m_axi_awaddr"], "AtomicCompare")
            self.aw_queue.append(dict(key=now["aw_key"], taken=False, beats=[]))
        if now["m_axi_awvalid"] and not self.aw_ready:
            self.counts["aw_stall"] += 1
        if not now["aw_fire"]:
            return
        axi_id, addr, length, size, burst, atop, lock, cache, prot = now["aw_key"]
        expected_burst = BURST_WRAP if addr & 8 else BURST_INCR
        if (length, size, burst, atop, lock, cache, prot) != (1, 3, expected_burst, ATOP_COMPARE, 0, CACHE_PTE,
                                                              PROT_PTE) or addr & 7:
            self.error(f"AtomicCompare at {addr:#x} has AW fields {now['aw_key']}")
        self.counts["wrap" if addr & 8 else "incr"] += 1
        self.check_address(addr, 1, "AtomicCompare")
        self.take_id(axi_id, "AW")
        entry = Transaction(axi_id, addr, True, self.cycle)
        self.outstanding[axi_id] = entry
        for burst_entry in self.aw_queue:
            if not burst_entry["taken"]:
                burst_entry["taken"] = True
                burst_entry["entry"] = entry
                if len(burst_entry["beats"]) == 2:
                    self.counts["w_before_aw"] += 1
                    self.complete_atomic(burst_entry)
                break

    def observe_w(self, now):
        prev = self.prev
        now["w_key"] = (now["m_axi_wdata"], now["m_axi_wstrb"], now["m_axi_wlast"])
        if prev.get("m_axi_wvalid") and not prev["w_fire"]:
            if not now["m_axi_wvalid"] or now["w_key"] != prev["w_key"]:
                self.error("W changed before it was taken")
        now["w_fire"] = bool(now["m_axi_wvalid"] and self.w_ready)
        if now["m_axi_wvalid"] and not self.w_ready:
            self.counts["w_stall"] += 1
        if not now["m_axi_wvalid"]:
            return
        burst = next((b for b in self.aw_queue if len(b["beats"]) < 2), None)
        if burst is None:
            self.error("W beat with no AW presented for it")
            return
        if now["m_axi_wstrb"] != 0xFF or now["m_axi_wlast"] != int(len(burst["beats"]) == 1):
            self.error(f"W beat {len(burst['beats'])} has wstrb {now['m_axi_wstrb']:#x} wlast {now['m_axi_wlast']}")
        if not now["w_fire"]:
            return
        burst["beats"].append(now["m_axi_wdata"])
        if len(burst["beats"]) == 2 and burst["taken"]:
            self.complete_atomic(burst)

    def complete_atomic(self, burst):
        self.aw_queue.remove(burst)
        entry = burst["entry"]
        compare, swap = burst["beats"]
        addr = entry.addr
        request = self.find_request(addr)
        if request is not None and request.atomic:
            if compare != request.compare:
                self.error(f"AtomicCompare at {addr:#x} sent compare {compare:#x}, engine gave {request.compare:#x}")
            want = request.compare | PTE_A | (PTE_D if request.set_d else 0)
            if swap != want:
                self.error(f"AtomicCompare at {addr:#x} sent swap {swap:#x}, expected {want:#x}")
        error = self.axi_error.get(addr, OKAY)
        split = self.rng.random() if self.error_split is None else self.error_split
        entry.rresp = error if split < 0.5 else OKAY
        entry.bresp = error if split >= 0.25 else OKAY
        if entry.rresp == OKAY and entry.bresp == OKAY:
            entry.data = self.read_memory(addr)
            if entry.data == compare:
                self.memory[addr] = swap
                self.counts["landed"] += 1
            else:
                self.counts["lost"] += 1
        self.counts["atomics"] += 1
        order = self.rng.random()
        if order < 0.2:
            due = self.cycle + self.rng.randint(*self.r_latency)
            self.push(due, "r", entry.axi_id)
            self.push(due, "b", entry.axi_id)
        else:
            self.schedule("r", entry.axi_id, self.r_latency)
            self.schedule("b", entry.axi_id, self.b_latency)

    def schedule(self, channel, axi_id, latency):
        self.push(self.cycle + self.rng.randint(*latency), channel, axi_id)

    def push(self, due, channel, axi_id):
        self.sequence += 1
        heapq.heappush(self.scheduled, (due, self.sequence, channel, axi_id))

    def observe_responses(self, now):
        r_fire = self.r_drive is not None and now["m_axi_rready"]
        b_fire = self.b_drive is not None and now["m_axi_bready"]
        if r_fire:
            entry = self.outstanding[self.r_drive]
            entry.r_done = self.cycle
            self.r_drive = None
        if b_fire:
            entry = self.outstanding[self.b_drive]
            entry.b_done = self.cycle
            self.b_drive = None
        for axi_id in list(self.outstanding):
            entry = self.outstanding[axi_id]
            if entry.r_done is None or entry.b_done is None:
                continue
            if entry.atomic:
                if entry.r_done < entry.b_done:
                    self.counts["r_first"] += 1
                elif entry.r_done > entry.b_done:
                    self.counts["b_first"] += 1
                else:
                    self.counts["rb_same"] += 1
                self.retired_ac_ids.add(axi_id)
            entry.finished = self.cycle
            self.in_flight_done(entry)
            del self.outstanding[axi_id]

    def in_flight_done(self, entry):
        request = self.find_request(entry.addr)
        if request is not None:
            request.transaction = entry

    def check_answer(self, request, fault, data):
        addr = request.addr
        denied = addr in (self.deny_write if request.atomic else self.deny_read)
        entry = getattr(request, "transaction", None)
        if denied:
            self.counts["denied"] += 1
            if not fault:
                self.error(f"engine {request.engine}: denied access at {addr:#x} answered without a fault")
            if entry is not None:
                self.error(f"engine {request.engine}: denied access at {addr:#x} was issued")
            request.answered = self.cycle
            return
        if entry is None:
            self.error(f"engine {request.engine}: access at {addr:#x} answered before its responses returned")
            return
        want_fault = int(entry.rresp != OKAY or entry.bresp != OKAY)
        if fault != want_fault:
            self.error(f"engine {request.engine}: access at {addr:#x} fault {fault}, expected {want_fault}")
        if want_fault:
            self.counts["faults"] += 1
        elif data != entry.data:
            self.error(f"engine {request.engine}: access at {addr:#x} data {data:#x}, expected {entry.data:#x}")
        request.answered = self.cycle

    # Engine stimulus

    def new_request(self, index, atomic=None, upper=None, lose=None, set_d=None):
        rng = self.rng
        if atomic is None:
            atomic = rng.random() < self.atomic_chance
        addr = self.fresh_addr(upper)
        if rng.random() < self.error_chance:
            self.axi_error[addr] = rng.choice([SLVERR, DECERR])
        if rng.random() < self.error_chance:
            (self.deny_write if atomic and rng.random() < 0.7 else self.deny_read).add(addr)
        compare = 0
        if atomic:
            compare = self.read_memory(addr)
            if set_d is None:
                set_d = int(rng.random() < 0.5)
            if lose if lose is not None else rng.random() < self.store_chance:
                self.memory[addr] = compare ^ (1 << rng.randint(10, 53))
        request = Request(index, addr, atomic, compare, int(bool(set_d)))
        self.engines[index]["request"] = request
        self.engines[index]["presented"] = True
        return request

    def step_engines(self):
        rng = self.rng
        for index, engine in enumerate(self.engines):
            request = engine["request"]
            if request is None:
                if self.request_chance and rng.random() < self.request_chance:
                    self.new_request(index)
            elif rng.random() < self.abandon_chance:
                engine["abandon"] = True
                if request.accepted is None:
                    self.counts["abandon_before"] += 1
                else:
                    self.counts["abandon_after"] += 1

    async def cycle_once(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.observe(self.sample())

    async def run(self, cycles, stimulus=True):
        for _ in range(cycles):
            if stimulus:
                self.step_engines()
            await self.cycle_once()

    async def drain(self, limit=3000):
        saved = self.request_chance
        self.request_chance = 0
        self.hold_mode = "low"
        for _ in range(limit):
            await self.cycle_once()
            if not self.outstanding and all(e["request"] is None for e in self.engines) and not self.aw_queue:
                break
        self.request_chance = saved
        for engine in self.engines:
            if engine["request"] is not None:
                self.error(f"engine {engine['request'].engine} never answered for {engine['request'].addr:#x}")
        if self.outstanding:
            self.error(f"{len(self.outstanding)} AXI transactions never finished")

    def finish(self, name, need=()):
        for key in need:
            if not self.counts[key]:
                self.error(f"{name}: no {key} event was seen")
        self.log.info(f"{name}: {self.cycle} cycles, " + ", ".join(f"{k} {v}" for k, v in self.counts.items()))
        assert not self.errors, f"{name}: {len(self.errors)} errors, first: {self.errors[0]}"


async def start(dut, seed):
    """Start the clock, hold reset for a few cycles with idle inputs, and return a bench."""
    bench = Bench(dut, seed)
    bench.hold_mode = "low"

    # Drop reset before the first clock edge, so the flops leave their random state asynchronously
    dut.rst_n.value = 1
    await Timer(500, unit="ps")
    dut.rst_n.value = 0
    await Timer(500, unit="ps")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk)
        bench.drive()
        await ReadOnly()
        bench.check_reset(bench.sample())
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.reset_state()
    bench.drive()
    await ReadOnly()
    bench.observe(bench.sample())
    return bench


def check_reset(self, now):
    for name in ("mem_req_ready", "pmp_req_valid", "m_axi_arvalid", "m_axi_rready", "m_axi_awvalid",
                 "m_axi_wvalid", "m_axi_bready", "mem_rsp_valid"):
        if now[name]:
            self.error(f"{name} high in reset")


Bench.check_reset = check_reset


@cocotb.test()
async def test_random_traffic(dut):
    """Reads and AtomicCompares under backpressure, errors, denials, abandons and fence holds."""
    bench = await start(dut, 1)
    bench.hold_mode = "random"
    for block in range(8):
        await bench.run(1000)
        bench.log.info(f"random traffic: {1000 * (block + 1)} cycles, {bench.counts['reads']} reads, "
                       f"{bench.counts['atomics']} AtomicCompares")
    await bench.drain()
    bench.finish("random traffic", need=("landed", "lost", "denied", "faults", "abandon_before", "abandon_after",
                                         "r_first", "b_first", "rb_same", "wrap", "incr", "aw_stall", "w_stall",
                                         "w_before_aw", "hold_blocked", "full_ids", "id_reuse_after_ac"))


async def one_atomic(bench, index, upper, order, lose=False, set_d=1, aw_ready=1.0, w_ready=1.0):
    """Run one AtomicCompare alone with the given response order."""
    bench.aw_ready_chance = aw_ready
    bench.w_ready_chance = w_ready
    bench.r_latency = (5, 5) if order == "r_first" else (12, 12) if order == "b_first" else (8, 8)
    bench.b_latency = (12, 12) if order == "r_first" else (5, 5) if order == "b_first" else (8, 8)
    bench.request_chance = 0
    bench.error_chance = 0
    request = bench.new_request(index, atomic=True, upper=upper, lose=lose, set_d=set_d)
    for _ in range(200):
        await bench.cycle_once()
        if request.answered is not None:
            break
    if request.answered is None:
        bench.error(f"AtomicCompare at {request.addr:#x} was never answered")
    landed = bench.memory[request.addr] == (request.compare | PTE_A | (PTE_D if set_d else 0))
    if landed == lose:
        bench.error(f"AtomicCompare at {request.addr:#x} landed {landed} with a concurrent store {lose}")
    return request


@cocotb.test()
async def test_atomic_orders(dut):
    """Both burst types, each response order, backpressure on AW and W in turn, and a lost compare."""
    bench = await start(dut, 2)
    bench.hold_mode = "low"
    cases = [(0, False, "r_first", False, 1.0, 1.0), (1, True, "b_first", False, 1.0, 1.0),
             (2, False, "same", True, 1.0, 1.0), (3, True, "r_first", False, 0.2, 1.0),
             (4, False, "b_first", False, 1.0, 0.2), (5, True, "same", True, 0.3, 0.3),
             (6, False, "r_first", False, 0.1, 0.9)]
    for index, upper, order, lose, aw_ready, w_ready in cases:
        bench.log.info(f"AtomicCompare on engine {index}: {'WRAP' if upper else 'INCR'}, {order}, "
                       f"lose {lose}, AW ready {aw_ready}, W ready {w_ready}")
        await one_atomic(bench, index, upper, order, lose, index & 1, aw_ready, w_ready)
        await bench.run(20, stimulus=False)
    bench.finish("AtomicCompare orders", need=("r_first", "b_first", "rb_same", "wrap", "incr", "lost", "landed",
                                               "aw_stall", "w_stall", "w_before_aw"))


@cocotb.test()
async def test_errors_and_denial(dut):
    """A write denial with the read allowed, SLVERR on R, DECERR on B."""
    bench = await start(dut, 3)
    bench.request_chance = 0
    bench.error_chance = 0
    request = bench.new_request(0, atomic=True)
    bench.deny_write.add(request.addr)
    bench.log.info(f"denied AtomicCompare at {request.addr:#x}")
    await bench.run(40, stimulus=False)
    if request.answered is None and not bench.errors:
        bench.error("denied AtomicCompare was not answered")
    for resp, split in ((SLVERR, 0.1), (DECERR, 0.9)):
        request = bench.new_request(1, atomic=True)
        bench.axi_error[request.addr] = resp
        bench.error_split = split
        bench.log.info(f"AtomicCompare at {request.addr:#x} with response {resp} on {'R' if split < 0.5 else 'B'}")
        await bench.run(120, stimulus=False)
        if request.answered is None:
            bench.error(f"AtomicCompare at {request.addr:#x} with an error was not answered")
    await bench.drain()
    bench.finish("errors and denial", need=("denied", "faults"))


@cocotb.test()
async def test_fence_hold_and_abandon(dut):
    """An AtomicCompare held by ac_hold waits and then issues, one abandoned while held is dropped,
    one abandoned after issue completes with its result dropped, and reads pass a held one."""
    bench = await start(dut, 4)
    bench.request_chance = 0
    bench.error_chance = 0
    bench.hold_mode = "high"
    held = bench.new_request(0, atomic=True)
    read = bench.new_request(1, atomic=False)
    await bench.run(60, stimulus=False)
    if not bench.prev["ac_waiting"]:
        bench.error("ac_waiting low while an AtomicCompare is held")
    if bench.counts["atomics"] or bench.prev["m_axi_awvalid"]:
        bench.error("AtomicCompare issued while ac_hold was high")
    if read.answered is None:
        bench.error("a read behind a held AtomicCompare was not answered")
    bench.log.info("held AtomicCompare waits and a read passes it")

    bench.hold_mode = "low"
    await bench.run(40, stimulus=False)
    if held.answered is None:
        bench.error("held AtomicCompare did not complete after ac_hold fell")
    bench.log.info("held AtomicCompare issued after ac_hold fell")

    bench.hold_mode = "high"
    dropped = bench.new_request(2, atomic=True)
    await bench.run(30, stimulus=False)
    bench.engines[2]["abandon"] = True
    await bench.run(2, stimulus=False)
    if bench.prev["ac_waiting"]:
        bench.error("ac_waiting still high after the held AtomicCompare was abandoned")
    bench.hold_mode = "low"
    await bench.run(40, stimulus=False)
    if bench.counts["atomics"] != 1:
        bench.error(f"abandoned AtomicCompare at {dropped.addr:#x} was issued")
    bench.log.info("AtomicCompare abandoned while held was dropped")

    bench.r_latency = (30, 30)
    bench.b_latency = (30, 30)
    late = bench.new_request(3, atomic=True)
    for _ in range(100):
        await bench.cycle_once()
        if bench.prev["m_axi_awvalid"] and bench.aw_ready:
            break
    bench.engines[3]["abandon"] = True
    await bench.run(80, stimulus=False)
    if bench.counts["atomics"] != 2:
        bench.error(f"AtomicCompare at {late.addr:#x} abandoned after issue did not complete on the bus")
    bench.log.info("AtomicCompare abandoned after issue completed on the bus without an answer")
    await bench.drain()
    bench.finish("fence hold and abandon")


@cocotb.test()
async def test_ids_and_throughput(dut):
    """Eight reads go out on eight cycles in a row, and an ID is reused only after both responses."""
    bench = await start(dut, 5)
    bench.request_chance = 0
    bench.error_chance = 0
    bench.ar_ready_chance = 1.0
    bench.pmp_ready_chance = 1.0
    bench.pmp_latency = (1, 1)
    bench.r_latency = (80, 80)
    for index in range(NUM_WALK):
        bench.new_request(index, atomic=False)
    ar_cycles = []
    for _ in range(40):
        await bench.cycle_once()
        if bench.prev["ar_fire"]:
            ar_cycles.append(bench.cycle)
    bench.log.info(f"AR handshakes in cycles {ar_cycles}")
    if len(ar_cycles) != NUM_WALK or ar_cycles[-1] - ar_cycles[0] != NUM_WALK - 1:
        bench.error(f"eight reads did not issue on eight cycles in a row: {ar_cycles}")
    if len(bench.outstanding) != NUM_IDS:
        bench.error(f"{len(bench.outstanding)} reads outstanding, expected {NUM_IDS}")
    await bench.drain()

    # one AtomicCompare with a slow B among seven slow reads, then a read that must wait for an ID
    bench.r_latency = (40, 40)
    bench.b_latency = (90, 90)
    atomic = bench.new_request(0, atomic=True, lose=False)
    await bench.run(10, stimulus=False)
    bench.r_latency = (60, 60)
    for index in range(1, NUM_WALK):
        bench.new_request(index, atomic=False)
    await bench.run(20, stimulus=False)
    for _ in range(300):
        for index in range(1 if atomic.answered is None else 0, NUM_WALK):
            if bench.engines[index]["request"] is None:
                bench.new_request(index, atomic=False)
        await bench.cycle_once()
        if bench.counts["id_reuse_after_ac"]:
            break
    await bench.drain()
    bench.finish("IDs and throughput", need=("full_ids", "id_reuse_after_ac"))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in mid-traffic clears everything, and a request in the first cycle after reset is taken."""
    bench = await start(dut, 6)
    await bench.run(700)
    bench.log.info("reset in mid-traffic")
    for _ in range(3):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        bench.reset_state()
        bench.drive()
        await ReadOnly()
        bench.check_reset(bench.sample())
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.reset_state()
    bench.hold_mode = "random"
    request = bench.new_request(0, atomic=True)
    bench.cycle += 1
    first = bench.cycle
    bench.drive()
    await ReadOnly()
    bench.observe(bench.sample())
    await bench.run(60, stimulus=False)
    if request.accepted != first + 1:
        bench.error(f"request of the first cycle after reset accepted in cycle {request.accepted}, expected {first + 1}")
    await bench.run(2000)
    await bench.drain()
    bench.finish("reset mid-traffic")


def test_mem_unit():
    """Build the memory port testbench and run every case."""
    from bsw_runner import REPO, build_root, run
    sources = [REPO / "rtl" / "common" / "bsw_rr_arb.v", REPO / "rtl" / "mem" / "bsw_mem.v"]
    sources += [REPO / "rtl" / "sva" / "bsw_mem_sva.sv", REPO / "rtl" / "sva" / "bsw_bind_walk.sv"]
    sources += [REPO / "rtl" / "sva" / "bsw_contract_mem.sv", HERE / "bsw_mem_unit_bind.sv"]
    sources += [HERE / "bsw_mem_unit_tb.v"]
    run_dir = build_root() / "mem_unit_run"
    run_dir.mkdir(parents=True, exist_ok=True)
    path = os.pathsep.join(filter(None, [str(HERE), str(DV), os.environ.get("PYTHONPATH", "")]))
    run("mem_unit", "bsw_mem_unit_tb", sources, "test_mem", parameters={"NUM_WALK": NUM_WALK}, test_dir=str(run_dir),
        extra_env={"PYTHONPATH": path}, build_args=["-CFLAGS", "-O0"])
