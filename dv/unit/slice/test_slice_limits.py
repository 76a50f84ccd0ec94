"""Slice under slow memory and late PMA/PMP checks"""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import slice_model as sm  # noqa: E402
from bsw_runner import stimulus_seed  # noqa: E402
from slice_model import (ACC_EXEC, ACC_READ, ACC_WRITE, FILL, FMSG, KIND_ENTRY, KIND_RETRY, MISS,  # noqa: E402
                         PRIV_S, PRIV_U, SIZE_4K, Page, PageMap, Scoreboard)
from test_slice_pwc import PARAMS, Tables, value  # noqa: E402

MODE_SV48 = sm.D["BSW_MODE_SV48"]
FENCE_SFENCE, FENCE_HFENCE, FENCE_GVMA = 0, 1, 2
MAX_FENCES = 4

# Misses open at once, as two L1s with four miss slots each can have
OPEN_MISSES = 8
PPN_MASK = (1 << 44) - 1

# PTE bits
PTE_V, PTE_R, PTE_W, PTE_X, PTE_U, PTE_G, PTE_A, PTE_D = 1, 2, 4, 8, 16, 32, 64, 128

# Latencies in cycles: a fast memory for warming up, and the slow one under test
FAST = dict(read=(2, 12), atomic=(2, 12), check=(1, 4))
SLOW = dict(read=(300, 1500), atomic=(300, 1500), check=(100, 600))

# Longest walk the slow memory allows: four reads and three AtomicCompares, each after its check
WALK_WINDOW = 4 * (SLOW["check"][1] + SLOW["read"][1]) + 3 * (SLOW["check"][1] + SLOW["atomic"][1]) + 500


class Space:
    """One translation context with its own Sv48 or Sv48x4 tables"""

    def __init__(self, bench, virt, number, adue):
        self.tables = Tables(bench.memory, bench.alloc, root_pages=4 if virt else 1, user=virt)
        self.virt = virt
        if virt:
            self.fields = dict(space=0, virt=1, vmid=number, asid=0, s1_mode=0, s1_ppn=0, s2_mode=MODE_SV48,
                               s2_ppn=self.tables.root, s1_adue=0, s2_adue=adue, s1_pbmte=1, s2_pbmte=1)
        else:
            self.fields = dict(space=0, virt=0, vmid=0, asid=number, s1_mode=MODE_SV48, s1_ppn=self.tables.root,
                               s2_mode=0, s2_ppn=0, s1_adue=adue, s2_adue=0, s1_pbmte=1, s2_pbmte=1)
        self.vpns = []
        self.live = []
        self.fresh = []

    def leaf_address(self, vpn):
        return self.tables.address(self.tables.table_of(vpn, 0), vpn, 0)


class LimitsBench:
    """Drives one slice with a slow AXI subordinate, a late PMA/PMP checker, an L1 side and a shootdown model"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.seed = stimulus_seed(seed)
        self.log.info(f"slice limits bench with stimulus seed {self.seed}")
        self.rng = random.Random(self.seed)
        self.cycle = 0
        self.in_reset = True
        self.memory = {}
        self.next_page = 0x80000
        self.pages = PageMap()
        self.board = Scoreboard(self.pages, self.log)
        self.board.walk_window = WALK_WINDOW
        self.errors = self.board.errors
        self.leaves = {}
        self.latency = dict(FAST)
        self.ready_rate = 0.8
        self.fill_ready_rate = 0.8

        # L1 side
        self.misses = []
        self.free_ids = list(range(64))
        self.rng.shuffle(self.free_ids)
        self.resends = []
        self.finished = 0
        self.accepted = 0
        self.resent = 0
        self.answers = []

        # Shootdown side
        self.fences = []
        self.unacked = []
        self.next_seq = 1
        self.turn = False
        self.turn_cycles = 0
        self.owed = 0
        self.hold_before = 1
        self.issued_before = 0
        self.turns = 0
        self.held_by_atomic = 0
        self.aw_before = 0

        # Memory side
        self.open = {}
        self.sending = {"aw": None, "beats": []}
        self.r_head = None
        self.b_head = None
        self.checks = []
        self.last_check_due = 0
        self.longest = dict(read=0, atomic=0, check=0)
        self.counts = dict(reads=0, atomics=0, lost=0, checks=0)

    def alloc(self, pages):
        base = (self.next_page + pages - 1) // pages * pages
        self.next_page = base + pages
        return base

    # Page tables and the page map
    def page_of(self, space, vpn, pte):
        if not pte & PTE_V:
            return None
        bits = {name: (pte >> shift) & 1 for name, shift in
                (("r", 1), ("w", 2), ("x", 3), ("u", 4), ("a", 6), ("d", 7))}
        ppn = (pte >> 10) & PPN_MASK
        fields = space.fields
        if space.virt:
            return Page(0, 1, fields["vmid"], 0, False, vpn, SIZE_4K, ppn,
                        perms=dict(r=1, w=1, x=1, u=1, a=1, d=1),
                        s2_perms={name: bits[name] for name in "rwxd"}, born=self.cycle)
        return Page(0, 0, 0, fields["asid"], bool(pte & PTE_G), vpn, SIZE_4K, ppn, perms=bits, born=self.cycle)

    def set_leaf(self, space, vpn, pte):
        """Store a leaf PTE and give its translation a new lifetime from this cycle."""
        address = space.leaf_address(vpn)
        self.memory[address] = pte
        _, _, old = self.leaves.get(address, (None, None, None))
        if old is not None:
            self.pages.remove(old, self.cycle)
        page = self.page_of(space, vpn, pte)
        if page is not None:
            self.pages.add(page)
        self.leaves[address] = (space, vpn, page)

    def map_random(self, space, vpn):
        rng = self.rng
        ppn = rng.randrange(0x100000, 0x800000)
        if space.virt:
            flags = PTE_V | PTE_R | PTE_U | PTE_A | (PTE_W if rng.random() < 0.8 else 0) | \
                (PTE_X if rng.random() < 0.5 else 0) | (PTE_D if rng.random() < 0.5 else 0)
        else:
            flags = PTE_V | PTE_R | (PTE_W if rng.random() < 0.7 else 0) | (PTE_X if rng.random() < 0.3 else 0) | \
                (PTE_U if rng.random() < 0.3 else 0) | (PTE_A if rng.random() < 0.6 else 0) | \
                (PTE_D if rng.random() < 0.4 else 0)
        self.set_leaf(space, vpn, (ppn << 10) | flags)

    def build(self):
        """Two single-stage spaces, one with hardware A/D update, and one G-stage-only space with it.

        Misses go to every other page of a space until open_all is called, so the pages first used at the
        slow memory still need their A/D updates."""
        self.spaces = [Space(self, 0, 1, 1), Space(self, 0, 2, 0), Space(self, 1, 5, 1)]
        for index, space in enumerate(self.spaces):
            base = 0x40000 * (index + 1)
            space.vpns = [base + k for k in range(10)] + [base + 0x200 * k for k in range(1, 4)]
            space.live = space.vpns[::2]
            for vpn in space.vpns:
                # Leave some single-stage pages unmapped for page faults
                if space.virt or self.rng.random() < 0.85:
                    self.map_random(space, vpn)
                else:
                    space.tables.table_of(vpn, 0)

    def open_all(self):
        """Let misses reach every page, and clear A and D of the pages not yet used where hardware sets them."""
        for space in self.spaces:
            adue = space.fields["s2_adue" if space.virt else "s1_adue"]
            for vpn in space.vpns:
                pte = self.memory.get(space.leaf_address(vpn), 0)
                if adue and vpn not in space.live and pte & PTE_V:
                    self.set_leaf(space, vpn, pte & ~(PTE_D if space.virt else PTE_A | PTE_D))
            space.fresh = [vpn for vpn in space.vpns if adue and vpn not in space.live]
            space.live = list(space.vpns)

    def remap(self, space):
        """Move one page to a new frame and queue a fence that covers it."""
        rng = self.rng
        vpn = rng.choice(space.vpns)
        self.map_random(space, vpn)
        fields = space.fields
        if space.virt:
            form = rng.choice(["addr", "addr", "vmid", "all"])
            self.send_fence(virt=1, gstage=1, type=FENCE_GVMA, vmid=fields["vmid"], use_addr=int(form == "addr"),
                            vpn=vpn, all_vmid=int(form == "all"))
        else:
            form = rng.choice(["addr", "addr", "addr_asid", "asid", "all"])
            self.send_fence(use_addr=int(form.startswith("addr")), vpn=vpn,
                            use_asid=int(form in ("addr_asid", "asid")), asid=fields["asid"])

    def other_fence(self):
        """Queue a fence of a context the spaces do not use."""
        if self.rng.random() < 0.5:
            self.send_fence(use_asid=1, asid=9)
        else:
            self.send_fence(virt=1, type=FENCE_HFENCE, vmid=7, use_addr=1, vpn=self.rng.randrange(1 << 20))

    # Stimulus helpers
    def send_miss(self, space, vpn, acc, priv):
        if not self.free_ids:
            return None
        req = dict(space.fields, id=self.free_ids.pop(), vpn=vpn, acc=acc, priv=priv, sum=0, mxr=0, vsum=0,
                   vmxr=0, hlvx=0, seq=self.finished, space_of=space)
        self.misses.append(req)
        return req

    def random_miss(self):
        rng = self.rng
        fresh = [space for space in self.spaces if space.fresh]
        space = rng.choice(fresh if fresh and rng.random() < 0.5 else self.spaces)
        vpn = rng.choice(space.fresh if space.fresh and rng.random() < 0.7 else space.live)
        page = self.pages.current(dict(space.fields, vpn=vpn))
        acc = rng.choice([ACC_READ, ACC_READ, ACC_WRITE, ACC_WRITE, ACC_EXEC])
        priv = PRIV_U if page is not None and page.perms["u"] else PRIV_S
        if rng.random() < 0.1:
            priv = rng.choice([PRIV_U, PRIV_S])
        return self.send_miss(space, vpn, acc, priv)

    def send_fence(self, **fields):
        fence = dict(nop=0, virt=0, gstage=0, use_addr=0, vpn=0, use_asid=0, asid=0, all_vmid=0, vmid=0,
                     type=FENCE_SFENCE, hart=0, bcast=0)
        fence.update(fields)
        self.fences.append(fence)

    def set_latency(self, latency):
        self.latency = dict(latency)
        self.log.info(f"cycle {self.cycle}: reads {latency['read']}, AtomicCompares {latency['atomic']}, "
                      f"PMA/PMP checks {latency['check']} cycles")

    # Cycle loop
    def drive_idle(self):
        dut = self.dut
        for name in ("miss_valid", "miss_msg", "fill_ready", "fence_valid", "fence_msg", "ac_hold",
                     "m_axi_arready", "m_axi_awready", "m_axi_wready", "m_axi_rvalid", "m_axi_rid", "m_axi_rdata",
                     "m_axi_rresp", "m_axi_rlast", "m_axi_bvalid", "m_axi_bid", "m_axi_bresp", "pmp_req_ready",
                     "pmp_rsp_valid", "pmp_rsp_deny"):
            getattr(dut, name).value = 0

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if self.in_reset:
                self.drive_idle()
                continue
            self.step()

    def step(self):
        dut, now = self.dut, self.cycle
        if value(dut.fence_ack):
            if not self.unacked:
                self.board._error(f"cycle {now}: acknowledgment with no fence outstanding")
            else:
                self.finished = self.unacked.pop(0)
        self.check_step(now)
        self.read_step(now)
        self.atomic_step(now)
        self.response_step(now)
        self.shoot_step()
        self.l1_step(now)

    def check_step(self, now):
        """Answer PMA/PMP checks in request order, each allowed after its own latency."""
        dut, rng = self.dut, self.rng
        head = self.checks[0] if self.checks and self.checks[0]["due"] <= now else None
        dut.pmp_rsp_valid.value = int(head is not None)
        dut.pmp_rsp_deny.value = 0
        if head is not None:
            self.checks.pop(0)
            self.longest["check"] = max(self.longest["check"], now - head["at"])
        ready = rng.random() < self.ready_rate
        dut.pmp_req_ready.value = int(ready)
        if ready and value(dut.pmp_req_valid):
            due = max(now + rng.randint(*self.latency["check"]), self.last_check_due + 1)
            self.last_check_due = due
            self.checks.append(dict(at=now, due=due))
            self.counts["checks"] += 1

    def read_step(self, now):
        dut, rng = self.dut, self.rng
        ready = rng.random() < self.ready_rate
        dut.m_axi_arready.value = int(ready)
        if ready and value(dut.m_axi_arvalid):
            read_id = value(dut.m_axi_arid)
            if read_id in self.open:
                self.board._error(f"cycle {now}: read ID {read_id} reused while outstanding")
            self.open[read_id] = dict(atomic=False, address=value(dut.m_axi_araddr), at=now, r_due=now +
                                      rng.randint(*self.latency["read"]), b_due=None)
            self.counts["reads"] += 1

    def atomic_step(self, now):
        """Take AW and both W beats of an AtomicCompare in either order, then time its responses."""
        dut, rng = self.dut, self.rng
        aw_ready = rng.random() < self.ready_rate
        w_ready = rng.random() < self.ready_rate
        dut.m_axi_awready.value = int(aw_ready)
        dut.m_axi_wready.value = int(w_ready)
        awvalid = value(dut.m_axi_awvalid)
        if awvalid and not self.aw_before and self.hold_before:
            self.board._error(f"cycle {now}: AtomicCompare presented after a cycle with ac_hold high")
        self.aw_before = awvalid
        if aw_ready and awvalid:
            self.sending["aw"] = (value(dut.m_axi_awid), value(dut.m_axi_awaddr))
        if w_ready and value(dut.m_axi_wvalid):
            self.sending["beats"].append(value(dut.m_axi_wdata))
        if self.sending["aw"] is not None and len(self.sending["beats"]) == 2:
            atomic_id, address = self.sending["aw"]
            compare, swap = self.sending["beats"]
            self.sending = {"aw": None, "beats": []}
            if atomic_id in self.open:
                self.board._error(f"cycle {now}: AtomicCompare ID {atomic_id} reused while outstanding")
            self.open[atomic_id] = dict(atomic=True, address=address, compare=compare, swap=swap, at=now,
                                        r_due=now + rng.randint(*self.latency["atomic"]),
                                        b_due=now + rng.randint(*self.latency["atomic"]))
            self.counts["atomics"] += 1

    def atomic_result(self, access):
        """Make the compare and swap when the R beat leaves, and return the old value."""
        old = self.memory.get(access["address"], 0)
        if old == access["compare"]:
            space, vpn, _ = self.leaves.get(access["address"], (None, None, None))
            if space is None:
                self.board._error(f"cycle {self.cycle}: AtomicCompare of {access['address']:#x}, which holds "
                                  "no leaf")
            else:
                self.set_leaf(space, vpn, access["swap"])
        else:
            self.counts["lost"] += 1
        return old

    def response_step(self, now):
        """Return R beats and B responses out of order once due, R never backpressured."""
        dut, rng = self.dut, self.rng
        if self.r_head is None:
            due = [key for key, access in self.open.items() if access["r_due"] is not None and access["r_due"] <= now]
            if due:
                self.r_head = rng.choice(due)
                access = self.open[self.r_head]
                access["data"] = self.atomic_result(access) if access["atomic"] else \
                    self.memory.get(access["address"], 0)
        dut.m_axi_rvalid.value = int(self.r_head is not None)
        if self.r_head is not None:
            access = self.open[self.r_head]
            dut.m_axi_rid.value = self.r_head
            dut.m_axi_rdata.value = access["data"]
            dut.m_axi_rresp.value = 0
            dut.m_axi_rlast.value = 1
            if value(dut.m_axi_rready):
                access["r_due"] = None
                self.longest["atomic" if access["atomic"] else "read"] = max(
                    self.longest["atomic" if access["atomic"] else "read"], now - access["at"])
                self.retire(self.r_head)
                self.r_head = None
        if self.b_head is None:
            due = [key for key, access in self.open.items() if access["b_due"] is not None and access["b_due"] <= now]
            if due:
                self.b_head = rng.choice(due)
        dut.m_axi_bvalid.value = int(self.b_head is not None)
        if self.b_head is not None:
            dut.m_axi_bid.value = self.b_head
            dut.m_axi_bresp.value = 0
            if value(dut.m_axi_bready):
                access = self.open[self.b_head]
                access["b_due"] = None
                self.longest["atomic"] = max(self.longest["atomic"], now - access["at"])
                self.retire(self.b_head)
                self.b_head = None

    def retire(self, key):
        access = self.open[key]
        if access["r_due"] is None and access["b_due"] is None:
            del self.open[key]

    def shoot_step(self):
        """Give the slice A/D turns and broadcast fences only between them, as the shootdown unit does."""
        dut = self.dut
        waiting = value(dut.ac_waiting)
        issued = value(dut.ac_issued)
        starving = self.starving()

        # Owe the fences waiting at the end of a turn their acceptance, unless the starvation guard is closed
        due = waiting and (not self.owed or starving)
        if self.turn:
            self.turn_cycles += 1
            if self.turn_cycles >= 2 and not waiting:
                self.turn = False
                self.owed = len(self.fences)
        elif due and not self.unacked:
            self.turn = True
            self.turn_cycles = 0
            self.turns += 1
        hold = int(not self.turn)
        dut.ac_hold.value = hold

        # Broadcast a fence two cycles into the hold and after every AtomicCompare has completed
        ready = hold and self.hold_before and not self.issued_before and not issued and not due and not starving
        if self.fences and (issued or self.issued_before):
            self.held_by_atomic += 1
        self.hold_before = hold
        self.issued_before = issued
        if self.fences and ready and len(self.unacked) < MAX_FENCES:
            fence = self.fences.pop(0)
            fence["seq"] = self.next_seq
            self.next_seq = (self.next_seq + 1) % sm.SEQ_MOD
            dut.fence_valid.value = 1
            dut.fence_msg.value = FMSG.pack(**fence)
            self.board.fence_sent(fence, self.cycle)
            self.unacked.append(fence["seq"])
            self.owed = max(0, self.owed - 1)
        else:
            dut.fence_valid.value = 0

    def starving(self):
        """The starvation guard of the L1s: no fence is accepted while a miss has been retried four times."""
        limit = sm.D["BSW_RETRY_LIMIT"]
        waiting = self.misses + [req for _, req in self.resends] + \
            [req for req, _ in self.board.outstanding.values()]
        return any(req.get("retries", 0) >= limit for req in waiting)

    def l1_step(self, now):
        dut = self.dut

        # Resend a retried or dropped miss once its fence is applied, with the context current then
        for wait_seq, req in list(self.resends):
            if ((self.finished - wait_seq) % sm.SEQ_MOD) < sm.SEQ_MOD // 2:
                self.resends.remove((wait_seq, req))
                self.misses.append(dict(req, seq=self.finished, retries=req.get("retries", 0) + 1,
                                        **req["space_of"].fields))
                self.resent += 1

        # Answers, checked against the page map and the fences
        fill_ready = self.rng.random() < self.fill_ready_rate
        dut.fill_ready.value = int(fill_ready)
        if fill_ready and value(dut.fill_valid):
            fill = FILL.unpack(value(dut.fill_msg))
            req = self.board.outstanding.get(fill["id"], (None, 0))[0]
            if req is not None and not req["virt"]:
                # No stage reads the S2 bits of a V=0 answer
                fill.update(s2_r=0, s2_w=0, s2_x=0, s2_d=0)
            verdict = self.l1_verdict(fill, req)
            self.board.answer(fill, now, horizon=self.finished if verdict == "used" else None)
            self.answers.append((now, req, fill))
            if req is not None and (fill["kind"] == KIND_RETRY or verdict == "dropped"):
                self.resends.append((fill["seq"], req))
            elif req is not None:
                self.free_ids.append(fill["id"])

        # Misses, one at a time
        if self.misses:
            req = self.misses[0]
            dut.miss_valid.value = 1
            dut.miss_msg.value = MISS.pack(**{name: req[name] for name, _, _ in MISS.fields})
            if value(dut.miss_ready):
                self.misses.pop(0)
                self.board.sent(req, now)
                self.accepted += 1
        else:
            dut.miss_valid.value = 0

    def l1_verdict(self, fill, req):
        """Judge an answer stamped behind its miss's number as the L1 does, or return None.

        The L1 drops such a fill and sends the miss again when more than eight fences lie between its stamp
        and the L1's count, or one of them covers the fill. Otherwise it uses the fill."""
        if req is None or fill["kind"] == KIND_RETRY:
            return None
        behind = (req["seq"] - fill["seq"]) % sm.SEQ_MOD
        if behind == 0 or behind >= sm.SEQ_MOD // 2:
            return None
        gap = (self.finished - fill["seq"]) % sm.SEQ_MOD
        between = [fence for seq, (fence, _) in self.board.fences.items()
                   if 0 < (seq - fill["seq"]) % sm.SEQ_MOD <= gap]
        covered = any(sm.fence_covers_fill(fence, fill, req) for fence in between)
        return "dropped" if gap > sm.L1_FENCE_HISTORY or covered else "used"

    # Phases
    async def start(self):
        dut = self.dut
        self.drive_idle()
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
        for _ in range(5):
            await FallingEdge(dut.clk)

    def idle(self):
        return not (self.misses or self.board.outstanding or self.fences or self.unacked or self.resends or
                    self.open or self.checks)

    def status(self):
        return (f"cycle {self.cycle}: {self.accepted} misses accepted, {len(self.board.outstanding)} open, "
                f"answers {self.board.counts}, {self.counts['reads']} reads, {self.counts['atomics']} "
                f"AtomicCompares ({self.counts['lost']} lost), {self.counts['checks']} checks, fences "
                f"{self.next_seq - 1} sent and {len(self.unacked)} unacknowledged, longest {self.longest}")

    async def traffic(self, cycles, miss_rate, remap_rate, fence_rate):
        for index in range(cycles):
            if self.rng.random() < miss_rate and len(self.misses) + len(self.board.outstanding) < OPEN_MISSES:
                self.random_miss()
            if self.rng.random() < remap_rate and len(self.fences) < 2:
                self.remap(self.rng.choice(self.spaces))
            if self.rng.random() < fence_rate and len(self.fences) < 2:
                self.other_fence()
            if index % 5000 == 4999:
                self.log.info(self.status())
            await FallingEdge(self.dut.clk)

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"{what} did not happen in {limit} cycles: {self.status()}")

    async def drain(self, limit):
        for _ in range(limit):
            if self.idle():
                break
            await FallingEdge(self.dut.clk)
        self.log.info(f"drained: {self.status()}")
        if not self.idle():
            dut = self.dut
            for req, sent_at in self.board.outstanding.values():
                self.log.info(f"open miss ID {req['id']} vpn {req['vpn']:#x} V {req['virt']} access {req['acc']} "
                              f"seq {req['seq']} retries {req.get('retries', 0)} accepted in cycle {sent_at}")
            self.log.info(f"ac_waiting {value(dut.ac_waiting)} ac_issued {value(dut.ac_issued)}, turn {self.turn}, "
                          f"{len(self.fences)} fences waiting, {self.owed} owed, starving {self.starving()}")
        assert self.idle(), f"slice not idle after {limit} cycles: {len(self.misses)} misses waiting, " \
            f"{len(self.board.outstanding)} open, fences {self.unacked} unacknowledged, " \
            f"{len(self.open)} AXI accesses and {len(self.checks)} checks open"

    def finish(self, name):
        self.log.info(f"{name}: {self.status()}, {self.turns} A/D turns, {self.held_by_atomic} cycles with a "
                      f"fence held behind an AtomicCompare, {self.resent} misses resent")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


@cocotb.test()
async def test_slow_memory_random(dut):
    """Random misses, remaps and fences over a slice whose reads and AtomicCompares take 300 to 1,500 cycles
    and whose PMA/PMP checks take 100 to 600, after a warm-up at a fast memory."""
    bench = LimitsBench(dut, 41)
    bench.build()
    await bench.start()
    await bench.traffic(1500, miss_rate=0.3, remap_rate=0.0, fence_rate=0.0)
    bench.set_latency(SLOW)
    bench.open_all()
    fast = dict(bench.counts, fences=bench.next_seq - 1)
    await bench.traffic(30000, miss_rate=0.05, remap_rate=0.0008, fence_rate=0.0005)
    await bench.drain(WALK_WINDOW * 3)
    slow = {name: bench.counts[name] - fast[name] for name in ("reads", "atomics", "checks")}
    slow["fences"] = bench.next_seq - 1 - fast["fences"]
    bench.log.info(f"at the slow memory: {slow}")
    for name, (low, _) in SLOW.items():
        if bench.longest[name] < low:
            bench.board._error(f"no {name} took the slow latency (longest {bench.longest[name]} cycles)")
    if slow["atomics"] < 2 or slow["fences"] < 8:
        bench.board._error(f"too few AtomicCompares or fences at the slow memory: {slow}")
    bench.finish("slow memory random")


@cocotb.test()
async def test_slow_atomic_compares(dut):
    """Three stores that set D by AtomicCompares of 1,400 cycles, after reads of 1,500 and checks of 600 cycles,
    with a fence presented while the first AtomicCompare is outstanding."""
    bench = LimitsBench(dut, 42)
    bench.build()
    space = bench.spaces[0]
    vpns = space.vpns[:3]
    for vpn in vpns:
        bench.set_leaf(space, vpn, (bench.rng.randrange(0x100000, 0x800000) << 10) | PTE_V | PTE_R | PTE_W | PTE_A)
    await bench.start()

    # Warm the walk caches with loads at the fast memory
    for vpn in vpns:
        bench.send_miss(space, vpn, ACC_READ, PRIV_S)
    await bench.drain(2000)

    # Present a fence while the first store's AtomicCompare is outstanding, then two more stores
    bench.set_latency(dict(read=(1500, 1500), atomic=(1400, 1400), check=(600, 600)))
    atomics = bench.counts["atomics"]
    stores = [bench.send_miss(space, vpns[0], ACC_WRITE, PRIV_S)]
    await bench.until(lambda: value(dut.ac_issued), 10000, "the first AtomicCompare")
    presented = bench.cycle
    bench.send_fence(use_asid=1, asid=9)
    for vpn in vpns[1:]:
        stores.append(bench.send_miss(space, vpn, ACC_WRITE, PRIV_S))
    await bench.until(lambda: not bench.fences, 10000, "the fence broadcast")
    bench.log.info(f"fence presented in cycle {presented} while an AtomicCompare was outstanding, broadcast "
                   f"in cycle {bench.cycle}")
    await bench.drain(WALK_WINDOW * 2)

    # Every store is answered with D set in its entry
    for req in stores:
        fills = [fill for _, answered, fill in bench.answers if answered is req]
        if not fills or fills[-1]["kind"] != KIND_ENTRY or not fills[-1]["s1_d"]:
            bench.board._error(f"store to vpn {req['vpn']:#x} answered {fills[-1:] or 'never'}, not with D set")
    if bench.counts["atomics"] - atomics < len(stores):
        bench.board._error(f"{bench.counts['atomics'] - atomics} AtomicCompares for {len(stores)} stores")
    bench.finish("slow AtomicCompares")


def test_slice_limits():
    """Build the slice walk testbench with its bound checkers and run the slow-memory cases."""
    from bsw_runner import REPO, build_root, read_filelist, run
    slice_units = ("common", "chk", "l2", "mshr", "walk", "pwc", "mem", "slice")
    sources = [path for path in read_filelist("bsw_full.f") if path.parent.name in slice_units]
    sources.append(HERE / "bsw_slice_walk_tb.v")

    # Bind the same checkers as the walk-cache cases, so that both share one build
    sva_names = ["bsw_l2_sva.sv", "bsw_mshr_sva.sv", "bsw_bind_l2.sv", "bsw_walk_sva.sv", "bsw_walk_engine_sva.sv",
                 "bsw_walk_ad_sva.sv", "bsw_mem_sva.sv", "bsw_pwc_sva.sv", "bsw_bind_walk.sv",
                 "bsw_contract_slice.sv", "bsw_contract_mem.sv", "bsw_bind_contract_mem.sv",
                 "bsw_formal_twin_l2_fence.sv", "bsw_formal_twin_walk_fence.sv", "bsw_formal_twin_pwc_fence.sv",
                 "bsw_formal_twin_l2_stamp.sv", "bsw_formal_twin_l2_fenced.sv", "bsw_formal_twin_mshr_stamp.sv",
                 "bsw_formal_twin_bind_fence.sv"]
    sva = [REPO / "rtl" / "sva" / name for name in sva_names] + [HERE / "bsw_slice_walk_bind.sv"]
    missing = [path.name for path in sva if not path.exists()]
    assert not missing, f"slice checkers missing: {missing}"
    run_dir = build_root() / "slice_limits_run"
    run_dir.mkdir(parents=True, exist_ok=True)
    path = os.pathsep.join(filter(None, [str(HERE), str(HERE.parents[1]), os.environ.get("PYTHONPATH", "")]))
    run("slice_walk", "bsw_slice_walk_tb", sources + sva, "test_slice_limits", parameters=PARAMS,
        test_dir=str(run_dir), extra_env={"PYTHONPATH": path}, build_args=["-CFLAGS", "-O0"])
