"""Miss and fill network reference model"""

import re
from pathlib import Path

from bsw_defines import active_text

DEFS_FILE = Path(__file__).resolve().parents[3] / "rtl" / "include" / "bsw_defs.vh"

# Fill latency of the current interface specification
# A fill that a slice hands over enters that slice's fill buffer and is presented to its L1 this
# many cycles later when no other slice sends a fill to that L1.
FILL_MIN_DELAY = 2
# Every fill is presented at most this many times NUM_SLICES cycles after the handover.
FILL_WAIT_FACTOR = 2
FILL_BUFFER_DEPTH = 2

# Miss latency: a miss that enters an empty slice buffer is presented to the slice this many
# cycles after the handover, and one taken from an L1 reaches its slice by NUM_L1 plus
# MISS_WAIT_EXTRA cycles while the slice is ready.
MISS_MIN_DELAY = 1
MISS_WAIT_EXTRA = 1

BUFFER_DEPTH = 2

# miss_aged reports the entries that the network held this many cycles earlier, each compared
# with the fence_next_seq of the cycle before it (SEQ_RESET in the first cycle after reset).
AGED_DELAY = 2
SEQ_RESET = 1


def read_defs(path=DEFS_FILE):
    """Evaluate the integer localparams of the shared include file."""
    defs = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for line in active_text(path).splitlines():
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
SEQ_MOD = 1 << SEQ_W
SLOT_W = D["BSW_SLOT_W"]
ID_W = D["BSW_MISS_ID_W"]
VPN_W = D["BSW_VPN_W"]
AGE_LIMIT = D["BSW_AGE_LIMIT"]
MISS_VPN_LSB = D["BSW_MISS_VPN_LSB"]
MISS_SEQ_LSB = D["BSW_MISS_SEQ_LSB"]
MISS_HOME_LSB = D["BSW_MISS_HOME_LSB"]
HOME_W = D["BSW_HOME_W"]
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


def miss_home(msg):
    """Return the home slice that the L1 carries in the miss."""
    return field(msg, MISS_HOME_LSB, HOME_W)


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
    """A stamp in the network is aged when it is more than AGE_LIMIT fences behind the next number to broadcast."""
    return behind(next_seq, stamp) > AGE_LIMIT


def fill_aged(next_seq, count):
    """A fill count is aged AGE_LIMIT or more fences behind the last number broadcast, and never when ahead of it."""
    return AGE_LIMIT <= behind(next_seq - 1, count) < SEQ_MOD // 2


def fill_worst_delay(num_slices):
    return FILL_WAIT_FACTOR * num_slices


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
        self.head_since = None
        self.behind_other = False
        self.late = False
        self.passed = set()


class NetModel:
    """Cycle model of bsw_net.

    miss_ready is low exactly while its skid register is full, so the ready seen in the next cycle
    says whether each miss handed over won its arbiter. A fill is matched to the head of its
    slice's fill buffer when it reaches its L1, and any winner that the round robin allows is
    accepted.
    """

    def __init__(self, num_l1, num_slices, log=None):
        self.num_l1 = num_l1
        self.num_slices = num_slices
        self.log = log
        self.errors = []
        self.counts = dict(misses=0, fills=0, miss_lost=0, fill_lost=0, miss_full=0, fill_full=0,
                           fill_full_leaving_ready=0, fill_full_leaving_low=0, fill_behind=0, aged_cycles=0, fill_aged_cycles=0, fill_collisions=0,
                           miss_collisions=0, miss_waits=0, wrong_home=0, fill_waits=0, worst_miss=0, worst_fill=0)
        self.aged_fills = set()
        self.reset()

    def reset(self):
        self.prev = None
        self.cycle = 0
        self.since_reset = 0
        self.skid = [None] * self.num_l1
        self.buffer = [[] for _ in range(self.num_slices)]
        self.fill_buffer = [[] for _ in range(self.num_slices)]
        self.miss_order = {}
        self.fill_order = {}
        self.in_flight_misses = []
        self.in_flight_fills = []
        self.aged_due = [(0, None, None, [])] * (AGED_DELAY - 1)
        self.seq_next_cycle = SEQ_RESET
        self.seq_this_cycle = SEQ_RESET
        self.seq_last_cycle = SEQ_RESET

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
        return not (any(self.skid) or any(self.buffer) or any(self.fill_buffer))

    # One cycle

    def step(self, now):
        """Check the sample of one cycle, given every port value in that cycle."""
        self.cycle = now["cycle"]
        if now["in_reset"]:
            self.step_reset(now)
            return
        self.since_reset += 1
        self.seq_last_cycle, self.seq_this_cycle = self.seq_this_cycle, self.seq_next_cycle
        self.seq_next_cycle = now["fence_next_seq"]
        if self.since_reset == 1:
            self.first_cycle(now)
        else:
            self.snapshot()
            self.resolve_misses(self.prev, now)
            self.resolve_fills(self.prev, now)
            self.check_aged(self.prev, now)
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
                if miss_home(msg) != miss.home:
                    self.counts["wrong_home"] += 1
                    self.error(f"L1 {l1} handed over miss ID {miss_id(msg):#x} with home slice {miss_home(msg)}, "
                               f"the fold of VPN {miss_vpn(msg):#x} gives slice {miss.home}")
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
        """Match the fills presented to the L1s in this cycle with the heads of the cycle before."""
        p = prev["cycle"]
        c = now["cycle"]

        # Heads of the fill buffers in the cycle before
        heads = {}
        for s in range(self.num_slices):
            if self.fill_buffer[s]:
                head = self.fill_buffer[s][0]
                if head.head_since is None:
                    head.head_since = p
                heads.setdefault(head.l1, []).append(head)

        # Match each presented fill with a head addressed to its L1
        left = [False] * self.num_slices
        for l1 in range(self.num_l1):
            group = heads.get(l1, [])
            if len(group) > 1:
                self.counts["fill_collisions"] += 1
            if not now["l1_fill_valid"] >> l1 & 1:
                if group:
                    self.error(f"L1 {l1} took none of the fill heads of slices {[fill.slice for fill in group]} "
                               f"in cycle {p}")
                continue
            msg = now["l1_fill_msg"][l1]
            winner = next((fill for fill in group if fill.msg == msg), None)
            if winner is None:
                self.stray_fill(l1, msg, p)
                continue
            left[winner.slice] = True
            self.fill_buffer[winner.slice].pop(0)
            for loser in group:
                if loser is winner:
                    continue
                self.counts["fill_lost"] += 1
                if winner.slice in loser.passed:
                    self.error(f"the fill head of slice {loser.slice} to L1 {l1} lost the round robin twice to "
                               f"slice {winner.slice}")
                loser.passed.add(winner.slice)
            self.arrive(winner, c)

        # Check fill_ready of the cycle before against the entries held then
        if self.since_reset > 2:
            for s in range(self.num_slices):
                held = len(self.fill_buffer[s]) + int(left[s])
                ready = prev["sl_fill_ready"] >> s & 1
                if held < FILL_BUFFER_DEPTH and not ready:
                    self.error(f"fill_ready of slice {s} is low in cycle {p} with {held} of {FILL_BUFFER_DEPTH} "
                               f"fill buffer entries held")
                if held == FILL_BUFFER_DEPTH and not left[s] and ready:
                    self.error(f"fill_ready of slice {s} is high in cycle {p} with both fill buffer entries held "
                               f"and the head not leaving")
                if held == FILL_BUFFER_DEPTH and not ready:
                    self.counts["fill_full"] += 1
                if held == FILL_BUFFER_DEPTH and left[s]:
                    self.counts["fill_full_leaving_ready" if ready else "fill_full_leaving_low"] += 1

        # Take the fills handed over in the cycle before into their buffers
        for s in range(self.num_slices):
            if prev["sl_fill_valid"] >> s & 1 and prev["sl_fill_ready"] >> s & 1:
                msg = prev["sl_fill_msg"][s]
                fill = Fill(msg, s, fill_l1(msg), p)
                fill.behind_other = bool(self.fill_buffer[s])
                if fill.behind_other:
                    self.counts["fill_behind"] += 1
                self.fill_buffer[s].append(fill)
                self.in_flight_fills.append(fill)
                self.counts["fills"] += 1
                if len(self.fill_buffer[s]) > FILL_BUFFER_DEPTH:
                    self.error(f"slice {s} handed over fill ID {fill_id(msg):#x} into a fill buffer that holds "
                               f"{len(self.fill_buffer[s]) - 1} fills")

    def stray_fill(self, l1, msg, cycle):
        for s in range(self.num_slices):
            for fill in self.fill_buffer[s]:
                if fill.msg != msg:
                    continue
                self.error(f"fill ID {fill_id(msg):#x} of slice {s} reached L1 {l1} from behind the head of its "
                           f"fill buffer, ID {fill_id(self.fill_buffer[s][0].msg):#x}, or before its minimum "
                           f"delay (handed over in cycle {fill.handed})")
                self.fill_buffer[s].remove(fill)
                self.retire(fill)
                return
            for fill in self.fill_buffer[s]:
                if fill.l1 == l1 and fill_id(fill.msg) == fill_id(msg):
                    self.error(f"L1 {l1} was presented fill ID {fill_id(msg):#x} {msg:#x}, slice {s} sent "
                               f"{fill.msg:#x}")
                    self.fill_buffer[s].remove(fill)
                    self.retire(fill)
                    return
        self.error(f"L1 {l1} was presented fill ID {fill_id(msg):#x} that no fill buffer head held in cycle "
                   f"{cycle}: lost, duplicated, altered or sent to the wrong L1")

    def arrive(self, fill, cycle):
        self.retire(fill)
        wait = cycle - fill.handed
        self.counts["worst_fill"] = max(self.counts["worst_fill"], wait)
        if wait > FILL_MIN_DELAY:
            self.counts["fill_waits"] += 1
        if wait < FILL_MIN_DELAY:
            self.error(f"fill ID {fill_id(fill.msg):#x} of slice {fill.slice} reached L1 {fill.l1} {wait} cycles "
                       f"after its handover, fewer than {FILL_MIN_DELAY}")
        if not fill.late and wait > fill_worst_delay(self.num_slices):
            self.error(f"fill ID {fill_id(fill.msg):#x} of slice {fill.slice} reached L1 {fill.l1} {wait} cycles "
                       f"after its handover, more than {fill_worst_delay(self.num_slices)}")
        if not fill.late and cycle - fill.head_since > self.num_slices:
            self.error(f"fill ID {fill_id(fill.msg):#x} of slice {fill.slice} left the head of its fill buffer "
                       f"{cycle - fill.head_since - 1} cycles after it got there, more than {self.num_slices - 1}")

    def retire(self, fill):
        if fill in self.in_flight_fills:
            self.in_flight_fills.remove(fill)

    # Bounded waits

    def check_waits(self, now):
        c = now["cycle"]
        fill_limit = fill_worst_delay(self.num_slices)
        for fill in self.in_flight_fills:
            if fill.late:
                continue
            head_late = fill.head_since is not None and c + 1 - fill.head_since > self.num_slices
            if c + 1 - fill.handed > fill_limit or head_late:
                fill.late = True
                self.error(f"fill ID {fill_id(fill.msg):#x} handed over by slice {fill.slice} in cycle "
                           f"{fill.handed} (head since {fill.head_since}) is not at L1 {fill.l1} in cycle {c}, so "
                           f"it cannot arrive within {fill_limit} cycles of the handover and {self.num_slices} "
                           f"of reaching the head")
        miss_limit = miss_worst_delay(self.num_l1)
        for miss in self.in_flight_misses:
            if miss.ready_run and c - miss.handed > miss_limit and not getattr(miss, "late", False):
                miss.late = True
                self.error(f"miss ID {miss_id(miss.msg):#x} of L1 {miss.l1} handed over in cycle {miss.handed} "
                           f"is not taken by slice {miss.home} after {miss_limit} cycles of miss_ready")

    # Aged flag

    def check_aged(self, prev, now):
        next_seq = self.seq_last_cycle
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
        for s, entries in enumerate(self.fill_buffer_before):
            for fill in entries:
                count = field(fill.msg, FILL_SEQ_LSB, SEQ_W)
                if fill_aged(next_seq, count):
                    old.append(("fill buffer", s, count))
                    self.aged_fills.add(fill.msg)
                    self.counts["fill_aged_cycles"] += 1
        if old:
            self.counts["aged_cycles"] += 1

        # Compare the flag with the entries of AGED_DELAY cycles before, or with none after reset
        expected, cycle, seq, entries = self.aged_due.pop(0)
        self.aged_due.append((int(bool(old)), prev["cycle"], next_seq, old))
        if now["miss_aged"] != expected:
            source = "from reset" if cycle is None else f"from cycle {cycle}, fence number {seq} and aged entries {entries}"
            self.error(f"miss_aged is {now['miss_aged']}, expected {expected} {source}")

    def snapshot(self):
        """Record the skid registers and buffers of the current cycle for the aged check of the next."""
        self.skid_before = list(self.skid)
        self.buffer_before = [list(entries) for entries in self.buffer]
        self.fill_buffer_before = [list(entries) for entries in self.fill_buffer]
