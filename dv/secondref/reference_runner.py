"""Second-reference runner on Spike and QEMU"""

import logging
import os
import shutil
import subprocess
import sys
from dataclasses import dataclass, replace
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from bsw_runner import build_root  # noqa: E402
from model.memory import BEFORE_TIME, pattern_word  # noqa: E402
from model.pagetable import PTE_A, PTE_D, PTE_N, PTE_R, PTE_W, PTE_X, pte_ppn  # noqa: E402
from model.refmodel import ACC_EXEC, ACC_WRITE, GUEST_CAUSES, STAGE_G, Translator, predict, translate  # noqa: E402

log = logging.getLogger("reference_runner")

COMPILER = "riscv64-unknown-elf-gcc"
QEMU = "qemu-system-riscv64"
SPIKE = "spike"
DTC = "dtc"
RECORD_END = 0
RECORD_COPY = 1
RECORD_PATTERN = 2
RECORD_ZERO = 3
PMP_NAPOT_DENY = 0x18
QEMU_CPU = "rv64,sv39=on,sv48=on,svnapot=on,svpbmt=on,svade=on,svadu=on,h=on,c=off"
SPIKE_ISA = "rv64imah_zicsr_svnapot_svpbmt_svadu"
ILLEGAL_INSTRUCTION = 2
IMPLICIT_READ = 0x3000
IMPLICIT_WRITE = 0x3020
GPA_PORT_MASK = (1 << 50) - 1
RUN_TIMEOUT = 60
TOOLS = {"qemu": (COMPILER, QEMU), "spike": (COMPILER, SPIKE, DTC)}


def reference_of(scenario):
    """Spike runs the single-stage images, QEMU the two-stage and G-stage ones."""
    return "spike" if scenario.gstage is None and not scenario.virt else "qemu"


def missing_tools(reference=None):
    names = TOOLS[reference] if reference else sorted(set(TOOLS["qemu"] + TOOLS["spike"]))
    return [tool for tool in names if shutil.which(tool) is None]


def _runs(items):
    """Group sorted integers into (first, count) runs of consecutive values."""
    runs = []
    for item in items:
        if runs and runs[-1][0] + runs[-1][1] == item:
            runs[-1][1] += 1
        else:
            runs.append([item, 1])
    return runs


def image_source(scenario):
    """Return the assembly data that installs the scenario's image and lists its loads."""
    memory = scenario.memory
    lines = ["    .section .data", "    .balign 8", "    .globl image_records", "image_records:"]

    # Zero the table pages, then write every PTE
    for first, count in _runs(memory.table_pages()):
        lines.append(f"    .dword {RECORD_ZERO}, {first << 12:#x}, {count}")
    words = memory.snapshot()
    addresses = sorted(words)
    for first, count in _runs([address >> 3 for address in addresses]):
        lines.append(f"    .dword {RECORD_COPY}, {first << 3:#x}, {count}")
        for index in range(count):
            lines.append(f"    .dword {words[(first + index) << 3]:#x}")

    # Fill the data pages with their pattern
    for first, count in _runs(scenario.data_pages()):
        lines.append(f"    .dword {RECORD_PATTERN}, {first << 12:#x}, {count}")
    lines.append(f"    .dword {RECORD_END}, 0, 0")

    # Machine settings: satp, menvcfg, pmpaddr0, pmpcfg0 byte 0, vsatp, hgatp, henvcfg, V,
    # the SUM and MXR bits of mstatus and vsstatus, the load kind and hstatus.SPVP
    denied = sorted(scenario.denied_pages)
    if len(denied) > 1:
        raise ValueError("the runner protects one page only")
    pmpaddr = ((denied[0] << 12) >> 2) | 0x1FF if denied else 0
    pmpcfg = PMP_NAPOT_DENY if denied else 0
    context = scenario.context
    status = scenario.status
    machine_status = (status.get("sum", 0) << 18) | (status.get("mxr", 0) << 19)
    guest_status = (status.get("vsum", 0) << 18) | (status.get("vmxr", 0) << 19)
    kind = 2 if status.get("hlvx") else 1 if status.get("hlv") else 0
    settings = [context.satp, context.menvcfg, pmpaddr, pmpcfg, context.vsatp, context.hgatp,
                context.henvcfg, scenario.virt, machine_status, guest_status, kind, int(scenario.priv == 1)]
    lines += ["    .globl machine_settings", "machine_settings:",
              "    .dword " + ", ".join(f"{value:#x}" for value in settings)]

    # List the accesses: address, kind (load 0, store 1, execute 2) and the value a store writes back
    lines += ["    .globl access_list", "access_list:", f"    .dword {len(scenario.accesses)}"]
    for request, outcome in zip(scenario.accesses, scenario.expected):
        value = pattern_word(outcome.pa) if request.acc == ACC_WRITE and not outcome.fault else 0
        lines.append(f"    .dword {request.va:#x}, {request.acc}, {value:#x}")

    # Page-table words to report at the end
    lines += ["    .globl dump_list", "dump_list:", f"    .dword {len(addresses)}"]
    lines += [f"    .dword {address:#x}" for address in addresses]
    lines += ["    .section .bss", "    .balign 16", "    .globl results", "results:",
              f"    .space {32 * max(1, len(scenario.accesses))}", ""]
    return "\n".join(lines)


def build_program(scenario, folder, reference="qemu"):
    """Write the image source into folder and link it with the runner; return the ELF path."""
    folder.mkdir(parents=True, exist_ok=True)
    image = folder / f"{scenario.name}_image.S"
    image.write_text(image_source(scenario))
    elf = folder / f"{scenario.name}_{reference}.elf"
    command = [COMPILER, "-march=rv64ima_zicsr_h", "-mabi=lp64", "-mcmodel=medany", "-nostdlib",
               "-nostartfiles", "-static", "-T", str(HERE / "link.ld"), str(HERE / "start.S"),
               str(image), "-o", str(elf)]
    if reference == "spike":
        command.insert(1, "-DSECONDREF_SPIKE")
    log.info("building %s", elf.name)
    subprocess.run(command, check=True, capture_output=True, text=True)
    return elf


def run_program(elf, reference="qemu"):
    """Run the ELF on QEMU's virt machine or on Spike, each with 128 MiB of RAM at 0x8000_0000.

    Return [(status, value, mtval2, mtinst)] per load and {pa: value} of the page-table words.
    """
    if reference == "spike":
        command = [SPIKE, f"--isa={SPIKE_ISA}", "-m128", str(elf)]
    else:
        command = [QEMU, "-machine", "virt", "-cpu", QEMU_CPU, "-m", "128M", "-bios", "none",
                   "-kernel", str(elf), "-display", "none", "-serial", "stdio", "-monitor", "none",
                   "-no-reboot"]
    log.info("running %s", " ".join(command))
    finished = subprocess.run(command, capture_output=True, text=True, timeout=RUN_TIMEOUT,
                              stdin=subprocess.DEVNULL)
    lines = finished.stdout.splitlines()
    if "SECONDREF BEGIN" not in lines or "SECONDREF END" not in lines:
        raise RuntimeError(f"{reference} gave no complete report (exit {finished.returncode}):\n"
                           f"{finished.stdout}\n{finished.stderr}")
    if "SECONDREF BAD RECORD" in lines:
        raise RuntimeError("the runner met an image record it does not know")
    results = []
    words = {}
    for line in lines[lines.index("SECONDREF BEGIN") + 1:lines.index("SECONDREF END")]:
        fields = line.split()
        if len(fields) == 5 and fields[0] == "R":
            results.append(tuple(int(field, 16) for field in fields[1:]))
        elif len(fields) == 3 and fields[0] == "M":
            words[int(fields[1], 16)] = int(fields[2], 16)
        else:
            raise RuntimeError(f"unparsed {reference} report line: {line!r}")
    return results, words


def describe(result):
    status, value, tval2, tinst = result
    if status == 0:
        return f"value {value:#x}"
    return f"cause {status} tval {value:#x} tval2 {tval2:#x} tinst {tinst:#x}"


def matches(request, outcome, result):
    """Return True if the reference's report for one load agrees with the model's outcome."""
    status, value, tval2, tinst = result
    if not outcome.fault:
        if request.acc == ACC_WRITE:
            return status == 0
        # A fetch reports only the first 16-bit parcel, so it shows PA bits 15:0 only
        if request.acc == ACC_EXEC:
            return status == ILLEGAL_INSTRUCTION and value == pattern_word(outcome.pa) & 0xFFFF
        width_mask = 0xFFFF_FFFF if request.hlvx else (1 << 64) - 1
        return status == 0 and value == pattern_word(outcome.pa) & width_mask
    if status != outcome.cause or value != request.va:
        return False
    if outcome.cause not in GUEST_CAUSES:
        return True
    implicit = tinst in (IMPLICIT_READ, IMPLICIT_WRITE)
    return ((tval2 << 2) & GPA_PORT_MASK == outcome.gpa and implicit == bool(outcome.implicit)
            and (tinst == IMPLICIT_WRITE) == bool(outcome.implicit_write))


def final_tables(scenario, context=None, implicit_mxr=False):
    """Replay the loads in order.

    Return {pa: value} after every A/D update, {pa: index of the first load that read it}, and
    the PTEs that only the G-stage check of a VS-stage A/D update touches: the VS leaves whose
    update it refused and the G-stage leaves it updated.
    """
    words = scenario.memory.snapshot()
    owners = {}
    refused = set()
    implicit_writes = set()
    for index, request in enumerate(scenario.accesses):
        read = lambda pa: words.get(pa, scenario.memory.read(pa))  # noqa: E731
        if implicit_mxr and request.mxr:
            walk = Translator(mxr_reader(read), scenario.deny).translate(request, context or scenario.context)
        else:
            walk = translate(request, context or scenario.context, read, scenario.deny)
        for pa, old, new in walk.updates:
            if words.get(pa, old) == old:
                words[pa] = new
        for use in walk.uses:
            owners.setdefault(use.address, index)
        if walk.outcome.implicit_write:
            refused.update(use.address for use in walk.uses if use.stage == "s1" and use.terminal)
        implicit_writes.update(pa for pa, _, _ in walk.implicit_updates)
    return words, owners, refused | implicit_writes


# Known differences between QEMU 10.0 and the privileged specification, which the model follows
DEVIATION_IMPLICIT_WRITE = "QEMU sets A/D in a VS-stage PTE without the G-stage write check of its page"
DEVIATION_NAPOT_UPDATE = "QEMU sets A/D in a NAPOT PTE whose PPN encoding is reserved, then faults"
DEVIATION_HLVX_CAUSE = "QEMU checks HLVX as an instruction fetch (exception codes and SUM)"
DEVIATION_HLV_ENVCFG = "QEMU applies menvcfg instead of henvcfg to the VS stage of HLV and HLVX"
DEVIATION_IMPLICIT_MXR = "QEMU applies mstatus.MXR to the G-stage check of an implicit VS-stage PTE read"


def mxr_reader(read):
    """Return a walk reader that shows every execute-only G-stage leaf as readable, as QEMU sees it under MXR."""
    def reader(pa, stage):
        pte = read(pa)
        if stage == STAGE_G and pte & (PTE_R | PTE_W | PTE_X) == PTE_X:
            pte |= PTE_R
        return pte, BEFORE_TIME, None
    return reader


@dataclass
class Mismatch:
    """One load or page-table word on which the reference and the model disagree."""

    text: str
    deviation: str = None


def load_deviation(scenario, request, outcome, result):
    """Return the known QEMU deviation that explains a differing load, or None."""
    status, value, _, _ = result
    if outcome.implicit_write:
        return DEVIATION_IMPLICIT_WRITE
    if request.hlvx and status in (12, 20) and value == request.va:
        return DEVIATION_HLVX_CAUSE
    if request.hlv:
        alternative = predict(request, hlv_context(scenario), scenario.memory, deny=scenario.deny)
        if matches(request, alternative, result):
            return DEVIATION_HLV_ENVCFG
    if request.mxr and outcome.implicit:
        alternative = Translator(mxr_reader(scenario.memory.read), scenario.deny).translate(request, scenario.context)
        if matches(request, alternative.outcome, result):
            return DEVIATION_IMPLICIT_MXR
    return None


def hlv_context(scenario):
    """Return the context QEMU uses for HLV: henvcfg replaced by menvcfg."""
    return replace(scenario.context, henvcfg=scenario.context.menvcfg)


def _bad_napot(pte):
    return bool(pte & PTE_N) and (pte_ppn(pte) & 0xF) != 0x8


def compare(scenario, folder=None, reference=None):
    """Build, run and compare one scenario; return the list of Mismatch records.

    The known deviations are QEMU's, so a difference seen on Spike is never attributed to one.
    """
    reference = reference or reference_of(scenario)
    folder = folder or Path(os.environ.get("BSW_SECONDREF_DIR", build_root() / "secondref"))
    results, words = run_program(build_program(scenario, folder, reference), reference)
    if len(results) != len(scenario.accesses):
        return [Mismatch(f"{reference} reported {len(results)} loads, the scenario has {len(scenario.accesses)}")]
    known = reference == "qemu"
    mismatches = []
    for label, request, outcome, result in zip(scenario.labels, scenario.accesses, scenario.expected, results):
        if not matches(request, outcome, result):
            deviation = load_deviation(scenario, request, outcome, result) if known else None
            mismatches.append(Mismatch(f"{label} va={request.va:#x}: model {outcome}, {reference} "
                                       f"{describe(result)}", deviation))

    # Compare the A/D bits that both set in the tables
    expected, owners, refused = final_tables(scenario)
    hlv = any(request.hlv for request in scenario.accesses)
    alternative = final_tables(scenario, hlv_context(scenario))[0] if hlv else {}
    mxr_tables = final_tables(scenario, implicit_mxr=True)[0] if any(request.mxr for request in scenario.accesses) else {}
    for pa in sorted(expected):
        if words.get(pa) == expected[pa]:
            continue
        seen = "missing" if pa not in words else f"{words[pa]:#x}"
        owner = owners.get(pa)
        label = scenario.labels[owner] if owner is not None else "unused"
        deviation = None
        if known and pa in words and words[pa] & ~(PTE_A | PTE_D) == expected[pa] & ~(PTE_A | PTE_D):
            if _bad_napot(expected[pa]):
                deviation = DEVIATION_NAPOT_UPDATE
            elif pa in refused:
                deviation = DEVIATION_IMPLICIT_WRITE
            elif alternative.get(pa) == words[pa]:
                deviation = DEVIATION_HLV_ENVCFG
            elif mxr_tables.get(pa) == words[pa]:
                deviation = DEVIATION_IMPLICIT_MXR
        mismatches.append(Mismatch(f"{label} pte {pa:#x}: model {expected[pa]:#x}, {reference} {seen}",
                                   deviation))
    return mismatches
