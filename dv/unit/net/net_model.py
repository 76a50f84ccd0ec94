"""Miss and fill network reference model"""

import re
from pathlib import Path

DEFS_FILE = Path(__file__).resolve().parents[3] / "rtl" / "include" / "bsw_defs.vh"

# Fill latency of the current interface specification
# A fill that wins its L1's round robin is presented to the L1 this many cycles later.
FILL_MIN_DELAY = 1
# A fill is presented at most NUM_SLICES plus this many cycles after the slice hands it over.
FILL_WAIT_EXTRA = 0

# Miss latency: a miss that enters an empty slice buffer is presented to the slice this many
# cycles after the handover, and one taken from an L1 reaches its slice by NUM_L1 plus
# MISS_WAIT_EXTRA cycles while the slice is ready.
MISS_MIN_DELAY = 1
MISS_WAIT_EXTRA = 1

SEQ_MOD = 256
BUFFER_DEPTH = 2


def read_defs(path=DEFS_FILE):
    """Evaluate the integer localparams of the shared include file."""
    defs = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if not match:
            continue
        expr = re.sub(r"\d+'[dh]([0-9a-fA-F_]+)",
                      lambda m: str(int(m.group(1).replace("_", ""), 16 if "'h" in m.group(0) else 10)),
                      match.group(2))
        try:
            defs[match.group(1)] = eval(expr, {}, dict(defs))  # noqa: S307 - the project's own include file
        except (NameError, SyntaxError):
            continue
    return defs


D = read_defs()
MISS_W = D["BSW_MISS_W"]
FILL_W = D["BSW_FILL_W"]
SEQ_W = D["BSW_SEQ_W"]
SLOT_W = D["BSW_SLOT_W"]
ID_W = D["BSW_MISS_ID_W"]
VPN_W = D["BSW_VPN_W"]
AGE_LIMIT = D["BSW_AGE_LIMIT"]
MISS_VPN_LSB = D["BSW_MISS_VPN_LSB"]
MISS_SEQ_LSB = D["BSW_MISS_SEQ_LSB"]
FILL_SEQ_LSB = D["BSW_FILL_SEQ_LSB"]
FILL_KIND_LSB = D["BSW_FILL_KIND_LSB"]
FMSG_SEQ_LSB = D["BSW_FMSG_SEQ_LSB"]

# Home fold over VPN bits 37 to 9 (VA bits 49 to 21)
FOLD_LSB = 9
FOLD_MSB = 37


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(value, lsb, width, new):
    mask = ((1 << width) - 1) << lsb
    return (value & ~mask) | ((new << lsb) & mask)


def miss_id(msg):
    return field(msg, 0, ID_W)


def miss_vpn(msg):
    return field(msg, MISS_VPN_LSB, VPN_W)


def miss_stamp(msg):
    return field(msg, MISS_SEQ_LSB, SEQ_W)


def fill_id(msg):
    return field(msg, 0, ID_W)


def fill_l1(msg):
    return fill_id(msg) >> SLOT_W


def log2(value):
    return value.bit_length() - 1


def home_slice(vpn, num_slices):
    """Fold VPN bits 37 to 9 in groups of log2(num_slices) bits, lowest group first."""
    width = log2(num_slices)
    if width == 0:
        return 0
    bits = field(vpn, FOLD_LSB, FOLD_MSB - FOLD_LSB + 1)
    home = 0
    while bits:
        home ^= bits & (num_slices - 1)
        bits >>= width
    return home


def vpn_for_home(vpn, home, num_slices):
    """Move a VPN to the given home by flipping bits of its lowest fold group."""
    if num_slices == 1:
        return vpn
    return vpn ^ ((home_slice(vpn, num_slices) ^ home) << FOLD_LSB)


def behind(count, stamp):
    return (count - stamp) % SEQ_MOD


def aged(next_seq, stamp):
    """A stamp in the network is aged when it is 64 or more fences behind the last number broadcast."""
    return behind(next_seq, stamp) > AGE_LIMIT


def fill_worst_delay(num_slices):
    return num_slices + FILL_WAIT_EXTRA


def miss_worst_delay(num_l1):
    return num_l1 + MISS_WAIT_EXTRA


class Miss:
    def __init__(self, msg, l1, home, handed):
        self.msg = msg
        self.l1 = l1
        self.home = home
        self.handed = handed
        self.entered = None
        self.ready_run = True
        self.passed = set()


class Fill:
    def __init__(self, msg, slice_index, l1, handed):
        self.msg = msg
        self.slice = slice_index
        self.l1 = l1
        self.handed = handed
        self.won = None
        self.passed = set()


class NetModel:
    """Cycle model of bsw_net that infers each skid register from its ready flop.

    Both readies are low exactly while their skid register is full, so the ready seen in the next
    cycle says whether each miss or fill handed over won its arbiter. Every other check follows
    from that: what enters each slice buffer, what each L1's fill register holds, and the aged
    flag.
    """

    def __init__(self, num_l1, num_slices, log=None):
        self.num_l1 = num_l1
        self.num_slices = num_slices
        self.log = log
        self.errors = []
        self.counts = dict(misses=0, fills=0, miss_lost=0, fill_lost=0, miss_full=0, aged_cycles=0,
                           fill_collisions=0, miss_collisions=0, miss_waits=0, fill_waits=0, worst_miss=0,
                           worst_fill=0)
        self.reset()

    def reset(self):
        self.prev = None
        self.cycle = 0
        self.since_reset = 0
        self.skid = [None] * self.num_l1
        self.buffer = [[] for _ in range(self.num_slices)]
        self.fill_skid = [None] * self.num_slices
        self.fill_due = {}
        self.miss_order = {}
        self.fill_order = {}
        self.in_flight_misses = []
        self.in_flight_fills = []

    def error(self, text):
        text = f"cycle {self.cycle}: {text}"
        self.errors.append(text)
        if self.log:
            self.log.error(text)

    # Reset

    def step_reset(self, now):
        for name in ("l1_miss_ready", "sl_miss_valid", "sl_fill_ready", "l1_fill_valid", "miss_aged"):
            if now[name]:
                self.error(f"{name} is {now[name]:#x} in reset")
        self.reset()

    def idle(self):
        return not (any(self.skid) or any(self.buffer) or any(self.fill_skid) or self.fill_due)

    # One cycle

    def step(self, now):
        """Check the sample of one cycle, given every port value in that cycle."""
        self.cycle = now["cycle"]
        if now["in_reset"]:
            self.step_reset(now)
            return
        self.since_reset += 1
        if self.since_reset == 1:
            self.first_cycle(now)
        else:
            self.snapshot()
            self.resolve_misses(self.prev, now)
            self.resolve_fills(self.prev, now)
            self.check_aged(self.prev, now)
        self.check_fills(now)
        self.check_slice_ports(now)
        self.check_waits(now)
        self.prev = now

    def first_cycle(self, now):
        for name in ("l1_miss_ready", "sl_fill_ready", "sl_miss_valid", "l1_fill_valid", "miss_aged"):
            if now[name]:
                self.error(f"{name} is {now[name]:#x} in the first cycle after reset")

    # Miss path

    def resolve_misses(self, prev, now):
        p = prev["cycle"]
        handed = []
        for l1 in range(self.num_l1):
            if prev["l1_miss_valid"] >> l1 & 1 and prev["l1_miss_ready"] >> l1 & 1:
                msg = prev["l1_miss_msg"][l1]
                miss = Miss(msg, l1, home_slice(miss_vpn(msg), self.num_slices), p)
                handed.append(miss)
                self.miss_order.setdefault((l1, miss.home), []).append(miss)
                self.in_flight_misses.append(miss)
                self.counts["misses"] += 1

        # Take what each slice accepted from its buffer
        taken = [0] * self.num_slices
        for s in range(self.num_slices):
            if prev["sl_miss_valid"] >> s & 1 and prev["sl_miss_ready"] >> s & 1:
                taken[s] = 1
                self.deliver_miss(s, prev["sl_miss_msg"][s], p)

        # Infer who won from the ready of the next cycle
        entries = [[] for _ in range(self.num_slices)]
        candidates = [[] for _ in range(self.num_slices)]
        fresh = {miss.l1: miss for miss in handed}
        for l1 in range(self.num_l1):
            ready_next = now["l1_miss_ready"] >> l1 & 1
            waiting = self.skid[l1]
            miss = fresh.get(l1)
            if waiting is not None and miss is not None:
                self.error(f"L1 {l1} handed over a miss while its skid register held one")
            candidate = waiting or miss
            if candidate is None:
                if not ready_next:
                    self.error(f"miss_ready of L1 {l1} fell without a handover")
                continue
            candidates[candidate.home].append(candidate)
            if ready_next:
                self.skid[l1] = None
                entries[candidate.home].append(candidate)
            else:
                if waiting is None:
                    self.counts["miss_lost"] += 1
                self.skid[l1] = candidate

        for s in range(self.num_slices):
            before = len(self.buffer[s]) + taken[s]
            if len(candidates[s]) > 1:
                self.counts["miss_collisions"] += 1
            if len(entries[s]) > 1:
                self.error(f"{len(entries[s])} misses entered the buffer of slice {s} in one cycle: L1s "
                           f"{[miss.l1 for miss in entries[s]]}")
            if candidates[s] and not entries[s] and before < BUFFER_DEPTH:
                self.error(f"slice {s} buffer held {before} of {BUFFER_DEPTH} and none of L1s "
                           f"{[miss.l1 for miss in candidates[s]]} entered it (slice took {taken[s]}, buffer entered "
                           f"{[miss.entered for miss in self.buffer[s]]}, candidates handed "
                           f"{[miss.handed for miss in candidates[s]]})")
            if before == BUFFER_DEPTH:
                self.counts["miss_full"] += 1
            for winner in entries[s]:
                winner.entered = p
                self.buffer[s].append(winner)
                for loser in candidates[s]:
                    if loser is winner:
                        continue
                    if winner.l1 in loser.passed:
                        self.error(f"the miss of L1 {loser.l1} to slice {s} lost the round robin twice to L1 "
                                   f"{winner.l1}")
                    loser.passed.add(winner.l1)
            if len(self.buffer[s]) > BUFFER_DEPTH:
                self.error(f"slice {s} buffer would hold {len(self.buffer[s])} misses")

        # Track the ready run of each miss still in the network
        for miss in self.in_flight_misses:
            if miss.handed <= p and not (prev["sl_miss_ready"] >> miss.home & 1):
                miss.ready_run = False

    def deliver_miss(self, s, msg, cycle):
        match = None
        for miss in self.buffer[s]:
            if miss.msg == msg and miss.entered < cycle:
                match = miss
                break
        if match is None:
            homes = home_slice(miss_vpn(msg), self.num_slices)
            self.error(f"slice {s} took miss ID {miss_id(msg):#x} (home {homes}) that is not in its buffer: "
                       f"lost, duplicated, altered or sent to the wrong slice")
            return
        if self.buffer[s][0] is not match:
            self.error(f"slice {s} took the miss of L1 {match.l1} ahead of the older buffer entry of L1 "
                       f"{self.buffer[s][0].l1}")
        order = self.miss_order[(match.l1, s)]
        if order[0] is not match:
            self.error(f"slice {s} took miss ID {miss_id(msg):#x} of L1 {match.l1} before the earlier miss ID "
                       f"{miss_id(order[0].msg):#x} of that L1")
            order.remove(match)
        else:
            order.pop(0)
        self.buffer[s].remove(match)
        self.in_flight_misses.remove(match)
        wait = cycle - match.handed
        self.counts["worst_miss"] = max(self.counts["worst_miss"], wait)
        if wait > MISS_MIN_DELAY:
            self.counts["miss_waits"] += 1

    def check_slice_ports(self, now):
        for s in range(self.num_slices):
            valid = now["sl_miss_valid"] >> s & 1
            ready_buffer = [miss for miss in self.buffer[s] if miss.entered < now["cycle"]]
            if ready_buffer and not valid:
                self.error(f"slice {s} buffer holds the miss of L1 {ready_buffer[0].l1} but sl_miss_valid is low")
            if valid and not ready_buffer:
                self.error(f"sl_miss_valid of slice {s} is high with an empty buffer, miss ID "
                           f"{miss_id(now['sl_miss_msg'][s]):#x}")
            if valid and ready_buffer and now["sl_miss_msg"][s] != ready_buffer[0].msg:
                self.error(f"slice {s} is presented miss ID {miss_id(now['sl_miss_msg'][s]):#x}, the oldest "
                           f"buffer entry is ID {miss_id(ready_buffer[0].msg):#x} of L1 {ready_buffer[0].l1}")

    # Fill path

    def resolve_fills(self, prev, now):
        p = prev["cycle"]
        fresh = {}
        for s in range(self.num_slices):
            if prev["sl_fill_valid"] >> s & 1 and prev["sl_fill_ready"] >> s & 1:
                msg = prev["sl_fill_msg"][s]
                fill = Fill(msg, s, fill_l1(msg), p)
                fresh[s] = fill
                self.fill_order.setdefault((s, fill.l1), []).append(fill)
                self.in_flight_fills.append(fill)
                self.counts["fills"] += 1

        winners = {}
        candidates = {}
        for s in range(self.num_slices):
            ready_next = now["sl_fill_ready"] >> s & 1
            waiting = self.fill_skid[s]
            fill = fresh.get(s)
            if waiting is not None and fill is not None:
                self.error(f"slice {s} handed over a fill while its fill skid register held one")
            candidate = waiting or fill
            if candidate is None:
                if not ready_next:
                    self.error(f"fill_ready of slice {s} fell without a handover")
                continue
            candidates.setdefault(candidate.l1, []).append(candidate)
            if ready_next:
                self.fill_skid[s] = None
                winners.setdefault(candidate.l1, []).append(candidate)
            else:
                if waiting is None:
                    self.counts["fill_lost"] += 1
                self.fill_skid[s] = candidate

        for l1, group in candidates.items():
            won = winners.get(l1, [])
            if len(group) > 1:
                self.counts["fill_collisions"] += 1
            if not won:
                self.error(f"L1 {l1} took none of the fills of slices {[fill.slice for fill in group]}")
                continue
            if len(won) > 1:
                self.error(f"fills of slices {[fill.slice for fill in won]} all won L1 {l1} in one cycle")
            winner = won[0]
            winner.won = p
            due = p + FILL_MIN_DELAY
            if (l1, due) in self.fill_due:
                self.error(f"two fills due at L1 {l1} in cycle {due}")
            self.fill_due[(l1, due)] = winner
            for loser in group:
                if loser is winner:
                    continue
                if winner.slice in loser.passed:
                    self.error(f"the fill of slice {loser.slice} to L1 {l1} lost the round robin twice to slice "
                               f"{winner.slice}")
                loser.passed.add(winner.slice)

    def check_fills(self, now):
        c = now["cycle"]
        for l1 in range(self.num_l1):
            valid = now["l1_fill_valid"] >> l1 & 1
            expected = self.fill_due.pop((l1, c), None)
            if expected is None:
                if valid:
                    self.error(f"L1 {l1} was presented fill ID {fill_id(now['l1_fill_msg'][l1]):#x} that no "
                               f"slice sent there")
                continue
            if not valid:
                self.error(f"fill ID {fill_id(expected.msg):#x} of slice {expected.slice} won L1 {l1} in cycle "
                           f"{expected.won} and was not presented {FILL_MIN_DELAY} cycles later")
                self.retire(expected)
                continue
            msg = now["l1_fill_msg"][l1]
            if msg != expected.msg:
                self.error(f"L1 {l1} was presented fill ID {fill_id(msg):#x} {msg:#x}, expected ID "
                           f"{fill_id(expected.msg):#x} {expected.msg:#x} of slice {expected.slice}")
            order = self.fill_order[(expected.slice, l1)]
            if order[0] is not expected:
                self.error(f"fill ID {fill_id(expected.msg):#x} of slice {expected.slice} reached L1 {l1} before "
                           f"the earlier fill ID {fill_id(order[0].msg):#x}")
                order.remove(expected)
            else:
                order.pop(0)
            self.retire(expected)
            wait = c - expected.handed
            self.counts["worst_fill"] = max(self.counts["worst_fill"], wait)
            if wait > fill_worst_delay(self.num_slices):
                self.error(f"fill ID {fill_id(msg):#x} of slice {expected.slice} reached L1 {l1} {wait} cycles "
                           f"after its handover, more than {fill_worst_delay(self.num_slices)}")
            if wait > FILL_MIN_DELAY:
                self.counts["fill_waits"] += 1

    def retire(self, fill):
        if fill in self.in_flight_fills:
            self.in_flight_fills.remove(fill)

    # Bounded waits

    def check_waits(self, now):
        c = now["cycle"]
        fill_limit = fill_worst_delay(self.num_slices)
        for fill in list(self.in_flight_fills):
            if c - fill.handed >= fill_limit:
                self.error(f"fill ID {fill_id(fill.msg):#x} handed over by slice {fill.slice} in cycle "
                           f"{fill.handed} is not at L1 {fill.l1} after {fill_limit} cycles")
                self.retire(fill)
                if fill.won is None and self.fill_skid[fill.slice] is fill:
                    self.fill_skid[fill.slice] = None
        miss_limit = miss_worst_delay(self.num_l1)
        for miss in self.in_flight_misses:
            if miss.ready_run and c - miss.handed > miss_limit and not getattr(miss, "late", False):
                miss.late = True
                self.error(f"miss ID {miss_id(miss.msg):#x} of L1 {miss.l1} handed over in cycle {miss.handed} "
                           f"is not taken by slice {miss.home} after {miss_limit} cycles of miss_ready")

    # Aged flag

    def check_aged(self, prev, now):
        next_seq = prev["fence_next_seq"]
        stamps = []
        for l1 in range(self.num_l1):
            if prev["l1_miss_valid"] >> l1 & 1:
                stamps.append(("presented", l1, miss_stamp(prev["l1_miss_msg"][l1])))
        for l1, miss in enumerate(self.skid_before):
            if miss is not None:
                stamps.append(("skid", l1, miss_stamp(miss.msg)))
        for s, entries in enumerate(self.buffer_before):
            for miss in entries:
                stamps.append(("buffer", s, miss_stamp(miss.msg)))
        old = [(place, index, stamp) for place, index, stamp in stamps if aged(next_seq, stamp)]
        expected = int(bool(old))
        if expected:
            self.counts["aged_cycles"] += 1
        if now["miss_aged"] != expected:
            self.error(f"miss_aged is {now['miss_aged']}, expected {expected} from cycle {prev['cycle']} with "
                       f"fence_next_seq {next_seq} and aged entries {old}")

    def snapshot(self):
        """Record the skid registers and buffers of the current cycle for the aged check of the next."""
        self.skid_before = list(self.skid)
        self.buffer_before = [list(entries) for entries in self.buffer]
