"""Slice pipeline testbench: bsw_l2 and bsw_mshr against a walker model and the slice model"""

import os
import random
import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import slice_model as sm  # noqa: E402
from bsw_defines import NARROW, narrow_build  # noqa: E402
from bsw_runner import stimulus_seed  # noqa: E402
from slice_model import (ACC_EXEC, ACC_READ, ACC_WRITE, FILL, FMSG, KIND_ENTRY, KIND_FAULT,  # noqa: E402
                         KIND_RETRY, MISS, PRIV_S, PRIV_U, SIZE_1G, SIZE_2M, SIZE_4K, SIZE_64K, SIZE_512G,
                         SIZE_BITS, Page, PageMap, Scoreboard, fence_may_retry, guest_cause, page_cause, qualify,
                         walk_covered)

PARAMS = dict(L2_ROWS=16, L2_WAYS=4, L2_CAM=8, MSHR_ENTRIES=4)
NUM_WALK = 2
MAX_FENCES = 4


def value(handle):
    raw = handle.value
    try:
        return raw.to_unsigned()
    except AttributeError:
        return int(raw)


class Context:
    """Translation context of one simulated hart."""

    def __init__(self, space, virt, vmid, asid, s1_adue=0, s2_adue=0):
        self.fields = dict(space=space, virt=virt, vmid=vmid, asid=asid, s1_mode=1,
                           s2_mode=1 if virt else 0, s1_ppn=0x1000 + 16 * asid + space,
                           s2_ppn=0x2000 + vmid if virt else 0, s1_adue=s1_adue, s2_adue=s2_adue,
                           s1_pbmte=1, s2_pbmte=1)


class Walker:
    """Walk engines that read the page map when the walk ends."""

    def __init__(self, bench):
        self.bench = bench
        self.engines = []
        self.results = []
        self.min_delay = 4
        self.max_delay = 40
        self.nocache_rate = 0.1
        self.count = NUM_WALK
        self.judge_presented = True
        self.fixed = {}
        self.walked = []
        self.taken = []

    def ready(self, judging):
        return len(self.engines) < self.count and not judging

    def accept(self, word, now, stamp):
        index = word & ((1 << sm.MSHR_FIELD_W) - 1)
        req = MISS.unpack(word >> sm.MSHR_FIELD_W)
        freed = self.bench.retired_at.get(req["s1_ppn"])
        if freed is not None and now > freed:
            self.bench.board._error(f"cycle {now}: walk of vpn {req['vpn']:#x} from root {req['s1_ppn']:#x}, "
                                    f"freed by the fence that finished in cycle {freed}")
        self.walked.append(req["vpn"])
        delay = self.fixed.get(req["vpn"], self.bench.rng.randint(self.min_delay, self.max_delay))
        self.engines.append(dict(index=index, req=req, end=now + delay, stamp=stamp, abandoned=False))

    def judge(self, fence):
        for walk in self.engines + self.results:
            # Like bsw_walk, judge a presented result too unless told to hold it
            if walk["abandoned"] or (walk.get("shown") and not self.judge_presented):
                continue
            if walk_covered(fence, walk["req"]) or self.leaf_covered(fence, walk):
                walk["abandoned"] = True
            else:
                walk["stamp"] = fence["seq"]

    def leaf_covered(self, fence, walk):
        """Like bsw_walk, judge a finished walk also by the region of its leaf, which can exceed 1 GiB."""
        fill = walk.get("fill")
        if fill is None or fill["kind"] != KIND_ENTRY or not fence_may_retry(fence, walk["req"]):
            return False
        if not fence["use_addr"] or fence["gstage"]:
            return False
        span = SIZE_BITS[max(fill["size"], fill["vs_size"])]
        return (fence["vpn"] >> span) == (walk["req"]["vpn"] >> span)

    def step(self, now):
        for walk in [w for w in self.engines if w["end"] <= now]:
            self.engines.remove(walk)
            walk["fill"] = self._result(walk, now)
            self.results.append(walk)

    def _result(self, walk, now):
        req = walk["req"]
        if walk["abandoned"]:
            return dict(kind=KIND_RETRY)
        page = self.bench.pages.current(req)
        if page is None:
            return dict(kind=KIND_FAULT, cause=page_cause(req["acc"]))
        outcome = qualify(req, page.perms, page.s2)
        if outcome == "deny1":
            return dict(kind=KIND_FAULT, cause=page_cause(req["acc"]))
        if outcome == "deny2":
            return dict(kind=KIND_FAULT, cause=guest_cause(req["acc"]), gpa=req["vpn"] << 12)
        if outcome == "walk":
            page = self.bench.update_ad(page, req, now)
        fields = page.fill_fields(req["vpn"])
        fields.update(kind=KIND_ENTRY, nocache=int(self.bench.rng.random() < self.nocache_rate))
        return fields

    def head(self, now):
        if not self.results:
            return None
        walk = self.results[0]
        walk["shown"] = True
        walk.setdefault("shown_at", now)
        fill = dict(walk["fill"])
        if walk["abandoned"]:
            fill = dict(kind=KIND_RETRY)
        fill["seq"] = walk["stamp"]
        word = (FILL.pack(**fill) << sm.MSHR_FIELD_W) | walk["index"]
        return word

    def pop(self, now):
        walk = self.results.pop(0)
        self.taken.append(dict(key=sm.walk_key(walk["req"]), stamp=walk["stamp"], shown_at=walk["shown_at"],
                               taken_at=now))


class SliceBench:
    """Drives the slice ports cycle by cycle from the falling edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.seed = stimulus_seed(seed)
        self.log.info(f"slice bench with stimulus seed {self.seed}")
        self.rng = random.Random(self.seed)
        self.pages = PageMap()
        self.board = Scoreboard(self.pages, self.log)
        self.walker = Walker(self)
        self.cycle = 0
        self.misses = []
        self.fences = []
        self.next_seq = 1
        self.unacked = []
        self.finished = 0
        self.started = []
        self.accepted = 0
        self.hits = 0
        self.l2_misses = 0
        self.fill_ready_rate = 0.8
        self.free_ids = list(range(64))
        self.rng.shuffle(self.free_ids)
        self.accept_count = {}
        self.in_reset = True
        self.errors = self.board.errors
        self.start_pending = None
        self.judge_msg = None
        self.stopped = False
        self.resend = True
        self.resends = []
        self.ahead_rate = 0.0
        self.last_sent_seq = 0
        self.last_latency = None
        self.retire_seq = {}
        self.retired_at = {}
        self.resent = 0
        self.answer_log = []
        self.accept_log = []
        self.old_answers = []

    # Stimulus helpers
    def send_miss(self, ctx, vpn, acc=ACC_READ, priv=PRIV_S, **extra):
        if not self.free_ids or len(self.misses) > 8:
            return False
        req = dict(ctx.fields)
        req.update(id=self.free_ids.pop(), vpn=vpn, acc=acc, priv=priv, sum=0, mxr=0, vsum=0, vmxr=0,
                   hlvx=0, seq=self.finished, ctx=ctx)
        if self.rng.random() < self.ahead_rate:
            req["seq"] = self.last_sent_seq
        req.update(extra)
        self.misses.append(req)
        return True

    def retire_root(self, ctx, new_root):
        """Give the context a new root; the next fence sent frees the old one."""
        old = ctx.fields["s1_ppn"]
        ctx.fields["s1_ppn"] = new_root
        self.retire_seq[old] = (self.next_seq + len(self.fences)) % sm.SEQ_MOD

    def send_fence(self, **fields):
        fence = dict(nop=0, virt=0, gstage=0, use_addr=0, vpn=0, use_asid=0, asid=0, all_vmid=0, vmid=0,
                     type=0, hart=0, bcast=0)
        fence.update(fields)
        self.fences.append(fence)

    def map_page(self, ctx, vpn, size, ppn, glob=False, **extra):
        fields = ctx.fields
        return self.pages.add(Page(fields["space"], fields["virt"], fields["vmid"], fields["asid"], glob, vpn,
                                   size, ppn, born=self.cycle, **extra))

    def remap(self, page, ppn=None, perms=None):
        self.pages.remove(page, self.cycle)
        new = Page(page.space, page.virt, page.vmid, page.asid, page.glob, page.vpn, page.size,
                   page.ppn + 0x100 if ppn is None else ppn, vs_size=page.vs_size,
                   perms=dict(page.perms, **(perms or {})), s2_perms=page.s2 if page.virt else None,
                   pbmt=page.pbmt, born=self.cycle)
        return self.pages.add(new)

    def unmap(self, page):
        self.pages.remove(page, self.cycle)

    def update_ad(self, page, req, now):
        self.pages.remove(page, now)
        perms = dict(page.perms, a=1)
        s2 = dict(page.s2)
        if req["acc"] == ACC_WRITE:
            perms["d"] = 1
            if page.virt:
                s2["d"] = 1
        new = Page(page.space, page.virt, page.vmid, page.asid, page.glob, page.vpn, page.size, page.ppn,
                   vs_size=page.vs_size, perms=perms, s2_perms=s2 if page.virt else None, pbmt=page.pbmt,
                   born=now)
        return self.pages.add(new)

    # Cycle loop
    def drive_idle(self):
        dut = self.dut
        dut.miss_valid.value = 0
        dut.miss_msg.value = 0
        dut.fill_ready.value = 0
        dut.fence_valid.value = 0
        dut.fence_msg.value = 0
        dut.walk_req_ready.value = 0
        dut.walk_rsp_valid.value = 0
        dut.walk_rsp_msg.value = 0

    async def run(self):
        dut = self.dut
        while not self.stopped:
            await FallingEdge(dut.clk)
            if self.stopped:
                break
            self.cycle += 1
            if self.in_reset:
                self.judge_msg = None
                self.drive_idle()
                continue
            self.step()

    def step(self):
        dut, now = self.dut, self.cycle
        sf_start = value(dut.sf_start_valid)
        sf_finish = value(dut.sf_finish_valid)
        sf_seq = value(dut.sf_seq)
        sf_msg = FMSG.unpack(value(dut.sf_msg)) if (sf_start or sf_finish) else None

        # Fence events
        if sf_start:
            self.started.append((sf_msg["seq"], now))
            self.start_pending = (sf_msg["seq"], now)
        if sf_finish:
            if self.start_pending is None or self.start_pending[0] != sf_msg["seq"]:
                self.board._error(f"cycle {now}: finish of fence {sf_msg['seq']} without its start")
            elif now - self.start_pending[1] < 2:
                self.board._error(f"cycle {now}: fence {sf_msg['seq']} finished {now - self.start_pending[1]} "
                                  "cycles after its start")
            self.start_pending = None
            for root, seq in self.retire_seq.items():
                if seq == sf_msg["seq"]:
                    self.retired_at[root] = now
        if value(dut.fence_ack):
            if not self.unacked:
                self.board._error(f"cycle {now}: acknowledgment with no fence outstanding")
            else:
                seq = self.unacked.pop(0)
                if sf_seq != seq:
                    self.board._error(f"cycle {now}: ack of fence {seq} with finished count {sf_seq}")
                self.finished = seq
        if value(dut.cnt_l2_hit):
            self.hits += 1
        if value(dut.cnt_l2_miss):
            self.l2_misses += 1
        if value(dut.cnt_l2_hit) and value(dut.cnt_l2_miss):
            self.board._error(f"cycle {now}: hit and miss counted in one cycle")

        # Walker, which judges a finish in the cycle after it like bsw_walk
        judge_msg, self.judge_msg = self.judge_msg, (sf_msg if sf_finish else None)
        if judge_msg is not None:
            self.walker.judge(judge_msg)
        self.walker.step(now)
        walk_req_ready = self.walker.ready(judge_msg is not None)
        dut.walk_req_ready.value = int(walk_req_ready)
        if walk_req_ready and value(dut.walk_req_valid):
            self.walker.accept(value(dut.walk_req_msg), now, sf_seq)
        head = self.walker.head(now)
        dut.walk_rsp_valid.value = int(head is not None)
        dut.walk_rsp_msg.value = head or 0
        if head is not None and value(dut.walk_rsp_ready):
            self.walker.pop(now)

        # Resend a retried miss once this L1 has applied the fence that retried it. The check runs before the
        # answers, so a miss is resent from the cycle after its fill is taken, when its ID is no longer open.
        for wait_seq, req in list(self.resends):
            if ((self.finished - wait_seq) % sm.SEQ_MOD) < sm.SEQ_MOD // 2:
                self.resends.remove((wait_seq, req))
                again = dict(req, seq=self.finished, retries=req.get("retries", 0) + 1)
                again.update(req["ctx"].fields)
                self.misses.append(again)

        # Answers
        fill_ready = self.rng.random() < self.fill_ready_rate
        dut.fill_ready.value = int(fill_ready)
        if fill_ready and value(dut.fill_valid):
            fill = FILL.unpack(value(dut.fill_msg))
            req, sent_at = self.board.outstanding.get(fill["id"], (None, 0))
            verdict = self.check_stamp(fill, req, sent_at, now)
            self.last_latency = now - sent_at
            self.board.answer(fill, now, horizon=self.l1_count(req) if verdict == "used" else None)
            self.answer_log.append((now, req, fill))
            if (fill["kind"] == KIND_RETRY or verdict == "dropped") and req is not None and self.resend:
                self.resends.append((fill["seq"], req))
                self.resent += 1
            else:
                self.free_ids.append(fill["id"])

        # Misses, each held until the fence of its number has been broadcast, as an L1 applies it only after
        if self.misses and not self.ahead_of_broadcast(self.misses[0]):
            req = self.misses[0]
            dut.miss_valid.value = 1
            dut.miss_msg.value = MISS.pack(**{name: req[name] for name, _, _ in MISS.fields})
            if value(dut.miss_ready):
                self.misses.pop(0)
                self.board.sent(req, now)
                self.accept_log.append((req["id"], req, now))
                self.accept_count[req["id"]] = req["seq"]
                self.accepted += 1
        else:
            dut.miss_valid.value = 0

        # Fences, at most four outstanding, held while a miss is starving
        starving = any(req.get("retries", 0) >= sm.D["BSW_RETRY_LIMIT"] for req in self.misses) or any(
            req.get("retries", 0) >= sm.D["BSW_RETRY_LIMIT"] for req, _ in self.board.outstanding.values())
        if self.fences and len(self.unacked) < MAX_FENCES and not starving:
            fence = self.fences.pop(0)
            fence["seq"] = self.next_seq
            self.next_seq = (self.next_seq + 1) % sm.SEQ_MOD
            dut.fence_valid.value = 1
            dut.fence_msg.value = FMSG.pack(**fence)
            self.board.fence_sent(fence, now)
            self.last_sent_seq = fence["seq"]
            self.unacked.append(fence["seq"])
        else:
            dut.fence_valid.value = 0

    def ahead_of_broadcast(self, req):
        lead = (req["seq"] - self.last_sent_seq) % sm.SEQ_MOD
        return 0 < lead < sm.SEQ_MOD // 2

    def l1_count(self, req):
        """The L1 model's applied count: the later of the miss's own number and the last acknowledged fence."""
        if req is None:
            return None
        ahead = (req["seq"] - self.finished) % sm.SEQ_MOD
        return req["seq"] if 0 < ahead < sm.SEQ_MOD // 2 else self.finished

    def check_stamp(self, fill, req, sent_at, now):
        """Check an answer's stamp against its miss's number. Return None for an answer stamped at or after it,
        else what the L1 does with the fill, "used" or "dropped".

        Only a miss that joined a walk whose result was shown and not yet taken can get a stamp older than its
        own number: the result's, from the end of the walk. The L1 then judges the fill against the fences
        since that stamp, and drops it and sends the miss again when one covers it or more than eight lie
        between."""
        if fill["kind"] == KIND_RETRY or req is None:
            return None
        floor = self.accept_count.get(fill["id"], 0)
        behind = (floor - fill["seq"]) % sm.SEQ_MOD
        if behind == 0 or behind >= sm.SEQ_MOD // 2:
            return None
        key = sm.walk_key(req)
        joined = [result for result in self.walker.taken
                  if result["key"] == key and result["stamp"] == fill["seq"] and
                  result["shown_at"] < result["taken_at"] and sent_at < result["taken_at"] <= now]
        if not joined:
            self.board._error(f"cycle {now}: answer to ID {fill['id']} stamped {fill['seq']}, older than the "
                              f"count {floor} at acceptance, and no walk result it could join carries that stamp")
            return None

        # Judge the fill as the L1 does
        count = self.l1_count(req)
        gap = (count - fill["seq"]) % sm.SEQ_MOD
        between = [fence for seq, (fence, _) in self.board.fences.items()
                   if 0 < (seq - fill["seq"]) % sm.SEQ_MOD <= gap]
        covered = sorted(fence["seq"] for fence in between if sm.fence_covers_fill(fence, fill, req))
        verdict = "dropped" if gap > sm.L1_FENCE_HISTORY or covered else "used"
        self.log.info(f"cycle {now}: ID {fill['id']} answered with stamp {fill['seq']}, {behind} behind its "
                      f"number and {gap} behind the L1 count, covered by {covered}: {verdict}")
        self.old_answers.append((now, req, fill, verdict))
        return verdict

    # Phases
    async def start(self):
        dut = self.dut
        self.drive_idle()

        # Drop reset before the first clock edge, so the flops leave their random state asynchronously
        dut.rst_n.value = 1
        await Timer(2500, unit="ps")
        dut.rst_n.value = 0
        await Timer(2500, unit="ps")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        cocotb.start_soon(self.run())
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def drain(self, limit=3000):
        for _ in range(limit):
            if not self.misses and not self.board.outstanding and not self.fences and not self.unacked \
                    and not self.resends:
                break
            await FallingEdge(self.dut.clk)
        assert not self.board.outstanding, f"{len(self.board.outstanding)} misses never answered"
        assert not self.unacked, f"fences {self.unacked} never acknowledged"

    def finish(self, name):
        self.log.info(f"{name}: {self.accepted} misses, {self.board.counts}, L2 hits {self.hits}, "
                      f"L2 misses {self.l2_misses}, fences {self.next_seq - 1}, resent {self.resent}")
        assert self.hits + self.l2_misses == self.accepted, \
            f"counters saw {self.hits + self.l2_misses} misses, {self.accepted} accepted"
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def hold_walks(bench, vpns, ends):
    """Wait until the walks of vpns are accepted, then end each one in its given cycle."""
    for _ in range(100):
        engines = {walk["req"]["vpn"]: walk for walk in bench.walker.engines}
        if all(vpn in engines for vpn in vpns):
            break
        await bench.cycles(1)
    else:
        raise AssertionError(f"walks of {[hex(v) for v in vpns]} were not all accepted")
    for vpn, end in zip(vpns, ends):
        engines[vpn]["end"] = end


# Address plan for rows of 16 and 4 ways: 4 KiB pages of one row differ only above VPN bit 4
ROW_STRIDE = 1 << 5
CTX_A = Context(space=0, virt=0, vmid=0, asid=1)
CTX_B = Context(space=0, virt=0, vmid=0, asid=2)
CTX_C = Context(space=1, virt=0, vmid=0, asid=1)
CTX_V = Context(space=0, virt=1, vmid=5, asid=1)
CTX_W = Context(space=0, virt=1, vmid=6, asid=1, s1_adue=1, s2_adue=1)
CONTEXTS = [CTX_A, CTX_B, CTX_C, CTX_V, CTX_W]


def build_map(bench):
    """A mix of every page size, global pages and split V=1 pages."""
    rng = bench.rng
    plan = []
    for ctx in CONTEXTS:
        base = 0x40000 + 0x1000 * ctx.fields["asid"]
        for k in range(6):
            plan.append((ctx, base + k * ROW_STRIDE, SIZE_4K, {}))
        plan.append((ctx, 0x80000 + 0x10 * ctx.fields["asid"], SIZE_64K, {}))
        plan.append((ctx, 0x100000 + 0x200 * ctx.fields["asid"], SIZE_2M, {}))
        plan.append((ctx, 0x4000000 + 0x40000 * ctx.fields["asid"], SIZE_1G, {}))
        if ctx.fields["virt"]:
            plan.append((ctx, 0x200000 + 0x200 * ctx.fields["vmid"], SIZE_4K, dict(vs_size=SIZE_2M)))
            plan.append((ctx, 0x200001 + 0x200 * ctx.fields["vmid"], SIZE_4K, dict(vs_size=SIZE_2M)))
    pages = []
    for ctx, vpn, size, extra in plan:
        perms = dict(u=rng.random() < 0.3, x=rng.random() < 0.3, d=rng.random() < 0.7)
        if ctx.fields["virt"]:
            extra = dict(extra, s2_perms=dict(w=int(rng.random() < 0.8), d=int(rng.random() < 0.8)))
        ppn = rng.randrange(0x1000, 0xFFFFF) << 18
        pages.append(bench.map_page(ctx, vpn, size, ppn, perms=perms, **extra))
    glob = bench.map_page(CTX_A, 0x60000, SIZE_4K, 0x5000000, glob=True)
    pages.append(glob)
    return pages


def random_vpn(bench, pages):
    page = bench.rng.choice(pages)
    span = 1 << sm.SIZE_BITS[page.size]
    if bench.rng.random() < 0.05:
        return page.vpn + span
    return page.vpn + bench.rng.randrange(min(span, 64))


def random_miss(bench, pages):
    page = bench.rng.choice(pages)
    ctx = next((c for c in CONTEXTS if c.fields["space"] == page.space and c.fields["virt"] == page.virt and
                c.fields["vmid"] == page.vmid and (c.fields["asid"] == page.asid or page.glob)), CTX_A)
    if page.glob and bench.rng.random() < 0.5:
        ctx = CTX_B
    span = 1 << sm.SIZE_BITS[page.size]
    vpn = page.vpn + bench.rng.randrange(min(span, 6))
    rng = bench.rng
    if rng.random() < 0.15:
        acc = rng.choice([ACC_READ, ACC_WRITE, ACC_EXEC])
        priv = rng.choice([PRIV_S, PRIV_U])
    else:
        acc = ACC_EXEC if page.perms["x"] and rng.random() < 0.3 else rng.choice([ACC_READ, ACC_WRITE])
        priv = PRIV_U if page.perms["u"] else PRIV_S
    bench.send_miss(ctx, vpn, acc, priv)


def covering_fence(bench, page):
    """A fence form chosen at random that covers the page."""
    rng = bench.rng
    vpn = page.region + rng.randrange(1 << page.span) if page.span else page.vpn
    if page.virt:
        form = rng.choice(["addr", "all", "asid", "gvma", "gvma_all"])
        if form == "addr":
            bench.send_fence(virt=1, vmid=page.vmid, use_addr=1, vpn=vpn, type=1)
        elif form == "asid" and not page.glob:
            bench.send_fence(virt=1, vmid=page.vmid, use_asid=1, asid=page.asid, type=1)
        elif form == "gvma":
            bench.send_fence(virt=1, gstage=1, vmid=page.vmid, use_addr=rng.random() < 0.5, vpn=vpn, type=2)
        elif form == "gvma_all":
            bench.send_fence(virt=1, gstage=1, all_vmid=1, type=2)
        else:
            bench.send_fence(virt=1, vmid=page.vmid, type=1)
    else:
        form = rng.choice(["addr", "addr_asid", "all", "asid"])
        if form == "addr":
            bench.send_fence(use_addr=1, vpn=vpn)
        elif form == "addr_asid" and not page.glob:
            bench.send_fence(use_addr=1, vpn=vpn, use_asid=1, asid=page.asid)
        elif form == "asid" and not page.glob:
            bench.send_fence(use_asid=1, asid=page.asid)
        else:
            bench.send_fence()


async def traffic(bench, pages, cycles, miss_rate=0.5, remap_every=150, fence_rate=0.0):
    live = list(pages)
    for cycle in range(cycles):
        if bench.rng.random() < miss_rate and len(bench.misses) < 4:
            random_miss(bench, live)
        if remap_every and cycle % remap_every == remap_every - 1:
            index = bench.rng.randrange(len(live))
            page = live[index]
            live[index] = bench.remap(page, perms=dict(d=int(bench.rng.random() < 0.7)))
            await bench.cycles(bench.rng.randrange(3))
            covering_fence(bench, live[index])
        if fence_rate and bench.rng.random() < fence_rate:
            covering_fence(bench, bench.rng.choice(live))
        if cycle % 500 == 0:
            bench.log.info(f"cycle {bench.cycle}: {bench.accepted} misses accepted, "
                           f"{len(bench.board.outstanding)} outstanding, {len(bench.errors)} errors")
        await bench.cycles(1)
    return live


@cocotb.test()
async def test_random_traffic(dut):
    """Mixed traffic over every page size with remaps, fences and backpressure."""
    bench = SliceBench(dut, 11)
    await bench.start()
    bench.ahead_rate = 0.2
    pages = build_map(bench)
    await traffic(bench, pages, 3000, miss_rate=0.8)
    await bench.drain()
    bench.finish("random traffic")


@cocotb.test()
async def test_miss_first_cycle(dut):
    """A miss presented in the first cycle after reset."""
    bench = SliceBench(dut, 12)
    pages = build_map(bench)
    bench.send_miss(CTX_A, pages[0].vpn)
    await bench.start()
    await bench.drain()
    bench.finish("first cycle")


@cocotb.test()
async def test_hit_latency(dut):
    """An L2 hit on an idle slice is answered four cycles after its miss is accepted."""
    bench = SliceBench(dut, 26)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    for size, vpn in ((SIZE_4K, 0x120000), (SIZE_64K, 0x121000), (SIZE_2M, 0x8000000)):
        bench.map_page(CTX_A, vpn, size, 0x1800000)
        bench.send_miss(CTX_A, vpn)
        await bench.drain()
        await bench.cycles(30)
        hits = bench.hits
        bench.send_miss(CTX_A, vpn)
        await bench.drain()
        bench.log.info(f"size {size}: L2 hit answered {bench.last_latency} cycles after acceptance")
        assert bench.hits == hits + 1, "second miss did not hit the L2"
        assert bench.last_latency == 4, f"L2 hit took {bench.last_latency} cycles"
    bench.finish("hit latency")


@cocotb.test()
async def test_miss_ahead(dut):
    """A miss stamped with a fence the slice has not finished waits for it, even when it would hit."""
    bench = SliceBench(dut, 27)
    await bench.start()
    bench.walker.nocache_rate = 0.0
    page = bench.map_page(CTX_A, 0x130000, SIZE_4K, 0x1900000)
    for round_index in range(8):
        bench.send_miss(CTX_A, page.vpn)
        await bench.drain()
        page = bench.remap(page)
        ahead = (bench.next_seq + len(bench.fences)) % sm.SEQ_MOD
        if round_index % 2:
            bench.send_fence(use_addr=1, vpn=page.vpn)
        else:
            bench.send_fence()
        await bench.cycles(round_index % 3)
        bench.send_miss(CTX_A, page.vpn, seq=ahead)
        await bench.drain()
    bench.finish("miss ahead")


@cocotb.test()
async def test_coalesce(dut):
    """Misses to one page from several L1 IDs join one walk, each checked for its own access."""
    bench = SliceBench(dut, 13)
    await bench.start()
    pages = build_map(bench)
    bench.walker.min_delay, bench.walker.max_delay = 30, 40
    for round_index in range(20):
        page = bench.rng.choice([p for p in pages if p.space == 0 and not p.virt and p.asid == 1])
        vpn = page.vpn + bench.rng.randrange(4) if page.size != SIZE_4K else page.vpn
        for _ in range(4):
            bench.send_miss(CTX_A, vpn, bench.rng.choice([ACC_READ, ACC_WRITE, ACC_EXEC]),
                            bench.rng.choice([PRIV_S, PRIV_U]))
        await bench.cycles(60)
        if round_index % 5 == 4:
            bench.send_fence()
    await bench.drain()
    bench.finish("coalesce")


MSHR_STATES = {name: int(code) for name, code in re.findall(
    r"localparam \[2:0\] S_(\w+) = 3'd(\d+);", (HERE.parents[2] / "rtl" / "mshr" / "bsw_mshr.v").read_text())}


class JoinWatch:
    """Records every miss that joins a leader whose walk result is shown and not taken in the same cycle, and the
    state and leader of every entry when it is allocated."""

    def __init__(self, bench):
        self.bench = bench
        self.joins = []
        self.allocs = []
        self.states = [MSHR_STATES["FREE"]] * PARAMS["MSHR_ENTRIES"]
        step = bench.step

        # Sample the state the last rising edge wrote, before the bench drives the next cycle
        def watched():
            self.sample()
            step()

        bench.step = watched

    def sample(self):
        dut, mshr = self.bench.dut, self.bench.dut.u_mshr
        states = [value(mshr.ent_state[i]) for i in range(PARAMS["MSHR_ENTRIES"])]
        shown = value(dut.walk_rsp_valid)
        shown_index = value(dut.walk_rsp_msg) & ((1 << sm.MSHR_FIELD_W) - 1)
        for index, state in enumerate(states):
            if state != MSHR_STATES["FREE"] and self.states[index] == MSHR_STATES["FREE"]:
                miss = MISS.unpack(value(mshr.ent_miss[index]))["id"]
                self.allocs.append(dict(cycle=self.bench.cycle, id=miss, index=index, state=state,
                                        leader=value(mshr.ent_leader[index])))
            if state != MSHR_STATES["JOIN"] or self.states[index] == MSHR_STATES["JOIN"]:
                continue
            leader = value(mshr.ent_leader[index])
            if shown and shown_index == leader and states[leader] == MSHR_STATES["WALK"]:
                joiner = MISS.unpack(value(mshr.ent_miss[index]))["id"]
                self.joins.append((self.bench.cycle, joiner))
                self.bench.log.info(f"cycle {self.bench.cycle}: miss ID {joiner} joined entry {leader}, "
                                    "whose walk result waits to be taken")
        self.states = states


@cocotb.test()
async def test_join_waiting_result(dut):
    """A miss joins a walk whose result is shown and waits to be taken, after fences of another ASID have finished,
    so its answer carries the result's older stamp. The L1 uses it when it is at most eight fences behind and no
    fence since covers it. It drops it, and the miss is sent again, when nine fences lie between or when a
    covering fence comes after the join."""
    bench = SliceBench(dut, 31)
    await bench.start()
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    bench.walker.judge_presented = False
    watch = JoinWatch(bench)
    other = dict(use_asid=1, asid=CTX_B.fields["asid"])
    variants = [
        ("one fence of another ASID", 1, False, True, "used"),
        ("eight fences of another ASID", 8, False, True, "used"),
        ("nine fences of another ASID", 9, False, True, "dropped"),
        ("a covering fence after the join", 1, True, True, "dropped"),
        ("a fault result", 3, False, False, "used"),
    ]
    for round_index, (name, count, cover, mapped, expected) in enumerate(variants):
        small = [bench.map_page(CTX_A, 0x680000 + 0x40 * round_index + 0x20 * k, SIZE_4K,
                                0x3D00000 + 0x10 * round_index + k) for k in range(3)]
        vpn = 0x690000 + 0x100 * round_index + 2
        page = bench.map_page(CTX_A, vpn, SIZE_4K, 0x3E00000 + round_index) if mapped else None

        answered = len(bench.answer_log)
        judged = len(bench.old_answers)

        # Hold the answers: the first two fill the output registers and the third keeps the MSHR busy,
        # so the last walk's result waits as shown
        bench.fill_ready_rate = 0.0
        bench.walker.fixed = {small[0].vpn: 3, small[1].vpn: 4, small[2].vpn: 5, vpn: 14}
        for other_page in small:
            bench.send_miss(CTX_A, other_page.vpn)
        bench.send_miss(CTX_A, vpn)
        leader = bench.misses[-1]["id"]
        await bench.cycles(30)
        waiting = bench.walker.results[0] if bench.walker.results else None
        assert waiting is not None and waiting["req"]["vpn"] == vpn and waiting.get("shown"), \
            f"{name}: the walk result of {vpn:#x} is not waiting to be taken"

        # Finish fences of another ASID, then send the joining miss with the newer count
        for _ in range(count):
            bench.send_fence(**other)
        while bench.fences or bench.unacked:
            await bench.cycles(1)
        joins = len(watch.joins)
        bench.send_miss(CTX_A, vpn)
        joiner = bench.misses[-1]["id"]
        number = bench.misses[-1]["seq"]
        for _ in range(20):
            if len(watch.joins) > joins:
                break
            await bench.cycles(1)
        assert [miss for _, miss in watch.joins[joins:]] == [joiner], \
            f"{name}: miss ID {joiner} did not join the waiting result ({watch.joins[joins:]})"

        # Remap the page and fence it while the joined miss waits
        if cover:
            page = bench.remap(page)
            bench.send_fence(use_addr=1, vpn=vpn)
            while bench.fences or bench.unacked:
                await bench.cycles(1)
        bench.fill_ready_rate = 1.0
        await bench.drain()
        bench.walker.fixed = {}

        # Expect the joined answer stamped with the result's number, and the L1's verdict on it
        old = [(fill, verdict) for _, req, fill, verdict in bench.old_answers[judged:] if fill["id"] == joiner]
        assert len(old) == 1, f"{name}: the joined miss got {len(old)} answers stamped older than its number {number}"
        fill, verdict = old[0]
        leader_fill = next(fill for _, req, fill in bench.answer_log[answered:] if fill["id"] == leader)
        bench.log.info(f"round {round_index}, {name}: joined miss numbered {number} answered with stamp "
                       f"{fill['seq']}, {verdict} by the L1")
        assert fill["seq"] == leader_fill["seq"], \
            f"{name}: joined answer stamped {fill['seq']}, the leader's {leader_fill['seq']}"
        assert fill["kind"] == (KIND_ENTRY if mapped else KIND_FAULT), f"{name}: joined miss answered {fill}"
        assert verdict == expected, f"{name}: the L1 model {verdict} the joined answer, expected it {expected}"
        # A miss resent after an uncovered answer was dropped can reach P1 before the old result is
        # installed, a cycle after the MSHR's fill register takes it, and then walks again
        walks = bench.walker.walked.count(vpn)
        allowed = (2,) if cover else (1, 2) if expected == "dropped" else (1,)
        assert walks in allowed, f"{name}: {vpn:#x} walked {walks} times"

        # Check that the L2 now holds the page
        if mapped:
            hits = bench.hits
            bench.send_miss(CTX_A, vpn)
            await bench.drain()
            assert bench.hits == hits + 1 and bench.walker.walked.count(vpn) == walks, \
                f"{name}: {vpn:#x} missed in the L2 after its answers"

        for other_page in small + ([page] if page else []):
            bench.unmap(other_page)
        bench.send_fence()
        await bench.drain()
    bench.finish("join waiting result")


@cocotb.test()
async def test_no_join_after_fence(dut):
    """A fence of the page's context finishes, by address or by guest address, while the page's walk result waits
    to be taken. A miss to the page stamped with that fence must then lead its own walk and get the new leaf, where
    joining would hand it the result's older stamp and make the L1 drop it. A by-address fence of another ASID
    leaves the result joinable."""
    bench = SliceBench(dut, 37)
    await bench.start()
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    bench.walker.judge_presented = False
    watch = JoinWatch(bench)
    variants = [
        ("SFENCE.VMA by address", CTX_A, dict(use_addr=1), True),
        ("SFENCE.VMA by address and ASID", CTX_A, dict(use_addr=1, use_asid=1, asid=CTX_A.fields["asid"]), True),
        ("HFENCE.VVMA by address", CTX_V, dict(virt=1, vmid=CTX_V.fields["vmid"], use_addr=1, type=1), True),
        ("HFENCE.GVMA by guest address", CTX_V,
         dict(virt=1, gstage=1, vmid=CTX_V.fields["vmid"], use_addr=1, type=2), True),
        ("SFENCE.VMA by address in another ASID", CTX_A,
         dict(use_addr=1, use_asid=1, asid=CTX_B.fields["asid"]), False),
    ]
    for round_index, (name, ctx, fence, covers) in enumerate(variants):
        small = [bench.map_page(ctx, 0x6A0000 + 0x40 * round_index + 0x20 * k, SIZE_4K,
                                0x3F00000 + 0x10 * round_index + k) for k in range(3)]
        vpn = 0x6B0000 + 0x100 * round_index + 2
        page = bench.map_page(ctx, vpn, SIZE_4K, 0x4000000 + round_index)
        judged = len(bench.old_answers)
        walks = bench.walker.walked.count(vpn)

        # Hold the answers so that the page's walk result waits as shown, as in the join case
        bench.fill_ready_rate = 0.0
        bench.walker.fixed = {small[0].vpn: 3, small[1].vpn: 4, small[2].vpn: 5, vpn: 14}
        for other_page in small:
            bench.send_miss(ctx, other_page.vpn)
        bench.send_miss(ctx, vpn)
        await bench.cycles(30)
        waiting = bench.walker.results[0] if bench.walker.results else None
        assert waiting is not None and waiting["req"]["vpn"] == vpn and waiting.get("shown"), \
            f"{name}: the walk result of {vpn:#x} is not waiting to be taken"

        # Store a new leaf and finish the fence while the result waits
        if covers:
            page = bench.remap(page)
        bench.send_fence(vpn=vpn, **fence)
        while bench.fences or bench.unacked:
            await bench.cycles(1)
        assert bench.walker.results and bench.walker.results[0] is waiting, \
            f"{name}: the walk result of {vpn:#x} was taken before the fence finished"
        bench.log.info(f"round {round_index}, {name}: fence {bench.finished} finished with the result of "
                       f"{vpn:#x} waiting, stamped {waiting['stamp']}")

        # Send the miss with the fence's number and read its MSHR entry
        joins, allocs = len(watch.joins), len(watch.allocs)
        bench.send_miss(ctx, vpn)
        miss = bench.misses[-1]["id"]
        number = bench.misses[-1]["seq"]
        for _ in range(20):
            if any(entry["id"] == miss for entry in watch.allocs[allocs:]):
                break
            await bench.cycles(1)
        entry = next((entry for entry in watch.allocs[allocs:] if entry["id"] == miss), None)
        assert entry is not None, f"{name}: miss ID {miss} got no MSHR entry"
        joined = [joiner for _, joiner in watch.joins[joins:]]
        state = next(key for key, code in MSHR_STATES.items() if code == entry["state"])
        bench.log.info(f"round {round_index}, {name}: miss ID {miss} numbered {number} took entry "
                       f"{entry['index']} in {state}, leader {entry['leader']}")
        if covers:
            assert joined == [] and entry["state"] == MSHR_STATES["HOLD"] and entry["leader"] == entry["index"], \
                f"{name}: miss ID {miss} joined the waiting result instead of leading a walk"
        else:
            assert joined == [miss], f"{name}: miss ID {miss} did not join the waiting result"

        # Release the answers and judge every one by the slice model
        bench.fill_ready_rate = 1.0
        await bench.drain()
        bench.walker.fixed = {}
        old = [verdict for _, req, fill, verdict in bench.old_answers[judged:] if fill["id"] == miss]
        walked = bench.walker.walked.count(vpn) - walks
        if covers:
            assert old == [], f"{name}: miss ID {miss} answered with a stamp older than its number ({old})"
            assert walked == 2, f"{name}: {vpn:#x} walked {walked} times"
        else:
            assert old == ["used"], f"{name}: the L1 model judged the joined answer {old}"
            assert walked == 1, f"{name}: {vpn:#x} walked {walked} times"

        for other_page in small + [page]:
            bench.unmap(other_page)
        bench.send_fence(virt=ctx.fields["virt"], vmid=ctx.fields["vmid"], type=1 if ctx.fields["virt"] else 0)
        await bench.drain()
    bench.finish("no join after fence")


@cocotb.test()
async def test_row_fills_after_fence(dut):
    """Back-to-back fills to one row after a fence that emptied it."""
    bench = SliceBench(dut, 14)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.min_delay, bench.walker.max_delay = 6, 6
    row_pages = [bench.map_page(CTX_A, 0x90000 + k * ROW_STRIDE, SIZE_4K, 0x700000 + k) for k in range(8)]
    for round_index in range(6):
        for page in row_pages:
            bench.send_miss(CTX_A, page.vpn)
        await bench.cycles(40)
        for index, page in enumerate(row_pages):
            row_pages[index] = bench.remap(page)
        bench.send_fence(use_asid=1, asid=1)
        await bench.cycles(round_index)
    for page in row_pages:
        bench.send_miss(CTX_A, page.vpn)
    await bench.drain()
    bench.finish("row fills")


@cocotb.test()
async def test_row_overlap_race(dut):
    """Fills to one row in consecutive cycles, the second replacing an overlapping way."""
    bench = SliceBench(dut, 22)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    for round_index in range(12):
        base = 0xC0000 + round_index * 0x1000
        first = bench.map_page(CTX_A, base, SIZE_4K, 0x710000 + round_index)
        second = bench.map_page(CTX_A, base + ROW_STRIDE, SIZE_4K, 0x720000 + round_index)
        other = bench.map_page(CTX_A, base + 0x800 + 1, SIZE_4K, 0x740000 + round_index)
        bench.send_miss(CTX_A, first.vpn)
        bench.send_miss(CTX_A, second.vpn)
        await bench.drain()
        first = bench.remap(first)
        bench.send_fence(use_addr=1, vpn=first.vpn)
        await bench.drain()
        bench.map_page(CTX_B, second.vpn, SIZE_4K, 0x730000 + round_index, glob=True)

        # Three walks end close together, so their fills queue behind one another
        bench.walker.fixed = {other.vpn: 12, first.vpn: 12 + round_index % 3, second.vpn: 13 + round_index % 4}
        bench.send_miss(CTX_A, other.vpn)
        bench.send_miss(CTX_A, first.vpn)
        bench.send_miss(CTX_B, second.vpn)
        await bench.drain()
        bench.walker.fixed = {}
        for _ in range(2):
            bench.send_miss(CTX_A, first.vpn)
            bench.send_miss(CTX_A, second.vpn)
            await bench.drain()
    bench.finish("row overlap race")


@cocotb.test()
async def test_global_overlap(dut):
    """A global fill removes the other ASID's entry of the same page in every array."""
    bench = SliceBench(dut, 23)
    await bench.start()
    bench.walker.nocache_rate = 0.0
    cases = [(0xD0000, SIZE_4K, 0xD0000), (0xD1000, SIZE_64K, 0xD1003), (0x6000000, SIZE_2M, 0x6000005)]
    for base, size, probe in cases:
        private = bench.map_page(CTX_A, base, size, 0x1100000)
        bench.send_miss(CTX_A, probe)
        await bench.drain()
        if size == SIZE_64K:
            bench.map_page(CTX_B, probe, SIZE_4K, 0x1200000, glob=True)
        else:
            bench.map_page(CTX_B, base, size, 0x1200000, glob=True)
        bench.send_miss(CTX_B, probe)
        await bench.drain()
        for ctx in (CTX_A, CTX_B, CTX_A):
            bench.send_miss(ctx, probe)
            await bench.drain()
        bench.unmap(private)

    # One global 1 GiB fill over two private 2 MiB entries
    privates = [bench.map_page(CTX_A, 0x7000000 + k * 0x200, SIZE_2M, 0x1300000 + k * 0x200) for k in range(2)]
    for page in privates:
        bench.send_miss(CTX_A, page.vpn + 1)
    await bench.drain()
    bench.map_page(CTX_B, 0x7000000, SIZE_1G, 0x4400000, glob=True)
    bench.send_miss(CTX_B, 0x7000000 + 0x300)
    await bench.drain()
    for page in privates:
        bench.send_miss(CTX_A, page.vpn + 1)
        await bench.drain()
    bench.finish("global overlap")


@cocotb.test()
async def test_fill_fence_race(dut):
    """A walk result and a covering fence meet in the same and adjacent cycles."""
    bench = SliceBench(dut, 15)
    await bench.start()
    bench.fill_ready_rate = 1.0
    page = bench.map_page(CTX_A, 0xA0000, SIZE_4K, 0x800000)
    for offset in range(-4, 5):
        for form in range(3):
            bench.walker.min_delay = bench.walker.max_delay = 12
            bench.send_miss(CTX_A, page.vpn)
            await bench.cycles(max(0, 14 + offset))
            page = bench.remap(page)
            if form == 0:
                bench.send_fence(use_addr=1, vpn=page.vpn)
            elif form == 1:
                bench.send_fence()
            else:
                bench.send_fence(use_asid=1, asid=1)
            await bench.drain()
            bench.send_miss(CTX_A, page.vpn)
            await bench.drain()
    bench.finish("fill and fence race")


async def watch_fill_register(bench, meetings):
    """Record every cycle in which a fence finishes while the MSHR shows a fill to the L2."""
    dut = bench.dut
    while not bench.stopped:
        await FallingEdge(dut.clk)
        if value(dut.rst_n) and value(dut.mshr_fill_valid) and value(dut.sf_finish_valid):
            fill = FILL.unpack(value(dut.mshr_fill_msg))
            fence = FMSG.unpack(value(dut.sf_msg))
            meetings.append(dict(cycle=bench.cycle, ppn=fill["ppn"], seq=fence["seq"]))


@cocotb.test()
async def test_fence_in_fill_register(dut):
    """A covering fence finishes while the old translation waits in the MSHR's fill register. The L2 must not
    install it, and the next miss to the page must get the new translation."""
    bench = SliceBench(dut, 36)
    await bench.start()
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    bench.walker.judge_presented = False
    meetings = []
    cocotb.start_soon(watch_fill_register(bench, meetings))
    forms = dict(by_address=lambda vpn: dict(use_addr=1, vpn=vpn), all=lambda vpn: dict(),
                 asid=lambda vpn: dict(use_asid=1, asid=CTX_A.fields["asid"]))
    met = {form: [] for form in forms}
    round_index = 0
    for form, fence_fields in forms.items():
        for release in range(12):
            small = [bench.map_page(CTX_A, 0x700000 + 0x80 * round_index + 0x20 * k, SIZE_4K,
                                    0x3F00000 + 0x10 * round_index + k) for k in range(3)]
            vpn = 0x780000 + 0x100 * round_index + 2
            page = bench.map_page(CTX_A, vpn, SIZE_4K, 0x3F80000 + round_index)
            round_index += 1

            # Hold the answers so that the page's walk result waits to be taken, as in the join case
            bench.fill_ready_rate = 0.0
            bench.walker.fixed = {small[0].vpn: 3, small[1].vpn: 4, small[2].vpn: 5, vpn: 14}
            for other_page in small:
                bench.send_miss(CTX_A, other_page.vpn)
            bench.send_miss(CTX_A, vpn)
            await bench.cycles(30)
            waiting = bench.walker.results[0] if bench.walker.results else None
            assert waiting is not None and waiting["req"]["vpn"] == vpn, \
                f"{form}, release {release}: the walk result of {vpn:#x} is not waiting to be taken"

            # Remap the page, fence it, and let the answers drain from a swept cycle on
            old_ppn = page.fill_fields(vpn)["ppn"]
            page = bench.remap(page)
            fence_seq = (bench.next_seq + len(bench.fences)) % sm.SEQ_MOD
            bench.send_fence(**fence_fields(vpn))
            await bench.cycles(release)
            bench.fill_ready_rate = 1.0
            await bench.drain()
            bench.walker.fixed = {}
            hit = [m["cycle"] for m in meetings if m["seq"] == fence_seq and m["ppn"] == old_ppn]
            met[form] += hit
            bench.log.info(f"{form} fence {fence_seq}, answers released after {release} cycles: "
                           f"{f'finished over the old fill in cycle {hit[0]}' if hit else 'no meeting'}")

            # Look the page up again, which the scoreboard checks against the new mapping
            bench.send_miss(CTX_A, vpn)
            await bench.drain()
            for other_page in small + [page]:
                bench.unmap(other_page)
            bench.send_fence()
            await bench.drain()
    counts = {form: len(cycles) for form, cycles in met.items()}
    bench.log.info(f"fences finished over an old fill in the register: {counts}")
    assert all(counts.values()), f"some fence form never finished over an old fill in the register: {counts}"
    bench.finish("fence in the fill register")


@cocotb.test()
async def test_fence_inside_512g(dut):
    """A by-address fence outside the first 1 GiB of a 512 GiB page meets the page's fill."""
    bench = SliceBench(dut, 28)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    ctx = Context(space=0, virt=0, vmid=0, asid=4)
    ctx.fields["s1_mode"] = 2
    base = 0x8000000
    page = bench.map_page(ctx, base, SIZE_512G, 0x10000000)

    # Sweep the fence over the walk end, the fill pipeline and the installed entry
    for offset in range(-4, 13):
        bench.walker.min_delay = bench.walker.max_delay = 12
        bench.send_miss(ctx, base + 5)
        await bench.cycles(max(0, 14 + offset))
        page = bench.remap(page, ppn=page.ppn + (1 << 27))
        bench.send_fence(use_addr=1, vpn=base + (3 << 18) + offset + 4)
        await bench.drain()
        bench.log.info(f"offset {offset}: fence sent, hits {bench.hits}, {len(bench.errors)} errors")
        bench.send_miss(ctx, base + 5)
        await bench.drain()

        # Empty the L2 so the next round walks again
        bench.send_fence(use_asid=1, asid=4)
        await bench.drain()
    bench.finish("fence inside 512 GiB")


@cocotb.test()
async def test_napot_scrub(dut):
    """NAPOT fills scrub their constituent 4 KiB entries, also while 4 KiB fills arrive."""
    bench = SliceBench(dut, 16)
    await bench.start()
    small = [bench.map_page(CTX_A, 0xB0000 + k, SIZE_4K, 0x900000 + 0x10 * k) for k in range(16)]
    for page in small:
        bench.send_miss(CTX_A, page.vpn)
        await bench.cycles(2)
    await bench.drain()
    for page in small:
        bench.unmap(page)
    napot = bench.map_page(CTX_A, 0xB0000, SIZE_64K, 0xA00000)
    bench.send_fence(use_asid=1, asid=1)
    await bench.drain()
    for k in range(16):
        bench.send_miss(CTX_A, 0xB0000 + k)
    await bench.drain()
    bench.unmap(napot)
    small = [bench.map_page(CTX_A, 0xB0000 + k, SIZE_4K, 0xB00000 + k) for k in range(16)]
    bench.send_fence(use_addr=1, vpn=0xB0000)
    bench.send_fence(use_addr=1, vpn=0xB0007)
    await bench.drain()
    for _ in range(3):
        for k in bench.rng.sample(range(16), 16):
            bench.send_miss(CTX_A, 0xB0000 + k)
        await bench.drain()
    bench.finish("napot scrub")


@cocotb.test()
async def test_napot_scrub_race(dut):
    """A global 4 KiB fill inside a NAPOT region arrives while the NAPOT install waits for its scrubs."""
    bench = SliceBench(dut, 25)
    await bench.start()
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    bench.fill_ready_rate = 1.0
    for round_index in range(16):
        region = 0xF0000 + 0x100 * round_index
        inside = region + (round_index * 5) % 16
        napot = bench.map_page(CTX_A, region, SIZE_64K, 0x1600000 + 0x10 * round_index)
        small = bench.map_page(CTX_B, inside, SIZE_4K, 0x1700000 + round_index, glob=True)
        bench.walker.fixed = {region + 1: 10, inside: 12 + round_index}
        bench.send_miss(CTX_A, region + 1)
        bench.send_miss(CTX_B, inside)
        await bench.drain()
        bench.walker.fixed = {}
        for ctx in (CTX_A, CTX_B, CTX_A):
            bench.send_miss(ctx, inside)
            await bench.drain()
        bench.unmap(napot)
        bench.unmap(small)
        bench.send_fence()
        await bench.drain()
    bench.finish("napot scrub race")


@cocotb.test()
async def test_napot_install_bound(dut):
    """A NAPOT fill is installed within its bound while a lookup arrives in every cycle."""
    bench = SliceBench(dut, 29)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0

    # Warm four pages that the steady traffic hits
    hot = [bench.map_page(CTX_A, 0x130000 + ROW_STRIDE * k, SIZE_4K, 0x1900000 + k) for k in range(4)]
    for page in hot:
        bench.send_miss(CTX_A, page.vpn)
        await bench.drain()

    # Walk one page of a NAPOT range under steady hits
    region = 0x140000
    bench.map_page(CTX_A, region, SIZE_64K, 0x1A00000)
    bench.walker.fixed = {region + 1: 20}
    bench.send_miss(CTX_A, region + 1)
    leader = bench.misses[-1]["id"]
    answered_at = None
    probe_id = None
    accepted_before = bench.accepted
    start = bench.cycle
    for _ in range(sm.NAPOT_INSTALL_BOUND + 400):
        while len(bench.misses) < 4:
            bench.send_miss(CTX_A, bench.rng.choice(hot).vpn)
        await FallingEdge(dut.clk)
        sent = leader not in [req["id"] for req in bench.misses]
        if answered_at is None and sent and leader not in bench.board.outstanding:
            answered_at = bench.cycle
            bench.log.info(f"NAPOT walk answered in cycle {answered_at}")
        if answered_at is not None and probe_id is None and \
                bench.cycle >= answered_at + sm.NAPOT_INSTALL_BOUND:
            bench.misses[0]["vpn"] = region + 5
            probe_id = bench.misses[0]["id"]
            bench.log.info(f"miss to another page of the range sent in cycle {bench.cycle}")
        if probe_id is not None and probe_id not in [req["id"] for req in bench.misses] and \
                probe_id not in bench.board.outstanding:
            break
    steady = (bench.accepted - accepted_before) / max(1, bench.cycle - start)
    bench.log.info(f"lookups accepted in {steady:.0%} of cycles while the install waited")
    await bench.drain()

    assert answered_at is not None, "the NAPOT walk was never answered"
    assert probe_id is not None, "the second miss to the range was never sent"
    walks = bench.walker.walked.count(region + 5)
    assert walks == 0, f"a miss {sm.NAPOT_INSTALL_BOUND} cycles after the NAPOT answer walked again"
    assert steady > 0.8, f"lookups were accepted in only {steady:.0%} of cycles"
    bench.finish("napot install bound")


@cocotb.test()
async def test_cam_superpages(dut):
    """CAM fills over several 2 MiB entries, then a 1 GiB page over them."""
    bench = SliceBench(dut, 17)
    await bench.start()
    mids = [bench.map_page(CTX_A, 0x3000000 + k * 0x200, SIZE_2M, 0xC000000 + k * 0x200) for k in range(6)]
    for page in mids:
        bench.send_miss(CTX_A, page.vpn + 3)
    await bench.drain()
    for page in mids:
        bench.unmap(page)
    bench.map_page(CTX_A, 0x3000000, SIZE_1G, 0x40000000)
    bench.send_fence(use_addr=1, vpn=0x3000000 + 0x200 * 2)
    bench.send_fence()
    await bench.drain()
    for k in range(6):
        bench.send_miss(CTX_A, 0x3000000 + k * 0x200 + 5)
        bench.send_miss(CTX_A, 0x3000000 + k * 0x200 + 7)
    await bench.drain()
    glob = bench.map_page(CTX_B, 0x5000000, SIZE_2M, 0xD000000)
    bench.send_miss(CTX_B, 0x5000000)
    await bench.drain()
    bench.unmap(glob)
    bench.map_page(CTX_B, 0x5000000, SIZE_2M, 0xE000000, glob=True)
    bench.send_fence(use_asid=1, asid=2)
    await bench.drain()
    for ctx in (CTX_A, CTX_B, CTX_B):
        bench.send_miss(ctx, 0x5000001)
        await bench.drain()
    bench.finish("cam superpages")


@cocotb.test()
async def test_cam_full_overlap(dut):
    """A global fill over one entry of a full CAM replaces that entry and keeps the other seven."""
    bench = SliceBench(dut, 29)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    slots = PARAMS["L2_CAM"]
    for round_index in range(2):
        base = 0x5800000 + round_index * 0x10000
        pages = [bench.map_page(CTX_A, base + k * 0x200, SIZE_2M, 0xF000000 + k * 0x200) for k in range(slots)]

        # Fill every CAM slot, one walk at a time
        for page in pages:
            bench.send_miss(CTX_A, page.vpn + 1)
            await bench.drain()

        # Install a global entry over one private entry
        target = pages[3 + round_index]
        bench.map_page(CTX_B, target.vpn, SIZE_2M, 0xF800000, glob=True)
        bench.send_miss(CTX_B, target.vpn + 1)
        await bench.drain()

        # Look up the other seven and the global entry, expecting every one to hit
        hits = bench.hits
        for page in pages:
            if page is not target:
                bench.send_miss(CTX_A, page.vpn + 2)
                await bench.drain()
        bench.send_miss(CTX_B, target.vpn + 2)
        await bench.drain()
        bench.log.info(f"round {round_index}: {bench.hits - hits} of {slots} lookups hit the L2")
        assert bench.hits == hits + slots, f"round {round_index}: the overlapping fill evicted another entry"

        # Clear the L2 for the next round
        bench.send_fence()
        await bench.drain()
    bench.finish("cam full overlap")


@cocotb.test()
async def test_asid_reuse(dut):
    """An ASID gets a new root under misses in flight; no walk may start from the freed root."""
    bench = SliceBench(dut, 24)
    await bench.start()
    ctx = Context(space=2, virt=0, vmid=0, asid=3)
    bench.walker.min_delay, bench.walker.max_delay = 50, 90
    for round_index in range(6):
        pages = [bench.map_page(ctx, 0xE0000 + 0x40 * k + round_index, SIZE_4K, 0x1400000 + 0x100 * round_index + k)
                 for k in range(8)]
        for page in pages:
            bench.send_miss(ctx, page.vpn)
        await bench.cycles(20 + 7 * round_index)
        for page in pages:
            bench.unmap(page)
        bench.retire_root(ctx, ctx.fields["s1_ppn"] + 0x1000)
        if round_index % 2:
            bench.send_fence(use_asid=1, asid=3)
        else:
            bench.send_fence()
        for k in range(8):
            bench.map_page(ctx, 0xE0000 + 0x40 * k + round_index, SIZE_4K, 0x1500000 + 0x100 * round_index + k)
        await bench.drain(6000)
    bench.finish("asid reuse")


@cocotb.test()
async def test_fence_storm(dut):
    """A storm of fences of every form under traffic."""
    bench = SliceBench(dut, 18)
    await bench.start()
    bench.ahead_rate = 0.3
    bench.walker.judge_presented = False
    pages = build_map(bench)
    await traffic(bench, pages, 1500, miss_rate=0.6, remap_every=60, fence_rate=0.3)
    await bench.drain()
    bench.finish("fence storm")


@cocotb.test()
async def test_parked_full_mshr(dut):
    """Distinct misses beyond the MSHR park without blocking fills, fences or answers."""
    bench = SliceBench(dut, 19)
    await bench.start()
    pages = build_map(bench)
    bench.walker.min_delay, bench.walker.max_delay = 60, 120
    bench.fill_ready_rate = 0.5
    for cycle in range(800):
        if len(bench.misses) < 4:
            random_miss(bench, pages)
        if cycle % 97 == 0:
            covering_fence(bench, bench.rng.choice(pages))
        await bench.cycles(1)
    await bench.drain(6000)
    bench.finish("parked")


@cocotb.test()
async def test_park_arrival_order(dut):
    """Two parked misses wait on a full MSHR when one entry frees, and a new miss arrives around that cycle,
    while the probe of a by-address fence of another ASID takes a P0 slot nearby. The three misses must take
    MSHR entries in the order in which the slice accepted them."""
    bench = SliceBench(dut, 30)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    bench.walker.count = PARAMS["MSHR_ENTRIES"]
    entries = PARAMS["MSHR_ENTRIES"]
    rounds = [(offset, probe) for offset in (-1, 0, 1) for probe in range(1, 6)]
    for round_index, (offset, probe) in enumerate(rounds):
        base = 0x600000 + 0x1000 * round_index
        pages = [bench.map_page(CTX_A, base + 0x40 * k, SIZE_4K, 0x3C00000 + 0x10 * round_index + k)
                 for k in range(3)]
        first, second, newer = (page.vpn for page in pages)

        # Fill the MSHR with walks of unmapped pages that end one at a time. Their faults send nothing to
        # the fill queue, which would otherwise take the slots around the first free entry.
        holders = [base + 0x800 + 0x40 * k for k in range(entries)]
        bench.walker.fixed = {vpn: 1000 for vpn in holders}
        for vpn in holders:
            bench.send_miss(CTX_A, vpn)
        free_at = bench.cycle + 40
        await hold_walks(bench, holders, [free_at + 30 * k for k in range(entries)])
        bench.walker.fixed = {vpn: 8 for vpn in (first, second, newer)}

        # Park two misses, then send a third and a fence around the cycle in which the first entry frees
        bench.send_miss(CTX_A, first)
        bench.send_miss(CTX_A, second)
        for cycle in range(free_at - 2, free_at + 6):
            while bench.cycle < cycle:
                await bench.cycles(1)
            if cycle == free_at + offset:
                bench.send_miss(CTX_A, newer)
            if cycle == free_at + probe:
                bench.send_fence(use_addr=1, vpn=0x7F0000, use_asid=1, asid=CTX_B.fields["asid"])
        await bench.drain()
        bench.walker.fixed = {}

        # Expect MSHR entries, and so walks, in the order the slice accepted the misses
        accepted = {req["vpn"]: cycle for _, req, cycle in bench.accept_log if req["vpn"] in (first, second, newer)}
        expected = sorted(accepted, key=accepted.get)
        walked = [vpn for vpn in bench.walker.walked if vpn in (first, second, newer)]
        bench.log.info(f"round {round_index}: third miss sent {offset:+d} and fence {probe:+d} cycles from the "
                       f"first walk end, accepted in cycles {sorted(accepted.values())}, "
                       f"walks {[hex(v) for v in walked]}")
        assert walked == expected, \
            f"round {round_index}: walks in order {[hex(v) for v in walked]}, " \
            f"accepted in order {[hex(v) for v in expected]}"
        for page in pages:
            bench.unmap(page)
        bench.send_fence()
        await bench.drain()
    bench.finish("park arrival order")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, then a miss in the first cycle after reset."""
    bench = SliceBench(dut, 20)
    await bench.start()
    pages = build_map(bench)
    await traffic(bench, pages, 400, remap_every=0, fence_rate=0.02)
    dut.rst_n.value = 0
    bench.in_reset = True
    await bench.cycles(3)
    bench.stopped = True
    fresh = SliceBench(dut, 21)
    fresh.cycle = bench.cycle
    pages = build_map(fresh)
    fresh.send_miss(CTX_A, pages[0].vpn)
    cocotb.start_soon(fresh.run())
    await fresh.cycles(1)
    dut.rst_n.value = 1
    fresh.in_reset = False
    await traffic(fresh, pages, 400)
    await fresh.drain()
    fresh.finish("reset mid-traffic")


class AgeWatch:
    """Samples the aged output and every fence finish in each cycle, before the bench drives its inputs. When armed,
    it opens the answer channel for exactly the first cycle in which the MSHR shows an answer."""

    def __init__(self, bench):
        self.bench = bench
        self.aged = {}
        self.finishes = []
        self.armed = False
        self.pulsed_at = None
        step = bench.step

        def watched():
            self.sample()
            step()

        bench.step = watched

    def sample(self):
        bench, dut = self.bench, self.bench.dut
        now = bench.cycle
        self.aged[now] = value(dut.aged)
        if value(dut.sf_finish_valid):
            self.finishes.append((now, FMSG.unpack(value(dut.sf_msg))["seq"]))
        if self.pulsed_at is not None and now == self.pulsed_at + 1:
            bench.fill_ready_rate = 0.0
        if self.armed and self.pulsed_at is None and value(dut.mshr_rsp_valid):
            self.pulsed_at = now
            bench.fill_ready_rate = 1.0

    def count(self, cycle):
        """The slice's finished count in a cycle, which takes a fence's number in the cycle after its finish."""
        done = [seq for at, seq in self.finishes if at < cycle]
        return done[-1] if done else 0

    def finish_of(self, seq, since):
        return next(at for at, number in self.finishes if number == seq and at >= since)


async def fences_done(bench, limit=400):
    for _ in range(limit):
        if not bench.fences and not bench.unacked:
            return
        await bench.cycles(1)
    raise AssertionError(f"fences {bench.unacked} not acknowledged within {limit} cycles")


def answer_of(bench, miss_id, since=0):
    """Return (cycle, fill) of the first answer to a miss ID taken at or after a cycle, or None."""
    return next(((now, fill) for now, _, fill in bench.answer_log if fill["id"] == miss_id and now >= since), None)


# The case streams the aged limit's number of fences, which only the narrow build can do in a test's
# time, so the product-width build skips it
@cocotb.test(skip=not narrow_build())
async def test_aged_response_head(dut):
    """A hit waits at the head of the L2 response queue, behind a walk answer with a newer stamp in the output
    register, while fences of an unused ASID finish. The aged output must stay low while the head is 63 fences
    behind the finished count, rise in the cycle after the head becomes 64 behind, and fall in the cycle after
    the head's answer has left the output register."""
    bench = SliceBench(dut, 38)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    watch = AgeWatch(bench)
    unused = dict(use_asid=1, asid=7)
    hot = bench.map_page(CTX_A, 0x720000, SIZE_4K, 0x4100000)
    slow = bench.map_page(CTX_A, 0x730002, SIZE_4K, 0x4200000)

    # Bring the count close to its wrap, so the head ages across it
    for _ in range(200):
        bench.send_fence(**unused)
    await fences_done(bench, limit=4000)

    # Warm the L2 with the page that the held hits look up
    bench.send_miss(CTX_A, hot.vpn)
    await bench.drain()
    await bench.cycles(sm.INSTALL_BOUND)

    # Start a walk that ends only when told
    bench.walker.fixed = {slow.vpn: 100000}
    sent_at = bench.cycle
    bench.send_miss(CTX_A, slow.vpn)
    walk_id = bench.misses[-1]["id"]
    await hold_walks(bench, [slow.vpn], [bench.cycle + 100000])
    walk = next(w for w in bench.walker.engines if w["req"]["vpn"] == slow.vpn)

    # Hold the answers and send two hits, the first for the output register and the second for the queue
    bench.fill_ready_rate = 0.0
    hits = bench.hits
    stamp = bench.finished
    bench.send_miss(CTX_A, hot.vpn)
    bench.send_miss(CTX_A, hot.vpn)
    first_id, head_id = bench.misses[-2]["id"], bench.misses[-1]["id"]
    await bench.cycles(20)
    assert bench.hits == hits + 2 and not bench.misses, \
        f"the two held misses were not both accepted and looked up as hits ({bench.hits - hits} hits)"

    # Restamp the walk with eight fences, then end it and let its answer into the output register
    for _ in range(8):
        bench.send_fence(**unused)
    await fences_done(bench)
    walk_stamp = walk["stamp"]
    assert walk_stamp == (stamp + 8) % sm.SEQ_MOD, f"the walk model holds stamp {walk_stamp}, not {stamp + 8}"
    walk["end"] = bench.cycle
    watch.armed = True
    await bench.cycles(30)
    assert watch.pulsed_at is not None, "the MSHR never showed the walk answer"
    first = answer_of(bench, first_id, sent_at)
    assert first is not None and first[0] == watch.pulsed_at, \
        f"the first hit was not taken in the one open cycle {watch.pulsed_at} ({first})"
    assert walk_id in bench.board.outstanding and head_id in bench.board.outstanding, \
        "the walk answer or the queued hit was taken in the one open cycle"
    bench.log.info(f"cycle {bench.cycle}: hit ID {head_id} stamped {stamp} waits at the queue head behind walk "
                   f"ID {walk_id} stamped {walk_stamp} in the output register")

    # Finish fences until the head is 63 behind and hold there
    while (bench.finished - stamp) % sm.SEQ_MOD < sm.AGE_LIMIT - 1:
        bench.send_fence(**unused)
        await fences_done(bench)
    await bench.cycles(40)
    under_until = bench.cycle
    assert (bench.finished - stamp) % sm.SEQ_MOD == sm.AGE_LIMIT - 1
    assert not any(watch.aged[n] for n in range(watch.pulsed_at + 1, under_until + 1)), \
        f"aged output high with the head {sm.AGE_LIMIT - 1} fences behind"
    bench.log.info(f"cycle {bench.cycle}: head {sm.AGE_LIMIT - 1} fences behind, aged output low")

    # One more fence makes the head 64 behind
    bench.send_fence(**unused)
    await fences_done(bench)
    await bench.cycles(40)
    aged_seq = (stamp + sm.AGE_LIMIT) % sm.SEQ_MOD
    finish = watch.finish_of(aged_seq, sent_at)
    assert head_id in bench.board.outstanding and walk_id in bench.board.outstanding, \
        "an answer left while the answer channel was held"
    assert (bench.finished - stamp) % sm.SEQ_MOD == sm.AGE_LIMIT
    bench.log.info(f"fence {aged_seq} finished in cycle {finish}, aged output "
                   f"{[watch.aged[n] for n in range(finish, finish + 4)]} from that cycle")

    # Release the answers
    bench.fill_ready_rate = 1.0
    await bench.drain()
    await bench.cycles(5)
    walk_taken, walk_fill = answer_of(bench, walk_id, sent_at)
    head_taken, head_fill = answer_of(bench, head_id, sent_at)
    assert walk_fill["seq"] == walk_stamp and head_fill["seq"] == stamp, \
        f"answers stamped {walk_fill['seq']} and {head_fill['seq']}, the model {walk_stamp} and {stamp}"
    assert walk_taken < head_taken, "the queued hit left before the walk answer ahead of it"

    # Expect the flag of every cycle from the stamps in the place in the cycle before
    held = [(stamp, head_taken), (walk_stamp, walk_taken)]
    wrong = []
    for cycle in range(watch.pulsed_at + 2, head_taken + 4):
        count = watch.count(cycle - 1)
        expect = int(any(sm.stamp_aged(count, number) for number, taken in held if cycle - 1 <= taken))
        if watch.aged[cycle] != expect:
            wrong.append((cycle, watch.aged[cycle], expect))
    bench.log.info(f"head taken in cycle {head_taken}, aged output "
                   f"{[watch.aged[n] for n in range(head_taken - 1, head_taken + 4)]} from the cycle before")
    assert not wrong, f"aged output against the model (cycle, seen, expected): {wrong[:6]}"
    assert watch.aged[finish + 2] and not watch.aged[finish + 1], "the case never reached the aged head"
    bench.finish("aged response head")


# Two V=0 contexts that differ only in the VMID field of their misses, and in its hash
CTX_VMID_A = Context(space=3, virt=0, vmid=0x15, asid=3)
CTX_VMID_B = Context(space=3, virt=0, vmid=0x2A, asid=3)


@cocotb.test()
async def test_v0_other_vmid(dut):
    """V=0 misses and fences whose VMID fields differ and are nonzero. A V=0 lookup hits the V=0 entry that a miss
    with another VMID field installed, every V=0 fence form removes V=0 entries whatever its VMID field holds, and
    an rs1=x0 V=0 fence retries a V=0 miss stamped before it under another VMID field (rule 3)."""
    bench = SliceBench(dut, 39)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    own, other = CTX_VMID_A, CTX_VMID_B
    asid = own.fields["asid"]

    # Lookups of every array under the other VMID field
    for size, vpn in ((SIZE_4K, 0x740000), (SIZE_64K, 0x741000), (SIZE_2M, 0x7400000)):
        bench.map_page(own, vpn, size, 0x4300000)
        bench.send_miss(own, vpn)
        await bench.drain()
        await bench.cycles(sm.INSTALL_BOUND)
        hits, walks = bench.hits, bench.walker.walked.count(vpn)
        bench.send_miss(other, vpn)
        await bench.drain()
        bench.log.info(f"size {size}: V=0 miss with VMID field {other.fields['vmid']:#x} after a fill with "
                       f"{own.fields['vmid']:#x}, {bench.hits - hits} L2 hit")
        assert bench.hits == hits + 1 and bench.walker.walked.count(vpn) == walks, \
            f"size {size}: the V=0 miss under another VMID field missed the V=0 entry"

    # Every V=0 fence form with another VMID field removes the entry
    forms = [("rs1 x0, rs2 x0", lambda vpn: dict()),
             ("rs1 x0, rs2 ASID", lambda vpn: dict(use_asid=1, asid=asid)),
             ("rs1 VA, rs2 x0", lambda vpn: dict(use_addr=1, vpn=vpn)),
             ("rs1 VA, rs2 ASID", lambda vpn: dict(use_addr=1, vpn=vpn, use_asid=1, asid=asid))]
    for index, (name, fields) in enumerate(forms):
        vpn = 0x750000 + 0x40 * index
        page = bench.map_page(own, vpn, SIZE_4K, 0x4400000 + index)
        bench.send_miss(own, vpn)
        await bench.drain()
        await bench.cycles(sm.INSTALL_BOUND)
        page = bench.remap(page)
        bench.send_fence(vmid=other.fields["vmid"], **fields(vpn))
        await bench.drain()
        walks = bench.walker.walked.count(vpn)
        bench.send_miss(own, vpn)
        miss_id = bench.misses[-1]["id"]
        since = bench.cycle
        await bench.drain()
        taken = answer_of(bench, miss_id, since)
        expect = page.fill_fields(vpn)["ppn"]
        bench.log.info(f"V=0 fence {name} with VMID field {other.fields['vmid']:#x}: "
                       f"{bench.walker.walked.count(vpn) - walks} walks of the page after it")
        assert bench.walker.walked.count(vpn) == walks + 1, f"{name}: the fenced V=0 entry was still used"
        assert taken is not None and taken[1]["kind"] == KIND_ENTRY and taken[1]["ppn"] == expect, \
            f"{name}: answered {taken}, not the new translation {expect:#x}"
        bench.unmap(page)

    # Rule 3: a miss stamped before an rs1=x0 fence is retried when the fence's context covers it
    vpn = 0x760000
    page = bench.map_page(own, vpn, SIZE_4K, 0x4500000)
    bench.resend = False
    # Fences of another V=1 VMID after the covering one push it out of the last eight, to its short form
    padding = dict(virt=1, vmid=0x33, type=1)
    cases = [("V=0 rs1 x0 fence, other VMID field", dict(vmid=other.fields["vmid"]), 0),
             ("V=0 rs1 x0 ASID fence, other VMID field", dict(vmid=other.fields["vmid"], use_asid=1, asid=asid), 0),
             ("V=0 rs1 x0 fence, same VMID field", dict(vmid=own.fields["vmid"]), 0),
             ("V=0 by-address fence, other VMID field", dict(vmid=other.fields["vmid"], use_addr=1, vpn=vpn), 0),
             ("V=1 rs1 x0 fence of the same VMID", dict(virt=1, vmid=own.fields["vmid"], type=1), 0),
             ("V=0 rs1 x0 fence, other VMID field, 9 fences old", dict(vmid=other.fields["vmid"]), 9),
             ("V=0 rs1 x0 ASID fence, other VMID field, 9 fences old",
              dict(vmid=other.fields["vmid"], use_asid=1, asid=asid), 9)]
    for name, fields, pad in cases:
        stamp = bench.finished
        bench.send_fence(**fields)
        for _ in range(pad):
            bench.send_fence(**padding)
        await bench.drain()
        fences = [bench.board.fences[(stamp + 1 + k) % sm.SEQ_MOD][0] for k in range(pad + 1)]
        bench.send_miss(own, vpn, seq=stamp)
        req = bench.misses[-1]
        since = bench.cycle
        await bench.drain()
        taken = answer_of(bench, req["id"], since)
        expect = any(sm.fence_retries_lookup(fence, req) for fence in fences)
        kind = {KIND_ENTRY: "an entry", KIND_FAULT: "a fault", KIND_RETRY: "a retry"}.get(taken[1]["kind"]) \
            if taken else "nothing"
        bench.log.info(f"{name}: miss stamped {stamp} after fence {bench.finished} answered with {kind}, the model "
                       f"expects {'a retry' if expect else 'no retry'}")
        assert taken is not None and (taken[1]["kind"] == KIND_RETRY) == expect, \
            f"{name}: answered {taken}, the model expects {'a retry' if expect else 'no retry'}"
    bench.finish("V=0 across VMID fields")


# Contexts whose ASIDs and VMIDs collide under every usual 4-bit fold, and neutral ones that differ under all of them
ID_REQUEST = 0x0120
ID_COLLIDE = 0x0210
ID_NEUTRAL = 0x0125
CTX_OLD = Context(space=2, virt=0, vmid=0, asid=ID_REQUEST)
CTX_OLD_V = Context(space=2, virt=1, vmid=ID_REQUEST, asid=ID_REQUEST)
CTX_BLOCK = Context(space=2, virt=0, vmid=0, asid=0x0007)

# Fences past the short forms that an old miss waits across
OLD_WAIT_FENCES = sm.SLICE_SHORT_FORMS + 2


@cocotb.test()
async def test_old_parked_miss(dut):
    """A miss parks behind an MSHR full of held walks while more than 128 fences start, then takes a freed entry.
    With fences of other contexts only it must walk, and with a covering rs1=x0 fence of its own context or a
    colliding one more than 128 fences old it must be retried, as the model of rule 3 expects."""
    bench = SliceBench(dut, 40)
    await bench.start()
    bench.fill_ready_rate = 1.0
    bench.walker.nocache_rate = 0.0
    bench.resend = False
    other_v0 = [dict(use_asid=1, asid=ID_NEUTRAL), dict(virt=1, vmid=ID_NEUTRAL, type=1),
                dict(use_addr=1, vpn=0x1770000, use_asid=1, asid=ID_REQUEST), dict(use_addr=1, vpn=0x1790000)]
    other_v1 = [dict(virt=1, vmid=ID_NEUTRAL, type=1), dict(virt=1, vmid=ID_NEUTRAL, use_asid=1, asid=ID_REQUEST, type=1),
                dict(use_asid=1, asid=ID_REQUEST), dict(virt=1, gstage=1, vmid=ID_NEUTRAL, type=2)]
    cases = [("V=0, other contexts only", CTX_OLD, None, other_v0),
             ("V=0, colliding ASID rs1 x0 fence", CTX_OLD, dict(use_asid=1, asid=ID_COLLIDE), other_v0),
             ("V=0, own ASID rs1 x0 fence", CTX_OLD, dict(use_asid=1, asid=ID_REQUEST), other_v0),
             ("V=1, other contexts only", CTX_OLD_V, None, other_v1),
             ("V=1, own VMID rs1 x0 fence", CTX_OLD_V, dict(virt=1, vmid=ID_REQUEST, type=1), other_v1),
             ("V=1, colliding VMID HFENCE.GVMA", CTX_OLD_V, dict(virt=1, gstage=1, vmid=ID_COLLIDE, type=2), other_v1)]
    entries = PARAMS["MSHR_ENTRIES"]
    wrong = []
    for index, (name, ctx, first, others) in enumerate(cases):
        bench.log.info(f"case {name}")
        target = bench.map_page(ctx, 0x770000 + 0x40 * index, SIZE_4K, 0x4600000 + index)
        blocks = [bench.map_page(CTX_BLOCK, 0x780000 + 0x1000 * index + ROW_STRIDE * k, SIZE_4K, 0x4700000 + k)
                  for k in range(entries)]

        # Fill the MSHR with walks that end only when released
        bench.walker.fixed = {page.vpn: 100000 for page in blocks}
        for page in blocks:
            bench.send_miss(CTX_BLOCK, page.vpn)
        await hold_walks(bench, [page.vpn for page in blocks[:NUM_WALK]], [bench.cycle + 100000] * NUM_WALK)
        await bench.cycles(20)

        # Park the miss, then start the fences
        stamp = bench.finished
        sent_at = bench.cycle
        bench.send_miss(ctx, target.vpn)
        req = bench.misses[-1]
        await bench.cycles(20)
        assert req["id"] in bench.board.outstanding and target.vpn not in bench.walker.walked, \
            f"{name}: the miss was not accepted and held"
        if first is not None:
            bench.send_fence(**first)
        for count in range(OLD_WAIT_FENCES):
            bench.send_fence(**others[count % len(others)])
        await fences_done(bench, limit=4000)
        assert req["id"] in bench.board.outstanding, f"{name}: the miss was answered while the MSHR was full"

        # Release the walks and judge the answer
        bench.walker.fixed = {}
        for walk in bench.walker.engines:
            walk["end"] = bench.cycle
        await bench.drain()
        taken = answer_of(bench, req["id"], sent_at)
        fences = bench.board.fences_between(stamp, bench.finished)
        outcomes = {sm.lookup_retried(req, fences, reading) for reading in sm.HASH_READINGS}
        assert len(outcomes) == 1, f"{name}: the hash readings disagree on the outcome"
        expect = outcomes.pop()
        kind = {KIND_ENTRY: "an entry", KIND_FAULT: "a fault", KIND_RETRY: "a retry"}.get(taken[1]["kind"]) \
            if taken else "nothing"
        bench.log.info(f"{name}: miss stamped {stamp}, {len(fences)} fences behind, answered with {kind}, the model "
                       f"expects {'a retry' if expect else 'a walk'}")
        if taken is None or (taken[1]["kind"] == KIND_RETRY) != expect or \
                (target.vpn in bench.walker.walked) == expect:
            wrong.append((name, kind, "a retry" if expect else "a walk"))
    assert not wrong, f"old parked misses against the model (case, seen, expected): {wrong}"
    bench.finish("old parked miss")


# Fences of other contexts, none of which covers a V=0 fill of ASID 0x120 or matches its hashes
OTHER_CONTEXT_FENCES = [dict(use_asid=1, asid=ID_NEUTRAL), dict(virt=1, vmid=ID_NEUTRAL, type=1),
                        dict(use_addr=1, vpn=0x17A0000, use_asid=1, asid=ID_NEUTRAL),
                        dict(virt=1, gstage=1, vmid=ID_NEUTRAL, type=2)]

# Fences started while the walk result is held, around the 128 short forms
OLD_RESULT_FENCES = (120, sm.SLICE_SHORT_FORMS, sm.SLICE_SHORT_FORMS + 1, 160)


async def watch_l2_fills(bench, offers):
    """Record every fill that the L2 takes from the MSHR's fill register."""
    dut = bench.dut
    while not bench.stopped:
        await FallingEdge(dut.clk)
        if value(dut.rst_n) and value(dut.mshr_fill_valid) and value(dut.mshr_fill_ready):
            fill = FILL.unpack(value(dut.mshr_fill_msg))
            offers.append(dict(cycle=bench.cycle, ppn=fill["ppn"], seq=fill["seq"]))


@cocotb.test()
async def test_old_walk_result(dut):
    """A walk result waits in the walker's output register, untaken by the MSHR while the answers are held, and a
    second miss joins it. Then fences of other contexts start. Both misses must be answered with the walk's
    translation. When more than 128 fences have started since the result's stamp the slice must not install it,
    so the next miss to the page walks again, and after 120 or 128 it must install it, so the next miss hits the
    L2, as the slice model's rule 2 expects."""
    bench = SliceBench(dut, 41)
    await bench.start()
    bench.walker.nocache_rate = 0.0
    bench.walker.count = 4
    bench.walker.judge_presented = False
    bench.resend = False
    watch = JoinWatch(bench)
    offers = []
    cocotb.start_soon(watch_l2_fills(bench, offers))
    wrong = []
    for round_index, count in enumerate(OLD_RESULT_FENCES):
        bench.log.info(f"round {round_index}: {count} fences of other contexts")
        small = [bench.map_page(CTX_OLD, 0x7A0000 + 0x40 * round_index + 0x20 * k, SIZE_4K,
                                0x4800000 + 0x10 * round_index + k) for k in range(3)]
        vpn = 0x7B0000 + 0x100 * round_index + 2
        page = bench.map_page(CTX_OLD, vpn, SIZE_4K, 0x4900000 + round_index)
        answered = len(bench.answer_log)

        # Hold the answers so that the page's walk result waits as shown, as in the join case
        bench.fill_ready_rate = 0.0
        bench.walker.fixed = {small[0].vpn: 3, small[1].vpn: 4, small[2].vpn: 5, vpn: 14}
        for other_page in small:
            bench.send_miss(CTX_OLD, other_page.vpn)
        bench.send_miss(CTX_OLD, vpn)
        leader = bench.misses[-1]["id"]
        await bench.cycles(30)
        waiting = bench.walker.results[0] if bench.walker.results else None
        assert waiting is not None and waiting["req"]["vpn"] == vpn and waiting.get("shown"), \
            f"round {round_index}: the walk result of {vpn:#x} is not waiting to be taken"
        stamp = waiting["stamp"]

        # Join a second miss to the waiting result
        joins = len(watch.joins)
        bench.send_miss(CTX_OLD, vpn)
        joiner = bench.misses[-1]["id"]
        for _ in range(20):
            if len(watch.joins) > joins:
                break
            await bench.cycles(1)
        assert [miss for _, miss in watch.joins[joins:]] == [joiner], \
            f"round {round_index}: miss ID {joiner} did not join the waiting result ({watch.joins[joins:]})"

        # Start the fences while the result waits
        for index in range(count):
            bench.send_fence(**OTHER_CONTEXT_FENCES[index % len(OTHER_CONTEXT_FENCES)])
        await fences_done(bench, limit=4000)
        assert bench.walker.results and bench.walker.results[0] is waiting and waiting["stamp"] == stamp, \
            f"round {round_index}: the walk result of {vpn:#x} was taken or restamped during the fences"
        behind = (bench.started[-1][0] - stamp) % sm.SEQ_MOD
        bench.log.info(f"cycle {bench.cycle}: result stamped {stamp} waits {behind} fences behind the started count")

        # Release the answers
        released = bench.cycle
        bench.fill_ready_rate = 1.0
        await bench.drain()
        bench.walker.fixed = {}

        # Expect both misses answered with the walk's translation and stamp
        expect = page.fill_fields(vpn)["ppn"]
        answers = {fill["id"]: (req, fill) for _, req, fill in bench.answer_log[answered:]}
        for miss_id in (leader, joiner):
            req, fill = answers.get(miss_id, (None, None))
            assert fill is not None and fill["kind"] == KIND_ENTRY and fill["ppn"] == expect and \
                fill["seq"] == stamp, \
                f"round {round_index}: miss ID {miss_id} answered {fill}, not ppn {expect:#x} stamped {stamp}"
        req, fill = answers[leader]

        # Look the page up again after the install bound
        await bench.cycles(sm.INSTALL_BOUND)
        looked = bench.cycle
        hits, walks = bench.hits, bench.walker.walked.count(vpn)
        bench.send_miss(CTX_OLD, vpn)
        await bench.drain()
        hit = bench.hits == hits + 1 and bench.walker.walked.count(vpn) == walks

        # Check that the result reached the L2, so that P1 judged it
        reached = [offer for offer in offers if released <= offer["cycle"] < looked and offer["ppn"] == expect]
        assert len(reached) == 1 and reached[0]["seq"] == stamp, \
            f"round {round_index}: the L2 took the result {len(reached)} times ({reached})"

        # Judge the install by the model
        fences = bench.board.fences_between(stamp, bench.started[-1][0])
        outcomes = {sm.fill_installed(fill, req, fences, reading) for reading in sm.HASH_READINGS}
        assert len(outcomes) == 1, f"round {round_index}: the hash readings disagree on the install"
        installed = outcomes.pop()
        seen = "an L2 hit" if hit else "a walk"
        wanted = "an L2 hit" if installed else "a walk"
        bench.log.info(f"round {round_index}: {len(fences)} fences since the stamp, next miss got {seen}, "
                       f"the model expects {wanted}")
        if hit != installed:
            wrong.append((len(fences), seen, wanted))

        for other_page in small + [page]:
            bench.unmap(other_page)
        bench.send_fence(use_asid=1, asid=ID_REQUEST)
        await bench.drain()
    assert not wrong, f"old walk results against the model (fences, seen, expected): {wrong}"
    bench.finish("old walk result")


def run_slice_unit(test_module, run_name, testcase=None, narrow=False):
    """Build the slice pipeline testbench with its bound checkers and run the cases of one module.

    The narrow build has 8-bit fence numbers, for the cases that reach the aged limit.
    """
    from bsw_runner import REPO, build_root, run
    sources = [HERE / "bsw_slice_unit_tb.v"]
    sources += sorted((REPO / "rtl" / "l2").glob("*.v"))
    sources += sorted((REPO / "rtl" / "mshr").glob("*.v"))
    sources += [REPO / "rtl" / "chk" / "bsw_chk.v"]
    sources += sorted((REPO / "rtl" / "common").glob("*.v"))

    # Fail rather than run without the checkers, which hold the single-match, answer, contract and
    # fence removal checks
    sva = [REPO / "rtl" / "sva" / name for name in ("bsw_l2_sva.sv", "bsw_mshr_sva.sv", "bsw_bind_l2.sv",
                                                    "bsw_contract_slice.sv", "bsw_formal_twin_l2_fenced.sv",
                                                    "bsw_formal_twin_bind_l2_fenced.sv",
                                                    "bsw_formal_twin_l2_fence.sv")]
    sva.append(HERE / "bsw_slice_unit_bind.sv")
    missing = [path.name for path in sva if not path.exists()]
    assert not missing, f"slice checkers missing: {missing}"
    sources += sva
    run_dir = build_root() / run_name
    run_dir.mkdir(parents=True, exist_ok=True)
    path = os.pathsep.join(filter(None, [str(HERE), str(HERE.parents[1]), os.environ.get("PYTHONPATH", "")]))
    env = {"PYTHONPATH": path}
    if narrow:
        env[NARROW] = "1"
    run("slice_unit_narrow" if narrow else "slice_unit", "bsw_slice_unit_tb", sources, test_module,
        parameters=PARAMS, test_dir=str(run_dir), testcase=testcase, defines={NARROW: 1} if narrow else None,
        extra_env=env, build_args=["-CFLAGS", "-O0"])


def test_slice_unit():
    """Build the slice pipeline testbench and run every case."""
    run_slice_unit("test_slice", "slice_unit_run")


def test_slice_unit_narrow():
    """Build the slice pipeline testbench with 8-bit fence numbers and run the case that reaches the aged limit."""
    run_slice_unit("test_slice", "slice_unit_narrow_run", testcase="test_aged_response_head", narrow=True)
