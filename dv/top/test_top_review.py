"""Review cases at the top level: address spaces, fence races, starvation and global entries"""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, First

from top_build import run_top
from model.pagetable import MODE_SV39, MODE_SV48, SIZE_2M, SIZE_4K, PageAllocator, make_envcfg
from env.bsw_config import (
    ACC_READ,
    ACC_WRITE,
    FENCE_HFENCE_GVMA,
    FENCE_HFENCE_VVMA,
    FENCE_SFENCE_VMA,
    PRIV_S,
    PRIV_U,
)
from env.bsw_core import CoreRequest
from env.bsw_tests import TopTest

VMID_GUEST = 6


@pyuvm.test()
class SameAsidPrivateSpaces(TopTest):
    """Two harts use ASID 0 for different tables; with SPACE at reset, hart 1 must walk its own."""

    async def scenario(self):
        first = self.single_table(MODE_SV39)
        second = self.single_table(MODE_SV39)
        pages = {}
        for index in range(8):
            va = 0x10000 + index * 0x1000
            pages[va] = (first.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1).pa,
                         second.map(va, self.data_page(), SIZE_4K, r=1, w=1, u=1).pa)
        other = 1 % self.cfg.num_harts
        await self.set_context(0, satp=first.atp(0))
        await self.set_context(other, satp=second.atp(0))
        wrong = 0
        for va, (pa_first, pa_second) in pages.items():
            mine = await self.translate(0, va, priv=PRIV_U)
            theirs = await self.translate(2 * other + 1, va, priv=PRIV_U)
            wrong += int(theirs.response["pa"] >> 12 != pa_second >> 12)
            self.logger.info(f"va {va:#x}: hart 0 got {mine.response['pa']:#x}, hart {other} got "
                             f"{theirs.response['pa']:#x} (own page {pa_second:#x})")
        self.expect(wrong == 0, f"hart {other} got hart 0's translation for {wrong} pages")

        # both harts at once
        traffic = [self.random_traffic(port, 100, list(pages), privs=(PRIV_U,)) for port in range(2 * other + 2)]
        await self.stop_traffic(traffic)
        await self.drain()


@pyuvm.test()
class FenceDuringLeafRead(TopTest):
    """A by-address fence accepted while the walk's leaf read is in flight; the stale PTE must not be used after done."""

    async def scenario(self):
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency = slice_agent.memory.max_latency = 120
        table = self.single_table(MODE_SV39)
        harts = self.cfg.num_harts
        await self.set_space([0] * harts)
        await self.set_broadcast((1 << harts) - 1)
        for hart in range(harts):
            await self.set_context(hart, satp=table.atp(1))

        for step, delay in enumerate((0, 5, 20, 40, 60)):
            mapping = table.map(0x2_0000_0000 + step * 0x20_0000, self.data_page(), SIZE_4K, r=1, w=1)
            leaf = table.pte_address(mapping.va, 0)
            seen = Event()
            read_edge = []

            def leaf_read(edge, seen=seen, read_edge=read_edge):
                read_edge.append(edge)
                seen.set()

            for slice_agent in self.env.slices:
                slice_agent.memory.watch[leaf] = leaf_read
            item = CoreRequest(va=mapping.va | 8, priv=PRIV_S)
            self.send(0, [item])
            await seen.wait()
            await self.edges(delay)
            new_pa = self.data_page()
            table.remap(mapping, self.now(), pa=new_pa)
            await self.edges(1)
            fence = await self.fence(0, FENCE_SFENCE_VMA, rs1=mapping.va, rs1_x0=False)
            joined = CoreRequest(va=mapping.va | 0x10, priv=PRIV_S)
            self.send(2 * (harts - 1) + 1, [joined])
            again = await self.translate(1, mapping.va | 0x18, priv=PRIV_S)
            await self.wait_answer(item)
            await self.wait_answer(joined)
            for slice_agent in self.env.slices:
                slice_agent.memory.watch.pop(leaf, None)
            late = [entry for entry in (item, joined, again) if entry.response_edge > fence.done_edge
                    and entry.response["pa"] >> 12 != new_pa >> 12]
            self.logger.info(f"delay {delay}: leaf read at edge {read_edge[0]}, fence {fence.accept_edge} to "
                             f"{fence.done_edge}, first answer at edge {item.response_edge} "
                             f"pa {item.response['pa']:#x} (new {new_pa:#x})")
            self.expect(not late, f"delay {delay}: {len(late)} answers after done used the old PTE")


@pyuvm.test()
class FenceStormStarvation(TopTest):
    """Hart 0 fences x0, x0 every 100 cycles while hart 1's Sv48 misses must still be answered."""

    async def scenario(self):
        table = self.single_table(MODE_SV48)
        pages = [table.map((index + 1) << 39 | 0x1000, self.data_page(), SIZE_4K, r=1, w=1, u=1)
                 for index in range(4)]
        other = 1 % self.cfg.num_harts
        await self.set_context(other, satp=table.atp(2))
        await self.set_context(0, satp=table.atp(1))
        stop = []
        fences = []

        async def storm():
            while not stop:
                fences.append(await self.fence(0, FENCE_SFENCE_VMA, wait=False))
                await self.edges(100)

        task = cocotb.start_soon(storm())
        await self.edges(50)
        answers = []
        for mapping in pages:
            item = CoreRequest(va=mapping.va, priv=PRIV_U)
            self.send(2 * other + 1, [item])
            await self.wait_answer(item, timeout=40000)
            answers.append(item)
            self.logger.info(f"miss {mapping.va:#x} answered after {item.latency} cycles with "
                             f"{len(fences)} fences issued so far")
        stop.append(True)
        await task
        for fence in fences:
            await self.wait_fence(fence)
        latest = max(item.latency for item in answers)
        self.logger.info(f"longest answer under the fence storm {latest} cycles; {len(fences)} fences done, "
                         f"latency up to {max(fence.latency for fence in fences)} cycles")


@pyuvm.test()
class GlobalOverNonGlobal(TopTest):
    """A global fill over another ASID's entry for the same page: later lookups get one of the two, never a mix."""

    async def scenario(self):
        private_table = self.single_table(MODE_SV39)
        global_table = self.single_table(MODE_SV39)
        # pick two pages whose OR is a third page, so a merged match is visible
        private_pa, global_pa = self.data_page(), self.data_page()
        while (private_pa | global_pa) in (private_pa, global_pa):
            private_pa, global_pa = global_pa, self.data_page()
        va = 0x0030_0000
        private_table.map(va, private_pa, SIZE_4K, r=1, w=1, u=0)
        global_table.map(va, global_pa, SIZE_4K, r=1, w=1, u=0, g=1)
        harts = self.cfg.num_harts
        await self.set_space([0] * harts)
        allowed = {private_pa >> 12, global_pa >> 12}

        def either(record, row):
            return record["va"] >> 12 == va >> 12 and not row["fault"] and row["pa"] >> 12 in allowed

        self.scoreboard.also_acceptable = either
        for hart in range(harts):
            for port in (2 * hart, 2 * hart + 1):
                for table, asid in ((private_table, 1), (global_table, 2), (private_table, 1)):
                    await self.set_context(hart, satp=table.atp(asid))
                    item = await self.translate(port, va | 0x20, priv=PRIV_S, acc=ACC_READ)
                    self.logger.info(f"port {port} ASID {asid}: {item}")
                    self.expect(not item.response["fault"] and item.response["pa"] >> 12 in allowed,
                                f"port {port} ASID {asid} got {item}, expected {private_pa:#x} or {global_pa:#x}")
        self.logger.info(f"{self.scoreboard.accepted_by_rule} answers took the other ASID's global entry")


@pyuvm.test()
class GStageWriteProtect(TopTest):
    """A cached G-stage-only entry meets a store to a write-protected or clean page: guest-page fault with GPA."""

    async def scenario(self):
        table = self.gstage_table(MODE_SV39)
        protected = table.map(0x4000_0000, self.data_page(), SIZE_4K, r=1, w=1, x=0, u=1)
        clean = table.map(0x4000_1000, self.data_page(), SIZE_4K, r=1, w=1, x=0, u=1, d=0)
        await self.set_context(0, vsatp=0, hgatp=table.atp(VMID_GUEST), henvcfg=make_envcfg(0, 0),
                               menvcfg=make_envcfg(0, 0))
        await self.translate(1, protected.va | 0x100, priv=PRIV_S, acc=ACC_READ, virt=1)
        await self.translate(1, clean.va | 0x100, priv=PRIV_S, acc=ACC_READ, virt=1)
        table.remap(protected, self.now(), w=0)
        await self.fence(0, FENCE_HFENCE_GVMA, rs1=protected.va >> 2, rs1_x0=False, rs2=VMID_GUEST, rs2_x0=False,
                         virt=1, vmid=VMID_GUEST)
        for mapping in (protected, clean):
            item = await self.translate(1, mapping.va | 0x208, priv=PRIV_S, acc=ACC_WRITE, virt=1)
            self.logger.info(f"store to {mapping.va:#x}: {item}")
            self.expect(item.response["fault"] and item.response["cause"] == 23
                        and item.response["gpa"] == mapping.va | 0x208,
                        f"store to {mapping.va:#x} got {item}, expected a store guest-page fault with its GPA")


@pyuvm.test()
class GlobalAcrossVmids(TopTest):
    """Two guests reuse ASID 7; one maps a page global. The other guest must never see it."""

    async def scenario(self):
        guest_pages = PageAllocator(0x20, 0xFFFFF)
        tables = []
        for vmid, global_bit in ((1, 1), (2, 0)):
            gstage = self.gstage_table(MODE_SV39)
            guest = self.guest_table(MODE_SV39, gstage, guest_pages)
            gpa = guest_pages.alloc() << 12
            guest.map(0x7000_0000, gpa, SIZE_4K, r=1, w=1, u=0, g=global_bit)
            host = gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            tables.append((vmid, guest, gstage, host.pa))
        for round_number in range(2):
            for vmid, guest, gstage, host_pa in tables:
                await self.set_context(0, vsatp=guest.atp(7), hgatp=gstage.atp(vmid))
                item = await self.translate(1, 0x7000_0040, priv=PRIV_S, virt=1)
                self.logger.info(f"round {round_number} VMID {vmid}: {item}")
                self.expect(not item.response["fault"] and item.response["pa"] >> 12 == host_pa >> 12,
                            f"VMID {vmid} got {item}, expected {host_pa:#x}")


@pyuvm.test()
class SplitSuperpageFence(TopTest):
    """A 2 MiB guest page over 4 KiB host pages, remapped and fenced by its base address, must not hit afterwards."""

    async def scenario(self):
        guest_pages = PageAllocator(0x40, 0xFFFFF)
        gstage = self.gstage_table(MODE_SV39)
        guest = self.guest_table(MODE_SV39, gstage, guest_pages)
        regions = []
        for _ in range(2):
            gpa = guest_pages.alloc(512, align=512) << 12
            for piece in range(8):
                gstage.map(gpa + piece * 0x1000, self.data_page(), SIZE_4K, r=1, w=1, u=1)
            regions.append(gpa)
        base = 0x4000_0000
        mapping = guest.map(base, regions[0], SIZE_2M, r=1, w=1, u=0)
        hart = 0
        await self.set_context(hart, vsatp=guest.atp(3), hgatp=gstage.atp(VMID_GUEST))
        pieces = [base + piece * 0x1000 + 0x40 for piece in (0, 5, 7)]
        before = await self.run_batch([(port, CoreRequest(va=va, priv=PRIV_S, virt=1)) for port in (0, 1)
                                       for va in pieces])
        guest.remap(mapping, self.now(), pa=regions[1])
        await self.edges(2)
        fence = await self.fence(hart, FENCE_HFENCE_VVMA, rs1=base, rs1_x0=False, virt=1, vmid=VMID_GUEST)
        after = await self.run_batch([(port, CoreRequest(va=va, priv=PRIV_S, virt=1)) for port in (0, 1)
                                      for va in pieces])
        stale = [item for item in after if not item.response["fault"]
                 and item.response["pa"] >> 12 in {entry.response["pa"] >> 12 for entry in before}]
        self.logger.info(f"HFENCE.VVMA by base done in {fence.latency} cycles; {len(stale)} of {len(after)} pieces "
                         f"still gave the old host page")
        self.expect(not stale, f"{len(stale)} pieces of the split superpage hit after the fence")


@pyuvm.test()
class GvmaStream(TopTest):
    """By-address HFENCE.GVMA every 250 cycles while the same VM runs random misses: every miss is answered."""

    async def scenario(self):
        gstage = self.gstage_table(MODE_SV48)
        addresses = [gstage.map(0x1_0000_0000 + index * 0x20_1000, self.data_page(), SIZE_4K, r=1, w=1, u=1).va
                     for index in range(32)]
        guest = 1 % self.cfg.num_harts
        await self.set_context(guest, vsatp=0, hgatp=gstage.atp(VMID_GUEST))
        traffic = [self.random_traffic(port, 80, addresses, virt=1, privs=(PRIV_U,)) for port in (2 * guest,
                                                                                                  2 * guest + 1)]
        fences = []
        while not all(task.done() for _, task in traffic):
            target = self.rng.choice(addresses)
            fences.append(await self.fence(0, FENCE_HFENCE_GVMA, rs1=target >> 2, rs1_x0=False, rs2=VMID_GUEST,
                                           rs2_x0=False, virt=0, wait=False))
            await self.edges(250)
        await self.drain()
        answered = sum(len(sequence.sent) for sequence, _ in traffic)
        self.logger.info(f"{answered} misses answered under {len(fences)} by-address HFENCE.GVMA")


@pyuvm.test()
class NestedCachedPointerGvma(TopTest):
    """A walk from a cached VS pointer while the hypervisor moves the guest's level-1 table: HFENCE.GVMA of its GPA."""

    async def scenario(self):
        guest_pages = PageAllocator(0x60, 0xFFFFF)
        gstage = self.gstage_table(MODE_SV39)
        guest = self.guest_table(MODE_SV39, gstage, guest_pages)
        shadow = self.guest_table(MODE_SV39, gstage, guest_pages)
        base = 0x4000_0000
        addresses = [base + 0x1000, base + 0x5000, base + 0x9000]

        # build the old and the replacement level-1 tables
        old_pages, new_pages = {}, {}
        for table, pages in ((guest, old_pages), (shadow, new_pages)):
            for va in addresses:
                gpa = guest_pages.alloc() << 12
                table.map(va, gpa, SIZE_4K, r=1, w=1, u=0)
                pages[va] = gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, u=1).pa
        table_gpa = guest.table_ppn(base, 1) << 12
        table_entry = next(mapping for mapping in gstage.mappings if mapping.contains(table_gpa))
        old_table_pa = gstage.lookup(table_gpa)
        new_table_pa = gstage.lookup(shadow.table_ppn(base, 1) << 12)
        pointer_pa = gstage.lookup(guest.pte_address(base, 1))
        first, second = addresses[:2]
        leaf_pa = gstage.lookup(guest.pte_address(second, 0))
        self.logger.info(f"level-1 table at GPA {table_gpa:#x}, host {old_table_pa:#x}; replacement at host "
                         f"{new_table_pa:#x}; held leaf PTE at {leaf_pa:#x}")

        hart = 0
        await self.set_context(hart, vsatp=guest.atp(4), hgatp=gstage.atp(VMID_GUEST), menvcfg=make_envcfg(0, 0),
                               henvcfg=make_envcfg(0, 0))

        # warm the VS walk cache
        warm = await self.translate(1, first | 0x40, priv=PRIV_S, virt=1)
        self.logger.info(f"warm-up miss: {warm}")

        # start a second miss and hold its leaf read
        seen = Event()
        read_edge = []

        def leaf_read(edge):
            read_edge.append(edge)
            seen.set()

        for slice_agent in self.env.slices:
            slice_agent.memory.watch[leaf_pa] = leaf_read
            slice_agent.memory.hold(leaf_pa)
        start_edge = self.edge
        flight = CoreRequest(va=second | 0x80, priv=PRIV_S, virt=1)
        self.send(1, [flight])
        await First(seen.wait(), ClockCycles(self.dut.clk, 3000))
        self.expect(seen.is_set(), f"the second miss never read its leaf PTE at {leaf_pa:#x}")
        pointer_reads = sum(1 for slice_agent in self.env.slices for edge, pa in slice_agent.memory.read_log
                            if edge >= start_edge and pa == pointer_pa)
        self.logger.info(f"second miss read its leaf at edge {read_edge[:1]}, level-1 pointer reads since the "
                         f"request {pointer_reads} (0 means it started from the cached VS pointer)")

        # move the table page and fence its GPA
        gstage.remap(table_entry, self.now(), pa=new_table_pa)
        await self.edges(1)
        fence = await self.fence(hart, FENCE_HFENCE_GVMA, rs1=table_gpa >> 2, rs1_x0=False, rs2=VMID_GUEST,
                                 rs2_x0=False, virt=1, vmid=VMID_GUEST, wait=False)
        await First(fence.done.wait(), ClockCycles(self.dut.clk, 3000))
        self.expect(fence.done.is_set(), "HFENCE.GVMA not done within 3000 cycles while the leaf read was held")
        self.logger.info(f"HFENCE.GVMA accepted at edge {fence.accept_edge}, done at edge {fence.done_edge}")

        # release the old leaf read, then ask again after done
        for slice_agent in self.env.slices:
            slice_agent.memory.watch.pop(leaf_pa, None)
            slice_agent.memory.release(leaf_pa)
        await self.wait_fence(fence)
        later = [await self.translate(port, va | 0xC0, priv=PRIV_S, virt=1) for port in (0, 1) for va in addresses]
        await self.wait_answer(flight)

        # judge every answer after done
        stale = []
        for item in [flight] + later:
            va = item.va & ~0xFFF
            got = None if item.response["fault"] else item.response["pa"] & ~0xFFF
            source = "new" if got == new_pages[va] else "old" if got == old_pages[va] else "other"
            self.logger.info(f"{item}: {source} table, answered at edge {item.response_edge}")
            if item.response_edge > fence.done_edge and source != "new":
                stale.append(item)
        self.expect(not stale, f"{len(stale)} answers after done did not come from the new level-1 table")
        rejected = [record for record, _, _ in self.scoreboard.mismatches if record["va"] == flight.va]
        self.expect(not rejected, "the scoreboard rejected the answer of the miss in flight")



@pyuvm.test()
class GvmaCoversVsPointer(TopTest):
    """The guest moves a VS level-1 pointer and the hypervisor fences with HFENCE.GVMA of the VMID only.

    HFENCE.GVMA without an address covers every V=1 translation of its VMID, VS-stage PTEs
    included, so neither a cached VS pointer nor a walk that read the old pointer may answer
    after done. The scoreboard judges this, and every answer after done is also matched to
    the old or the new level-0 table here.
    """

    async def scenario(self):
        guest_pages = PageAllocator(0x60, 0xFFFFF)
        gstage = self.gstage_table(MODE_SV39)
        guest = self.guest_table(MODE_SV39, gstage, guest_pages)
        shadow = self.guest_table(MODE_SV39, gstage, guest_pages)
        base = 0x4000_0000
        addresses = [base + 0x1000, base + 0x5000, base + 0x9000, base + 0xD000]

        # build the old and the replacement level-0 tables under one level-1 entry
        old_pages, new_pages = {}, {}
        for table, pages in ((guest, old_pages), (shadow, new_pages)):
            for va in addresses:
                gpa = guest_pages.alloc() << 12
                table.map(va, gpa, SIZE_4K, r=1, w=1, u=0)
                pages[va] = gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, u=1).pa
        held_va = addresses[-1]
        held_pa = gstage.lookup(guest.pte_address(held_va, 0))
        self.logger.info(f"level-1 entry at GPA {guest.pte_address(base, 1):#x}; held leaf PTE at {held_pa:#x}")

        hart = 0
        await self.set_context(hart, vsatp=guest.atp(4), hgatp=gstage.atp(VMID_GUEST), menvcfg=make_envcfg(0, 0),
                               henvcfg=make_envcfg(0, 0))

        # warm both L1s, the L2 and the VS walk cache
        for port in (0, 1):
            for va in addresses[:-1]:
                await self.translate(port, va | 0x40, priv=PRIV_S, virt=1)

        # start a miss that reads the old pointer and hold its leaf read
        seen = Event()
        for slice_agent in self.env.slices:
            slice_agent.memory.watch[held_pa] = lambda edge: seen.set()
            slice_agent.memory.hold(held_pa)
        flight = CoreRequest(va=held_va | 0x80, priv=PRIV_S, virt=1)
        self.send(1, [flight])
        await First(seen.wait(), ClockCycles(self.dut.clk, 3000))
        self.expect(seen.is_set(), f"the held miss never read its leaf PTE at {held_pa:#x}")

        # move the level-1 pointer to the replacement table and fence the VMID
        guest.write_pte(base, 1, shadow.read_pte(base, 1), self.now())
        await self.edges(1)
        fence = await self.fence(hart, FENCE_HFENCE_GVMA, rs2=VMID_GUEST, rs2_x0=False, wait=False)
        await First(fence.done.wait(), ClockCycles(self.dut.clk, 3000))
        self.expect(fence.done.is_set(), "HFENCE.GVMA not done within 3000 cycles while the leaf read was held")
        self.logger.info(f"HFENCE.GVMA accepted at edge {fence.accept_edge}, done at edge {fence.done_edge}")

        # release the old leaf read and ask again after done
        for slice_agent in self.env.slices:
            slice_agent.memory.watch.pop(held_pa, None)
            slice_agent.memory.release(held_pa)
        await self.wait_fence(fence)
        later = [await self.translate(port, va | 0xC0, priv=PRIV_S, virt=1) for port in (0, 1) for va in addresses]
        await self.wait_answer(flight)

        # judge every answer after done
        stale = []
        for item in [flight] + later:
            va = item.va & ~0xFFF
            got = None if item.response["fault"] else item.response["pa"] & ~0xFFF
            source = "new" if got == new_pages[va] else "old" if got == old_pages[va] else "other"
            self.logger.info(f"{item}: {source} table, answered at edge {item.response_edge}")
            if item.response_edge > fence.done_edge and source != "new":
                stale.append(item)
        self.expect(not stale, f"{len(stale)} answers after done did not come from the new level-0 table")


@pyuvm.test()
class OldRootUntilFence(TopTest):
    """A root changes under one ASID or VMID without a fence, and the covering fence follows later.

    Entries made under the old root carry the same tag, so either root may answer until the
    fence is done and only the new one after it. The steps change satp, then vsatp, then hgatp.
    """

    async def scenario(self):
        hart = 0
        vas = [0x4000_0000 + 0x3000 * index for index in range(4)]
        await self.set_context(hart, menvcfg=make_envcfg(0, 0), henvcfg=make_envcfg(0, 0))

        # single stage under ASID 5
        tables = [self.single_table(MODE_SV39) for _ in range(2)]
        pages = {va: [table.map(va, self.data_page(), SIZE_4K, r=1, w=1).pa for table in tables] for va in vas}
        await self.set_context(hart, satp=tables[0].atp(5))
        await self.root_step("satp", vas, pages, dict(satp=tables[1].atp(5)),
                             dict(kind=FENCE_SFENCE_VMA, rs2=5, rs2_x0=False), virt=0)

        # VS stage under ASID 4 and VMID_GUEST
        guest_pages = PageAllocator(0x60, 0xFFFFF)
        gstage = self.gstage_table(MODE_SV39)
        guests = [self.guest_table(MODE_SV39, gstage, guest_pages) for _ in range(2)]
        gpas = {va: [guest.map(va, guest_pages.alloc() << 12, SIZE_4K, r=1, w=1).pa for guest in guests] for va in vas}
        pages = {va: [gstage.map(gpa, self.data_page(), SIZE_4K, r=1, w=1, u=1).pa for gpa in gpas[va]] for va in vas}
        await self.set_context(hart, satp=0, vsatp=guests[0].atp(4), hgatp=gstage.atp(VMID_GUEST))
        await self.root_step("vsatp", vas, pages, dict(vsatp=guests[1].atp(4)),
                             dict(kind=FENCE_HFENCE_VVMA, vmid=VMID_GUEST), virt=1)

        # G stage: a second table that maps the same table pages and new data pages
        moved = {gpas[va][1]: self.data_page() for va in vas}
        second = self.gstage_table(MODE_SV39)
        for mapping in list(gstage.mappings):
            second.map(mapping.va, moved.get(mapping.va, mapping.pa), mapping.size, **mapping.flags)
        pages = {va: [pages[va][1], moved[gpas[va][1]]] for va in vas}
        await self.root_step("hgatp", vas, pages, dict(hgatp=second.atp(VMID_GUEST)),
                             dict(kind=FENCE_HFENCE_GVMA, rs2=VMID_GUEST, rs2_x0=False), virt=1)

    async def root_step(self, label, vas, pages, context, fence, virt):
        """Warm both L1s, change the root, ask, fence and ask again."""
        hart = 0
        for port in (0, 1):
            for va in vas:
                await self.translate(port, va | 0x40, priv=PRIV_S, virt=virt)
        await self.set_context(hart, **context)
        before = [await self.translate(port, va | 0x80, priv=PRIV_S, virt=virt) for port in (0, 1) for va in vas]
        item = await self.fence(hart, **fence)
        after = [await self.translate(port, va | 0xC0, priv=PRIV_S, virt=virt) for port in (0, 1) for va in vas]

        # match every answer to the old or the new root
        def source(request):
            got = None if request.response["fault"] else request.response["pa"] & ~0xFFF
            old, new = pages[request.va & ~0xFFF]
            return "old" if got == old else "new" if got == new else "other"

        counts = {name: sum(source(request) == name for request in before) for name in ("old", "new", "other")}
        self.logger.info(f"{label}: before the fence {counts['old']} answers from the old root and "
                         f"{counts['new']} from the new one, fence done in {item.latency} cycles")
        self.expect(counts["other"] == 0, f"{label}: {counts['other']} answers before the fence from neither root")
        stale = [request for request in after if source(request) != "new"]
        self.expect(not stale, f"{label}: {len(stale)} answers after done did not come from the new root")

def test_top_review():
    run_top(__file__)
