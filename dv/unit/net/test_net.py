"""Miss and fill network testbench: bsw_net against the network model"""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
for folder in (HERE, DV):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import net_model as nm  # noqa: E402
from bsw_defines import NARROW, narrow_build  # noqa: E402
from bsw_runner import stimulus_seed  # noqa: E402

SIZES = {"full": (16, 4), "small": (4, 2)}
SLOTS = 1 << nm.SLOT_W
OPEN_AGE = nm.AGE_LIMIT + 7
FRESH_LAG = 8
CYCLE_LIMIT = 20000


def value_of(handle):
    raw = handle.value
    try:
        return raw.to_unsigned()
    except AttributeError:
        return int(raw)


def split(word, count, width):
    mask = (1 << width) - 1
    return [(word >> (index * width)) & mask for index in range(count)]


def pack(values, width):
    word = 0
    for index, item in enumerate(values):
        word |= item << (index * width)
    return word


class L1Port:
    """One L1 as the network sees it: four miss slots and one presented miss."""

    def __init__(self, index):
        self.index = index
        self.free = list(range(SLOTS))
        self.presented = None
        self.queue = []
        self.open = {}
        self.rate = 0.0
        self.homes = None


class SlicePort:
    """One slice as the network sees it: a miss input and fills that wait their turn."""

    def __init__(self, index):
        self.index = index
        self.ready_chance = 1.0
        self.ready = 0
        self.held = []
        self.presented = None
        self.latency = (1, 12)
        self.sync = 0
        self.forced = None
        self.hold = False
        self.prefer = None
        self.count_mode = None


class NetBench:
    """Stand-ins for every L1, every slice and the fence broadcast around bsw_net."""

    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        size = os.environ.get("BSW_NET_SIZE", "full")
        self.num_l1, self.num_slices = SIZES[size]
        self.seed = stimulus_seed(seed)
        self.rng = random.Random(self.seed)
        self.log = dut._log
        self.log.info(f"{name}: {self.num_l1} L1s, {self.num_slices} slices, stimulus seed {self.seed}")
        self.model = nm.NetModel(self.num_l1, self.num_slices, self.log)
        self.cycle = 0
        self.start_cycle = 0
        self.limit = CYCLE_LIMIT
        self.errors = []
        self.fence_rate = 0.0
        self.glitch = False
        self.in_reset = True
        self.fence_cap = None
        self.samples = deque(maxlen=1024)
        self.clear()

    def clear(self):
        self.l1s = [L1Port(index) for index in range(self.num_l1)]
        self.slices = [SlicePort(index) for index in range(self.num_slices)]
        self.last = 0
        self.total = 0
        self.aged_history = [0, 0]
        self.fence_now = 0

    def error(self, text):
        text = f"cycle {self.cycle}: {text}"
        self.errors.append(text)
        self.log.error(text)

    # Stimulus

    def make_miss(self, l1, slot, home=None, vpn=None, lag=None):
        rng = self.rng
        msg = rng.getrandbits(nm.MISS_W)
        if vpn is None:
            vpn = rng.getrandbits(nm.VPN_W)
            if home is None and l1.homes is not None:
                home = rng.choice(l1.homes)
            if home is not None:
                vpn = nm.vpn_for_home(vpn, home, self.num_slices)
        if lag is None:
            lag = 0 if rng.random() < 0.7 else rng.randint(0, FRESH_LAG)
        stamp = (self.last - min(lag, OPEN_AGE, self.total)) % nm.SEQ_MOD
        msg = nm.put(msg, 0, nm.ID_W, (l1.index << nm.SLOT_W) | slot)
        msg = nm.put(msg, nm.MISS_VPN_LSB, nm.VPN_W, vpn)
        msg = nm.put(msg, nm.MISS_SEQ_LSB, nm.SEQ_W, stamp)
        msg = nm.put(msg, nm.MISS_HOME_LSB, nm.HOME_W, nm.home_slice(vpn, self.num_slices))
        return msg

    def queue_miss(self, l1_index, **fields):
        """Queue a miss on an L1, which presents it once a slot is free."""
        self.l1s[l1_index].queue.append(fields)

    def make_fill(self, miss, mode=None):
        rng = self.rng
        stamp = nm.miss_stamp(miss)
        msg = rng.getrandbits(nm.FILL_W)
        msg = nm.put(msg, 0, nm.ID_W, nm.miss_id(miss))
        msg = nm.put(msg, nm.FILL_KIND_LSB, 2, rng.randrange(3))
        pick = rng.random()
        if mode == "stamp":
            count = stamp
        elif mode == "fresh":
            count = self.last
        elif mode == "ahead":
            count = (self.last + 4) % nm.SEQ_MOD
        elif pick < 0.4:
            count = self.last
        elif pick < 0.6:
            count = stamp
        elif pick < 0.75:
            count = (stamp - rng.randint(0, 5)) % nm.SEQ_MOD
        elif pick < 0.85:
            count = (self.last + rng.randint(1, 4)) % nm.SEQ_MOD
        else:
            count = (stamp + rng.randint(0, nm.behind(self.last, stamp))) % nm.SEQ_MOD
        return nm.put(msg, nm.FILL_SEQ_LSB, nm.SEQ_W, count)

    def step_l1s(self):
        rng = self.rng
        for l1 in self.l1s:
            if l1.presented is not None or not l1.free:
                continue
            if l1.queue:
                fields = l1.queue.pop(0)
                slot = fields.pop("slot", None)
                slot = slot if slot in l1.free else l1.free[0]
            elif l1.rate and rng.random() < l1.rate:
                fields = {}
                slot = rng.choice(l1.free)
            else:
                continue
            l1.free.remove(slot)
            l1.presented = self.make_miss(l1, slot, **fields)

    def step_slices(self):
        rng = self.rng
        for port in self.slices:
            if port.forced is not None:
                port.ready = port.forced
            else:
                port.ready = int(rng.random() < port.ready_chance)
            if port.presented is not None or port.hold:
                continue
            due = [item for item in port.held if item[0] <= self.cycle]
            if not due:
                continue
            if port.sync and self.cycle % port.sync:
                continue

            # Send the fills of the preferred L1s first, oldest first
            if port.prefer is not None:
                rank = {l1: order for order, l1 in enumerate(port.prefer)}
                item = min(due, key=lambda entry: rank.get(nm.miss_id(entry[1]) >> nm.SLOT_W, len(rank)))
            else:
                item = rng.choice(due)
            port.held.remove(item)
            port.presented = self.make_fill(item[1], port.count_mode)

    def fence_allowed(self):
        if any(self.aged_history) or self.fence_now:
            return False
        new = (self.last + 1) % nm.SEQ_MOD
        if self.fence_cap is not None and not self.fence_cap(new):
            return False
        for stamp in self.tracked_stamps():
            if nm.behind(new, stamp) > OPEN_AGE:
                return False
        return True

    def tracked_stamps(self):
        for l1 in self.l1s:
            if l1.presented is not None:
                yield nm.miss_stamp(l1.presented)
            for msg in l1.open.values():
                yield nm.miss_stamp(msg)

    def step_fence(self, force=False):
        self.fence_valid = 0
        if self.in_reset:
            return
        if (force or (self.fence_rate and self.rng.random() < self.fence_rate)) and self.fence_allowed():
            self.last = (self.last + 1) % nm.SEQ_MOD
            self.total += 1
            self.fence_valid = 1

    # Drive and sample

    def drive(self):
        dut = self.dut
        dut.rst_n.value = 0 if self.in_reset else 1
        dut.l1_miss_valid.value = pack([int(l1.presented is not None) for l1 in self.l1s], 1)
        dut.l1_miss_msg.value = pack([l1.presented or 0 for l1 in self.l1s], nm.MISS_W)
        dut.sl_miss_ready.value = pack([port.ready for port in self.slices], 1)
        dut.sl_fill_valid.value = pack([int(port.presented is not None) for port in self.slices], 1)
        dut.sl_fill_msg.value = pack([port.presented or 0 for port in self.slices], nm.FILL_W)
        dut.fence_valid.value = self.fence_valid
        dut.fence_msg.value = nm.put(0, nm.FMSG_SEQ_LSB, nm.SEQ_W, self.last) if self.fence_valid else 0
        dut.fence_next_seq.value = (self.last + 1) % nm.SEQ_MOD

    def drive_garbage(self):
        dut = self.dut
        rng = self.rng
        dut.l1_miss_valid.value = rng.getrandbits(self.num_l1)
        dut.l1_miss_msg.value = rng.getrandbits(self.num_l1 * nm.MISS_W)
        dut.sl_miss_ready.value = rng.getrandbits(self.num_slices)
        dut.sl_fill_valid.value = rng.getrandbits(self.num_slices)
        dut.sl_fill_msg.value = rng.getrandbits(self.num_slices * nm.FILL_W)
        dut.fence_next_seq.value = rng.getrandbits(nm.SEQ_W)

    def outputs(self):
        dut = self.dut
        return tuple(value_of(handle) for handle in (dut.l1_miss_ready, dut.sl_miss_valid, dut.sl_miss_msg,
                                                     dut.sl_fill_ready, dut.l1_fill_valid, dut.l1_fill_msg,
                                                     dut.miss_aged))

    def sample(self):
        dut = self.dut
        return dict(
            cycle=self.cycle,
            in_reset=self.in_reset,
            l1_miss_valid=value_of(dut.l1_miss_valid),
            l1_miss_ready=value_of(dut.l1_miss_ready),
            l1_miss_msg=split(value_of(dut.l1_miss_msg), self.num_l1, nm.MISS_W),
            sl_miss_valid=value_of(dut.sl_miss_valid),
            sl_miss_ready=value_of(dut.sl_miss_ready),
            sl_miss_msg=split(value_of(dut.sl_miss_msg), self.num_slices, nm.MISS_W),
            sl_fill_valid=value_of(dut.sl_fill_valid),
            sl_fill_ready=value_of(dut.sl_fill_ready),
            sl_fill_msg=split(value_of(dut.sl_fill_msg), self.num_slices, nm.FILL_W),
            l1_fill_valid=value_of(dut.l1_fill_valid),
            l1_fill_msg=split(value_of(dut.l1_fill_msg), self.num_l1, nm.FILL_W),
            fence_next_seq=value_of(dut.fence_next_seq),
            miss_aged=value_of(dut.miss_aged),
        )

    def observe(self, now):
        if now["in_reset"]:
            return
        for l1 in self.l1s:
            if now["l1_miss_valid"] >> l1.index & 1 and now["l1_miss_ready"] >> l1.index & 1:
                msg = l1.presented
                l1.open[nm.miss_id(msg) & (SLOTS - 1)] = msg
                l1.presented = None
            if now["l1_fill_valid"] >> l1.index & 1:
                slot = nm.fill_id(now["l1_fill_msg"][l1.index]) & (SLOTS - 1)
                if l1.open.pop(slot, None) is not None:
                    l1.free.append(slot)
        for port in self.slices:
            if now["sl_miss_valid"] >> port.index & 1 and now["sl_miss_ready"] >> port.index & 1:
                low, high = port.latency
                port.held.append((self.cycle + self.rng.randint(low, high), now["sl_miss_msg"][port.index]))
            if now["sl_fill_valid"] >> port.index & 1 and now["sl_fill_ready"] >> port.index & 1:
                port.presented = None
        self.aged_history = [self.aged_history[1], now["miss_aged"]]

    async def cycle_once(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle - self.start_cycle > self.limit:
            raise AssertionError(f"{self.name}: watchdog after {self.limit} cycles")
        self.fence_now = value_of(self.dut.miss_aged) if not self.in_reset else 0
        if not self.in_reset:
            self.step_l1s()
            self.step_slices()
        self.step_fence()
        if self.glitch and not self.in_reset:
            before = self.outputs()
            self.drive_garbage()
            await Timer(200, unit="ps")
            if self.outputs() != before:
                self.error("an output changed within a cycle when the inputs changed")
        self.drive()
        await ReadOnly()
        now = self.sample()
        if self.glitch and not self.in_reset and self.outputs() != before:
            self.error("an output changed within a cycle when the inputs changed")
        self.model.step(now)
        self.observe(now)
        self.samples.append(now)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle_once()

    # Phases

    async def start(self, reset_cycles=4):
        dut = self.dut
        for port in self.slices:
            port.ready = 0
        self.fence_valid = 0
        self.drive()

        # Drop reset before the first clock edge, so the flops leave their random state asynchronously
        dut.rst_n.value = 1
        await Timer(500, unit="ps")
        dut.rst_n.value = 0
        await Timer(500, unit="ps")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await self.run(reset_cycles)
        self.in_reset = False
        self.start_cycle = self.cycle

    async def reset(self, cycles=3):
        """Assert reset between clock edges and check that the outputs fall at once."""
        await Timer(300, unit="ps")
        self.dut.rst_n.value = 0
        await Timer(200, unit="ps")
        held = self.outputs()
        if held[0] or held[1] or held[3] or held[4] or held[6]:
            self.error(f"outputs not low as soon as reset is asserted: readies {held[0]:#x} {held[3]:#x}, "
                       f"valids {held[1]:#x} {held[4]:#x}, aged {held[6]}")
        self.in_reset = True
        self.clear()
        await self.run(cycles)
        self.in_reset = False

    async def drain(self, limit=2000):
        for l1 in self.l1s:
            l1.rate = 0.0
        for port in self.slices:
            port.forced = None
            port.ready_chance = 1.0
            port.sync = 0
            port.hold = False
        for _ in range(limit):
            busy = any(l1.presented is not None or l1.open or l1.queue for l1 in self.l1s)
            busy = busy or any(port.held or port.presented is not None for port in self.slices)
            if not busy and self.model.idle():
                break
            await self.cycle_once()
        for l1 in self.l1s:
            if l1.open or l1.presented is not None:
                self.error(f"L1 {l1.index} still waits for IDs {sorted(l1.open)} after the drain")
        await self.run(4)

    def finish(self, need=()):
        counts = self.model.counts
        for key in need:
            if not counts[key]:
                self.error(f"no {key} event was seen")
        self.log.info(f"{self.name}: {self.cycle - self.start_cycle} cycles, "
                      + ", ".join(f"{key} {value}" for key, value in counts.items()))
        errors = self.errors + self.model.errors
        assert not errors, f"{self.name}: {len(errors)} errors, first: {errors[0]}"


# Helpers for directed cases

def fill_trips(bench, since):
    """Return (slice, handover cycle, arrival cycle or None, message) of every fill handed over since a cycle."""
    trips = []
    open_fills = {}
    for now in bench.samples:
        if now["cycle"] < since or now["in_reset"]:
            continue
        for l1 in range(bench.num_l1):
            if now["l1_fill_valid"] >> l1 & 1:
                index = open_fills.pop(now["l1_fill_msg"][l1], None)
                if index is not None:
                    trips[index][2] = now["cycle"]
        for s in range(bench.num_slices):
            if now["sl_fill_valid"] >> s & 1 and now["sl_fill_ready"] >> s & 1:
                open_fills[now["sl_fill_msg"][s]] = len(trips)
                trips.append([s, now["cycle"], None, now["sl_fill_msg"][s]])
    return trips


def check_trips(bench, trips, label):
    """Check per-slice arrival order and the fill bound on a list of trips, apart from the model."""
    bound = nm.fill_worst_delay(bench.num_slices)
    for s in range(bench.num_slices):
        mine = [trip for trip in trips if trip[0] == s]
        arrived = sorted((trip for trip in mine if trip[2] is not None), key=lambda trip: trip[2])
        if [trip[3] for trip in arrived] != [trip[3] for trip in mine if trip[2] is not None]:
            bench.error(f"{label}: fills of slice {s} reached their L1s out of handover order")
        for trip in mine:
            if trip[2] is None or not nm.FILL_MIN_DELAY <= trip[2] - trip[1] <= bound:
                bench.error(f"{label}: fill ID {nm.fill_id(trip[3]):#x} of slice {s} handed over in cycle "
                            f"{trip[1]} arrived in cycle {trip[2]}, expected {nm.FILL_MIN_DELAY} to {bound} "
                            f"cycles later")
    return max((trip[2] - trip[1] for trip in trips if trip[2] is not None), default=0)


async def gather_fills(bench, total, limit=400):
    """Run until the held slices hold the given number of answers."""
    for _ in range(limit):
        if sum(len(port.held) for port in bench.slices) >= total:
            return
        await bench.cycle_once()
    bench.error(f"the slices hold {sum(len(port.held) for port in bench.slices)} of {total} answers")


def delivered_misses(bench, since):
    """Return (cycle, slice, message) of every miss taken by a slice since a cycle."""
    taken = []
    for now in bench.samples:
        if now["cycle"] < since or now["in_reset"]:
            continue
        for s in range(bench.num_slices):
            if now["sl_miss_valid"] >> s & 1 and now["sl_miss_ready"] >> s & 1:
                taken.append((now["cycle"], s, now["sl_miss_msg"][s]))
    return taken


@cocotb.test()
async def test_reset_first_cycle(dut):
    """Readies low in reset and in the first cycle after it, and a miss of that cycle taken in the second."""
    bench = NetBench(dut, 1, "reset and first cycle")
    home = bench.num_slices - 1
    for round_index in range(2):
        if round_index == 0:
            await bench.start()
        else:
            await bench.reset()
        bench.queue_miss(0, home=home, lag=0)
        await bench.run(1)
        first = bench.cycle
        now = bench.samples[-1]
        if now["l1_miss_ready"] or now["sl_fill_ready"]:
            bench.error("a ready is high in the first cycle after reset")
        await bench.run(1)
        now = bench.samples[-1]
        if now["l1_miss_ready"] != (1 << bench.num_l1) - 1 or now["sl_fill_ready"] != (1 << bench.num_slices) - 1:
            bench.error(f"readies not all high in the second cycle after reset: {now['l1_miss_ready']:#x} "
                        f"{now['sl_fill_ready']:#x}")
        await bench.run(2)
        taken = delivered_misses(bench, first)
        expect = first + 1 + nm.MISS_MIN_DELAY
        if not taken or taken[0][0] != expect or taken[0][1] != home:
            bench.error(f"the miss of the first cycle after reset reached slices as {taken}, expected slice {home} "
                        f"in cycle {expect}")
        bench.log.info(f"reset {round_index}: miss of the first cycle taken in cycle {taken[0][0] if taken else None}")

        # Load the network before the next reset
        for l1 in bench.l1s:
            l1.rate = 0.5
        for port in bench.slices:
            port.ready_chance = 0.5
        await bench.run(100)
        for l1 in bench.l1s:
            l1.rate = 0.0
    await bench.drain()
    bench.finish()


async def watch_homes(bench, cases):
    """Send each case from L1 0 alone and check the slice that takes it."""
    wrong = 0
    for vpn, expect in cases:
        bench.queue_miss(0, vpn=vpn)
        since = bench.cycle + 1
        for _ in range(8):
            await bench.cycle_once()
        taken = [entry for entry in delivered_misses(bench, since) if nm.miss_vpn(entry[2]) == vpn]
        if len(taken) != 1 or taken[0][1] != expect:
            wrong += 1
            bench.error(f"VPN {vpn:#x} reached slices {[entry[1] for entry in taken]}, expected slice {expect}")
    return wrong


@cocotb.test()
async def test_home_fold(dut):
    """Every VPN bit alone and random VPNs reach the slice that an independent fold names."""
    bench = NetBench(dut, 2, "home fold")
    await bench.start()
    width = nm.log2(bench.num_slices)
    cases = []
    for bit in range(nm.VPN_W):
        expect = 0 if bit < nm.FOLD_LSB or width == 0 else 1 << ((bit - nm.FOLD_LSB) % width)
        cases.append((1 << bit, expect))
    for _ in range(30):
        vpn = bench.rng.getrandbits(nm.VPN_W)
        expect = 0
        for bit in range(nm.FOLD_LSB, nm.FOLD_MSB + 1):
            if vpn >> bit & 1 and width:
                expect ^= 1 << ((bit - nm.FOLD_LSB) % width)
        cases.append((vpn, expect))
    wrong = await watch_homes(bench, cases)
    bench.log.info(f"{len(cases)} VPNs sent, {wrong} at the wrong slice")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_miss_latency(dut):
    """Misses of one L1 to an idle, ready slice reach it one cycle after the handover, one per cycle."""
    bench = NetBench(dut, 4, "miss latency")
    await bench.start()
    for port in bench.slices:
        port.latency = (1, 1)
    late = 0
    for l1_index in range(bench.num_l1):
        home = l1_index % bench.num_slices
        since = bench.cycle + 1
        for _ in range(12):
            bench.queue_miss(l1_index, home=home)
        await bench.run(30)
        handed = [now["cycle"] for now in bench.samples if now["cycle"] >= since
                  and now["l1_miss_valid"] >> l1_index & 1 and now["l1_miss_ready"] >> l1_index & 1]
        taken = [entry[0] for entry in delivered_misses(bench, since)]
        if len(handed) != 12 or [cycle + nm.MISS_MIN_DELAY for cycle in handed] != taken:
            late += 1
            bench.error(f"L1 {l1_index}: handed over in {handed}, taken by slice {home} in {taken}")
    bench.log.info(f"{bench.num_l1} L1s streamed 12 misses each, {late} with a late miss")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_miss_collision(dut):
    """Every L1 presents to one ready slice in one cycle, over many rounds and every slice."""
    bench = NetBench(dut, 5, "miss collision")
    await bench.start()
    for port in bench.slices:
        port.latency = (1, 3)
    for round_index in range(3 * bench.num_slices):
        home = round_index % bench.num_slices
        for l1_index in range(bench.num_l1):
            bench.queue_miss(l1_index, home=home)
        since = bench.cycle + 1
        await bench.run(bench.num_l1 + 8)
        taken = delivered_misses(bench, since)
        if len(taken) != bench.num_l1 or taken[-1][0] - taken[0][0] != bench.num_l1 - 1:
            bench.error(f"round {round_index}: slice {home} took {len(taken)} misses in cycles "
                        f"{[entry[0] for entry in taken]}, expected {bench.num_l1} in a row")
    bench.log.info("collision rounds on a ready slice done, now with random slice readiness")
    for port in bench.slices:
        port.ready_chance = 0.6
    for round_index in range(8):
        home = bench.rng.randrange(bench.num_slices)
        for l1_index in range(bench.num_l1):
            for _ in range(2):
                bench.queue_miss(l1_index, home=home)
        await bench.run(3 * bench.num_l1 + 10)
    await bench.drain()
    bench.finish(need=("miss_lost", "miss_collisions", "miss_full"))


@cocotb.test()
async def test_miss_backpressure(dut):
    """A slice that is not ready fills its buffer and every skid register, then drains in order."""
    bench = NetBench(dut, 6, "miss backpressure")
    await bench.start()
    for round_index in range(4):
        home = round_index % bench.num_slices
        bench.slices[home].forced = 0
        for l1_index in range(bench.num_l1):
            for _ in range(SLOTS):
                bench.queue_miss(l1_index, home=home)
        await bench.run(20)
        now = bench.samples[-1]
        low = bin(((1 << bench.num_l1) - 1) & ~now["l1_miss_ready"]).count("1")
        if low != bench.num_l1:
            bench.error(f"{low} L1s have miss_ready low with slice {home} stalled, expected every L1, "
                        f"because each has more misses than the buffer leaves room for")
        bench.log.info(f"slice {home} stalled: {low} of {bench.num_l1} L1s not ready")
        bench.slices[home].forced = 1
        await bench.run(6 * bench.num_l1)
        bench.slices[home].forced = None
    await bench.drain()
    bench.finish(need=("miss_lost", "miss_full"))


@cocotb.test()
async def test_fill_latency(dut):
    """A fill alone reaches its L1 the minimum delay after the handover, for every L1 and slice."""
    bench = NetBench(dut, 7, "fill latency")
    await bench.start()
    for port in bench.slices:
        port.latency = (2, 2)
    for l1_index in range(bench.num_l1):
        for home in range(bench.num_slices):
            bench.queue_miss(l1_index, home=home)
            await bench.run(8)
    worst = bench.model.counts["worst_fill"]
    if worst != nm.FILL_MIN_DELAY:
        bench.error(f"a fill alone waited {worst} cycles, expected {nm.FILL_MIN_DELAY}")
    bench.log.info(f"single fills took {worst} cycles from handover to L1")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_fill_collision(dut):
    """Several slices present fills for one L1 in one cycle, over random subsets and L1s."""
    bench = NetBench(dut, 8, "fill collision")
    await bench.start()
    for port in bench.slices:
        port.latency = (1, 1)
        port.sync = 16
    for round_index in range(40):
        target = round_index % bench.num_l1
        homes = list(range(bench.num_slices))
        bench.rng.shuffle(homes)
        count = bench.rng.randint(2, min(SLOTS, bench.num_slices)) if bench.num_slices > 1 else 1
        for home in homes[:count]:
            bench.queue_miss(target, home=home)
        other = (target + 1) % bench.num_l1
        if other != target and bench.rng.random() < 0.5:
            bench.queue_miss(other, home=homes[0])
        await bench.run(16)
    # One fill from each slice at once leaves the heads one per cycle, so the last waits NUM_SLICES - 1
    worst = bench.model.counts["worst_fill"]
    expect = nm.FILL_MIN_DELAY + bench.num_slices - 1
    bench.log.info(f"fill collisions {bench.model.counts['fill_collisions']}, worst wait {worst}, "
                   f"{expect} expected, bound {nm.fill_worst_delay(bench.num_slices)}")
    if worst != expect:
        bench.error(f"the worst fill wait was {worst}, and {expect} was expected when every slice presents one "
                    f"fill to one L1 at once")
    await bench.drain()
    bench.finish(need=("fill_collisions", "fill_lost") if bench.num_slices > 1 else ())


@cocotb.test()
async def test_fill_buffer_full(dut):
    """Every slice releases a burst of fills led by one L1's, so the losing fill buffers fill and
    fill_ready drops and rises again."""
    bench = NetBench(dut, 14, "fill buffer full")
    await bench.start()
    ns = bench.num_slices
    dropped_total = 0
    for round_index in range(8):
        target = round_index % bench.num_l1
        others = [l1 for l1 in range(bench.num_l1) if l1 != target]
        bench.rng.shuffle(others)
        others = others[:3]
        for port in bench.slices:
            port.hold = True
            port.latency = (1, 1)
            port.prefer = [target] + others

        # Give every slice one answer of the target L1 and one of each other L1
        for l1 in [target] + others:
            for home in range(ns):
                bench.queue_miss(l1, home=home, slot=home)
        await gather_fills(bench, (len(others) + 1) * ns)

        # Release every slice in one cycle
        since = bench.cycle + 1
        for port in bench.slices:
            port.hold = False
        await bench.run(4 * len(others) + 4 * ns + 12)
        trips = fill_trips(bench, since)
        check_trips(bench, trips, f"round {round_index}")
        dropped = []
        for s in range(ns):
            levels = [now["sl_fill_ready"] >> s & 1 for now in bench.samples if now["cycle"] >= since]
            if 0 in levels:
                dropped.append(s)
                if 1 not in levels[levels.index(0):]:
                    bench.error(f"round {round_index}: fill_ready of slice {s} fell and did not rise again")
        dropped_total += len(dropped)
        if len(dropped) < ns - 1:
            bench.error(f"round {round_index}: fill_ready fell on slices {dropped}, expected at least {ns - 1} "
                        f"of {ns} after their heads lost L1 {target}")
        bench.log.info(f"round {round_index}: {len(trips)} fills to {len(others) + 1} L1s, fill_ready fell on "
                       f"slices {dropped}")
    bench.log.info(f"fill_ready fell {dropped_total} times, {bench.model.counts['fill_full']} full cycles")
    await bench.drain()
    bench.finish(need=("fill_full", "fill_lost", "fill_behind") if ns > 1 else ())


async def win_alone(bench, l1, home):
    """Send one fill of an L1 from one slice alone, which leaves that slice the lowest priority at the L1."""
    bench.queue_miss(l1, home=home, lag=0)
    await bench.drain()


@cocotb.test()
async def test_fill_order_bound(dut):
    """Slice 0 sends fills back to back while the other slices send fills to the same L1s, checking
    per-slice order and the 2 * NUM_SLICES bound."""
    bench = NetBench(dut, 15, "fill order and bound")
    await bench.start()
    ns = bench.num_slices
    group = list(range(min(bench.num_l1, 4)))
    worst = 0

    # Random rounds: every slice streams fills to the same four L1s, slice 0 one cycle after the others
    for round_index in range(6):
        for port in bench.slices:
            port.hold = True
            port.latency = (1, 1)
            order = list(group)
            bench.rng.shuffle(order)
            port.prefer = order
        for l1 in group:
            for slot in range(SLOTS):
                home = 0 if slot == 0 else 1 + bench.rng.randrange(max(ns - 1, 1)) if ns > 1 else 0
                bench.queue_miss(l1, home=home, slot=slot)
        await gather_fills(bench, len(group) * SLOTS)
        since = bench.cycle + 1
        for port in bench.slices[1:]:
            port.hold = False
        await bench.run(1)
        bench.slices[0].hold = False
        await bench.run(len(group) * SLOTS + 4 * ns + 8)
        trips = fill_trips(bench, since)
        round_worst = check_trips(bench, trips, f"round {round_index}")
        worst = max(worst, round_worst)
        handed = [trip[1] for trip in trips if trip[0] == 0]
        bench.log.info(f"round {round_index}: slice 0 handed over fills in cycles {handed}, worst wait {round_worst}")

    # Timed rounds: slice 0 sends a fill to L1 a and one to L1 b back to back. Every other slice sends one
    # to a in the same cycle and one to b timed to meet the second at the head, after slice 0 has won
    # a and b alone. Under round robin both fills of slice 0 lose to every other slice, so the second
    # reaches its L1 2 * NUM_SLICES cycles after its handover.
    timed_worst = []
    for round_index in range(4 if ns > 1 else 0):
        first, second = group[round_index % len(group)], group[(round_index + 1) % len(group)]
        await win_alone(bench, first, 0)
        await win_alone(bench, second, 0)
        for port in bench.slices:
            port.hold = True
            port.latency = (1, 1)
            port.prefer = [first, second]
        for home in range(ns):
            bench.queue_miss(first, home=home, slot=home)
            bench.queue_miss(second, home=home, slot=home)
        await gather_fills(bench, 2 * ns)
        since = bench.cycle + 1
        for port in bench.slices:
            port.hold = False
        await bench.run(1)
        for port in bench.slices[1:]:
            port.hold = True
        await bench.run(ns - 1)
        for port in bench.slices[1:]:
            port.hold = False
        await bench.run(4 * ns + 8)
        trips = fill_trips(bench, since)
        round_worst = check_trips(bench, trips, f"timed round {round_index}")
        worst = max(worst, round_worst)
        timed_worst.append(round_worst)
        handed = [trip[1] - since for trip in trips]
        bench.log.info(f"timed round {round_index}: L1s {first} and {second}, handovers at {handed} after the "
                       f"release, worst wait {round_worst}")
    bench.log.info(f"worst fill wait {worst} of {nm.fill_worst_delay(ns)}, {bench.model.counts['fill_behind']} "
                   f"fills behind another, {bench.model.counts['fill_lost']} heads lost")
    if ns > 1 and timed_worst != [nm.fill_worst_delay(ns)] * len(timed_worst):
        bench.error(f"the timed rounds gave worst waits {timed_worst}, expected {nm.fill_worst_delay(ns)} in each")
    await bench.drain()
    bench.finish(need=("fill_behind", "fill_lost", "fill_collisions") if ns > 1 else ())


# The cases that reach the aged limit stream its number of fences, which only the narrow build can
# do in a test's time, so the product-width builds skip them
AGED_SKIP = not narrow_build()
NARROW_CASES = ["test_aged_fill_buffer", "test_aged_presented", "test_aged_waiting", "test_random_traffic"]


@cocotb.test(skip=AGED_SKIP)
async def test_aged_fill_buffer(dut):
    """A fill held in a fill buffer behind a losing head: 63 and 64 fences behind the last broadcast
    without fences, crossing from 63 to 64 while fences are broadcast, and four ahead."""
    bench = NetBench(dut, 16, "aged fill buffer")
    await bench.start()
    ns = bench.num_slices
    blocker_l1 = 1 % bench.num_l1
    bench.fence_rate = 1.0
    await bench.run(90)
    bench.fence_rate = 0.0
    await bench.drain()

    # Each variant gives the count lag at release, whether fences go on, the expected flag and the count rule.
    # With one fence per cycle the candidate enters its buffer three fences behind its release lag.
    # The network compares it with the number of the cycle before, so the stream variant releases
    # it at 61 to enter 63 behind that number.
    variants = [(63, False, False, "stamp"), (64, False, True, "stamp"), (61, True, True, "stamp"),
                (55, False, False, "ahead"), (63, False, False, "stamp")]
    for round_index, (lag, stream, expect, mode) in enumerate(variants):
        # Let slice 0 win the blocking L1 alone, so its next head there has the lowest priority
        bench.queue_miss(blocker_l1, home=0, lag=0)
        await bench.drain()

        # Hold the blocking fills, and the candidate behind slice 0's
        for port in bench.slices:
            port.hold = True
            port.latency = (1, 1)
            port.count_mode = "fresh"
            port.prefer = [blocker_l1, 0]
        bench.queue_miss(blocker_l1, home=0, lag=0, slot=0)
        for home in range(1, ns):
            bench.queue_miss(blocker_l1, home=home, lag=0, slot=home)
        bench.queue_miss(0, home=0, lag=55, slot=0)
        await gather_fills(bench, ns + 1)
        candidate = next(item[1] for item in bench.slices[0].held if nm.miss_id(item[1]) >> nm.SLOT_W == 0)
        stamp = nm.miss_stamp(candidate)

        # Broadcast fences until the candidate's stamp is the chosen lag behind
        bench.fence_cap = lambda new, stamp=stamp, lag=lag: nm.behind(new, stamp) <= lag
        bench.fence_rate = 1.0
        for _ in range(40):
            if nm.behind(bench.last, stamp) == lag:
                break
            await bench.cycle_once()
        if nm.behind(bench.last, stamp) != lag:
            bench.error(f"round {round_index}: the candidate is {nm.behind(bench.last, stamp)} behind, not {lag}")

        # Release, and keep broadcasting one fence per cycle in the stream variants
        if stream:
            bench.fence_cap = lambda new, stamp=stamp, lag=lag: nm.behind(new, stamp) <= lag + 6
        else:
            bench.fence_rate = 0.0
        bench.slices[0].count_mode = mode
        bench.model.aged_fills.clear()
        since = bench.cycle + 1
        aged_before = bench.model.counts["fill_aged_cycles"]
        for port in bench.slices:
            port.hold = False
        await bench.run(4 * ns + 6)
        bench.fence_rate = 0.0
        bench.fence_cap = None
        seen = [now["miss_aged"] for now in bench.samples if now["cycle"] >= since]
        mine = [trip for trip in fill_trips(bench, since)
                if trip[0] == 0 and nm.fill_id(trip[3]) == nm.miss_id(candidate)]
        held = mine[0][2] - mine[0][1] - 1 if mine and mine[0][2] is not None else None
        flagged = any(nm.fill_id(msg) == nm.miss_id(candidate) for msg in bench.model.aged_fills)
        bench.log.info(f"round {round_index}: stamp {lag} behind at release, count rule {mode}, fences "
                       f"{'on' if stream else 'off'}, held {held} cycles in the fill buffer, aged there {flagged}, "
                       f"miss_aged {seen}")
        if held is None or held < 2:
            bench.error(f"round {round_index}: the candidate fill was held {held} cycles, expected at least 2 "
                        f"behind the losing head of slice 0")
        if flagged != expect or int(any(seen)) != int(expect):
            bench.error(f"round {round_index}: a fill with stamp {lag} behind, count rule {mode}, fences "
                        f"{'on' if stream else 'off'} gave miss_aged {seen}, expected it "
                        f"{'to rise' if expect else 'to stay low'}")
        aged_cycles = bench.model.counts["fill_aged_cycles"] - aged_before
        if not expect and aged_cycles:
            bench.error(f"round {round_index}: the model aged a fill buffer entry")

        # Require the stream variant to cross the limit while the fill is held, not before it enters
        if stream and held is not None and not 0 < aged_cycles < held:
            bench.error(f"round {round_index}: the candidate was aged in {aged_cycles} of its {held} cycles in the "
                        f"fill buffer, so it did not cross the limit while held")
        for port in bench.slices:
            port.count_mode = None
            port.prefer = None
        await bench.drain()
    bench.finish(need=("fill_aged_cycles", "aged_cycles"))

async def traffic(bench, cycles, phase_cycles=500):
    """Random traffic in phases: uniform, one hot slice, one hot L1 with fills in step, and fences."""
    rng = bench.rng
    for start in range(0, cycles, phase_cycles):
        kind = (start // phase_cycles) % 4
        hot_l1 = rng.randrange(bench.num_l1)
        hot_slice = rng.randrange(bench.num_slices)
        for l1 in bench.l1s:
            l1.homes = None
            l1.rate = rng.uniform(0.1, 0.6)
        for port in bench.slices:
            port.ready_chance = rng.uniform(0.3, 1.0)
            port.latency = (1, rng.randint(2, 20))
            port.sync = 0
        bench.fence_rate = rng.choice((0.0, 0.2, 0.9))
        length = min(phase_cycles, cycles - start)
        if kind == 3:
            bench.fence_rate = 1.0
            bench.slices[hot_slice].forced = 0
            bench.log.info(f"traffic phase {start // phase_cycles}: slice {hot_slice} stalled under a fence stream")
            await bench.run(length // 2)
            bench.slices[hot_slice].forced = None
            length -= length // 2
        elif kind == 1:
            for l1 in bench.l1s:
                l1.homes = [hot_slice]
        elif kind == 2:
            for l1 in bench.l1s:
                l1.rate = 0.9 if l1.index == hot_l1 else 0.1
            for port in bench.slices:
                port.latency = (1, 4)
                port.sync = 4
        bench.log.info(f"traffic phase {start // phase_cycles}: kind {kind}, hot L1 {hot_l1}, hot slice "
                       f"{hot_slice}, fence rate {bench.fence_rate}, {bench.model.counts['misses']} misses, "
                       f"{bench.model.counts['fills']} fills so far")
        await bench.run(length)


@cocotb.test()
async def test_random_traffic(dut):
    """Random misses, fills, slice readiness and fences, with collisions on hot slices and hot L1s."""
    bench = NetBench(dut, 9, "random traffic")
    await bench.start()
    await traffic(bench, 2000 if bench.num_l1 > 8 else 3000)
    await bench.drain()
    need = ("miss_lost", "fill_lost", "miss_full", "fill_collisions", "miss_collisions")
    bench.finish(need=need + (("aged_cycles",) if narrow_build() else ()))


@cocotb.test()
async def test_outputs_from_flops(dut):
    """Inputs changed within a cycle move no output, under random traffic."""
    bench = NetBench(dut, 10, "outputs from flops")
    await bench.start()
    bench.glitch = True
    await traffic(bench, 400, phase_cycles=100)
    await bench.drain()
    bench.finish()


@cocotb.test(skip=AGED_SKIP)
async def test_aged_presented(dut):
    """Misses presented 63, 64 and 65 fences behind the last broadcast, while their slice waits."""
    bench = NetBench(dut, 11, "aged presented")
    await bench.start()
    bench.fence_rate = 1.0
    await bench.run(80)
    bench.fence_rate = 0.0
    for lag in (63, 64, 65, 71):
        for port in bench.slices:
            port.forced = 0
        bench.queue_miss(0, home=0, lag=lag)
        await bench.run(1)
        first = bench.cycle
        await bench.run(12)
        seen = [now["miss_aged"] for now in bench.samples if now["cycle"] >= first + nm.AGED_DELAY]
        expect = int(lag >= nm.AGE_LIMIT)
        if any(value != expect for value in seen):
            bench.error(f"a miss {lag} fences behind the last broadcast gave miss_aged {seen}, expected {expect}")
        bench.log.info(f"miss {lag} fences behind: miss_aged {seen[0]} while it waits")
        for port in bench.slices:
            port.forced = None
        await bench.drain()
    bench.finish(need=("aged_cycles",))


@cocotb.test(skip=AGED_SKIP)
async def test_aged_waiting(dut):
    """Misses in skid registers and slice buffers age while fences are broadcast, and the flag
    falls once they leave."""
    bench = NetBench(dut, 12, "aged waiting")
    await bench.start()
    for round_index in range(3):
        home = round_index % bench.num_slices
        bench.slices[home].forced = 0
        for l1_index in range(bench.num_l1):
            bench.queue_miss(l1_index, home=home, lag=0)
            bench.queue_miss(l1_index, home=home, lag=0)
        await bench.run(4)
        rise = None
        for _ in range(90):
            bench.fence_rate = 1.0
            await bench.run(1)
            if bench.samples[-1]["miss_aged"] and rise is None:
                rise = bench.cycle
        bench.fence_rate = 0.0
        bench.log.info(f"round {round_index}: miss_aged rose in cycle {rise}, last fence {bench.last}")
        if rise is None:
            bench.error("miss_aged never rose while misses waited across 64 fences")
        bench.slices[home].forced = None
        bench.slices[home].ready_chance = 0.5
        await bench.drain()
        if bench.samples[-1]["miss_aged"]:
            bench.error("miss_aged still high after the network drained")
    bench.finish(need=("aged_cycles",))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in mid-traffic drops every miss and fill, and traffic starts again in the first cycle."""
    bench = NetBench(dut, 13, "reset mid-traffic")
    await bench.start()
    for round_index in range(2):
        await traffic(bench, 250, phase_cycles=125)
        await bench.reset(2 + round_index)
        for l1 in bench.l1s:
            l1.rate = 0.5
        await bench.run(150)
    await bench.drain()
    bench.finish()


def run_net_unit(size, narrow=False):
    """Build the network testbench at one size with its bound checkers and run every case.

    The narrow build has 8-bit fence numbers and runs only the cases that reach the aged limit.
    """
    from bsw_runner import REPO, build_root, run
    num_l1, num_slices = SIZES[size]
    sources = [REPO / "rtl" / "common" / "bsw_rr_arb.v", REPO / "rtl" / "net" / "bsw_net.v"]

    # Fail rather than run without the checkers, which hold the contract and age checks
    sva = [REPO / "rtl" / "sva" / name for name in (
        "bsw_net_sva.sv", "bsw_bind_net.sv", "bsw_formal_twin_net.sv",
        "bsw_formal_twin_bind_net.sv", "bsw_age_sva.sv", "bsw_age_net_sva.sv", "bsw_contract_l1.sv",
        "bsw_contract_slice.sv", "bsw_contract_count.sv")]
    sva += [HERE / "bsw_net_unit_bind.sv"]
    missing = [path.name for path in sva if not path.exists()]
    assert not missing, f"network checkers missing: {missing}"
    sources += sva + [HERE / "bsw_net_unit_tb.v"]
    name = f"net_unit_{size}_narrow" if narrow else f"net_unit_{size}"
    run_dir = build_root() / f"{name}_run"
    run_dir.mkdir(parents=True, exist_ok=True)
    path = os.pathsep.join(filter(None, [str(HERE), str(DV), os.environ.get("PYTHONPATH", "")]))
    env = {"PYTHONPATH": path, "BSW_NET_SIZE": size}
    if narrow:
        env[NARROW] = "1"
    run(name, "bsw_net_unit_tb", sources, "test_net",
        parameters={"NUM_L1": num_l1, "NUM_SLICES": num_slices}, test_dir=str(run_dir),
        defines={NARROW: 1} if narrow else None, extra_env=env, build_args=["-CFLAGS", "-O0"],
        testcase=NARROW_CASES if narrow else None)


def test_net_unit_full():
    """Run every case at the size of the full configuration, 16 L1s and 4 slices."""
    run_net_unit("full")


def test_net_unit_small():
    """Run every case at 4 L1s and 2 slices, the size of the reduced build."""
    run_net_unit("small")


def test_net_unit_narrow():
    """Run the cases that reach the aged limit, and random traffic, on the narrow build at the reduced size."""
    run_net_unit("small", narrow=True)
