"""Base test with page-table images and the reference model"""

import os
from pathlib import Path

from cocotb.triggers import ClockCycles

from model.memory import Memory
from model.pagetable import (
    MODE_SV39,
    SIZE_4K,
    GuestSpace,
    PageAllocator,
    PageTable,
    PhysicalSpace,
    make_envcfg,
)

from .bsw_config import (
    CTX_HENVCFG,
    CTX_HGATP,
    CTX_MENVCFG,
    CTX_SATP,
    CTX_VSATP,
    REG_BCAST_EN,
    REG_SPACE,
)
from .bsw_coverage import sample_reset
from .bsw_env import BswBaseTest
from .bsw_scoreboard import BswScoreboard

TABLE_PPNS = (0x80000, 0x8FFFF)
DATA_PPNS = (0x100000, 0x3FFFFF)


def record_target(line):
    """Append a target line to targets.txt in the build folder, which make test prints at its end."""
    root = Path(os.environ.get("BSW_BUILD_DIR", Path(__file__).resolve().parents[2] / "build"))
    root.mkdir(parents=True, exist_ok=True)
    with (root / "targets.txt").open("a") as targets:
        targets.write(line + "\n")


class TopTest(BswBaseTest):
    scoreboard_class = BswScoreboard

    def make_memory(self):
        self.table_pages = PageAllocator(*TABLE_PPNS)
        self.data_pages = PageAllocator(*DATA_PPNS)
        self.failures = []
        return Memory()

    @property
    def scoreboard(self):
        return self.env.scoreboard

    def expect(self, condition, text):
        if not condition:
            self.failures.append(text)
            self.logger.error(text)

    def check(self):
        self.env.pins.errors += [f"test: {text}" for text in self.failures]
        self.failures = []
        self.logger.info(f"scoreboard checked {self.scoreboard.checked} responses "
                         f"({self.scoreboard.faults} faults), {len(self.scoreboard.fence_log)} fences done")
        super().check()

    def now(self):
        """Cycle from which a store made now is visible to the next AXI read."""
        return self.edge + 1

    # page-table images
    def single_table(self, mode=MODE_SV39):
        return PageTable(PhysicalSpace(self.memory, self.table_pages), mode)

    def gstage_table(self, mode=MODE_SV39):
        return PageTable(PhysicalSpace(self.memory, self.table_pages), mode, gstage=True)

    def guest_table(self, mode, gstage, guest_pages):
        return PageTable(GuestSpace(self.memory, gstage, guest_pages, self.table_pages), mode)

    def data_page(self, size_bytes=4096):
        pages = max(1, size_bytes >> 12)
        return self.data_pages.alloc(pages, align=pages) << 12

    # context
    async def set_context(self, hart, satp=None, vsatp=None, hgatp=None, menvcfg=None, henvcfg=None):
        for sel, value in ((CTX_MENVCFG, menvcfg), (CTX_HENVCFG, henvcfg), (CTX_HGATP, hgatp),
                           (CTX_VSATP, vsatp), (CTX_SATP, satp)):
            if value is not None:
                await self.write_context(hart, sel, value)
        await ClockCycles(self.dut.clk, 2)

    async def set_envcfg(self, hart, adue=0, pbmte=0):
        value = make_envcfg(adue, pbmte)
        await self.set_context(hart, menvcfg=value, henvcfg=value)

    # registers seen by the scoreboard
    async def set_broadcast(self, mask):
        await self.reg_write(REG_BCAST_EN, mask)
        await ClockCycles(self.dut.clk, 1)
        self.scoreboard.bcast_enable = mask

    async def set_space(self, values):
        word = sum(value << (3 * hart) for hart, value in enumerate(values))
        await self.reg_write(REG_SPACE, word)
        await ClockCycles(self.dut.clk, 1)

    # a small Sv39 image shared by the traffic tests
    async def map_identity_sv39(self, pages=48):
        if not hasattr(self, "sv39"):
            self.sv39 = self.single_table(MODE_SV39)
            self.sv39_pages = []
            for index in range(pages):
                va = 0x4000_0000 + index * 0x1000 + (index // 8) * 0x20_0000
                self.sv39.map(va, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1, a=1, d=1)
                self.sv39_pages.append(va)
        for hart in range(self.cfg.num_harts):
            await self.write_context(hart, CTX_SATP, self.sv39.atp(1))
        await ClockCycles(self.dut.clk, 2)

    def sample_reset(self, busy):
        sample_reset({"busy": busy})

    async def stop_traffic(self, sequences):
        for sequence, _ in sequences:
            sequence.stopped = True
        for _, task in sequences:
            await task

    async def run_batch(self, pairs, timeout=30000):
        """Send many requests at once and wait for all their answers."""
        by_port = {}
        for port, item in pairs:
            by_port.setdefault(port, []).append(item)
        for port, items in by_port.items():
            self.send(port, items)
        for _, item in pairs:
            await self.wait_answer(item, timeout)
        return [item for _, item in pairs]
