"""Latency targets measured on the full-size build"""

import cocotb
import pyuvm

from top_build import run_top
from model.pagetable import MODE_SV39, SIZE_4K
from env.bsw_config import ACC_READ, ACC_WRITE, FENCE_SFENCE_VMA, PRIV_U
from env.bsw_tests import TopTest, record_target

TARGETS = {"l1_hit": 2, "l2_hit": 12, "fence_by_address": 96, "fence_full": 128}


class TargetTest(TopTest):
    def report_target(self, name, measured, detail=""):
        target = TARGETS[name]
        verdict = "PASS" if measured <= target else "FAIL"
        line = f"TARGET {name}: measured {measured} cycles, target {target}: {verdict} {detail}"
        self.logger.info(line)
        record_target(line)
        self.expect(measured <= target, f"target {name} missed: {measured} cycles, target {target}")

    def build_image(self, pages):
        """Map pages spread over 2 MiB regions, so every slice is home to some of them."""
        table = self.single_table(MODE_SV39)
        addresses = []
        for index in range(pages):
            va = 0x4000_0000 + (index % 16) * 0x20_0000 + (index // 16) * 0x1000
            table.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            addresses.append(va)
        return table, addresses

    async def idle_latencies(self):
        table, addresses = self.build_image(16)
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=table.atp(1))
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        l1_hits = []
        l2_hits = []
        for va in addresses[:8]:
            await self.translate(0, va, priv=PRIV_U)
            l1_hits.append((await self.translate(0, va | 8, priv=PRIV_U)).latency)
            l2_hits.append((await self.translate(1, va | 16, priv=PRIV_U)).latency)
        return l1_hits, l2_hits

    async def fences_under_load(self, full):
        """All ports issue random traffic while harts fence, some of them in the same cycle."""
        table, addresses = self.build_image(64)
        harts = self.cfg.num_harts
        for hart in range(harts):
            await self.set_context(hart, satp=table.atp(hart + 1))
        await self.set_broadcast((1 << harts) - 1)
        traffic = [self.random_traffic(port, 100000, addresses, privs=(PRIV_U,), accs=(ACC_READ, ACC_WRITE),
                                       max_gap=2) for port in range(self.cfg.num_l1)]
        await self.edges(600)
        fences = []
        for round_number in range(10):
            group = self.rng.sample(range(harts), self.rng.choice((1, 1, 2, 3)))
            issued = []
            for hart in group:
                if full:
                    args = {}
                else:
                    args = dict(rs1=self.rng.choice(addresses), rs1_x0=False)
                    if self.rng.random() < 0.5:
                        args.update(rs2=hart + 1, rs2_x0=False)
                issued.append(cocotb.start_soon(self.fence(hart, FENCE_SFENCE_VMA, **args)))
            for task in issued:
                fences.append(await task)
            await self.edges(self.rng.randint(80, 200))
        await self.stop_traffic(traffic)
        await self.drain()
        stalls = max(core.driver.max_stall for core in self.env.cores)
        checked = self.scoreboard.checked
        self.logger.info(f"{len(fences)} fences under load of {checked} responses, core stall at most {stalls} cycles")
        return fences


@pyuvm.test()
class HitLatencies(TargetTest):
    async def scenario(self):
        l1_hits, l2_hits = await self.idle_latencies()
        self.report_target("l1_hit", max(l1_hits), f"(samples {l1_hits})")
        self.report_target("l2_hit", max(l2_hits), f"(samples {l2_hits})")


@pyuvm.test()
class BroadcastFenceLatency(TargetTest):
    async def scenario(self):
        fences = await self.fences_under_load(full=False)
        latencies = [fence.latency for fence in fences]
        self.report_target("fence_by_address", max(latencies), f"(mean {sum(latencies) / len(latencies):.1f})")


@pyuvm.test()
class FullFlushLatency(TargetTest):
    async def scenario(self):
        fences = await self.fences_under_load(full=True)
        latencies = [fence.latency for fence in fences]
        self.report_target("fence_full", max(latencies), f"(mean {sum(latencies) / len(latencies):.1f})")


def test_top_targets():
    run_top(__file__, size="full")
