"""Scoreboard against the reference model"""

from pyuvm import ConfigDB, uvm_scoreboard, uvm_subscriber

from model.refmodel import (
    AcceptanceModel,
    Context,
    ContextHistory,
    FenceHistory,
    Outcome,
    Request,
    translate,
)

from model.pagetable import PTE_A, PTE_D

from . import bsw_coverage
from .bsw_config import ATP_SV39, CAUSE_NAMES, PRIV_M
from .bsw_core import format_response

SIZE_NAMES = ["4K", "64K", "2M", "1G", "512G"]


class Forward(uvm_subscriber):
    """Hands every transaction of one analysis port to a scoreboard method."""

    def write(self, item):
        self.target(item)


def translation_mode(request, context):
    if request.priv == PRIV_M:
        return "bare"
    if not request.virt:
        mode = context.satp >> 60
        return "bare" if mode == 0 else "sv39" if mode == ATP_SV39 else "sv48"
    vs_mode = context.vsatp >> 60
    g_mode = context.hgatp >> 60
    if vs_mode and g_mode:
        return "nested"
    if vs_mode:
        return "vs-sv39" if vs_mode == ATP_SV39 else "vs-sv48"
    if g_mode:
        return "g-sv39x4" if g_mode == ATP_SV39 else "g-sv48x4"
    return "bare"


class BswScoreboard(uvm_scoreboard):
    def build_phase(self):
        self.cfg = ConfigDB().get(self, "", "cfg")
        self.memory = ConfigDB().get(self, "", "memory")
        self.platform = ConfigDB().get(self, "", "platform")
        self.contexts = {hart: ContextHistory(Context()) for hart in range(self.cfg.num_harts)}
        self.fences = FenceHistory()
        self.model = AcceptanceModel(self.memory, self.contexts, self.fences, deny=self.platform.deny)
        self.bcast_enable = 0
        self.errors = []
        self.checked = 0
        self.faults = 0
        self.mismatches = []
        self.fence_log = []
        self.sample_coverage = True
        self.judge_enabled = True
        self.also_acceptable = None
        self.accepted_by_rule = 0
        self.requests = []
        self.resets = []

        self.request_in = Forward("request_in", self)
        self.request_in.target = self.on_request
        self.response_in = Forward("response_in", self)
        self.response_in.target = self.on_response
        self.context_in = Forward("context_in", self)
        self.context_in.target = self.on_context
        self.fence_in = Forward("fence_in", self)
        self.fence_in.target = self.on_fence
        self.request_export = self.request_in.analysis_export
        self.response_export = self.response_in.analysis_export
        self.context_export = self.context_in.analysis_export
        self.fence_export = self.fence_in.analysis_export

    def edge(self, edge):
        pass

    def on_request(self, record):
        self.requests.append(record)

    def on_context(self, row):
        self.contexts[row["hart"]].write(row["edge"], row["sel"], row["data"])
        if self.sample_coverage:
            bsw_coverage.sample_context({"sel": row["sel"], "mode": (row["data"] >> 60) & 0xF})

    def on_fence(self, event):
        kind, item = event
        if kind == "accept":
            bcast = bool((self.bcast_enable >> item.hart) & 1)
            self.fences.accept(item.hart, item.kind, rs1=item.rs1, rs2=item.rs2, rs1_x0=bool(item.rs1_x0),
                               rs2_x0=bool(item.rs2_x0), virt=item.virt, vmid=item.vmid, bcast=bcast,
                               cycle=item.accept_edge)
            if self.sample_coverage:
                bsw_coverage.sample_fence({"kind": item.kind, "operands": bsw_coverage.fence_operands(item),
                                           "bcast": int(bcast), "virt": item.virt})
        else:
            self.fences.done(item.hart, item.done_edge)
            self.fence_log.append(item)

    def on_reset(self, edge):
        self.resets.append(edge)
        for history in self.contexts.values():
            history.set(edge, Context())
        self.fences.reset(edge)
        self.bcast_enable = 0

    def request_of(self, record):
        return Request(va=record["va"], priv=record["priv"], acc=record["acc"], virt=record["virt"],
                       sum=record["sum"], mxr=record["mxr"], vsum=record["vsum"], vmxr=record["vmxr"],
                       hlv=record["hlv"], hlvx=record["hlvx"])

    def on_response(self, event):
        record, row = event
        record["response_edge"] = row["response_edge"]
        port = record["port"]
        hart = port // 2
        request = self.request_of(record)
        observed = Outcome.from_response(row["pa"], row["pbmt"], row["fault"], row["cause"], row["gpa"],
                                         row["implicit"], row["implicit_write"])
        self.checked += 1
        self.faults += int(bool(row["fault"]))
        if self.judge_enabled:
            ok, allowed = self.model.check(hart, request, record["accept_edge"], row["response_edge"], observed)
            if not ok and self.also_acceptable is not None and self.also_acceptable(record, row):
                ok = True
                self.accepted_by_rule += 1
            if not ok:
                expected = " or ".join(sorted(str(outcome) for outcome in allowed)) or "nothing"
                text = (f"edge {row['response_edge']} port {port}: request va {record['va']:#x} priv {record['priv']} "
                        f"acc {record['acc']} v {record['virt']} accepted at edge {record['accept_edge']} "
                        f"got {format_response(row)}, expected {expected}")
                self.errors.append(text)
                self.mismatches.append((record, row, allowed))
                self.logger.error(text)
                if hasattr(self.model, "explain"):
                    for line in self.model.explain(hart, request, record["accept_edge"], row["response_edge"],
                                                   observed)[:6]:
                        self.logger.error(f"  {line}")
        if self.sample_coverage:
            self.sample(request, record, row)

    def sample(self, request, record, row):
        context = self.contexts[record["port"] // 2].at(record["accept_edge"])
        size = "4K"
        try:
            walk = translate(request, context, lambda pa: self.memory.read(pa, row["response_edge"]))
            if walk.size is not None:
                size = SIZE_NAMES[walk.size]

            # Find the updates from the PTEs as they were at acceptance
            before = translate(request, context, lambda pa: self.memory.read(pa, record["accept_edge"]),
                               self.platform.deny)
            for (_, old, new), stage in zip(before.updates, before.update_stages):
                bits = {PTE_A: "a", PTE_A | PTE_D: "ad", PTE_D: "d"}.get(new & ~old, "ad")
                bsw_coverage.sample_ad_update({"stage": stage, "bits": bits})
        except Exception:  # noqa: BLE001
            pass
        if row["fault"] and row["implicit"] and row["implicit_write"]:
            bsw_coverage.sample_atomic_fault({"kind": "guest-implicit-write"})
        outcome = CAUSE_NAMES.get(row["cause"], "pa") if row["fault"] else "pa"
        bsw_coverage.sample_response({"outcome": outcome, "mode": translation_mode(request, context), "size": size,
                                      "acc": record["acc"],
                                      "latency": row["response_edge"] - record["accept_edge"]})

    def check_atomics(self, atomics):
        """Return an error for every AtomicCompare that landed without a request that needed it.

        Each landed update must be one that the model makes for a request in flight at the
        time, walked over memory as it was just before the update or at the request's acceptance,
        or over any PTE versions that the model would let a response at the update use.
        """
        errors = []
        for atomic in atomics:
            if not atomic.landed:
                continue
            if not any(self.needs(record, atomic) for record in self.requests
                       if record["accept_edge"] <= atomic.land_edge <= self.end_of(record)):
                errors.append(f"{atomic} was needed by no request in flight")
        return errors

    def end_of(self, record):
        if "response_edge" in record:
            return record["response_edge"]
        return next((reset for reset in self.resets if reset >= record["accept_edge"]), 1 << 62)

    def needs(self, record, atomic):
        request = self.request_of(record)
        address = atomic.pa & ~7
        wanted = (address, atomic.compare, atomic.swap)
        history = self.contexts[record["port"] // 2]
        for cycle in (atomic.land_edge - 1, record["accept_edge"]):
            def read(pa, cycle=cycle):
                return atomic.compare if pa & ~7 == address else self.memory.read(pa, cycle)

            for context in history.between(record["accept_edge"], atomic.land_edge):
                if wanted in translate(request, context, read, self.platform.deny).updates:
                    return True

        # Try every legal walk at the update, because a cached PTE can predate the store that replaced it
        walks = self.model.walks(record["port"] // 2, request, record["accept_edge"], atomic.land_edge)
        return any(wanted in walk.updates for walk in walks)
