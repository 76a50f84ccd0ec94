"""Every fault cause at the top level"""

import pyuvm

from top_build import run_top
from model.pagetable import (
    FAULT_KINDS,
    FAULT_MISALIGNED,
    FAULT_NAPOT_SUPERPAGE,
    MODE_SV39,
    MODE_SV48,
    SIZE_1G,
    SIZE_2M,
    SIZE_4K,
    SIZE_512G,
    PageAllocator,
    make_envcfg,
)
from model.refmodel import Context, Outcome, Request, predict
from env.bsw_config import ACC_EXEC, ACC_READ, ACC_WRITE, CAUSE_NAMES, PRIV_S, PRIV_U
from env.bsw_core import CoreRequest
from env.bsw_memory import RESP_DECERR, RESP_SLVERR
from env.bsw_tests import TopTest

MODE_NAMES = {MODE_SV39: "Sv39", MODE_SV48: "Sv48"}
ACCESSES = (ACC_READ, ACC_WRITE, ACC_EXEC)

# Guest whose VS-stage table page at guest physical 0x4000_1000 is execute-only at the G-stage
MXR_VSATP = 0x8000_4000_0004_0000
MXR_HGATP = 0x8000_3000_0008_0000
MXR_VMID = 3
MXR_ASID = 4
MXR_TABLE_GPPNS = (0x40000, 0x4FFFF)
MXR_TABLE_GPA = 0x4000_1000
MXR_VA = 0x1200_0040
MXR_PTE_GPA = 0x4000_1480
MXR_DATA_GPA = 0x6000_0000
MXR_DATA_PA = 0x7_0000_0000
EXECUTE_ONLY_VA = 0x5200_0040
EXECUTE_ONLY_GPA = 0x6000_1000
EXECUTE_ONLY_PA = 0x7_0000_1000
CAUSE_LOAD_GUEST = 21


class FaultTest(TopTest):
    def faulty_image(self, table, mode, user=0):
        """One faulty leaf or pointer of every kind, each in its own 1 GiB region."""
        mappings = []
        region = 1
        for kind in FAULT_KINDS:
            sizes = [SIZE_4K]
            if kind in (FAULT_MISALIGNED, FAULT_NAPOT_SUPERPAGE):
                sizes = [SIZE_2M, SIZE_1G] + ([SIZE_512G] if mode == MODE_SV48 else [])
            for size in sizes:
                va = region << (39 if size == SIZE_512G else 30)
                region += 1 if size != SIZE_512G else 0
                pa = self.data_page(1 << 21) if size != SIZE_512G else 3 << 39
                mappings.append(table.map_faulty(va, pa, kind, size=size, r=1, w=0, x=1, u=user))
        return mappings

    async def probe(self, label, mappings, virt=0, priv=PRIV_S, **fields):
        pairs = []
        for mapping in mappings:
            for acc in ACCESSES:
                pairs.append((self.rng.randrange(2), CoreRequest(va=mapping.va | 0x18, priv=priv, acc=acc, virt=virt,
                                                                   **fields)))
        items = await self.run_batch(pairs)
        causes = {}
        for item in items:
            name = CAUSE_NAMES.get(item.response["cause"], "none") if item.response["fault"] else "none"
            causes[name] = causes.get(name, 0) + 1
        self.logger.info(f"{label}: {len(items)} requests, causes {dict(sorted(causes.items()))}")
        return items


@pyuvm.test()
class PteRuleFaults(FaultTest):
    """Reserved encodings and bits, NAPOT, misaligned superpages, PBMT with PBMTE clear, A and D with ADUE off."""

    async def scenario(self):
        for mode in (MODE_SV39, MODE_SV48):
            table = self.single_table(mode)
            mappings = self.faulty_image(table, mode)
            await self.set_context(0, satp=table.atp(4), menvcfg=make_envcfg(0, 0))
            await self.probe(f"{MODE_NAMES[mode]} single stage", mappings)

            # same image as the VS-stage of hart 1
            await self.set_context(1 % self.cfg.num_harts, vsatp=table.atp(4), hgatp=0, menvcfg=make_envcfg(0, 1),
                                   henvcfg=make_envcfg(0, 0))
            items = await self.probe_port_pair(1 % self.cfg.num_harts, mappings, virt=1)
            self.logger.info(f"{MODE_NAMES[mode]} VS-stage: {len(items)} requests")

    async def probe_port_pair(self, hart, mappings, **fields):
        pairs = []
        for mapping in mappings:
            for acc in ACCESSES:
                pairs.append((2 * hart + self.rng.randrange(2),
                              CoreRequest(va=mapping.va | 0x28, priv=PRIV_S, acc=acc, **fields)))
        return await self.run_batch(pairs)


@pyuvm.test()
class GuestPageFaults(FaultTest):
    """G-stage-only guest-page faults with the faulting GPA, and the G-stage U rule."""

    async def scenario(self):
        for mode in (MODE_SV39, MODE_SV48):
            table = self.gstage_table(mode)
            mappings = self.faulty_image(table, mode, user=1)
            supervisor_only = table.map(0x7000_0000, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=0)
            read_only = table.map(0x7000_1000, self.data_page(), SIZE_4K, r=1, w=0, x=0, u=1)
            execute_only = table.map(0x7000_2000, self.data_page(), SIZE_4K, r=0, w=0, x=1, u=1)
            await self.set_context(0, vsatp=0, hgatp=table.atp(9), henvcfg=make_envcfg(0, 0),
                                   menvcfg=make_envcfg(0, 0))
            await self.probe(f"{MODE_NAMES[mode]}x4 PTE rules", mappings, virt=1)
            await self.probe(f"{MODE_NAMES[mode]}x4 rights", [supervisor_only, read_only, execute_only], virt=1)
            await self.probe(f"{MODE_NAMES[mode]}x4 rights with MXR", [execute_only], virt=1, mxr=1)
            await self.probe(f"{MODE_NAMES[mode]}x4 HLVX", [read_only, execute_only], virt=1, hlv=1, hlvx=1)


@pyuvm.test()
class AccessFaults(FaultTest):
    """PMA/PMP denials and SLVERR and DECERR on PTE reads at every level, single stage and G-stage."""

    async def scenario(self):
        guest_hart = 1 % self.cfg.num_harts
        total = 0
        access = 0
        for index, (how, level) in enumerate((("deny", 0), ("deny", 1), ("deny", 3), ("slverr", 0), ("slverr", 2),
                                              ("decerr", 0), ("decerr", 1))):
            # fresh tables per case, so a denied root page does not hide the other cases
            table = self.single_table(MODE_SV48)
            gtable = self.gstage_table(MODE_SV39)
            mapping = table.map((index + 1) << 39, self.data_page(), SIZE_4K, r=1, w=1, x=1)
            gmapping = gtable.map((index + 1) << 30, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
            for target, levels, target_mapping in ((table, 4, mapping), (gtable, 3, gmapping)):
                pte = target.pte_address(target_mapping.va, min(level, levels - 1))
                if how == "deny":
                    self.platform.deny_page(pte)
                else:
                    self.platform.axi_fault(pte, RESP_SLVERR if how == "slverr" else RESP_DECERR)
            await self.set_context(0, satp=table.atp(2))
            await self.set_context(guest_hart, vsatp=0, hgatp=gtable.atp(6))
            pairs = []
            for acc in ACCESSES:
                pairs.append((self.rng.randrange(2), CoreRequest(va=mapping.va | 8, priv=PRIV_S, acc=acc)))
                pairs.append((2 * guest_hart + self.rng.randrange(2),
                              CoreRequest(va=gmapping.va | 8, priv=PRIV_U, acc=acc, virt=1)))
            items = await self.run_batch(pairs)
            faults = sum(1 for item in items if item.response["fault"] and item.response["cause"] in (1, 5, 7))
            self.logger.info(f"{how} at level {level}: {len(items)} requests, {faults} access faults")
            total += len(items)
            access += faults

        errors = sum(slice_agent.memory.errors_sent for slice_agent in self.env.slices)
        denials = sum(slice_agent.pmp.denials for slice_agent in self.env.slices)
        self.logger.info(f"{total} requests, {access} access faults, {errors} AXI error responses, {denials} denials")
        self.expect(errors > 0 and denials > 0, "no AXI error or no denial reached the block")
        self.check_no_denied_reads()

    def check_no_denied_reads(self):
        for slice_agent in self.env.slices:
            for edge, pa in slice_agent.memory.read_log:
                if self.platform.pmp_denies(pa, False):
                    self.expect(False, f"slice {slice_agent.index} read {pa:#x} at edge {edge} after a denial")


@pyuvm.test()
class NonCanonical(FaultTest):
    """Addresses outside the translated range fault at the L1 without a walk."""

    async def scenario(self):
        table39 = self.single_table(MODE_SV39)
        table48 = self.single_table(MODE_SV48)
        gtable = self.gstage_table(MODE_SV39)
        table39.map(0x1000, self.data_page(), SIZE_4K, r=1, w=1, x=1)
        table48.map(0x1000, self.data_page(), SIZE_4K, r=1, w=1, x=1)
        bad39 = [1 << 38, 1 << 39, 0xFFFF_FFC0_0000_0000 ^ (1 << 50), 0x8000_0000_0000_1000]
        bad48 = [1 << 47, 1 << 48, 0xFFFF_8000_0000_0000 ^ (1 << 60), 0x0001_0000_0000_1000]
        badgpa = [1 << 41, 1 << 49, 1 << 63]
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        reads_before = sum(slice_agent.memory.reads for slice_agent in self.env.slices)
        for label, context, addresses, virt in (("Sv39", dict(satp=table39.atp(1)), bad39, 0),
                                                ("Sv48", dict(satp=table48.atp(1)), bad48, 0),
                                                ("Sv39x4", dict(vsatp=0, hgatp=gtable.atp(1)), badgpa, 1)):
            await self.set_context(0, **context)
            items = await self.run_batch([(self.rng.randrange(2), CoreRequest(va=va, priv=PRIV_S, acc=acc, virt=virt))
                                          for va in addresses for acc in ACCESSES])
            latencies = sorted({item.latency for item in items})
            self.logger.info(f"{label}: {len(items)} non-canonical requests, latencies {latencies}")
            self.expect(latencies == [2], f"{label}: non-canonical latency {latencies}, expected 2")
        reads = sum(slice_agent.memory.reads for slice_agent in self.env.slices) - reads_before
        self.expect(reads == 0, f"{reads} PTE reads for addresses that need no walk")


class MxrTest(FaultTest):
    async def build_mxr_guest(self):
        gstage = self.gstage_table(MODE_SV39)
        guest = self.guest_table(MODE_SV39, gstage, PageAllocator(*MXR_TABLE_GPPNS))

        # Map one readable and one execute-only data page, each through its own VS-stage table pages
        gstage.map(MXR_DATA_GPA, MXR_DATA_PA, SIZE_4K, r=1, w=1, x=0, u=1)
        gstage.map(EXECUTE_ONLY_GPA, EXECUTE_ONLY_PA, SIZE_4K, r=0, w=0, x=1, u=1)
        guest.map(MXR_VA, MXR_DATA_GPA, SIZE_4K, r=1, w=1, x=0)
        guest.map(EXECUTE_ONLY_VA, EXECUTE_ONLY_GPA, SIZE_4K, r=1, w=1, x=0)

        # Make the G-stage leaf of the VS-stage table page execute-only
        table_leaf = next(mapping for mapping in gstage.mappings if mapping.va == MXR_TABLE_GPA)
        gstage.remap(table_leaf, gstage.cycle, r=0, w=0, x=1)
        self.table_leaf = table_leaf

        # Check the image against the figures the case is defined by
        self.expect(guest.atp(MXR_ASID) == MXR_VSATP, f"vsatp {guest.atp(MXR_ASID):#x}, expected {MXR_VSATP:#x}")
        self.expect(gstage.atp(MXR_VMID) == MXR_HGATP, f"hgatp {gstage.atp(MXR_VMID):#x}, expected {MXR_HGATP:#x}")
        self.expect(guest.pte_address(MXR_VA, 1) == MXR_PTE_GPA,
                    f"level 1 PTE of {MXR_VA:#x} at {guest.pte_address(MXR_VA, 1):#x}, expected {MXR_PTE_GPA:#x}")
        self.expect(guest.pte_address(EXECUTE_ONLY_VA, 1) >> 12 != MXR_TABLE_GPA >> 12,
                    "the execute-only data page is walked through the execute-only table page")
        self.logger.info(f"guest built: vsatp {MXR_VSATP:#x}, hgatp {MXR_HGATP:#x}, G-stage leaf of table page "
                         f"{MXR_TABLE_GPA:#x} is {table_leaf.pte:#x}")

        self.guest_context = Context(satp=0, vsatp=MXR_VSATP, hgatp=MXR_HGATP, menvcfg=0, henvcfg=0)
        await self.set_context(0, satp=0, vsatp=MXR_VSATP, hgatp=MXR_HGATP, menvcfg=make_envcfg(0, 0),
                               henvcfg=make_envcfg(0, 0))

    async def set_gstage_only(self):
        """Give the other hart the guest's hgatp with vsatp Bare, and return its data port."""
        hart = 1 % self.cfg.num_harts
        self.gstage_context = Context(satp=0, vsatp=0, hgatp=MXR_HGATP, menvcfg=0, henvcfg=0)
        await self.set_context(hart, satp=0, vsatp=0, hgatp=MXR_HGATP, menvcfg=make_envcfg(0, 0),
                               henvcfg=make_envcfg(0, 0))
        return 2 * hart + 1

    async def load(self, label, va, mxr, vmxr, literal, port=1, context=None):
        """Read va at S with V=1 on a data port, hart 0's by default, and compare the answer with the model and
        with literal."""
        context = context or self.guest_context
        item = await self.translate(port, va, priv=PRIV_S, acc=ACC_READ, virt=1, mxr=mxr, vmxr=vmxr)
        request = Request(va=va, priv=PRIV_S, acc=ACC_READ, virt=1, mxr=mxr, vmxr=vmxr)
        expected = predict(request, context, self.memory, None, self.platform.deny)
        response = item.response
        seen = Outcome.from_response(response["pa"], response["pbmt"], response["fault"], response["cause"],
                                     response["gpa"], response["implicit"], response["implicit_write"])
        self.logger.info(f"{label}: {item} after {item.latency} cycles, model {expected}")
        self.expect(expected == literal, f"{label}: model gives {expected}, expected {literal}")
        self.expect(seen == expected, f"{label}: block answered {seen}, model gives {expected}")
        if literal.fault:
            fields = ("fault", "cause", "gpa", "implicit", "implicit_write")
            raw = [response[name] for name in fields]
            want = [1, literal.cause, literal.gpa, literal.implicit, literal.implicit_write]
            seen_text = " ".join(f"{value:#x}" for value in raw)
            want_text = " ".join(f"{value:#x}" for value in want)
            self.expect(raw == want, f"{label}: {' '.join(fields)} are {seen_text}, expected {want_text}")
        else:
            self.expect(not response["fault"] and response["pa"] == literal.pa,
                        f"{label}: answered {seen}, expected pa {literal.pa:#x}")


@pyuvm.test()
class MxrImplicitPteRead(MxrTest):
    """No MXR source makes an execute-only G-stage table page readable for the implicit VS-stage PTE read, from
    cold walk caches or after explicit MXR reads of that page have filled them."""

    async def scenario(self):
        await self.build_mxr_guest()
        implicit = Outcome.failed(CAUSE_LOAD_GUEST, MXR_PTE_GPA, implicit=1)

        # Repeat the implicit read, the first one from cold walk caches
        for label, mxr, vmxr in (("MXR, cold", 1, 0), ("MXR again", 1, 0), ("no MXR", 0, 0),
                                 ("vsstatus.MXR only", 0, 1)):
            await self.load(f"implicit read, {label}", MXR_VA, mxr=mxr, vmxr=vmxr, literal=implicit)

        # Read the table page through the G-stage alone, so that the TLBs and walk caches hold it
        port = await self.set_gstage_only()
        readable = Outcome.ok(self.table_leaf.translate(MXR_PTE_GPA))
        unreadable = Outcome.failed(CAUSE_LOAD_GUEST, MXR_PTE_GPA)
        for label, mxr, vmxr, literal in (("vsstatus.MXR only", 0, 1, unreadable),
                                          ("MXR", 1, 0, readable),
                                          ("vsstatus.MXR only, after the MXR fill", 0, 1, unreadable),
                                          ("no MXR", 0, 0, unreadable),
                                          ("MXR again", 1, 0, readable)):
            await self.load(f"G-stage-only read of the table page, {label}", MXR_PTE_GPA, mxr=mxr, vmxr=vmxr,
                            literal=literal, port=port, context=self.gstage_context)

        # Repeat the implicit read behind the explicit fills
        for label, mxr, vmxr in (("MXR", 1, 0), ("no MXR", 0, 0), ("vsstatus.MXR only", 0, 1),
                                 ("both MXR bits", 1, 1)):
            await self.load(f"implicit read after the G-stage-only reads, {label}", MXR_VA, mxr=mxr, vmxr=vmxr,
                            literal=implicit)


@pyuvm.test()
class MxrExplicitLoads(MxrTest):
    """The same implicit read without MXR faults, mstatus.MXR makes an execute-only G-stage data page readable,
    and vsstatus.MXR alone does not, before or after the MXR fill."""

    async def scenario(self):
        await self.build_mxr_guest()
        offset = EXECUTE_ONLY_VA & 0xFFF
        readable = Outcome.ok(EXECUTE_ONLY_PA | offset)
        unreadable = Outcome.failed(CAUSE_LOAD_GUEST, EXECUTE_ONLY_GPA | offset)
        await self.load("implicit read without MXR", MXR_VA, mxr=0, vmxr=0,
                        literal=Outcome.failed(CAUSE_LOAD_GUEST, MXR_PTE_GPA, implicit=1))
        await self.load("explicit read with vsstatus.MXR only", EXECUTE_ONLY_VA, mxr=0, vmxr=1, literal=unreadable)
        await self.load("explicit read with MXR", EXECUTE_ONLY_VA, mxr=1, vmxr=0, literal=readable)
        await self.load("explicit read with vsstatus.MXR only, after the MXR fill", EXECUTE_ONLY_VA, mxr=0, vmxr=1,
                        literal=unreadable)
        await self.load("explicit read without MXR", EXECUTE_ONLY_VA, mxr=0, vmxr=0, literal=unreadable)


def test_top_faults():
    run_top(__file__)
