"""Top-level case run on the synthesized netlist"""

import pyuvm

from model.pagetable import MODE_SV39, SIZE_4K, PageAllocator
from env.bsw_config import FENCE_SFENCE_VMA, PRIV_S
from env.bsw_tests import TopTest


@pyuvm.test()
class WalksHitAndFence(TopTest):
    """A single-stage walk, an L1 hit, a nested walk, and a by-address fence after a remap."""

    async def scenario(self):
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
