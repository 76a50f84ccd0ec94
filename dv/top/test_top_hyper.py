"""Hypervisor rewrites of a running guest's tables at the top level"""

import cocotb
import pyuvm

from top_build import run_top
from model.pagetable import (
    MODE_SV39,
    MODE_SV48,
    SIZE_2M,
    SIZE_4K,
    SIZE_64K,
    PageAllocator,
    make_envcfg,
    make_pte,
)
from model.refmodel import Outcome, Request, predict
from env.bsw_config import (
    ACC_READ,
    ACC_WRITE,
    FENCE_HFENCE_GVMA,
    FENCE_HFENCE_VVMA,
    FENCE_HINVAL_GVMA,
    FENCE_HINVAL_VVMA,
    FENCE_INVAL_IR,
    FENCE_SFENCE_VMA,
    FENCE_W_INVAL,
    PRIV_S,
    PRIV_U,
)
from env.bsw_core import CoreRequest
from env.bsw_tests import TopTest

VMID = 9
ASID = 4
GUEST_VA = 0x4000_0000
NAPOT_VA = 0x4010_0000
SUPER_VA = 0x4020_0000
GNAPOT_VA = 0x4040_0000
PAGES_4K = 10
# Memory latency by seed, so seed 1 keeps (30, 90) and a sweep also tries short and long reads
MEMORY_LATENCIES = ((4, 20), (30, 90), (60, 120))
LEAF = dict(r=1, w=1, x=1, u=1)


def relocate(table, old, new):
    """Point the builder's records of the leaves in a moved table page at the new page."""
    for mapping in table.mappings:
        mapping.pte_addresses = [new + address - old if old <= address < old + 4096 else address
                                 for address in mapping.pte_addresses]


class Guest:
    """One guest image: a VS-stage table in guest-physical memory over a G-stage table."""

    def __init__(self, test, vs_mode, g_mode, adue=False):
        self.test = test
        self.adue = adue

        # Leave A and D clear for hardware to set when A/D update is on
        done = 0 if adue else 1
        self.vs_leaf = dict(LEAF, a=done, d=done)
        self.g_leaf = dict(LEAF, a=done, d=done)
        self.gpages = PageAllocator(0x100, 0x3FFFF)
        self.gstage = test.gstage_table(g_mode)
        self.vs = test.guest_table(vs_mode, self.gstage, self.gpages)

        # 4 KiB guest pages, each in its own 4 KiB G-stage leaf
        self.g4k = []
        self.vs4k = []
        for index in range(PAGES_4K):
            gpa = self.gpages.alloc() << 12
            self.g4k.append(self.gstage.map(gpa, test.data_page(), SIZE_4K, **self.g_leaf))
            self.vs4k.append(self.vs.map(GUEST_VA + index * 0x1000, gpa, SIZE_4K, **self.vs_leaf))

        # 64 KiB VS-stage NAPOT page over sixteen 4 KiB G-stage leaves
        self.napot_gppn = self.gpages.alloc(16, align=16)
        for index in range(16):
            self.gstage.map((self.napot_gppn + index) << 12, test.data_page(), SIZE_4K, **self.g_leaf)
        self.vs.map(NAPOT_VA, self.napot_gppn << 12, SIZE_64K, **self.vs_leaf)
        self.napot_split = False

        # 2 MiB VS-stage superpage over a 2 MiB G-stage leaf
        self.super_gppn = self.gpages.alloc(512, align=512)
        self.super_host = test.data_page(1 << 21)
        self.gstage.map(self.super_gppn << 12, self.super_host, SIZE_2M, **self.g_leaf)
        self.vs.map(SUPER_VA, self.super_gppn << 12, SIZE_2M, **self.vs_leaf)
        self.vs_super_split = False
        self.g_super_split = False

        # 4 KiB VS-stage pages over one 64 KiB G-stage NAPOT leaf
        self.gnapot_gppn = self.gpages.alloc(16, align=16)
        self.gnapot_host = test.data_page(1 << 16)
        self.gstage.map(self.gnapot_gppn << 12, self.gnapot_host, SIZE_64K, **self.g_leaf)
        for index in range(4):
            self.vs.map(GNAPOT_VA + index * 0x1000, (self.gnapot_gppn + 3 * index) << 12, SIZE_4K, **self.vs_leaf)
        self.gnapot_split = False

        # Spare table pages for the splits, made before traffic starts
        self.vs_spare_table = self.vs.space.alloc_table()
        self.g_spare_table = self.gstage.space.alloc_table()
        self.vs_move_tables = [self.vs.space.alloc_table() for _ in range(4)]
        self.poison = test.data_page()

        # Clear A and D of the G-stage leaves of the guest's table pages too, so implicit accesses update them
        if adue:
            for mapping in self.gstage.mappings:
                if not mapping.flags["x"]:
                    self.gstage.remap(mapping, self.gstage.cycle, a=0, d=0)

        self.super_pages = [SUPER_VA + page * 0x1000 for page in (0, 1, 77, 300, 511)]
        self.addresses = ([mapping.va for mapping in self.vs4k]
                          + [NAPOT_VA + page * 0x1000 for page in (0, 5, 9, 15)]
                          + self.super_pages
                          + [GNAPOT_VA + index * 0x1000 for index in range(4)])

    def contexts(self):
        envcfg = make_envcfg(int(self.adue), 0)
        return dict(vsatp=self.vs.atp(ASID), hgatp=self.gstage.atp(VMID), menvcfg=envcfg, henvcfg=envcfg)


class HyperTest(TopTest):
    async def hyper_fence(self, kind, rs1=None, rs2=None, local=False):
        """Fence from the hypervisor on hart 0 with broadcast, or from every hart locally."""
        args = dict(rs1=0 if rs1 is None else rs1, rs1_x0=rs1 is None, rs2=0 if rs2 is None else rs2,
                    rs2_x0=rs2 is None, virt=0, vmid=VMID)

        # Let the guest kernel fence its own VS-stage change now and then
        if kind == FENCE_HFENCE_VVMA and self.rng.random() < 0.4:
            kind = FENCE_SFENCE_VMA
            args["virt"] = 1
        if not local:
            return [await self.fence(0, kind, **args)]
        fences = [await self.fence(hart, kind, wait=False, **args) for hart in range(self.cfg.num_harts)]
        for fence in fences:
            await self.wait_fence(fence)
        return fences

    async def svinval(self, kind, targets, local=False):
        """Run SFENCE.W.INVAL, one invalidation per target and SFENCE.INVAL.IR, waiting only for the last."""
        harts = range(self.cfg.num_harts) if local else (0,)
        last = []
        for hart in harts:
            await self.fence(hart, FENCE_W_INVAL, wait=False)
            for rs1, rs2 in targets:
                await self.fence(hart, kind, rs1=rs1, rs1_x0=False, rs2=0 if rs2 is None else rs2,
                                 rs2_x0=rs2 is None, virt=0, vmid=VMID, wait=False)
            last.append(await self.fence(hart, FENCE_INVAL_IR, wait=False))
        for fence in last:
            await self.wait_fence(fence)
        return last

    async def check_now(self, label, vas, virt=1):
        """Read every address on every port and compare with the model on memory as it is now."""
        pairs = [(port, CoreRequest(va=va | 0x18, priv=PRIV_S, acc=ACC_READ, virt=virt, vsum=1))
                 for port in range(self.cfg.num_l1) for va in vas]
        items = await self.run_batch(pairs)
        wrong = []
        for item in items:
            context = self.scoreboard.contexts[item.port // 2].at(item.accept_edge)
            request = Request(va=item.va, priv=item.priv, acc=item.acc, virt=item.virt, vsum=1)
            expected = predict(request, context, self.memory, None, self.platform.deny)
            seen = Outcome.from_response(item.response["pa"], item.response["pbmt"], item.response["fault"],
                                         item.response["cause"], item.response["gpa"], item.response["implicit"],
                                         item.response["implicit_write"])
            if seen != expected:
                wrong.append(f"{item} expected {expected}")
        self.expect(not wrong, f"{label}: {len(wrong)} of {len(items)} reads after done differ from the model: "
                               f"{wrong[:3]}")
        return items


class GuestRewrite(HyperTest):
    """All ports run in one guest while the hypervisor rewrites its VS-stage and G-stage PTEs and fences them."""

    vs_mode = MODE_SV39
    g_mode = MODE_SV39
    adue = False
    rounds = 10
    resets = 0

    async def scenario(self):
        harts = self.cfg.num_harts
        latency = MEMORY_LATENCIES[self.seed % len(MEMORY_LATENCIES)]
        self.logger.info(f"memory latency {latency[0]} to {latency[1]} cycles")
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency, slice_agent.memory.max_latency = latency
        guest = Guest(self, self.vs_mode, self.g_mode, self.adue)
        self.guest = guest
        await self.set_space([0] * harts)
        for hart in range(harts):
            await self.set_context(hart, **guest.contexts())
        await self.set_broadcast((1 << harts) - 1)

        bursts = []
        traffic = [self.random_traffic(port, 10 ** 6, guest.addresses, virt=1, privs=(PRIV_S, PRIV_U),
                                       accs=(ACC_READ, ACC_WRITE), max_gap=3) for port in range(self.cfg.num_l1)]
        # Take every action once per pass, in a new order each pass
        actions = [self.g_remap, self.g_downgrade, self.vs_remap, self.vs_downgrade, self.vs_napot,
                   self.vs_superpage, self.g_superpage, self.g_napot, self.host_moves_vs_table,
                   self.guest_moves_vs_table, self.host_moves_g_table]
        order = []
        while len(order) < self.rounds:
            order += self.rng.sample(actions, len(actions))
        reset_rounds = set(self.rng.sample(range(1, self.rounds), self.resets))
        for round_number, action in enumerate(order[:self.rounds] + [self.full_flush]):
            await self.edges(self.rng.randint(20, 100))

            # Reset the block with the guest's traffic in flight, then start the guest again
            if round_number in reset_rounds:
                busy = not all(core.idle for core in self.env.cores)
                self.logger.info(f"round {round_number}: reset at edge {self.edge} with traffic busy={busy}")
                self.sample_reset(busy)
                await self.reset(self.rng.randint(2, 6))
                await self.set_space([0] * harts)
                for hart in range(harts):
                    await self.set_context(hart, **guest.contexts())
                await self.set_broadcast((1 << harts) - 1)
            local = self.rng.random() < 0.3

            # Start a burst of fences that change nothing from the last hart now and then
            if self.rng.random() < 0.3:
                bursts.append(cocotb.start_soon(self.fence_burst(harts - 1, self.rng.randint(4, 12))))

            # Change SPACE now and then, which is legal because both harts run one guest
            if self.rng.random() < 0.3:
                await self.set_space([self.rng.randrange(2) for _ in range(harts)])
            if local:
                await self.set_broadcast(0)
            label, vas = await action(local)
            if local:
                await self.set_broadcast((1 << harts) - 1)
            self.logger.info(f"round {round_number} edge {self.edge}: {label}{' (local fences)' if local else ''}, "
                             f"{self.scoreboard.checked} responses checked")
            await self.check_now(label, vas)

            # Flush every stage now and then, so the model has few PTE versions to try
            if round_number % 6 == 5 and round_number < self.rounds:
                await self.full_flush(False)
        for burst in bursts:
            await burst
        await self.stop_traffic(traffic)
        await self.drain()
        atomics = sum(slice_agent.memory.atomics for slice_agent in self.env.slices)
        lost = sum(slice_agent.memory.atomics_lost for slice_agent in self.env.slices)
        self.logger.info(f"{atomics} AtomicCompares, {lost} of them lost")
        answered = [item for sequence, _ in traffic for item in sequence.sent if item.valid_edge is not None]
        slowest = max(answered, key=lambda item: item.latency)
        fences = [fence.latency for hart in self.env.harts for fence in hart.driver.issued_fences
                  if fence.done_edge is not None]
        self.logger.info(f"longest answer {slowest.latency} cycles over {len(answered)} requests ({slowest}, "
                         f"accepted at edge {slowest.accept_edge}), longest fence {max(fences)} cycles over "
                         f"{len(fences)} fences")

        # Break down the slowest answers by unit when BSW_MISS_TRACE asks for it
        if self.env.tracer is not None:
            accepted = sorted((fence.accept_edge, fence.done_edge, str(fence)) for hart in self.env.harts
                              for fence in hart.driver.issued_fences if fence.accept_edge is not None)
            for item in sorted(answered, key=lambda item: item.latency)[-3:]:
                for line in self.env.tracer.breakdown(item, accepted):
                    self.logger.info(line)
            for line in self.env.tracer.stage_figures():
                self.logger.info(line)

    async def fence_burst(self, hart, count):
        """Present fences back to back without waiting for their done."""
        fences = []
        for _ in range(count):
            choice = self.rng.randrange(3)
            if choice == 0:
                address = self.rng.choice(self.guest.addresses) + 0x80_0000
                args = dict(kind=FENCE_HFENCE_VVMA, rs1=address, rs1_x0=False, rs2=ASID, rs2_x0=False)
            elif choice == 1:
                args = dict(kind=FENCE_HFENCE_GVMA, rs1=(0x3000_0000 + self.rng.randrange(0, 1 << 20, 4096)) >> 2,
                            rs1_x0=False, rs2=VMID, rs2_x0=False)
            else:
                args = dict(kind=FENCE_SFENCE_VMA, rs2=ASID + 1, rs2_x0=False, virt=1)
            fences.append(await self.fence(hart, vmid=VMID, wait=False, **args))
        for fence in fences:
            await self.wait_fence(fence)

    # G-stage leaves

    async def g_remap(self, local):
        mapping = self.rng.choice(self.guest.g4k)
        self.guest.gstage.remap(mapping, self.now(), pa=self.data_page())
        await self.edges(1)
        await self.hyper_fence(FENCE_HFENCE_GVMA, rs1=mapping.va >> 2, rs2=self.rng.choice((VMID, None)),
                               local=local)
        return f"G-stage remap of GPA {mapping.va:#x}", self.guest_vas_of_gpa(mapping.va)

    async def g_downgrade(self, local):
        mapping = self.rng.choice(self.guest.g4k)
        self.guest.gstage.remap(mapping, self.now(), w=1 - mapping.flags["w"], x=1 - mapping.flags["x"])
        await self.edges(1)
        await self.hyper_fence(FENCE_HFENCE_GVMA, rs1=mapping.va >> 2, rs2=self.rng.choice((VMID, None)),
                               local=local)
        return (f"G-stage rights of GPA {mapping.va:#x} set to w {mapping.flags['w']} x {mapping.flags['x']}",
                self.guest_vas_of_gpa(mapping.va))

    def guest_vas_of_gpa(self, gpa):
        vas = []
        for mapping in self.guest.vs4k:
            if mapping.pa >> 12 == gpa >> 12:
                vas.append(mapping.va)
        return vas or [self.guest.vs4k[0].va]

    # VS-stage leaves

    async def vs_remap(self, local):
        mapping = self.rng.choice(self.guest.vs4k)
        target = self.rng.choice([entry for entry in self.guest.g4k if entry.va != mapping.pa])
        self.guest.vs.remap(mapping, self.now(), pa=target.va)
        await self.edges(1)
        await self.hyper_fence(FENCE_HFENCE_VVMA, rs1=mapping.va, rs2=self.rng.choice((ASID, None)), local=local)
        return f"VS-stage remap of {mapping.va:#x} to GPA {target.va:#x}", [mapping.va]

    async def vs_downgrade(self, local):
        mapping = self.rng.choice(self.guest.vs4k)
        self.guest.vs.remap(mapping, self.now(), w=1 - mapping.flags["w"], u=1 - mapping.flags["u"])
        await self.edges(1)
        await self.hyper_fence(FENCE_HFENCE_VVMA, rs1=mapping.va, rs2=self.rng.choice((ASID, None)), local=local)
        return (f"VS-stage rights of {mapping.va:#x} set to w {mapping.flags['w']} u {mapping.flags['u']}",
                [mapping.va])

    async def vs_napot(self, local):
        """Split the 64 KiB NAPOT page into rotated 4 KiB pages, or merge it back."""
        guest = self.guest
        vas = [NAPOT_VA + page * 0x1000 for page in range(16)]
        now = self.now()
        if not guest.napot_split:
            shift = self.rng.randrange(1, 16)
            for page, va in enumerate(vas):
                guest.vs.write_pte(va, 0, make_pte(guest.napot_gppn + (page + shift) % 16, **guest.vs_leaf), now)
            guest.napot_split = True
            await self.edges(1)
            target = self.rng.choice(vas) | 0x123
            await self.hyper_fence(FENCE_HFENCE_VVMA, rs1=target, rs2=self.rng.choice((ASID, None)), local=local)
            return f"VS-stage NAPOT split, rotated by {shift}, fenced at {target:#x}", vas[::3]
        for va in vas:
            guest.vs.write_pte(va, 0, make_pte(guest.napot_gppn | 0x8, n=1, **guest.vs_leaf), now)
        guest.napot_split = False
        await self.edges(1)
        await self.svinval(FENCE_HINVAL_VVMA, [(va, self.rng.choice((ASID, None))) for va in vas], local=local)
        return "VS-stage NAPOT merge, sixteen HINVAL.VVMA", vas[::3]

    async def vs_superpage(self, local):
        """Turn the 2 MiB VS-stage leaf into a table of shifted 4 KiB pages, or back into a leaf."""
        guest = self.guest
        pointer = guest.vs.pte_address(SUPER_VA, 1)
        now = self.now()
        if not guest.vs_super_split:
            shift = self.rng.randrange(1, 512)
            table = guest.vs_spare_table << 12
            for page in range(512):
                leaf = make_pte(guest.super_gppn + (page + shift) % 512, **guest.vs_leaf)
                guest.vs.space.write(table + 8 * page, leaf, now)
            guest.vs.space.write(pointer, make_pte(guest.vs_spare_table, a=0, d=0), now)
            guest.vs_super_split = True
            await self.edges(1)
            target = SUPER_VA + self.rng.randrange(0, 1 << 21, 8)
            await self.hyper_fence(FENCE_HFENCE_VVMA, rs1=target, rs2=self.rng.choice((ASID, None)), local=local)
            return f"VS-stage 2 MiB leaf split to 4 KiB, shifted by {shift}, fenced at {target:#x}", guest.super_pages
        guest.vs.space.write(pointer, make_pte(guest.super_gppn, **guest.vs_leaf), now)
        guest.vs_super_split = False
        await self.edges(1)

        # A pointer became a leaf, which only a fence without an address orders
        await self.hyper_fence(FENCE_HFENCE_VVMA, rs2=self.rng.choice((ASID, None)), local=local)
        return "VS-stage 4 KiB table merged back into a 2 MiB leaf", guest.super_pages

    async def g_superpage(self, local):
        """Turn the 2 MiB G-stage leaf into a table of shifted 4 KiB leaves, or back into a leaf."""
        guest = self.guest
        gpa = guest.super_gppn << 12
        pointer = guest.gstage.pte_address(gpa, 1)
        now = self.now()
        host_ppn = guest.super_host >> 12
        if not guest.g_super_split:
            shift = self.rng.randrange(1, 512)
            table = guest.g_spare_table << 12
            for page in range(512):
                self.memory.write(table + 8 * page, make_pte(host_ppn + (page + shift) % 512, **guest.g_leaf),
                                  now)
            self.memory.write(pointer, make_pte(guest.g_spare_table, a=0, d=0), now)
            guest.g_super_split = True
            await self.edges(1)
            target = gpa + self.rng.randrange(0, 1 << 21, 4)
            await self.hyper_fence(FENCE_HFENCE_GVMA, rs1=target >> 2, rs2=self.rng.choice((VMID, None)),
                                   local=local)
            return (f"G-stage 2 MiB leaf split to 4 KiB, shifted by {shift}, fenced at GPA {target:#x}",
                    guest.super_pages)
        self.memory.write(pointer, make_pte(host_ppn, **guest.g_leaf), now)
        guest.g_super_split = False
        await self.edges(1)
        await self.hyper_fence(FENCE_HFENCE_GVMA, rs2=self.rng.choice((VMID, None)), local=local)
        return "G-stage 4 KiB table merged back into a 2 MiB leaf", guest.super_pages

    async def g_napot(self, local):
        """Split the 64 KiB G-stage NAPOT leaf into rotated 4 KiB leaves, or merge it back."""
        guest = self.guest
        gpas = [(guest.gnapot_gppn + page) << 12 for page in range(16)]
        vas = [GNAPOT_VA + index * 0x1000 for index in range(4)]
        host_ppn = guest.gnapot_host >> 12
        now = self.now()
        if not guest.gnapot_split:
            shift = self.rng.randrange(1, 16)
            for page, gpa in enumerate(gpas):
                self.memory.write(guest.gstage.pte_address(gpa, 0),
                                  make_pte(host_ppn + (page + shift) % 16, **guest.g_leaf), now)
            guest.gnapot_split = True
            await self.edges(1)
            target = self.rng.choice(gpas) + self.rng.randrange(0, 4096, 4)
            await self.hyper_fence(FENCE_HFENCE_GVMA, rs1=target >> 2, rs2=self.rng.choice((VMID, None)),
                                   local=local)
            return f"G-stage NAPOT split, rotated by {shift}, fenced at GPA {target:#x}", vas
        for gpa in gpas:
            self.memory.write(guest.gstage.pte_address(gpa, 0), make_pte(host_ppn | 0x8, n=1, **guest.g_leaf),
                              now)
        guest.gnapot_split = False
        await self.edges(1)
        await self.svinval(FENCE_HINVAL_GVMA, [(gpa >> 2, self.rng.choice((VMID, None))) for gpa in gpas],
                           local=local)
        return "G-stage NAPOT merge, sixteen HINVAL.GVMA", vas

    # Table pages

    def poison_page(self, page_address, write):
        """Fill a freed table page with leaves to the poison page, as its next user would."""
        leaf = make_pte(self.guest.poison >> 12, **LEAF, a=1, d=1)
        now = self.now()
        for offset in range(0, 4096, 8):
            write(page_address + offset, leaf, now)

    async def host_moves_vs_table(self, local):
        """Copy a VS-stage table page to a new host page and remap its G-stage leaf."""
        guest = self.guest
        va = self.rng.choice((GUEST_VA, GNAPOT_VA))
        level = self.rng.randrange(guest.vs.levels)
        gpa = guest.vs.table_ppn(va, level, create=False) << 12
        mapping = next(entry for entry in reversed(guest.gstage.mappings) if entry.contains(gpa) and not entry.fault)
        old = mapping.translate(gpa)
        new = self.table_pages.alloc() << 12
        self.memory.add_table_page(new >> 12)
        now = self.now()
        for offset in range(0, 4096, 8):
            self.memory.write(new + offset, self.memory.read(old + offset), now)
        guest.gstage.remap(mapping, now, pa=new)
        await self.edges(1)
        await self.hyper_fence(FENCE_HFENCE_GVMA, rs1=(gpa | self.rng.randrange(0, 4096, 4)) >> 2,
                               rs2=self.rng.choice((VMID, None)), local=local)
        self.poison_page(old, self.memory.write)
        return f"VS-stage level {level} table at GPA {gpa:#x} moved from {old:#x} to {new:#x}", self.vas_under(va)

    async def guest_moves_vs_table(self, local):
        """Copy a VS-stage level 0 table to a new guest page and repoint its parent, as a guest kernel would."""
        guest = self.guest
        vs = guest.vs
        va = self.rng.choice((GUEST_VA, GNAPOT_VA))
        key = (0, vs._prefix(va, 0))
        old = vs._tables[key] << 12
        if not guest.vs_move_tables:
            return "no spare guest table page left", self.vas_under(va)
        new_ppn = guest.vs_move_tables.pop(0)
        now = self.now()
        for offset in range(0, 4096, 8):
            vs.space.write((new_ppn << 12) + offset, vs.space.read(old + offset), now)
        vs.space.write(vs.pte_address(va, 1), make_pte(new_ppn, a=0, d=0), now)
        vs._tables[key] = new_ppn
        relocate(vs, old, new_ppn << 12)
        await self.edges(1)

        # A pointer changed, which only a fence without an address orders
        await self.hyper_fence(FENCE_HFENCE_VVMA, rs2=self.rng.choice((ASID, None)), local=local)
        self.poison_page(old, vs.space.write)
        guest.vs_move_tables.append(old >> 12)
        return f"VS-stage level 0 table of {va:#x} moved from GPA {old:#x} to {new_ppn << 12:#x}", self.vas_under(va)

    async def host_moves_g_table(self, local):
        """Copy the G-stage level 0 table of the 4 KiB guest pages to a new page and repoint its parent."""
        guest = self.guest
        gstage = guest.gstage
        gpa = guest.g4k[0].va
        key = (0, gstage._prefix(gpa, 0))
        old = gstage._tables[key] << 12
        new = self.table_pages.alloc() << 12
        self.memory.add_table_page(new >> 12)
        now = self.now()
        for offset in range(0, 4096, 8):
            self.memory.write(new + offset, self.memory.read(old + offset), now)
        self.memory.write(gstage.pte_address(gpa, 1), make_pte(new >> 12, a=0, d=0), now)
        gstage._tables[key] = new >> 12
        relocate(gstage, old, new)
        await self.edges(1)
        await self.hyper_fence(FENCE_HFENCE_GVMA, rs2=self.rng.choice((VMID, None)), local=local)
        self.poison_page(old, self.memory.write)
        return f"G-stage level 0 table of GPA {gpa:#x} moved from {old:#x} to {new:#x}", self.vas_under(GUEST_VA)

    def vas_under(self, va):
        return [address for address in self.guest.addresses if address >> 21 == va >> 21][:6]

    async def full_flush(self, local):
        await self.hyper_fence(FENCE_HFENCE_GVMA, local=local)
        await self.hyper_fence(FENCE_HFENCE_VVMA, local=local)
        return "HFENCE.GVMA and HFENCE.VVMA without operands", self.guest.addresses[::4]


@pyuvm.test()
class GuestRewriteSv39(GuestRewrite):
    """Sv39 over Sv39x4."""


@pyuvm.test()
class GuestRewriteSv48(GuestRewrite):
    """Sv48 over Sv48x4, each action once."""

    vs_mode = MODE_SV48
    g_mode = MODE_SV48
    rounds = 8


@pyuvm.test()
class GuestRewriteAdue(GuestRewrite):
    """Sv39 over Sv39x4 with hardware A/D update in both stages, every data leaf clean and A clear in the
    G-stage leaves of the guest's table pages."""

    adue = True
    rounds = 6


@pyuvm.test()
class GuestRewriteReset(GuestRewrite):
    """Sv39 over Sv39x4 with two resets of the block in mid-traffic between the rewrites."""

    rounds = 8
    resets = 2


@pyuvm.test()
class HotPageRewrite(GuestRewrite):
    """Every port hammers two guest pages while the hypervisor remaps their G-stage or VS-stage leaf every few
    dozen cycles and fences each remap by address, so fences keep meeting walks and fills of the same pages."""

    async def scenario(self):
        harts = self.cfg.num_harts
        latency = MEMORY_LATENCIES[self.seed % len(MEMORY_LATENCIES)]
        self.logger.info(f"memory latency {latency[0]} to {latency[1]} cycles")
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency, slice_agent.memory.max_latency = latency
        guest = Guest(self, MODE_SV39, MODE_SV39)
        self.guest = guest
        await self.set_space([0] * harts)
        for hart in range(harts):
            await self.set_context(hart, **guest.contexts())
        await self.set_broadcast((1 << harts) - 1)
        hot = guest.vs4k[:2]
        traffic = [self.random_traffic(port, 10 ** 6, [mapping.va for mapping in hot], virt=1,
                                       privs=(PRIV_S, PRIV_U), accs=(ACC_READ, ACC_WRITE), max_gap=1)
                   for port in range(self.cfg.num_l1)]
        latencies = []
        for step in range(60):
            await self.edges(self.rng.randint(5, 40))
            mapping = self.rng.choice(hot)
            if self.rng.random() < 0.5:
                entry = next(entry for entry in guest.g4k if entry.va == mapping.pa)
                guest.gstage.remap(entry, self.now(), pa=self.data_page())
                await self.edges(1)
                fences = await self.hyper_fence(FENCE_HFENCE_GVMA, rs1=entry.va >> 2, rs2=self.rng.choice((VMID, None)))
            else:
                target = self.rng.choice([entry for entry in guest.g4k if entry.va != mapping.pa])
                guest.vs.remap(mapping, self.now(), pa=target.va)
                await self.edges(1)
                fences = await self.hyper_fence(FENCE_HFENCE_VVMA, rs1=mapping.va, rs2=self.rng.choice((ASID, None)))
            latencies += [fence.latency for fence in fences]
            if step % 10 == 9:
                self.logger.info(f"step {step} edge {self.edge}: {self.scoreboard.checked} responses checked, "
                                 f"fence latency up to {max(latencies)} cycles")
        await self.stop_traffic(traffic)
        await self.drain()
        await self.check_now("hot pages at the end", [mapping.va for mapping in hot])


@pyuvm.test()
class FaultsNotKept(HyperTest):
    """A PTE that faulted is made valid or given the missing right without a fence: the next request must see it.

    Faults are never cached, so each port's request after the fault's response walks again
    and reads the new PTE. The model also accepts the old fault until a fence, so the new
    outcome is checked here against the model on memory as it is now.
    """

    async def scenario(self):
        harts = self.cfg.num_harts
        await self.set_space([0] * harts)
        single = self.single_table(MODE_SV39)
        guest = Guest(self, MODE_SV39, MODE_SV39)
        for hart in range(harts):
            await self.set_context(hart, satp=single.atp(ASID), **guest.contexts())
        cases = []
        base = 0x6000_0000

        # Single stage: an invalid leaf, an invalid pointer, a missing W and a clear A
        for index, kind in enumerate(("leaf", "pointer", "write", "accessed")):
            va = base + index * 0x40_0000
            cases.append((f"single {kind}", va, 0, kind, single))

        # VS stage: an invalid leaf and a missing W; G stage: an invalid final leaf, a missing W, an invalid table leaf
        for index, kind in enumerate(("leaf", "write")):
            cases.append((f"VS {kind}", base + (8 + index) * 0x40_0000, 1, kind, guest.vs))
        for index, kind in enumerate(("g-leaf", "g-write", "g-table")):
            cases.append((f"G {kind}", base + (12 + index) * 0x40_0000, 1, kind, guest.vs))

        for label, va, virt, kind, table in cases:
            fix = self.prepare(kind, va, table, guest)
            for port in range(self.cfg.num_l1):
                acc = ACC_WRITE if "write" in kind else ACC_READ
                first = await self.translate(port, va + 8 * port, priv=PRIV_S, acc=acc, virt=virt, vsum=1, sum_bit=1)
                self.expect(bool(first.response["fault"]), f"{label}: port {port} did not fault first: {first}")
            fix()
            await self.edges(2)
            for port in range(self.cfg.num_l1):
                acc = ACC_WRITE if "write" in kind else ACC_READ
                again = await self.translate(port, va + 8 * port + 0x100, priv=PRIV_S, acc=acc, virt=virt, vsum=1,
                                             sum_bit=1)
                context = self.scoreboard.contexts[port // 2].at(again.accept_edge)
                expected = predict(Request(va=again.va, priv=PRIV_S, acc=acc, virt=virt, sum=1, vsum=1), context,
                                   self.memory, None, self.platform.deny)
                seen = Outcome.from_response(again.response["pa"], again.response["pbmt"], again.response["fault"],
                                             again.response["cause"], again.response["gpa"],
                                             again.response["implicit"], again.response["implicit_write"])
                self.logger.info(f"{label}: port {port} after the fix {again}")
                self.expect(seen == expected and not expected.fault,
                            f"{label}: port {port} kept the fault after the PTE was fixed: {again}, "
                            f"expected {expected}")

    def prepare(self, kind, va, table, guest):
        """Map va so that it faults in the given way, and return the call that fixes the PTE."""
        if kind in ("g-leaf", "g-write", "g-table"):
            gpa = guest.gpages.alloc() << 12
            host = self.data_page()
            table.map(va, gpa, SIZE_4K, **LEAF, a=1, d=1)
            gstage = guest.gstage
            if kind == "g-table":
                gstage.map(gpa, host, SIZE_4K, r=1, w=1, x=1, u=1)
                page_gpa = table.table_ppn(va, 0, create=False) << 12
                entry = next(mapping for mapping in reversed(gstage.mappings) if mapping.contains(page_gpa))
                good = entry.pte
                address = entry.pte_addresses[0]
                self.memory.write(address, good & ~1, self.now())
                return lambda: self.memory.write(address, good, self.now())
            mapping = gstage.map(gpa, host, SIZE_4K, r=1, w=int(kind != "g-write"), x=1, u=1)
            good = mapping.pte | 0x6
            address = mapping.pte_addresses[0]
            if kind == "g-leaf":
                self.memory.write(address, good & ~1, self.now())
            return lambda: self.memory.write(address, good, self.now())

        # Data page of a single-stage table, or a guest page of the VS-stage table
        if table is guest.vs:
            target = guest.gpages.alloc() << 12
            guest.gstage.map(target, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
        else:
            target = self.data_page()
        mapping = table.map(va, target, SIZE_4K, **LEAF, a=int(kind != "accessed"), d=int(kind != "accessed"))
        good = mapping.pte | 0xC6
        if kind == "write":
            table.remap(mapping, self.now(), w=0)
            return lambda: table.remap(mapping, self.now(), w=1)
        if kind == "accessed":
            return lambda: table.remap(mapping, self.now(), a=1, d=1)
        if kind == "pointer":
            address = table.table_ppn(va, 1, create=False) << 12
            pointer = address + 8 * table.index(va, 1)
            value = table.space.read(pointer)
            table.space.write(pointer, value & ~1, self.now())
            return lambda: table.space.write(pointer, value, self.now())
        address = mapping.pte_addresses[0]
        table.space.write(address, good & ~1, self.now())
        return lambda: table.space.write(address, good, self.now())


@pyuvm.test()
class GvmaRemovesGuestEntries(HyperTest):
    """HFENCE.GVMA without an address covers every V=1 translation of its VMID, VS-stage changes included.

    Only VS-stage leaves are remapped, and the fence is HFENCE.GVMA by VMID or for every VMID.
    The interface lists these translations as covered, so every port must see the new leaves
    after done. The scoreboard rejects the old VS-stage leaves after done, and the new outcome
    is also checked here against the model on memory as it is now.
    """

    async def scenario(self):
        harts = self.cfg.num_harts
        guest = Guest(self, MODE_SV39, MODE_SV39)
        self.guest = guest
        for hart in range(harts):
            await self.set_context(hart, **guest.contexts())
        await self.set_broadcast((1 << harts) - 1)
        vas = [mapping.va for mapping in guest.vs4k[:6]]
        for step, rs2 in enumerate((VMID, None)):
            await self.check_now(f"step {step} warm-up", vas)
            for mapping in guest.vs4k[:6]:
                target = self.rng.choice([entry for entry in guest.g4k if entry.va != mapping.pa])
                guest.vs.remap(mapping, self.now(), pa=target.va)
            await self.edges(1)
            fence = await self.fence(step % harts, FENCE_HFENCE_GVMA, rs2=0 if rs2 is None else rs2,
                                     rs2_x0=rs2 is None)
            self.logger.info(f"step {step}: six VS-stage leaves remapped, {fence} done in {fence.latency} cycles")
            await self.check_now(f"step {step} after HFENCE.GVMA", vas)


def test_top_hyper_sv39():
    run_top(__file__, testcase="GuestRewriteSv39", run_name="test_top_hyper_sv39")


def test_top_hyper_sv48():
    run_top(__file__, testcase="GuestRewriteSv48", run_name="test_top_hyper_sv48")


def test_top_hyper_reset():
    run_top(__file__, testcase="GuestRewriteReset", run_name="test_top_hyper_reset")


def test_top_hyper_hot():
    run_top(__file__, testcase="HotPageRewrite", run_name="test_top_hyper_hot")


def test_top_hyper_refault():
    run_top(__file__, testcase="FaultsNotKept", run_name="test_top_hyper_refault")


def test_top_hyper_gvma():
    run_top(__file__, testcase="GvmaRemovesGuestEntries", run_name="test_top_hyper_gvma")


def test_top_hyper_adue():
    run_top(__file__, testcase="GuestRewriteAdue", run_name="test_top_hyper_adue")
