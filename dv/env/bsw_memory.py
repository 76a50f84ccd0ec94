"""AXI memory and PMA/PMP checker of one slice"""

import bisect
import heapq
import random
from collections import deque
from dataclasses import dataclass, field

from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSink, AxiBSource, AxiBTransaction, AxiRSource, AxiRTransaction
from pyuvm import ConfigDB, uvm_component

from model.pagetable import PTE_U, PTE_V, PTE_W, pte_ppn
from model.refmodel import FENCE_HFENCE_GVMA, FENCE_HINVAL_GVMA, legal_ad_update

from . import bsw_coverage
from .bsw_pins import read_int

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
RESP_NAMES = {RESP_OKAY: "okay", RESP_SLVERR: "slverr", RESP_DECERR: "decerr"}
ATOP_COMPARE = 0x31
BURST_INCR = 1
BURST_WRAP = 2
AXI_CACHE = 0b0010
AXI_PROT = 0b011
MAX_OUTSTANDING = 8
FULL_STROBE = 0xFF
AW_FIELDS = ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awatop")
W_FIELDS = ("wdata", "wstrb", "wlast")


class Platform:
    """Access-fault setup shared by the memories, the checkers and the scoreboard."""

    def __init__(self):
        self.pmp_deny_read = set()
        self.pmp_deny_write = set()
        self.axi_error = {}
        self.atomic_error = {}

    def deny_page(self, pa, write_only=False):
        page = pa >> 12
        self.pmp_deny_write.add(page)
        if not write_only:
            self.pmp_deny_read.add(page)

    def axi_fault(self, pa, resp=RESP_SLVERR):
        self.axi_error[pa >> 12] = resp

    def atomic_fault(self, pa, resp=RESP_SLVERR, channel="r"):
        """Answer every AtomicCompare to the page of pa with resp on R or on B, and OKAY on the other."""
        self.atomic_error[pa >> 12] = (channel, resp)

    def clear_faults(self):
        self.pmp_deny_read.clear()
        self.pmp_deny_write.clear()
        self.axi_error.clear()
        self.atomic_error.clear()

    def pmp_denies(self, pa, write):
        page = pa >> 12
        return page in (self.pmp_deny_write if write else self.pmp_deny_read)

    def deny(self, pa, write=False):
        """True when an implicit access to pa ends in an access fault."""
        page = pa >> 12
        return self.pmp_denies(pa, write) or page in self.axi_error or (write and page in self.atomic_error)


class PmpChecker(uvm_component):
    """In-order check responses with random latency and configurable denials."""

    def build_phase(self):
        self.index = ConfigDB().get(self, "", "slice")
        self.platform = ConfigDB().get(self, "", "platform")
        self.rng = random.Random(ConfigDB().get(self, "", "seed") * 17 + self.index)
        self.min_latency = 1
        self.max_latency = 6
        self.ready_chance = 0.85
        self.pending = deque()
        self.last_due = 0
        self.edge = 0
        self.requests = 0
        self.denials = 0
        self.write_denials = 0
        self.ready = 1
        self.log_requests = []
        self.allowed = {}

    def request(self, edge, pa, write):
        deny = self.platform.pmp_denies(pa, write)
        due = max(self.last_due + 1, edge + self.rng.randint(self.min_latency, self.max_latency))
        self.last_due = due
        self.pending.append((due, int(deny), pa, write))
        self.requests += 1
        self.denials += int(deny)
        self.write_denials += int(deny and write)
        self.log_requests.append((edge, pa, write, deny))
        if deny and write:
            bsw_coverage.sample_atomic_fault({"kind": "pmp-deny"})

    def next_drive(self, in_reset):
        self.edge += 1
        if in_reset:
            return 0, 0, 0
        self.ready = 1 if self.rng.random() < self.ready_chance else 0
        if self.pending and self.pending[0][0] <= self.edge:
            _, deny, pa, write = self.pending.popleft()
            if not deny:
                key = (pa & ~7, write)
                self.allowed[key] = self.allowed.get(key, 0) + 1
            return self.ready, 1, deny
        return self.ready, 0, 0

    def take(self, pa, write):
        """Consume one allowed check of pa; False when the access was never allowed."""
        key = (pa & ~7, write)
        if not self.allowed.get(key):
            return False
        self.allowed[key] -= 1
        return True

    def on_reset(self, edge):
        self.pending.clear()
        self.allowed.clear()
        self.last_due = 0


@dataclass
class AtomicRecord:
    """One AtomicCompare as seen on the AW, W, R and B channels of a slice."""

    slice: int
    axi_id: int
    pa: int
    present_edge: int
    aw: dict
    aw_edge: int = None
    beats: list = field(default_factory=list)
    beat_edges: list = field(default_factory=list)
    w_first_edge: int = None
    land_edge: int = None
    original: int = None
    landed: bool = False
    lost: bool = False
    resp_r: int = RESP_OKAY
    resp_b: int = RESP_OKAY
    r_edge: int = None
    b_edge: int = None
    end_edge: int = None

    @property
    def compare(self):
        return self.beats[0] if self.beats else None

    @property
    def swap(self):
        return self.beats[1] if len(self.beats) > 1 else None

    @property
    def done(self):
        return self.r_edge is not None and self.b_edge is not None

    def __str__(self):
        text = f"slice {self.slice} id {self.axi_id} AtomicCompare at {self.pa:#x} presented {self.present_edge}"
        if self.land_edge is not None and self.original is not None:
            text += f" executed {self.land_edge}: {self.compare:#x} -> {self.swap:#x}, memory held {self.original:#x}"
        return text


class AxiMemory(uvm_component):
    """PTE reads with 60 to 120 cycles of latency, returned out of order, and AtomicCompare.

    AW and W are sampled at the pins with their own ready patterns, so every check of an
    AtomicCompare sees the exact cycle of each handshake.
    """

    # Keep the knobs of delay_atomic and stall at class level, so that a memory built without build_phase has them idle
    atomic_delays = ()
    r_stall_end = 0
    b_stall_end = 0

    def build_phase(self):
        self.index = ConfigDB().get(self, "", "slice")
        self.platform = ConfigDB().get(self, "", "platform")
        self.store = ConfigDB().get(self, "", "memory")
        self.dut = ConfigDB().get(self, "", "dut")
        self.rng = random.Random(ConfigDB().get(self, "", "seed") * 29 + self.index)
        self.min_latency = 60
        self.max_latency = 120
        self.aw_ready_chance = 0.7
        self.w_ready_chance = 0.7
        self.response_order = "random"
        self.scheduled = []
        self.id_due = {}
        self.sequence = 0
        self.reads = 0
        self.atomics = 0
        self.atomics_lost = 0
        self.atomic_log = []
        self.errors_sent = 0
        self.out_of_order = 0
        self.last_sent_order = -1
        self.outstanding = 0
        self.max_outstanding = 0
        self.max_ids_busy = 0
        self.errors = []
        self.read_log = []
        self.watch = {}
        self.before_atomic = {}
        self.atomic_listeners = []
        self.held = set()
        self.held_reads = []
        self.hold_all = False
        self.pmp = None
        self.edge = 0
        self.busy_ids = {}
        self.aw_current = None
        self.aw_ready = 0
        self.w_ready = 0
        self.w_pending = deque()
        self.w_beat = None
        self.executing = deque()

    def connect_phase(self):
        dut = self.dut
        prefix = f"m_axi{self.index}"
        bus = AxiBus.from_prefix(dut, prefix)
        clk = dut.clk
        self.ar_sink = AxiARSink(bus.read.ar, clk, dut.rst_n, reset_active_level=False)
        self.r_source = AxiRSource(bus.read.r, clk, dut.rst_n, reset_active_level=False)
        self.b_source = AxiBSource(bus.write.b, clk, dut.rst_n, reset_active_level=False)
        self.ar_sink.set_pause_generator(self.pause_pattern())
        self.pins = {name: getattr(dut, f"{prefix}_{name}") for name in
                     AW_FIELDS + W_FIELDS + ("awvalid", "awready", "wvalid", "wready", "arvalid", "arready", "arid",
                                             "rvalid", "rready", "rid", "bvalid", "bready", "bid")}
        self.drive_readies(0, 0)

    def pause_pattern(self):
        while True:
            yield self.rng.random() < 0.1

    def error(self, text):
        text = f"slice {self.index} edge {self.edge}: {text}"
        self.errors.append(text)
        self.logger.error(text)

    def sample(self, name):
        return read_int(self.pins[name])

    # Track IDs

    def claim_id(self, axi_id, kind, record=None):
        if axi_id in self.busy_ids:
            owner = self.busy_ids[axi_id][0]
            self.error(f"{kind} uses ID {axi_id}, which an outstanding {owner} still holds")
        self.busy_ids[axi_id] = (kind, record)
        self.max_ids_busy = max(self.max_ids_busy, len(self.busy_ids))
        if len(self.busy_ids) > MAX_OUTSTANDING:
            self.error(f"{len(self.busy_ids)} transactions outstanding, more than {MAX_OUTSTANDING}")

    def release_id(self, axi_id, kind):
        owner = self.busy_ids.get(axi_id)
        if owner is None or owner[0] != kind:
            self.error(f"{kind} response with ID {axi_id}, which no outstanding {kind} holds")
            return None
        if kind == "read" or owner[1].done:
            del self.busy_ids[axi_id]
        return owner[1]

    # Schedule responses

    def schedule(self, axi_id, data, resp, order_tag, channel="r", due=None):
        if due is None:
            due = self.edge + self.rng.randint(self.min_latency, self.max_latency) - 1

        # Keep one ID's responses in order, as AXI requires
        key = (channel, axi_id)
        due = max(due, self.id_due.get(key, 0) + 1)
        self.id_due[key] = due
        self.sequence += 1
        heapq.heappush(self.scheduled, (due, self.sequence, channel, axi_id, data, resp, order_tag))
        self.outstanding += 1
        self.max_outstanding = max(self.max_outstanding, self.outstanding)

    def response_code(self, pa):
        return self.platform.axi_error.get(pa >> 12, RESP_OKAY)

    # Serve reads

    def accept_read(self, ar):
        pa = int(ar.araddr)
        if int(ar.arlen) != 0 or int(ar.arsize) != 3 or int(ar.arburst) != BURST_INCR or pa & 7:
            self.error(f"read at {pa:#x} is not one aligned 8-byte INCR beat (len {int(ar.arlen)} "
                       f"size {int(ar.arsize)} burst {int(ar.arburst)})")
        if int(ar.arcache) != AXI_CACHE or int(ar.arprot) != AXI_PROT or int(ar.arlock) != 0:
            self.error(f"read at {pa:#x} has arcache {int(ar.arcache):#x} arprot {int(ar.arprot):#x} "
                       f"arlock {int(ar.arlock)}")
        if self.pmp is not None and not self.pmp.take(pa, 0):
            self.error(f"read at {pa:#x} was issued without an allowed PMA/PMP check")
        resp = self.response_code(pa)
        data = 0 if resp else self.store.read(pa, self.edge)
        self.reads += 1
        self.read_log.append((self.edge, pa))
        callback = self.watch.pop(pa, None)
        if callback is not None:
            callback(self.edge)
        if self.hold_all or pa in self.held:
            self.held_reads.append((pa, int(ar.arid), data, resp, self.reads))
            return
        self.schedule(int(ar.arid), data, resp, self.reads)

    def hold(self, pa):
        """Keep the R beat of every later read of pa until release."""
        self.held.add(pa)

    def release(self, pa):
        """Send the held reads of pa in the next cycle, with the data sampled at their AR."""
        self.held.discard(pa)
        keep = []
        for entry in self.held_reads:
            if entry[0] != pa:
                keep.append(entry)
                continue
            _, axi_id, data, resp, order_tag = entry
            self.schedule(axi_id, data, resp, order_tag, due=self.edge)
        self.held_reads = keep

    def hold_every(self):
        """Keep the R beat of every later read of this slice until release_every."""
        self.hold_all = True

    def release_every(self):
        """Send every held read in the next cycle, except those still held by address."""
        self.hold_all = False
        keep = []
        for entry in self.held_reads:
            if entry[0] in self.held:
                keep.append(entry)
                continue
            _, axi_id, data, resp, order_tag = entry
            self.schedule(axi_id, data, resp, order_tag, due=self.edge)
        self.held_reads = keep

    def stall(self, channel, cycles):
        """Send nothing on the R or B channel for the given number of cycles, then every beat that fell due."""
        name = f"{channel}_stall_end"
        setattr(self, name, max(getattr(self, name), self.edge + cycles))

    def stalled(self, channel):
        return self.edge < getattr(self, f"{channel}_stall_end")

    # Execute AtomicCompares

    def delay_atomic(self, r_cycles, b_cycles):
        """Answer the next AtomicCompare of this slice with R and B that many cycles after its AW transfer."""
        self.atomic_delays += ((r_cycles, b_cycles),)

    def store_before_atomic(self, pa, value):
        """Store value to pa just ahead of the next AtomicCompare to it, as another hart would."""
        self.before_atomic[pa & ~7] = value

    def check_aw(self, record):
        aw = record.aw
        pa = record.pa
        burst = BURST_WRAP if pa & 8 else BURST_INCR
        wrong = []
        if aw["awatop"] != ATOP_COMPARE:
            wrong.append(f"awatop {aw['awatop']:#x}")
        if pa & 7:
            wrong.append("unaligned awaddr")
        if aw["awlen"] != 1 or aw["awsize"] != 3:
            wrong.append(f"awlen {aw['awlen']} awsize {aw['awsize']}")
        if aw["awburst"] != burst:
            wrong.append(f"awburst {aw['awburst']} (address bit 3 needs {burst})")
        if aw["awlock"] != 0 or aw["awcache"] != AXI_CACHE or aw["awprot"] != AXI_PROT:
            wrong.append(f"awlock {aw['awlock']} awcache {aw['awcache']:#x} awprot {aw['awprot']:#x}")
        if wrong:
            self.error(f"write at {pa:#x} is not an AtomicCompare as specified: {', '.join(wrong)}")
        if self.pmp is not None and not self.pmp.take(pa, 1):
            self.error(f"AtomicCompare at {pa:#x} was issued without an allowed write check on the PMA/PMP port")

    def observe_aw(self):
        if not self.sample("awvalid"):
            if self.aw_current is not None:
                self.error(f"awvalid dropped before its handshake ({self.aw_current})")
                self.aw_current = None
            return
        fields = {name: self.sample(name) for name in AW_FIELDS}
        if self.aw_current is None:
            if self.w_pending:
                self.error(f"awvalid of a new AtomicCompare before both W beats of {self.w_pending[0]} were taken")
            record = AtomicRecord(self.index, fields["awid"], fields["awaddr"], self.edge, fields)
            self.claim_id(record.axi_id, "atomic", record)
            self.check_aw(record)
            self.aw_current = record
            self.w_pending.append(record)
            self.atomic_log.append(record)
            for listener in self.atomic_listeners:
                listener(record)
        elif fields != self.aw_current.aw:
            self.error(f"AW payload changed while awvalid was high without awready ({self.aw_current})")
        if self.aw_ready:
            self.aw_current.aw_edge = self.edge
            self.executing.append(self.aw_current)
            self.aw_current = None

    def observe_w(self):
        if not self.sample("wvalid"):
            if self.w_beat is not None:
                self.error("wvalid dropped before its handshake")
                self.w_beat = None
            return
        beat = {name: self.sample(name) for name in W_FIELDS}
        if self.w_beat is not None and beat != self.w_beat:
            self.error("W payload changed while wvalid was high without wready")
        self.w_beat = beat
        owner = next((record for record in self.w_pending if len(record.beats) < 2), None)
        if owner is None:
            self.error(f"W beat {beat['wdata']:#x} presented before the awvalid of its AtomicCompare")
            if self.w_ready:
                self.w_beat = None
            return
        if not owner.beats and owner.w_first_edge is None:
            owner.w_first_edge = self.edge
            if self.edge != owner.present_edge:
                self.error(f"first W beat of {owner} presented at edge {self.edge}, not with its first awvalid")
        if not self.w_ready:
            return
        self.w_beat = None
        index = len(owner.beats)
        if beat["wstrb"] != FULL_STROBE or beat["wlast"] != index:
            self.error(f"W beat {index} of {owner}: wstrb {beat['wstrb']:#x} wlast {beat['wlast']}, "
                       f"expected {FULL_STROBE:#x} and {index}")
        owner.beats.append(beat["wdata"])
        owner.beat_edges.append(self.edge)
        if len(owner.beats) == 2:
            self.w_pending.remove(owner)

    def execute_atomics(self):
        while self.executing and len(self.executing[0].beats) == 2:
            self.execute(self.executing.popleft())

    def execute(self, record):
        pa = record.pa & ~7
        record.land_edge = self.edge
        store = self.before_atomic.pop(pa, None)
        if store is not None:
            self.store.write(pa, store, self.edge)
        channel, resp = self.platform.atomic_error.get(pa >> 12, (None, RESP_OKAY))
        record.original = self.store.read(pa, self.edge)
        if resp == RESP_OKAY:
            if record.original == record.compare:
                if not legal_ad_update(record.compare, record.swap):
                    self.error(f"{record} is no A/D update of a leaf")
                self.store.write(pa, record.swap, self.edge)
                record.landed = True
            else:
                record.lost = True
                self.atomics_lost += 1
                bsw_coverage.sample_atomic({"result": "lost"})
            if record.landed:
                bsw_coverage.sample_atomic({"result": "landed"})
        else:
            record.resp_r = resp if channel == "r" else RESP_OKAY
            record.resp_b = resp if channel == "b" else RESP_OKAY
            bsw_coverage.sample_atomic_fault({"kind": f"{RESP_NAMES[resp]}-{channel}"})
        self.atomics += 1

        # Send R and B at the delays set for this AtomicCompare
        data = record.compare if resp != RESP_OKAY else record.original
        if self.atomic_delays:
            (r_delay, b_delay), self.atomic_delays = self.atomic_delays[0], self.atomic_delays[1:]
            self.schedule(record.axi_id, data, record.resp_r, None, "r", max(self.edge, record.aw_edge + r_delay - 1))
            self.schedule(record.axi_id, None, record.resp_b, None, "b", max(self.edge, record.aw_edge + b_delay - 1))
            return

        # Send R and B in the order asked for, or each after its own random delay
        r_due = self.edge + self.rng.randint(self.min_latency, self.max_latency) - 1
        b_due = self.edge + self.rng.randint(self.min_latency, self.max_latency) - 1
        if self.response_order == "r_first" and b_due <= r_due:
            b_due = r_due + self.rng.randint(1, 8)
        elif self.response_order == "b_first" and r_due <= b_due:
            r_due = b_due + self.rng.randint(1, 8)
        elif self.response_order == "same":
            b_due = r_due
        self.schedule(record.axi_id, data, record.resp_r, None, "r", r_due)
        self.schedule(record.axi_id, None, record.resp_b, None, "b", b_due)

    # Watch the response channels

    def observe_responses(self):
        if self.sample("rvalid"):
            if not self.sample("rready"):
                self.error("rready low outside reset")
            else:
                axi_id = self.sample("rid")
                kind = "atomic" if self.busy_ids.get(axi_id, ("read",))[0] == "atomic" else "read"
                if kind == "atomic":
                    record = self.busy_ids[axi_id][1]
                    record.r_edge = self.edge
                    self.finish(record)
                self.release_id(axi_id, kind)
        if self.sample("bvalid"):
            if not self.sample("bready"):
                self.error("bready low outside reset")
            else:
                axi_id = self.sample("bid")
                owner = self.busy_ids.get(axi_id)
                if owner is None or owner[0] != "atomic":
                    self.error(f"B response with ID {axi_id}, which no outstanding AtomicCompare holds")
                else:
                    owner[1].b_edge = self.edge
                    self.finish(owner[1])
                    self.release_id(axi_id, "atomic")

    def finish(self, record):
        if record.done:
            record.end_edge = self.edge
            order = "same-cycle" if record.r_edge == record.b_edge else "r-first"
            if record.b_edge < record.r_edge:
                order = "b-first"
            bsw_coverage.sample_atomic({"result": order})

    def observe_reads(self):
        if self.sample("arvalid") and self.sample("arready"):
            self.claim_id(self.sample("arid"), "read")

    def send_due(self, edge):
        stalled = []
        while self.scheduled and self.scheduled[0][0] <= edge:
            entry = heapq.heappop(self.scheduled)
            _, _, channel, axi_id, data, resp, order_tag = entry
            if edge < getattr(self, f"{channel}_stall_end"):
                stalled.append(entry)
                continue
            self.outstanding -= 1
            self.errors_sent += int(resp != RESP_OKAY)
            if channel == "b":
                self.b_source.send_nowait(AxiBTransaction(bid=axi_id, bresp=resp))
                continue
            if order_tag is not None:
                if order_tag < self.last_sent_order:
                    self.out_of_order += 1
                self.last_sent_order = max(self.last_sent_order, order_tag)
            self.r_source.send_nowait(AxiRTransaction(rid=axi_id, rdata=data, rresp=resp, rlast=1))
        for entry in stalled:
            heapq.heappush(self.scheduled, entry)

    def drive_readies(self, aw_ready, w_ready):
        self.aw_ready = aw_ready
        self.w_ready = w_ready
        self.pins["awready"].value = aw_ready
        self.pins["wready"].value = w_ready

    def tick(self, edge):
        self.edge = edge

        # Sample every handshake of this edge before answering
        self.observe_responses()
        self.observe_reads()
        self.observe_aw()
        self.observe_w()
        while not self.ar_sink.empty():
            self.accept_read(self.ar_sink.recv_nowait())
        self.execute_atomics()
        self.send_due(edge)

        # Draw the AW and W readies of the next cycle independently
        self.drive_readies(int(self.rng.random() < self.aw_ready_chance), int(self.rng.random() < self.w_ready_chance))

    def on_reset(self, edge):
        for record in self.atomic_log:
            if record.end_edge is None:
                record.end_edge = edge
        self.scheduled.clear()

        # Drop beats queued in the last cycle before reset, which cocotbext-axi keeps across its own reset
        self.r_source.clear()
        self.b_source.clear()
        self.ar_sink.clear()
        self.held.clear()
        self.held_reads.clear()
        self.hold_all = False
        self.id_due.clear()
        self.atomic_delays = ()
        self.r_stall_end = self.b_stall_end = 0
        self.busy_ids.clear()
        self.w_pending.clear()
        self.executing.clear()
        self.aw_current = None
        self.w_beat = None
        self.outstanding = 0
        self.drive_readies(0, 0)


class SliceAgent(uvm_component):
    """The memory-side models of one slice."""

    def build_phase(self):
        self.index = ConfigDB().get(self, "", "slice")
        ConfigDB().set(self, "*", "slice", self.index)
        self.memory = AxiMemory("memory", self)
        self.pmp = PmpChecker("pmp", self)

    def connect_phase(self):
        self.memory.pmp = self.pmp

    def on_reset(self, edge):
        self.memory.on_reset(edge)
        self.pmp.on_reset(edge)


@dataclass
class Guard:
    """A guest table page that software write-protected in the G-stage."""

    host_page: int
    gpa: int
    gpte_address: int
    vmid: int


class EdgeRuns:
    """The edges at which one level was high, kept as runs of consecutive edges."""

    def __init__(self):
        self.starts = []
        self.ends = []

    def add(self, edge):
        if self.ends and self.ends[-1] == edge - 1:
            self.ends[-1] = edge
        else:
            self.starts.append(edge)
            self.ends.append(edge)

    def last_up_to(self, edge):
        """Return the last edge at or before edge at which the level was high, or None."""
        index = bisect.bisect_right(self.starts, edge) - 1
        if index < 0:
            return None
        return min(self.ends[index], edge)

    def any_between(self, first, last):
        """Return whether the level was high at any edge from first to last."""
        index = bisect.bisect_right(self.starts, last) - 1
        return first <= last and index >= 0 and self.ends[index] >= first


class FenceHoldLog:
    """The edges with the aged hold raised and those with fence_ready high on some hart."""

    def __init__(self):
        self.hold = EdgeRuns()
        self.ready = EdgeRuns()

    def sample(self, edge, hold, ready):
        if hold:
            self.hold.add(edge)
        if ready:
            self.ready.add(edge)

    def held_back(self, accept_edge, edge):
        """Return whether the fences accepted by accept_edge were still held back by the aged hold at edge.

        The hold must have been raised at or after the acceptance, and fence_ready low on every hart from
        the last cycle of the hold up to edge. A turn that starts under the hold keeps the fence ports
        closed until it ends, so its AtomicCompares can rise after the hold has dropped.
        """
        last = self.hold.last_up_to(edge)
        return last is not None and last >= accept_edge and not self.ready.any_between(last + 1, edge)


class AtomicFenceCheck:
    """The rules of A/D updates against fences, judged from the logs at the end of a test."""

    def __init__(self, memory):
        self.memory = memory
        self.guards = []

    def guard(self, host_address, gpa, gpte_address, vmid):
        self.guards.append(Guard(host_address >> 12, gpa & ~0xFFF, gpte_address, vmid))

    def check(self, atomics, fences, resets=(), holds=None):
        """Judge the logs. holds is a FenceHoldLog, and without one the aged hold counts as never raised.

        The aged hold cannot be told apart at the ports from an A/D update that closes the fence ports while
        it waits, so the log reads the design's own hold (obs_aged_hold of the testbench wrapper). Only the
        exception for AtomicCompares that start under the hold depends on it.
        """
        if holds is None:
            holds = FenceHoldLog()
        errors = []
        for fence in fences:
            if fence.accept_edge is None:
                continue

            # Forbid an outstanding or completing AtomicCompare at acceptance
            for record in atomics:
                end = record.end_edge if record.end_edge is not None else 1 << 62
                if record.present_edge <= fence.accept_edge <= end:
                    errors.append(f"{fence} accepted at edge {fence.accept_edge} while {record} was outstanding "
                                  f"until edge {end}")

            # Forbid a start between acceptance and done, unless the fences are held back under the aged hold
            done = fence.done_edge
            if done is None:
                done = min((reset for reset in resets if reset > fence.accept_edge), default=1 << 62)
            for record in atomics:
                if not fence.accept_edge < record.present_edge < done:
                    continue
                if not holds.held_back(fence.accept_edge, record.present_edge):
                    errors.append(f"{record} started after the acceptance of {fence} at edge {fence.accept_edge} "
                                  f"and before its done at edge {done}, with the fences not held back by the "
                                  f"aged hold")
                    continue

                # Require an AtomicCompare started under the hold to complete before the done
                if fence.done_edge is not None and (record.end_edge is None or record.end_edge >= done):
                    errors.append(f"{record} started under the aged hold after the acceptance of {fence} at edge "
                                  f"{fence.accept_edge} and completed at edge {record.end_edge}, not before the "
                                  f"fence's done at edge {done}")
        errors += self.check_guards(atomics, fences)
        return errors

    def check_guards(self, atomics, fences):
        errors = []
        for guard in self.guards:
            protected = self.protected_since(guard)
            if protected is None:
                continue
            for fence in fences:
                if fence.done_edge is None or fence.accept_edge is None or fence.accept_edge < protected:
                    continue
                if not self.fence_covers(fence, guard):
                    continue
                for record in atomics:
                    if record.landed and record.pa >> 12 == guard.host_page and record.land_edge > fence.done_edge:
                        errors.append(f"{record} landed on a guest table page write-protected at edge {protected} "
                                      f"after the done of {fence} at edge {fence.done_edge}")
        return errors

    def protected_since(self, guard):
        """Return the cycle from which the G-stage leaf no longer allows writes to the page, or None."""
        last_writable_end = None
        for version in self.memory.versions(guard.gpte_address):
            value = version.value
            needed = PTE_V | PTE_W | PTE_U
            writable = (value & needed) == needed and pte_ppn(value) == guard.host_page
            if writable:
                last_writable_end = version.end
        return last_writable_end

    @staticmethod
    def fence_covers(fence, guard):
        if fence.kind not in (FENCE_HFENCE_GVMA, FENCE_HINVAL_GVMA):
            return False
        if not fence.rs2_x0 and (fence.rs2 & 0x3FFF) != guard.vmid:
            return False
        if not fence.rs1_x0 and ((fence.rs1 << 2) & ~0xFFF) != guard.gpa:
            return False
        return True
