"""L1 TLB under long core holds"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
for folder in (DV, HERE):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from bsw_runner import stimulus_seed  # noqa: E402
from l1_model import M, READ, S, U, Fence, Leaf, Request  # noqa: E402
from test_l1 import HART_INDEX, V0_SPACES, Bench, both_sizes, plain_pages, sources, value_of  # noqa: E402

# Core holds of these cases, far above the 16 cycles that the fence targets assume
SHORT_HOLD = 300
LONG_HOLD = 2000


class HoldBench(Bench):
    """The L1 bench with a core that can hold a presented response for as long as a case asks"""

    def __init__(self, dut, seed, entries):
        self.hold_start = 0
        self.hold_end = 0
        self.holding = False
        self.stall_count = 0
        super().__init__(dut, seed, entries)
        self.wait_run = 0
        self.longest_hold = 0
        self.hold_stats = {"accepted": 0, "misses": 0, "fills": 0, "fences": 0}
        self.watches = []
        self.watched = 0

    # The bench releases a response after 16 stalled cycles. A hold reports no stall to that rule,
    # so the release waits for the end of the hold.
    @property
    def rsp_stall(self):
        return 0 if self.holding else self.stall_count

    @rsp_stall.setter
    def rsp_stall(self, count):
        self.stall_count = count

    def hold(self, cycles):
        """Hold rsp_ready low for the given cycles, from the next cycle on."""
        self.hold_start = self.cycle + 1
        self.hold_end = self.hold_start + cycles

    async def step(self):
        self.holding = self.hold_start <= self.cycle + 1 < self.hold_end
        rate = self.rsp_ready_rate
        if self.holding:
            self.rsp_ready_rate = 0
        before = dict(self.stats)
        fences = len(self.fences)
        await super().step()
        self.rsp_ready_rate = rate

        # Count the work done while the core holds its response
        if self.holding:
            for name, stat in (("accepted", "requests"), ("misses", "misses"), ("fills", "fills"),
                               ("fences", "fences")):
                self.hold_stats[name] += self.stats[stat] - before[stat]

        # Measure the longest wait of one presented response
        taken = self.stats["responses"] > before["responses"]
        presented = value_of(self.dut.rsp_valid)
        if presented and not taken:
            self.wait_run += 1
            self.longest_hold = max(self.longest_hold, self.wait_run)
        else:
            self.wait_run = 0

        # Watch every fence that arrives while a response is held
        if len(self.fences) > fences and presented and not taken and not self.fences[-1].nop:
            self.watches.append({"fence": self.fences[-1], "id": value_of(self.dut.rsp_id), "taken": None})
        self.judge_watches(taken)

    def judge_watches(self, taken):
        """No L1 acknowledges a fence while a response presented before its arrival is still presented."""
        rid = value_of(self.dut.rsp_id)
        for watch in list(self.watches):
            if taken and watch["taken"] is None and watch["id"] == rid:
                watch["taken"] = self.cycle
            acked = watch["fence"].acked
            if acked is None:
                continue
            self.watches.remove(watch)
            self.watched += 1
            if watch["taken"] is None or acked <= watch["taken"]:
                self.error(f"fence {watch['fence'].seq} acknowledged in cycle {acked} while response ID "
                           f"{watch['id']}, presented before the fence arrived, was taken in cycle "
                           f"{watch['taken']}")

    def report(self, name):
        self.log.info("%s: longest wait of a presented response %d cycles, work during holds %s, %d fences "
                      "judged behind a held response", name, self.longest_hold, self.hold_stats, self.watched)


async def start_held(dut, seed):
    """Reset one L1 of the testbench and return its bench."""
    entries = 8 if dut._name == "u_small" else 48
    seed = stimulus_seed(seed) + entries + int(os.environ.get("L1_SEED_OFFSET", "0"))
    bench = HoldBench(dut, seed, entries)
    dut._log.info("L1 with %d entries, seed %d", entries, seed)
    await bench.idle_inputs()
    await bench.reset()
    await bench.setup_context()
    return bench


async def issue(bench, req, limit):
    """Present one request until it is accepted or limit cycles pass; tell whether it was accepted."""
    bench.held_request = req
    for _ in range(limit):
        await bench.step()
        if bench.held_request is None:
            return True
    return False


async def run_until(bench, cycle):
    while bench.cycle < cycle:
        await bench.step()


async def held_response_and_fence(dut):
    """A hit, a Bare request and four misses under a 2,000-cycle hold, with a remap fenced behind the hit."""
    bench = await start_held(dut, 301)
    bench.req_rate = bench.fence_rate = bench.ctx_rate = bench.remap_rate = 0
    bench.retry_rate = 0
    bench.nocache_rate = 0
    bench.rsp_ready_rate = 1.0
    bench.miss_ready_rate = 1.0
    bench.fill_delay = (100, 600)
    pages = plain_pages(bench)
    if len(pages) < 5:
        raise AssertionError("fewer than five plain 4 KiB pages in the table")

    def request(rid, page):
        _, _, base, leaf = page
        return Request(rid, (base << 12) | 0x48, U if leaf.u else S, READ, 0, 1, 1)

    # Warm the first page
    warm = pages[0]
    if not await issue(bench, request(1, warm), 20):
        raise AssertionError("warming request not accepted")
    await run_until(bench, bench.cycle + 700)
    if bench.outstanding:
        raise AssertionError("warming request not answered in 700 cycles")

    # Four misses, the hit and a Bare request, while the core holds the response port
    bench.hold(LONG_HOLD)
    order = [request(2 + index, page) for index, page in enumerate(pages[1:5])]
    order += [request(6, warm), Request(7, 0x0000_3456_7890, M, READ, 0)]
    accepted = []
    for req in order:
        if await issue(bench, req, 20):
            accepted.append(req.rid)
    bench.log.info("IDs %s accepted in the first %d cycles of the hold", accepted,
                   bench.cycle - bench.hold_start + 1)
    if 6 not in accepted:
        bench.error("the hit was not accepted while four misses were outstanding")

    # Move the warm page and fence it while the hit waits at the port
    _, table, base, leaf = warm
    table.update((base, "4K"), Leaf(**{**leaf.__dict__, "ppn": leaf.ppn ^ 0x2A000}), bench.cycle)
    bench.fence_pending.append(Fence(seq=bench.next_seq, hart=HART_INDEX, use_addr=1, vpn=base, use_asid=1,
                                     asid=V0_SPACES["AS1"][1]))
    bench.next_seq += 1
    await run_until(bench, bench.hold_end)
    bench.log.info("hold of %d cycles ended, %d fills arrived and %d fences were sent while it lasted",
                   LONG_HOLD, bench.hold_stats["fills"], bench.hold_stats["fences"])
    if bench.hold_stats["fills"] == 0:
        bench.error("no fill arrived during the hold")
    if not bench.watches and not bench.watched:
        bench.error("the fence did not arrive while a response was held")

    # Release, then read the moved page after the fence's done
    await bench.drain()
    if not await issue(bench, request(8, warm), 20):
        bench.error("request after the fence not accepted")
    await bench.drain()
    if bench.longest_hold < LONG_HOLD * 9 // 10:
        bench.error(f"no response waited through the hold (longest wait {bench.longest_hold} cycles)")
    if bench.watched == 0:
        bench.error("no fence was judged against a held response")
    bench.report("held_response_and_fence")
    bench.finish("held_response_and_fence")


async def held_responses_random(dut):
    """Random traffic, remaps and fences while the core holds responses for 300 to 2,000 cycles."""
    bench = await start_held(dut, 302)
    bench.fence_rate = 0.02
    bench.ctx_rate = 0.004
    bench.remap_rate = 0.01
    bench.fill_delay = (2, 200)
    rng = bench.rng
    holds = [rng.randint(SHORT_HOLD, 700), rng.randint(700, 1400), LONG_HOLD, rng.randint(1400, LONG_HOLD),
             rng.randint(SHORT_HOLD, 700)]
    for index, cycles in enumerate(holds):
        await run_until(bench, bench.cycle + rng.randint(300, 600))

        # Let the model slice answer late in the second half
        if index == 3:
            bench.fill_delay = (100, 1200)
        bench.hold(cycles)
        await run_until(bench, bench.hold_end)
        bench.log.info("hold %d of %d cycles ended at cycle %d: %s", index + 1, cycles, bench.cycle,
                       bench.summary())
    await run_until(bench, bench.cycle + 400)
    await bench.drain(limit=8000)
    if bench.longest_hold < LONG_HOLD * 9 // 10:
        bench.error(f"no response waited through the longest hold (longest wait {bench.longest_hold} cycles)")
    if not bench.hold_stats["fills"] or not bench.hold_stats["fences"]:
        bench.error(f"no fill or no fence arrived during the holds: {bench.hold_stats}")
    bench.report("held_responses_random")
    bench.finish("held_responses_random")


def both_l1s(scenario):
    """Make a cocotb test of this module that runs a scenario on both L1s at once."""
    test = both_sizes(scenario)
    test.module = __name__
    return test


held_response_and_fence_test = both_l1s(held_response_and_fence)
held_responses_random_test = both_l1s(held_responses_random)


def test_l1_limits():
    """Run the long-hold cases on both L1s of the L1 testbench build."""
    from bsw_runner import build_root, run
    path = os.pathsep.join([str(HERE), str(DV), os.environ.get("PYTHONPATH", "")])
    run("l1_unit", "bsw_l1_tb", sources(), "test_l1_limits", seed=8,
        test_dir=str(build_root() / "l1_limits"), extra_env={"PYTHONPATH": path}, build_args=["-CFLAGS", "-O0"])
