"""Top-level case run on the synthesized netlist"""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from model.pagetable import MODE_SV39, SIZE_4K, PageAllocator
from env.bsw_config import DEFS, FENCE_SFENCE_VMA, PRIV_S, RESPONSE_FIELDS
from env.bsw_tests import TopTest

CONTROLS = ("treq_ready", "trsp_valid", "ctx_ready", "fence_ready", "fence_done", "pmp_req_valid", "s_apb_pready")
AXI_CONTROLS = ("arvalid", "rready", "awvalid", "wvalid", "bready")
AXI_PAYLOADS = {
    "arvalid": ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot"),
    "awvalid": ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awatop"),
    "wvalid": ("wdata", "wstrb", "wlast"),
}


def known(handle, index=0, width=None):
    """Tell whether a port, or the field of one port in a packed vector, holds only 0 and 1."""
    text = str(handle.value)
    if width is not None:
        text = text[len(text) - (index + 1) * width:len(text) - index * width]
    return set(text) <= {"0", "1"}


def bit_set(handle, index):
    text = str(handle.value)
    return text[len(text) - 1 - index] == "1"


class GateTest(TopTest):
    """Top-level test that also fails on an unknown control output or on unknown data under a valid.

    The testbench resolves X to zero when it reads whole vectors, because the data of an idle
    port can hold X in the netlist. The watcher below checks each cycle that no output that matters
    is unknown.
    """

    async def watch_unknown(self):
        dut, cfg = self.dut, self.cfg
        self.watched = 0
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            self.watched += 1
            found = [name for name in CONTROLS if not known(getattr(dut, name))]
            for index in range(cfg.num_slices):
                for name in AXI_CONTROLS:
                    if not known(getattr(dut, f"m_axi{index}_{name}")):
                        found.append(f"m_axi{index}_{name}")
                for valid, payload in AXI_PAYLOADS.items():
                    handle = getattr(dut, f"m_axi{index}_{valid}")
                    if known(handle) and bit_set(handle, 0):
                        found += [f"m_axi{index}_{name}" for name in payload
                                  if not known(getattr(dut, f"m_axi{index}_{name}"))]
                if known(dut.pmp_req_valid) and bit_set(dut.pmp_req_valid, index):
                    if not known(dut.pmp_req_pa, index, DEFS["BSW_PA_W"]) or not known(dut.pmp_req_write, index, 1):
                        found.append(f"pmp_req slice {index}")
            if known(dut.trsp_valid):
                for port in range(cfg.num_l1):
                    if bit_set(dut.trsp_valid, port):
                        found += [f"trsp_{name} port {port}" for name, width in RESPONSE_FIELDS
                                  if not known(getattr(dut, f"trsp_{name}"), port, width)]
            if known(dut.s_apb_pready) and bit_set(dut.s_apb_pready, 0):
                found += [name for name in ("s_apb_prdata", "s_apb_pslverr") if not known(getattr(dut, name))]
            if found:
                self.expect(False, f"unknown outputs at edge {self.edge}: {', '.join(found[:8])}")

    async def run_watched(self):
        # Answer every memory read after a fixed 4 cycles, because the netlist simulates a few cycles a second
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency = slice_agent.memory.max_latency = 4
        cocotb.start_soon(self.watch_unknown())
        await self.steps()
        self.logger.info(f"no unknown output in {self.watched} cycles after reset")
        self.expect(self.watched > 0, "the unknown-output watcher saw no cycle")

    async def scenario(self):
        await self.run_watched()


@pyuvm.test()
class WalksHitAndFence(GateTest):
    """A single-stage walk, an L1 hit, a nested walk, and a by-address fence after a remap."""

    async def steps(self):
        # Walk a single-stage Sv39 page on hart 0, then hit it
        table = self.single_table(MODE_SV39)
        page = table.map(0x1234_5000, self.data_page(), SIZE_4K, r=1, w=1, u=0)
        await self.set_context(0, satp=table.atp(1))
        walk = await self.translate(0, page.va | 0x008, priv=PRIV_S)
        hit = await self.translate(0, page.va | 0x010, priv=PRIV_S)
        self.logger.info(f"single-stage walk {walk.latency} cycles, L1 hit {hit.latency} cycles")
        for item in (walk, hit):
            want = page.translate(item.va)
            self.expect(not item.response["fault"] and item.response["pa"] == want,
                        f"single stage: {item}, expected pa {want:#x}")
        self.expect(hit.latency == 2, f"L1 hit latency {hit.latency}, expected 2")

        # Walk Sv39 over Sv39x4 on hart 1
        gstage = self.gstage_table(MODE_SV39)
        guest = self.guest_table(MODE_SV39, gstage, PageAllocator(0x10, 0xFFFFF))
        gpa = 0x4_5000
        guest.map(0x7654_3000, gpa, SIZE_4K, r=1, w=1, u=0)
        host = gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, u=1)
        await self.set_context(1, vsatp=guest.atp(5), hgatp=gstage.atp(2))
        nested = await self.translate(2, 0x7654_3018, priv=PRIV_S, virt=1)
        want = host.translate(gpa | 0x018)
        self.logger.info(f"nested walk {nested.latency} cycles")
        self.expect(not nested.response["fault"] and nested.response["pa"] == want,
                    f"nested: {nested}, expected pa {want:#x}")

        # Remap the single-stage page, fence it by address and translate again
        new_pa = self.data_page()
        table.remap(page, self.now(), pa=new_pa)
        await self.edges(1)
        fence = await self.fence(0, FENCE_SFENCE_VMA, rs1=page.va, rs1_x0=False)
        after = await self.translate(0, page.va | 0x020, priv=PRIV_S)
        self.logger.info(f"fence done {fence.latency} cycles after acceptance, then {after}")
        self.expect(not after.response["fault"] and after.response["pa"] >> 12 == new_pa >> 12,
                    f"after the fence: {after}, expected pa in page {new_pa:#x}")
        self.expect(self.scoreboard.checked >= 4, f"scoreboard checked {self.scoreboard.checked} responses")
