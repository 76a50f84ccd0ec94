"""L1 TLB unit test against its own model and a model slice"""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
REPO = DV.parent
for folder in (DV, HERE):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from bsw_runner import stimulus_seed  # noqa: E402
from l1_model import (  # noqa: E402
    BARE, CAUSE_PAGE, EXEC, READ, SIZE_CODE, SIZE_ORDER, SIZE_PAGES, SV39, SV48, ATP_CODE, WRITE, U, S, M, D,
    Context, Fence, Leaf, Outcome, Request, VersionedTable, address_check, expected, field_of, first_stage_gpa,
    L1_FENCE_HISTORY, RETRY_LIMIT, SEQ_MASK, fences_behind, fill_dropped, pack, walk)

L1_INDEX = 5
HART_INDEX = 2
OTHER_HART = 3

# Slices that each L1 of the testbench folds its home slice for
NUM_SLICES = {8: 2, 48: 4}
MASK56 = (1 << 56) - 1


def home_slice(vpn, num_slices):
    """Fold VA bits 49 to 21 (VPN bits 37 to 9) in groups of log2(num_slices) bits, lowest first."""
    width = num_slices.bit_length() - 1
    home = 0
    for bit in range(9, 38):
        if width and vpn >> bit & 1:
            home ^= 1 << ((bit - 9) % width)
    return home


def value_of(handle):
    value = handle.value
    try:
        return value.to_unsigned()
    except AttributeError:
        return int(value)


# Address spaces: (satp-style mode, asid or vmid, root) and their tables
V0_SPACES = {"AS1": (SV39, 1, 0x1000), "AS2": (SV48, 2, 0x2000), "AS3": (SV39, 3, 0x3000)}
VS_SPACES = {"VS1": (SV39, 1, 0x4000), "VS3": (SV48, 7, 0x7000), "VSBARE": (BARE, 0, 0)}
G_SPACES = {"G1": (SV39, 5, 0x5000), "G2": (SV48, 6, 0x6000), "GBARE": (BARE, 0, 0)}

SHARED_VPN = 0x00123          # one 4 KiB page mapped non-global in AS1 and global in AS3
GPA_PAGES = 0x4000            # guest physical footprint, 64 MiB


def atp_value(mode, tag, root, tag_shift=44):
    return (ATP_CODE[mode] << 60) | (tag << tag_shift) | root


class Bench:
    """Cycle-stepped drivers, a model slice and the scoreboard of one L1."""

    def __init__(self, dut, seed, entries, small_pool=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.entries = entries
        self.cycle = 0
        self.errors = []
        self.log = dut._log
        self.build_tables(small_pool)
        self.reset_state()
        self.stats = {"requests": 0, "responses": 0, "misses": 0, "fills": 0, "fences": 0, "acks": 0,
                      "ctx": 0, "retry_fills": 0, "stale_fills": 0, "installs": 0, "virt_responses": 0,
                      "virt_two_cycle": 0, "faults": 0, "hits_under_four": 0, "hit_latency": []}
        # knobs
        self.req_rate = 0.7
        self.rsp_ready_rate = 0.8
        self.miss_ready_rate = 0.8
        self.fence_rate = 0.01
        self.ctx_rate = 0.005
        self.remap_rate = 0.004
        self.retry_rate = 0.04
        self.fill_delay = (2, 30)
        self.send_delay = (0, 12)
        self.stale_rate = 0.4
        self.slice_fence_delay = (1, 20)
        self.allow_virt = True
        self.allow_m = True
        self.slice_hold = False
        self.forced_retries = 0
        self.nocache_rate = 0.05
        self.forced_retry_seq = None
        self.miss_seqs = []

    # Tables
    def build_tables(self, small_pool):
        rng = self.rng
        self.s1_tables = {}
        self.vpn_pool = {}
        pool_count = 12 if small_pool else 40
        for name, (mode, _, root) in list(V0_SPACES.items()) + list(VS_SPACES.items()):
            if mode == BARE:
                continue
            table = VersionedTable()
            pool = []
            used = set()
            for index in range(pool_count):
                sizes = ["4K"] * 6 + ["64K", "2M", "2M", "1G"] + (["512G"] if mode == SV48 else [])
                size = rng.choice(sizes)
                pages = SIZE_PAGES[size]
                region = rng.randrange(0, 64) if size in ("4K", "64K") else rng.randrange(0, 8)
                if size == "4K":
                    base = (region << 12) | (rng.randrange(0, 512) & ~0)
                elif size == "64K":
                    base = (region << 12) | (rng.randrange(0, 32) << 4)
                elif size == "2M":
                    base = (64 + region) << 9
                elif size == "1G":
                    base = (4 + region) << 18
                else:
                    base = (2 + (region & 1)) << 27
                if mode == SV39:
                    base &= (1 << 27) - 1
                if any(self.overlaps(base, size, b, s) for b, s in used):
                    continue
                used.add((base, size))
                virt = name.startswith("VS")
                ppn = rng.randrange(0, GPA_PAGES if virt else (1 << 30)) & ~(pages - 1)
                leaf = Leaf(ppn=ppn, size=size, r=1, w=rng.random() < 0.8, x=rng.random() < 0.5,
                            u=rng.random() < 0.7, g=0, a=1, d=rng.random() < 0.7,
                            pbmt=rng.choice([0, 0, 1, 2]))
                table.add(base, leaf)
                pool.append((base, size))
            self.s1_tables[root] = table
            self.vpn_pool[root] = pool
        # one page non-global under AS1 and global under AS3
        for space, g in (("AS1", 0), ("AS3", 1)):
            root = V0_SPACES[space][2]
            table = self.s1_tables[root]
            for key in list(table.keys):
                if self.overlaps(key[0], key[1], SHARED_VPN, "4K"):
                    del table.keys[key]
                    self.vpn_pool[root].remove(key)
            table.add(SHARED_VPN, Leaf(ppn=0x5A000 + g * 0x1000, size="4K", r=1, w=1, x=1, u=1, g=g))
            self.vpn_pool[root].append((SHARED_VPN, "4K"))
        self.g_tables = {}
        for name, (mode, _, root) in G_SPACES.items():
            if mode == BARE:
                continue
            table = VersionedTable()
            for block in range(GPA_PAGES >> 9):
                base = block << 9
                choice = rng.random()
                if choice < 0.05:
                    continue
                if choice < 0.5:
                    table.add(base, Leaf(ppn=rng.randrange(1 << 20, 1 << 30) & ~511, size="2M", r=1, w=rng.random() < 0.9,
                                         x=1, u=rng.random() < 0.95, a=1, d=1))
                elif choice < 0.7:
                    for page in range(512):
                        table.add(base + page, Leaf(ppn=rng.randrange(1 << 20, 1 << 30), size="4K", r=1,
                                                    w=rng.random() < 0.9, x=1, u=1, a=1, d=rng.random() < 0.8))
                else:
                    table.add(base, Leaf(ppn=rng.randrange(1 << 20, 1 << 30) & ~511, size="2M", r=1, w=1, x=1,
                                         u=1, a=1, d=rng.random() < 0.8))
            self.g_tables[root] = table

    @staticmethod
    def overlaps(base_a, size_a, base_b, size_b):
        big = SIZE_ORDER[max(SIZE_ORDER.index(size_a), SIZE_ORDER.index(size_b))]
        pages = SIZE_PAGES[big]
        return (base_a & ~(pages - 1)) == (base_b & ~(pages - 1))

    # State
    def reset_state(self):
        self.ctx = Context()
        self.ctx_history = [(-10, Context())]
        self.last_ctx_write = -10
        self.outstanding = {}
        self.held_request = None
        self.free_ids = list(range(16))
        self.fences = []
        self.next_seq = 1
        self.slice_count = 0
        self.slice_applied = 0
        self.slice_misses = []
        self.slice_sends = []
        self.slot_busy = {}
        self.fence_pending = []
        self.rsp_stall = 0
        self.remaps = []
        self.hot = []
        self.recent_gpa = []

    # Context
    def context_at(self, cycle):
        """Context for a request accepted in cycle: writes from cycle - 2 and earlier apply."""
        chosen = self.ctx_history[0][1]
        for when, ctx in self.ctx_history:
            if when <= cycle - 2:
                chosen = ctx
        return chosen

    def contexts_between(self, start, end):
        found = [self.context_at(start)]
        for when, ctx in self.ctx_history:
            if start - 2 < when <= end:
                found.append(ctx)
        return found

    def ctx_write_random(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.4:
            mode, asid, root = V0_SPACES[rng.choice(list(V0_SPACES))]
            return 0, atp_value(mode, asid, root)
        if choice < 0.6:
            mode, asid, root = VS_SPACES[rng.choice(["VS1", "VS3", "VS1", "VSBARE"])]
            return 1, atp_value(mode, asid, root)
        if choice < 0.8:
            mode, vmid, root = G_SPACES[rng.choice(["G1", "G2", "GBARE"])]
            return 2, atp_value(mode, vmid, root)
        adue = rng.random() < 0.5
        return rng.choice([3, 4]), (1 << 62) | (adue << 61)

    # Requests
    def new_request(self):
        rng = self.rng
        rid = rng.choice(self.free_ids)
        ctx = self.ctx
        virt = 1 if (self.allow_virt and rng.random() < 0.3) else 0
        priv = M if (self.allow_m and rng.random() < 0.03) else rng.choice([U, S, S])
        acc = rng.choice([READ, READ, WRITE, EXEC])
        if virt:
            s1_mode, _, root = ctx.vsatp
            if s1_mode == BARE:
                g_mode = ctx.hgatp[0]
                vpn = rng.randrange(0, GPA_PAGES + 256) if rng.random() < 0.97 else rng.randrange(0, 1 << 38)
                va = (vpn << 12) | rng.randrange(0, 4096)
                if rng.random() < 0.02:
                    va |= 1 << (41 if g_mode == SV39 else 50)
                return Request(rid, va, priv, acc, virt, rng.random() < 0.5, rng.random() < 0.3, rng.random() < 0.5,
                               rng.random() < 0.3, int(acc == READ and rng.random() < 0.1))
        else:
            s1_mode, _, root = ctx.satp
        pool = self.vpn_pool.get(root, [(0, "4K")])
        hot = [key for key in self.hot if key[0] == root]
        if hot and rng.random() < 0.8:
            _, base, size = rng.choice(hot)
        else:
            base, size = rng.choice(pool)
            self.hot = (self.hot + [(root, base, size)])[-6:]
        pages = SIZE_PAGES[size]
        vpn = base + rng.randrange(0, min(pages, 64))
        if rng.random() < 0.1:
            vpn = rng.randrange(0, 1 << 27)
        va = (vpn << 12) | rng.randrange(0, 4096)
        table = self.s1_tables.get(root)
        leaf = table.current(vpn)[1] if table else None
        if leaf is not None and rng.random() < 0.85:
            priv = U if leaf.u else S
            acc = EXEC if (leaf.x and rng.random() < 0.3) else (WRITE if (leaf.w and rng.random() < 0.4) else READ)
        if s1_mode in (SV39, SV48):
            top = 38 if s1_mode == SV39 else 47
            va &= (1 << (top + 1)) - 1
            if (va >> top) & 1:
                va |= ((1 << 64) - 1) ^ ((1 << (top + 1)) - 1)
            if rng.random() < 0.02:
                va ^= 1 << 60
        return Request(rid, va, priv, acc, virt, rng.random() < 0.5, rng.random() < 0.3, rng.random() < 0.5,
                       rng.random() < 0.3, int(virt and acc == READ and rng.random() < 0.1))

    def drive_request(self, req):
        dut = self.dut
        dut.req_valid.value = 1 if req else 0
        if req:
            dut.req_id.value = req.rid
            dut.req_va.value = req.va
            dut.req_priv.value = req.priv
            dut.req_acc.value = req.acc
            dut.req_virt.value = req.virt
            dut.req_sum.value = req.sum
            dut.req_mxr.value = req.mxr
            dut.req_vsum.value = req.vsum
            dut.req_vmxr.value = req.vmxr
            dut.req_hlv.value = req.virt
            dut.req_hlvx.value = req.hlvx

    # Scoreboard
    def fence_window_start(self, virt, vmid, asid, leaf, vpn, when):
        start = -1
        for fence in self.fences:
            if not fence.in_scope(HART_INDEX) or fence.done is None or fence.done >= when:
                continue
            if leaf is None:
                covered = fence.covers(virt, vmid, asid, 0, vpn, "512G", "512G")
            else:
                covered = fence.covers(virt, vmid, asid, leaf.g, vpn, leaf.size, leaf.size)
            if covered:
                start = max(start, fence.sent)
        return start

    def gstage_leaves(self, table, vmid, gpa_page, when):
        """G-stage leaves of a guest page that may serve a request, given the HFENCE.GVMA windows."""
        key = table.find_key(gpa_page)
        if key is None:
            return [None]
        start = -1
        for fence in self.fences:
            if fence.in_scope(HART_INDEX) and fence.done is not None and fence.done < when and \
                    fence.virt and fence.gstage and (fence.all_vmid or fence.vmid == vmid):
                start = max(start, fence.sent)
        return table.versions(key, start, when)

    def candidate_leaves(self, req, ctx, when):
        """First-stage leaves that may serve the request, with their fence windows."""
        stage = ctx.stages(req.virt)
        s1_mode, root, asid, _, _, vmid = stage[:6]
        if s1_mode == BARE:
            return [None]
        vpn = (req.va >> 12) & ((1 << 38) - 1)
        leaves = []
        tables = [(root, self.s1_tables.get(root))]
        if not req.virt:
            # a global leaf of another space under the same mode can also serve
            for mode, other_asid, other_root in V0_SPACES.values():
                if mode == s1_mode and other_root != root:
                    tables.append((other_root, self.s1_tables.get(other_root)))
        for table_root, table in tables:
            if table is None:
                if table_root == root:
                    leaves.append(None)
                continue
            key = table.find_key(vpn)
            if key is None:
                if table_root == root:
                    leaves.append(None)
                continue
            history = table.keys[key]
            for index, (begin, leaf) in enumerate(history):
                finish = history[index + 1][0] if index + 1 < len(history) else None
                if table_root != root and (leaf is None or not leaf.g):
                    continue
                start = self.fence_window_start(req.virt, vmid, asid, leaf, vpn, when)
                if begin <= when and (finish is None or finish > start):
                    leaves.append(leaf)
        return leaves

    def acceptable(self, req, when):
        early = address_check(req, req.context)
        if early is not None:
            return {early}
        found = set()
        for ctx in self.contexts_between(req.accept, when):
            stage = ctx.stages(req.virt)
            later = address_check(req, ctx)
            if later is not None:
                # a retry under a later context is checked or walked under that context
                found.add(later)
                if not later.fault:
                    found.add(Outcome(pa=req.va & ((1 << 50) - 1)))
                continue
            s2_table = self.g_tables.get(stage[4])
            for leaf in self.candidate_leaves(req, ctx, when):
                if s2_table is None or stage[3] == BARE:
                    found.add(expected(req, ctx, leaf, s2_table))
                    continue
                for leaf2 in self.gstage_leaves(s2_table, stage[5], first_stage_gpa(req, leaf), when):
                    found.add(expected(req, ctx, leaf, s2_table, leaf2))
        return found

    def check_response(self, rid, outcome):
        req = self.outstanding.pop(rid, None)
        if req is None:
            self.error(f"response for ID {rid} that is not outstanding")
            return
        self.free_ids.append(rid)
        self.stats["responses"] += 1
        allowed = self.acceptable(req, self.cycle)
        if outcome not in allowed:
            self.explain(req)
            self.error(f"ID {rid} va 0x{req.va:x} priv {req.priv} acc {req.acc} virt {req.virt} accepted "
                       f"{req.accept}: got {outcome}, expected one of {[str(x) for x in allowed]}")

    def explain(self, req):
        """Log the contexts, versions and fences behind a failed check."""
        vpn = (req.va >> 12) & ((1 << 38) - 1)
        for ctx in self.contexts_between(req.accept, self.cycle):
            stage = ctx.stages(req.virt)
            self.log.info("context %s", stage)
            table = self.s1_tables.get(stage[1])
            if table is not None:
                key = table.find_key(vpn)
                if key is not None:
                    self.log.info("  key %s versions %s", key, table.keys[key])
        for fence in self.fences:
            if fence.sent >= req.accept - 200:
                self.log.info("fence %s", fence)

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.log.error("cycle %d: %s", self.cycle, text)

    # Model slice
    def take_miss(self, msg):
        get = lambda name, width=64: field_of(msg, name, width)  # noqa: E731
        miss_id = get("BSW_MISS_ID_LSB", D["BSW_MISS_ID_W"])
        slot = miss_id & 3
        if miss_id >> 2 != L1_INDEX:
            self.error(f"miss names L1 {miss_id >> 2}")
        if self.slot_busy.get(slot):
            self.error(f"second miss on slot {slot} while one is outstanding")
        self.slot_busy[slot] = True
        self.miss_seqs.append(get("BSW_MISS_SEQ_LSB", D["BSW_SEQ_W"]))
        stage = (get("BSW_MISS_S1_MODE_LSB", 2), get("BSW_MISS_S1_PPN_LSB", 44), get("BSW_MISS_ASID_LSB", 16),
                 get("BSW_MISS_S2_MODE_LSB", 2), get("BSW_MISS_S2_PPN_LSB", 44), get("BSW_MISS_VMID_LSB", 14),
                 get("BSW_MISS_S1_ADUE_BIT"), get("BSW_MISS_S1_PBMTE_BIT"), get("BSW_MISS_S2_ADUE_BIT"),
                 get("BSW_MISS_S2_PBMTE_BIT"))
        virt = get("BSW_MISS_VIRT_BIT")
        known = {ctx.stages(virt) for _, ctx in self.ctx_history}
        if stage not in known:
            self.error(f"miss context {stage} was never the hart's context for V={virt}")
        if get("BSW_MISS_SPACE_LSB", 3) != 4:
            self.error("miss carries the wrong SPACE")
        vpn = get("BSW_MISS_VPN_LSB", 38)
        home = home_slice(vpn, NUM_SLICES[self.entries])
        if get("BSW_MISS_HOME_LSB", D["BSW_HOME_W"]) != home:
            self.error(f"miss of VPN {vpn:#x} carries home slice {get('BSW_MISS_HOME_LSB', D['BSW_HOME_W'])}, "
                       f"the fold gives {home}")
        req = Request(0, get("BSW_MISS_VPN_LSB", 38) << 12, get("BSW_MISS_PRIV_LSB", 2), get("BSW_MISS_ACC_LSB", 2),
                      virt, get("BSW_MISS_SUM_BIT"), get("BSW_MISS_MXR_BIT"), get("BSW_MISS_VSUM_BIT"),
                      get("BSW_MISS_VMXR_BIT"), get("BSW_MISS_HLVX_BIT"))
        read_at = self.cycle + self.rng.randint(*self.fill_delay)
        self.slice_misses.append({"slot": slot, "req": req, "stage": stage, "read_at": read_at,
                                  "seq": get("BSW_MISS_SEQ_LSB", D["BSW_SEQ_W"])})
        self.stats["misses"] += 1

    def slice_step(self):
        """Read tables for misses whose walk is due and queue their fills."""
        for miss in list(self.slice_misses):
            if miss["read_at"] > self.cycle or self.slice_hold:
                continue
            self.slice_misses.remove(miss)
            stage = miss["stage"]
            table = self.s1_tables.get(stage[1])
            vpn = miss["req"].va >> 12
            leaf = None
            if stage[0] != BARE and table is not None:
                _, leaf = table.current(vpn)
            fill = walk({"req": miss["req"]}, leaf, self.g_tables.get(stage[4]), stage)
            if stage[3] != BARE and fill["KIND"] == D["BSW_FILL_ENTRY"]:
                self.recent_gpa = (self.recent_gpa + [(stage[4], first_stage_gpa(miss["req"], leaf))])[-8:]
            self.update_ad(miss["req"], stage, leaf, vpn, fill)
            if stage[0] == BARE:
                g = 1
            else:
                g = leaf.g if leaf else 0
            describe = (miss["req"].virt, stage[5], stage[2], g, vpn,
                        SIZE_ORDER[fill.get("SIZE", 4)], SIZE_ORDER[fill.get("VS_SIZE", 4)])
            if self.forced_retries and miss["slot"] == 0:
                self.forced_retries -= 1
                fill = {"KIND": D["BSW_FILL_RETRY"]}
                if self.forced_retry_seq is not None:
                    fill["SEQ"] = self.forced_retry_seq
            elif self.rng.random() < self.retry_rate:
                fill = {"KIND": D["BSW_FILL_RETRY"]}
            fill["NOCACHE"] = int(self.rng.random() < self.nocache_rate)
            send_at = self.cycle + self.rng.randint(*self.send_delay)
            self.slice_sends.append({"slot": miss["slot"], "fill": fill, "read_count": self.slice_count,
                                     "send_at": send_at, "describe": describe})

    def update_ad(self, req, stage, leaf, vpn, fill):
        """Set D in the tables as a hardware A/D update would, after a store that walked."""
        if fill["KIND"] != D["BSW_FILL_ENTRY"] or req.acc != WRITE:
            return
        if leaf is not None and not leaf.d:
            table = self.s1_tables[stage[1]]
            key = table.find_key(vpn)
            table.update(key, Leaf(**{**leaf.__dict__, "d": 1}), self.cycle)
        g_table = self.g_tables.get(stage[4])
        if g_table is not None and stage[3] != BARE:
            gpa_page = vpn if leaf is None else (leaf.ppn & ~(SIZE_PAGES[leaf.size] - 1)) | \
                (vpn & (SIZE_PAGES[leaf.size] - 1))
            key, leaf2 = g_table.current(gpa_page)
            if leaf2 is not None and not leaf2.d:
                g_table.update(key, Leaf(**{**leaf2.__dict__, "d": 1}), self.cycle)

    def slice_fill(self):
        """Return the fill message sent in this cycle, if any."""
        due = [send for send in self.slice_sends if send["send_at"] <= self.cycle]
        if not due:
            return None
        send = due[0]
        self.slice_sends.remove(send)
        fill = dict(send["fill"])
        seq = self.slice_count
        if "SEQ" in fill:
            seq = fill.pop("SEQ")
        if send["read_count"] != self.slice_count and fill["KIND"] != D["BSW_FILL_RETRY"]:
            covering = [f.seq for f in self.fences
                        if f.applied is not None and f.seq > send["read_count"]
                        and f.covers(*send["describe"])]
            if covering:
                if self.rng.random() >= self.stale_rate:
                    # a retry names the fence that caused it
                    fill = {"KIND": D["BSW_FILL_RETRY"]}
                    seq = max(covering)
                    self.stats["retry_fills"] += 1
                else:
                    seq = send["read_count"]
                    self.stats["stale_fills"] += 1
        fill["ID"] = (L1_INDEX << 2) | send["slot"]
        fill["SEQ"] = seq & SEQ_MASK
        self.slot_busy[send["slot"]] = False
        self.stats["fills"] += 1
        return pack(D, "BSW_FILL", fill, "BSW_FILL_W")

    # Fences
    def make_fence(self, remap=None):
        rng = self.rng
        fence = Fence(seq=self.next_seq, hart=HART_INDEX)
        self.next_seq += 1
        if remap is not None:
            virt, vmid, asid, leaf, vpn = remap
            fence.virt = virt
            fence.vmid = vmid
            choice = rng.random()
            if choice < 0.5:
                fence.use_addr, fence.vpn = 1, vpn
                if not leaf.g and rng.random() < 0.5:
                    fence.use_asid, fence.asid = 1, asid
            elif choice < 0.8 and not leaf.g:
                fence.use_asid, fence.asid = 1, asid
            return fence
        choice = rng.random()
        if choice < 0.1:
            fence.nop = 1
        elif choice < 0.2:
            fence.hart = OTHER_HART
            fence.use_addr, fence.vpn = 1, rng.randrange(0, 1 << 27)
        elif choice < 0.3:
            fence.hart, fence.bcast = OTHER_HART, 1
        elif choice < 0.5:
            fence.virt, fence.vmid = 1, rng.choice([5, 6, 0])
            if rng.random() < 0.3:
                fence.gstage = 1
                fence.all_vmid = int(rng.random() < 0.3)
            else:
                fence.use_addr, fence.vpn = int(rng.random() < 0.6), rng.randrange(0, 1 << 27)
        else:
            fence.use_addr, fence.vpn = int(rng.random() < 0.85), rng.randrange(0, 1 << 27)
            if self.hot and rng.random() < 0.5:
                fence.vpn = rng.choice(self.hot)[1]
            fence.use_asid, fence.asid = int(rng.random() < 0.5), rng.choice([1, 2, 3])
        return fence

    def remap_gstage(self):
        """Move one G-stage leaf to another host page and fence its VMID."""
        rng = self.rng
        space = rng.choice(["G1", "G2"])
        mode, vmid, root = G_SPACES[space]
        if self.recent_gpa and rng.random() < 0.8:
            root, gpa_page = rng.choice(self.recent_gpa)
            vmid = [tag for _, tag, r in G_SPACES.values() if r == root][0]
        else:
            gpa_page = rng.randrange(0, GPA_PAGES)
        table = self.g_tables[root]
        key = table.find_key(gpa_page)
        if key is None:
            return
        old = table.keys[key][-1][1]
        pages = SIZE_PAGES[key[1]]
        table.update(key, Leaf(**{**old.__dict__, "ppn": rng.randrange(1 << 20, 1 << 30) & ~(pages - 1)}),
                     self.cycle)
        fence = Fence(seq=self.next_seq, hart=HART_INDEX, virt=1, gstage=1, vmid=vmid, use_addr=1, vpn=key[0])
        self.next_seq += 1
        self.fence_pending.append(fence)

    def remap(self):
        rng = self.rng
        if rng.random() < 0.25:
            self.remap_gstage()
            return
        space = rng.choice(["AS1", "AS2", "AS3", "VS1", "VS3"])
        mode, tag, root = {**V0_SPACES, **VS_SPACES}[space]
        table = self.s1_tables[root]
        hot = [(b, z) for r, b, z in self.hot if r == root]
        key = rng.choice(hot) if hot and rng.random() < 0.7 else rng.choice(list(table.keys))
        old = table.keys[key][-1][1]
        if old is None:
            new = Leaf(ppn=rng.randrange(0, GPA_PAGES) & ~(SIZE_PAGES[key[1]] - 1), size=key[1])
        elif rng.random() < 0.2:
            new = None
        else:
            pages = SIZE_PAGES[key[1]]
            limit = GPA_PAGES if space.startswith("VS") else (1 << 30)
            new = Leaf(ppn=rng.randrange(0, limit) & ~(pages - 1), size=old.size, r=old.r, w=rng.random() < 0.8,
                       x=old.x, u=old.u, g=old.g, a=1, d=old.d, pbmt=old.pbmt)
        table.update(key, new, self.cycle)
        virt = int(space.startswith("VS"))
        vmid = 5 if space == "VS1" else 0
        ref = old or new
        self.fence_pending.append(self.make_fence((virt, vmid if virt else 0, tag, ref, key[0])))
        if virt and space == "VS3":
            self.fence_pending[-1].vmid = self.ctx.hgatp[1]
            self.fence_pending[-1].gstage = 1
            self.fence_pending[-1].all_vmid = 1

    def open_fences(self):
        return [f for f in self.fences if f.done is None]

    # One cycle
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        rng = self.rng

        if value_of(dut.u_l1.u_array.wr_en):
            self.stats["installs"] += 1
        req_ready = value_of(dut.req_ready)
        rsp_valid = value_of(dut.rsp_valid)
        miss_valid = value_of(dut.miss_valid)
        fence_ack = value_of(dut.fence_ack)

        if self.last_ctx_write == self.cycle - 1 and req_ready:
            self.error("request port ready in the cycle after a context write")

        # fence acknowledgment, in order
        if fence_ack:
            waiting = [f for f in self.fences if f.acked is None]
            if not waiting:
                self.error("fence_ack without an outstanding fence")
            else:
                waiting[0].acked = self.cycle
                self.stats["acks"] += 1

        # response with backpressure of at most 16 cycles
        ready = 1 if (self.rsp_stall >= 16 or rng.random() < self.rsp_ready_rate) else 0
        dut.rsp_ready.value = ready
        if rsp_valid:
            self.rsp_stall = 0 if ready else self.rsp_stall + 1
        if rsp_valid and ready:
            outcome = Outcome(pa=value_of(dut.rsp_pa), pbmt=value_of(dut.rsp_pbmt), fault=value_of(dut.rsp_fault),
                              cause=value_of(dut.rsp_cause), gpa=value_of(dut.rsp_gpa))
            if not outcome.fault:
                outcome = Outcome(pa=outcome.pa, pbmt=outcome.pbmt)
            elif outcome.cause not in (20, 21, 23):
                outcome = Outcome(fault=1, cause=outcome.cause)
            rid = value_of(dut.rsp_id)
            req = self.outstanding.get(rid)
            if req is not None:
                self.stats["hit_latency"].append(self.cycle - req.accept)
                if getattr(req, "slots_full", False) and self.cycle - req.accept == 2:
                    self.stats["hits_under_four"] += 1
                if req.virt:
                    self.stats["virt_responses"] += 1
                    self.stats["virt_two_cycle"] += int(self.cycle - req.accept == 2)
                if outcome.fault:
                    self.stats["faults"] += 1
            self.check_response(rid, outcome)

        # misses into the model slice
        take = 1 if rng.random() < self.miss_ready_rate else 0
        dut.miss_ready.value = take
        if miss_valid and take:
            self.take_miss(value_of(dut.miss_msg))
            self.last_miss_cycle = self.cycle

        # slice progress and fences applied at the slice
        for fence in self.fences:
            if fence.applied is None and self.cycle >= fence.slice_due and \
                    all(f.applied is not None for f in self.fences if f.seq < fence.seq):
                fence.applied = self.cycle
                self.slice_count = fence.seq
        self.slice_step()
        fill = self.slice_fill()
        dut.fill_valid.value = 1 if fill is not None else 0
        if fill is not None:
            dut.fill_msg.value = fill
            self.last_fill_cycle = self.cycle

        # fence broadcast, at most four not done
        if self.remap_rate and rng.random() < self.remap_rate and len(self.fence_pending) < 2:
            self.remap()
        if not self.fence_pending and rng.random() < self.fence_rate:
            self.fence_pending.append(self.make_fence())
        send = None
        if self.fence_pending and len(self.open_fences()) < 4:
            send = self.fence_pending.pop(0)
            send.sent = self.cycle
            send.slice_due = self.cycle + rng.randint(*self.slice_fence_delay)
            self.fences.append(send)
            self.stats["fences"] += 1
        dut.fence_valid.value = 1 if send else 0
        if send:
            dut.fence_msg.value = send.message()

        # context writes
        write = None
        if rng.random() < self.ctx_rate:
            write = self.ctx_write_random()
        dut.ctx_valid.value = 1 if write else 0
        if write:
            sel, data = write
            dut.ctx_sel.value = sel
            dut.ctx_data.value = data

        # requests
        if self.held_request is None and self.free_ids and rng.random() < self.req_rate:
            self.held_request = self.new_request()
        self.drive_request(self.held_request)
        if self.held_request is not None and req_ready:
            req = self.held_request
            req.accept = self.cycle
            req.context = self.context_at(self.cycle)
            req.slots_full = value_of(dut.u_l1.u_slots.sl_busy) == 0xF
            self.outstanding[req.rid] = req
            self.free_ids.remove(req.rid)
            self.held_request = None
            self.stats["requests"] += 1

        if write:
            sel, data = write
            self.ctx = self.ctx.write(sel, data)
            self.ctx_history.append((self.cycle, self.ctx))
            self.last_ctx_write = self.cycle
            self.stats["ctx"] += 1

    async def write_context(self, sel, data):
        """Write one CSR shadow and wait until requests see it."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        dut.ctx_valid.value = 1
        dut.ctx_sel.value = sel
        dut.ctx_data.value = data
        self.ctx = self.ctx.write(sel, data)
        self.ctx_history.append((self.cycle, self.ctx))
        self.last_ctx_write = self.cycle
        await FallingEdge(dut.clk)
        self.cycle += 1
        dut.ctx_valid.value = 0
        if value_of(dut.req_ready):
            self.error("request port ready in the cycle after a context write")

    async def idle_inputs(self):
        dut = self.dut
        for name in ("req_valid", "rsp_ready", "ctx_valid", "miss_ready", "fill_valid", "fence_valid"):
            getattr(dut, name).value = 0
        for name in ("req_id", "req_va", "req_priv", "req_acc", "req_virt", "req_sum", "req_mxr", "req_vsum",
                     "req_vmxr", "req_hlv", "req_hlvx", "ctx_sel", "ctx_data", "fill_msg", "fence_msg"):
            getattr(dut, name).value = 0
        dut.space.value = 4

    async def reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        for name in ("req_ready", "rsp_valid", "miss_valid", "fence_ack", "ctx_ready"):
            if value_of(getattr(dut, name)):
                self.error(f"{name} high while reset is asserted")
        await self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        self.reset_state()
        dut.rst_n.value = 1

    async def setup_context(self):
        """Give the hart translation on both V settings."""
        await self.write_context(3, (1 << 62) | (1 << 61))
        await self.write_context(4, (1 << 62) | (1 << 61))
        mode, asid, root = V0_SPACES["AS1"]
        await self.write_context(0, atp_value(mode, asid, root))
        mode, asid, root = VS_SPACES["VS1"]
        await self.write_context(1, atp_value(mode, asid, root))
        mode, vmid, root = G_SPACES["G1"]
        await self.write_context(2, atp_value(mode, vmid, root))

    async def drain(self, limit=3000):
        """Stop new work and wait until every request is answered and every fence is done."""
        self.req_rate = 0
        self.fence_rate = 0
        self.remap_rate = 0
        self.ctx_rate = 0
        for _ in range(limit):
            await self.step()
            if not self.outstanding and self.held_request is None and not self.open_fences() \
                    and not self.fence_pending:
                return
        slots = self.dut.u_l1.u_slots
        self.log.info("slots busy %s sent %s buffered %s replay %s, applied count %d, model slice misses %d "
                      "sends %d", slots.sl_busy.value, slots.sl_sent.value, slots.fb_valid.value,
                      slots.rp_valid.value, value_of(self.dut.u_l1.u_fence.fc_count_q), len(self.slice_misses),
                      len(self.slice_sends))
        self.error(f"{len(self.outstanding)} requests and {len(self.open_fences())} fences still open "
                   f"after {limit} cycles")

    def summary(self):
        result = {k: v for k, v in self.stats.items() if not isinstance(v, list)}
        result["two_cycle"] = sum(1 for v in self.stats["hit_latency"] if v == 2)
        return result

    def finish(self, name):
        self.log.info("%s: %s", name, self.summary())
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def start(dut, seed, small_pool=False):
    """Reset one L1 of the testbench and return its bench."""
    entries = 8 if dut._name == "u_small" else 48
    seed = stimulus_seed(seed) + entries + int(os.environ.get("L1_SEED_OFFSET", "0"))
    bench = Bench(dut, seed, entries, small_pool)
    dut._log.info("L1 with %d entries, seed %d", entries, seed)
    await bench.idle_inputs()
    await bench.reset()
    return bench


def both_sizes(scenario):
    """Make a cocotb test that runs a scenario on the reduced and the DTLB-size L1 at once."""
    async def run(dut):
        # Drop reset before the first clock edge, so the flops leave their random state asynchronously
        for port in (dut.u_small, dut.u_large):
            port.rst_n.value = 1
        await Timer(500, unit="ps")
        for port in (dut.u_small, dut.u_large):
            port.rst_n.value = 0
        await Timer(500, unit="ps")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        tasks = [cocotb.start_soon(scenario(port)) for port in (dut.u_small, dut.u_large)]
        for task in tasks:
            await task

    run.__name__ = scenario.__name__
    run.__qualname__ = scenario.__name__
    run.__doc__ = scenario.__doc__
    return cocotb.test()(run)


async def first_cycle_ready(bench):
    """Check both readies low in the first cycle after reset and high in the second, when a request is taken."""
    dut = bench.dut
    await Timer(10, unit="ps")
    for name in ("req_ready", "ctx_ready"):
        if value_of(getattr(dut, name)):
            bench.error(f"{name} high in the first cycle after reset")
    await FallingEdge(dut.clk)
    for name in ("req_ready", "ctx_ready"):
        if not value_of(getattr(dut, name)):
            bench.error(f"{name} low in the second cycle after reset")
    await FallingEdge(dut.clk)
    bench.log.info("readies rose at the first clock edge after reset, request accepted in the second cycle")


async def first_cycle_and_hit_latency(dut):
    """A request in the first cycle after reset gets Bare; a hit and a Bare request answer in 2 cycles."""
    bench = await start(dut, 11)
    dut.rsp_ready.value = 1
    # the first cycle after reset
    req = Request(1, 0x0000_1234_5678, S, READ, 0)
    bench.drive_request(req)
    await first_cycle_ready(bench)
    dut.req_valid.value = 0
    await FallingEdge(dut.clk)
    assert value_of(dut.rsp_valid) == 1, "Bare response not presented two cycles after acceptance"
    assert value_of(dut.rsp_pa) == 0x1234_5678 and value_of(dut.rsp_fault) == 0
    bench.log.info("first-cycle request answered with Bare PA 0x%x after 2 cycles", value_of(dut.rsp_pa))
    await FallingEdge(dut.clk)

    # warm one page under AS1, then measure the hit
    await bench.setup_context()
    bench.req_rate = 0
    bench.fence_rate = bench.ctx_rate = bench.remap_rate = 0
    bench.rsp_ready_rate = 1.0
    bench.miss_ready_rate = 1.0
    bench.retry_rate = 0
    base, size = [k for k in bench.vpn_pool[V0_SPACES["AS1"][2]] if k[1] == "4K"][0]
    leaf = bench.s1_tables[V0_SPACES["AS1"][2]].keys[(base, size)][-1][1]
    va = (base << 12) | 0x88
    for attempt in range(2):
        bench.held_request = Request(2 + attempt, va, U if leaf.u else S, READ, 0, 1, 1)
        for _ in range(60):
            await bench.step()
            if bench.held_request is None and attempt == 0 and not hasattr(bench, "accepted_at"):
                bench.accepted_at = bench.cycle
            if not bench.outstanding and bench.held_request is None:
                break
        if attempt == 0:
            to_miss = bench.last_miss_cycle - bench.accepted_at
            fill_to_rsp = bench.cycle - bench.last_fill_cycle
            bench.log.info("miss presented %d cycles after acceptance, response %d cycles after the fill",
                           to_miss, fill_to_rsp)
            if (to_miss, fill_to_rsp) != (2, 3):
                bench.error("the L1 adds more than 2 cycles before the miss or 3 after the fill")
    latencies = bench.stats["hit_latency"]
    bench.log.info("latency of the miss and of the hit: %s cycles", latencies)
    assert len(latencies) == 2 and latencies[-1] == 2, "the second request to a warm page was not answered in 2 cycles"
    bench.finish("first_cycle_and_hit_latency")


async def four_slots_busy(dut):
    """Fill all four slots and the replay register while fills and fences arrive; hits keep flowing."""
    bench = await start(dut, 22)
    await bench.setup_context()
    bench.req_rate = 1.0
    bench.fill_delay = (40, 60)
    bench.fence_rate = 0.05
    bench.rsp_ready_rate = 0.95
    bench.allow_virt = False
    saw_replay_stall = 0
    for _ in range(600):
        await bench.step()
        if value_of(dut.u_l1.u_slots.rp_valid):
            saw_replay_stall += 1
    await bench.drain()
    bench.log.info("replay entries were busy in %d cycles; %d requests accepted with four misses out were "
                   "answered in 2 cycles", saw_replay_stall, bench.stats["hits_under_four"])
    if not bench.stats["hits_under_four"] or not saw_replay_stall:
        bench.error("no hit was answered under four misses, or the replay entries were never used")
    bench.finish("four_slots_busy")


async def overlapping_and_global_fills(dut):
    """Back-to-back fills of one large page, and one page global in AS3 and non-global in AS1."""
    bench = await start(dut, 33)
    await bench.setup_context()
    bench.req_rate = bench.fence_rate = bench.ctx_rate = bench.remap_rate = 0
    bench.rsp_ready_rate = 1.0
    bench.fill_delay = (3, 3)
    root = V0_SPACES["AS1"][2]
    big = [k for k in bench.vpn_pool[root] if k[1] in ("2M", "1G")]
    for base, size in big[:3]:
        leaf = bench.s1_tables[root].keys[(base, size)][-1][1]
        for offset in range(4):
            bench.held_request = Request(offset, ((base + offset * 3) << 12) | 0x10, U if leaf.u else S, READ, 0, 1, 1)
            await bench.step()
            while bench.held_request is not None:
                await bench.step()
        for _ in range(40):
            await bench.step()
    bench.log.info("back-to-back fills of %d large pages checked", len(big[:3]))

    # global and non-global entries for one page under different ASIDs
    for space in ("AS1", "AS3", "AS1", "AS3", "AS1"):
        mode, asid, root = V0_SPACES[space]
        await bench.write_context(0, atp_value(mode, asid, root))
        for _ in range(3):
            bench.held_request = Request(9, (SHARED_VPN << 12) | 0x40, U, READ, 0)
            for _ in range(40):
                await bench.step()
                if not bench.outstanding and bench.held_request is None:
                    break
    await bench.drain()
    bench.finish("overlapping_and_global_fills")


async def split_entry_fence(dut):
    """A 2 MiB VS-stage page over 4 KiB G-stage pages is fenced by its base address."""
    bench = await start(dut, 77)
    await bench.setup_context()
    bench.req_rate = bench.fence_rate = bench.ctx_rate = bench.remap_rate = 0
    bench.retry_rate = 0
    bench.rsp_ready_rate = 1.0
    bench.fill_delay = (3, 6)
    vs_root = VS_SPACES["VS1"][2]
    g_table = bench.g_tables[G_SPACES["G1"][2]]
    small_blocks = sorted({base & ~511 for (base, size) in g_table.keys if size == "4K"})
    table = bench.s1_tables[vs_root]
    base = 70 << 9
    for key in list(table.keys):
        if bench.overlaps(key[0], key[1], base, "2M"):
            del table.keys[key]
    table.add(base, Leaf(ppn=small_blocks[0], size="2M", r=1, w=1, x=0, u=1))
    pages = [base + 5, base + 300]

    async def access(vpn, rid):
        bench.held_request = Request(rid, (vpn << 12) | 0x44, U, READ, 1)
        for _ in range(80):
            await bench.step()
            if not bench.outstanding and bench.held_request is None:
                return
        bench.error("split-entry access was not answered")

    for rid, vpn in enumerate(pages):
        await access(vpn, rid)
    await access(pages[1], 2)
    two_cycle = bench.stats["hit_latency"][-1] == 2
    bench.log.info("second 4 KiB piece of the 2 MiB guest page hit: %s", two_cycle)
    table.update((base, "2M"), Leaf(ppn=small_blocks[1], size="2M", r=1, w=1, x=0, u=1), bench.cycle)
    bench.fence_pending.append(Fence(seq=bench.next_seq, hart=HART_INDEX, virt=1, vmid=5, use_addr=1, vpn=base))
    bench.next_seq += 1
    for _ in range(60):
        await bench.step()
        if not bench.open_fences() and not bench.fence_pending:
            break
    bench.log.info("fence by the 2 MiB base address done; accessing the other piece again")
    await access(pages[1], 3)
    await bench.drain()
    bench.finish("split_entry_fence")


async def quiet_bench(dut, seed):
    bench = await start(dut, seed)
    await bench.setup_context()
    bench.req_rate = bench.fence_rate = bench.ctx_rate = bench.remap_rate = 0
    bench.retry_rate = 0
    bench.nocache_rate = 0
    bench.rsp_ready_rate = 1.0
    bench.miss_ready_rate = 1.0
    return bench


async def answer(bench, req, limit=200):
    bench.held_request = req
    for _ in range(limit):
        await bench.step()
        if not bench.outstanding and bench.held_request is None:
            return bench.stats["hit_latency"][-1]
    bench.error(f"request {req.rid} was not answered in {limit} cycles")
    return None


def plain_pages(bench, space="AS1"):
    root = V0_SPACES[space][2]
    table = bench.s1_tables[root]
    found = []
    for base, size in bench.vpn_pool[root]:
        leaf = table.keys[(base, size)][-1][1]
        if size == "4K" and leaf is not None and not leaf.g and base != SHARED_VPN:
            found.append((root, table, base, leaf))
    return found


def plain_page(bench, space="AS1"):
    found = plain_pages(bench, space)
    if not found:
        raise AssertionError("no plain 4 KiB page in the table")
    return found[0]


async def stale_fill_dropped(dut):
    """A fill read before a remap and its fence, stamped with the old count, is dropped and resent."""
    bench = await quiet_bench(dut, 88)
    bench.fill_delay = (2, 2)
    bench.send_delay = (40, 40)
    bench.stale_rate = 1.0
    bench.slice_fence_delay = (2, 2)
    root, table, base, leaf = plain_page(bench)
    bench.held_request = Request(1, (base << 12) | 0x30, U if leaf.u else S, READ, 0, 1, 1)
    for _ in range(20):
        await bench.step()
        if bench.slice_sends:
            break
    table.update((base, "4K"), Leaf(**{**leaf.__dict__, "ppn": leaf.ppn ^ 0x1F000}), bench.cycle)
    bench.fence_pending.append(Fence(seq=bench.next_seq, hart=HART_INDEX, use_addr=1, vpn=base, use_asid=1,
                                     asid=V0_SPACES["AS1"][1]))
    bench.next_seq += 1
    bench.send_delay = (2, 2)
    for _ in range(200):
        await bench.step()
        if not bench.outstanding:
            break
    bench.log.info("stale fills sent %d, misses seen by the slice %d", bench.stats["stale_fills"],
                   bench.stats["misses"])
    if bench.stats["stale_fills"] != 1 or bench.stats["misses"] != 2:
        bench.error("the stale fill was not dropped and the miss resent")
    await bench.drain()
    bench.finish("stale_fill_dropped")


async def covered_fill_not_installed(dut):
    """A fill for a request that a later fence covers answers only; without the fence it is installed."""
    bench = await quiet_bench(dut, 99)
    bench.fill_delay = (20, 20)
    bench.send_delay = (2, 2)
    bench.slice_fence_delay = (2, 2)
    root, table, base, leaf = plain_page(bench)
    priv = U if leaf.u else S
    for fenced in (False, True):
        va = ((base + (1 if fenced else 0)) << 12) | 0x10
        if fenced:
            # use a page next to the first one, with the same leaf bits
            table.add(base + 1, Leaf(**{**leaf.__dict__, "ppn": leaf.ppn ^ 0x100}))
        first = Request(4, va, priv, READ, 0, 1, 1)
        bench.held_request = first
        await bench.step()
        while bench.held_request is not None:
            await bench.step()
        if fenced:
            bench.fence_pending.append(Fence(seq=bench.next_seq, hart=HART_INDEX, use_addr=1, vpn=va >> 12))
            bench.next_seq += 1
        for _ in range(100):
            await bench.step()
            if not bench.outstanding:
                break
        latency = await answer(bench, Request(5, va, priv, READ, 0, 1, 1))
        bench.log.info("fence between request and fill: %s, latency of the next access: %s", fenced, latency)
        if fenced and latency == 2:
            bench.error("a fill covered by a fence applied after its request was installed")
        if not fenced and latency != 2:
            bench.error("a fill with no covering fence was not installed")
    await bench.drain()
    bench.finish("covered_fill_not_installed")


async def gstage_fence(dut):
    """A guest page whose G-stage leaf moves is fenced by HFENCE.GVMA of its VMID only."""
    bench = await quiet_bench(dut, 111)
    bench.fill_delay = (3, 6)
    vs_table = bench.s1_tables[VS_SPACES["VS1"][2]]
    g_root = G_SPACES["G1"][2]
    g_table = bench.g_tables[g_root]
    for (base, size), history in vs_table.keys.items():
        leaf = history[-1][1]
        if leaf is not None and leaf.u and leaf.r and \
                g_table.current(first_stage_gpa(Request(0, base << 12, U, READ, 1), leaf))[1] is not None:
            break
    else:
        raise AssertionError("no mapped guest page")
    req = Request(1, (base << 12) | 0x70, U, READ, 1)
    await answer(bench, req)
    latency = await answer(bench, Request(2, req.va, U, READ, 1))
    bench.log.info("guest page cached, second access took %s cycles", latency)
    key, leaf2 = g_table.current(first_stage_gpa(req, leaf))
    pages = SIZE_PAGES[key[1]]
    g_table.update(key, Leaf(**{**leaf2.__dict__, "ppn": (leaf2.ppn ^ (1 << 25)) & ~(pages - 1)}), bench.cycle)
    for vmid in (6, G_SPACES["G1"][1]):
        bench.fence_pending.append(Fence(seq=bench.next_seq, hart=HART_INDEX, virt=1, gstage=1, vmid=vmid))
        bench.next_seq += 1
    for _ in range(60):
        await bench.step()
        if not bench.open_fences() and not bench.fence_pending:
            break
    latency = await answer(bench, Request(3, req.va, U, READ, 1))
    bench.log.info("after HFENCE.GVMA of VMID 6 and of VMID 5 the access took %s cycles", latency)
    await bench.drain()
    bench.finish("gstage_fence")


async def retry_waits_for_fence(dut):
    """A RETRY that names a fence the L1 has not applied is resent only after that fence."""
    bench = await quiet_bench(dut, 122)
    bench.fill_delay = (3, 3)
    bench.send_delay = (1, 1)
    root, table, base, leaf = plain_page(bench)
    fence_seq = bench.next_seq
    bench.forced_retries = 1
    bench.forced_retry_seq = fence_seq
    bench.held_request = Request(6, (base << 12) | 0x28, U if leaf.u else S, READ, 0, 1, 1)
    for _ in range(40):
        await bench.step()
    held = bench.stats["misses"]
    bench.log.info("%d miss sent before the fence named by the retry is applied", held)
    if held != 1 or not bench.outstanding:
        bench.error("the retry was resent before the L1 applied the fence it names")
    bench.fence_pending.append(Fence(seq=bench.next_seq, hart=OTHER_HART, use_addr=1, vpn=base))
    bench.next_seq += 1
    for _ in range(60):
        await bench.step()
        if not bench.outstanding:
            break
    bench.log.info("misses sent %d, with counts %s", bench.stats["misses"], bench.miss_seqs)
    if bench.stats["misses"] != 2 or bench.miss_seqs[-1] != fence_seq or bench.outstanding:
        bench.error("the retry was not resent once with the fence's count after the fence")
    await bench.drain()
    bench.finish("retry_waits_for_fence")


async def starvation_guard(dut):
    """Four retries of one slot raise starve until the request is answered."""
    bench = await start(dut, 44)
    await bench.setup_context()
    bench.req_rate = bench.fence_rate = bench.ctx_rate = bench.remap_rate = 0
    bench.retry_rate = 0
    bench.rsp_ready_rate = 1.0
    bench.fill_delay = (5, 5)
    bench.forced_retries = 4
    root = V0_SPACES["AS1"][2]
    base, size = bench.vpn_pool[root][0]
    bench.held_request = Request(3, (base << 12) | 0x20, S, READ, 0, 1, 1)
    raised = cleared = None
    for _ in range(400):
        await bench.step()
        starve = value_of(dut.starve)
        if starve and raised is None:
            raised = bench.cycle
        if raised is not None and not starve and cleared is None:
            cleared = bench.cycle
        if not bench.outstanding and bench.held_request is None and cleared is not None:
            break
    bench.log.info("starve raised in cycle %s and cleared in cycle %s", raised, cleared)
    if raised is None or cleared is None:
        bench.error("starve did not rise after four retries and fall after the answer")
    bench.finish("starvation_guard")


def queue_other_fences(bench, count, vpn):
    """Queue fences of other contexts, none of which covers a V=0 page of ASID 1."""
    forms = (
        {"hart": HART_INDEX, "use_asid": 1, "asid": V0_SPACES["AS2"][1]},
        {"hart": HART_INDEX, "use_addr": 1, "vpn": vpn, "use_asid": 1, "asid": V0_SPACES["AS3"][1]},
        {"hart": HART_INDEX, "virt": 1, "vmid": G_SPACES["G2"][1]},
        {"hart": HART_INDEX, "virt": 1, "gstage": 1, "all_vmid": 1},
        {"hart": OTHER_HART, "bcast": 1, "use_asid": 1, "asid": V0_SPACES["AS2"][1]},
    )
    for index in range(count):
        bench.fence_pending.append(Fence(seq=bench.next_seq, **forms[index % len(forms)]))
        bench.next_seq += 1


def send_held_fill(bench, miss, leaf, seq):
    """Answer a miss that the model slice holds with its walk, stamped seq, in the next cycle."""
    bench.slice_misses.remove(miss)
    fill = walk({"req": miss["req"]}, leaf, None, miss["stage"])
    fill["SEQ"] = seq
    fill["NOCACHE"] = 0
    bench.slice_sends.append({"slot": miss["slot"], "fill": fill, "read_count": bench.slice_count,
                              "send_at": bench.cycle, "describe": None})


async def late_fill_dropped(dut):
    """A fill more than eight fences behind the L1 count is dropped and resent, up to the starvation guard."""
    bench = await quiet_bench(dut, 144)
    bench.slice_hold = True
    bench.slice_fence_delay = (2, 2)
    pages = plain_pages(bench)
    if len(pages) < 3:
        raise AssertionError("fewer than three plain 4 KiB pages in the table")
    asid = V0_SPACES["AS1"][1]
    starve_trace = []
    seen_at = {}
    if D["BSW_RETRY_LIMIT"] != RETRY_LIMIT:
        bench.error(f"BSW_RETRY_LIMIT is {D['BSW_RETRY_LIMIT']}, the specification gives {RETRY_LIMIT}")

    async def tick():
        await bench.step()
        starve_trace.append(value_of(dut.starve))

    async def held_miss(rid, vpn, leaf):
        bench.held_request = Request(rid, (vpn << 12) | 0x58, U if leaf.u else S, READ, 0, 1, 1)
        for _ in range(20):
            await tick()
            if bench.slice_misses:
                return bench.slice_misses[-1]
        raise AssertionError(f"request {rid} sent no miss in 20 cycles")

    async def other_fences(count, vpn):
        queue_other_fences(bench, count, vpn)
        for _ in range(300):
            await tick()
            if not bench.fence_pending and not bench.open_fences():
                return
        raise AssertionError(f"{count} fences of other contexts were not done in 300 cycles")

    async def judge(rid, miss, leaf, seq, what):
        """Send the fill stamped seq and compare what the L1 does with the model; return the resent miss."""
        count = (bench.next_seq - 1) & SEQ_MASK
        vpn = miss["req"].va >> 12
        dropped = fill_dropped(seq, count, bench.fences, HART_INDEX, (0, 0, asid, leaf.g, vpn, "4K", "4K"))
        want = "resent" if dropped else "answered"
        misses = bench.stats["misses"]
        send_held_fill(bench, miss, leaf, seq)
        seen = None
        for _ in range(40):
            await tick()
            if rid not in bench.outstanding:
                seen = "answered"
                break
            if bench.stats["misses"] > misses:
                seen = "resent"
                break
        seen_at[what] = len(starve_trace) - 1
        for _ in range(10):
            await tick()
        bench.log.info("%s: fill stamped %d at L1 count %d (%d behind), model %s, seen %s", what, seq, count,
                       fences_behind(count, seq), want, seen)
        if seen != want:
            bench.error(f"{what}: fill stamped {seq} at L1 count {count}, expected {want}, seen {seen}")
            return None
        if seen == "answered":
            if bench.stats["misses"] != misses:
                bench.error(f"{what}: the miss was sent again after its answer")
            return None
        if rid not in bench.outstanding or bench.stats["misses"] != misses + 1:
            bench.error(f"{what}: the dropped fill was answered or the miss sent more than once")
            return None
        resent = bench.slice_misses[-1]
        if resent["seq"] != count or resent["req"].va >> 12 != vpn:
            bench.error(f"{what}: resent miss of VPN {resent['req'].va >> 12:#x} carries count {resent['seq']}, "
                        f"expected VPN {vpn:#x} and the L1 count {count}")
        return resent

    # Control with exactly eight fences between
    _, _, vpn, leaf = pages[0]
    miss = await held_miss(1, vpn, leaf)
    await other_fences(L1_FENCE_HISTORY, vpn)
    await judge(1, miss, leaf, miss["seq"], "eight fences behind")

    # Nine fences between, then a fresh fill
    _, _, vpn, leaf = pages[1]
    miss = await held_miss(2, vpn, leaf)
    await other_fences(L1_FENCE_HISTORY + 1, vpn)
    resent = await judge(2, miss, leaf, miss["seq"], "nine fences behind")
    if resent is not None:
        await judge(2, resent, leaf, resent["seq"], "fresh fill after the drop")
    if any(starve_trace):
        bench.error("starve rose after a single retry")

    # Late fills up to the retry limit
    _, _, vpn, leaf = pages[2]
    miss = await held_miss(3, vpn, leaf)
    for retry in range(1, RETRY_LIMIT + 1):
        await other_fences(L1_FENCE_HISTORY + 1, vpn)
        before = len(starve_trace)
        miss = await judge(3, miss, leaf, miss["seq"], f"late fill {retry}")
        if miss is None:
            break
        if retry < RETRY_LIMIT and any(starve_trace):
            bench.error(f"starve rose after {retry} retries")
    if miss is not None:
        resend = seen_at[f"late fill {RETRY_LIMIT}"]
        rise = starve_trace.index(1) if 1 in starve_trace else None
        bench.log.info("starve rose %s cycles after the last late fill, its resend was taken %d cycles after it",
                       None if rise is None else rise - before, resend - before)
        if any(starve_trace[:before]) or not all(starve_trace[resend + 1:]):
            bench.error(f"starve was not low before retry {RETRY_LIMIT} and high from the cycle after its resend")

        # Answer under the guard
        raised = len(starve_trace)
        await judge(3, miss, leaf, miss["seq"], "fresh fill under the guard")
        answer = seen_at.get("fresh fill under the guard", raised)
        fall = starve_trace.index(0, raised) if 0 in starve_trace[raised:] else None
        bench.log.info("starve fell %s cycles after the fresh fill, the response was taken %d cycles after it",
                       None if fall is None else fall - raised, answer - raised)
        if not all(starve_trace[raised:answer]) or any(starve_trace[answer + 1:]):
            bench.error("starve did not stay high until the response and stay low from the cycle after it")
    bench.slice_hold = False
    await bench.drain()
    bench.finish("late_fill_dropped")


async def random_traffic(dut):
    """Random requests, context writes, remaps with fences, retries and backpressure."""
    bench = await start(dut, 55)
    await bench.setup_context()
    bench.fence_rate = 0.02
    bench.ctx_rate = 0.01
    bench.remap_rate = 0.01
    if os.environ.get("L1_STRESS"):
        bench.fence_rate, bench.ctx_rate, bench.remap_rate = 0.05, 0.03, 0.05
        bench.stale_rate = 0.8
        bench.fill_delay = (1, 8)
        bench.rsp_ready_rate = 0.5
    cycles = int(os.environ.get("L1_CYCLES", "4000"))
    for index in range(cycles):
        await bench.step()
        if index % 1000 == 999:
            bench.log.info("random traffic: cycle %d, %s", index + 1, bench.summary())
    await bench.drain()
    bench.finish("random_traffic")


async def reset_mid_traffic(dut):
    """Reset with misses, fills and fences in flight, then a request in the first cycle after reset."""
    bench = await start(dut, 66)
    await bench.setup_context()
    bench.fence_rate = 0.03
    bench.remap_rate = 0.0
    for _ in range(300):
        await bench.step()
    bench.log.info("asserting reset with %d requests outstanding", len(bench.outstanding))
    await bench.reset(3)
    dut.rsp_ready.value = 1
    req = Request(7, 0xABC_DEF0, S, WRITE, 0)
    bench.drive_request(req)
    await first_cycle_ready(bench)
    dut.req_valid.value = 0
    await FallingEdge(dut.clk)
    assert value_of(dut.rsp_valid) == 1 and value_of(dut.rsp_pa) == 0xABC_DEF0 and value_of(dut.rsp_id) == 7, \
        "first request after reset did not get the Bare translation two cycles later"
    bench.log.info("first request after reset answered under the reset context")
    await FallingEdge(dut.clk)
    await bench.setup_context()
    bench.fence_rate = 0.02
    for _ in range(600):
        await bench.step()
    await bench.drain()
    bench.finish("reset_mid_traffic")


async def clean_entry_store(dut):
    """A store never uses an entry with D clear: it walks with ADUE set and faults from the entry without it."""
    bench = await quiet_bench(dut, 111)
    bench.fill_delay = (4, 4)
    bench.send_delay = (2, 2)
    root, table, base, leaf = plain_page(bench)
    priv = U if leaf.u else S

    async def expect(req, hit, what):
        misses = bench.stats["misses"]
        latency = await answer(bench, req)
        walked = bench.stats["misses"] - misses
        bench.log.info("%s: latency %s cycles, %d misses sent", what, latency, walked)
        if hit and (latency != 2 or walked):
            bench.error(f"{what}: expected a 2-cycle answer from the entry")
        if not hit and not walked:
            bench.error(f"{what}: expected a miss to the slice")

    # Make a clean writable page under AS1, install it with a load
    table.update((base, "4K"), Leaf(**{**leaf.__dict__, "w": 1, "d": 0}), bench.cycle)
    va = (base << 12) | 0x40
    await expect(Request(1, va, priv, READ, 0, 1, 1), False, "load to a clean page")
    await expect(Request(2, va, priv, READ, 0, 1, 1), True, "second load")

    # Store under ADUE walks, and the entry it installs has D set
    await expect(Request(3, va, priv, WRITE, 0, 1, 1), False, "store to the clean entry, ADUE set")
    await expect(Request(4, va, priv, WRITE, 0, 1, 1), True, "store after the walk set D")

    # Store with ADUE clear faults from a clean entry
    other = [k for k in bench.vpn_pool[root] if k[1] == "4K" and k[0] not in (base, SHARED_VPN)][0][0]
    old = table.keys[(other, "4K")][-1][1]
    table.update((other, "4K"), Leaf(**{**old.__dict__, "w": 1, "d": 0, "g": 0}), bench.cycle)
    va = (other << 12) | 0x80
    priv = U if old.u else S
    await expect(Request(5, va, priv, READ, 0, 1, 1), False, "load to a second clean page")
    await bench.write_context(3, 1 << 62)
    await expect(Request(6, va, priv, WRITE, 0, 1, 1), True, "store to the clean entry, ADUE clear")
    if bench.stats["faults"] == 0:
        bench.error("the store with ADUE clear did not fault")
    await bench.write_context(3, (1 << 62) | (1 << 61))

    # G-stage D clear under a VS-stage page with D set
    vs_root = VS_SPACES["VS1"][2]
    vs_table = bench.s1_tables[vs_root]
    vs_base, _ = [k for k in bench.vpn_pool[vs_root] if k[1] == "4K"][0]
    vs_leaf = vs_table.keys[(vs_base, "4K")][-1][1]
    vs_table.update((vs_base, "4K"), Leaf(**{**vs_leaf.__dict__, "w": 1, "d": 1}), bench.cycle)
    va = (vs_base << 12) | 0xC0
    vpriv = U if vs_leaf.u else S
    g_table = bench.g_tables[G_SPACES["G1"][2]]
    gpa = first_stage_gpa(Request(0, va, vpriv, READ, 1), vs_table.current(vs_base)[1])
    g_key, g_leaf = g_table.current(gpa)
    if g_leaf is None:
        g_key = (gpa & ~511, "2M")
        g_table.add(g_key[0], Leaf(ppn=0x1234 << 9, size="2M", r=1, w=1, x=1, u=1, d=0))
    else:
        g_table.update(g_key, Leaf(**{**g_leaf.__dict__, "r": 1, "w": 1, "u": 1, "d": 0}), bench.cycle)
    await expect(Request(7, va, vpriv, READ, 1, 1, 1, 1, 1), False, "V=1 load, G-stage D clear")
    await expect(Request(8, va, vpriv, WRITE, 1, 1, 1, 1, 1), False, "V=1 store to the entry, G-stage D clear")
    await expect(Request(9, va, vpriv, WRITE, 1, 1, 1, 1, 1), True, "V=1 store after the walk set G-stage D")
    await bench.drain()
    bench.finish("clean_entry_store")


def sources():
    rtl = REPO / "rtl"
    return [rtl / "common" / "bsw_fifo.v", rtl / "chk" / "bsw_chk.v", rtl / "l1" / "bsw_l1_cover.v",
            rtl / "l1" / "bsw_l1_seq_place.v", rtl / "l1" / "bsw_l1_array.v", rtl / "l1" / "bsw_l1_slots.v",
            rtl / "l1" / "bsw_l1_fence.v",
            rtl / "l1" / "bsw_l1.v", rtl / "sva" / "bsw_l1_sva.sv", rtl / "sva" / "bsw_bind_l1.sv",
            rtl / "sva" / "bsw_contract_l1.sv", rtl / "sva" / "bsw_bind_contract_l1.sv", HERE / "bsw_l1_tb.sv"]


first_cycle_and_hit_latency_test = both_sizes(first_cycle_and_hit_latency)
four_slots_busy_test = both_sizes(four_slots_busy)
overlapping_and_global_fills_test = both_sizes(overlapping_and_global_fills)
split_entry_fence_test = both_sizes(split_entry_fence)
stale_fill_dropped_test = both_sizes(stale_fill_dropped)
covered_fill_not_installed_test = both_sizes(covered_fill_not_installed)
gstage_fence_test = both_sizes(gstage_fence)
retry_waits_for_fence_test = both_sizes(retry_waits_for_fence)
starvation_guard_test = both_sizes(starvation_guard)
late_fill_dropped_test = both_sizes(late_fill_dropped)
random_traffic_test = both_sizes(random_traffic)
reset_mid_traffic_test = both_sizes(reset_mid_traffic)
clean_entry_store_test = both_sizes(clean_entry_store)


def test_l1_unit():
    """Run the L1 tests on an 8-entry and a 48-entry L1, and the permission check test, in one build.

    The C++ model is compiled without optimization: the build takes most of the time, and the
    simulations are short.
    """
    from bsw_runner import build_root, run
    path = os.pathsep.join([str(HERE), str(DV), os.environ.get("PYTHONPATH", "")])
    run("l1_unit", "bsw_l1_tb", sources(), "test_l1,test_chk", seed=8,
        test_dir=str(build_root() / "l1_unit"), extra_env={"PYTHONPATH": path}, build_args=["-CFLAGS", "-O0"])
