"""Latency targets measured on the full-size build"""

import bisect

import cocotb
import pyuvm

from top_build import run_top
from model.pagetable import MODE_SV39, MODE_SV48, SIZE_4K, PageAllocator
from env.bsw_config import ACC_READ, ACC_WRITE, FENCE_HFENCE_GVMA, FENCE_SFENCE_VMA, PRIV_S, PRIV_U
from env.bsw_pins import read_int
from env.bsw_tests import TopTest, record_target

TARGETS = {"l1_hit": 2, "l2_hit": 12, "fence_by_address": 96, "fence_full": 128,
           "fence_stream_by_address": 96, "fence_stream_full": 128}

# Fence stream under nested traffic
STREAM_FENCES = 320
STREAM_LIMIT_CYCLES = 60000
STREAM_HART = 0
FLUSH_HART = 1
HOST_ASID = 5
HOST_VA = 0x4000_0000
HOST_PAGES = 48
GUEST_ASID = 0x11
GUEST_VMIDS = (0x21, 0x22)
GUEST_HARTS = ((2, 3, 4), (5, 6, 7))
GUEST_PAGES = 192
GUEST_VA = 0x10_0000_0000
GUEST_DATA_GPA = 0x1_0000_0000
GUEST_TABLE_GPPNS = (0x10000, 0x1FFFF)
GVMA_SHARE = 0.75
FLUSH_GAP_CYCLES = (100, 300)

# Place each page in its own 2 MiB region, so that every page has its own level 0 tables in both stages
PAGE_STRIDE = 0x20_1000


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


class Guest:
    """One virtual machine: Sv48 guest pages, each in its own G-stage Sv48x4 leaf."""

    def __init__(self, test, vmid):
        self.vmid = vmid
        self.gstage = test.gstage_table(MODE_SV48)
        self.vs = test.guest_table(MODE_SV48, self.gstage, PageAllocator(*GUEST_TABLE_GPPNS))

        # Map the VS stage first, so that its table writes find the few G-stage mappings quickly
        pages = [(GUEST_VA + index * PAGE_STRIDE, GUEST_DATA_GPA + index * PAGE_STRIDE) for index in range(GUEST_PAGES)]
        for va, gpa in pages:
            self.vs.map(va, gpa, SIZE_4K, r=1, w=1, u=1)
        self.leaves = [self.gstage.map(gpa, test.data_page(), SIZE_4K, r=1, w=1, u=1) for _, gpa in pages]
        self.addresses = [va for va, _ in pages]

    def contexts(self):
        return dict(vsatp=self.vs.atp(GUEST_ASID), hgatp=self.gstage.atp(self.vmid))


@pyuvm.test()
class FenceStreamLatency(TargetTest):
    """One hart moves pages and fences each one by address as fast as its port takes the fences, while every
    port runs random traffic, most of it through nested Sv48 over Sv48x4 walks, and a second hart flushes."""

    def setup_watch(self):
        self.held_edges = []
        self.hold_rises = 0
        self.hold_run = 0
        self.port_closed = 0
        self.env.pins.edge_hooks.append(self.watch)

    def watch(self, edge):
        pins = self.env.pins
        if pins.in_reset:
            return
        if read_int(self.dut.obs_aged_hold):
            if not self.hold_run:
                self.hold_rises += 1
                self.logger.info(f"edge {edge}: aged hold rises, {self.accepted()} stream fences accepted")
            self.hold_run += 1
            self.held_edges.append(edge)
        elif self.hold_run:
            self.logger.info(f"edge {edge}: aged hold falls after {self.hold_run} cycles")
            self.hold_run = 0
        if (pins.fence_valid_driven >> STREAM_HART) & 1 and not (pins.fence_ready.sample() >> STREAM_HART) & 1:
            self.port_closed += 1

    def accepted(self):
        return sum(1 for item in self.stream if item.accept_edge is not None)

    def held_between(self, start, end):
        return bisect.bisect_right(self.held_edges, end) - bisect.bisect_left(self.held_edges, start)

    def build_images(self):
        self.host = self.single_table(MODE_SV48)
        self.host_pages = [self.host.map(HOST_VA + index * 0x20_1000, self.data_page(), SIZE_4K, r=1, w=1, u=1)
                           for index in range(HOST_PAGES)]
        self.guests = [Guest(self, vmid) for vmid in GUEST_VMIDS]
        self.logger.info(f"host image of {HOST_PAGES} Sv48 pages, {len(self.guests)} guests of {GUEST_PAGES} "
                         f"Sv48 over Sv48x4 pages each")

    async def set_contexts(self):
        harts = self.cfg.num_harts
        for hart in (STREAM_HART, FLUSH_HART):
            await self.set_context(hart, satp=self.host.atp(HOST_ASID))
        for guest, guest_harts in zip(self.guests, GUEST_HARTS):
            for hart in guest_harts:
                await self.set_context(hart, **guest.contexts())
        await self.set_space([0] * harts)
        await self.set_broadcast((1 << harts) - 1)

    def start_traffic(self):
        host_addresses = [mapping.va for mapping in self.host_pages]
        traffic = []
        for port in range(self.cfg.num_l1):
            hart = self.cfg.hart_of(port)
            guest = next((guest for guest, harts in zip(self.guests, GUEST_HARTS) if hart in harts), None)
            addresses, virt = (guest.addresses, 1) if guest else (host_addresses, 0)
            traffic.append(self.random_traffic(port, 10 ** 6, addresses, privs=(PRIV_S, PRIV_U),
                                               accs=(ACC_READ, ACC_WRITE), virt=virt, max_gap=2))
        return traffic

    def move_and_fence(self):
        """Move one page that the traffic uses to a new host page and return the fence that covers it."""
        if self.rng.random() < GVMA_SHARE:
            guest = self.rng.choice(self.guests)
            leaf = self.rng.choice(guest.leaves)
            guest.gstage.remap(leaf, self.now(), pa=self.data_page())
            vmid = guest.vmid if self.rng.random() < 0.7 else None
            return dict(kind=FENCE_HFENCE_GVMA, rs1=leaf.va >> 2, rs1_x0=False, rs2=vmid or 0,
                        rs2_x0=vmid is None)
        leaf = self.rng.choice(self.host_pages)
        self.host.remap(leaf, self.now(), pa=self.data_page())
        asid = HOST_ASID if self.rng.random() < 0.5 else None
        return dict(kind=FENCE_SFENCE_VMA, rs1=leaf.va, rs1_x0=False, rs2=asid or 0, rs2_x0=asid is None)

    async def fence_stream(self):
        start = self.edge
        for index in range(STREAM_FENCES):
            if self.edge - start > STREAM_LIMIT_CYCLES:
                self.expect(False, f"fence stream stopped after {index} of {STREAM_FENCES} fences, "
                                   f"{STREAM_LIMIT_CYCLES} cycles after it began")
                break
            self.stream.append(await self.fence(STREAM_HART, wait=False, **self.move_and_fence()))
            if (index + 1) % 40 == 0:
                self.logger.info(f"edge {self.edge}: {index + 1} stream fences presented, {self.accepted()} "
                                 f"accepted, aged hold raised for {len(self.held_edges)} cycles so far")

    async def full_flushes(self, stream_task):
        kinds = (FENCE_SFENCE_VMA, FENCE_HFENCE_GVMA)
        while not stream_task.done():
            await self.edges(self.rng.randint(*FLUSH_GAP_CYCLES))
            item = await self.fence(FLUSH_HART, kinds[len(self.flushes) % 2], wait=False)
            self.flushes.append(item)
            await self.wait_done(item)

    async def wait_done(self, item):
        try:
            await self.wait_fence(item, timeout=STREAM_LIMIT_CYCLES)
        except AssertionError as error:
            self.expect(False, str(error))

    def judge(self, name, fences):
        done = [item for item in fences if item.done_edge is not None]
        self.expect(len(done) == len(fences), f"{name}: {len(fences) - len(done)} of {len(fences)} fences "
                                              f"never reached done")
        if not done:
            self.expect(False, f"{name}: no fence reached done")
            return
        latencies = [item.latency for item in done]
        clear = [item.latency for item in done if not self.held_between(item.accept_edge, item.done_edge)]
        late = [item for item in done if item.latency > TARGETS[name]]
        for item in late[:4]:
            self.logger.info(f"{name}: {item} accepted at edge {item.accept_edge}, done after {item.latency} cycles, "
                             f"{self.held_between(item.accept_edge, item.done_edge)} of them with the aged hold")
        self.report_target(name, max(latencies), f"(mean {sum(latencies) / len(latencies):.1f}, {len(done)} fences, "
                                                 f"{len(late)} late, {len(done) - len(clear)} met the aged hold, "
                                                 f"largest without it {max(clear, default=0)})")

    async def scenario(self):
        self.stream = []
        self.flushes = []
        self.setup_watch()
        self.build_images()
        await self.set_contexts()

        # Start traffic on every port and let the walks fill the slices
        traffic = self.start_traffic()
        await self.edges(1000)
        first_edge = self.edge
        self.logger.info(f"edge {self.edge}: hart {STREAM_HART} streams {STREAM_FENCES} by-address fences, "
                         f"hart {FLUSH_HART} flushes every {FLUSH_GAP_CYCLES[0]} to {FLUSH_GAP_CYCLES[1]} cycles")
        stream_task = cocotb.start_soon(self.fence_stream())
        await self.full_flushes(stream_task)
        for item in self.stream:
            await self.wait_done(item)
        stream_cycles = self.edge - first_edge

        # Keep the traffic running after the stream, so translations after the last done are checked too
        await self.edges(500)
        await self.stop_traffic(traffic)
        await self.drain(timeout=60000)

        # Report the figures
        nested = sum(1 for record in self.scoreboard.requests if record["virt"])
        gvma = sum(1 for item in self.stream if item.kind == FENCE_HFENCE_GVMA)
        self.logger.info(f"{len(self.stream)} stream fences ({gvma} HFENCE.GVMA, {len(self.stream) - gvma} "
                         f"SFENCE.VMA) and {len(self.flushes)} full flushes in {stream_cycles} cycles, "
                         f"{nested} of {len(self.scoreboard.requests)} requests nested")
        self.judge("fence_stream_by_address", self.stream)
        self.judge("fence_stream_full", self.flushes)
        line = (f"MEASURED fence_stream: {len(self.stream)} by-address fences and {len(self.flushes)} full flushes "
                f"in {stream_cycles} cycles, aged hold raised {self.hold_rises} times for {len(self.held_edges)} "
                f"cycles, stream port closed for {self.port_closed} cycles, {nested} of "
                f"{len(self.scoreboard.requests)} requests nested")
        self.logger.info(line)
        record_target(line)


def test_top_targets():
    run_top(__file__, size="full", testcase=["HitLatencies", "BroadcastFenceLatency", "FullFlushLatency"])


def test_top_targets_fence_stream():
    run_top(__file__, size="full", testcase="FenceStreamLatency", run_name="test_top_targets_fence_stream")
