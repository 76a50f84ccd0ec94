"""Walk-cache reads and L2 lookup rate on the full-size build"""

from collections import Counter

import pyuvm

from top_build import run_top
from model.pagetable import MODE_SV39, MODE_SV48, SIZE_4K, SIZE_64K, PageAllocator
from env.bsw_config import (
    ACC_READ,
    PRIV_U,
    REG_L2_HITS,
    REG_L2_MISSES,
    REG_SLICE_BASE,
    REG_SLICE_STRIDE,
    REG_WALK_READS,
)
from env.bsw_core import CoreRequest
from env.bsw_tests import TopTest, record_target

WARM_READS_TARGET = 2.5

GUEST_BYTES = 64 << 20
GUEST_PAGES = GUEST_BYTES >> 12
GUEST_VA = 0x10_0000_0000
GUEST_DATA_GPA = 0x1_0000_0000
GUEST_TABLE_GPPNS = (0x10000, 0x1FFFF)
GUEST_ASID = 0x11
GUEST_VMID = 0x21
WARM_STRIDE = 32
MEASURED_MISSES = 1500

RATE_PAGES = 256
NAPOT_VA = 0x4000_0000
SMALL_VA = 0x8000_0000
RATE_WARM_CYCLES = 2500
RATE_WINDOW_CYCLES = 1500

# Shorter memory latency than the fence targets use, so the full build runs in minutes. It changes
# how long a walk takes, not which reads it makes.
FAST_MEMORY = (10, 20)


class PerfTest(TopTest):
    def memory_reads(self):
        return sum(slice_agent.memory.reads for slice_agent in self.env.slices)

    async def slice_counters(self):
        """Return per slice (L2_HITS, L2_MISSES, WALK_READS, edge of the read)."""
        rows = []
        for index in range(self.cfg.num_slices):
            base = REG_SLICE_BASE + index * REG_SLICE_STRIDE
            hits = await self.reg_read(base + REG_L2_HITS)
            misses = await self.reg_read(base + REG_L2_MISSES)
            reads = await self.reg_read(base + REG_WALK_READS)
            rows.append((hits, misses, reads, self.edge))
        return rows

    @staticmethod
    def counter_delta(before, after):
        return (after - before) & 0xFFFF_FFFF

    def quiet_cores(self):
        for core in self.env.cores:
            core.driver.set_max_stall(0)
        for slice_agent in self.env.slices:
            slice_agent.memory.min_latency, slice_agent.memory.max_latency = FAST_MEMORY

    async def run_list(self, ports, items, timeout=200000):
        """Deal the requests round-robin over the ports and wait for every answer."""
        pairs = [(ports[index % len(ports)], item) for index, item in enumerate(items)]
        return await self.run_batch(pairs, timeout)


@pyuvm.test()
class WarmCacheReads(PerfTest):
    """Memory reads per Sv48 over Sv48x4 miss to random 4 KiB pages of a 64 MiB guest, after a warming pass."""

    def build_guest(self):
        # Place the guest's data pages at random guest-physical and host pages
        gstage = self.gstage_table(MODE_SV48)
        guest_tables = PageAllocator(*GUEST_TABLE_GPPNS)
        vs = self.guest_table(MODE_SV48, gstage, guest_tables)
        guest_order = list(range(GUEST_PAGES))
        host_order = list(range(GUEST_PAGES))
        self.rng.shuffle(guest_order)
        self.rng.shuffle(host_order)
        host_base = self.data_pages.alloc(GUEST_PAGES) << 12

        # Map the VS stage first, so that its table writes find the few G-stage mappings quickly
        for index in range(GUEST_PAGES):
            vs.map(GUEST_VA + (index << 12), GUEST_DATA_GPA + (guest_order[index] << 12), SIZE_4K, r=1, w=1, u=1)
        table_mappings = list(gstage.mappings)
        for index in range(GUEST_PAGES):
            gpa = GUEST_DATA_GPA + (guest_order[index] << 12)
            gstage.map(gpa, host_base + (host_order[index] << 12), SIZE_4K, r=1, w=1, u=1)
        self.logger.info(f"guest of {GUEST_PAGES} pages mapped by {len(vs._tables)} VS and {len(gstage._tables)} "
                         f"G-stage tables")
        return vs, gstage, table_mappings

    def read_classes(self, vs, gstage, table_mappings):
        """Name every table word a walk of this guest can read, by stage, level and purpose."""
        host_of_guest = {mapping.va >> 12: mapping.pa >> 12 for mapping in table_mappings}
        names = {}
        for (level, _), gppn in vs._tables.items():
            names[host_of_guest[gppn]] = f"VS level {level}"
        table_gpas = [gppn << 12 for gppn in host_of_guest]
        data_gpas = [GUEST_DATA_GPA + (index << 12) for index in range(0, GUEST_PAGES, 512)]
        purpose = {}
        for label, gpas in (("VS table page", table_gpas), ("final address", data_gpas)):
            for gpa in gpas:
                for level in range(gstage.levels - 1, 0, -1):
                    purpose.setdefault(gstage.pte_address(gpa, level), set()).add(label)
        g_pages = {ppn: level for (level, _), ppn in gstage._tables.items()}
        leaf_of_table = {gstage.pte_address(gpa, 0) for gpa in table_gpas}

        def classify(pa):
            ppn = pa >> 12
            if ppn in names:
                return names[ppn]
            if ppn in g_pages:
                level = g_pages[ppn]
                if level == 0:
                    return "G level 0, " + ("VS table page" if pa in leaf_of_table else "final address")
                return f"G level {level}, " + " and ".join(sorted(purpose.get(pa, {"other"})))
            return "other"
        return classify

    async def scenario(self):
        vs, gstage, table_mappings = self.build_guest()
        classify = self.read_classes(vs, gstage, table_mappings)
        await self.set_context(0, hgatp=gstage.atp(GUEST_VMID), vsatp=vs.atp(GUEST_ASID))
        self.quiet_cores()
        ports = [0, 1]

        # Warm the walk caches with one pass over the footprint, a page in every 128 KiB
        warm = [CoreRequest(va=GUEST_VA + (index << 12), priv=PRIV_U, acc=ACC_READ, virt=1)
                for index in range(0, GUEST_PAGES, WARM_STRIDE)]
        start = self.memory_reads()
        await self.run_list(ports, warm)
        self.logger.info(f"warming pass: {len(warm)} misses took {self.memory_reads() - start} reads "
                         f"by edge {self.edge}")

        # Miss on random pages that neither the pass nor an earlier request touched
        candidates = [index for index in range(GUEST_PAGES) if index % WARM_STRIDE]
        pages = self.rng.sample(candidates, MEASURED_MISSES)
        measured = [CoreRequest(va=GUEST_VA + (index << 12) + self.rng.randrange(0, 4096, 8), priv=PRIV_U,
                                acc=ACC_READ, virt=1) for index in pages]
        counters_before = await self.slice_counters()
        log_start = [len(slice_agent.memory.read_log) for slice_agent in self.env.slices]
        start = self.memory_reads()
        first_edge = self.edge
        for offset in range(0, len(measured), 250):
            await self.run_list(ports, measured[offset:offset + 250])
            self.logger.info(f"{offset + len(measured[offset:offset + 250])} of {len(measured)} measured misses "
                             f"answered, {self.memory_reads() - start} reads so far")
        reads = self.memory_reads() - start
        cycles = self.edge - first_edge
        counters_after = await self.slice_counters()

        # Break the reads down by what each one fetched
        classes = Counter()
        for slice_agent, first in zip(self.env.slices, log_start):
            for _, pa in slice_agent.memory.read_log[first:]:
                classes[classify(pa)] += 1
        for name in sorted(classes):
            self.logger.info(f"  {name}: {classes[name]} reads, {classes[name] / len(measured):.3f} per miss")

        # Check the counters against the memory models and the requests
        hits = sum(self.counter_delta(b[0], a[0]) for b, a in zip(counters_before, counters_after))
        misses = sum(self.counter_delta(b[1], a[1]) for b, a in zip(counters_before, counters_after))
        walk_reads = sum(self.counter_delta(b[2], a[2]) for b, a in zip(counters_before, counters_after))
        self.logger.info(f"{len(measured)} misses in {cycles} cycles: L2_HITS +{hits}, L2_MISSES +{misses}, "
                         f"WALK_READS +{walk_reads}, memory models saw {reads} reads")
        self.expect(walk_reads == reads, f"WALK_READS rose by {walk_reads}, the memory models saw {reads} reads")
        self.expect(hits == 0 and misses == len(measured),
                    f"L2_HITS +{hits} and L2_MISSES +{misses} for {len(measured)} misses to pages never touched")

        average = reads / len(measured)
        verdict = "PASS" if average <= WARM_READS_TARGET else "FAIL"
        line = (f"TARGET warm_cache_reads: measured {average:.2f} reads per miss, target "
                f"{WARM_READS_TARGET}: {verdict} ({reads} reads for {len(measured)} misses)")
        self.logger.info(line)
        record_target(line)
        self.expect(average <= WARM_READS_TARGET,
                    f"target warm_cache_reads missed: {average:.2f} reads per miss, target {WARM_READS_TARGET}")


@pyuvm.test()
class NapotLookupRate(PerfTest):
    """L2 lookups per cycle under steady L1 misses to NAPOT pages and to 4 KiB pages, and NAPOT installs."""

    def build_pages(self):
        table = self.single_table(MODE_SV39)
        kinds = {}
        for name, base, size in (("64 KiB NAPOT", NAPOT_VA, SIZE_64K), ("4 KiB", SMALL_VA, SIZE_4K)):
            mappings = [table.map(base + (index << 16), self.data_page(1 << 16), size, r=1, u=1)
                        for index in range(RATE_PAGES)]
            kinds[name] = mappings
        return table, kinds

    async def steady_traffic(self, name, mappings, ports):
        """Run random reads on the ports, then count lookups and leaf walks over a window."""
        leaf_owner = {address: index for index, mapping in enumerate(mappings) for address in mapping.pte_addresses}
        addresses = [mapping.va + offset for mapping in mappings
                     for offset in ((0, 0x8000, 0xF000) if mapping.size == SIZE_64K else (0,))]
        traffic = [self.random_traffic(port, 10 ** 6, addresses, privs=(PRIV_U,), accs=(ACC_READ,), max_gap=0)
                   for port in ports]

        # Let every page be walked and installed first
        await self.edges(RATE_WARM_CYCLES)
        before = await self.slice_counters()
        log_start = [len(slice_agent.memory.read_log) for slice_agent in self.env.slices]
        answered = sum(core.driver.answered for core in self.env.cores)
        await self.edges(RATE_WINDOW_CYCLES)
        after = await self.slice_counters()
        answered = sum(core.driver.answered for core in self.env.cores) - answered
        walked = Counter()
        for slice_agent, first in zip(self.env.slices, log_start):
            for _, pa in slice_agent.memory.read_log[first:]:
                if pa in leaf_owner:
                    walked[leaf_owner[pa]] += 1
        await self.stop_traffic(traffic)
        await self.drain()

        rates = []
        for index, (start, end) in enumerate(zip(before, after)):
            lookups = self.counter_delta(start[0], end[0]) + self.counter_delta(start[1], end[1])
            rates.append(lookups / (end[3] - start[3]))
            self.logger.info(f"{name}: slice {index} L2_HITS +{self.counter_delta(start[0], end[0])}, "
                             f"L2_MISSES +{self.counter_delta(start[1], end[1])} in {end[3] - start[3]} cycles")
        self.logger.info(f"{name}: {sum(rates) / len(rates):.3f} lookups per cycle per slice "
                         f"(slices {', '.join(f'{rate:.3f}' for rate in rates)}), {answered} responses, "
                         f"{sum(walked.values())} leaf reads of {len(walked)} pages in the window")
        return sum(rates) / len(rates), walked

    async def scenario(self):
        table, kinds = self.build_pages()
        harts = self.cfg.num_harts
        for hart in range(harts):
            await self.set_context(hart, satp=table.atp(3))
        await self.set_space([0] * harts)
        self.quiet_cores()
        ports = list(range(self.cfg.num_l1))

        results = {}
        for name, mappings in kinds.items():
            results[name] = await self.steady_traffic(name, mappings, ports)
        napot_rate, napot_walked = results["64 KiB NAPOT"]
        small_rate, small_walked = results["4 KiB"]
        line = (f"MEASURED l2_lookup_rate: {napot_rate:.3f} per cycle per slice on NAPOT pages, "
                f"{small_rate:.3f} on 4 KiB pages, {len(napot_walked)} NAPOT pages walked again")
        self.logger.info(line)
        record_target(line)

        # Fail on any NAPOT page walked again after the warm-up, whose install never landed
        self.expect(not napot_walked, f"{len(napot_walked)} NAPOT pages were walked again after "
                                      f"{RATE_WARM_CYCLES} cycles of traffic ({sum(napot_walked.values())} leaf "
                                      f"reads), so their L2 installs did not happen")
        if small_walked:
            self.logger.info(f"{len(small_walked)} 4 KiB pages were walked again in the window")
        await self.set_space(list(range(harts)))


def test_top_perf_warm():
    run_top(__file__, size="full", testcase="WarmCacheReads", run_name="test_top_perf_warm")


def test_top_perf_napot():
    run_top(__file__, size="full", testcase="NapotLookupRate", run_name="test_top_perf_napot")
