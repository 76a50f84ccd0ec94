"""Broad guest fences and uncached faults at the top level"""

import random

import cocotb
import pytest
import pyuvm
from pyuvm import uvm_sequence

from top_build import run_top
from test_top_hyper import GUEST_VA, LEAF, MEMORY_LATENCIES, SUPER_VA, Guest, relocate
from model.memory import BEFORE_TIME
from model.pagetable import MODE_SV39, MODE_SV48, PTE_V, SIZE_4K, make_pte
from model.refmodel import Outcome, Request, predict
from env.bsw_config import (
    ACC_READ,
    ACC_WRITE,
    FENCE_HFENCE_GVMA,
    FENCE_HFENCE_VVMA,
    FENCE_NAMES,
    FENCE_SFENCE_VMA,
    PRIV_S,
    PRIV_U,
)
from env.bsw_core import CoreRequest
from env.bsw_tests import TopTest

VMIDS = (9, 10)
ASID = 4
# Second guest ASID of the runs with global pages, whose harts switch between the two
OTHER_ASID = 6
HOST_ASID = 1
HOST_VA = 0x7000_0000
# A GPA that no guest maps, for fences that must change nothing
SPARE_GPA = 0x3000_0000
# HFENCE.GVMA forms as (name, by address, by VMID)
GVMA_FORMS = (("every VMID", False, False), ("one VMID", False, True), ("GPA, every VMID", True, False),
              ("GPA and VMID", True, True))
FAULT_KINDS = ("vs-invalid", "vs-pointer", "vs-write", "vs-user", "vs-accessed", "vs-dirty", "g-invalid",
               "g-pointer", "g-write", "g-accessed", "g-dirty", "g-table-leaf", "g-table-accessed",
               "g-pointer-table", "g-table-exec")
WRITE_ONLY = ("vs-write", "vs-dirty", "g-write", "g-dirty")
# First 1 GiB region of the fault pages, each kind of each round in its own region
FAULT_REGION = 8


def outcome_of(item):
    response = item.response
    return Outcome.from_response(response["pa"], response["pbmt"], response["fault"], response["cause"],
                                 response["gpa"], response["implicit"], response["implicit_write"])


class ProfileSeq(uvm_sequence):
    """Random guest requests over valid pages and over pages that fault, each page with its own access types.

    The test adds pages to the shared broken list while the sequence runs.
    """

    def __init__(self, name, valid, broken, rng, max_gap=3):
        super().__init__(name)
        self.valid = valid
        self.broken = broken
        self.rng = rng
        self.max_gap = max_gap
        self.sent = []
        self.stopped = False

    async def body(self):
        while not self.stopped:
            pool = self.broken if self.broken and self.rng.random() < 0.5 else self.valid
            va, privs, accs = self.rng.choice(pool)
            gap = 0 if self.rng.random() < 0.5 else self.rng.randint(1, self.max_gap)
            item = CoreRequest(va=va | self.rng.randrange(0, 4096, 8), priv=self.rng.choice(privs),
                               acc=self.rng.choice(accs), virt=1, sum_bit=1, vsum=1, gap=gap)
            await self.start_item(item)
            await self.finish_item(item)
            self.sent.append(item)


class GuestFenceTest(TopTest):
    vs_mode = MODE_SV39
    g_mode = MODE_SV39
    global_pages = False

    def make_guest(self):
        """Build a guest image, with every other 4 KiB VS-stage leaf and the superpage global when asked."""
        guest = Guest(self, self.vs_mode, self.g_mode)
        if self.global_pages:
            for mapping in guest.vs4k[::2] + [entry for entry in guest.vs.mappings if entry.va == SUPER_VA]:
                guest.vs.remap(mapping, guest.vs.cycle, g=1)
        return guest

    def pick_asid(self):
        """Return a guest ASID for a hart, one of two when global pages are on."""
        return self.rng.choice((ASID, OTHER_ASID)) if self.global_pages else ASID

    async def switch_asids(self):
        """Move each hart to a guest ASID of its own choice, keeping its VS-stage root."""
        for hart in range(self.cfg.num_harts):
            asid = self.pick_asid()
            if asid == self.hart_asid[hart]:
                continue
            self.hart_asid[hart] = asid
            guest = self.hart_guest[hart]
            await self.set_context(hart, **self.guest_context(self.guests[guest], VMIDS[guest], asid=asid))
        self.logger.info(f"edge {self.edge}: guest ASIDs of the harts {self.hart_asid}")

    def use_seed_latency(self):
        latency = MEMORY_LATENCIES[self.seed % len(MEMORY_LATENCIES)]
        self.logger.info(f"memory latency {latency[0]} to {latency[1]} cycles")
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency, slice_agent.memory.max_latency = latency

    def expected(self, item, cycle=None):
        """Return the model's outcome for an answered request on memory as visible at cycle."""
        context = self.scoreboard.contexts[item.port // 2].at(item.accept_edge)
        request = Request(va=item.va, priv=item.priv, acc=item.acc, virt=item.virt, sum=item.sum, mxr=item.mxr,
                          vsum=item.vsum, vmxr=item.vmxr, hlv=item.hlv, hlvx=item.hlvx)
        return predict(request, context, self.memory, cycle, self.platform.deny)

    async def read_now(self, label, ports, vas, virt=1, strict=True):
        """Read every address on the given ports and compare with the model on memory as it is now.

        With strict clear the differences are only counted, because the scoreboard alone judges them.
        """
        pairs = [(port, CoreRequest(va=va | 0x28, priv=PRIV_S, acc=ACC_READ, virt=virt, sum_bit=1, vsum=1))
                 for port in ports for va in vas]
        items = await self.run_batch(pairs)
        wrong = [f"{item} expected {self.expected(item)}" for item in items if outcome_of(item) != self.expected(item)]
        if strict:
            self.expect(not wrong, f"{label}: {len(wrong)} of {len(items)} reads after done differ from the model: "
                                   f"{wrong[:3]}")
        return len(items) - len(wrong), len(items)

    async def fence_from(self, hart, kind, rs1=None, rs2=None, virt=0, vmid=0, local=False):
        """Fence from one hart with broadcast, or from every hart with local scope, and wait for done."""
        args = dict(rs1=0 if rs1 is None else rs1, rs1_x0=rs1 is None, rs2=0 if rs2 is None else rs2,
                    rs2_x0=rs2 is None, virt=virt, vmid=vmid)
        harts = range(self.cfg.num_harts) if local else (hart,)
        if local:
            await self.set_broadcast(0)
        fences = [await self.fence(issuer, kind, wait=False, **args) for issuer in harts]
        for fence in fences:
            await self.wait_fence(fence)
        if local:
            await self.set_broadcast((1 << self.cfg.num_harts) - 1)
        return fences

    def poison(self, page_address, write, target):
        """Fill a freed table page with leaves to a page nobody maps, as its next user would."""
        leaf = make_pte(target >> 12, **LEAF, a=1, d=1)
        now = self.now()
        for offset in range(0, 4096, 8):
            write(page_address + offset, leaf, now)

    def guest_context(self, guest, vmid, vs=None, asid=ASID):
        vs = vs or guest.vs
        return dict(vsatp=vs.atp(asid), hgatp=guest.gstage.atp(vmid))


class GvmaFormsUnderTraffic(GuestFenceTest):
    """Two guests translate on their own harts while the hypervisor rewrites one guest's tables.

    Each round changes a VS-stage leaf, a VS-stage pointer, a G-stage leaf of a data page, the
    G-stage leaf of a VS-stage table page or a G-stage pointer, and fences it with one HFENCE.GVMA
    form. After done every changed address is read on the ports of that guest. Where the form
    covers the change the reads must match the model on the new tables, and where the
    specification lets the old translation stay, only the scoreboard judges them, a covering fence
    follows and the reads are then strict. The other guest's pages are read strictly every round.
    """

    by_address = False

    async def scenario(self):
        self.use_seed_latency()
        harts = self.cfg.num_harts
        self.guests = [self.make_guest(), self.make_guest()]
        self.unmapped = self.data_page()
        self.hart_guest = [hart % 2 for hart in range(harts)]
        self.hart_asid = [ASID] * harts
        for hart in range(harts):
            guest = self.hart_guest[hart]
            await self.set_context(hart, **self.guest_context(self.guests[guest], VMIDS[guest]),
                                   menvcfg=0, henvcfg=0)
        await self.set_broadcast((1 << harts) - 1)
        traffic = [self.random_traffic(port, 10 ** 6, self.guests[self.hart_guest[port // 2]].addresses, virt=1,
                                       privs=(PRIV_S, PRIV_U), accs=(ACC_READ, ACC_WRITE), max_gap=3)
                   for port in range(self.cfg.num_l1)]

        # Take every pair of change and form once, in an order that the seed sets
        changes = [self.vs_leaf, self.vs_pointer, self.g_leaf, self.g_table_page, self.g_pointer]
        plan = [(form, change) for form in GVMA_FORMS if form[1] == self.by_address for change in changes]
        self.rng.shuffle(plan)
        tally = {"covered": 0, "left": 0, "left and fresh": 0}

        # Warm the TLBs and walk caches before the first change
        await self.edges(self.rng.randint(400, 800))
        for round_number, ((form, by_address, by_vmid), change) in enumerate(plan):
            await self.edges(self.rng.randint(20, 100))
            if self.global_pages:
                await self.switch_asids()
            target = self.rng.randrange(2)
            named = target if not by_vmid or self.rng.random() < 0.7 else 1 - target
            guest = self.guests[target]
            change_info = await change(guest)
            await self.edges(1)

            # Fence the change with this round's form
            rs1 = (change_info["gpa"] | self.rng.randrange(0, 4096, 4)) >> 2 if by_address else None
            rs2 = VMIDS[named] if by_vmid else None
            local = self.rng.random() < 0.25
            fences = await self.fence_from(self.rng.randrange(harts), FENCE_HFENCE_GVMA, rs1=rs1, rs2=rs2,
                                           local=local)
            covered = named == target and (not by_address or change_info["g_leaf"])
            ports = [port for port in range(self.cfg.num_l1) if self.hart_guest[port // 2] == target]
            label = (f"round {round_number}: {change_info['label']} in VMID {VMIDS[target]}, HFENCE.GVMA {form}"
                     f"{f' naming VMID {VMIDS[named]}' if by_vmid else ''}{' (local)' if local else ''}")
            self.logger.info(f"{label}, done in {max(fence.latency for fence in fences)} cycles, "
                             f"{self.scoreboard.checked} responses checked")
            if covered:
                await self.read_now(label, ports, change_info["vas"])
                tally["covered"] += 1
            else:
                # The model accepts the old PTEs here, as the form names another VMID or covers by its GPA only the
                # G-stage leaves of that page.
                fresh, total = await self.read_now(label, ports, change_info["vas"], strict=False)
                tally["left"] += 1
                tally["left and fresh"] += int(fresh == total)
                self.logger.info(f"{label}: not covered, {fresh} of {total} reads already new")
                await self.cover(change_info, VMIDS[target])
                await self.read_now(f"{label}, after the covering fence", ports, change_info["vas"])
            if change_info["after"] is not None:
                change_info["after"]()

            # The other guest changed nothing since its last covering fence
            other = self.guests[1 - target]
            other_ports = [port for port in range(self.cfg.num_l1) if self.hart_guest[port // 2] != target]
            await self.read_now(f"{label}, other guest", other_ports,
                                self.rng.sample([mapping.va for mapping in other.vs4k], 3))
        await self.stop_traffic(traffic)
        await self.drain()
        self.logger.info(f"rounds by outcome {tally}")

    async def cover(self, change_info, vmid):
        """Fence a change that the round's form left, with a form that covers it.

        With two guest ASIDs and global pages in use, only the forms without an ASID cover the change.
        """
        harts = self.cfg.num_harts
        if change_info["stage"] == "vs":
            kind = FENCE_HFENCE_VVMA if self.rng.random() < 0.6 else FENCE_SFENCE_VMA
            rs2 = None if self.global_pages else self.rng.choice((ASID, None))
            rs1 = change_info["vas"][0] if change_info["leaf"] and self.rng.random() < 0.5 else None
            await self.fence_from(self.rng.randrange(harts), kind, rs1=rs1, rs2=rs2, virt=1, vmid=vmid)
        else:
            await self.fence_from(self.rng.randrange(harts), FENCE_HFENCE_GVMA, rs2=vmid)

    # VS-stage changes

    async def vs_leaf(self, guest):
        mapping = self.rng.choice(guest.vs4k)
        old_gpa = mapping.pa
        target = self.rng.choice([entry for entry in guest.g4k if entry.va != mapping.pa])
        guest.vs.remap(mapping, self.now(), pa=target.va)
        return dict(label=f"VS-stage leaf of {mapping.va:#x} moved to GPA {target.va:#x}", vas=[mapping.va],
                    gpa=old_gpa, g_leaf=False, stage="vs", leaf=True, after=None)

    async def vs_pointer(self, guest):
        """Copy the level 0 table of the 4 KiB pages to a spare guest page, repoint it and change three leaves."""
        vs = guest.vs
        key = (0, vs._prefix(GUEST_VA, 0))
        old = vs._tables[key] << 12
        new_ppn = guest.vs_move_tables.pop(0)
        now = self.now()
        for offset in range(0, 4096, 8):
            vs.space.write((new_ppn << 12) + offset, vs.space.read(old + offset), now)
        vs.space.write(vs.pte_address(GUEST_VA, 1), make_pte(new_ppn, a=0, d=0), now)
        vs._tables[key] = new_ppn
        relocate(vs, old, new_ppn << 12)
        for mapping in self.rng.sample(guest.vs4k, 3):
            target = self.rng.choice([entry for entry in guest.g4k if entry.va != mapping.pa])
            vs.remap(mapping, now, pa=target.va)

        def after():
            self.poison(old, vs.space.write, self.unmapped)
            guest.vs_move_tables.append(old >> 12)

        return dict(label=f"VS-stage level 0 table moved from GPA {old:#x} to {new_ppn << 12:#x}",
                    vas=[mapping.va for mapping in guest.vs4k], gpa=old, g_leaf=False, stage="vs", leaf=False,
                    after=after)

    # G-stage changes

    async def g_leaf(self, guest):
        mapping = self.rng.choice([entry for entry in guest.g4k
                                   if any(page.pa == entry.va for page in guest.vs4k)])
        guest.gstage.remap(mapping, self.now(), pa=self.data_page())
        vas = [page.va for page in guest.vs4k if page.pa == mapping.va]
        return dict(label=f"G-stage leaf of GPA {mapping.va:#x} remapped", vas=vas, gpa=mapping.va, g_leaf=True,
                    stage="g", leaf=True, after=None)

    async def g_table_page(self, guest):
        """Move the VS-stage level 0 table to a new host page and change three of its leaves there."""
        vs = guest.vs
        gpa = vs.table_ppn(GUEST_VA, 0, create=False) << 12
        mapping = next(entry for entry in reversed(guest.gstage.mappings) if entry.contains(gpa) and not entry.fault)
        old = mapping.translate(gpa)
        new = self.table_pages.alloc() << 12
        self.memory.add_table_page(new >> 12)
        now = self.now()
        for offset in range(0, 4096, 8):
            self.memory.write(new + offset, self.memory.read(old + offset), now)
        guest.gstage.remap(mapping, now, pa=new)
        for page in self.rng.sample(guest.vs4k, 3):
            target = self.rng.choice([entry for entry in guest.g4k if entry.va != page.pa])
            vs.remap(page, now, pa=target.va)
        return dict(label=f"VS-stage level 0 table at GPA {gpa:#x} moved from host {old:#x} to {new:#x}",
                    vas=[page.va for page in guest.vs4k], gpa=gpa, g_leaf=True, stage="g", leaf=True,
                    after=lambda: self.poison(old, self.memory.write, self.unmapped))

    async def g_pointer(self, guest):
        """Copy the G-stage level 0 table of the 4 KiB pages, repoint it and remap two leaves in the copy."""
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
        used = [entry for entry in guest.g4k if gstage._prefix(entry.va, 0) == key[1]
                and any(page.pa == entry.va for page in guest.vs4k)]
        changed = self.rng.sample(used, min(2, len(used)))
        for entry in changed:
            gstage.remap(entry, now, pa=self.data_page())
        return dict(label=f"G-stage level 0 table moved from {old:#x} to {new:#x}",
                    vas=[page.va for page in guest.vs4k], gpa=changed[0].va, g_leaf=False, stage="g", leaf=False,
                    after=lambda: self.poison(old, self.memory.write, self.unmapped))


class FaultsNeverCached(GuestFenceTest):
    """Guest pages that fault in either stage are made valid by a PTE write with no fence, under traffic.

    Hardware A/D update is off, so A and D faults are in the list. Each page is requested only
    with access types that fault before the fix, so no valid entry of it is cached. Valid pages
    are requested alongside and stay cached. After the fix every request to the page that can
    have had no walk of its own from before the fix must match the model, without a fault. A
    request joins a walk that is still in flight for its page, so a request accepted while an
    earlier request to the page is outstanding is left to the scoreboard, which also accepts the
    old fault there.
    """

    rounds = 3

    async def scenario(self):
        self.use_seed_latency()
        harts = self.cfg.num_harts
        guest = self.make_guest()
        self.guest = guest
        self.guests = [guest]
        self.hart_guest = [0] * harts
        self.hart_asid = [ASID] * harts
        for hart in range(harts):
            await self.set_context(hart, **self.guest_context(guest, VMIDS[0]), menvcfg=0, henvcfg=0)

        # Build every faulting page before traffic starts, each kind of each round in its own region
        kinds = list(FAULT_KINDS)
        self.rng.shuffle(kinds)
        per_round = -(-len(kinds) // self.rounds)
        cases = []
        for index, kind in enumerate(kinds):
            case = self.make_fault(kind, (FAULT_REGION + index) << 30)
            case["round"] = index // per_round
            cases.append(case)
            self.logger.info(f"{kind}: pages {[hex(va) for va in case['pages']]}")

        valid = [(va, (PRIV_S, PRIV_U), (ACC_READ, ACC_WRITE))
                 for va in [mapping.va for mapping in guest.vs4k] + guest.super_pages]
        broken = []
        traffic = []
        for port in range(self.cfg.num_l1):
            sequence = ProfileSeq(f"profile{port}", valid, broken, random.Random(self.rng.randrange(1 << 30)))
            traffic.append((sequence, cocotb.start_soon(sequence.start(self.core(port).sequencer))))

        self.traffic = traffic
        for round_number in range(self.rounds):
            if self.global_pages:
                await self.switch_asids()
            batch = [case for case in cases if case["round"] == round_number]
            for case in batch:
                broken.extend((va, case["privs"], case["accs"]) for va in case["pages"])

            # Let every page of the round fault on some port first
            pages = [va for case in batch for va in case["pages"]]
            await self.wait_for(lambda: all(self.answers(va, fault=True) >= 2 for va in pages),
                                f"round {round_number}: two faults on every page")

            # Fix each page at its own time, with no fence
            for case in self.rng.sample(batch, len(batch)):
                await self.edges(self.rng.randint(10, 60))
                case["fix"]()
                case["fixed"] = self.now()
                self.logger.info(f"round {round_number} edge {self.edge}: {case['kind']} fixed, "
                                 f"{self.scoreboard.checked} responses checked")
            await self.wait_for(lambda: all(self.answers(va, after=case["fixed"]) >= 3
                                            for case in batch for va in case["pages"]),
                                f"round {round_number}: three answers after the fix on every page")
        await self.stop_traffic(traffic)
        await self.drain()

        # Ask for every fixed page on every port once more
        pairs = [(port, CoreRequest(va=va | 0x30, priv=case["privs"][0], acc=case["accs"][-1], virt=1, sum_bit=1,
                                    vsum=1))
                 for case in cases for va in case["pages"] for port in range(self.cfg.num_l1)]
        final = await self.run_batch(pairs)

        items = [item for sequence, _ in traffic for item in sequence.sent if item.response is not None]
        self.judge(cases, items + final, valid)

    def answers(self, va, fault=None, after=None):
        """Count the answers to the page of va, only faults or only requests accepted after a cycle if asked."""
        count = 0
        for sequence, _ in self.traffic:
            for item in sequence.sent:
                if item.va >> 12 != va >> 12 or item.response is None:
                    continue
                if fault is not None and bool(item.response["fault"]) != fault:
                    continue
                if after is not None and item.accept_edge <= after:
                    continue
                count += 1
        return count

    async def wait_for(self, condition, label, timeout=20000):
        start = self.edge
        while not condition():
            if self.edge - start > timeout:
                self.expect(False, f"{label}: not reached within {timeout} cycles")
                return
            await self.edges(50)
        self.logger.info(f"{label}: reached after {self.edge - start} cycles, "
                         f"{self.scoreboard.checked} responses checked")

    def judge(self, cases, items, valid):
        """Check the answers to the fixed pages against the model, and count the faults and hits."""
        page_case = {va >> 12: case for case in cases for va in case["pages"]}
        by_page = {}
        for item in items:
            by_page.setdefault(item.va >> 12, []).append(item)
        for page, case in sorted(page_case.items()):
            requests = sorted(by_page.get(page, []), key=lambda item: item.accept_edge)
            before = [item for item in requests if item.accept_edge < case["fixed"]]
            faulted = sum(1 for item in before if item.response["fault"])
            self.expect(faulted > 0, f"{case['kind']} page {page << 12:#x}: no fault seen before the fix "
                                     f"({len(before)} requests)")

            # Judge each request that had no walk of its own from before the fix
            tainted = []
            strict = 0
            wrong = []
            for item in requests:
                if item.accept_edge <= case["fixed"] or any(
                        other.accept_edge <= item.accept_edge <= other.response_edge for other in tainted):
                    tainted.append(item)
                    continue
                strict += 1

                # The model would still accept the old fault here, so the fixed PTE is required directly.
                expected = self.expected(item, item.accept_edge)
                if expected.fault or outcome_of(item) != expected:
                    wrong.append(f"{item} accepted at edge {item.accept_edge}, expected {expected}")
            self.logger.info(f"{case['kind']} page {page << 12:#x}: {faulted} faults before the fix at "
                             f"{case['fixed']}, {len(tainted) - len(before)} answers after it left to the "
                             f"scoreboard, {strict} checked against the model")
            self.expect(strict > 0, f"{case['kind']} page {page << 12:#x}: no request after the fix was checked")
            self.expect(not wrong, f"{case['kind']} page {page << 12:#x}: {len(wrong)} requests after the fix did "
                                   f"not get the new translation: {wrong[:3]}")

        # Valid pages hit in the L1 at its hit latency
        valid_pages = {va >> 12 for va, _, _ in valid}
        answered = [item for item in items if item.va >> 12 in valid_pages]
        hits = sum(1 for item in answered if item.latency <= 2)
        self.logger.info(f"valid pages: {hits} of {len(answered)} answers at the L1 hit latency")
        self.expect(hits > 0, "no valid page was answered from the L1")

    # Faulting pages

    def vs_page(self, va, **flags):
        """Map va to a new guest page that the G stage maps to a new data page, and return both leaves."""
        guest = self.guest
        gpa = guest.gpages.alloc() << 12
        g_mapping = guest.gstage.map(gpa, self.data_page(), SIZE_4K, **LEAF, a=1, d=1)
        leaf = dict(LEAF, a=1, d=1, g=int(self.global_pages))
        leaf.update(flags)
        return guest.vs.map(va, gpa, SIZE_4K, **leaf), g_mapping

    def break_word(self, address):
        """Clear V of a PTE from the start of the test and return the call that sets it again."""
        value = self.memory.read(address)
        self.memory.write(address, value & ~PTE_V, BEFORE_TIME)
        return lambda: self.memory.write(address, value, self.now())

    def table_leaf(self, va, level):
        """Return the G-stage leaf of the VS-stage table page at level that the walk for va reads."""
        guest = self.guest
        page_gpa = guest.vs.table_ppn(va, level, create=False) << 12
        return next(entry for entry in reversed(guest.gstage.mappings) if entry.contains(page_gpa))

    def make_fault(self, kind, va):
        guest = self.guest
        vs = guest.vs
        gstage = guest.gstage
        privs = (PRIV_U,) if kind == "vs-user" else (PRIV_S, PRIV_U)
        accs = (ACC_WRITE,) if kind in WRITE_ONLY else (ACC_READ, ACC_WRITE)
        pages = [va]
        if kind == "vs-invalid":
            mapping, _ = self.vs_page(va)
            fix = self.break_word(vs.space.physical(mapping.pte_addresses[0]))
        elif kind == "vs-pointer":
            self.vs_page(va)
            self.vs_page(va + 0x1000)
            pages.append(va + 0x1000)
            fix = self.break_word(vs.space.physical(vs.pte_address(va, 1)))
        elif kind in ("vs-write", "vs-user", "vs-accessed", "vs-dirty"):
            field = {"vs-write": dict(w=0), "vs-user": dict(u=0), "vs-accessed": dict(a=0, d=0),
                     "vs-dirty": dict(d=0)}[kind]
            mapping, _ = self.vs_page(va, **field)

            def fix(mapping=mapping):
                vs.remap(mapping, self.now(), w=1, u=1, a=1, d=1)
        elif kind == "g-invalid":
            _, g_mapping = self.vs_page(va)
            fix = self.break_word(g_mapping.pte_addresses[0])
        elif kind == "g-pointer":
            # Put both guest pages in a 2 MiB GPA region of their own, so only they use the pointer
            base = guest.gpages.alloc(512, align=512) << 12
            for index in range(2):
                gstage.map(base + index * 0x1000, self.data_page(), SIZE_4K, **LEAF, a=1, d=1)
                vs.map(va + index * 0x1000, base + index * 0x1000, SIZE_4K, **LEAF, a=1, d=1,
                       g=int(self.global_pages))
            pages.append(va + 0x1000)
            fix = self.break_word(gstage.pte_address(base, 1))
        elif kind in ("g-write", "g-accessed", "g-dirty"):
            _, g_mapping = self.vs_page(va)
            field = {"g-write": dict(w=0), "g-accessed": dict(a=0, d=0), "g-dirty": dict(d=0)}[kind]
            gstage.remap(g_mapping, BEFORE_TIME, **field)

            def fix(g_mapping=g_mapping):
                gstage.remap(g_mapping, self.now(), w=1, a=1, d=1)
        elif kind in ("g-table-leaf", "g-table-accessed"):
            self.vs_page(va)
            self.vs_page(va + 0x1000)
            pages.append(va + 0x1000)
            entry = self.table_leaf(va, 0)
            if kind == "g-table-leaf":
                fix = self.break_word(entry.pte_addresses[0])
            else:
                gstage.remap(entry, BEFORE_TIME, a=0, d=0)

                def fix(entry=entry):
                    gstage.remap(entry, self.now(), a=1, d=1)
        elif kind in ("g-pointer-table", "g-table-exec"):
            # Both pages are under one VS-stage level 1 table, whose G-stage leaf the pointer reads need
            self.vs_page(va)
            self.vs_page(va + 0x20_0000)
            pages.append(va + 0x20_0000)
            entry = self.table_leaf(va, 1)
            if kind == "g-pointer-table":
                fix = self.break_word(entry.pte_addresses[0])
            else:
                gstage.remap(entry, BEFORE_TIME, r=0, w=0, x=1)

                def fix(entry=entry):
                    gstage.remap(entry, self.now(), r=1, w=1, x=0)
        else:
            raise ValueError(f"unknown fault kind {kind}")
        return dict(kind=kind, pages=pages, privs=privs, accs=accs, fix=fix, fixed=None)


class MixedGuestFences(GuestFenceTest):
    """HFENCE.GVMA from one hart meets HFENCE.VVMA and SFENCE.VMA from the other, with VMID and ASID reuse.

    Each hart runs host traffic on one port and guest traffic on the other. The rounds remap a
    VS-stage or G-stage leaf, give VMID 9 to the other guest image, give the guest ASID to
    another VS-stage root, or give the host ASID to another root. Each change is fenced by the
    form that covers it while the other hart presents fences that cover none of it, and after
    every done the changed addresses are read on their ports and compared with the model on
    memory as it is now.
    """

    rounds = 15

    async def scenario(self):
        self.use_seed_latency()
        harts = self.cfg.num_harts
        self.guests = [self.make_guest(), self.make_guest()]
        self.unmapped = self.data_page()

        # Give each guest a second VS-stage table with the same pages rotated over its guest pages
        # A global page keeps its guest page in both tables, as every address space maps it alike.
        self.vs_tables = []
        for guest in self.guests:
            alternate = self.guest_table(self.vs_mode, guest.gstage, guest.gpages)
            pages = []
            for index, mapping in enumerate(guest.vs4k):
                target = mapping.pa if mapping.flags["g"] else guest.g4k[(index + 3) % len(guest.g4k)].va
                pages.append(alternate.map(mapping.va, target, SIZE_4K, **LEAF, a=1, d=1, g=mapping.flags["g"]))
            self.vs_tables.append([(guest.vs, guest.vs4k), (alternate, pages)])

        # Give the host two roots under one ASID
        self.hosts = []
        for _ in range(2):
            table = self.single_table(self.vs_mode)
            for index in range(8):
                table.map(HOST_VA + index * 0x1000, self.data_page(), SIZE_4K, **LEAF, a=1, d=1)
            self.hosts.append(table)
        self.host_vas = [HOST_VA + index * 0x1000 for index in range(8)]
        self.guest_vas = [mapping.va for mapping in self.guests[0].vs4k]
        self.state = dict(guest=0, vs=0, host=0, asid=ASID)
        for hart in range(harts):
            await self.set_context(hart, satp=self.hosts[0].atp(HOST_ASID), menvcfg=0, henvcfg=0,
                                   **self.guest_context(self.guests[0], VMIDS[0]))
        await self.set_broadcast((1 << harts) - 1)
        self.host_ports = [port for port in range(self.cfg.num_l1) if port % 2 == 0]
        self.guest_ports = [port for port in range(self.cfg.num_l1) if port % 2 == 1]
        traffic = [self.random_traffic(port, 10 ** 6, self.host_vas if port % 2 == 0 else self.guest_vas,
                                       virt=port % 2, privs=(PRIV_S, PRIV_U), accs=(ACC_READ, ACC_WRITE), max_gap=3)
                   for port in range(self.cfg.num_l1)]


        # Warm the TLBs and walk caches before the first change
        await self.edges(self.rng.randint(400, 800))
        actions = [self.vs_leaf, self.g_leaf, self.vmid_reuse, self.guest_asid_reuse, self.host_asid_reuse]
        order = []
        while len(order) < self.rounds:
            order += self.rng.sample(actions, len(actions))
        for round_number, action in enumerate(order[:self.rounds]):
            await self.edges(self.rng.randint(20, 100))
            if self.global_pages:
                asid = self.pick_asid()
                if asid != self.state["asid"]:
                    self.state["asid"] = asid
                    await self.write_guest_context()
                    self.logger.info(f"edge {self.edge}: guest ASID {asid} on every hart")
            hypervisor = self.rng.randrange(harts)
            label, host_vas, guest_vas, main, others = await action(hypervisor)
            fences = [await self.fence(issuer, wait=False, **args) for issuer, args in [main] + others]
            for fence in fences:
                await self.wait_fence(fence)
            names = ", ".join(f"{FENCE_NAMES[fence.kind]} of hart {fence.hart}" for fence in fences)
            self.logger.info(f"round {round_number} edge {self.edge}: {label}, fences {names}, "
                             f"{self.scoreboard.checked} responses checked")
            if host_vas:
                await self.read_now(f"round {round_number}: {label}, host", self.host_ports, host_vas, virt=0)
            if guest_vas:
                await self.read_now(f"round {round_number}: {label}, guest", self.guest_ports, guest_vas)
        await self.stop_traffic(traffic)
        await self.drain()

    def fence_args(self, kind, rs1=None, rs2=None, virt=0, vmid=VMIDS[0]):
        return dict(kind=kind, rs1=0 if rs1 is None else rs1, rs1_x0=rs1 is None, rs2=0 if rs2 is None else rs2,
                    rs2_x0=rs2 is None, virt=virt, vmid=vmid)

    def bystanders(self, hart, kinds):
        """Return fences of the other hart that cover none of the round's change."""
        other = (hart + 1) % self.cfg.num_harts
        choices = {
            "gvma": self.fence_args(FENCE_HFENCE_GVMA, rs1=(SPARE_GPA + self.rng.randrange(0, 1 << 20, 4096)) >> 2,
                                    rs2=self.rng.choice((VMIDS[0], None))),
            "gvma-other": self.fence_args(FENCE_HFENCE_GVMA, rs2=VMIDS[1]),
            "vvma": self.fence_args(FENCE_HFENCE_VVMA, rs2=ASID + 1, virt=0),
            "host": self.fence_args(FENCE_SFENCE_VMA, rs2=HOST_ASID + 1),
            "guest": self.fence_args(FENCE_SFENCE_VMA, rs1=0x5000_0000, rs2=ASID, virt=1),
        }
        return [(other, choices[kind]) for kind in kinds]

    def current_vs(self):
        return self.vs_tables[self.state["guest"]][self.state["vs"]]

    async def write_guest_context(self):
        guest = self.guests[self.state["guest"]]
        vs, _ = self.current_vs()
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, **self.guest_context(guest, VMIDS[0], vs, self.state["asid"]))

    async def vs_leaf(self, hart):
        guest = self.guests[self.state["guest"]]
        table, pages = self.current_vs()
        mapping = self.rng.choice(pages)
        target = self.rng.choice([entry for entry in guest.g4k if entry.va != mapping.pa])
        now = self.now()
        table.remap(mapping, now, pa=target.va)

        # Move a global page in both tables of the image, as it is the same in every address space
        if mapping.flags["g"]:
            for other, other_pages in self.vs_tables[self.state["guest"]]:
                if other is not table:
                    other.remap(next(page for page in other_pages if page.va == mapping.va), now, pa=target.va)
        await self.edges(1)
        kind = self.rng.choice((FENCE_HFENCE_VVMA, FENCE_SFENCE_VMA))
        rs2 = None if self.global_pages else self.rng.choice((ASID, None))
        main = (hart, self.fence_args(kind, rs1=mapping.va, rs2=rs2, virt=1))
        return (f"VS-stage leaf of {mapping.va:#x} moved to GPA {target.va:#x}", self.host_vas[:2], [mapping.va],
                main, self.bystanders(hart, ("gvma", "host")))

    async def g_leaf(self, hart):
        guest = self.guests[self.state["guest"]]
        _, pages = self.current_vs()
        mapping = self.rng.choice([entry for entry in guest.g4k if any(page.pa == entry.va for page in pages)])
        guest.gstage.remap(mapping, self.now(), pa=self.data_page())
        await self.edges(1)
        rs1 = (mapping.va | self.rng.randrange(0, 4096, 4)) >> 2
        main = (hart, self.fence_args(FENCE_HFENCE_GVMA, rs1=rs1, rs2=self.rng.choice((VMIDS[0], None))))
        return (f"G-stage leaf of GPA {mapping.va:#x} remapped", self.host_vas[:2],
                [page.va for page in pages if page.pa == mapping.va], main,
                self.bystanders(hart, ("vvma", "gvma-other", "host")))

    async def vmid_reuse(self, hart):
        self.state["guest"] = 1 - self.state["guest"]
        await self.write_guest_context()
        main = (hart, self.fence_args(FENCE_HFENCE_GVMA, rs2=self.rng.choice((VMIDS[0], None))))
        return (f"VMID {VMIDS[0]} given to guest image {self.state['guest']}", [], self.guest_vas, main,
                self.bystanders(hart, ("host", "guest")))

    async def guest_asid_reuse(self, hart):
        self.state["vs"] = 1 - self.state["vs"]
        await self.write_guest_context()
        # The harts' other ASID used the old root too, so with two ASIDs in use only a fence without one covers it
        if self.global_pages:
            main = (hart, self.fence_args(self.rng.choice((FENCE_HFENCE_VVMA, FENCE_SFENCE_VMA)), virt=1))
        elif self.rng.random() < 0.5:
            main = (hart, self.fence_args(FENCE_HFENCE_VVMA, rs2=ASID))
        else:
            main = (hart, self.fence_args(FENCE_SFENCE_VMA, rs2=self.rng.choice((ASID, None)), virt=1))
        return (f"guest ASID {self.state['asid']} given to VS-stage root {self.state['vs']}", [], self.guest_vas, main,
                self.bystanders(hart, ("gvma", "host")))

    async def host_asid_reuse(self, hart):
        self.state["host"] = 1 - self.state["host"]
        for issuer in range(self.cfg.num_harts):
            await self.set_context(issuer, satp=self.hosts[self.state["host"]].atp(HOST_ASID))
        main = (hart, self.fence_args(FENCE_SFENCE_VMA, rs2=HOST_ASID))
        return (f"host ASID {HOST_ASID} given to root {self.state['host']}", self.host_vas, self.guest_vas[:2], main,
                [((hart + 1) % self.cfg.num_harts, self.fence_args(FENCE_HFENCE_GVMA))])


@pyuvm.test()
class GvmaWholeForms(GvmaFormsUnderTraffic):
    """Sv39 over Sv39x4, every change with HFENCE.GVMA for every VMID and for one VMID."""


@pyuvm.test()
class GvmaAddressForms(GvmaFormsUnderTraffic):
    """Sv39 over Sv39x4, every change with HFENCE.GVMA by GPA, for every VMID and for one VMID."""

    by_address = True


@pyuvm.test()
class FaultsNeverCachedSv39(FaultsNeverCached):
    """Sv39 over Sv39x4, fifteen kinds of fault over three rounds."""


@pyuvm.test()
class MixedGuestFencesSv39(MixedGuestFences):
    """Sv39 over Sv39x4, fifteen rounds."""


class Sv48Global:
    """Sv48 over Sv48x4, with global VS-stage pages and two guest ASIDs on every hart."""

    vs_mode = MODE_SV48
    g_mode = MODE_SV48
    global_pages = True


@pyuvm.test()
class GvmaWholeFormsSv48(Sv48Global, GvmaWholeForms):
    """Sv48 over Sv48x4 with global pages, every change with HFENCE.GVMA for every VMID and for one VMID."""


@pyuvm.test()
class GvmaAddressFormsSv48(Sv48Global, GvmaAddressForms):
    """Sv48 over Sv48x4 with global pages, every change with HFENCE.GVMA by GPA."""


@pyuvm.test()
class FaultsNeverCachedSv48(Sv48Global, FaultsNeverCached):
    """Sv48 over Sv48x4 with global pages, fifteen kinds of fault over three rounds."""


@pyuvm.test()
class MixedGuestFencesSv48(Sv48Global, MixedGuestFences):
    """Sv48 over Sv48x4 with global pages, ten rounds, so each kind of change comes twice."""

    rounds = 10


MODES = ("sv39", "sv48")


def run_case(base, case, mode):
    """Run one case on the Sv39 image under its own name and on the Sv48 image with global pages."""
    if mode == "sv39":
        run_top(__file__, testcase=case, run_name=base)
    else:
        run_top(__file__, testcase=f"{case.removesuffix('Sv39')}Sv48", run_name=f"{base}_{mode}")


@pytest.mark.parametrize("mode", MODES)
def test_top_gvma_whole(mode):
    run_case("test_top_gvma_whole", "GvmaWholeForms", mode)


@pytest.mark.parametrize("mode", MODES)
def test_top_gvma_address(mode):
    run_case("test_top_gvma_address", "GvmaAddressForms", mode)


@pytest.mark.parametrize("mode", MODES)
def test_top_gvma_faults(mode):
    run_case("test_top_gvma_faults", "FaultsNeverCachedSv39", mode)


@pytest.mark.parametrize("mode", MODES)
def test_top_gvma_mixed(mode):
    run_case("test_top_gvma_mixed", "MixedGuestFencesSv39", mode)
