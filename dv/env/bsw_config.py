"""Testbench sizes and shared encodings"""

import re
from pathlib import Path

from bsw_defines import active_text

DEFS_FILE = Path(__file__).resolve().parents[2] / "rtl" / "include" / "bsw_defs.vh"

FULL_SIZE = {
    "NUM_HARTS": 8,
    "NUM_SLICES": 4,
    "NUM_WALK": 4,
    "ITLB_ENTRIES": 32,
    "DTLB_ENTRIES": 48,
    "L2_ROWS": 64,
    "L2_WAYS": 8,
    "L2_CAM": 64,
    "MSHR_ENTRIES": 16,
    "PWC_ENTRIES": 32,
}

SMALL_SIZE = {
    "NUM_HARTS": 2,
    "NUM_SLICES": 2,
    "NUM_WALK": 2,
    "ITLB_ENTRIES": 8,
    "DTLB_ENTRIES": 8,
    "L2_ROWS": 64,
    "L2_WAYS": 2,
    "L2_CAM": 8,
    "MSHR_ENTRIES": 8,
    "PWC_ENTRIES": 8,
}


def _parse_number(text):
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"(\d+)?'([bdh])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"b": 2, "d": 10, "h": 16}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def load_defs():
    """Read the plain numeric localparams of the shared definitions."""
    defs = {}
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for line in active_text(DEFS_FILE).splitlines():
        match = pattern.search(line.split("//")[0])
        if not match:
            continue
        value = _parse_number(match.group(2))
        if value is None:
            # resolve sums of earlier names
            terms = [term.strip() for term in match.group(2).split("+")]
            if all(term in defs or _parse_number(term) is not None for term in terms):
                value = sum(defs[term] if term in defs else _parse_number(term) for term in terms)
        if value is not None:
            defs[match.group(1)] = value
    return defs


DEFS = load_defs()

ACC_READ = DEFS["BSW_ACC_READ"]
ACC_WRITE = DEFS["BSW_ACC_WRITE"]
ACC_EXEC = DEFS["BSW_ACC_EXEC"]
PRIV_U = DEFS["BSW_PRIV_U"]
PRIV_S = DEFS["BSW_PRIV_S"]
PRIV_M = DEFS["BSW_PRIV_M"]

CTX_SATP = DEFS["BSW_CTX_SATP"]
CTX_VSATP = DEFS["BSW_CTX_VSATP"]
CTX_HGATP = DEFS["BSW_CTX_HGATP"]
CTX_MENVCFG = DEFS["BSW_CTX_MENVCFG"]
CTX_HENVCFG = DEFS["BSW_CTX_HENVCFG"]
ENVCFG_ADUE = 1 << DEFS["BSW_ENVCFG_ADUE_BIT"]
ENVCFG_PBMTE = 1 << DEFS["BSW_ENVCFG_PBMTE_BIT"]

ATP_BARE = DEFS["BSW_ATP_BARE"]
ATP_SV39 = DEFS["BSW_ATP_SV39"]
ATP_SV48 = DEFS["BSW_ATP_SV48"]

FENCE_SFENCE_VMA = DEFS["BSW_FENCE_SFENCE_VMA"]
FENCE_HFENCE_VVMA = DEFS["BSW_FENCE_HFENCE_VVMA"]
FENCE_HFENCE_GVMA = DEFS["BSW_FENCE_HFENCE_GVMA"]
FENCE_SINVAL_VMA = DEFS["BSW_FENCE_SINVAL_VMA"]
FENCE_HINVAL_VVMA = DEFS["BSW_FENCE_HINVAL_VVMA"]
FENCE_HINVAL_GVMA = DEFS["BSW_FENCE_HINVAL_GVMA"]
FENCE_W_INVAL = DEFS["BSW_FENCE_W_INVAL"]
FENCE_INVAL_IR = DEFS["BSW_FENCE_INVAL_IR"]

FENCE_NAMES = {
    FENCE_SFENCE_VMA: "sfence.vma",
    FENCE_HFENCE_VVMA: "hfence.vvma",
    FENCE_HFENCE_GVMA: "hfence.gvma",
    FENCE_SINVAL_VMA: "sinval.vma",
    FENCE_HINVAL_VVMA: "hinval.vvma",
    FENCE_HINVAL_GVMA: "hinval.gvma",
    FENCE_W_INVAL: "sfence.w.inval",
    FENCE_INVAL_IR: "sfence.inval.ir",
}

CAUSE_NAMES = {
    DEFS["BSW_CAUSE_INST_ACCESS"]: "inst-access",
    DEFS["BSW_CAUSE_LOAD_ACCESS"]: "load-access",
    DEFS["BSW_CAUSE_STORE_ACCESS"]: "store-access",
    DEFS["BSW_CAUSE_INST_PAGE"]: "inst-page",
    DEFS["BSW_CAUSE_LOAD_PAGE"]: "load-page",
    DEFS["BSW_CAUSE_STORE_PAGE"]: "store-page",
    DEFS["BSW_CAUSE_INST_GUEST"]: "inst-guest",
    DEFS["BSW_CAUSE_LOAD_GUEST"]: "load-guest",
    DEFS["BSW_CAUSE_STORE_GUEST"]: "store-guest",
}

REG_ID = DEFS["BSW_REG_ID"]
REG_CONFIG = DEFS["BSW_REG_CONFIG"]
REG_BCAST_EN = DEFS["BSW_REG_BCAST_EN"]
REG_SPACE = DEFS["BSW_REG_SPACE"]
REG_SLICE_BASE = DEFS["BSW_REG_SLICE_BASE"]
REG_SLICE_STRIDE = DEFS["BSW_REG_SLICE_STRIDE"]
REG_L2_HITS = DEFS["BSW_REG_L2_HITS"]
REG_L2_MISSES = DEFS["BSW_REG_L2_MISSES"]
REG_WALK_READS = DEFS["BSW_REG_WALK_READS"]
REG_SHOOT_LAST = DEFS["BSW_REG_SHOOT_LAST"]
REG_SHOOT_MAX = DEFS["BSW_REG_SHOOT_MAX"]
ID_VALUE = DEFS["BSW_ID_VALUE"]

# Request and response fields of one translation port, in port order
REQUEST_FIELDS = (
    ("id", DEFS["BSW_REQ_ID_W"]),
    ("va", DEFS["BSW_VA_W"]),
    ("priv", DEFS["BSW_PRIV_W"]),
    ("acc", DEFS["BSW_ACC_W"]),
    ("virt", 1),
    ("sum", 1),
    ("mxr", 1),
    ("vsum", 1),
    ("vmxr", 1),
    ("hlv", 1),
    ("hlvx", 1),
)
RESPONSE_FIELDS = (
    ("id", DEFS["BSW_REQ_ID_W"]),
    ("pa", DEFS["BSW_PA_W"]),
    ("pbmt", DEFS["BSW_PBMT_W"]),
    ("fault", 1),
    ("cause", DEFS["BSW_CAUSE_W"]),
    ("gpa", DEFS["BSW_GPA_W"]),
    ("implicit", 1),
    ("implicit_write", 1),
)
FENCE_FIELDS = (
    ("type", DEFS["BSW_FENCE_TYPE_W"]),
    ("rs1", DEFS["BSW_XLEN"]),
    ("rs2", DEFS["BSW_XLEN"]),
    ("rs1_x0", 1),
    ("rs2_x0", 1),
    ("virt", 1),
    ("vmid", DEFS["BSW_VMID_W"]),
)
CONTEXT_FIELDS = (
    ("sel", DEFS["BSW_CTX_SEL_W"]),
    ("data", DEFS["BSW_XLEN"]),
)


class BswConfig:
    """Sizes of one build and the derived port counts."""

    def __init__(self, sizes):
        self.sizes = dict(sizes)
        self.num_harts = sizes["NUM_HARTS"]
        self.num_l1 = 2 * self.num_harts
        self.num_slices = sizes["NUM_SLICES"]
        self.num_walk = sizes["NUM_WALK"]

    @staticmethod
    def hart_of(port):
        return port // 2

    @staticmethod
    def is_itlb(port):
        return port % 2 == 0

    def home_slice(self, va):
        """Fold VA bits 49 to 21 into the home slice number."""
        bits = max(1, (self.num_slices - 1).bit_length())
        if self.num_slices == 1:
            return 0
        vpn = (va >> 21) & ((1 << 29) - 1)
        home = 0
        while vpn:
            home ^= vpn & ((1 << bits) - 1)
            vpn >>= bits
        return home


def make_satp(mode, root_ppn, asid=0):
    return (mode << 60) | (asid << 44) | root_ppn


def make_hgatp(mode, root_ppn, vmid=0):
    return (mode << 60) | (vmid << 44) | root_ppn
