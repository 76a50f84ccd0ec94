"""Transaction model of one slice: messages, page map, permission rules and fence coverage"""

import re
from pathlib import Path

from bsw_defines import active_text

DEFS_FILE = Path(__file__).resolve().parents[3] / "rtl" / "include" / "bsw_defs.vh"


def _literal(text):
    match = re.fullmatch(r"\d*'([bdh])([0-9a-fA-F_]+)", text)
    if match:
        return str(int(match.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(1)]))
    return text


def read_defs(path=DEFS_FILE):
    """Evaluate the localparams of the shared definitions in order."""
    defs = {}
    for line in active_text(path).splitlines():
        match = re.match(r"\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", line)
        if not match:
            continue
        expr = re.sub(r"\d*'[bdh][0-9a-fA-F_]+", lambda m: _literal(m.group(0)), match.group(2))
        defs[match.group(1)] = eval(expr, {}, dict(defs))  # noqa: S307 - trusted include file
    return defs


D = read_defs()

SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G, SIZE_512G = 0, 1, 2, 3, 4
SIZE_BITS = {SIZE_4K: 0, SIZE_64K: 4, SIZE_2M: 9, SIZE_1G: 18, SIZE_512G: 27}
KIND_ENTRY, KIND_FAULT, KIND_RETRY = D["BSW_FILL_ENTRY"], D["BSW_FILL_FAULT"], D["BSW_FILL_RETRY"]
ACC_READ, ACC_WRITE, ACC_EXEC = 0, 1, 2
PRIV_U, PRIV_S = 0, 1


class Layout:
    """A packed message described by (name, lsb, width) fields."""

    def __init__(self, width, fields):
        self.width = width
        self.fields = fields

    def pack(self, **values):
        word = 0
        for name, lsb, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
            word |= value << lsb
        return word

    def unpack(self, word):
        return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in self.fields}


def _bits(prefix, names):
    return [(name.lower(), D[f"{prefix}_{name}_BIT"], 1) for name in names]


MISS = Layout(D["BSW_MISS_W"], [
    ("id", D["BSW_MISS_ID_LSB"], D["BSW_MISS_ID_W"]),
    ("vpn", D["BSW_MISS_VPN_LSB"], D["BSW_VPN_W"]),
    ("acc", D["BSW_MISS_ACC_LSB"], D["BSW_ACC_W"]),
    ("priv", D["BSW_MISS_PRIV_LSB"], D["BSW_PRIV_W"]),
    *_bits("BSW_MISS", ["VIRT", "SUM", "MXR", "VSUM", "VMXR", "HLVX"]),
    ("s1_mode", D["BSW_MISS_S1_MODE_LSB"], D["BSW_MODE_W"]),
    ("s1_ppn", D["BSW_MISS_S1_PPN_LSB"], D["BSW_PPN_W"]),
    ("asid", D["BSW_MISS_ASID_LSB"], D["BSW_ASID_W"]),
    ("s2_mode", D["BSW_MISS_S2_MODE_LSB"], D["BSW_MODE_W"]),
    ("s2_ppn", D["BSW_MISS_S2_PPN_LSB"], D["BSW_PPN_W"]),
    ("vmid", D["BSW_MISS_VMID_LSB"], D["BSW_VMID_W"]),
    *_bits("BSW_MISS", ["S1_ADUE", "S1_PBMTE", "S2_ADUE", "S2_PBMTE"]),
    ("space", D["BSW_MISS_SPACE_LSB"], D["BSW_SPACE_W"]),
    ("seq", D["BSW_MISS_SEQ_LSB"], D["BSW_SEQ_W"]),
])

FILL = Layout(D["BSW_FILL_W"], [
    ("id", D["BSW_FILL_ID_LSB"], D["BSW_MISS_ID_W"]),
    ("kind", D["BSW_FILL_KIND_LSB"], 2),
    ("size", D["BSW_FILL_SIZE_LSB"], D["BSW_SIZE_W"]),
    ("vs_size", D["BSW_FILL_VS_SIZE_LSB"], D["BSW_SIZE_W"]),
    ("ppn", D["BSW_FILL_PPN_LSB"], D["BSW_PPN_W"]),
    ("pbmt", D["BSW_FILL_PBMT_LSB"], D["BSW_PBMT_W"]),
    *_bits("BSW_FILL", ["S1_R", "S1_W", "S1_X", "S1_U", "S1_G", "S1_A", "S1_D",
                        "S2_R", "S2_W", "S2_X", "S2_D"]),
    ("cause", D["BSW_FILL_CAUSE_LSB"], D["BSW_CAUSE_W"]),
    ("gpa", D["BSW_FILL_GPA_LSB"], D["BSW_GPA_W"]),
    *_bits("BSW_FILL", ["IMPL", "IMPL_WRITE", "NOCACHE"]),
    ("seq", D["BSW_FILL_SEQ_LSB"], D["BSW_SEQ_W"]),
])

FMSG = Layout(D["BSW_FMSG_W"], [
    ("seq", D["BSW_FMSG_SEQ_LSB"], D["BSW_SEQ_W"]),
    ("type", D["BSW_FMSG_TYPE_LSB"], D["BSW_FENCE_TYPE_W"]),
    ("hart", D["BSW_FMSG_HART_LSB"], D["BSW_HART_W"]),
    *_bits("BSW_FMSG", ["BCAST", "NOP", "VIRT", "GSTAGE", "USE_ADDR"]),
    ("vpn", D["BSW_FMSG_VPN_LSB"], D["BSW_VPN_W"]),
    ("use_asid", D["BSW_FMSG_USE_ASID_BIT"], 1),
    ("asid", D["BSW_FMSG_ASID_LSB"], D["BSW_ASID_W"]),
    ("all_vmid", D["BSW_FMSG_ALL_VMID_BIT"], 1),
    ("vmid", D["BSW_FMSG_VMID_LSB"], D["BSW_VMID_W"]),
])

MSHR_FIELD_W = D["BSW_WREQ_MSHR_W"]
SEQ_MOD = 1 << D["BSW_SEQ_W"]

# Cycles from the slice's answer to a miss that walked a 64 KiB page until a miss anywhere in its range
# hits the L2, when no other walk result or fence reaches the slice meanwhile, whatever the lookup load
NAPOT_INSTALL_BOUND = 300

# Cycles from the slice's answer to a miss that walked a translation of any size until a miss to its page,
# or to any page of its NAPOT range, hits the L2, under any load, unless a covering fence reaches the
# slice first or the result is not cacheable
INSTALL_BOUND = 24
WALK_WINDOW = 300

# Fences an L1 judges a fill against in full; it drops a fill stamped further behind its count
L1_FENCE_HISTORY = 8

# Fences behind its place's count at which a waiting number is aged
AGE_LIMIT = D["BSW_AGE_LIMIT"]

# Miss fields that must match for a miss to join another's walk
WALK_KEY = ("vpn", "virt", "s1_mode", "s1_ppn", "asid", "s2_mode", "s2_ppn", "vmid", "s1_adue", "s1_pbmte",
            "s2_adue", "s2_pbmte", "space")


def page_cause(acc):
    return {ACC_READ: D["BSW_CAUSE_LOAD_PAGE"], ACC_WRITE: D["BSW_CAUSE_STORE_PAGE"],
            ACC_EXEC: D["BSW_CAUSE_INST_PAGE"]}[acc]


def guest_cause(acc):
    return {ACC_READ: D["BSW_CAUSE_LOAD_GUEST"], ACC_WRITE: D["BSW_CAUSE_STORE_GUEST"],
            ACC_EXEC: D["BSW_CAUSE_INST_GUEST"]}[acc]


class Page:
    """One leaf mapping, alive from 'born' until 'died' (cycle numbers)."""

    def __init__(self, space, virt, vmid, asid, glob, vpn, size, ppn, vs_size=None, perms=None,
                 s2_perms=None, pbmt=0, born=0):
        self.space, self.virt, self.vmid, self.asid, self.glob = space, virt, vmid, asid, glob
        self.size = size
        self.vs_size = size if vs_size is None else vs_size
        span = max(SIZE_BITS[self.size], SIZE_BITS[self.vs_size])
        self.vpn = vpn & ~((1 << SIZE_BITS[size]) - 1)
        self.region = vpn & ~((1 << span) - 1)
        self.span = span
        self.ppn = ppn & ~((1 << SIZE_BITS[size]) - 1)
        self.perms = dict(r=1, w=1, x=0, u=0, a=1, d=1)
        self.perms.update({key: int(bit) for key, bit in (perms or {}).items()})
        self.s2 = dict(r=1, w=1, x=1, d=1)
        self.s2.update({key: int(bit) for key, bit in (s2_perms or {}).items()})
        if not virt:
            self.s2 = dict(r=0, w=0, x=0, d=0)
        self.pbmt = pbmt
        self.born = born
        self.died = None

    def contains(self, vpn):
        return (vpn >> SIZE_BITS[self.size]) == (self.vpn >> SIZE_BITS[self.size])

    def serves(self, req):
        if req["space"] != self.space or req["virt"] != self.virt:
            return False
        if self.virt and req["vmid"] != self.vmid:
            return False
        if not self.glob and req["asid"] != self.asid:
            return False
        return self.contains(req["vpn"])

    def alive(self, start, end):
        """True if the page existed at some cycle in [start, end]."""
        return self.born <= end and (self.died is None or self.died > start)

    def fill_fields(self, vpn):
        mask = (1 << SIZE_BITS[self.size]) - 1
        fields = dict(size=self.size, vs_size=self.vs_size, ppn=self.ppn | (vpn & mask), pbmt=self.pbmt,
                      s1_g=int(self.glob))
        for key in "rwxuad":
            fields[f"s1_{key}"] = self.perms[key]
        for key in "rwxd":
            fields[f"s2_{key}"] = self.s2[key]
        return fields


def qualify(req, perms, s2):
    """Apply the permission rules of both stages: 'deny1', 'deny2', 'walk' or 'hit'."""
    acc, user, virt = req["acc"], req["priv"] == PRIV_U, req["virt"]
    s1_on = req["s1_mode"] != 0
    s2_on = virt and req["s2_mode"] != 0
    if s1_on:
        sum_bit = req["vsum"] if virt else req["sum"]
        mxr = req["mxr"] or (virt and req["vmxr"])
        if user:
            priv_ok = perms["u"]
        else:
            priv_ok = (not perms["u"]) or (sum_bit and acc != ACC_EXEC)
        if acc == ACC_EXEC:
            acc_ok = perms["x"]
        elif acc == ACC_WRITE:
            acc_ok = perms["w"]
        else:
            acc_ok = perms["x"] if req["hlvx"] else (perms["r"] or (mxr and perms["x"]))
        if not (priv_ok and acc_ok):
            return "deny1"
        ad_needed = (not perms["a"]) or (acc == ACC_WRITE and not perms["d"])
        if ad_needed and not req["s1_adue"]:
            return "deny1"
    update = s1_on and ((not perms["a"]) or (acc == ACC_WRITE and not perms["d"]))
    if s2_on:
        if acc == ACC_EXEC:
            acc_ok = s2["x"]
        elif acc == ACC_WRITE:
            acc_ok = s2["w"]
        else:
            acc_ok = s2["x"] if req["hlvx"] else (s2["r"] or (req["mxr"] and s2["x"]))
        if not acc_ok:
            return "deny2"
        if acc == ACC_WRITE and not s2["d"]:
            if not req["s2_adue"]:
                return "deny2"
            update = True
    return "walk" if update else "hit"


def fence_covers_page(fence, page, req):
    """Coverage of a translation that the request used, by the fence filters."""
    if fence["nop"] or fence["virt"] != page.virt:
        return False
    if page.virt and not fence["all_vmid"] and fence["vmid"] != page.vmid:
        return False
    if fence["gstage"]:
        return True
    if fence["use_asid"] and (page.glob or fence["asid"] != req["asid"]):
        return False
    if fence["use_addr"]:
        return (fence["vpn"] >> page.span) == (page.region >> page.span)
    return True


def fence_may_retry(fence, req):
    """A fence may retry a miss of its V, VMID and ASID, whatever the address."""
    if fence["nop"] or fence["virt"] != req["virt"]:
        return False
    if req["virt"] and not fence["all_vmid"] and fence["vmid"] != req["vmid"]:
        return False
    if fence["use_asid"] and not fence["gstage"] and not fence["use_addr"] and fence["asid"] != req["asid"]:
        return False
    return True


def fence_retries_lookup(fence, req):
    """Rule 3: an rs1=x0 fence of the miss's V, for V=1 its VMID, and its ASID retries a miss stamped before it.
    By-address forms never do."""
    return not fence["use_addr"] and fence_may_retry(fence, req)


# Fences a slice judges a lookup against in full, and fences whose short forms it keeps beyond them
SLICE_FENCE_HISTORY = 8
SLICE_SHORT_FORMS = 128

# The interface specification names 4-bit ASID and VMID hashes without their function, so the model
# computes each under the usual folds, and a case expects a hashed outcome only where they all agree
HASH_READINGS = ("xor of nibbles", "low nibble", "sum of nibbles", "modulo 15")


def hashed(value, reading):
    nibbles = [(value >> shift) & 0xF for shift in range(0, 16, 4)]
    fold = 0
    for nibble in nibbles:
        fold ^= nibble
    return {"xor of nibbles": fold, "low nibble": nibbles[0], "sum of nibbles": sum(nibbles) & 0xF,
            "modulo 15": value % 15}[reading]


def hashed_retry(fence, req, reading):
    """A fence older than the last eight retries a miss of its V when it is an rs1=x0 form without an ASID filter or
    with the miss's ASID hash, and for V=1 of all VMIDs or of the miss's VMID hash."""
    if fence["nop"] or fence["use_addr"] or fence["virt"] != req["virt"]:
        return False
    if req["virt"] and not fence["all_vmid"] and hashed(fence["vmid"], reading) != hashed(req["vmid"], reading):
        return False
    if fence["use_asid"] and not fence["gstage"] and hashed(fence["asid"], reading) != hashed(req["asid"], reading):
        return False
    return True


def lookup_retried(req, fences, reading):
    """Rule 3 as a slice judges it, given the fences started since the miss's number, oldest first.

    The last eight are judged in full, the older ones within 128 each by its hashed context, and a miss more than
    128 behind by the hashed contexts of all of them together. For V=1 that takes one fence of the VMID hash or all
    VMIDs and one, possibly another, of the ASID hash or without an ASID filter."""
    recent = fences[-SLICE_FENCE_HISTORY:]
    older = fences[:-SLICE_FENCE_HISTORY]
    if any(fence_retries_lookup(fence, req) for fence in recent):
        return True
    if any(hashed_retry(fence, req, reading) for fence in older):
        return True
    if len(fences) <= SLICE_SHORT_FORMS:
        return False
    whole = [fence for fence in fences if not fence["nop"] and not fence["use_addr"] and fence["virt"] == req["virt"]]
    asid_hit = any(not fence["use_asid"] or fence["gstage"] or
                   hashed(fence["asid"], reading) == hashed(req["asid"], reading) for fence in whole)
    vmid_hit = not req["virt"] or any(fence["all_vmid"] or hashed(fence["vmid"], reading) == hashed(req["vmid"], reading)
                                      for fence in whole)
    return asid_hit and vmid_hit


def hashed_fill_cover(fence, fill, req, reading):
    """A fence older than the last eight counts against a fill of its V, for V=1 of all VMIDs or the fill's VMID
    hash, without an ASID filter or, for a fill that is not global, with its ASID hash. Every form counts,
    by address included."""
    if fence["nop"] or fence["virt"] != req["virt"]:
        return False
    if req["virt"] and not fence["all_vmid"] and hashed(fence["vmid"], reading) != hashed(req["vmid"], reading):
        return False
    if fence["use_asid"] and not fence["gstage"]:
        return not fill["s1_g"] and hashed(fence["asid"], reading) == hashed(req["asid"], reading)
    return True


def fill_installed(fill, req, fences, reading):
    """Rule 2 as a slice applies it, given the fences started since the fill's stamp, oldest first, when the fill
    reaches the L2. More than 128 of them drop the fill whatever their forms. Otherwise the last eight drop it when
    one covers it, and the older ones when one matches its hashed context."""
    if fill["kind"] != KIND_ENTRY or fill["nocache"]:
        return False
    if len(fences) > SLICE_SHORT_FORMS:
        return False
    recent = fences[-SLICE_FENCE_HISTORY:]
    older = fences[:-SLICE_FENCE_HISTORY]
    if any(fence_covers_fill(fence, fill, req) for fence in recent):
        return False
    return not any(hashed_fill_cover(fence, fill, req, reading) for fence in older)


def stamp_aged(count, stamp):
    """A number AGE_LIMIT or more fences behind the count is aged, and a number ahead of it never is."""
    behind = (count - stamp) % SEQ_MOD
    return AGE_LIMIT <= behind < SEQ_MOD // 2


def fence_covers_fill(fence, fill, req):
    """Rule 1 at the L1: coverage of a fill's own translation, with a fault taken as a 512 GiB page."""
    if fill["kind"] == KIND_FAULT:
        span, glob = SIZE_BITS[SIZE_512G], False
    else:
        span, glob = max(SIZE_BITS[fill["size"]], SIZE_BITS[fill["vs_size"]]), fill["s1_g"]
    if fence["nop"] or fence["virt"] != req["virt"]:
        return False
    if req["virt"] and not fence["all_vmid"] and fence["vmid"] != req["vmid"]:
        return False
    if fence["gstage"]:
        return True
    if fence["use_asid"] and (glob or fence["asid"] != req["asid"]):
        return False
    if fence["use_addr"]:
        return (fence["vpn"] >> span) == (req["vpn"] >> span)
    return True


def walk_key(req):
    return tuple(req[name] for name in WALK_KEY)


def walk_covered(fence, req):
    """Walker model: abandon on any fence of the context, and on a by-address fence of the same 1 GiB."""
    if not fence_may_retry(fence, req):
        return False
    if fence["use_addr"] and not fence["gstage"]:
        return (fence["vpn"] >> 18) == (req["vpn"] >> 18)
    return True


class PageMap:
    """Every page ever mapped, with its lifetime."""

    def __init__(self):
        self.pages = []

    def add(self, page):
        self.pages.append(page)
        return page

    def remove(self, page, now):
        page.died = now

    def current(self, req):
        for page in self.pages:
            if page.died is None and page.serves(req):
                return page
        return None

    def candidates(self, req):
        return [page for page in self.pages if page.serves(req)]


class Scoreboard:
    """Checks every answer against the page map and the fences sent before it."""

    def __init__(self, pages, log):
        self.pages = pages
        self.log = log
        self.outstanding = {}
        self.fences = {}
        self.errors = []
        self.counts = dict(entry=0, fault=0, retry=0)
        self.walk_window = WALK_WINDOW

    def sent(self, req, now):
        assert req["id"] not in self.outstanding, f"miss ID {req['id']} reused while outstanding"
        self.outstanding[req["id"]] = (req, now)

    def fence_sent(self, fence, now):
        self.fences[fence["seq"]] = (fence, now)

    def _seq_le(self, a, b):
        return ((b - a) % SEQ_MOD) < SEQ_MOD // 2

    def fences_between(self, after, upto):
        """Return the fences numbered after one count up to another, oldest first, or None if one is missing."""
        count = (upto - after) % SEQ_MOD
        if count >= SEQ_MOD // 2:
            return None
        numbers = [(after + 1 + k) % SEQ_MOD for k in range(count)]
        if any(number not in self.fences for number in numbers):
            return None
        return [self.fences[number][0] for number in numbers]

    def _error(self, text):
        self.errors.append(text)
        self.log.error(text)

    def _unmapped_between(self, req, start, end):
        """True if at some cycle in [start, end] no page served the request."""
        spans = sorted((page.born, page.died if page.died is not None else end + 1)
                       for page in self.pages.candidates(req))
        cursor = start
        for born, died in spans:
            if born > cursor:
                break
            cursor = max(cursor, died)
        return cursor <= end

    def answer(self, fill, now, horizon=None):
        """Check an answer against the fences up to its stamp, or up to horizon, the count of an L1 that takes
        a fill stamped behind it."""
        if fill["id"] not in self.outstanding:
            self._error(f"cycle {now}: answer to ID {fill['id']} with nothing outstanding")
            return
        req, sent_at = self.outstanding.pop(fill["id"])
        kind = fill["kind"]
        if kind == KIND_RETRY:
            self.counts["retry"] += 1
            # A retry needs a fence of the context after the miss's count, or one that may have
            # abandoned a walk the miss joined (walks last at most walk_window cycles)
            ok = any(fence_may_retry(fence, req) and at <= now and
                     (self._seq_le((req["seq"] + 1) % SEQ_MOD, seq) or at >= sent_at - self.walk_window)
                     for seq, (fence, at) in self.fences.items())
            # or, under some reading of the hashes, the fences started at the slice since its number
            since = self.fences_between(req["seq"], fill["seq"])
            ok = ok or (since is not None and any(lookup_retried(req, since, reading) for reading in HASH_READINGS))
            if not ok:
                self._error(f"cycle {now}: retry of ID {req['id']} vpn {req['vpn']:#x} seq {req['seq']} sent at "
                            f"{sent_at} without a covering fence (fences sent: "
                            f"{sorted((seq, at) for seq, (_, at) in self.fences.items())})")
            return
        legal = []
        limit = fill["seq"] if horizon is None else horizon
        for page in self.pages.candidates(req):
            start = 0
            for seq, (fence, at) in self.fences.items():
                if self._seq_le(seq, limit) and fence_covers_page(fence, page, req):
                    start = max(start, at)
            if page.alive(start, now):
                legal.append(page)
        if kind == KIND_ENTRY:
            self.counts["entry"] += 1
            for page in legal:
                expect = page.fill_fields(req["vpn"])
                if all(fill[key] == value for key, value in expect.items()) and \
                        qualify(req, page.perms, page.s2) == "hit":
                    return
            self._error(f"cycle {now}: entry for ID {req['id']} vpn {req['vpn']:#x} seq {fill['seq']} "
                        f"ppn {fill['ppn']:#x} size {fill['size']} matches no legal page "
                        f"({len(legal)} legal)")
        elif kind == KIND_FAULT:
            self.counts["fault"] += 1
            causes = set()
            if self._unmapped_between(req, sent_at, now):
                causes.add(page_cause(req["acc"]))
            for page in legal:
                outcome = qualify(req, page.perms, page.s2)
                if outcome == "deny1":
                    causes.add(page_cause(req["acc"]))
                elif outcome == "deny2":
                    causes.add(guest_cause(req["acc"]))
            if fill["cause"] not in causes:
                self._error(f"cycle {now}: fault cause {fill['cause']} for ID {req['id']} vpn {req['vpn']:#x} "
                            f"not in {sorted(causes)}")
        else:
            self._error(f"cycle {now}: answer kind {kind} for ID {req['id']}")
