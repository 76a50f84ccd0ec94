"""Directed cases for the test-plan bins"""

import pyuvm

from top_build import run_top
from model.pagetable import MODE_SV39, MODE_SV48, SIZE_4K, PageAllocator
from env.bsw_config import (
    ACC_EXEC,
    ACC_READ,
    ACC_WRITE,
    CAUSE_NAMES,
    FENCE_HINVAL_GVMA,
    FENCE_HINVAL_VVMA,
    FENCE_INVAL_IR,
    FENCE_NAMES,
    FENCE_SINVAL_VMA,
    FENCE_W_INVAL,
    PRIV_M,
    PRIV_S,
    PRIV_U,
)
from env.bsw_core import CoreRequest
from env.bsw_memory import RESP_SLVERR
from env.bsw_tests import TopTest

ACCESSES = (ACC_READ, ACC_WRITE, ACC_EXEC)
ACCESS_CAUSES = {1, 5, 7}
ASID = 6
VMID = 4


class CoverTest(TopTest):
    async def probe_accesses(self, label, port, va, **fields):
        items = await self.run_batch([(port, CoreRequest(va=va, acc=acc, **fields)) for acc in ACCESSES])
        causes = sorted(CAUSE_NAMES.get(item.response["cause"], "none") if item.response["fault"] else "none"
                        for item in items)
        self.logger.info(f"{label}: causes {causes}")
        return items

    def expect_access_faults(self, label, items):
        wrong = [item for item in items if not item.response["fault"] or item.response["cause"] not in ACCESS_CAUSES]
        self.expect(not wrong, f"{label}: {len(wrong)} of {len(items)} requests gave no access fault")


@pyuvm.test()
class BareWideAddress(CoverTest):
    """Bare requests above 56 address bits give an access fault for every access type."""

    async def scenario(self):
        guest_hart = 1 % self.cfg.num_harts
        await self.set_context(0, satp=0)
        await self.set_context(guest_hart, vsatp=0, hgatp=0)
        for label, port, fields in (("machine", 0, dict(priv=PRIV_M)), ("supervisor", 1, dict(priv=PRIV_S)),
                                    ("guest", 2 * guest_hart, dict(priv=PRIV_S, virt=1))):
            for va in (1 << 56, 0xFFFF_FFFF_FFFF_F000):
                items = await self.probe_accesses(f"Bare {label} {va:#x}", port, va | 0x40, **fields)
                self.expect_access_faults(f"Bare {label} {va:#x}", items)


@pyuvm.test()
class WalkAccessFaults(CoverTest):
    """PMP denials and SLVERR on VS-stage-only, Sv48x4 and nested walks."""

    async def scenario(self):
        guest_hart = 1 % self.cfg.num_harts
        port = 2 * guest_hart
        for index, how in enumerate(("deny", "slverr")):
            # VS-stage only, both modes
            for mode in (MODE_SV39, MODE_SV48):
                table = self.single_table(mode)
                mapping = table.map(0x4000_0000 + index * 0x20_0000, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
                self.fault_page(table.pte_address(mapping.va, 0), how)
                await self.set_context(guest_hart, vsatp=table.atp(ASID), hgatp=0)
                label = f"VS-stage {'Sv39' if mode == MODE_SV39 else 'Sv48'} {how}"
                self.expect_access_faults(label, await self.probe_accesses(label, port, mapping.va | 8, priv=PRIV_U,
                                                                           virt=1))

            # G-stage Sv48x4 only
            gtable = self.gstage_table(MODE_SV48)
            gmapping = gtable.map((index + 1) << 39, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
            self.fault_page(gtable.pte_address(gmapping.va, 1 + index), how)
            await self.set_context(guest_hart, vsatp=0, hgatp=gtable.atp(VMID))
            label = f"Sv48x4 {how}"
            self.expect_access_faults(label, await self.probe_accesses(label, port + 1, gmapping.va | 8, priv=PRIV_S,
                                                                       virt=1))

            # nested, on the host page of the VS-stage leaf table
            gstage = self.gstage_table(MODE_SV39)
            guest = self.guest_table(MODE_SV39, gstage, PageAllocator(0x10 + 0x1000 * index, 0xFFF + 0x1000 * index))
            gpa = 0x4000_0000 + index * 0x1000
            guest.map(0x5000_0000, gpa, SIZE_4K, r=1, w=1, x=1, u=1)
            gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
            self.fault_page(guest.space.physical(guest.pte_address(0x5000_0000, 0)), how)
            await self.set_context(guest_hart, vsatp=guest.atp(ASID), hgatp=gstage.atp(VMID + 1))
            label = f"nested {how}"
            self.expect_access_faults(label, await self.probe_accesses(label, port, 0x5000_0010, priv=PRIV_U, virt=1))

    def fault_page(self, pa, how):
        if how == "deny":
            self.platform.deny_page(pa)
        else:
            self.platform.axi_fault(pa, RESP_SLVERR)


@pyuvm.test()
class SvinvalOneOperand(CoverTest):
    """SINVAL.VMA, HINVAL.VVMA and HINVAL.GVMA with only rs1 or only rs2, between SFENCE.W.INVAL and
    SFENCE.INVAL.IR, after a remap."""

    async def scenario(self):
        harts = self.cfg.num_harts
        single = self.single_table(MODE_SV39)
        gstage = self.gstage_table(MODE_SV39)
        step = 0
        for kind, virt in ((FENCE_SINVAL_VMA, 0), (FENCE_HINVAL_VVMA, 1), (FENCE_HINVAL_GVMA, 1)):
            gvma = kind == FENCE_HINVAL_GVMA
            table = gstage if gvma else single
            for rs1_x0, rs2_x0 in ((False, True), (True, False)):
                step += 1
                mapping = table.map(0x2_0000_0000 + step * 0x20_0000, self.data_page(), SIZE_4K, r=1, w=1, x=1,
                                    u=int(gvma))

                # set every hart to the form's context
                for hart in range(harts):
                    if gvma:
                        await self.set_context(hart, vsatp=0, hgatp=gstage.atp(VMID))
                    elif virt:
                        await self.set_context(hart, vsatp=single.atp(ASID), hgatp=0)
                    else:
                        await self.set_context(hart, satp=single.atp(ASID))

                # warm, remap and fence
                await self.run_batch([(port, CoreRequest(va=mapping.va, priv=PRIV_S, virt=virt))
                                      for port in range(2)])
                table.remap(mapping, self.now(), pa=self.data_page())
                await self.edges(2)
                await self.fence(0, FENCE_W_INVAL, wait=False)
                fence = await self.fence(0, kind, rs1=mapping.va >> 2 if gvma else mapping.va,
                                         rs2=VMID if gvma else ASID, rs1_x0=rs1_x0, rs2_x0=rs2_x0, virt=virt,
                                         wait=False)
                await self.wait_fence(await self.fence(0, FENCE_INVAL_IR, wait=False))

                # read back through both L1s of the hart
                items = await self.run_batch([(port, CoreRequest(va=mapping.va | 0x20, priv=PRIV_S, virt=virt))
                                              for port in range(2)])
                stale = [item for item in items if item.response["fault"]
                         or item.response["pa"] >> 12 != (table.lookup(mapping.va) or 0) >> 12]
                self.expect(not stale, f"{fence}: {len(stale)} answers did not use the new mapping")
                self.logger.info(f"{FENCE_NAMES[kind]} {fence} done in {fence.latency} cycles")


@pyuvm.test()
class IdleReset(CoverTest):
    """Reset with no request, fence or walk outstanding, then translate again."""

    async def scenario(self):
        await self.map_identity_sv39()
        items = await self.run_batch([(port, CoreRequest(va=self.sv39_pages[port], priv=PRIV_S))
                                      for port in range(self.cfg.num_l1)])
        self.logger.info(f"warm requests accepted at edges {[item.accept_edge for item in items]}")
        await self.drain()
        busy = not all(core.idle for core in self.env.cores)
        self.expect(not busy, "a core was still busy after the drain")
        self.logger.info(f"reset at edge {self.edge} with the block idle")
        self.sample_reset(busy)
        await self.reset(4)
        await self.map_identity_sv39()
        items = await self.run_batch([(port, CoreRequest(va=self.sv39_pages[port] | 0x30, priv=PRIV_S))
                                      for port in range(self.cfg.num_l1)])
        self.logger.info(f"{len(items)} requests answered after the idle reset")


def test_top_cover():
    run_top(__file__)
