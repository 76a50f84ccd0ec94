"""Long holds and slow memory at the top level"""

import random

import cocotb
import pyuvm

from top_build import run_top
from test_top_ad import ADUE_ON, VMID_GUEST, NestedImage
from model.pagetable import MODE_SV39, PTE_A, PTE_D, SIZE_4K
from env.bsw_config import (
    ACC_EXEC,
    ACC_READ,
    ACC_WRITE,
    FENCE_HFENCE_GVMA,
    FENCE_HFENCE_VVMA,
    FENCE_SFENCE_VMA,
    PRIV_M,
    PRIV_S,
    PRIV_U,
)
from env.bsw_core import CoreRequest
from env.bsw_hart import FenceCommand, HartItemSeq
from env.bsw_pins import read_int
from env.bsw_tests import TopTest

BARE_VA = 0x12_3456_7000
WALKLESS_HOLD = 400
FENCE_HOLD = 2000
SLOW_ATOMIC = 2000
FAST_READ = 10
# Leaf PPN bits 43:27 equal MARK (0x1B5) of the cluster fence twin
MARKED_PA = 0xDA_A55F_1C6000
MARK = 0x1B5
ASID = 4
MAX_CORE_HOLD = 2000
MAX_CHANNEL_STALL = 1500
RANDOM_REQUESTS = 60
LONG_HOLD = 1000
LONG_STALL = 1000


def pte_mark(pte):
    return (pte >> 37) & 0x1FFFF


class LimitTest(TopTest):
    async def until(self, condition, label, timeout=3000):
        start = self.edge
        while not condition():
            if self.edge - start > timeout:
                raise AssertionError(f"{label}: not reached within {timeout} cycles")
            await self.edges(1)

    def pages_in_slice(self, table, home, count, base, **flags):
        """Map count 4 KiB pages homed at one slice, one per 2 MiB region from base."""
        pages = []
        va = base
        while len(pages) < count:
            if self.cfg.home_slice(va) == home:
                pages.append(table.map(va, self.data_page(), SIZE_4K, **flags))
            va += 0x20_0000
        return pages

    async def finish(self, timeout=20000):
        """Drain every port and fence, then require that the scoreboard judged every response."""
        await self.drain(timeout)
        await self.edges(8)
        answered = sum(core.driver.answered for core in self.env.cores)
        self.logger.info(f"run reached its end at edge {self.edge} without a checker stop, "
                         f"{answered} responses taken")
        self.expect(self.scoreboard.checked == answered,
                    f"scoreboard judged {self.scoreboard.checked} of {answered} responses")


@pyuvm.test()
class WalklessBehindHeldResponse(LimitTest):
    """Three Bare requests in consecutive cycles on a port whose core holds trsp_ready low for 400 cycles."""

    async def scenario(self):
        port = 1
        driver = self.core(port).driver
        driver.set_max_stall(0)
        items = [CoreRequest(va=BARE_VA + 8 * index, priv=PRIV_S) for index in range(3)]

        # Hold the response port, then present the requests back to back
        driver.hold_ready(WALKLESS_HOLD)
        release = driver.hold_until + 1
        self.send(port, items)
        for item in items:
            await self.wait_answer(item, WALKLESS_HOLD + 200)

        # Check the timing against the release
        for item in items:
            self.logger.info(f"{item}: accepted {item.accept_edge}, presented {item.valid_edge}, "
                             f"taken {item.response_edge}")
        first = items[0]
        self.expect(first.valid_edge == first.accept_edge + 2,
                    f"first response presented {first.valid_edge - first.accept_edge} cycles after acceptance")
        self.expect(all(item.response_edge >= release for item in items),
                    f"a response was taken before the release at edge {release}")
        waited = [item for item in items[1:] if item.accept_edge < release <= item.valid_edge]
        self.logger.info(f"{len(waited)} requests accepted during the hold were presented after the release, "
                         f"{release - min(item.accept_edge for item in items)} cycles after the first acceptance")
        self.expect(waited, "no walkless answer waited behind the held response")
        await self.finish()


@pyuvm.test()
class FenceBehindHeldResponse(LimitTest):
    """SFENCE.VMA x0, x0 on both harts while a presented Bare response is held for 2,000 cycles."""

    async def scenario(self):
        port = 0
        driver = self.core(port).driver
        driver.set_max_stall(0)
        item = CoreRequest(va=BARE_VA | 0x40, priv=PRIV_S)

        # Present the response and hold it
        driver.hold_ready(FENCE_HOLD)
        release = driver.hold_until + 1
        self.send(port, [item])
        await self.until(lambda: item.valid_edge is not None, "Bare response presented", 100)

        # Present a full flush on every hart and wait for their acceptance
        fences = [await self.fence(hart, FENCE_SFENCE_VMA, wait=False) for hart in range(self.cfg.num_harts)]
        await self.until(lambda: all(fence.accept_edge is not None for fence in fences), "flushes accepted", 200)
        await self.wait_answer(item, FENCE_HOLD + 100)
        for fence in fences:
            await self.wait_fence(fence, FENCE_HOLD + 500)

        # Require every done after the response was taken
        self.logger.info(f"{item}: presented {item.valid_edge}, taken {item.response_edge}, release {release}")
        for fence in fences:
            self.logger.info(f"{fence}: accepted {fence.accept_edge}, done {fence.done_edge} "
                             f"({fence.latency} cycles)")
            self.expect(fence.accept_edge < item.response_edge,
                        f"{fence} accepted at edge {fence.accept_edge}, after the held response was taken")
            self.expect(fence.done_edge > item.response_edge,
                        f"{fence} done at edge {fence.done_edge}, before the held response was taken at edge "
                        f"{item.response_edge}")
        await self.finish()


@pyuvm.test()
class AtomicCompareBehindSlowTurn(LimitTest):
    """A slow AtomicCompare on slice 1 with a fence presented, then two updates on slice 0 one after the other."""

    async def scenario(self):
        table = self.single_table(MODE_SV39)
        slow_page = self.pages_in_slice(table, 1, 1, 0x4000_0000, r=1, w=1, a=1, d=0)[0]
        pages = self.pages_in_slice(table, 0, 2, 0x4000_0000, r=1, w=1, a=0, d=0)
        await self.set_context(0, satp=table.atp(ASID), menvcfg=ADUE_ON)
        slow = self.env.slices[1].memory
        fast = self.env.slices[0].memory

        # Answer the reads of slice 0 quickly, so that its updates are requested early in the slow wait
        fast.min_latency = fast.max_latency = FAST_READ
        other = 1 % self.cfg.num_harts

        # Start the slow AtomicCompare of slice 1
        slow.delay_atomic(SLOW_ATOMIC, SLOW_ATOMIC)
        first = CoreRequest(va=slow_page.va | 0x10, priv=PRIV_S, acc=ACC_WRITE)
        self.send(1, [first])
        await self.until(lambda: slow.atomic_log and slow.atomic_log[0].aw_edge is not None,
                         "slow AtomicCompare issued", 3000)
        slow_record = slow.atomic_log[0]
        self.logger.info(f"{slow_record}: AW at edge {slow_record.aw_edge}")

        # Present a fence while it is outstanding
        fence = await self.fence(other, FENCE_HFENCE_GVMA, wait=False)
        await self.edges(4)

        # Store to a clean page of slice 0, and to another once the first update is presented
        writes = [CoreRequest(va=page.va | 0x20, priv=PRIV_S, acc=ACC_WRITE) for page in pages]
        self.send(0, [writes[0]])
        await self.until(lambda: fast.atomic_log, "first slice-0 AtomicCompare presented", 3000)
        self.send(0, [writes[1]])
        for item in [first] + writes:
            await self.wait_answer(item, 2 * SLOW_ATOMIC + 2000)
        await self.wait_fence(fence, 2 * SLOW_ATOMIC + 2000)

        # Check the PTEs and the order of fence and updates
        for page in [slow_page] + pages:
            pte = self.memory.read(page.pte_addresses[0])
            self.expect(pte & PTE_A and pte & PTE_D, f"PTE of {page.va:#x} is {pte:#x} after a store")
        self.logger.info(f"{fence}: presented {fence.present_edge}, accepted {fence.accept_edge}, "
                         f"done {fence.done_edge}; slow AtomicCompare ended at edge {slow_record.end_edge}")
        self.expect(fence.present_edge < slow_record.end_edge,
                    f"fence presented at edge {fence.present_edge}, after the slow AtomicCompare ended")
        requests = {page.pte_addresses[0]: item for page, item in zip(pages, writes)}
        self.check_atomic_waits(slow_record, fence, requests)
        await self.finish()

    def check_atomic_waits(self, slow_record, fence, requests):
        """Bound each slice-0 AtomicCompare by the rule of A/D updates and fences, and log its wait."""
        pmp = self.env.slices[0].pmp
        margin = pmp.max_latency + 4
        records = self.env.slices[0].memory.atomic_log
        waited = 0
        for record in records:
            checks = [edge for edge, pa, write, _ in pmp.log_requests if write and pa == record.pa
                      and edge < record.present_edge]
            if not checks:
                self.expect(False, f"{record} has no write check before it")
                continue

            # Allow a wait for earlier AtomicCompares, the fence's done and four cycles
            ends = [atomic.end_edge for atomic in [slow_record] + records if atomic.present_edge < record.present_edge]
            dones = [fence.done_edge] if fence.accept_edge < record.present_edge else []
            limit = max(ends + dones + [checks[-1]]) + margin
            request = requests[record.pa]
            self.logger.info(f"{record}: write check at edge {checks[-1]}, AW presented at edge "
                             f"{record.present_edge}, {record.present_edge - request.accept_edge} cycles after its "
                             f"request, limit {limit}")
            self.expect(record.present_edge <= limit,
                        f"{record} presented at edge {record.present_edge}, later than {limit}")
            waited += int(record.present_edge > slow_record.end_edge)
        self.expect(len(records) == 2, f"{len(records)} AtomicCompares on slice 0, expected 2")
        self.expect(waited > 0, "no slice-0 AtomicCompare waited for the slow one")


@pyuvm.test()
class MarkedLeafReadInFenceWindow(LimitTest):
    """A walk begun before an HFENCE.GVMA reads a marked leaf again between its acceptance and its done."""

    async def scenario(self):
        self.marked_beats = []
        self.env.pins.edge_hooks.append(self.watch)
        single = self.single_table(MODE_SV39)
        marked = single.map(0x6000_0000, MARKED_PA, SIZE_4K, r=1, w=1, x=1)
        single_vas = [single.map(0x6000_1000 + index * 0x1000 + (index // 4) * 0x20_0000, self.data_page(),
                                 SIZE_4K, r=1, w=1, x=1, u=1).va for index in range(16)]
        image = NestedImage(self)
        nested_vas = [image.map(0x5000_0000 + index * 0x1000 + (index // 4) * 0x20_0000)[0].va
                      for index in range(16)]
        vsatp, hgatp = image.atp()
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=single.atp(ASID), vsatp=vsatp, hgatp=hgatp)
        self.logger.info(f"marked leaf {marked.va:#x} -> {MARKED_PA:#x}, PPN bits 43:27 {MARKED_PA >> 39:#x}")

        # Run random single-stage and nested traffic on every port
        traffic = [self.random_traffic(port, 40, nested_vas if port % 2 else single_vas, virt=port % 2,
                                       accs=(ACC_READ, ACC_WRITE, ACC_EXEC)) for port in range(self.cfg.num_l1)]

        # Read the marked leaf once, which starts the twin's round
        other = 1 % self.cfg.num_harts
        leaf = marked.pte_addresses[0]
        memory = self.env.slices[self.cfg.home_slice(marked.va)].memory
        await self.translate(0, marked.va | 0x30, priv=PRIV_S)

        # Hold the leaf read of a second walk, from the other hart's own space
        memory.hold(leaf)
        issued = []
        memory.watch[leaf] = issued.append
        second = CoreRequest(va=marked.va | 0x38, priv=PRIV_S)
        self.send(2 * other, [second])
        await self.until(lambda: issued, "second read of the marked leaf issued", 3000)

        # Fence while the read is held, and release it once the fence is accepted
        fence = await self.fence(other, FENCE_HFENCE_GVMA, wait=False)
        await self.until(lambda: fence.accept_edge is not None, "HFENCE.GVMA accepted", 3000)
        memory.release(leaf)
        release = self.edge
        await self.wait_fence(fence)
        await self.wait_answer(second)
        self.logger.info(f"{fence}: accepted {fence.accept_edge}, done {fence.done_edge}, leaf read issued at edge "
                         f"{issued[0]} and released at edge {release}; marked R beats at {self.marked_beats}")
        inside = [edge for edge in self.marked_beats if fence.accept_edge < edge < fence.done_edge]
        self.expect(inside, "no marked R beat came between the fence's acceptance and its done")
        self.expect(second.response is not None and not second.response["fault"]
                    and second.response["pa"] >> 12 == MARKED_PA >> 12, f"second read answered {second}")

        # Let the traffic end
        for _, task in traffic:
            await task
        await self.finish()

    def watch(self, edge):
        pins = self.env.pins
        if pins.in_reset:
            return
        for index in range(self.cfg.num_slices):
            if read_int(getattr(self.dut, f"m_axi{index}_rvalid")):
                data = read_int(getattr(self.dut, f"m_axi{index}_rdata"))
                if data & 1 and pte_mark(data) == MARK:
                    self.marked_beats.append(edge)


@pyuvm.test()
class RandomLongHolds(LimitTest):
    """Random single-stage, nested and Bare traffic with A/D updates, fences, core holds and R and B stalls."""

    async def scenario(self):
        rng = random.Random(self.seed * 13 + 5)
        self.single = self.single_table(MODE_SV39)
        self.single_pages = [self.single.map(0x4000_0000 + index * 0x1000 + (index // 6) * 0x20_0000,
                                             self.data_page(), SIZE_4K, r=1, w=1, x=1, u=1,
                                             a=int(rng.random() < 0.5), d=0) for index in range(24)]
        self.image = NestedImage(self)
        self.nested_pages = [self.image.map(0x5000_0000 + index * 0x1000 + (index // 6) * 0x20_0000,
                                            dict(a=int(rng.random() < 0.5), d=0), dict(a=int(rng.random() < 0.5), d=0))
                             for index in range(24)]
        vsatp, hgatp = self.image.atp()
        for hart in range(self.cfg.num_harts):
            await self.set_context(hart, satp=self.single.atp(ASID), vsatp=vsatp, hgatp=hgatp, menvcfg=ADUE_ON,
                                   henvcfg=ADUE_ON)
        single_vas = [mapping.va for mapping in self.single_pages]
        nested_vas = [vs.va for vs, _ in self.nested_pages]

        # Time every AXI transaction at the pins
        self.open_transactions = {}
        self.longest_wait = {"read": 0, "write": 0}
        self.env.pins.edge_hooks.append(self.time_transactions)
        traffic = [self.random_traffic(port, RANDOM_REQUESTS, nested_vas if port % 2 else single_vas,
                                       virt=port % 2, privs=(PRIV_S, PRIV_U, PRIV_M), accs=(ACC_READ, ACC_WRITE))
                   for port in range(self.cfg.num_l1)]

        # Disturb the traffic until every sequence has sent its requests
        self.fences = []
        counts = {"hold": 0, "r": 0, "b": 0}
        while any(not task.done() for _, task in traffic):
            await self.edges(rng.randint(100, 400))
            choice = rng.randrange(5)
            if choice >= 3:
                self.random_fence(rng)
                continue

            # Start a hold or a stall where none is running, so that none exceeds its limit
            if choice == 0:
                kind = "hold"
                cycles = rng.randint(1, MAX_CORE_HOLD)
                drivers = [core.driver for core in self.env.cores if core.driver.hold_until <= self.edge]
                if not drivers:
                    continue
                rng.choice(drivers).hold_ready(cycles)
            else:
                kind = "r" if choice == 1 else "b"
                cycles = rng.randint(1, MAX_CHANNEL_STALL)
                memories = [agent.memory for agent in self.env.slices if not agent.memory.stalled(kind)]
                if not memories:
                    continue
                rng.choice(memories).stall(kind, cycles)
            counts[kind] += 1
            sent = sum(len(sequence.sent) for sequence, _ in traffic)
            self.logger.info(f"edge {self.edge}: {kind} of {cycles} cycles, {sent} requests sent")
        await self.stop_traffic(traffic)
        for fence in self.fences:
            await self.wait_fence(fence, 20000)
        await self.finish(20000)

        # Report the longest waits that the run produced
        items = [item for sequence, _ in traffic for item in sequence.sent]
        atomics = self.env.atomics()
        held = max(item.response_edge - item.valid_edge for item in items)
        fence_wait = max(fence.latency for fence in self.fences)
        atomic_time = max((record.end_edge - record.present_edge for record in atomics), default=0)
        read_wait = self.longest_wait["read"]
        write_wait = self.longest_wait["write"]
        self.logger.info(f"{counts['hold']} core holds, {counts['r']} R stalls, {counts['b']} B stalls, "
                         f"{len(self.fences)} fences, {len(atomics)} AtomicCompares; longest presented response "
                         f"{held} cycles, fence {fence_wait} cycles from acceptance to done, AtomicCompare "
                         f"{atomic_time} cycles outstanding, AR to R {read_wait} cycles, AW to B {write_wait} cycles")

        # Require the long hold and the long stall that the case is named for
        self.expect(held >= LONG_HOLD, f"no presented response was held {LONG_HOLD} cycles, the longest {held}")
        self.expect(max(read_wait, write_wait) >= LONG_STALL,
                    f"no AXI transaction waited {LONG_STALL} cycles for its response, the longest read {read_wait} "
                    f"and write {write_wait}")

    def time_transactions(self, edge):
        """Keep the longest wait from AR to R and from AW to B that the pins of any slice show."""
        if self.env.pins.in_reset:
            self.open_transactions.clear()
            return
        for index in range(self.cfg.num_slices):
            pins = {name: read_int(getattr(self.dut, f"m_axi{index}_{name}"))
                    for name in ("arvalid", "arready", "arid", "rvalid", "rready", "rid",
                                 "awvalid", "awready", "awid", "bvalid", "bready", "bid")}

            # Close responses before opening requests, because an ID can be reused in the cycle of its response
            for kind, channel in (("read", "r"), ("write", "b")):
                if pins[f"{channel}valid"] and pins[f"{channel}ready"]:
                    start = self.open_transactions.pop((index, kind, pins[f"{channel}id"]), None)
                    if start is not None:
                        self.longest_wait[kind] = max(self.longest_wait[kind], edge - start)
            for kind, channel in (("read", "ar"), ("write", "aw")):
                if pins[f"{channel}valid"] and pins[f"{channel}ready"]:
                    self.open_transactions[(index, kind, pins[f"{channel}id"])] = edge

    def random_fence(self, rng):
        """Clear A and D of a page and fence it, or flush, unless the chosen hart already has two fences waiting."""
        hart = rng.randrange(self.cfg.num_harts)
        if sum(1 for fence in self.fences if fence.hart == hart and fence.done_edge is None) >= 2:
            return
        choice = rng.randrange(4)
        if choice == 0:
            mapping = rng.choice(self.single_pages)
            self.single.remap(mapping, self.now(), a=0, d=0)
            fence = FenceCommand(kind=FENCE_SFENCE_VMA, rs1=mapping.va, rs1_x0=False)
        elif choice == 1:
            vs, _ = rng.choice(self.nested_pages)
            self.image.guest.remap(vs, self.now(), a=0, d=0)
            fence = FenceCommand(kind=FENCE_HFENCE_VVMA, rs1=vs.va, rs1_x0=False, vmid=VMID_GUEST)
        elif choice == 2:
            _, g = rng.choice(self.nested_pages)
            self.image.gstage.remap(g, self.now(), a=0, d=0)
            fence = FenceCommand(kind=FENCE_HFENCE_GVMA, rs1=g.va >> 2, rs1_x0=False)
        else:
            fence = FenceCommand(kind=rng.choice([FENCE_SFENCE_VMA, FENCE_HFENCE_GVMA]))
        fence.hart = hart
        self.fences.append(fence)
        self.logger.info(f"edge {self.edge}: {fence}")
        cocotb.start_soon(HartItemSeq(items=[fence]).start(self.env.harts[hart].sequencer))


DIRECTED = ["WalklessBehindHeldResponse", "FenceBehindHeldResponse", "AtomicCompareBehindSlowTurn",
            "MarkedLeafReadInFenceWindow"]


def test_top_limits():
    run_top(__file__, testcase=DIRECTED)


def test_top_limits_random():
    run_top(__file__, testcase="RandomLongHolds", run_name="test_top_limits_random")
