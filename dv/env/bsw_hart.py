"""Context and fence agent of one hart"""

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

from .bsw_config import (
    CTX_HENVCFG,
    CTX_HGATP,
    CTX_MENVCFG,
    CTX_SATP,
    CTX_VSATP,
    FENCE_HFENCE_GVMA,
    FENCE_HINVAL_GVMA,
    FENCE_NAMES,
)

CONTEXT_NAMES = {CTX_SATP: "satp", CTX_VSATP: "vsatp", CTX_HGATP: "hgatp", CTX_MENVCFG: "menvcfg",
                 CTX_HENVCFG: "henvcfg"}


class ContextWrite(uvm_sequence_item):
    def __init__(self, name="context_write", sel=CTX_SATP, data=0):
        super().__init__(name)
        self.sel = sel
        self.data = data
        self.accept_edge = None
        self.accepted = Event()

    def row(self):
        return (self.sel, self.data)

    def __str__(self):
        return f"{CONTEXT_NAMES.get(self.sel, self.sel)} = {self.data:#x}"


class FenceCommand(uvm_sequence_item):
    def __init__(self, name="fence", kind=0, rs1=0, rs2=0, rs1_x0=True, rs2_x0=True, virt=0, vmid=0, gap=0):
        super().__init__(name)
        self.kind = kind
        self.rs1 = rs1
        self.rs2 = rs2
        self.rs1_x0 = int(bool(rs1_x0))
        self.rs2_x0 = int(bool(rs2_x0))
        self.virt = virt
        self.vmid = vmid
        self.gap = gap
        self.hart = None
        self.present_edge = None
        self.accept_edge = None
        self.done_edge = None
        self.done = Event()

    def row(self):
        return (self.kind, self.rs1, self.rs2, self.rs1_x0, self.rs2_x0, self.virt, self.vmid)

    @property
    def latency(self):
        return self.done_edge - self.accept_edge

    def __str__(self):
        rs1 = "x0" if self.rs1_x0 else f"{self.rs1:#x}"
        rs2 = "x0" if self.rs2_x0 else f"{self.rs2:#x}"
        text = f"hart {self.hart} {FENCE_NAMES[self.kind]} {rs1}, {rs2} v {self.virt} vmid {self.vmid}"
        if self.kind in (FENCE_HFENCE_GVMA, FENCE_HINVAL_GVMA) and not self.rs1_x0:
            text += f" (gpa {self.rs1 << 2:#x})"
        return text


class HartDriver(uvm_driver):
    """Drives the context and fence ports of one hart from one sequencer."""

    def build_phase(self):
        self.hart = ConfigDB().get(self, "", "hart")
        self.contexts = deque()
        self.fences = deque()
        self.context = None
        self.fence = None
        self.space = Event()
        self.issued_fences = []

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            if isinstance(item, FenceCommand):
                item.hart = self.hart
                self.fences.append(item)
                self.issued_fences.append(item)
            else:
                self.contexts.append(item)
            self.seq_item_port.item_done()
            while len(self.fences) >= 4 or len(self.contexts) >= 2:
                self.space.clear()
                await self.space.wait()

    def next_drive(self, in_reset):
        if self.context is None and self.contexts:
            self.context = self.contexts.popleft()
            self.space.set()
        if self.fence is None and self.fences:
            head = self.fences[0]
            if head.gap > 0:
                head.gap -= 1
            else:
                self.fence = self.fences.popleft()
                self.space.set()
        return self.context, self.fence

    def context_accepted(self, edge):
        self.context.accept_edge = edge
        self.context.accepted.set()
        self.context = None

    def fence_accepted(self, edge):
        self.fence.accept_edge = edge
        self.fence = None

    def on_reset(self, edge):
        if self.fence is not None:
            self.fence.present_edge = None


class HartMonitor(uvm_monitor):
    """Publishes context writes, fence acceptance and fence done in edge order."""

    def build_phase(self):
        self.hart = ConfigDB().get(self, "", "hart")
        self.context_ap = uvm_analysis_port("context_ap", self)
        self.fence_ap = uvm_analysis_port("fence_ap", self)
        self.waiting = deque()
        self.errors = []
        self.driver = None

    def context_written(self, edge, row):
        self.context_ap.write(dict(row, hart=self.hart, edge=edge))

    def fence_accepted(self, edge, row):
        item = self.driver.fence
        item.accept_edge = edge
        self.waiting.append(item)
        self.fence_ap.write(("accept", item))

    def fence_done(self, edge):
        if not self.waiting:
            text = f"edge {edge} hart {self.hart}: fence_done without an accepted fence"
            self.errors.append(text)
            self.logger.error(text)
            return
        item = self.waiting.popleft()
        item.done_edge = edge
        self.fence_ap.write(("done", item))
        item.done.set()

    def on_reset(self, edge):
        for item in self.waiting:
            item.done.set()
        self.waiting.clear()


class HartAgent(uvm_agent):
    def build_phase(self):
        self.hart = ConfigDB().get(self, "", "hart")
        ConfigDB().set(self, "*", "hart", self.hart)
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = HartDriver("driver", self)
        self.monitor = HartMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.driver = self.driver

    def on_reset(self, edge):
        self.driver.on_reset(edge)
        self.monitor.on_reset(edge)


class HartItemSeq(uvm_sequence):
    """Sends context writes and fences in order."""

    def __init__(self, name="hart_items", items=()):
        super().__init__(name)
        self.items = list(items)

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)
