"""ASID and VMID reuse, mode changes and Svinval sequences under traffic"""

import pyuvm

from top_build import run_top
from model.pagetable import (
    MODE_SV39,
    MODE_SV48,
    SIZE_2M,
    SIZE_4K,
    SIZE_64K,
    SIZE_BYTES,
    GuestSpace,
    PageAllocator,
    PageTable,
    make_envcfg,
    make_pte,
)
from model.refmodel import Outcome, Request, predict
from model.spaces import SharedSpaceModel, SpaceHistory
from env.bsw_config import (
    ACC_EXEC,
    ACC_READ,
    ACC_WRITE,
    CTX_HGATP,
    CTX_SATP,
    CTX_VSATP,
    FENCE_HFENCE_GVMA,
    FENCE_INVAL_IR,
    FENCE_SFENCE_VMA,
    FENCE_SINVAL_VMA,
    FENCE_W_INVAL,
    PRIV_S,
    PRIV_U,
)
from env.bsw_core import CoreRequest
from env.bsw_scoreboard import BswScoreboard
from env.bsw_tests import TopTest

ASID = 7
# Memory latency by seed, so seed 1 keeps (30, 90) and a sweep also tries short and long reads
MEMORY_LATENCIES = ((4, 20), (30, 90), (60, 120))
LEAF = dict(r=1, w=1, x=1, u=1, a=1, d=1)
SHARED_VA = 0x7000_0000
PRIVATE_VA = 0x7100_0000


class SharedSpaceScoreboard(BswScoreboard):
    """Scoreboard that lets a global entry of one hart serve another hart of the same SPACE and VMID."""

    def build_phase(self):
        super().build_phase()
        self.spaces = SpaceHistory(self.cfg.num_harts)
        self.model = SharedSpaceModel(self.memory, self.contexts, self.fences, self.spaces, deny=self.platform.deny)

    def on_reset(self, edge):
        super().on_reset(edge)
        self.spaces.reset(edge)


class ReuseTest(TopTest):
    scoreboard_class = SharedSpaceScoreboard

    async def set_space(self, values):
        await super().set_space(values)
        self.scoreboard.spaces.write(self.edge, values)

    def short_memory(self):
        latency = MEMORY_LATENCIES[self.seed % len(MEMORY_LATENCIES)]
        self.logger.info(f"memory latency {latency[0]} to {latency[1]} cycles")
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency, slice_agent.memory.max_latency = latency

    async def check_now(self, label, ports, vas, virt):
        """Read every address on the given ports and compare with the model on memory as it is now."""
        pairs = [(port, CoreRequest(va=va | 0x28, priv=PRIV_S, acc=ACC_READ, virt=virt, sum_bit=1, vsum=1))
                 for port in ports for va in vas]
        items = await self.run_batch(pairs)
        wrong = []
        for item in items:
            context = self.scoreboard.contexts[item.port // 2].at(item.accept_edge)
            request = Request(va=item.va, priv=item.priv, acc=item.acc, virt=item.virt, sum=1, vsum=1)
            expected = predict(request, context, self.memory, None, self.platform.deny)
            seen = Outcome.from_response(item.response["pa"], item.response["pbmt"], item.response["fault"],
                                         item.response["cause"], item.response["gpa"], item.response["implicit"],
                                         item.response["implicit_write"])
            if seen != expected:
                wrong.append(f"{item} expected {expected}")
        self.expect(not wrong, f"{label}: {len(wrong)} of {len(items)} reads differ from the model: {wrong[:3]}")

    async def pause(self, ports, traffic):
        """Stop the traffic of some ports and wait until they have no request outstanding."""
        await self.stop_traffic(traffic)
        for _ in range(2000):
            if all(self.core(port).idle for port in ports):
                return
            await self.edges(4)
        raise AssertionError(f"ports {list(ports)} did not drain")

    def port_traffic(self, port, addresses, virt):
        return self.random_traffic(port, 10 ** 6, addresses, virt=virt, privs=(PRIV_S, PRIV_U),
                                   accs=(ACC_READ, ACC_WRITE), max_gap=3)


class Image:
    """Single-stage or VS-stage table with one global page and private pages at fixed addresses."""

    def __init__(self, table, data_page, pages=6, shared_pa=None):
        self.table = table
        self.shared = table.map(SHARED_VA, shared_pa or data_page(), SIZE_4K, g=1, **LEAF)
        self.private = [table.map(PRIVATE_VA + index * 0x1000, data_page(), SIZE_4K, **LEAF)
                        for index in range(pages)]

    @property
    def addresses(self):
        return [self.shared.va] + [mapping.va for mapping in self.private]


@pyuvm.test()
class AsidVmidReuseUnderTraffic(ReuseTest):
    """Guests on both harts share ASID 7 and a global address; VMIDs, ASIDs and global pages are reused under traffic.

    Port 2h runs host (V=0) traffic under the hart's satp, whose ASID is 7 plus the hart number
    and which maps the global address to one page for every hart, and port 2h+1 runs guest
    traffic. The harts share one
    SPACE, as under one hypervisor. A hart's guest port is paused while its
    hypervisor switches it to another guest, as a hypervisor does not run a guest whose VMID
    it has not yet fenced, and the other ports keep translating.
    """

    async def scenario(self):
        self.short_memory()
        harts = self.cfg.num_harts
        guest_pages = PageAllocator(0x100, 0x3FFFF)

        def new_guest():
            gstage = self.gstage_table(MODE_SV39)
            vs = self.guest_table(MODE_SV39, gstage, guest_pages)

            def guest_page():
                gpa = guest_pages.alloc() << 12
                gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
                return gpa

            return gstage, Image(vs, guest_page)

        # The hosts run under one operating system, so their global page is the same in every table
        host_global = self.data_page()
        hosts = [Image(self.single_table(MODE_SV39), self.data_page, shared_pa=host_global) for _ in range(harts)]
        guests = [new_guest() for _ in range(harts)]
        vmids = [hart + 1 for hart in range(harts)]
        await self.set_space([0] * harts)
        await self.set_broadcast((1 << harts) - 1)
        for hart in range(harts):
            gstage, image = guests[hart]
            await self.set_context(hart, satp=hosts[hart].table.atp(ASID + hart), vsatp=image.table.atp(ASID),
                                   hgatp=gstage.atp(vmids[hart]), menvcfg=make_envcfg(0, 0),
                                   henvcfg=make_envcfg(0, 0))
        host_traffic = [self.port_traffic(2 * hart, hosts[hart].addresses, 0) for hart in range(harts)]
        guest_traffic = {hart: self.port_traffic(2 * hart + 1, guests[hart][1].addresses, 1) for hart in range(harts)}

        for round_number in range(2 * 4 + 1):
            await self.edges(self.rng.randint(40, 120))
            hart = round_number % harts
            action = min(round_number // 2, 4)
            gstage, image = guests[hart]

            # Give the hart's VMID to a new guest, with the same ASID and global address
            if action == 0:
                await self.pause([2 * hart + 1], [guest_traffic[hart]])
                gstage, image = guests[hart] = new_guest()
                await self.write_context(hart, CTX_HGATP, gstage.atp(vmids[hart]))
                await self.write_context(hart, CTX_VSATP, image.table.atp(ASID))
                await self.fence(hart, FENCE_HFENCE_GVMA, rs2=vmids[hart], rs2_x0=False)
                label = f"hart {hart} reuses VMID {vmids[hart]} for a new guest"
                guest_traffic[hart] = self.port_traffic(2 * hart + 1, image.addresses, 1)

            # Reuse the guest's ASID for a new process table that keeps the global page
            elif action == 1:
                await self.pause([2 * hart + 1], [guest_traffic[hart]])
                table = self.guest_table(MODE_SV39, gstage, guest_pages)
                image.shared = table.map(SHARED_VA, image.shared.pa, SIZE_4K, g=1, **LEAF)
                image.private = [table.map(mapping.va, self.guest_data_page(gstage, guest_pages), SIZE_4K,
                                           cycle=self.now(), **LEAF) for mapping in image.private]
                image.table = table
                await self.edges(1)
                await self.write_context(hart, CTX_VSATP, table.atp(ASID))
                await self.fence(hart, FENCE_SFENCE_VMA, rs2=ASID, rs2_x0=False, virt=1, vmid=vmids[hart])
                label = f"hart {hart} guest reuses ASID {ASID} with a new table"
                guest_traffic[hart] = self.port_traffic(2 * hart + 1, image.addresses, 1)

            # Remap the guest's global page and fence it by address for every ASID
            elif action == 2:
                image.table.remap(image.shared, self.now(), pa=self.guest_data_page(gstage, guest_pages))
                await self.edges(1)
                await self.fence(hart, FENCE_SFENCE_VMA, rs1=SHARED_VA, rs1_x0=False, virt=1, vmid=vmids[hart])
                label = f"hart {hart} guest remaps its global page"

            # Reuse the host ASID with a new root that keeps the global page, with host traffic running
            elif action == 3:
                host = hosts[hart]
                table = self.single_table(MODE_SV39)
                host.shared = table.map(SHARED_VA, host.shared.pa, SIZE_4K, g=1, cycle=self.now(), **LEAF)
                host.private = [table.map(mapping.va, self.data_page(), SIZE_4K, cycle=self.now(), **LEAF)
                                for mapping in host.private]
                host.table = table
                await self.edges(1)
                await self.pause([2 * hart], [host_traffic[hart]])
                await self.write_context(hart, CTX_SATP, table.atp(ASID + hart))
                await self.fence(hart, FENCE_SFENCE_VMA, rs2=ASID + hart, rs2_x0=False)
                host_traffic[hart] = self.port_traffic(2 * hart, host.addresses, 0)
                label = f"hart {hart} host reuses ASID {ASID + hart} with a new root"

            # Swap VMIDs between the harts' guests
            else:
                await self.pause([2 * other + 1 for other in range(harts)], list(guest_traffic.values()))
                vmids.reverse()
                for other in range(harts):
                    await self.write_context(other, CTX_HGATP, guests[other][0].atp(vmids[other]))
                for other in range(harts):
                    await self.fence(other, FENCE_HFENCE_GVMA, rs2=vmids[other], rs2_x0=False)
                for other in range(harts):
                    guest_traffic[other] = self.port_traffic(2 * other + 1, guests[other][1].addresses, 1)
                label = f"guests swap VMIDs to {vmids}"
            self.logger.info(f"round {round_number} edge {self.edge}: {label}, "
                             f"{self.scoreboard.checked} responses checked")
            await self.check_now(label, [2 * hart + 1], guests[hart][1].addresses, 1)
            await self.check_now(label, [2 * hart], hosts[hart].addresses, 0)

        await self.stop_traffic(host_traffic + list(guest_traffic.values()))
        await self.drain()

    def guest_data_page(self, gstage, guest_pages):
        gpa = guest_pages.alloc() << 12
        gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1, cycle=self.now())
        return gpa


class DualGuestSpace(GuestSpace):
    """Guest tables whose pages sit at the same host pages under two G-stage tables."""

    def __init__(self, memory, gstages, guest_allocator, host_allocator):
        super().__init__(memory, gstages[0], guest_allocator, host_allocator)
        self.gstages = gstages

    def alloc_table(self, pages=1):
        gppn = self.guest_allocator.alloc(pages, pages)
        for index in range(pages):
            hppn = self.host_allocator.alloc()
            self.memory.add_table_page(hppn)
            for gstage in self.gstages:
                gstage.map((gppn + index) << 12, hppn << 12, SIZE_4K, r=1, w=1, u=1)
        return gppn


@pyuvm.test()
class ModeFlipsInFlight(ReuseTest):
    """satp, vsatp and hgatp flip between Bare, Sv39 and Sv48 under one ASID and VMID with misses in flight.

    Every combination of modes maps the addresses to its own pages, so a translation made under
    one mode that served a request under another would show, and no fence is needed between them.
    """

    async def scenario(self):
        self.short_memory()
        harts = self.cfg.num_harts
        vmid = 5
        guest_pages = PageAllocator(0x100, 0x3FFFF)
        gstages = {MODE_SV39: self.gstage_table(MODE_SV39), MODE_SV48: self.gstage_table(MODE_SV48)}
        space = DualGuestSpace(self.memory, list(gstages.values()), guest_pages, self.table_pages)
        vs_tables = {mode: PageTable(space, mode) for mode in (MODE_SV39, MODE_SV48)}
        singles = {mode: self.single_table(mode) for mode in (MODE_SV39, MODE_SV48)}
        addresses = []
        for index in range(8):
            va = 0x5000_0000 + index * 0x1000 + (index % 3) * 0x20_0000
            addresses.append(va)
            for table in singles.values():
                table.map(va, self.data_page(), SIZE_4K, **LEAF)
            for table in vs_tables.values():
                gpa = guest_pages.alloc() << 12
                table.map(va, gpa, SIZE_4K, **LEAF)
                for gstage in gstages.values():
                    gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)

        # Superpages in one mode over 4 KiB pages in the other
        big = 0x6000_0000
        singles[MODE_SV39].map(big, self.data_page(1 << 21), SIZE_2M, **LEAF)
        singles[MODE_SV48].map(big, self.data_page(1 << 16), SIZE_64K, **LEAF)
        addresses += [big, big + 0x3000]

        choices = {
            CTX_SATP: [0] + [table.atp(ASID) for table in singles.values()],
            CTX_VSATP: [0] + [table.atp(ASID) for table in vs_tables.values()],
            CTX_HGATP: [0] + [table.atp(vmid) for table in gstages.values()],
        }
        for hart in range(harts):
            await self.set_context(hart, satp=choices[CTX_SATP][1 + hart % 2], vsatp=choices[CTX_VSATP][1],
                                   hgatp=choices[CTX_HGATP][2 - hart % 2], menvcfg=make_envcfg(0, 0),
                                   henvcfg=make_envcfg(0, 0))
        traffic = [self.random_traffic(port, 10 ** 6, addresses, virt=port % 2, privs=(PRIV_S, PRIV_U),
                                       accs=(ACC_READ, ACC_WRITE, ACC_EXEC), max_gap=2)
                   for port in range(self.cfg.num_l1)]
        for step in range(60):
            await self.edges(self.rng.randint(20, 120))
            hart = self.rng.randrange(harts)
            sel = self.rng.choice(list(choices))
            value = self.rng.choice(choices[sel])
            await self.write_context(hart, sel, value)
            self.logger.info(f"step {step} edge {self.edge}: hart {hart} context {sel} = {value:#x}, "
                             f"{self.scoreboard.checked} responses checked")
        await self.stop_traffic(traffic)
        await self.drain()
        for hart in range(harts):
            await self.check_now(f"hart {hart} after the flips", [2 * hart], addresses, 0)
            await self.check_now(f"hart {hart} after the flips", [2 * hart + 1], addresses, 1)


@pyuvm.test()
class SvinvalUnderTraffic(ReuseTest):
    """Remaps fenced by SFENCE.W.INVAL, a run of SINVAL.VMA and SFENCE.INVAL.IR while every port translates.

    Runs come from one hart with broadcast, from both harts at once with local scope, and as
    SINVAL.VMA with V=1 for a guest, and an SFENCE.VMA from the other hart may land inside a run.
    """

    async def scenario(self):
        self.short_memory()
        harts = self.cfg.num_harts
        table = self.single_table(MODE_SV39)
        pages = [table.map(0x3000_0000 + index * 0x1000 + (index % 4) * 0x20_0000, self.data_page(), SIZE_4K,
                           g=int(index % 5 == 0), **LEAF) for index in range(16)]
        napot = table.map(0x3100_0000, self.data_page(1 << 16), SIZE_64K, **LEAF)
        huge = table.map(0x3120_0000, self.data_page(1 << 21), SIZE_2M, **LEAF)
        vs_table = self.single_table(MODE_SV39)
        guest_pages = [vs_table.map(0x3000_0000 + index * 0x1000, self.data_page(), SIZE_4K, **LEAF)
                       for index in range(8)]
        vmid = 0
        await self.set_space([0] * harts)
        for hart in range(harts):
            await self.set_context(hart, satp=table.atp(ASID), vsatp=vs_table.atp(ASID), hgatp=0,
                                   menvcfg=make_envcfg(0, 0), henvcfg=make_envcfg(0, 0))
        host_addresses = [mapping.va for mapping in pages] + [napot.va + 0x5000, huge.va + 0x7000]
        guest_addresses = [mapping.va for mapping in guest_pages]
        traffic = [self.port_traffic(port, host_addresses if port % 2 == 0 else guest_addresses + host_addresses[:4],
                                     port % 2) for port in range(self.cfg.num_l1)]
        for round_number in range(16):
            await self.edges(self.rng.randint(40, 150))
            style = round_number % 4
            virt = int(style == 3)
            candidates = guest_pages if virt else pages + [napot, huge]
            chosen = self.rng.sample(candidates, self.rng.randint(1, 6))
            for mapping in chosen:
                (vs_table if virt else table).remap(mapping, self.now(), pa=self.data_page(SIZE_BYTES[mapping.size]))
            await self.edges(1)
            targets = [(mapping.va + self.rng.randrange(0, 4096, 8),
                        None if mapping.flags["g"] or self.rng.random() < 0.5 else ASID) for mapping in chosen]
            if style == 1:
                await self.set_broadcast(0)
                last = []
                for hart in range(harts):
                    await self.fence(hart, FENCE_W_INVAL, wait=False)
                for rs1, rs2 in targets:
                    for hart in range(harts):
                        await self.sinval(hart, rs1, rs2, 0, vmid)
                for hart in range(harts):
                    last.append(await self.fence(hart, FENCE_INVAL_IR, wait=False))
                for fence in last:
                    await self.wait_fence(fence)
            else:
                await self.set_broadcast((1 << harts) - 1)
                await self.fence(0, FENCE_W_INVAL, wait=False)
                for index, (rs1, rs2) in enumerate(targets):
                    await self.sinval(0, rs1, rs2, virt, vmid)

                    # Land an ordinary fence of the other hart inside the run
                    if style == 2 and index == 0:
                        await self.fence(harts - 1, FENCE_SFENCE_VMA, rs2=ASID + 1, rs2_x0=False, wait=False)
                last = await self.fence(0, FENCE_INVAL_IR, wait=False)
                await self.wait_fence(last)
            self.logger.info(f"round {round_number} edge {self.edge}: {len(chosen)} pages remapped, style {style}, "
                             f"{self.scoreboard.checked} responses checked")
            await self.check_now(f"round {round_number}", [port for port in range(self.cfg.num_l1) if port % 2 == virt],
                                 [mapping.va for mapping in chosen], virt)
        await self.stop_traffic(traffic)
        await self.drain()

    async def sinval(self, hart, rs1, rs2, virt, vmid):
        return await self.fence(hart, FENCE_SINVAL_VMA, rs1=rs1, rs1_x0=False, rs2=0 if rs2 is None else rs2,
                                rs2_x0=rs2 is None, virt=virt, vmid=vmid, wait=False)


@pyuvm.test()
class NapotChurn(ReuseTest):
    """Two 64 KiB NAPOT ranges are split into 4 KiB pages and merged back again and again while every port
    translates pages of both ranges, so 4 KiB fills and NAPOT installs of one range meet in the slices.

    One range is global. A split is fenced at one address of the range, a merge by an ASID fence
    or by sixteen SINVAL.VMA, and the harts share one SPACE and one table.
    """

    async def scenario(self):
        self.short_memory()
        harts = self.cfg.num_harts
        table = self.single_table(MODE_SV39)
        ranges = []
        for index, global_bit in enumerate((0, 1)):
            va = 0x2200_0000 + index * 0x1_0000 + index * 0x20_0000
            mapping = table.map(va, self.data_page(1 << 16), SIZE_64K, g=global_bit, **LEAF)
            ranges.append(dict(va=va, pa=mapping.pa, g=global_bit, split=False))
        await self.set_space([0] * harts)
        await self.set_broadcast((1 << harts) - 1)
        for hart in range(harts):
            await self.set_context(hart, satp=table.atp(ASID), menvcfg=make_envcfg(0, 0))
        addresses = [entry["va"] + page * 0x1000 for entry in ranges for page in range(16)]
        traffic = [self.random_traffic(port, 10 ** 6, addresses, privs=(PRIV_S, PRIV_U), accs=(ACC_READ, ACC_WRITE),
                                       max_gap=1) for port in range(self.cfg.num_l1)]
        for step in range(24):
            await self.edges(self.rng.randint(10, 80))
            entry = self.rng.choice(ranges)
            now = self.now()
            flags = dict(LEAF, g=entry["g"])
            if not entry["split"]:
                shift = self.rng.randrange(1, 16)
                for page in range(16):
                    table.write_pte(entry["va"] + page * 0x1000, 0,
                                    make_pte((entry["pa"] >> 12) + (page + shift) % 16, **flags), now)
                entry["split"] = True
                await self.edges(1)
                target = entry["va"] + self.rng.randrange(0, 1 << 16, 8)
                await self.fence(self.rng.randrange(harts), FENCE_SFENCE_VMA, rs1=target, rs1_x0=False)
                label = f"split {entry['va']:#x} rotated by {shift}, fenced at {target:#x}"
            else:
                for page in range(16):
                    table.write_pte(entry["va"] + page * 0x1000, 0,
                                    make_pte((entry["pa"] >> 12) | 0x8, n=1, **flags), now)
                entry["split"] = False
                await self.edges(1)
                hart = self.rng.randrange(harts)
                if entry["g"] or self.rng.random() < 0.5:
                    await self.fence(hart, FENCE_W_INVAL, wait=False)
                    for page in range(16):
                        await self.fence(hart, FENCE_SINVAL_VMA, rs1=entry["va"] + page * 0x1000, rs1_x0=False,
                                         wait=False)
                    await self.wait_fence(await self.fence(hart, FENCE_INVAL_IR, wait=False))
                    label = f"merge {entry['va']:#x}, sixteen SINVAL.VMA"
                else:
                    await self.fence(hart, FENCE_SFENCE_VMA, rs2=ASID, rs2_x0=False)
                    label = f"merge {entry['va']:#x}, ASID fence"
            self.logger.info(f"step {step} edge {self.edge}: {label}, {self.scoreboard.checked} responses checked")
            await self.check_now(label, range(self.cfg.num_l1), [entry["va"] + page * 0x1000 for page in (0, 7, 15)],
                                 0)
        await self.stop_traffic(traffic)
        await self.drain()


def test_top_reuse_spaces():
    run_top(__file__, testcase="AsidVmidReuseUnderTraffic", run_name="test_top_reuse_spaces")


def test_top_reuse_modes():
    run_top(__file__, testcase="ModeFlipsInFlight", run_name="test_top_reuse_modes")


def test_top_reuse_napot():
    run_top(__file__, testcase="NapotChurn", run_name="test_top_reuse_napot")


def test_top_reuse_svinval():
    run_top(__file__, testcase="SvinvalUnderTraffic", run_name="test_top_reuse_svinval")
