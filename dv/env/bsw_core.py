"""Core agent of one translation port"""

import random
from collections import deque

from cocotb.triggers import Event
from pyuvm import (
    ConfigDB,
    uvm_agent,
    uvm_analysis_port,
    uvm_driver,
    uvm_monitor,
    uvm_sequence,
    uvm_sequence_item,
    uvm_sequencer,
)

from .bsw_config import ACC_EXEC, ACC_READ, ACC_WRITE, CAUSE_NAMES, PRIV_S, PRIV_U

NUM_IDS = 16
MAX_STALL = 16


class CoreRequest(uvm_sequence_item):
    """One translation request and, once answered, its response."""

    def __init__(self, name="core_request", va=0, priv=PRIV_S, acc=ACC_READ, virt=0, sum_bit=0, mxr=0,
                 vsum=0, vmxr=0, hlv=0, hlvx=0, gap=0):
        super().__init__(name)
        self.va = va
        self.priv = priv
        self.acc = acc
        self.virt = virt
        self.sum = sum_bit
        self.mxr = mxr
        self.vsum = vsum
        self.vmxr = vmxr
        self.hlv = hlv
        self.hlvx = hlvx
        self.gap = gap
        self.port = None
        self.id = None
        self.present_edge = None
        self.accept_edge = None
        self.valid_edge = None
        self.response_edge = None
        self.response = None
        self.answered = Event()

    def request_row(self):
        return (self.id, self.va, self.priv, self.acc, self.virt, self.sum, self.mxr, self.vsum, self.vmxr,
                self.hlv, self.hlvx)

    @property
    def latency(self):
        """Edges from acceptance to the first edge the response was valid."""
        return self.valid_edge - self.accept_edge

    def __str__(self):
        acc = {ACC_READ: "r", ACC_WRITE: "w", ACC_EXEC: "x"}.get(self.acc, "?")
        text = f"port {self.port} id {self.id} va {self.va:#x} priv {self.priv} acc {acc} v {self.virt}"
        if self.hlv:
            text += " hlv"
        if self.hlvx:
            text += " hlvx"
        if self.response is not None:
            text += " -> " + format_response(self.response)
        return text


def format_response(rsp):
    if rsp["fault"]:
        text = f"fault {CAUSE_NAMES.get(rsp['cause'], rsp['cause'])}"
        if rsp["cause"] in (20, 21, 23):
            text += f" gpa {rsp['gpa']:#x} implicit {rsp['implicit']}/{rsp['implicit_write']}"
        return text
    return f"pa {rsp['pa']:#x} pbmt {rsp['pbmt']}"


class CoreDriver(uvm_driver):
    """Presents requests with random gaps and holds the response port with random stalls."""

    # Cycle from which a hold of hold_ready lets trsp_ready rise again
    hold_until = 0

    def build_phase(self):
        self.port = ConfigDB().get(self, "", "port")
        self.rng = random.Random(ConfigDB().get(self, "", "seed") * 131 + self.port)
        self.stall_chance = 0.3
        self.max_stall = MAX_STALL
        self.queue = deque()
        self.space = Event()
        self.current = None
        self.outstanding = {}
        self.free_ids = deque(range(NUM_IDS))
        self.stall = 0
        self.edge = 0
        self.issued = 0
        self.answered = 0

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            item.port = self.port
            self.queue.append(item)
            self.seq_item_port.item_done()
            while len(self.queue) >= 2:
                self.space.clear()
                await self.space.wait()

    def set_max_stall(self, cycles):
        self.max_stall = cycles
        self.stall = min(self.stall, cycles)

    def hold_ready(self, cycles):
        """Keep trsp_ready low for the given number of cycles from the next one, on top of the random stalls."""
        self.hold_until = max(self.hold_until, self.edge + cycles)

    def new_stall(self):
        if self.max_stall and self.rng.random() < self.stall_chance:
            self.stall = self.rng.randint(1, self.max_stall)
        else:
            self.stall = 0

    def next_drive(self, in_reset):
        if self.current is None and self.queue and self.free_ids:
            head = self.queue[0]
            if head.gap > 0 and not in_reset:
                head.gap -= 1
            elif head.gap <= 0:
                self.current = self.queue.popleft()
                self.current.id = self.free_ids.popleft()
                self.current.present_edge = self.edge
                self.space.set()
        return self.current, self.stall == 0 and self.edge >= self.hold_until

    def request_accepted(self, edge):
        item = self.current
        item.accept_edge = edge
        self.outstanding[item.id] = item
        self.current = None
        self.issued += 1

    def response_seen(self, edge, row, taken):
        self.edge = edge
        item = self.outstanding.get(row["id"])
        if item is not None and item.valid_edge is None:
            item.valid_edge = edge
        if not taken:
            self.stall = max(0, self.stall - 1)
            return
        if item is None:
            return
        del self.outstanding[row["id"]]
        self.free_ids.append(row["id"])
        item.response_edge = edge
        item.response = row
        self.answered += 1
        item.answered.set()
        self.new_stall()

    def on_reset(self, edge):
        for item in self.outstanding.values():
            item.response = None
            item.answered.set()
        self.outstanding.clear()
        self.free_ids = deque(range(NUM_IDS))
        if self.current is not None:
            self.free_ids.remove(self.current.id)
        self.stall = 0


class CoreMonitor(uvm_monitor):
    """Turns accepted requests and taken responses into transactions."""

    def build_phase(self):
        self.port = ConfigDB().get(self, "", "port")
        self.request_ap = uvm_analysis_port("request_ap", self)
        self.response_ap = uvm_analysis_port("response_ap", self)
        self.pending = {}
        self.errors = []

    def error(self, edge, text):
        text = f"edge {edge} port {self.port}: {text}"
        self.errors.append(text)
        self.logger.error(text)

    def request_accepted(self, edge, row):
        if row["id"] in self.pending:
            self.error(edge, f"request ID {row['id']} reused while outstanding")
        record = dict(row, port=self.port, accept_edge=edge)
        self.pending[row["id"]] = record
        self.request_ap.write(record)

    def response_seen(self, edge, row, taken):
        record = self.pending.get(row["id"])
        if record is None:
            self.error(edge, f"response with ID {row['id']} that has no outstanding request")
            return
        if not taken:
            return
        del self.pending[row["id"]]
        self.response_ap.write((record, dict(row, response_edge=edge)))

    def on_reset(self, edge):
        self.pending.clear()


class CoreAgent(uvm_agent):
    def build_phase(self):
        self.port = ConfigDB().get(self, "", "port")
        ConfigDB().set(self, "*", "port", self.port)
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = CoreDriver("driver", self)
        self.monitor = CoreMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)

    def on_reset(self, edge):
        self.driver.on_reset(edge)
        self.monitor.on_reset(edge)

    @property
    def idle(self):
        return self.driver.current is None and not self.driver.queue and not self.driver.outstanding


class RequestListSeq(uvm_sequence):
    """Sends a fixed list of requests in order."""

    def __init__(self, name="request_list", items=()):
        super().__init__(name)
        self.items = list(items)

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


class RandomRequestSeq(uvm_sequence):
    """Random requests over a list of addresses with random gaps and access types."""

    def __init__(self, name="random_requests", count=100, addresses=(), rng=None, max_gap=3, privs=(PRIV_S, PRIV_U),
                 accs=(ACC_READ, ACC_WRITE), virt=0, sum_bit=1, mxr=0, vsum=1, vmxr=0, offset=True):
        super().__init__(name)
        self.count = count
        self.addresses = list(addresses)
        self.rng = rng or random.Random(1)
        self.max_gap = max_gap
        self.privs = privs
        self.accs = accs
        self.virt = virt
        self.sum_bit = sum_bit
        self.mxr = mxr
        self.vsum = vsum
        self.vmxr = vmxr
        self.offset = offset
        self.sent = []
        self.stopped = False

    async def body(self):
        for _ in range(self.count):
            if self.stopped:
                break
            va = self.rng.choice(self.addresses)
            if self.offset:
                va |= self.rng.randrange(0, 4096, 8)
            gap = 0 if self.rng.random() < 0.5 else self.rng.randint(1, self.max_gap) if self.max_gap else 0
            item = CoreRequest(va=va, priv=self.rng.choice(self.privs), acc=self.rng.choice(self.accs),
                               virt=self.virt, sum_bit=self.sum_bit, mxr=self.mxr, vsum=self.vsum, vmxr=self.vmxr,
                               gap=gap)
            await self.start_item(item)
            await self.finish_item(item)
            self.sent.append(item)
