"""Global pages shared by the harts of one SPACE"""

import pyuvm

from top_build import run_top
from model.pagetable import MODE_SV39, SIZE_4K
from model.spaces import SharedSpaceModel, SpaceHistory
from env.bsw_config import ACC_READ, ACC_WRITE, CTX_SATP, FENCE_SFENCE_VMA, PRIV_S, PRIV_U
from env.bsw_scoreboard import BswScoreboard
from env.bsw_tests import TopTest

GLOBAL_VA = 0x2000_0000
PRIVATE_VA = 0x3000_0000
MIXED_VA = 0x5000_0000
PAGES = 12
ROUNDS = 12


class SharedSpaceScoreboard(BswScoreboard):
    """Scoreboard whose model lets a global entry of one hart serve another hart of the same SPACE."""

    def build_phase(self):
        super().build_phase()
        self.spaces = SpaceHistory(self.cfg.num_harts)
        self.model = SharedSpaceModel(self.memory, self.contexts, self.fences, self.spaces, deny=self.platform.deny)

    def on_reset(self, edge):
        super().on_reset(edge)
        self.spaces.reset(edge)


class SpaceTest(TopTest):
    scoreboard_class = SharedSpaceScoreboard

    async def set_space(self, values):
        await super().set_space(values)
        self.scoreboard.spaces.write(self.edge, values)


@pyuvm.test()
class SharedGlobalTraffic(SpaceTest):
    """Random traffic of every hart in one SPACE over global pages that each hart's own table maps.

    Each hart has its own root and ASID. Half of the global pages map to the same page in every
    table and half to a page of their own, some addresses are global in one table and private in
    the others, and global pages are remapped and fenced, and ASIDs switched, while traffic runs.
    """

    def build_tables(self):
        harts = self.cfg.num_harts
        tables = [self.single_table(MODE_SV39) for _ in range(harts)]
        shared = [self.data_page() for _ in range(PAGES)]
        self.globals = []
        addresses = []
        for index in range(PAGES):
            va = GLOBAL_VA + index * 0x20_1000
            own = index % 2 == 1
            row = [table.map(va, self.data_page() if own else shared[index], SIZE_4K, r=1, w=1, u=1, g=1)
                   for table in tables]
            self.globals.append(row)
            addresses.append(va)
        for index in range(PAGES // 2):
            va = PRIVATE_VA + index * 0x20_1000
            for table in tables:
                table.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            addresses.append(va)
        for index in range(PAGES // 2):
            va = MIXED_VA + index * 0x20_1000
            for hart, table in enumerate(tables):
                table.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1, g=int(hart == index % harts))
            addresses.append(va)
        return tables, addresses

    async def scenario(self):
        harts = self.cfg.num_harts
        tables, addresses = self.build_tables()
        asids = [hart + 1 for hart in range(harts)]
        for hart in range(harts):
            await self.set_context(hart, satp=tables[hart].atp(asids[hart]))
        await self.set_space([0] * harts)
        await self.set_broadcast((1 << harts) - 1)

        traffic = [self.random_traffic(port, 10 ** 6, addresses, privs=(PRIV_S, PRIV_U), accs=(ACC_READ, ACC_WRITE),
                                       max_gap=3) for port in range(self.cfg.num_l1)]
        for round_number in range(ROUNDS):
            await self.edges(self.rng.randint(300, 600))
            hart = self.rng.randrange(harts)
            action = round_number % 3

            # Remap a global page in one table and fence it by address on every L1
            if action == 0:
                mapping = self.rng.choice(self.globals)[hart]
                tables[hart].remap(mapping, self.now(), pa=self.data_page())
                self.logger.info(f"round {round_number}: hart {hart} remaps global page {mapping.va:#x}")
                await self.fence(hart, FENCE_SFENCE_VMA, rs1=mapping.va, rs1_x0=False)

            # Move the hart to a new ASID over the same table, whose global entries still match
            elif action == 1:
                asids[hart] = asids[hart] + harts
                self.logger.info(f"round {round_number}: hart {hart} switches to ASID {asids[hart]}")
                await self.write_context(hart, CTX_SATP, tables[hart].atp(asids[hart]))

            # Flush one ASID, which keeps global entries
            else:
                self.logger.info(f"round {round_number}: hart {hart} fences ASID {asids[hart]}")
                await self.fence(hart, FENCE_SFENCE_VMA, rs2=asids[hart], rs2_x0=False)
        await self.stop_traffic(traffic)
        await self.drain()

        shared = self.scoreboard.model.shared_accepts
        self.logger.info(f"{self.scoreboard.checked} responses checked, {shared} of them only from another "
                         f"hart's global entry")
        self.expect(shared > 0, "no response came from another hart's global entry, so the sharing was not exercised")
        await self.set_broadcast(0)
        await self.set_space(list(range(harts)))


def test_top_spaces():
    run_top(__file__)
