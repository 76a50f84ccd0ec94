"""Marked leaves for the fence twin check of the formal top"""

import pyuvm

from top_build import run_top
from model.pagetable import MODE_SV39, SIZE_4K
from env.bsw_config import FENCE_HFENCE_GVMA, FENCE_HINVAL_GVMA, FENCE_INVAL_IR, FENCE_W_INVAL, PRIV_S
from env.bsw_core import CoreRequest
from test_top_fences import SVINVAL, FenceTest, fence_forms

# PA bits 55:39 of every marked leaf, equal to MARK of the twin checker
MARK = 0x1B5
ASID = 5
VMID = 3


@pyuvm.test()
class MarkedLeafEveryForm(FenceTest):
    """Map a page to the marked region, warm both L1s of hart 0, remap it and fence in every local form."""

    async def scenario(self):
        single = self.single_table(MODE_SV39)
        gstage = self.gstage_table(MODE_SV39)
        background = {}
        for name, table, user in (("single", single, 0), ("gstage", gstage, 1)):
            background[name] = [table.map(0x6000_0000 + index * 0x1000, self.data_page(), SIZE_4K, r=1, w=1, x=1,
                                          u=user).va for index in range(16)]
        forms = [form for form in fence_forms() if (form[4] == 0 or form[0] in SVINVAL) and
                 form[0] not in (FENCE_W_INVAL, FENCE_INVAL_IR)]
        for step, (kind, virt, rs1_x0, rs2_x0, _) in enumerate(forms):
            gvma = kind in (FENCE_HFENCE_GVMA, FENCE_HINVAL_GVMA)
            table = gstage if gvma else single
            base = 0x1_0000_0000 + step * 0x20_0000
            marked = (MARK << 39) | (step << 12)
            page = table.map(base, marked, SIZE_4K, r=1, w=1, x=1, u=int(gvma))

            # context of hart 0 for this form
            if gvma:
                await self.set_context(0, vsatp=0, hgatp=gstage.atp(VMID))
            elif virt:
                await self.set_context(0, vsatp=single.atp(ASID), hgatp=0)
            else:
                await self.set_context(0, satp=single.atp(ASID))
            await self.set_broadcast(0)

            # warm both L1s with the marked leaf, then replace it
            await self.run_batch([(port, CoreRequest(va=page.va, priv=PRIV_S, virt=virt)) for port in (0, 1)])
            traffic = [self.random_traffic(port, 60, background["gstage" if gvma else "single"], virt=virt,
                                           privs=(PRIV_S,), max_gap=8) for port in (0, 1)]
            await self.edges(20)
            table.remap(page, self.now(), pa=self.data_page())
            await self.edges(2)

            # fence, then read the page back on both ports
            fence_args = dict(rs1=page.va >> 2 if gvma else page.va, rs2=VMID if gvma else ASID, rs1_x0=rs1_x0,
                              rs2_x0=rs2_x0, virt=virt, vmid=VMID if gvma else 0)
            if kind in SVINVAL:
                await self.fence(0, FENCE_W_INVAL, wait=False)
                await self.fence(0, kind, wait=False, **fence_args)
                await self.wait_fence(await self.fence(0, FENCE_INVAL_IR, wait=False))
            else:
                await self.fence(0, kind, **fence_args)
            after = await self.run_batch([(port, CoreRequest(va=page.va | 0x18, priv=PRIV_S, virt=virt))
                                          for port in (0, 1)])
            await self.stop_traffic(traffic)
            await self.drain()
            self.expect(all(item.response is not None and (item.response["fault"] or
                                                           item.response["pa"] >> 39 != MARK) for item in after),
                        f"form {step}: a marked leaf answered after done")
            self.logger.info(f"form {step}: kind {kind} virt {virt} rs1_x0 {rs1_x0} rs2_x0 {rs2_x0} checked")


def test_top_twin():
    run_top(__file__)
