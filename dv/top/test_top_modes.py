"""Every translation mode and page size at the top level"""

import pyuvm

from top_build import run_top
from top_images import SIZE_NAMES, populate, requests_for
from model.pagetable import MODE_SV39, MODE_SV48, SIZE_2M, SIZE_4K, PageAllocator, make_envcfg
from model.refmodel import Outcome
from model.scenario import nested_scenarios, secondref_scenarios
from env.bsw_config import ACC_READ, ACC_WRITE, FENCE_HFENCE_GVMA, FENCE_HFENCE_VVMA, FENCE_SFENCE_VMA, PRIV_S
from env.bsw_core import CoreRequest
from env.bsw_tests import TopTest

MODE_NAMES = {MODE_SV39: "Sv39", MODE_SV48: "Sv48"}


class ModeTest(TopTest):
    """Runs every mapping of an image twice on both ports of each hart, then once more from the other port."""

    async def exercise(self, label, mappings, virt=0, harts=None, **fields):
        for hart in range(self.cfg.num_harts) if harts is None else harts:
            for round_name in ("cold", "warm"):
                pairs = []
                for port in (2 * hart, 2 * hart + 1):
                    for item in requests_for(mappings, self.rng, virt=virt, per_page=1, **fields):
                        pairs.append((port, item))
                items = await self.run_batch(pairs)
                faults = sum(1 for item in items if item.response["fault"])
                self.logger.info(f"{label} hart {hart} {round_name}: {len(items)} requests answered, {faults} faults")


@pyuvm.test()
class SingleStage(ModeTest):
    """Sv39 and Sv48 with V=0: every page size, NAPOT, PBMT, a global and a high-half page."""

    async def scenario(self):
        for mode in (MODE_SV39, MODE_SV48):
            table = self.single_table(mode)
            mappings = populate(self, table, mode)
            for hart in range(self.cfg.num_harts):
                await self.set_context(hart, satp=table.atp(hart + 1), menvcfg=make_envcfg(0, 1))
            sizes = ", ".join(SIZE_NAMES[mapping.size] for mapping in mappings)
            self.logger.info(f"{MODE_NAMES[mode]} image: {sizes}")
            await self.exercise(MODE_NAMES[mode], mappings, sum_bit=1)
            await self.exercise(MODE_NAMES[mode] + " mxr", mappings, harts=[0], sum_bit=0, mxr=1)


@pyuvm.test()
class VsStageOnly(ModeTest):
    """V=1 with vsatp Sv39 or Sv48 and hgatp Bare, including HLV and HLVX."""

    async def scenario(self):
        for mode in (MODE_SV39, MODE_SV48):
            table = self.single_table(mode)
            mappings = populate(self, table, mode)
            for hart in range(self.cfg.num_harts):
                await self.set_context(hart, vsatp=table.atp(7), hgatp=0, menvcfg=make_envcfg(0, 1),
                                       henvcfg=make_envcfg(0, 1))
            await self.exercise(f"VS {MODE_NAMES[mode]}", mappings, virt=1, vsum=1)
            await self.exercise(f"VS {MODE_NAMES[mode]} hlv", mappings, virt=1, harts=[0], vsum=0, vmxr=1, hlv=1)
            hlvx = requests_for(mappings, self.rng, virt=1, accs=(ACC_READ,), per_page=1, hlv=1, hlvx=1)
            await self.run_batch([(1, item) for item in hlvx])
            self.logger.info(f"VS {MODE_NAMES[mode]}: {len(hlvx)} HLVX requests answered")


@pyuvm.test()
class GStageOnly(ModeTest):
    """V=1 with vsatp Bare and hgatp Sv39x4 or Sv48x4, including the widened root index."""

    async def scenario(self):
        for mode in (MODE_SV39, MODE_SV48):
            table = self.gstage_table(mode)
            mappings = populate(self, table, mode, gstage=True)
            for hart in range(self.cfg.num_harts):
                await self.set_context(hart, vsatp=0, hgatp=table.atp(3 + hart), henvcfg=make_envcfg(0, 1),
                                       menvcfg=make_envcfg(0, 1))
            await self.exercise(f"G {MODE_NAMES[mode]}x4", mappings, virt=1)


@pyuvm.test()
class LatencySmall(TopTest):
    """L1 hit and L2 hit latency on the reduced build, for information."""

    async def scenario(self):
        table = self.single_table(MODE_SV39)
        table.map(0x1234_5000, self.data_page(), SIZE_4K, r=1, w=1, u=0)
        await self.set_context(0, satp=table.atp(1))
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        miss = await self.translate(0, 0x1234_5008, priv=PRIV_S)
        hit = await self.translate(0, 0x1234_5010, priv=PRIV_S)
        l2_hit = await self.translate(1, 0x1234_5018, priv=PRIV_S)
        self.logger.info(f"walk {miss.latency}, L1 hit {hit.latency}, L1 miss with L2 hit {l2_hit.latency} cycles")
        self.expect(hit.latency == 2, f"L1 hit latency {hit.latency}, target 2")
        self.expect(l2_hit.latency <= 12, f"L2 hit latency {l2_hit.latency}, target 12")


@pyuvm.test()
class NestedTwoStage(ModeTest):
    """Sv39 over Sv39x4 and Sv48 over Sv48x4 with 4 KiB and 2 MiB host pages."""

    async def scenario(self):
        guest_pages = PageAllocator(0x10, 0xFFFFF)
        for mode in (MODE_SV39, MODE_SV48):
            gstage = self.gstage_table(mode)
            guest = self.guest_table(mode, gstage, guest_pages)
            vs_mappings = []

            # 4 KiB over 4 KiB, 2 MiB over 2 MiB, and 2 MiB split over 4 KiB host pages
            for index, (vs_size, g_size) in enumerate(((SIZE_4K, SIZE_4K), (SIZE_2M, SIZE_2M), (SIZE_2M, SIZE_4K))):
                gpa = guest_pages.alloc(512, align=512) << 12
                vs_mappings.append(guest.map(0x4000_0000 + index * 0x20_0000, gpa, vs_size, r=1, w=1, x=1, u=1))
                if g_size == SIZE_2M:
                    gstage.map(gpa, self.data_page(1 << 21), SIZE_2M, r=1, w=1, x=1, u=1)
                    continue
                for piece in range(1 if vs_size == SIZE_4K else 16):
                    gstage.map(gpa + piece * 0x1000, self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1)
            for hart in range(self.cfg.num_harts):
                await self.set_context(hart, vsatp=guest.atp(5), hgatp=gstage.atp(2 + hart))
            await self.exercise(f"nested {MODE_NAMES[mode]}", vs_mappings, virt=1, vsum=1)


@pyuvm.test()
class HardwareAccessDirty(TopTest):
    """ADUE set: A and D are set by AtomicCompare on first read and first write."""

    async def scenario(self):
        table = self.single_table(MODE_SV39)
        mappings = [table.map(0x5000_0000 + index * 0x1000, self.data_page(), SIZE_4K, r=1, w=1, u=0, a=0, d=0)
                    for index in range(8)]
        await self.set_context(0, satp=table.atp(1), menvcfg=make_envcfg(1, 0))
        for index, mapping in enumerate(mappings):
            acc = ACC_WRITE if index % 2 else ACC_READ
            item = await self.translate(index % 2, mapping.va, priv=PRIV_S, acc=acc)
            pte = self.memory.read(mapping.pte_addresses[-1])
            self.logger.info(f"{item}: PTE now {pte:#x}")
            self.expect(pte & 0x40, f"A not set at {mapping.va:#x}")
            self.expect(bool(pte & 0x80) == bool(acc == ACC_WRITE), f"D wrong at {mapping.va:#x}")
        atomics = sum(slice_agent.memory.atomics for slice_agent in self.env.slices)
        self.logger.info(f"{atomics} AtomicCompares")
        self.expect(atomics == len(mappings), f"{atomics} AtomicCompares for {len(mappings)} updates")


class ImageTest(TopTest):
    """Drives the model's second-reference images, each also run on QEMU, through the block one after another."""

    adue = False

    async def scenario(self):
        images = [image for image in secondref_scenarios() + nested_scenarios()
                  if ("_adue1_" in image.name) == self.adue]
        for image in images:
            image.install(self.memory, self.now())
            self.platform.pmp_deny_read.clear()
            self.platform.pmp_deny_write.clear()
            for page in image.denied_pages:
                self.platform.deny_page(page << 12)
            context = image.context
            await self.set_context(0, satp=context.satp, vsatp=context.vsatp, hgatp=context.hgatp,
                                   menvcfg=context.menvcfg, henvcfg=context.henvcfg)
            await self.fence(0, FENCE_SFENCE_VMA)
            if getattr(image, "virt", 0):
                await self.fence(0, FENCE_HFENCE_VVMA, virt=1, vmid=(context.hgatp >> 44) & 0x3FFF)
                await self.fence(0, FENCE_HFENCE_GVMA)
            pairs = []
            for index, request in enumerate(image.accesses):
                item = CoreRequest(va=request.va, priv=request.priv, acc=request.acc, virt=request.virt,
                                   sum_bit=request.sum, mxr=request.mxr, vsum=request.vsum, vmxr=request.vmxr,
                                   hlv=request.hlv, hlvx=request.hlvx)
                pairs.append((index % 2, item))
            items = await self.run_batch(pairs)
            wrong = 0
            for label, item, expected in zip(image.labels, items, image.expected):
                rsp = item.response
                seen = Outcome.from_response(rsp["pa"], rsp["pbmt"], rsp["fault"], rsp["cause"], rsp["gpa"],
                                             rsp["implicit"], rsp["implicit_write"])
                if seen != expected:
                    wrong += 1
                    self.expect(False, f"{image.name} {label}: got {seen}, QEMU and the model give {expected}")
            self.logger.info(f"image {image.name}: {len(items)} accesses, {wrong} differ from the second reference")


@pyuvm.test()
class SecondReferenceImages(ImageTest):
    """Images with hardware A/D update off."""


@pyuvm.test()
class SecondReferenceImagesAdue(ImageTest):
    """Images with hardware A/D update on."""

    adue = True


def test_top_modes():
    run_top(__file__)
