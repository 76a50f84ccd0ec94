"""Fence forms, fence timing and context reuse at the top level"""

import pyuvm

from top_build import run_top
from model.pagetable import MODE_SV39, MODE_SV48, SIZE_4K, PageAllocator, PageTable, PhysicalSpace, make_pte
from model.refmodel import Outcome, Request, predict
from env.bsw_config import (
    ACC_READ,
    ACC_WRITE,
    CTX_HGATP,
    CTX_SATP,
    CTX_VSATP,
    FENCE_HFENCE_GVMA,
    FENCE_HFENCE_VVMA,
    FENCE_HINVAL_GVMA,
    FENCE_HINVAL_VVMA,
    FENCE_INVAL_IR,
    FENCE_NAMES,
    FENCE_SFENCE_VMA,
    FENCE_SINVAL_VMA,
    FENCE_W_INVAL,
    PRIV_S,
    PRIV_U,
)
from env.bsw_core import CoreRequest
from env.bsw_tests import TopTest

SVINVAL = {FENCE_SINVAL_VMA, FENCE_HINVAL_VVMA, FENCE_HINVAL_GVMA}
ASID = 5
VMID = 3


def outcome_of(item):
    response = item.response
    return Outcome.from_response(response["pa"], response["pbmt"], response["fault"], response["cause"],
                                 response["gpa"], response["implicit"], response["implicit_write"])


def fence_forms():
    """Fence types and operand forms; the base forms also run both local and broadcast."""
    every = [(True, True), (True, False), (False, True), (False, False)]
    ends = [(True, True), (False, False)]
    forms = []
    for kind, virt, operands, scopes in ((FENCE_SFENCE_VMA, 0, every, (0, 1)), (FENCE_SINVAL_VMA, 0, ends, (1,)),
                                         (FENCE_SFENCE_VMA, 1, ends, (0,)), (FENCE_HFENCE_VVMA, 1, every, None),
                                         (FENCE_HINVAL_VVMA, 1, ends, (1,)), (FENCE_HFENCE_GVMA, 1, every, (0, 1)),
                                         (FENCE_HINVAL_GVMA, 1, ends, (0,))):
        for index, (rs1_x0, rs2_x0) in enumerate(operands):
            for bcast in scopes if scopes is not None else (index % 2,):
                forms.append((kind, virt, rs1_x0, rs2_x0, bcast))
    forms.append((FENCE_W_INVAL, 0, True, True, 0))
    forms.append((FENCE_INVAL_IR, 0, True, True, 1))
    return forms


class FenceTest(TopTest):
    def poison_check(self, items, done_edge, poison_page, label):
        bad = [item for item in items if item.response is not None and item.response_edge > done_edge
               and not item.response["fault"] and item.response["pa"] >> 12 == poison_page]
        self.expect(not bad, f"{label}: {len(bad)} responses after done used the freed table page as PTEs")

    def reads_after(self, first_ppn, last_ppn, edge):
        found = []
        for slice_agent in self.env.slices:
            for read_edge, pa in slice_agent.memory.read_log:
                if read_edge > edge and first_ppn <= pa >> 12 <= last_ppn:
                    found.append((slice_agent.index, read_edge, pa))
        return found


@pyuvm.test()
class FenceSweepAcrossWalk(FenceTest):
    """Move a by-address fence cycle by cycle across the end of a walk, with fixed memory latency."""

    async def scenario(self):
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency = slice_agent.memory.max_latency = 80
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        table = self.single_table(MODE_SV39)
        await self.set_context(0, satp=table.atp(1))
        await self.set_broadcast((1 << self.cfg.num_harts) - 1)

        # time a walk whose upper levels are already cached, as in the sweep
        for index in range(3):
            probe = table.map(0x3000_0000 + index * 0x20_0000, self.data_page(), SIZE_4K, r=1, w=1)
            walk = (await self.translate(0, probe.va, priv=PRIV_S)).latency
            self.logger.info(f"walk {index} takes {walk} cycles at fixed memory latency")

        outcomes = {"old before done": 0, "new": 0}
        for step, delay in enumerate(list(range(walk - 30, walk + 5)) + list(range(0, walk - 30, 40))):
            mapping = table.map(0x3000_0000 + (step + 3) * 0x20_0000, self.data_page(), SIZE_4K, r=1, w=1)
            old_pa = mapping.pa
            item = CoreRequest(va=mapping.va | 0x40, priv=PRIV_S)
            self.send(0, [item])
            await self.edges(max(0, delay - 2))
            new_pa = self.data_page()
            table.remap(mapping, self.now(), pa=new_pa)
            await self.edges(1)
            fence = await self.fence(1 % self.cfg.num_harts, FENCE_SFENCE_VMA, rs1=mapping.va, rs1_x0=False)
            await self.wait_answer(item)
            again = await self.translate(0, mapping.va | 0x80, priv=PRIV_S)
            other = await self.translate(1, mapping.va | 0x88, priv=PRIV_S)
            if item.response["pa"] >> 12 == new_pa >> 12:
                outcomes["new"] += 1
            elif item.response_edge <= fence.done_edge:
                outcomes["old before done"] += 1
            self.expect(again.response["pa"] >> 12 == new_pa >> 12 and other.response["pa"] >> 12 == new_pa >> 12,
                        f"delay {delay}: stale translation after done ({again}, {other}, old {old_pa:#x})")
        self.logger.info(f"sweep outcomes {outcomes}")


@pyuvm.test()
class AsidReuseInFlight(FenceTest):
    """Reuse an ASID with a new root while misses are in flight, then reuse the old root page as data."""

    async def scenario(self):
        old_pages = PageAllocator(0x90000, 0x900FF)
        old = PageTable(PhysicalSpace(self.memory, old_pages), MODE_SV39)
        new = self.single_table(MODE_SV39)
        addresses = []
        for index in range(24):
            va = 0x5000_0000 + index * 0x10_0000
            old.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            new.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            addresses.append(va)
        poison = self.data_page()
        await self.set_context(0, satp=old.atp(9))

        traffic = [self.random_traffic(port, 150, addresses, privs=(PRIV_U,)) for port in (0, 1)]
        await self.edges(200)
        await self.write_context(0, CTX_SATP, new.atp(9))
        fence = await self.fence(0, FENCE_SFENCE_VMA, rs2=9, rs2_x0=False)

        # free the old tables and reuse them as data that looks like PTEs
        garbage = make_pte(poison >> 12, r=1, w=1, x=1, u=1)
        for ppn in range(0x90000, 0x90100):
            if self.memory.is_table_page(ppn << 12):
                for offset in range(0, 4096, 8):
                    self.memory.write((ppn << 12) | offset, garbage, self.now())
        await self.stop_traffic(traffic)
        await self.drain()

        items = [item for sequence, _ in traffic for item in sequence.sent]
        self.poison_check(items, fence.done_edge, poison >> 12, "ASID reuse")
        late = self.reads_after(0x90000, 0x900FF, fence.done_edge)
        self.logger.info(f"fence done at edge {fence.done_edge}; {len(late)} reads of the old root pages after it")
        self.expect(not late, f"old root pages read after done: {late[:4]}")
        writes = sum(slice_agent.memory.atomics for slice_agent in self.env.slices)
        self.expect(writes == 0, f"{writes} AtomicCompares with hardware A/D update off")


@pyuvm.test()
class AsidReuseOtherVmid(FenceTest):
    """Reuse an ASID with V=0 misses in flight and fence it with SFENCE.VMA V=0 under another VMID.

    hgatp holds a VMID throughout, and the fence either names another VMID in fence_vmid or is
    issued after hgatp has moved to another VMID. A V=0 translation has no VMID, so the fence
    covers every miss of the old root, which must be retried with the new root before done.
    In two rounds ten V=1 fences of VMID 12 follow at once, so misses that queue behind the
    walks meet the covering fence more than eight fences back.
    """

    rounds = (
        ("fence_vmid names another VMID", True, 12, False, False),
        ("hgatp moved to another VMID, ten V=1 fences behind", True, 12, True, True),
        ("both operands x0 naming another VMID, ten V=1 fences behind", False, 12, False, True),
        ("both operands x0, hgatp moved to another VMID", False, 0, True, False),
    )

    async def scenario(self):
        harts = self.cfg.num_harts
        gstage = self.gstage_table(MODE_SV39)
        poison = self.data_page()
        garbage = make_pte(poison >> 12, r=1, w=1, x=1, u=1)
        await self.set_broadcast((1 << harts) - 1)

        for step, (label, by_asid, fence_vmid, move_vmid, burst) in enumerate(self.rounds):
            # Give each round its own ASID, because a round leaves its walk-cache entries unfenced
            asid = ASID + step
            fence_args = dict(rs2=asid, rs2_x0=not by_asid, vmid=fence_vmid)
            first_ppn = 0x92000 + step * 0x100
            old = PageTable(PhysicalSpace(self.memory, PageAllocator(first_ppn, first_ppn + 0xFF)), MODE_SV39)
            new = self.single_table(MODE_SV39)
            addresses = []
            for index in range(24):
                va = 0x5000_0000 + step * 0x1000_0000 + index * 0x10_0000
                old.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1)
                new.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1)
                addresses.append(va)

            # Start every port on the old root with VMID 3 in hgatp
            for hart in range(harts):
                await self.set_context(hart, satp=old.atp(asid), hgatp=gstage.atp(VMID))
            traffic = [self.random_traffic(port, 10 ** 6, addresses, privs=(PRIV_U,), max_gap=2)
                       for port in range(self.cfg.num_l1)]
            await self.edges(self.rng.randint(150, 300))

            # Reuse the ASID for the new root, move hgatp if asked, and fence from hart 0
            for hart in range(harts):
                await self.write_context(hart, CTX_SATP, new.atp(asid))
                if move_vmid:
                    await self.write_context(hart, CTX_HGATP, gstage.atp(12))
            fence = await self.fence(0, FENCE_SFENCE_VMA, virt=0, wait=False, **fence_args)
            others = []
            if burst:
                for index in range(10):
                    if index % 2:
                        args = dict(kind=FENCE_HFENCE_GVMA, rs1=(0x3000_0000 + index * 0x1000) >> 2, rs1_x0=False)
                    else:
                        args = dict(kind=FENCE_SFENCE_VMA, virt=1)
                    others.append(await self.fence(1 % harts, rs2=12, rs2_x0=False, vmid=12, wait=False, **args))
            for item in [fence] + others:
                await self.wait_fence(item)

            # Free the old tables and reuse them as data that looks like PTEs
            for ppn in range(first_ppn, first_ppn + 0x100):
                if self.memory.is_table_page(ppn << 12):
                    for offset in range(0, 4096, 8):
                        self.memory.write((ppn << 12) | offset, garbage, self.now())
            await self.edges(300)
            await self.stop_traffic(traffic)
            await self.drain()

            items = [item for sequence, _ in traffic for item in sequence.sent]
            in_flight = [item for item in items if item.accept_edge is not None
                         and item.accept_edge < fence.accept_edge < item.response_edge]
            self.poison_check(items, fence.done_edge, poison >> 12, label)
            late = self.reads_after(first_ppn, first_ppn + 0xFF, fence.done_edge)
            self.logger.info(f"round {step} ({label}): {fence} done in {fence.latency} cycles, "
                             f"{len(in_flight)} requests in flight across it, {len(late)} old root reads after done")
            self.expect(not late, f"{label}: old root pages read after done: {late[:4]}")

            # Count the retries that came straight from a lookup, not from an abandoned walk
            if self.env.tracer is not None:
                looked_up = {}
                retried = 0
                for event in self.env.tracer.events:
                    if event.kind in ("slice_in", "unpark", "alloc", "park"):
                        looked_up[event.miss] = event.kind != "alloc" and event.kind != "park"
                    elif event.kind == "slice_out" and event.detail["fill"] == "retry" and \
                            event.edge > fence.accept_edge and looked_up.get(event.miss):
                        retried += 1
                self.logger.info(f"round {step}: {retried} lookups after the fence were answered with a retry")
                self.env.tracer.events.clear()

            # Read every address on every port, which must use the new root
            after = [(port, CoreRequest(va=va | 0x30, priv=PRIV_U)) for port in range(self.cfg.num_l1)
                     for va in addresses]
            wrong = []
            for item in await self.run_batch(after):
                context = self.scoreboard.contexts[item.port // 2].at(item.accept_edge)
                expected = predict(Request(va=item.va, priv=item.priv, acc=item.acc, virt=0), context, self.memory,
                                   None, self.platform.deny)
                if outcome_of(item) != expected or expected.fault:
                    wrong.append(f"{item} expected {expected}")
            self.expect(not wrong, f"{label}: {len(wrong)} of {len(after)} reads after done differ from the new "
                                   f"root: {wrong[:3]}")


@pyuvm.test()
class VmidReuseInFlight(FenceTest):
    """Reuse a VMID with a new G-stage root while misses are in flight."""

    async def scenario(self):
        old_pages = PageAllocator(0x91000, 0x910FF)
        old = PageTable(PhysicalSpace(self.memory, old_pages), MODE_SV39, gstage=True)
        new = self.gstage_table(MODE_SV39)
        addresses = []
        for index in range(24):
            gpa = 0x8000_0000 + index * 0x10_0000
            old.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            new.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            addresses.append(gpa)
        hart = 1 % self.cfg.num_harts
        await self.set_context(hart, vsatp=0, hgatp=old.atp(VMID))
        traffic = [self.random_traffic(port, 150, addresses, virt=1, privs=(PRIV_S, PRIV_U))
                   for port in (2 * hart, 2 * hart + 1)]
        await self.edges(200)
        await self.write_context(hart, CTX_HGATP, new.atp(VMID))
        fence = await self.fence(hart, FENCE_HFENCE_GVMA, rs2=VMID, rs2_x0=False, virt=1, vmid=VMID)
        await self.stop_traffic(traffic)
        await self.drain()
        late = self.reads_after(0x91000, 0x910FF, fence.done_edge)
        self.logger.info(f"HFENCE.GVMA done at edge {fence.done_edge}; {len(late)} old root reads after it")
        self.expect(not late, f"old G-stage root pages read after done: {late[:4]}")


@pyuvm.test()
class ModeChangesInFlight(FenceTest):
    """satp, vsatp and hgatp mode changes with misses outstanding, without fences."""

    async def scenario(self):
        sv39 = self.single_table(MODE_SV39)
        sv48 = self.single_table(MODE_SV48)
        gstage = self.gstage_table(MODE_SV48)
        addresses = []
        for index in range(16):
            va = 0x4000_0000 + index * 0x8_0000
            for table in (sv39, sv48):
                table.map(va, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
            gstage.map(va, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
            addresses.append(va)
        guest = 1 % self.cfg.num_harts
        await self.set_context(0, satp=sv39.atp(1))
        await self.set_context(guest, vsatp=sv39.atp(2), hgatp=0)
        traffic = [self.random_traffic(0, 300, addresses, privs=(PRIV_U,)),
                   self.random_traffic(1, 300, addresses, privs=(PRIV_U,)),
                   self.random_traffic(2 * guest, 300, addresses, virt=1, privs=(PRIV_U,)),
                   self.random_traffic(2 * guest + 1, 300, addresses, virt=1, privs=(PRIV_U,))]
        changes = [
            (0, CTX_SATP, sv48.atp(1)), (guest, CTX_VSATP, sv48.atp(2)),
            (0, CTX_SATP, 0), (guest, CTX_VSATP, 0),
            (guest, CTX_HGATP, gstage.atp(4)), (0, CTX_SATP, sv39.atp(3)),
            (guest, CTX_HGATP, 0), (guest, CTX_VSATP, sv39.atp(2)), (0, CTX_SATP, sv48.atp(1)),
        ]
        for hart, sel, value in changes:
            await self.edges(self.rng.randint(60, 220))
            await self.write_context(hart, sel, value)
            self.logger.info(f"edge {self.edge}: hart {hart} context {sel} = {value:#x}")
        await self.stop_traffic(traffic)
        await self.drain()


@pyuvm.test()
class EveryFenceForm(FenceTest):
    """Remap two pages, fence in every form with traffic in flight, then read them back on every port."""

    async def scenario(self):
        harts = self.cfg.num_harts
        single = self.single_table(MODE_SV39)
        gstage = self.gstage_table(MODE_SV39)
        background = {}
        for name, table, user in (("single", single, 0), ("gstage", gstage, 1)):
            background[name] = [table.map(0x6000_0000 + index * 0x1000, self.data_page(), SIZE_4K, r=1, w=1, x=1,
                                          u=user).va for index in range(16)]
        latencies = {}
        for step, (kind, virt, rs1_x0, rs2_x0, bcast) in enumerate(fence_forms()):
            gvma = kind in (FENCE_HFENCE_GVMA, FENCE_HINVAL_GVMA)
            table = gstage if gvma else single
            user = 1 if gvma else 0
            base = 0x1_0000_0000 + step * 0x20_0000
            private = table.map(base, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=user)
            shared = table.map(base + 0x1000, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=user, g=int(not gvma))

            # context of every hart for this form
            for hart in range(harts):
                if gvma:
                    await self.set_context(hart, vsatp=0, hgatp=gstage.atp(VMID))
                elif virt:
                    await self.set_context(hart, vsatp=single.atp(ASID), hgatp=0)
                else:
                    await self.set_context(hart, satp=single.atp(ASID))
            await self.set_broadcast((1 << harts) - 1 if bcast else 0)

            # warm every L1, then remap both pages
            warm = [(port, CoreRequest(va=mapping.va, priv=PRIV_S, virt=virt)) for port in range(self.cfg.num_l1)
                    for mapping in (private, shared)]
            await self.run_batch(warm)
            traffic = [self.random_traffic(port, 400, background["gstage" if gvma else "single"], virt=virt,
                                           privs=(PRIV_S,), accs=(ACC_READ, ACC_WRITE), max_gap=8)
                       for port in range(2 * (harts - 1), 2 * harts)]
            await self.edges(30)
            table.remap(private, self.now(), pa=self.data_page())
            table.remap(shared, self.now(), pa=self.data_page())
            await self.edges(2)

            # fence from hart 0
            target = private.va >> 2 if gvma else private.va
            operand = VMID if gvma else ASID
            fence_args = dict(rs1=target, rs2=operand, rs1_x0=rs1_x0, rs2_x0=rs2_x0, virt=virt,
                              vmid=VMID if gvma else 0)
            if kind in SVINVAL:
                await self.fence(0, FENCE_W_INVAL, wait=False)
                fence = await self.fence(0, kind, wait=False, **fence_args)
                last = await self.fence(0, FENCE_INVAL_IR, wait=False)
                await self.wait_fence(last)
            else:
                fence = await self.fence(0, kind, **fence_args)
            latencies.setdefault(FENCE_NAMES[kind], []).append(fence.latency)

            after = [(port, CoreRequest(va=mapping.va | 0x10, priv=PRIV_S, virt=virt))
                     for port in range(self.cfg.num_l1) for mapping in (private, shared)]
            await self.run_batch(after)
            await self.stop_traffic(traffic)
            await self.drain()
            self.logger.info(f"form {step}: {fence} bcast {bcast} done in {fence.latency} cycles, "
                             f"{self.scoreboard.checked} responses checked so far")
        for name, values in latencies.items():
            self.logger.info(f"{name}: {len(values)} fences, latency {min(values)} to {max(values)} cycles")


def test_top_fences():
    run_top(__file__)
