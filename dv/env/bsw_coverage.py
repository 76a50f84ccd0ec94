"""Functional cover points of the top-level tests"""

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from .bsw_config import CAUSE_NAMES, FENCE_NAMES

OUTCOMES = ["pa"] + sorted(set(CAUSE_NAMES.values()))
MODES = ["bare", "sv39", "sv48", "vs-sv39", "vs-sv48", "g-sv39x4", "g-sv48x4", "nested"]
SIZES = ["4K", "64K", "2M", "1G", "512G"]
FENCE_OPERANDS = ["x0,x0", "x0,rs2", "rs1,x0", "rs1,rs2"]
LATENCY_BINS = ["2", "3-12", "13-200", ">200"]
AD_STAGES = ["single", "vs", "g-final", "g-implicit-read", "g-implicit-write"]
AD_NEVER = [("g-implicit-read", "ad"), ("g-implicit-read", "d"), ("g-implicit-write", "a")]
AD_RESULTS = ["landed", "lost", "r-first", "b-first", "same-cycle"]
AD_FAULTS = ["pmp-deny", "slverr-r", "slverr-b", "decerr-r", "decerr-b", "guest-implicit-write"]

# Impossible mode and outcome pairs
# A page fault needs a single-stage or VS-stage walk, and a guest-page fault needs a G-stage walk, so Bare
# gives neither, V 0 and VS-stage-only modes give no guest-page fault, and G-stage-only gives no page fault.
PAGE_OUTCOMES = ["inst-page", "load-page", "store-page"]
GUEST_OUTCOMES = ["inst-guest", "load-guest", "store-guest"]
OUTCOME_NEVER = ([("bare", outcome) for outcome in PAGE_OUTCOMES + GUEST_OUTCOMES]
                 + [(mode, outcome) for mode in ("sv39", "sv48", "vs-sv39", "vs-sv48") for outcome in GUEST_OUTCOMES]
                 + [(mode, outcome) for mode in ("g-sv39x4", "g-sv48x4") for outcome in PAGE_OUTCOMES])

# Impossible fence operand forms
# SFENCE.W.INVAL and SFENCE.INVAL.IR have no operands ("Svinval Extension for Fine-Grained
# Address-Translation Cache Invalidation"), so only their x0,x0 form can be issued.
FENCE_NEVER = [(kind, operands) for kind in ("sfence.w.inval", "sfence.inval.ir") for operands in FENCE_OPERANDS[1:]]


def latency_bin(latency):
    if latency <= 2:
        return "2"
    if latency <= 12:
        return "3-12"
    if latency <= 200:
        return "13-200"
    return ">200"


@CoverPoint("top.response.outcome", xf=lambda info: info["outcome"], bins=OUTCOMES)
@CoverPoint("top.response.mode", xf=lambda info: info["mode"], bins=MODES)
@CoverPoint("top.response.size", xf=lambda info: info["size"], bins=SIZES)
@CoverPoint("top.response.access", xf=lambda info: info["acc"], bins=[0, 1, 2])
@CoverPoint("top.response.latency", xf=lambda info: latency_bin(info["latency"]), bins=LATENCY_BINS)
@CoverCross("top.response.mode_x_outcome", items=["top.response.mode", "top.response.outcome"],
            ign_bins=OUTCOME_NEVER)
def sample_response(info):
    pass


@CoverPoint("top.fence.kind", xf=lambda info: FENCE_NAMES[info["kind"]], bins=list(FENCE_NAMES.values()))
@CoverPoint("top.fence.operands", xf=lambda info: info["operands"], bins=FENCE_OPERANDS)
@CoverPoint("top.fence.broadcast", xf=lambda info: info["bcast"], bins=[0, 1])
@CoverPoint("top.fence.virt", xf=lambda info: info["virt"], bins=[0, 1])
@CoverCross("top.fence.kind_x_operands", items=["top.fence.kind", "top.fence.operands"], ign_bins=FENCE_NEVER)
def sample_fence(info):
    pass


@CoverPoint("top.context.write", xf=lambda info: info["sel"], bins=[0, 1, 2, 3, 4])
@CoverPoint("top.context.mode", xf=lambda info: info["mode"], bins=[0, 8, 9])
def sample_context(info):
    pass


@CoverPoint("top.ad.update", xf=lambda info: info["stage"], bins=AD_STAGES)
@CoverPoint("top.ad.bits", xf=lambda info: info["bits"], bins=["a", "ad", "d"])
@CoverCross("top.ad.stage_x_bits", items=["top.ad.update", "top.ad.bits"], ign_bins=AD_NEVER)
def sample_ad_update(info):
    pass


@CoverPoint("top.ad.compare", xf=lambda info: info["result"], bins=AD_RESULTS)
def sample_atomic(info):
    pass


@CoverPoint("top.ad.fault", xf=lambda info: info["kind"], bins=AD_FAULTS)
def sample_atomic_fault(info):
    pass


@CoverPoint("top.reset.with_traffic", xf=lambda info: info["busy"], bins=[False, True])
def sample_reset(info):
    pass


def fence_operands(item):
    return ("x0" if item.rs1_x0 else "rs1") + "," + ("x0" if item.rs2_x0 else "rs2")


def export(path, logger):
    """Write the cover points of this run as XML and log the top-level percentages."""
    coverage_db.export_to_xml(filename=str(path))
    for name in ("top.response", "top.fence", "top.context", "top.reset", "top.ad"):
        if name in coverage_db:
            logger.info(f"coverage {name}: {coverage_db[name].cover_percentage:.1f}%")
