"""Top-level environment and base test"""

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from pyuvm import ConfigDB, uvm_env, uvm_test

from . import bsw_coverage, bsw_trace
from .bsw_config import FULL_SIZE, SMALL_SIZE, BswConfig
from .bsw_core import CoreAgent, CoreRequest, RandomRequestSeq, RequestListSeq
from .bsw_hart import ContextWrite, FenceCommand, HartAgent, HartItemSeq
from .bsw_memory import AtomicFenceCheck, FenceHoldLog, Platform, SliceAgent
from .bsw_pins import TopPins, read_int

CLOCK_NS = 2


class BswEnv(uvm_env):
    def build_phase(self):
        self.cfg = ConfigDB().get(self, "", "cfg")
        self.pins = TopPins("pins", self)
        self.cores = []
        for port in range(self.cfg.num_l1):
            ConfigDB().set(self, f"core{port}", "port", port)
            self.cores.append(CoreAgent(f"core{port}", self))
        self.harts = []
        for hart in range(self.cfg.num_harts):
            ConfigDB().set(self, f"hart{hart}", "hart", hart)
            self.harts.append(HartAgent(f"hart{hart}", self))
        self.slices = []
        for index in range(self.cfg.num_slices):
            ConfigDB().set(self, f"slice{index}", "slice", index)
            self.slices.append(SliceAgent(f"slice{index}", self))
        scoreboard_class = ConfigDB().get(self, "", "scoreboard_class")
        self.scoreboard = scoreboard_class("scoreboard", self) if scoreboard_class else None
        self.atomic_check = AtomicFenceCheck(ConfigDB().get(self, "", "memory"))
        self.fence_holds = FenceHoldLog()

    def connect_phase(self):
        self.pins.cores = self.cores
        self.pins.harts = self.harts
        self.pins.slices = self.slices
        self.pins.edge_hooks.append(self.sample_holds)
        self.tracer = bsw_trace.attach(self)
        if self.scoreboard is None:
            return
        for core in self.cores:
            core.monitor.request_ap.connect(self.scoreboard.request_export)
            core.monitor.response_ap.connect(self.scoreboard.response_export)
        for hart in self.harts:
            hart.monitor.context_ap.connect(self.scoreboard.context_export)
            hart.monitor.fence_ap.connect(self.scoreboard.fence_export)
        self.pins.edge_hooks.append(self.scoreboard.edge)
        self.pins.reset_listeners.append(self.scoreboard)

    def errors(self):
        found = list(self.pins.errors)
        for core in self.cores:
            found += core.monitor.errors
        for hart in self.harts:
            found += hart.monitor.errors
        for slice_agent in self.slices:
            found += slice_agent.memory.errors
        found += self.atomic_check.check(self.atomics(), self.fence_items(), self.pins.reset_edges, self.fence_holds)
        if self.scoreboard is not None:
            found += self.scoreboard.errors
            found += self.scoreboard.check_atomics(self.atomics())
        return found

    def sample_holds(self, edge):
        # Read the design's aged hold, which the ports do not show
        if not self.pins.in_reset:
            self.fence_holds.sample(edge, read_int(self.pins.dut.obs_aged_hold), self.pins.fence_ready.sample())

    def atomics(self):
        return [record for slice_agent in self.slices for record in slice_agent.memory.atomic_log]

    def fence_items(self):
        return [item for hart in self.harts for item in hart.driver.issued_fences]


def build_sizes():
    """Return the sizes the simulator was built with."""
    name = os.environ.get("BSW_SIZE", "small")
    return FULL_SIZE if name == "full" else SMALL_SIZE


class BswBaseTest(uvm_test):
    """Clock, reset, convenience calls and the final checks shared by every top-level test."""

    # BSW_SEED chooses the seed of a sweep outside CI
    seed = int(os.environ.get("BSW_SEED", "1"))
    timeout_edges = 200000
    scoreboard_class = None

    def build_phase(self):
        self.dut = cocotb.top
        self.cfg = BswConfig(build_sizes())
        self.rng = random.Random(self.seed)
        self.platform = Platform()
        self.memory = self.make_memory()
        ConfigDB().set(None, "*", "dut", self.dut)
        ConfigDB().set(None, "*", "cfg", self.cfg)
        ConfigDB().set(None, "*", "seed", self.seed)
        ConfigDB().set(None, "*", "platform", self.platform)
        ConfigDB().set(None, "*", "memory", self.memory)
        ConfigDB().set(None, "*", "scoreboard_class", self.scoreboard_class)
        self.env = BswEnv("env", self)

    def make_memory(self):
        raise NotImplementedError

    def end_of_elaboration_phase(self):
        self.apb = ApbMaster(ApbBus.from_prefix(self.dut, "s_apb"), self.dut.clk)
        self.apb.return_int = True

    # clock and reset
    async def start(self, reset_edges=5):
        # Drop reset before the first clock edge, so the flops leave their random state asynchronously
        # and the checkers never sample random inputs.
        self.dut.rst_n.value = 1
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(CLOCK_NS / 4, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        await ClockCycles(self.dut.clk, reset_edges)
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def reset(self, edges=4):
        """Assert reset asynchronously mid-cycle and release it after a number of edges."""
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, edges)
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_n.value = 1

    @property
    def edge(self):
        return self.env.pins.edge

    async def edges(self, count):
        await ClockCycles(self.dut.clk, count)

    # translation ports
    def core(self, port):
        return self.env.cores[port]

    async def translate(self, port, va, timeout=5000, **fields):
        """Send one request and return it once answered."""
        item = CoreRequest(va=va, **fields)
        await RequestListSeq(items=[item]).start(self.core(port).sequencer)
        await self.wait_answer(item, timeout)
        return item

    def send(self, port, items):
        """Queue requests without waiting for their answers."""
        cocotb.start_soon(RequestListSeq(items=items).start(self.core(port).sequencer))
        return items

    async def wait_answer(self, item, timeout=5000):
        await First(item.answered.wait(), ClockCycles(self.dut.clk, timeout))
        if not item.answered.is_set():
            raise AssertionError(f"no response within {timeout} cycles: {item}")

    def random_traffic(self, port, count, addresses, **kwargs):
        sequence = RandomRequestSeq(count=count, addresses=addresses,
                                    rng=random.Random(self.rng.randrange(1 << 30)), **kwargs)
        task = cocotb.start_soon(sequence.start(self.core(port).sequencer))
        return sequence, task

    # context and fences
    async def write_context(self, hart, sel, data):
        item = ContextWrite(sel=sel, data=data)
        await HartItemSeq(items=[item]).start(self.env.harts[hart].sequencer)
        await item.accepted.wait()
        return item

    async def fence(self, hart, kind, rs1=0, rs2=0, rs1_x0=True, rs2_x0=True, virt=0, vmid=0, wait=True):
        item = FenceCommand(kind=kind, rs1=rs1, rs2=rs2, rs1_x0=rs1_x0, rs2_x0=rs2_x0, virt=virt, vmid=vmid)
        await HartItemSeq(items=[item]).start(self.env.harts[hart].sequencer)
        if wait:
            await self.wait_fence(item)
        return item

    async def wait_fence(self, item, timeout=5000):
        await First(item.done.wait(), ClockCycles(self.dut.clk, timeout))
        if not item.done.is_set():
            raise AssertionError(f"fence not done within {timeout} cycles: {item}")

    # registers
    async def reg_write(self, address, value):
        await self.apb.write(address, value)

    async def reg_read(self, address, error_expected=False):
        return await self.apb.read(address, error_expected=error_expected)

    # end of test
    async def drain(self, timeout=20000):
        """Wait until every port is idle and every fence is done."""
        for _ in range(timeout // 16):
            busy = [core.port for core in self.env.cores if not core.idle]
            busy += [f"hart{hart.hart}" for hart in self.env.harts if hart.monitor.waiting]
            if not busy:
                return
            await ClockCycles(self.dut.clk, 16)
        raise AssertionError(f"traffic did not drain within {timeout} cycles: {busy}")

    def check(self):
        errors = self.env.errors()
        for text in errors[:20]:
            self.logger.error(text)
        assert not errors, f"{len(errors)} errors"

    def summary(self):
        issued = sum(core.driver.issued for core in self.env.cores)
        answered = sum(core.driver.answered for core in self.env.cores)
        reads = sum(slice_agent.memory.reads for slice_agent in self.env.slices)
        reordered = sum(slice_agent.memory.out_of_order for slice_agent in self.env.slices)
        self.logger.info(f"{issued} requests, {answered} responses, {reads} memory reads "
                         f"({reordered} returned out of order) in {self.edge} edges")

    async def scenario(self):
        raise NotImplementedError

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.scenario()
        self.summary()
        bsw_coverage.export(Path.cwd() / f"coverage_{type(self).__name__}.xml", self.logger)
        self.check()
        self.drop_objection()
