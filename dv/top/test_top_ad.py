"""Hardware A/D update at the top level"""

import os
import random

import pyuvm
from cocotb.triggers import ClockCycles, Event, First, RisingEdge, Timer

from top_build import run_top
from model.pagetable import (
    MODE_SV39,
    MODE_SV48,
    PTE_A,
    PTE_D,
    PTE_V,
    SIZE_2M,
    SIZE_4K,
    PageAllocator,
    make_envcfg,
)
from model.refmodel import CAUSE_LOAD_PAGE, GUEST_CAUSE, Outcome
from env.bsw_config import (
    ACC_EXEC,
    ACC_READ,
    ACC_WRITE,
    FENCE_HFENCE_GVMA,
    FENCE_HFENCE_VVMA,
    FENCE_SFENCE_VMA,
    PRIV_S,
    PRIV_U,
    REG_SLICE_BASE,
    REG_SLICE_STRIDE,
)
from env.bsw_core import CoreRequest
from env.bsw_env import CLOCK_NS
from env.bsw_memory import RESP_DECERR, RESP_SLVERR
from env.bsw_tests import TopTest

REG_AC_ISSUED = 0x14
REG_AC_LOST = 0x18
ACCESS_FAULT = {ACC_READ: 5, ACC_WRITE: 7, ACC_EXEC: 1}
ACC_NAMES = {ACC_READ: "load", ACC_WRITE: "store", ACC_EXEC: "fetch"}
MODE_NAMES = {MODE_SV39: "Sv39", MODE_SV48: "Sv48"}
VMID_GUEST = 9
ADUE_ON = make_envcfg(1, 0)
ADUE_OFF = make_envcfg(0, 0)


def seen(item):
    rsp = item.response
    return Outcome.from_response(rsp["pa"], rsp["pbmt"], rsp["fault"], rsp["cause"], rsp["gpa"], rsp["implicit"],
                                 rsp["implicit_write"])


def bits_text(pte):
    return ("A" if pte & PTE_A else "-") + ("D" if pte & PTE_D else "-")


class NestedImage:
    """A VS-stage table over a G-stage table, with the G-stage leaves of the guest table pages kept apart."""

    def __init__(self, test, vs_mode=MODE_SV39, g_mode=MODE_SV39):
        self.test = test
        self.gstage = test.gstage_table(g_mode)
        self.guest_pages = PageAllocator(0x10, 0xFFFFF)
        self.guest = test.guest_table(vs_mode, self.gstage, self.guest_pages)
        self.data = []

    def map(self, va, vs_flags=None, g_flags=None):
        """Map one 4 KiB guest page and its host page and return (VS mapping, G-stage mapping)."""
        gpa = self.guest_pages.alloc() << 12
        vs = self.guest.map(va, gpa, SIZE_4K, **dict(dict(r=1, w=1, x=1, u=1), **(vs_flags or {})))
        g = self.gstage.map(gpa, self.test.data_page(), SIZE_4K, **dict(dict(r=1, w=1, x=1, u=1), **(g_flags or {})))
        self.data.append(g)
        return vs, g

    def table_mappings(self):
        """Return the G-stage leaves that map guest table pages."""
        return [mapping for mapping in self.gstage.mappings if mapping not in self.data]

    def table_leaf(self, gpa):
        """Return the G-stage leaf that maps the guest table page of gpa."""
        return next(mapping for mapping in self.table_mappings() if mapping.contains(gpa))

    def leaf_gpa(self, va):
        """Return the guest-physical address of the VS-stage leaf PTE of va."""
        return self.guest.pte_address(va, 0)

    def leaf_host(self, va):
        return self.guest.space.physical(self.leaf_gpa(va))

    def atp(self):
        return self.guest.atp(5), self.gstage.atp(VMID_GUEST)


class AdTest(TopTest):
    """Direct checks of PTE bits and responses on top of the scoreboard."""

    def atomic_records(self):
        return self.env.atomics()

    def atomics_on(self, pa):
        return [record for record in self.atomic_records() if record.pa >> 3 == pa >> 3]

    def pte(self, address):
        return self.memory.read(address)

    def expect_bits(self, label, address, a, d):
        pte = self.pte(address)
        self.logger.info(f"{label}: PTE at {address:#x} is {pte:#x} ({bits_text(pte)})")
        self.expect(bool(pte & PTE_A) == bool(a), f"{label}: A is {int(bool(pte & PTE_A))}, expected {int(a)}")
        self.expect(bool(pte & PTE_D) == bool(d), f"{label}: D is {int(bool(pte & PTE_D))}, expected {int(d)}")

    def expect_outcome(self, label, item, expected):
        self.logger.info(f"{label}: {item}")
        self.expect(seen(item) == expected, f"{label}: got {seen(item)}, expected {expected}")

    async def access(self, port, va, acc, **fields):
        fields.setdefault("priv", PRIV_S)
        return await self.translate(port, va, acc=acc, **fields)

    def slice_register(self, index, offset):
        return REG_SLICE_BASE + REG_SLICE_STRIDE * index + offset

    def atomic_marks(self):
        return {index: len(slice_agent.memory.atomic_log) for index, slice_agent in enumerate(self.env.slices)}

    async def check_atomic_counters(self, marks):
        for index, slice_agent in enumerate(self.env.slices):
            records = slice_agent.memory.atomic_log[marks[index]:]
            issued = len(records)
            lost = sum(1 for record in records if record.lost)
            read_issued = await self.reg_read(self.slice_register(index, REG_AC_ISSUED))
            read_lost = await self.reg_read(self.slice_register(index, REG_AC_LOST))
            self.logger.info(f"slice {index}: AC_ISSUED {read_issued} AC_LOST {read_lost}, memory model saw "
                             f"{issued} AtomicCompares and {lost} lost compares")
            self.expect(read_issued == issued, f"slice {index}: AC_ISSUED reads {read_issued}, expected {issued}")
            self.expect(read_lost == lost, f"slice {index}: AC_LOST reads {read_lost}, expected {lost}")

            # Clear both counters with a write
            for offset, label in ((REG_AC_ISSUED, "AC_ISSUED"), (REG_AC_LOST, "AC_LOST")):
                await self.reg_write(self.slice_register(index, offset), 0x1234)
                value = await self.reg_read(self.slice_register(index, offset))
                self.expect(value == 0, f"slice {index}: {label} reads {value} after a clearing write")

    def home_memory(self, va):
        return self.env.slices[self.cfg.home_slice(va)].memory


@pyuvm.test()
class SingleStageUpdates(AdTest):
    """A set on a load or fetch and A and D on a store, in Sv39 and Sv48, with stores to clean cached pages."""

    async def scenario(self):
        for mode in (MODE_SV39, MODE_SV48):
            table = self.single_table(mode)
            base = 0x5000_0000
            fresh = [table.map(base + index * 0x1000, self.data_page(), SIZE_4K, r=1, w=1, x=1, a=0, d=0)
                     for index in range(6)]
            accessed = table.map(base + 0x10_0000, self.data_page(), SIZE_4K, r=1, w=1, a=1, d=0)
            await self.set_context(0, satp=table.atp(1 + mode), menvcfg=ADUE_ON)
            name = MODE_NAMES[mode]

            # Set A on loads and fetches, A and D on stores
            for index, (acc, port) in enumerate(((ACC_READ, 1), (ACC_EXEC, 0), (ACC_WRITE, 1))):
                mapping = fresh[index]
                item = await self.access(port, mapping.va | 0x40, acc)
                self.expect_outcome(f"{name} {ACC_NAMES[acc]}", item, Outcome.ok(mapping.pa | 0x40))
                self.expect_bits(f"{name} {ACC_NAMES[acc]}", mapping.pte_addresses[0], 1, acc == ACC_WRITE)

            # Set D alone on a page that has A
            item = await self.access(1, accessed.va, ACC_WRITE)
            self.expect_outcome(f"{name} store to an accessed page", item, Outcome.ok(accessed.pa))
            self.expect_bits(f"{name} store to an accessed page", accessed.pte_addresses[0], 1, 1)

            # Store to a clean page that sits in the same L1 and in the L2
            mapping = fresh[3]
            await self.access(1, mapping.va, ACC_READ)
            hit = await self.access(1, mapping.va | 8, ACC_READ)
            self.logger.info(f"{name}: second load latency {hit.latency} (L1 hit)")
            before = len(self.atomics_on(mapping.pte_addresses[0]))
            item = await self.access(1, mapping.va | 0x10, ACC_WRITE)
            self.expect_outcome(f"{name} store after a load on one port", item, Outcome.ok(mapping.pa | 0x10))
            self.expect_bits(f"{name} store after a load on one port", mapping.pte_addresses[0], 1, 1)
            self.expect(len(self.atomics_on(mapping.pte_addresses[0])) == before + 1,
                        f"{name}: the store to a clean page in the L1 made no AtomicCompare")

            # Store from the other L1 to a clean page that only the L2 holds
            mapping = fresh[4]
            await self.access(0, mapping.va, ACC_READ)
            item = await self.access(1, mapping.va | 0x18, ACC_WRITE)
            self.expect_outcome(f"{name} store after a load on the other port", item, Outcome.ok(mapping.pa | 0x18))
            self.expect_bits(f"{name} store after a load on the other port", mapping.pte_addresses[0], 1, 1)

            # Set D on the pages that a load or fetch left clean, then expect no more updates
            for mapping in fresh[:5]:
                await self.access(1, mapping.va, ACC_WRITE)
                self.expect_bits(f"{name} store to {mapping.va:#x}", mapping.pte_addresses[0], 1, 1)
            count = len(self.atomic_records())
            for mapping in fresh[:5]:
                await self.access(0, mapping.va, ACC_READ)
                await self.access(1, mapping.va, ACC_WRITE)
            self.expect(len(self.atomic_records()) == count,
                        f"{name}: {len(self.atomic_records()) - count} AtomicCompares on pages already dirty")

            # Check that a page left alone keeps its bits
            self.expect_bits(f"{name} untouched page", fresh[5].pte_addresses[0], 0, 0)
            self.logger.info(f"{name}: {len(self.atomic_records())} AtomicCompares so far")


@pyuvm.test()
class NestedUpdates(AdTest):
    """VS-stage updates under henvcfg.ADUE and G-stage updates under menvcfg.ADUE, explicit and implicit."""

    async def scenario(self):
        for vs_mode, g_mode in ((MODE_SV39, MODE_SV39), (MODE_SV48, MODE_SV48)):
            name = f"{MODE_NAMES[vs_mode]} over {MODE_NAMES[g_mode]}x4"
            image = NestedImage(self, vs_mode, g_mode)
            base = 0x7000_0000
            pages = [image.map(base + index * 0x1000, dict(a=0, d=0), dict(a=0, d=0)) for index in range(6)]

            # Clear A and D in the G-stage leaves of every guest table page
            for mapping in image.table_mappings():
                image.gstage.remap(mapping, self.now(), a=0, d=0)
            vsatp, hgatp = image.atp()
            await self.set_context(0, vsatp=vsatp, hgatp=hgatp, menvcfg=ADUE_ON, henvcfg=ADUE_ON)
            await self.fence(0, FENCE_HFENCE_GVMA)

            # Load: A in both leaves and in the table pages' G leaves, D in the leaf table page's G leaf
            vs, g = pages[0]
            count = len(self.atomic_records())
            item = await self.access(1, vs.va | 0x20, ACC_READ, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} load", item, Outcome.ok(g.pa | 0x20))
            self.logger.info(f"{name} load: {len(self.atomic_records()) - count} AtomicCompares in one walk")
            self.expect_bits(f"{name} load, VS leaf", image.leaf_host(vs.va), 1, 0)
            self.expect_bits(f"{name} load, G leaf", g.pte_addresses[0], 1, 0)
            leaf_table = image.table_leaf(image.leaf_gpa(vs.va))
            self.expect_bits(f"{name} load, G leaf of the VS leaf's table page", leaf_table.pte_addresses[0], 1, 1)
            for mapping in image.table_mappings():
                if mapping is not leaf_table:
                    self.expect_bits(f"{name} load, G leaf of table page {mapping.va:#x}", mapping.pte_addresses[0],
                                     1, 0)

            # Store: A and D in both leaves
            vs, g = pages[1]
            item = await self.access(1, vs.va | 0x28, ACC_WRITE, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} store", item, Outcome.ok(g.pa | 0x28))
            self.expect_bits(f"{name} store, VS leaf", image.leaf_host(vs.va), 1, 1)
            self.expect_bits(f"{name} store, G leaf", g.pte_addresses[0], 1, 1)

            # Fetch, then store to the page that the fetch left clean
            vs, g = pages[2]
            item = await self.access(0, vs.va, ACC_EXEC, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} fetch", item, Outcome.ok(g.pa))
            self.expect_bits(f"{name} fetch, VS leaf", image.leaf_host(vs.va), 1, 0)
            item = await self.access(0, vs.va | 8, ACC_WRITE, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} store after fetch", item, Outcome.ok(g.pa | 8))
            self.expect_bits(f"{name} store after fetch, VS leaf", image.leaf_host(vs.va), 1, 1)
            self.expect_bits(f"{name} store after fetch, G leaf", g.pte_addresses[0], 1, 1)

            # Clear henvcfg.ADUE, so the VS leaf faults while the G-stage is still updated
            await self.set_context(0, henvcfg=ADUE_OFF)
            vs, g = pages[3]
            item = await self.access(1, vs.va, ACC_READ, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} load, VS-stage ADUE clear", item, Outcome.failed(CAUSE_LOAD_PAGE))
            self.expect_bits(f"{name} load, VS-stage ADUE clear, VS leaf", image.leaf_host(vs.va), 0, 0)

            # Clear menvcfg.ADUE, which also turns off the VS-stage bit ANDed with it
            await self.set_context(0, menvcfg=ADUE_OFF, henvcfg=ADUE_ON)
            vs, g = pages[4]
            item = await self.access(1, vs.va, ACC_READ, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} load, menvcfg.ADUE clear", item, Outcome.failed(CAUSE_LOAD_PAGE))

            # Translate G-stage only under menvcfg.ADUE
            await self.set_context(0, vsatp=0, menvcfg=ADUE_ON, henvcfg=ADUE_OFF)
            vs, g = pages[5]
            item = await self.access(1, g.va | 0x30, ACC_WRITE, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} G-stage only store", item, Outcome.ok(g.pa | 0x30))
            self.expect_bits(f"{name} G-stage only store, G leaf", g.pte_addresses[0], 1, 1)

            # Set D alone in the G leaf of a table page that has A
            await self.set_context(0, vsatp=vsatp, menvcfg=ADUE_ON, henvcfg=ADUE_ON)
            vs, g = image.map(base + 0x20_0000, dict(a=0, d=0))
            leaf_table = image.table_leaf(image.leaf_gpa(vs.va))
            image.gstage.remap(leaf_table, self.now(), a=1, d=0)
            item = await self.access(1, vs.va, ACC_READ, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} load through a clean table page", item, Outcome.ok(g.pa))
            self.expect_bits(f"{name} load through a clean table page, its G leaf", leaf_table.pte_addresses[0], 1, 1)
            self.logger.info(f"{name}: {len(self.atomic_records())} AtomicCompares so far")


@pyuvm.test()
class CompareLost(AdTest):
    """An AtomicCompare loses to a PTE store: the walk retries from the new PTE, or faults if V was cleared."""

    async def scenario(self):
        marks = self.atomic_marks()
        table = self.single_table(MODE_SV39)
        await self.set_context(0, satp=table.atp(3), menvcfg=ADUE_ON)

        # Store a remapped PTE, still without A, just ahead of the AtomicCompare
        mapping = table.map(0x6000_0000, self.data_page(), SIZE_4K, r=1, w=1, a=0, d=0)
        moved = self.data_page()
        address = mapping.pte_addresses[0]
        new_pte = (mapping.pte & ~(((1 << 44) - 1) << 10)) | ((moved >> 12) << 10)
        self.home_memory(mapping.va).store_before_atomic(address, new_pte)
        item = await self.access(1, mapping.va | 0x48, ACC_READ)
        self.expect_outcome("store ahead of the AtomicCompare", item, Outcome.ok(moved | 0x48))
        self.expect(self.pte(address) == new_pte | PTE_A, f"PTE is {self.pte(address):#x}, expected "
                                                          f"{new_pte | PTE_A:#x}")
        tries = self.atomics_on(address)
        self.logger.info(f"{len(tries)} AtomicCompares: " + "; ".join(str(record) for record in tries))
        self.expect(len(tries) == 2 and tries[0].lost and tries[1].landed,
                    "expected one lost and one landed AtomicCompare")

        # Store an invalid PTE: the retried walk faults and nothing more is written
        mapping = table.map(0x6000_1000, self.data_page(), SIZE_4K, r=1, w=1, a=0, d=0)
        address = mapping.pte_addresses[0]
        self.home_memory(mapping.va).store_before_atomic(address, mapping.pte & ~PTE_V)
        item = await self.access(0, mapping.va, ACC_WRITE)
        self.expect_outcome("store of an invalid PTE", item, Outcome.failed(15))
        self.expect(self.pte(address) == mapping.pte & ~PTE_V, f"PTE is {self.pte(address):#x} after the fault")

        # Store between the walk's PTE read and its AtomicCompare
        mapping = table.map(0x6000_2000, self.data_page(), SIZE_4K, r=1, w=1, a=0, d=0)
        address = mapping.pte_addresses[0]
        moved = self.data_page()
        new_pte = (mapping.pte & ~(((1 << 44) - 1) << 10)) | ((moved >> 12) << 10)

        def store_after_read(edge, address=address, value=new_pte):
            self.memory.write(address, value, edge + 1)
            self.logger.info(f"PTE {address:#x} stored at edge {edge + 1}, after the walk's read")

        self.home_memory(mapping.va).watch[address] = store_after_read
        item = await self.access(1, mapping.va, ACC_WRITE)
        self.expect_outcome("store after the PTE read", item, Outcome.ok(moved))
        self.expect(self.pte(address) == new_pte | PTE_A | PTE_D, f"PTE is {self.pte(address):#x}")

        # Lose a VS-stage and a G-stage update of a nested walk
        image = NestedImage(self)
        vs, g = image.map(0x7100_0000, dict(a=0, d=0), dict(a=1, d=1))
        vs2, g2 = image.map(0x7100_1000, dict(a=1, d=1), dict(a=0, d=0))
        vsatp, hgatp = image.atp()
        await self.set_context(1, vsatp=vsatp, hgatp=hgatp, menvcfg=ADUE_ON, henvcfg=ADUE_ON)
        host = image.leaf_host(vs.va)
        moved = image.guest_pages.alloc() << 12
        image.gstage.map(moved, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
        moved_pa = image.gstage.lookup(moved)
        new_vs = (vs.pte & ~(((1 << 44) - 1) << 10)) | ((moved >> 12) << 10)
        self.home_memory(vs.va).store_before_atomic(host, new_vs)
        item = await self.access(3, vs.va | 0x50, ACC_READ, virt=1, priv=PRIV_U)
        self.expect_outcome("nested, VS leaf stored ahead of its AtomicCompare", item, Outcome.ok(moved_pa | 0x50))
        self.expect(self.pte(host) == new_vs | PTE_A, f"VS leaf is {self.pte(host):#x}")

        gaddress = g2.pte_addresses[0]
        self.home_memory(vs2.va).store_before_atomic(gaddress, g2.pte & ~PTE_V)
        item = await self.access(2, vs2.va, ACC_READ, virt=1, priv=PRIV_U)
        self.expect_outcome("nested, G leaf invalidated ahead of its AtomicCompare", item,
                            Outcome.failed(GUEST_CAUSE[ACC_READ], g2.va))

        # Compare the counters with the memory model's count
        await self.drain()
        await ClockCycles(self.dut.clk, 4)
        await self.check_atomic_counters(marks)


def moved_pte(pte, page):
    """Return pte with its page number replaced by that of page."""
    return (pte & ~(((1 << 44) - 1) << 10)) | ((page >> 12) << 10)


@pyuvm.test()
class GStageCompareLost(AdTest):
    """With vsatp Bare, a G-stage leaf's AtomicCompare loses: the walk restarts at the hgatp root and top level."""

    # Guest-physical pages under root entry 5 in Sv39x4 and root entry 0 in Sv48x4. The 4 KiB page has index 3
    # at level 0 and the 2 MiB page index 3 at level 1. Root entry 3 stays empty, so a restart that indexed the
    # root at the leaf's level would read an invalid PTE.
    GPA_4K = 0x1_4080_3000
    GPA_2M = 0x1_4060_0000

    def check_retry(self, label, table, mapping, landed=True):
        """Check one lost AtomicCompare on the leaf of mapping and the reads of the walk that follows it."""
        address = mapping.pte_addresses[0]
        memory = self.home_memory(mapping.va)
        tries = [record for record in memory.atomic_log[self.atomic_mark:] if record.pa >> 3 == address >> 3]
        self.logger.info(f"{label}: {len(tries)} AtomicCompares: " + "; ".join(str(record) for record in tries))
        if landed:
            self.expect(len(tries) == 2 and tries[0].lost and tries[1].landed,
                        f"{label}: expected one lost and one landed AtomicCompare")
        else:
            self.expect(len(tries) == 1 and tries[0].lost, f"{label}: expected one lost AtomicCompare alone")
        if not tries:
            return

        # Expect every level read again from the root, without the walk caches
        end = tries[1].present_edge if landed and len(tries) > 1 else None
        reads = [pa for edge, pa in memory.read_log
                 if edge > tries[0].present_edge and (end is None or edge < end)]
        path = [table.pte_address(mapping.va, level) for level in range(table.levels - 1, mapping.level - 1, -1)]
        self.logger.info(f"{label}: reads after the lost compare " + ", ".join(f"{pa:#x}" for pa in reads))
        self.expect(reads == path, f"{label}: the retried walk read {[hex(pa) for pa in reads]}, expected "
                                   f"{[hex(pa) for pa in path]} from the root")

    def mark_atomics(self, mapping):
        self.atomic_mark = len(self.home_memory(mapping.va).atomic_log)

    async def scenario(self):
        marks = self.atomic_marks()
        for number, mode in enumerate((MODE_SV39, MODE_SV48)):
            name = f"G-stage only {MODE_NAMES[mode]}x4"
            table = self.gstage_table(mode)
            small = table.map(self.GPA_4K, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1, a=0, d=0)
            large = table.map(self.GPA_2M, self.data_page(1 << 21), SIZE_2M, r=1, w=1, x=1, u=1,
                              a=0, d=0)
            spare = table.map(self.GPA_4K + 0x1000, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1, a=0, d=0)
            root = table.root_ppn << 12
            for index in (3, 5) if mode == MODE_SV39 else (0, 3):
                self.logger.info(f"{name}: root entry {index} is {self.pte(root + 8 * index):#x}")
            self.expect(self.pte(root + 8 * 3) == 0, f"{name}: root entry 3 is not empty")
            await self.set_context(0, vsatp=0, hgatp=table.atp(VMID_GUEST + 1 + number), menvcfg=ADUE_ON,
                                   henvcfg=ADUE_OFF)

            # A 4 KiB leaf at level 0, remapped by a store just ahead of the AtomicCompare that sets A
            address = small.pte_addresses[0]
            moved = self.data_page()
            new_pte = moved_pte(small.pte, moved)
            self.mark_atomics(small)
            self.home_memory(small.va).store_before_atomic(address, new_pte)
            item = await self.access(1, small.va | 0x68, ACC_READ, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} 4 KiB load, leaf stored ahead of its AtomicCompare", item,
                                Outcome.ok(moved | 0x68))
            self.expect(self.pte(address) == new_pte | PTE_A, f"{name}: 4 KiB leaf is {self.pte(address):#x}, "
                                                              f"expected {new_pte | PTE_A:#x}")
            self.check_retry(f"{name} 4 KiB", table, small)

            # A 2 MiB leaf at level 1, remapped between the walk's read of it and its AtomicCompare
            address = large.pte_addresses[0]
            moved = self.data_page(1 << 21)
            new_pte = moved_pte(large.pte, moved)

            def store_after_read(edge, address=address, value=new_pte):
                self.memory.write(address, value, edge + 1)
                self.logger.info(f"G leaf {address:#x} stored at edge {edge + 1}, after the walk's read")

            self.mark_atomics(large)
            self.home_memory(large.va).watch[address] = store_after_read
            item = await self.access(0, large.va | 0x12_3458, ACC_WRITE, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} 2 MiB store, leaf stored after its read", item,
                                Outcome.ok(moved | 0x12_3458))
            self.expect(self.pte(address) == new_pte | PTE_A | PTE_D,
                        f"{name}: 2 MiB leaf is {self.pte(address):#x}, expected {new_pte | PTE_A | PTE_D:#x}")
            self.check_retry(f"{name} 2 MiB", table, large)

            # A 4 KiB leaf made invalid ahead of its AtomicCompare: the restarted walk raises a guest-page fault
            address = spare.pte_addresses[0]
            self.mark_atomics(spare)
            self.home_memory(spare.va).store_before_atomic(address, spare.pte & ~PTE_V)
            item = await self.access(1, spare.va | 0x7C8, ACC_READ, virt=1, priv=PRIV_U)
            self.expect_outcome(f"{name} 4 KiB load, leaf invalidated ahead of its AtomicCompare", item,
                                Outcome.failed(GUEST_CAUSE[ACC_READ], spare.va | 0x7C8))
            self.expect(self.pte(address) == spare.pte & ~PTE_V, f"{name}: leaf is {self.pte(address):#x} after "
                                                                 f"the fault")
            self.check_retry(f"{name} invalidated 4 KiB", table, spare, landed=False)

        await self.drain()
        await ClockCycles(self.dut.clk, 4)
        await self.check_atomic_counters(marks)


@pyuvm.test()
class ConcurrentUpdates(AdTest):
    """Two harts in separate address spaces update one PTE at once: one compare wins and the other walk retries."""

    async def scenario(self):
        marks = self.atomic_marks()
        table = self.single_table(MODE_SV39)
        mappings = [table.map(0x6200_0000 + index * 0x1000, self.data_page(), SIZE_4K, r=1, w=1, a=0, d=0)
                    for index in range(12)]
        other = 1 % self.cfg.num_harts
        for hart in (0, other):
            await self.set_context(hart, satp=table.atp(4), menvcfg=ADUE_ON)
        for index, mapping in enumerate(mappings):
            for slice_agent in self.env.slices:
                slice_agent.memory.aw_ready_chance = (0.3, 1.0, 0.7)[index % 3]
                slice_agent.memory.w_ready_chance = (1.0, 0.3, 0.7)[index % 3]
            accs = ((ACC_READ, ACC_READ), (ACC_WRITE, ACC_WRITE), (ACC_READ, ACC_WRITE))[index % 3]
            pairs = [(1, CoreRequest(va=mapping.va, priv=PRIV_S, acc=accs[0])),
                     (2 * other + 1, CoreRequest(va=mapping.va | 8, priv=PRIV_S, acc=accs[1]))]
            await self.run_batch(pairs)
            for _, item in pairs:
                self.expect_outcome(f"page {index}", item, Outcome.ok(mapping.pa | (item.va & 0xFFF)))
            self.expect_bits(f"page {index}", mapping.pte_addresses[0], 1, ACC_WRITE in accs)
            tries = self.atomics_on(mapping.pte_addresses[0])
            self.logger.info(f"page {index}: {len(tries)} AtomicCompares, "
                             f"{sum(1 for record in tries if record.lost)} lost")
        await self.drain()
        await ClockCycles(self.dut.clk, 4)
        await self.check_atomic_counters(marks)


@pyuvm.test()
class ImplicitWriteProtected(AdTest):
    """A VS-stage update into a guest table page that the G-stage makes read-only is an implicit-write fault."""

    async def scenario(self):
        image = NestedImage(self)
        base = 0x7200_0000
        clean = [image.map(base + index * 0x1000, dict(a=0, d=0)) for index in range(3)]
        accessed = image.map(base + 0x3000, dict(a=1, d=0))
        dirty = image.map(base + 0x4000, dict(a=1, d=1))
        leaf_table = image.table_leaf(image.leaf_gpa(base))
        image.gstage.remap(leaf_table, self.now(), w=0)
        vsatp, hgatp = image.atp()
        await self.set_context(0, vsatp=vsatp, hgatp=hgatp, menvcfg=ADUE_ON, henvcfg=ADUE_ON)

        # Fault each access type with its own guest-page cause at the VS leaf's address
        for (vs, g), acc in zip(clean, (ACC_READ, ACC_WRITE, ACC_EXEC)):
            item = await self.access(acc % 2, vs.va | 0x10, acc, virt=1, priv=PRIV_U)
            expected = Outcome.failed(GUEST_CAUSE[acc], image.leaf_gpa(vs.va), 1, 1)
            self.expect_outcome(f"{ACC_NAMES[acc]} needing A", item, expected)
            self.expect_bits(f"{ACC_NAMES[acc]} needing A, VS leaf", image.leaf_host(vs.va), 0, 0)

        # Fault a store that needs only D the same way, but not a load of the page
        vs, g = accessed
        item = await self.access(1, vs.va, ACC_WRITE, virt=1, priv=PRIV_U)
        expected = Outcome.failed(GUEST_CAUSE[ACC_WRITE], image.leaf_gpa(vs.va), 1, 1)
        self.expect_outcome("store needing D", item, expected)
        item = await self.access(1, vs.va, ACC_READ, virt=1, priv=PRIV_U)
        self.expect_outcome("load of an accessed page", item, Outcome.ok(g.pa))

        # Store to a dirty page without writing the protected table page
        vs, g = dirty
        item = await self.access(0, vs.va | 8, ACC_WRITE, virt=1, priv=PRIV_U)
        self.expect_outcome("store to a dirty page", item, Outcome.ok(g.pa | 8))
        protected = [record for record in self.atomic_records() if record.pa >> 12 == image.leaf_host(base) >> 12]
        self.expect(not protected, f"{len(protected)} AtomicCompares on the write-protected table page")


@pyuvm.test()
class AtomicCompareFaults(AdTest):
    """A PMA/PMP write denial and SLVERR or DECERR on R or on B of the AtomicCompare raise an access fault."""

    async def scenario(self):
        table = self.single_table(MODE_SV39)
        await self.set_context(0, satp=table.atp(2), menvcfg=ADUE_ON)
        cases = [("PMA/PMP denial", None, None), ("SLVERR on R", RESP_SLVERR, "r"), ("SLVERR on B", RESP_SLVERR, "b"),
                 ("DECERR on R", RESP_DECERR, "r"), ("DECERR on B", RESP_DECERR, "b")]
        for number, (label, resp, channel) in enumerate(cases):
            for slice_agent in self.env.slices:
                slice_agent.memory.response_order = ("r_first", "b_first", "same", "random")[number % 4]
            for acc in (ACC_READ, ACC_WRITE, ACC_EXEC):
                va = 0x4000_0000 + (number * 3 + acc) * 0x20_0000
                mapping = table.map(va, self.data_page(), SIZE_4K, r=1, w=1, x=1, a=0, d=0)
                address = mapping.pte_addresses[0]
                if resp is None:
                    self.platform.deny_page(address, write_only=True)
                else:
                    self.platform.atomic_fault(address, resp, channel)
                item = await self.access(acc % 2, va | 0x38, acc)
                self.expect_outcome(f"{label}, {ACC_NAMES[acc]}", item, Outcome.failed(ACCESS_FAULT[acc]))
                self.expect(self.pte(address) == mapping.pte, f"{label}: PTE changed to {self.pte(address):#x}")
                issued = len(self.atomics_on(address))
                self.expect((issued == 0) if resp is None else (issued >= 1),
                            f"{label}: {issued} AtomicCompares on the AXI port")

        # Expect an access fault, not a guest-page fault, for the same error on a nested VS leaf
        image = NestedImage(self)
        vs, g = image.map(0x7300_0000, dict(a=0, d=0))
        self.platform.atomic_fault(image.leaf_host(vs.va), RESP_SLVERR, "b")
        vsatp, hgatp = image.atp()
        await self.set_context(1, vsatp=vsatp, hgatp=hgatp, menvcfg=ADUE_ON, henvcfg=ADUE_ON)
        item = await self.access(2, vs.va, ACC_WRITE, virt=1, priv=PRIV_U)
        self.expect_outcome("nested VS leaf with SLVERR on B", item, Outcome.failed(ACCESS_FAULT[ACC_WRITE]))


@pyuvm.test()
class GvmaProtectsTableInFlight(AdTest):
    """HFENCE.GVMA write-protects a guest table page while updates into it are in flight."""

    async def scenario(self):
        await self.set_broadcast((1 << self.cfg.num_harts) - 1)
        image = NestedImage(self)
        vsatp, hgatp = image.atp()
        harts = range(self.cfg.num_harts)
        for hart in harts:
            await self.set_context(hart, vsatp=vsatp, hgatp=hgatp, menvcfg=ADUE_ON, henvcfg=ADUE_ON)

        raced = 0

        # Spread the protection over the walks, which reach their AtomicCompares 450 to 2,000 cycles in
        for round_number, delay in enumerate((0, 200, 450, 520, 600, 800, 1000, 1300, 1600, 1900)):
            base = 0x7400_0000 + round_number * 0x20_0000
            pages = [image.map(base + index * 0x1000, dict(a=0, d=0)) for index in range(12)]
            leaf_table = image.table_leaf(image.leaf_gpa(base))
            self.env.atomic_check.guard(image.leaf_host(base), leaf_table.va, leaf_table.pte_addresses[0], VMID_GUEST)

            # Start loads and stores to the clean pages on every port
            pairs = []
            for index, (vs, g) in enumerate(pages):
                port = index % self.cfg.num_l1
                acc = ACC_WRITE if index % 3 == 1 else ACC_READ
                pairs.append((port, CoreRequest(va=vs.va | 0x8, priv=PRIV_U, acc=acc, virt=1)))
            for port in range(self.cfg.num_l1):
                self.send(port, [item for target, item in pairs if target == port])

            # Write-protect the table page and fence its guest-physical address
            await ClockCycles(self.dut.clk, delay)
            image.gstage.remap(leaf_table, self.now(), w=0)
            fence = await self.fence(0, FENCE_HFENCE_GVMA, rs1=leaf_table.va >> 2, rs2=VMID_GUEST, rs1_x0=False,
                                     rs2_x0=False)
            self.logger.info(f"round {round_number}: fence accepted at edge {fence.accept_edge}, done at "
                             f"{fence.done_edge}")
            for _, item in pairs:
                await self.wait_answer(item, 20000)
            faults = sum(1 for _, item in pairs if item.response["fault"])
            raced += int(0 < faults < len(pairs))
            self.logger.info(f"round {round_number}: {len(pairs)} requests, {faults} implicit-write faults")

            # Fault every page that still needs an update after done
            for vs, g in pages:
                host = image.leaf_host(vs.va)
                if self.pte(host) & PTE_A:
                    continue
                item = await self.access(1, vs.va, ACC_READ, virt=1, priv=PRIV_U)
                self.expect_outcome(f"round {round_number}, load after the fence", item,
                                    Outcome.failed(GUEST_CAUSE[ACC_READ], image.leaf_gpa(vs.va), 1, 1))
        landed = sum(1 for record in self.atomic_records() if record.landed)
        self.logger.info(f"{landed} AtomicCompares landed, {raced} rounds had updates on both sides of the fence")
        self.expect(raced > 0, "no round had updates both before and after the fence")


@pyuvm.test()
class ResetDuringAtomic(AdTest):
    """Reset while an AtomicCompare is outstanding, then a request in the first cycle after reset."""

    async def scenario(self):
        for round_number, stage in enumerate(("waiting for W", "waiting for R and B")):
            table = self.single_table(MODE_SV39)
            mapping = table.map(0x6100_0000, self.data_page(), SIZE_4K, r=1, w=1, a=0, d=0)
            asid = 1 + round_number
            await self.set_context(0, satp=table.atp(asid), menvcfg=ADUE_ON)
            memory = self.home_memory(mapping.va)
            memory.min_latency = memory.max_latency = 400
            presented = Event()
            memory.atomic_listeners.append(lambda record: presented.set())
            if stage == "waiting for W":
                memory.w_ready_chance = 0.0
            old = CoreRequest(va=mapping.va, priv=PRIV_S, acc=ACC_WRITE)
            self.send(1, [old])
            await First(presented.wait(), ClockCycles(self.dut.clk, 5000))
            if not presented.is_set():
                raise AssertionError(f"round {round_number}: no AtomicCompare within 5000 cycles")
            await ClockCycles(self.dut.clk, 10)
            self.logger.info(f"round {round_number}: reset {stage}, edge {self.edge}")
            self.sample_reset(True)

            # Present a request on every port during reset, so it is there in the first cycle after
            await Timer(CLOCK_NS / 4, unit="ns")
            self.dut.rst_n.value = 0
            await ClockCycles(self.dut.clk, 3)
            memory.atomic_listeners.clear()
            memory.w_ready_chance = 0.7
            memory.min_latency, memory.max_latency = 60, 120
            first = [CoreRequest(va=0x9000 + 0x100 * port, priv=PRIV_S) for port in range(self.cfg.num_l1)]
            for port, item in enumerate(first):
                self.send(port, [item])
            await Timer(CLOCK_NS / 4, unit="ns")
            self.dut.rst_n.value = 1
            release_edge = self.edge + 1
            await RisingEdge(self.dut.clk)
            for item in first:
                await self.wait_answer(item)
                self.logger.info(f"first-cycle request {item} accepted at edge {item.accept_edge}, "
                                 f"latency {item.latency}")
                self.expect(item.accept_edge == release_edge + 1,
                            f"port {item.port}: accepted at edge {item.accept_edge}, expected {release_edge + 1}")
                self.expect(item.latency == 2, f"port {item.port}: latency {item.latency}, expected 2")
                self.expect_outcome("first-cycle request", item, Outcome.ok(item.va))
            self.expect(old.response is None, f"the request cut by reset got a response: {old}")

            # Update the PTE again after reset
            await self.set_context(0, satp=table.atp(asid), menvcfg=ADUE_ON)
            item = await self.access(1, mapping.va | 8, ACC_WRITE)
            self.expect_outcome("store after reset", item, Outcome.ok(mapping.pa | 8))
            self.expect_bits("store after reset", mapping.pte_addresses[0], 1, 1)


@pyuvm.test()
class FenceStormWithUpdates(AdTest):
    """Fences from both harts back to back while updates wait for their turn: neither side may starve."""

    async def scenario(self):
        table = self.single_table(MODE_SV39)
        mappings = [table.map(0x6300_0000 + index * 0x1000 + (index // 16) * 0x20_0000, self.data_page(), SIZE_4K,
                              r=1, w=1, a=0, d=0) for index in range(48)]
        other = 1 % self.cfg.num_harts
        for hart in (0, other):
            await self.set_context(hart, satp=table.atp(6), menvcfg=ADUE_ON)
        await self.set_broadcast(1)

        # Queue loads and stores to clean pages on every port
        pairs = []
        for index, mapping in enumerate(mappings):
            for port in range(self.cfg.num_l1):
                acc = ACC_WRITE if (index + port) % 2 else ACC_READ
                pairs.append((port, CoreRequest(va=mapping.va | (8 * port), priv=PRIV_S, acc=acc)))
        for port in range(self.cfg.num_l1):
            self.send(port, [item for target, item in pairs if target == port])

        # Present fences on both harts without waiting for their done
        rng = random.Random(self.seed * 11)
        fences = []
        for number in range(40):
            hart = (0, other)[number % 2]
            kind = rng.choice([FENCE_SFENCE_VMA, FENCE_HFENCE_GVMA, FENCE_HFENCE_VVMA])
            mapping = rng.choice(mappings)
            by_address = kind == FENCE_SFENCE_VMA and rng.random() < 0.5
            fences.append(await self.fence(hart, kind, rs1=mapping.va, rs1_x0=not by_address, vmid=VMID_GUEST,
                                           wait=False))
        for fence in fences:
            await self.wait_fence(fence, 20000)
        for _, item in pairs:
            await self.wait_answer(item, 20000)
        latency = max(fence.latency for fence in fences)
        records = self.atomic_records()
        self.logger.info(f"{len(fences)} fences done, longest {latency} cycles from acceptance, {len(pairs)} requests, "
                         f"{len(records)} AtomicCompares")
        for mapping in mappings:
            self.expect(self.pte(mapping.pte_addresses[0]) & PTE_A, f"A not set at {mapping.va:#x}")


# Requests on each port of RandomAdue. CI runs seed 1 with the shorter stream, and a sweep (BSW_SEED set)
# runs the longer one over many seeds. The two cover points that only the longer stream hits at seed 1 are
# hit by other files.
RANDOM_ADUE_REQUESTS = 400 if os.environ.get("BSW_SEED") else 200


@pyuvm.test()
class RandomAdue(AdTest):
    """Random traffic with ADUE on in either or both stages, mixed with fences, A/D clearing and context switches."""

    async def scenario(self):
        rng = random.Random(self.seed * 7 + 3)
        single = self.single_table(MODE_SV39)
        single_pages = [single.map(0x4000_0000 + index * 0x1000 + (index // 8) * 0x20_0000, self.data_page(),
                                   SIZE_4K, r=1, w=rng.random() < 0.8, x=1, u=1, a=rng.random() < 0.3, d=0)
                        for index in range(32)]
        image = NestedImage(self)
        nested_pages = [image.map(0x5000_0000 + index * 0x1000 + (index // 8) * 0x20_0000,
                                  dict(w=int(rng.random() < 0.8), a=int(rng.random() < 0.3), d=0),
                                  dict(a=int(rng.random() < 0.5), d=0)) for index in range(32)]
        for mapping in image.table_mappings():
            image.gstage.remap(mapping, self.now(), a=0, d=0)
        vsatp, hgatp = image.atp()
        other = 1 % self.cfg.num_harts
        await self.set_context(0, satp=single.atp(4), menvcfg=ADUE_ON)
        await self.set_context(other, vsatp=vsatp, hgatp=hgatp, menvcfg=ADUE_ON, henvcfg=ADUE_ON)
        single_vas = [mapping.va for mapping in single_pages]
        nested_vas = [vs.va for vs, _ in nested_pages]

        count = RANDOM_ADUE_REQUESTS
        traffic = [self.random_traffic(0, count, single_vas, accs=(ACC_READ, ACC_WRITE, ACC_EXEC)),
                   self.random_traffic(1, count, single_vas, accs=(ACC_READ, ACC_WRITE)),
                   self.random_traffic(2 * other, count, nested_vas, accs=(ACC_READ, ACC_WRITE, ACC_EXEC), virt=1),
                   self.random_traffic(2 * other + 1, count, nested_vas, accs=(ACC_READ, ACC_WRITE), virt=1)]
        actions = 0
        while any(not task.done() for _, task in traffic):
            await ClockCycles(self.dut.clk, rng.randint(50, 300))
            actions += 1
            choice = rng.randrange(6)
            answered = sum(len(sequence.sent) for sequence, _ in traffic)
            self.logger.info(f"edge {self.edge}: action {actions} kind {choice}, {answered} requests sent")
            if choice == 0:
                # Clear A and D of a single-stage page and fence it
                mapping = rng.choice(single_pages)
                single.remap(mapping, self.now(), a=0, d=0)
                await self.fence(0, FENCE_SFENCE_VMA, rs1=mapping.va, rs1_x0=False)
            elif choice == 1:
                # Clear A and D of a VS leaf and fence it
                vs, _ = rng.choice(nested_pages)
                image.guest.remap(vs, self.now(), a=0, d=0)
                await self.fence(other, FENCE_HFENCE_VVMA, rs1=vs.va, rs1_x0=False, vmid=VMID_GUEST)
            elif choice == 2:
                # Clear A and D of a G leaf, or protect or open a guest table page, and fence it
                if rng.random() < 0.5:
                    _, g = rng.choice(nested_pages)
                    image.gstage.remap(g, self.now(), a=0, d=0)
                    gpa = g.va
                else:
                    mapping = rng.choice(image.table_mappings())
                    image.gstage.remap(mapping, self.now(), w=int(not mapping.flags["w"]))
                    gpa = mapping.va
                await self.fence(rng.choice([0, other]), FENCE_HFENCE_GVMA, rs1=gpa >> 2, rs2=VMID_GUEST,
                                 rs1_x0=False, rs2_x0=False)
            elif choice == 3:
                # Switch hardware A/D update in either stage
                menvcfg = make_envcfg(rng.random() < 0.8, 0)
                henvcfg = make_envcfg(rng.random() < 0.7, 0)
                await self.set_context(other, menvcfg=menvcfg, henvcfg=henvcfg)
                await self.set_context(0, menvcfg=make_envcfg(rng.random() < 0.8, 0))
            elif choice == 4:
                # Switch the single-stage ASID
                await self.set_context(0, satp=single.atp(rng.randint(1, 6)))
            else:
                await self.fence(rng.choice([0, other]), rng.choice([FENCE_SFENCE_VMA, FENCE_HFENCE_GVMA]))
        await self.stop_traffic(traffic)
        await self.drain()
        records = self.atomic_records()
        self.logger.info(f"{actions} actions, {len(records)} AtomicCompares "
                         f"({sum(1 for record in records if record.lost)} lost)")


DIRECTED = ["SingleStageUpdates", "NestedUpdates", "CompareLost", "GStageCompareLost", "ConcurrentUpdates",
            "ImplicitWriteProtected", "AtomicCompareFaults", "GvmaProtectsTableInFlight", "ResetDuringAtomic",
            "FenceStormWithUpdates"]


def test_top_ad():
    run_top(__file__, testcase=DIRECTED)


def test_top_ad_random():
    run_top(__file__, testcase="RandomAdue", run_name="test_top_ad_random")
