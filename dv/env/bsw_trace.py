"""Miss tracer at the unit boundaries of the top level"""

import os

from .bsw_pins import read_int

ID_W = 6
VPN_W = 38
ENTRY_W = 4
KIND_NAMES = {0: "entry", 1: "fault", 2: "retry"}
WIRES = (
    "obs_l1_miss_valid", "obs_l1_miss_ready", "obs_l1_miss_id", "obs_l1_miss_vpn", "obs_l1_fill_valid",
    "obs_l1_fill_id", "obs_l1_fill_kind", "obs_sl_miss_valid", "obs_sl_miss_ready", "obs_sl_miss_id",
    "obs_sl_fill_fire", "obs_sl_fill_id", "obs_sl_fill_kind", "obs_park_push", "obs_park_pop", "obs_mshr_alloc",
    "obs_p3_id", "obs_park_head_id", "obs_park_count", "obs_mshr_free", "obs_walk_issue", "obs_walk_issue_id",
    "obs_walk_issue_entry", "obs_walk_done", "obs_walk_done_entry", "obs_eng_idle", "obs_read_fire",
    "obs_read_atomic", "obs_read_done", "obs_ac_lost", "obs_fence_start", "obs_fence_finish",
)


def tracing():
    """Tell whether BSW_MISS_TRACE asks for the miss tracer."""
    return os.environ.get("BSW_MISS_TRACE", "0") not in ("", "0")


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Event:
    def __init__(self, edge, kind, miss=None, unit=None, **detail):
        self.edge = edge
        self.kind = kind
        self.miss = miss
        self.unit = unit
        self.detail = detail

    def __repr__(self):
        extra = " ".join(f"{key} {value}" for key, value in self.detail.items())
        return f"{self.edge} {self.kind} miss {self.miss} unit {self.unit} {extra}".rstrip()


class MissTracer:
    """Records, from the testbench's observation wires, when each miss crosses each unit boundary.

    A miss is named by its L1 miss ID (L1 index and slot). Reads, lost compares and walk ends
    are charged to the miss that leads the walk in that engine.
    """

    def __init__(self, dut, cfg):
        self.dut = dut
        self.num_l1 = cfg.num_l1
        self.num_slices = cfg.num_slices
        self.num_walk = cfg.num_walk
        self.events = []
        self.fence_starts = [[] for _ in range(self.num_slices)]
        self.fence_finishes = [[] for _ in range(self.num_slices)]
        self.l1_waiting = [None] * self.num_l1
        self.slice_waiting = [None] * self.num_slices
        self.engine_miss = {}
        self.engine_read = {}
        self.entry_miss = {}
        self.idle_changes = [[(0, 0)] for _ in range(self.num_slices)]
        self.handles = {name: getattr(dut, name) for name in WIRES}

    def read(self, name):
        return read_int(self.handles[name])

    def add(self, edge, kind, miss=None, unit=None, **detail):
        self.events.append(Event(edge, kind, miss, unit, **detail))

    def on_reset(self, edge):
        self.add(edge, "reset")
        self.l1_waiting = [None] * self.num_l1
        self.slice_waiting = [None] * self.num_slices
        self.engine_miss = {}
        self.engine_read = {}
        self.entry_miss = {}

    def edge(self, edge):
        self.sample_l1(edge)
        self.sample_slices(edge)

    def sample_l1(self, edge):
        valid = self.read("obs_l1_miss_valid")
        ready = self.read("obs_l1_miss_ready")
        if valid:
            ids = self.read("obs_l1_miss_id")
            vpns = self.read("obs_l1_miss_vpn")
            for l1 in range(self.num_l1):
                if not (valid >> l1) & 1:
                    self.l1_waiting[l1] = None
                    continue
                if self.l1_waiting[l1] is None:
                    self.l1_waiting[l1] = edge
                if (ready >> l1) & 1:
                    self.add(edge, "l1_miss", field(ids, l1, ID_W), l1, vpn=field(vpns, l1, VPN_W),
                             held=edge - self.l1_waiting[l1])
                    self.l1_waiting[l1] = None
        else:
            self.l1_waiting = [None] * self.num_l1
        fills = self.read("obs_l1_fill_valid")
        if fills:
            ids = self.read("obs_l1_fill_id")
            kinds = self.read("obs_l1_fill_kind")
            for l1 in range(self.num_l1):
                if (fills >> l1) & 1:
                    self.add(edge, "l1_fill", field(ids, l1, ID_W), l1, fill=KIND_NAMES.get(field(kinds, l1, 2)))

    def sample_slices(self, edge):
        valid = self.read("obs_sl_miss_valid")
        ready = self.read("obs_sl_miss_ready")
        ids = self.read("obs_sl_miss_id") if valid else 0
        for index in range(self.num_slices):
            if not (valid >> index) & 1:
                self.slice_waiting[index] = None
                continue
            if self.slice_waiting[index] is None:
                self.slice_waiting[index] = edge
            if (ready >> index) & 1:
                self.add(edge, "slice_in", field(ids, index, ID_W), index, held=edge - self.slice_waiting[index])
                self.slice_waiting[index] = None

        push = self.read("obs_park_push")
        pop = self.read("obs_park_pop")
        alloc = self.read("obs_mshr_alloc")
        if push or pop or alloc:
            p3 = self.read("obs_p3_id")
            head = self.read("obs_park_head_id")
            count = self.read("obs_park_count")
            free = self.read("obs_mshr_free")
            for index in range(self.num_slices):
                state = dict(parked=field(count, index, 3), free=field(free, index, 5))
                if (push >> index) & 1:
                    self.add(edge, "park", field(p3, index, ID_W), index, **state)
                if (pop >> index) & 1:
                    self.add(edge, "unpark", field(head, index, ID_W), index, **state)
                if (alloc >> index) & 1:
                    self.add(edge, "alloc", field(p3, index, ID_W), index, **state)

        idle = self.read("obs_eng_idle")
        for index in range(self.num_slices):
            count = bin(field(idle, index, self.num_walk)).count("1")
            if count != self.idle_changes[index][-1][1]:
                self.idle_changes[index].append((edge, count))

        issue = self.read("obs_walk_issue")
        if issue:
            ids = self.read("obs_walk_issue_id")
            entries = self.read("obs_walk_issue_entry")
            for index in range(self.num_slices):
                if not (issue >> index) & 1:
                    continue
                free = field(idle, index, self.num_walk)
                engine = (free & -free).bit_length() - 1
                miss = field(ids, index, ID_W)
                entry = field(entries, index, ENTRY_W)
                self.engine_miss[(index, engine)] = miss
                self.entry_miss[(index, entry)] = miss
                self.add(edge, "walk", miss, index, engine=engine, entry=entry)

        fire = self.read("obs_read_fire")
        done = self.read("obs_read_done")
        lost = self.read("obs_ac_lost")
        if fire or done or lost:
            atomic = self.read("obs_read_atomic")
            for index in range(self.num_slices):
                for engine in range(self.num_walk):
                    bit = index * self.num_walk + engine
                    key = (index, engine)
                    miss = self.engine_miss.get(key)
                    if (done >> bit) & 1 and key in self.engine_read:
                        start, was_atomic = self.engine_read.pop(key)
                        self.add(edge, "read_done", miss, index, engine=engine, took=edge - start,
                                 atomic=was_atomic)
                    if (fire >> bit) & 1:
                        self.engine_read[key] = (edge, (atomic >> bit) & 1)
                    if (lost >> bit) & 1:
                        self.add(edge, "ac_lost", miss, index, engine=engine)

        walk_done = self.read("obs_walk_done")
        if walk_done:
            entries = self.read("obs_walk_done_entry")
            for index in range(self.num_slices):
                if (walk_done >> index) & 1:
                    entry = field(entries, index, ENTRY_W)
                    self.add(edge, "walk_done", self.entry_miss.get((index, entry)), index, entry=entry)

        out = self.read("obs_sl_fill_fire")
        if out:
            ids = self.read("obs_sl_fill_id")
            kinds = self.read("obs_sl_fill_kind")
            for index in range(self.num_slices):
                if (out >> index) & 1:
                    self.add(edge, "slice_out", field(ids, index, ID_W), index,
                             fill=KIND_NAMES.get(field(kinds, index, 2)))

        starts = self.read("obs_fence_start")
        finishes = self.read("obs_fence_finish")
        for index in range(self.num_slices):
            if (starts >> index) & 1:
                self.fence_starts[index].append(edge)
            if (finishes >> index) & 1:
                self.fence_finishes[index].append(edge)

    def idle_engine_cycles(self, index, first, last):
        """Return the engine cycles of a slice left idle from edge first up to edge last."""
        total = 0
        changes = self.idle_changes[index] + [(last, 0)]
        for (edge, count), (next_edge, _) in zip(changes, changes[1:]):
            low = max(edge, first)
            high = min(next_edge, last)
            if high > low:
                total += (high - low) * count
        return total

    # Breakdown of one request

    def breakdown(self, item, fences=()):
        """Return the request's timeline and its time by stage as text lines.

        fences lists the accepted fences as (acceptance edge, done edge, text), so each try shows
        those that were not done when it began and were accepted before it ended.
        """
        lines = [f"request {item}: accepted at edge {item.accept_edge}, response valid at {item.valid_edge}, "
                 f"{item.latency} cycles"]
        vpn = (item.va >> 12) & ((1 << VPN_W) - 1)
        first = next((event for event in self.events if event.kind == "l1_miss" and event.unit == item.port
                      and item.accept_edge <= event.edge <= item.valid_edge and event.detail["vpn"] == vpn), None)
        if first is None:
            return lines + ["  no miss left its L1 for this request"]
        mine = [event for event in self.events if first.edge <= event.edge <= item.valid_edge
                and (event.miss == first.miss or event.kind == "reset")]
        stages = {}

        def charge(name, cycles):
            stages[name] = stages.get(name, 0) + cycles

        charge("L1 lookup and wait for a miss slot", first.edge - item.accept_edge)
        lines.append(f"  edge {first.edge:>7} +{first.edge - item.accept_edge:<5} first miss out of L1 {item.port}")
        previous = None
        walks = 0
        for event in mine:
            step = event.edge - (previous.edge if previous else item.accept_edge)
            note = ""
            if previous is not None:
                before = previous.kind
                if event.kind == "read_done":
                    memory = min(event.detail["took"], step)
                    charge("memory reads", memory)
                    charge("walk engine between reads", step - memory)
                elif event.kind == "l1_miss":
                    charge("L1 resend after a retry", step)
                elif event.kind == "slice_in":
                    charge("network and slice miss_ready", step)
                elif before == "park" and event.kind == "unpark":
                    charge("park buffer", step)
                elif before == "alloc" and event.kind == "walk":
                    charge("MSHR walk queue", step)
                elif before == "alloc":
                    charge("MSHR, joined or abandoned", step)
                elif before in ("walk", "read_done", "ac_lost"):
                    charge("walk engine between reads", step)
                elif before in ("walk_done", "slice_out", "l1_fill"):
                    charge("answer path", step)
                else:
                    charge("slice pipeline", step)
            if event.kind == "walk":
                walks += 1
                ahead = [other for other in self.events if other.kind == "walk" and other.unit == event.unit
                         and previous is not None and previous.edge <= other.edge < event.edge]
                note = f", {len(ahead)} walks of other misses issued in the slice meanwhile"
            if event.kind in ("slice_in", "unpark", "walk") and event.unit is not None and previous:
                idle = self.idle_engine_cycles(event.unit, previous.edge, event.edge)
                note += f", {idle} idle engine cycles in the slice meanwhile"
            if event.kind in ("l1_fill", "slice_out") and event.detail.get("fill") == "retry" or \
                    event.kind == "l1_miss" and previous is not None:
                try_start = max([other.edge for other in mine if other.kind == "l1_miss"
                                 and other.edge < event.edge] or [first.edge])
                passed = [f"{text} accepted at edge {accept}" for accept, done, text in fences
                          if accept <= event.edge and (done is None or done >= try_start)]
                if passed:
                    note += f", {len(passed)} fences open during the try: {'; '.join(passed)}"
            text = " ".join(f"{key} {value}" for key, value in event.detail.items())
            lines.append(f"  edge {event.edge:>7} +{step:<5} {event.kind:<9} unit {event.unit} {text}{note}")
            previous = event
        tail = item.valid_edge - previous.edge
        charge("answer path", tail)
        lines.append(f"  edge {item.valid_edge:>7} +{tail:<5} response valid")
        retries = sum(1 for event in mine if event.kind == "l1_fill" and event.detail["fill"] == "retry")
        lost = sum(1 for event in mine if event.kind == "ac_lost")
        lines.append(f"  {retries} retries, {walks} walks led by this miss, {lost} lost AtomicCompares")
        for name, cycles in sorted(stages.items(), key=lambda pair: -pair[1]):
            lines.append(f"  {name}: {cycles} cycles")
        return lines

    def stage_figures(self):
        """Return the largest and mean cycles of each stage over every miss of the run, as text lines."""
        stages = {}
        last = {}

        def record(name, value):
            stages.setdefault(name, []).append(value)

        for event in self.events:
            if event.kind == "reset":
                last = {}
                continue
            key = event.miss
            seen = last.setdefault(key, {})
            if event.kind == "l1_miss":
                record("L1 miss held by the network", event.detail["held"])
                seen.clear()
            elif event.kind == "slice_in" and "l1_miss" in seen:
                record("network, L1 miss to slice accept", event.edge - seen["l1_miss"])
                record("slice accept held by miss_ready", event.detail["held"])
            elif event.kind == "unpark" and "park" in seen:
                record("park buffer, push to pop", event.edge - seen["park"])
            elif event.kind == "alloc" and "slice_in" in seen:
                record("slice accept to MSHR entry", event.edge - seen["slice_in"])
            elif event.kind == "walk" and "alloc" in seen:
                record("MSHR entry to walk start", event.edge - max(seen["alloc"], seen.get("walk_done", 0)))
            elif event.kind == "read_done":
                record("engine read, request to data" + (" (AtomicCompare)" if event.detail["atomic"] else ""),
                       event.detail["took"])
            elif event.kind == "slice_out" and "walk_done" in seen:
                record("walk end to slice answer", event.edge - seen["walk_done"])
            elif event.kind == "l1_fill" and "slice_out" in seen:
                record("slice answer to L1 fill", event.edge - seen["slice_out"])
            seen[event.kind] = event.edge
        for index in range(self.num_slices):
            finishes = iter(self.fence_finishes[index])
            finish = next(finishes, None)
            for start in self.fence_starts[index]:
                while finish is not None and finish < start:
                    finish = next(finishes, None)
                if finish is None:
                    break
                record("slice fence, start to finish", finish - start)
        return [f"{name}: {len(values)} times, largest {max(values)}, mean {sum(values) / len(values):.1f} cycles"
                for name, values in stages.items()]


def attach(env):
    """Start a tracer on the environment's edge hooks when BSW_MISS_TRACE is set, and return it."""
    if not tracing():
        return None
    tracer = MissTracer(env.pins.dut, env.cfg)
    env.pins.edge_hooks.append(tracer.edge)
    env.pins.reset_listeners.append(tracer)
    return tracer
