# Bandsaw-TLB

Bandsaw-TLB is the address-translation subsystem of an eight-hart RV64 cluster
with the hypervisor extension. Each hart has an instruction TLB and a data TLB.
Their misses cross a network to four L2 slices, each with a quarter of the
second-level TLB, three walk caches, four walk engines and an AXI5 manager. A
shootdown unit orders the fences of every hart and broadcasts them to every L1
and slice. The RTL is Verilog-2005, with SystemVerilog only in the bound
checkers.

```
            per hart h (x8)                                   per slice s (x4)
 ireq/irsp <-> bsw_l1 (ITLB, 32) --+                 +-> bsw_l2 -> bsw_mshr -> bsw_walk (4 engines) -> bsw_mem -> AXI5
 dreq/drsp <-> bsw_l1 (DTLB, 48) --+- miss -> bsw_net+     ^                      |      ^                 +-> PMA/PMP
 context  --> shadow in both L1s   +<- fill --       +-----+---- fill / wake -----+      +-- bsw_pwc (3 x 32)
 fence   <-> bsw_shoot ===== fence broadcast and acks =====> every bsw_l1 and every slice
 APB     <-> bsw_regs (broadcast enables, address spaces, per-slice counters)
 bsw_chk: permission checks and fault encoding, in each L1 and each walk engine
```

The ports, registers and translation rules are specified in
`doc/interface.rst`, the units as built in `doc/design.rst`, the tests in
`doc/test_plan.rst`, and the review findings with the test of each in
`doc/design_review.rst`. The C register header is `sw/bsw_regs.h`.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL by unit, shared include files, bound checkers in `rtl/sva/`, the formal-size top and formal checkers in `rtl/formal/`, and the file lists `rtl/bsw_full.f`, `rtl/bsw_formal.f` and `rtl/bsw_sva.f` |
| `dv/` | cocotb and pyuvm testbench, reference model, unit and top-level tests, gate-level checks, coverage report, mutant table and runner |
| `formal/` | SymbiYosys tasks of `make formal` |
| `doc/` | Interface specification, design description, test plan and design review |
| `model/` | Murphi models of the fence and fill race |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7, the OpenSTA script and the script that joins the full-size top from unit netlists |
| `sw/` | C register header |

## Features

Each feature below passes its tests in `make test`, at the top level on the
reduced build (two harts, two slices) unless a unit test or the full
configuration is named.

- The full configuration (`make test` runs it in the target tests): sixteen
  fully associative L1s (eight ITLBs of 32 entries, eight DTLBs of 48) with
  two-cycle hits and four misses outstanding each, a network that homes
  misses by a fold of VA bits 49:21 and returns fills out of order by miss
  ID, and four slices. Each slice has a 1,024-entry 8-way L2 for 4 KiB and
  NAPOT entries with two index functions, a 64-entry array for 2 MiB and
  larger pages, one lookup per cycle, 16 miss registers that coalesce misses
  to one page, four walk engines, three 32-entry walk caches (VS-stage or
  single-stage non-leaf, G-stage leaf for guest table pages, G-stage
  non-leaf), and an AXI5 manager with eight transactions outstanding and a
  PMA/PMP check port.
- Bare and M-mode translation, and Sv39 and Sv48 with every page size, 64 KiB
  NAPOT pages, PBMT and global pages.
- NAPOT installs in one L2 pipeline slot, like any other fill. The install
  clears the 4 KiB entries of its range by flops kept with each entry, so
  there are no scrubs. A 4 KiB fill of a page inside a NAPOT range is
  therefore never dropped and never waits for a scrub. It waits only for the
  row interlock while the NAPOT install is in the pipeline, and the later of
  the two stays. A 4 KiB fill of the range reaches P3 one cycle before the
  install at the closest, and four cycles after it when it follows, because
  P3 holds one operation and the row interlock holds the later fill
  (`test_range_fill_meets_install` in `dv/unit/slice/test_slice_range.py`,
  which reads each distance from the L2 checker). Every walk result is in
  the L2 within 24 cycles of its answer unless a fence covers it or a fence
  older than the last 8 since its stamp matches its hashed context (see
  known issues, `dv/unit/slice/test_slice_napot.py`).
  Under steady traffic to NAPOT pages a slice looks up 0.882 misses per cycle
  against 0.867 on 4 KiB pages, and no NAPOT page is walked again after
  warm-up (`make test`, `NapotLookupRate` in `dv/top/test_top_perf.py`, full
  configuration, seed 1).
- VS-stage-only translation with HLV and HLVX, G-stage-only Sv39x4 and
  Sv48x4, and nested Sv39 over Sv39x4 and Sv48 over Sv48x4.
- Hardware A/D update (Svadu) in every stage, by AtomicCompare on the AXI
  write channels. VS-stage leaves follow henvcfg.ADUE, single-stage and
  G-stage leaves menvcfg.ADUE. The implicit write of a VS-stage update is
  translated as a G-stage store, and a lost compare restarts the walk from
  its root. No AtomicCompare is outstanding when a fence is accepted, and held
  updates get a turn before the next fence, so neither side starves.
- Every fault cause: PTE rule violations, misaligned superpages, PBMT with
  PBMTE clear, A and D with ADUE off, guest-page faults with their GPA and the
  implicit and implicit-write flags, PMA/PMP denials, AXI SLVERR and DECERR on
  reads and AtomicCompares, non-canonical addresses, and Bare addresses above
  56 bits.
- Every fence form, local and broadcast (the BCAST_EN bit of the issuing
  hart), with traffic in flight: SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA with
  every address, ASID and VMID operand, SINVAL.VMA, HINVAL.VVMA and
  HINVAL.GVMA, SFENCE.W.INVAL and SFENCE.INVAL.IR. This includes ASID and
  VMID reuse and mode changes with misses outstanding. No fence sequence
  number is compared after it has wrapped: every place where a miss,
  fill or walk result can wait reports a stamp 64 fences old, and the
  shootdown unit then holds new fences until it has left. The fence latency
  targets do not hold while that hold is raised, because accepted fences wait
  in their queues.
- The review cases: per-hart address spaces (SPACE), a fence during a leaf
  read, the starvation guard under a fence storm, global entries over other
  ASIDs and across VMIDs, G-stage write protection, a split superpage fenced
  by its base, a stream of by-address HFENCE.GVMA, and an HFENCE.GVMA that
  write-protects a guest table page while A/D updates are in flight.
- Walk results that wait for the MSHR in the walk unit's output register
  keep the stamp they were loaded with, and the L2 and the L1 judge them by
  it. `dv/top/test_top_walk_result.py` finishes a covering fence in the
  cycle before a result is loaded, while it is held with the MSHR not
  ready, and in the cycle it is taken. Once a fence of its context finishes,
  a held result takes no more joins, so a miss stamped with that fence walks
  again (`test_no_join_after_fence` in `dv/unit/slice/test_slice.py`).
- Global translations shared by the harts of one SPACE, checked against a
  reference model that shares them.
- The walk unit and the MSHR judge each slice fence event from registers at
  their boundaries, in the cycle after it, and the MSHR presents its fills to
  the L2 from a register. A covering start still taints a walk from the edge
  after the start (`dv/top/test_top_taint.py`), and a covering fence that
  finishes while a fill waits in the register is judged by rule 2 at the L2
  (`test_fence_in_fill_register` in `dv/unit/slice/test_slice.py`).
- Contract checkers at every unit boundary that the invariants cross (L1 and
  network, network and slice, shootdown unit and each fence target,
  shootdown unit and network, slice and memory) run with both sides asserted
  in every top-level test, and are the assumptions and obligations of the
  unit proofs of `make formal`.
- Stamp age checkers on every valid entry of every place that reports aged
  stamps, and on every answer in the L2 response queue and its output
  register. `bsw_top` and `bsw_net` refuse an illegal number of harts,
  slices, MSHR entries or L1 ports at elaboration.
- The fence and fill cases found by the Murphi message model.
- Coalesced misses, hits under four misses, and random traffic with
  backpressure, faults, denials, context switches and A/D updates.
- The APB4 registers: ID, CONFIG, BCAST_EN and SPACE, and for each slice
  L2_HITS, L2_MISSES, WALK_READS, SHOOT_LAST, SHOOT_MAX, AC_ISSUED and
  AC_LOST. Reset in mid-traffic and with an AtomicCompare outstanding, and a
  request in the first cycle after reset. Every ready and valid output comes
  from a flop, so the readies rise at the first clock edge after reset.
- A covering fence that starts one cycle before, in or one cycle after a
  fill's P2 cycle leaves no old entry once it is done, for flash and probe
  fence forms (`test_fence_start_around_fill_p2` in
  `dv/unit/slice/test_slice_pipeline.py`). At the top level, a covering
  SFENCE.VMA by ASID or by address, over 4 KiB and 2 MiB pages, that starts
  at the home slice from two cycles before a walk result's L2 fill reaches
  P2 to two cycles after it, with the miss from another hart, leaves no old
  translation once it is done (`dv/top/test_top_fence_timing.py`, which
  counts the starts in the fill's P2 cycle and fails if there are none).
- A walk-cache lookup in the cycle before, in or after the start of a
  covering fence, at each pointer level and in the G-stage node cache, never
  lets a removed pointer serve the walk (`dv/unit/slice/test_slice_pwc.py`,
  on the whole `bsw_slice` with its walk unit and walk caches).
- HFENCE.GVMA in every form under random nested traffic, against VS-stage
  leaf and pointer changes and G-stage leaf, table-page and pointer changes,
  mixed with HFENCE.VVMA and SFENCE.VMA and with VMID and ASID reuse. Fifteen
  kinds of fault at both stages, including the G-stage walk of a VS-stage
  pointer, walk again and succeed after a fix with no fence
  (`dv/top/test_top_gvma.py`, Sv39 over Sv39x4).
- The aged report of the L2 response queue's head is checked at the slice
  boundary (`test_aged_response_head` in `dv/unit/slice/test_slice.py`), and
  V=0 misses and fences with differing nonzero VMID fields are judged as the
  specification states, in lookups, every V=0 fence form and rule 3 in full
  and by short forms (`test_v0_other_vmid`).
- The network takes every fill into a two-entry buffer per slice, so its
  fill inputs reach flops only. A fill reaches its L1 two cycles after the
  slice hands it over, and at most `2 * NUM_SLICES` cycles later.
- Unit testbenches of the L1 (`dv/unit/l1`), of the miss and fill network
  (`dv/unit/net`, at 16 L1s and 4 slices and at 4 L1s and 2 slices), of the
  slice pipeline with the L2 and MSHR and of the whole slice with its walk
  unit (`dv/unit/slice`), of the memory port (`dv/unit/mem`) and of the
  permission check. All but the last bind the contracts of their own
  boundaries with both sides asserted, and the slice testbench also binds
  the L2 fence removal twins, `a_twin_l2_rule2` among them.

The reference model in `dv/model` predicts every response. Its scoreboard
judges each fence by the forms and coverage of the interface specification,
over both stages of a combined translation, and accepts a walk under an
older root of the same ASID or VMID until a covering fence is done
(`dv/env/test_scoreboard.py`). As the second
reference, Spike (the PyPI package `spike`, which needs `dtc` from Debian's
`device-tree-compiler`) runs the model's single-stage images, and QEMU
(`qemu-system-riscv64` from Debian's `qemu-system-misc`) runs the two-stage
ones. Programs are built with `gcc-riscv64-unknown-elf`.

## Running the checks

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with yices
and bitwuzla, eqy, Python 3.11 with the packages below, and GNU make. `.ci/run`
installs what is missing on a Debian machine and runs the same command as CI:

```
pip install "cocotb~=2.1.0" pyuvm cocotb-coverage cocotbext-axi cocotbext-apb pytest pytest-xdist spike
make lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the formal build, and on the checkers |
| `make test` | pytest over `dv/` on `BSW_JOBS` workers: unit and top-level tests, the target measurements, and line and branch coverage collection |
| `make elab` | Yosys elaboration of each build, failing on a latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Merges the coverage of the last `make test` and checks 90% of lines and branches, with the exclusions of `dv/coverage/exclusions.txt` |
| `make formal` | The SymbiYosys proofs of `formal/` (see the test plan) |
| `make mutants` | Every row of the mutant table, `BSW_JOBS` rows at a time, with the results in `dv/mutants/results.tsv` |
| `make model` | The Murphi models, with rumur (outside CI) |
| `make sweep` | The random top-level tests on the reduced build, and the unit tests, over a range of seeds and initial states, with one result line per file, seed and state (outside CI, see the test plan) |
| `make synth`, `make sta`, `make pnr` | The OpenROAD flow on ASAP7 at 600 MHz and OpenSTA on the synthesized netlist (outside CI, needs `FLOW_HOME`) |
| `make synth-top`, `make sta-top` | The full-size top built from unit netlists, and its timing (outside CI, needs `FLOW_HOME`) |
| `make gate` | The gate-level checks of the synthesized reduced top in Icarus (outside CI, needs `FLOW_HOME`) |
| `make pnr-report` | Prints the layout figures of each unit from the flow's reports, and fails on a missing or unreadable report or a missed figure |

Builds go to `build/` unless you set `BUILD_DIR`. `BSW_JOBS` (2 by default,
the core count in CI) sets the pytest workers, the Verilator and C++ build
jobs and the mutant rows run at a time.

The mutant table `dv/mutants/table.tsv` holds 30 deliberate test bugs drawn
once by `scripts/mutants.py --seed N`, which picks lines with `shuf`, half of
them in control logic, and one fault per line from a fixed list of operators.
Later draws only add rows. `dv/mutants/runner.py` applies a row to a copy of
the committed tree and runs the row's test, or proves the mutated unit
equivalent with eqy. A build error or a time-out counts as a survivor.

Synthesis and layout run unit by unit or at reduced size from the one
configuration in `syn/`, because the full block is well past 40,000 cells.
Choose the unit and its parameters with `SYN_TOP` and `SYN_PARAMS`, for
example `make synth SYN_TOP=bsw_l1 SYN_PARAMS="ENTRIES 48"`.

## Measured results

The latency, fence and walk-cache figures are printed at the end of
`make test` ("measured targets"). They come from `dv/top/test_top_targets.py`
and `dv/top/test_top_perf.py` on the full configuration (8 harts, 4 slices,
4 walk engines) with seed 1. The fence figures are the largest of the
by-address fences and full flushes of their test, with all 16 ports issuing
random traffic, memory latency of 60 to 120 cycles and core response stalls
of up to 16 cycles.

| Result | Target | Measured | Make target |
|---|---|---|---|
| L1 hit latency | 2 cycles | 2 cycles | `make test` |
| L1 miss, L2 hit, idle cluster | 12 cycles | 12 cycles (11 before the network's fill buffer) | `make test` |
| Broadcast by-address fence, done after acceptance | 96 cycles | 23 cycles (mean 14.9) | `make test` |
| Full flush, done after acceptance | 128 cycles | 14 cycles (mean 9.4) | `make test` |
| Warm-cache Sv48 over Sv48x4 misses, memory reads | 2.5 | 2.06 (3,086 reads for 1,500 misses) | `make test` |
| Line and branch coverage | 90% | 98.6% of lines, 98.7% of branches, 23 of 23 SVA cover properties, 169 of 169 test-plan bins | `make coverage` |
| Mutants killed or proved equivalent | 30 | 28 of 30 (24 killed, 4 proved equivalent by eqy), 2 waived as equivalent | `make mutants` |
| Formal proofs | the three invariants | 37 tasks, every one k-induction or pdr except the bounded `l1 bound`, `l2_sa match` and `top ci` and the two cover tasks of the shootdown unit. Single match: the L1 array, the L2 CAM and the walk caches alone and together on the formal top with their port rules, and the L2 banks on one watched row per bank (`l2_sa row`). Exactly once and the fence invariant: unit proofs of the L1 (7 tasks), the network (4), the shootdown unit (3 proofs and 2 cover tasks), the slice exactly-once tasks (5, whole slice included) and the slice fence tasks (6), joined through the L1, slice, fence, count and memory contracts (see the test plan, Composition of the invariants, and the known issues for the open steps). Every proved property but the induction lemmas also runs as a concurrent SVA twin in every top-level simulation except the reset smoke test, and the slice fence twins watch every fence, entry and engine | `make formal` |
| Worst setup and hold slack at 600 MHz, after layout | 0 or more | `bsw_regs`, `bsw_mem` and `bsw_shoot`: setup +25.1 ps (slow corner), hold +5.8 ps (fast corner), every net routed, no DRC violation. `bsw_mshr`: setup +31.2 ps (slow corner), hold +6.4 ps (fast corner), every net routed, no DRC violation. `bsw_walk`: setup +14.9 ps (slow corner), hold +6.1 ps (fast corner), every net routed, no DRC violation. The whole `bsw_l2` misses setup by 58.1 ps after global route, and the other units have no finished run (see Layout and known issues) | `make pnr`, `make pnr-report` |

Setup and hold slack after synthesis alone (ideal clock, no wire delay) were
measured with OpenSTA on the synthesized netlists, setup at the slow corner
and hold at the fast corner (`STA_CORNER=FF`), with the separate minimum and
maximum port delays of `syn/constraint.sdc` and the L2 bank words in
`fakeram7_64x256` macros. These are post-synthesis figures until layout runs.
Every unit and the full-size top meet setup at 1,667 ps, and `make sta` finds
no path from `rst_n` to an output through logic. Hold is negative by up to
49 ps before placement, within the 50 ps clock uncertainty that the
constraints also charge to hold (the worst is a flop straight into a macro
input with its 50 ps hold time), and is left to the hold repair of layout.

### Full-size top

`make synth-top` builds `bsw_top` at its default parameters (8 harts, 16
L1s, 4 slices, 4 walk engines each) from unit netlists. The script
`syn/hier.tcl` reads the top with every unit as a black box and lists one
unit run for each distinct parameter set of an instance. Each unit run is an
ordinary `make synth` in its own folder under `build/hier/`, and the script
then writes `build/hier/bsw_top.v`, which holds the top with the units as
instances and one module for each unit netlist. The four slices share one
netlist, because the slice logic does not read `SLICE_INDEX`. The L1 index
and hart number are parameters of `bsw_l1` (they set the miss IDs and the
hart compare of the fence filter), so an exact netlist has sixteen L1
modules. With `HIER_SHARED="L1_INDEX HART_INDEX"` the L1s of hart 0 stand
for all eight harts, which leaves the timing unchanged but not the function
of the other harts. The figures below come from that build.

`make sta-top` times each unit netlist alone against the port budgets, then
the joined netlist flat (about 8 GB for two million cells), and reports the
worst path through each boundary between units. Run it once as it is for
setup and once with `STA_CORNER=FF` for hold.

| Netlist (`SYN_PARAMS`) | Instances | Cells each | Worst setup slack alone (ps) | Levels | Worst hold slack alone, fast corner (ps) |
|---|---|---|---|---|---|
| `bsw_l1` (`ENTRIES 32`) | 8 | 46,839 | +292 | 19 | -13 |
| `bsw_l1` (`ENTRIES 48`) | 8 | 59,863 | +270 | 20 | -14 |
| `bsw_slice` (defaults) | 4 | 331,048 | +155 | 20 | -49 |
| `bsw_net` | 1 | 55,323 | +322 | 17 | -13 |
| `bsw_shoot` | 1 | 19,838 | +721 | 7 | -13 |
| `bsw_regs` | 1 | 5,342 | +602 | 10 | -12 |
| `bsw_top`, flat | 1 | 2,258,311 | +319 | 27 | -49 |

The worst path of the whole top runs between units, from the read pointer of
the fence queue in a slice's L2, through the slice's `miss_ready` and the
network's arbitration, into the network's request buffer. It is the path
that limits the slice alone (+155 ps against the port budget, 20 levels), and
it keeps +319 ps when the network's side is real logic rather than the
budget. Every other path of the slice alone has +445 ps or more. The worst
hold path is the flop into the write data of an L2 macro, as in the slice
alone. The worst path through each boundary follows.

| Boundary | Worst setup slack (ps) | Levels | Worst hold slack, fast corner (ps) |
|---|---|---|---|
| Fence broadcast register, shootdown unit to all 20 targets | +673 | 7 | +88 |
| Starvation flags, shootdown unit and L1s | +983 | 11 | +46 |
| Fence acknowledgments, L1s and slices to shootdown unit | +1,488 | 1 | -19 |
| A/D hold, shootdown unit and slices | +1,078 | 9 | +4 |
| Fence sequence, shootdown unit and network | +809 | 14 | +38 |
| Stamp age flags, L1s and slices to shootdown unit | +1,259 | 5 | +17 |
| Misses, L1s to network | +703 | 20 | -0.1 |
| Misses, network to slices | +319 | 27 | +2 |
| Fills, slices to network | +777 | 15 | +2 |
| Fills, network to L1s | +667 | 20 | +3 |
| Counters, slices and shootdown unit to registers | +1,041 | 9 | -6 |
| Broadcast enables and spaces, registers to shootdown unit and L1s | +1,400 | 3 | +4 |

These figures come from the RTL of commit f4de4eb, with the scrub-free NAPOT
install, the fence short forms of the L2 fill check and the walk engine
split. Against the RTL of commit 4311892 the slice grew from 273,888 to
331,048 cells and its worst path, the same one, lost 14 ps. The other unit
netlists kept their cell counts. Both runs of the flat netlist found no path
from `rst_n` to an output. The fast-corner run had been stopped in that step
by the machine's memory limit on the RTL of commit 4311892.

The slice was synthesized and timed alone again on the RTL of commit cc29fc4,
the current RTL, which adds the arrival-order parking of L2 misses,
the short-form lookup check in P2 and the park wake count on
`mshr_free_count` (`make synth SYN_TOP=bsw_slice`, then `make sta
SYN_TOP=bsw_slice` with and without `STA_CORNER=FF`). It has 333,644 cells,
+143.7 ps of setup slack in 17 levels on the same path from the fence queue's
read pointer to `miss_ready`, and -48.9 ps of hold slack on the flop into the
macro's write data, as before. The joined full-size netlist was not built
again for it.

### Reduced top and gate-level checks

The reduced top of the top-level tests (2 harts, 2 slices, 2 walk engines,
with the sizes of `SMALL_SIZE` in `dv/env/bsw_config.py`) is synthesized
whole by `make gate`, which then runs two checks on the netlist in Icarus
with the ASAP7 RVT cell models of the flow and the project's own model of the
macro (`dv/gate/fakeram7_64x256.v`). Icarus is installed from Debian if it is
missing.

- Reset from X (`dv/gate/bsw_gate_reset_tb.v`): every flop starts at X,
  reset is asserted before the first clock edge and released after four
  edges, with every input at zero. Every valid, ready and done, the AXI valids
  and readies and the APB ready must be known in reset and for 16 cycles after
  it.
- One top-level case (`WalksHitAndFence` in `dv/gate/gate_top_cases.py`) in
  the cocotb testbench of the top-level tests, with the reference model and
  scoreboard: a single-stage Sv39 walk, an L1 hit, an Sv39 over Sv39x4 walk,
  and a remap fenced by address and translated again. Memory answers after
  four cycles, because the netlist simulates at a few cycles a second. The
  testbench resolves X to zero when it reads a whole vector, because idle
  ports can hold X, and the case fails on any unknown control output and on
  unknown data under a valid.

Either check fails on a crash, a missing file, a port width that does not
match the reduced size, or an unknown output.

| Result | Measured | Make target |
|---|---|---|
| Reduced top, cells | 375,406 | `make gate` (synthesis step) |
| Reduced top, worst setup slack, slow corner | +340.7 ps, 15 levels (an L1's fence count to `treq_ready`) | `make sta BUILD_DIR=build/reduced` |
| Reduced top, worst hold slack, fast corner | -48.9 ps (flop into the L2 macro's write data) | `make sta BUILD_DIR=build/reduced STA_CORNER=FF` |
| Reset from X | every control output known in reset and 16 cycles after | `make gate` |
| `WalksHitAndFence` on the netlist | passes, 4 responses checked by the scoreboard, fence done 10 cycles after acceptance | `make gate` |

These figures come from the RTL of commit cc29fc4, before the walk output
register, the MSHR's held-result mark, the fence and lookup boundary registers
and the MSHR fill register. `make gate` has not been run again since.
On the RTL of commit f4de4eb, before the L2 park and short-form lookup
changes, the reduced top had 369,944 cells, +393.6 ps of setup slack and
-48.9 ps of hold slack, and passed both checks. Neither run found a path
from `rst_n` to an output. The testbench's observation wires (`obs_aged_hold`, `obs_net_aged`)
read nets inside the top by their hierarchical names, which the flattened
netlist does not keep, so `make gate` ties them to zero in its copy of the
testbench. The gate-level case reads neither of them.

The earlier per-unit figures of `bsw_walk` (27,769 cells, +78 ps, 11 levels)
and `bsw_mem` (8,381 cells, +359 ps, 7 levels) were measured unit by unit on
earlier RTL, recorded in commit 3dac017, and are not repeated here.

### Layout

Each unit is laid out alone by the stock OpenROAD flow on ASAP7, from the one
`syn/config.mk` and `syn/constraint.sdc`, with separate minimum and maximum
delays on every port. For example:

```
make pnr SYN_TOP=bsw_l1 SYN_PARAMS="ENTRIES 16"
make pnr-report PNR_UNITS="bsw_regs bsw_l1"
```

`make pnr-report` reads each unit's flow reports under `build/syn/<unit>` (or
the folders given in `PNR_DIRS`) and prints one row per unit: cells without
fill and tap cells, area, routed signal nets, router DRC violations after
detailed route, and the worst setup and hold slack at each corner on the
parasitics extracted after detailed route. It fails on a missing report, a
line it cannot parse, or a unit that misses any of these figures. The
configuration adds a short script to the flow's final report
(`syn/corner_report.tcl`), because the flow's own report gives the worst slack
over both corners together.

A unit of more than 40,000 cells is laid out at a reduced size, chosen by
parameters only. The full-size cell counts come from `make synth`, and the
laid-out counts from the runs below.

| Unit | Full size (cells, `make synth`) | Laid out at (`SYN_PARAMS`) | Cells | Why this size |
|---|---|---|---|---|
| `bsw_l1` | 59,179 (`ENTRIES 48`), 46,839 (`ENTRIES 32`) | `ENTRIES 16` | 34,785 | Every structure of the 32 and 48-entry TLBs is kept (both lookup stages, the miss slots, the fence logic and the context shadow), and only the entry array is smaller |
| `bsw_net` | 55,323 | `NUM_L1 8` | 30,683 | The L1 ports of four harts, with all four slices, the routing by the home slice that each miss carries, and the out-of-order return by miss ID |
| `bsw_pwc` | 68,314 | `PWC_ENTRIES 16` | 34,691 | All three walk caches with half their entries each |
| `bsw_l2` | 204,089 | `L2_WAYS 2 L2_CAM 4` | 66,618 | The smallest legal `bsw_l2` with its four `fakeram7_64x256` macros. `L2_ROWS` must stay 64 for the macros, so this is the one unit laid out above 40,000 cells |
| `bsw_mshr`, `bsw_walk`, `bsw_mem`, `bsw_shoot`, `bsw_regs` | 32,915, 28,789, 8,381, 19,838, 5,342 | full size | as synthesized | Under 40,000 cells |

Inputs that go straight to a flop need about 150 ps of padding at the slow
corner once the clock tree is in, because the external delay is taken from the
ideal clock edge while the capturing flop sees the clock tree's insertion
delay. The platform's dont-use list blocks every `xp` cell, the hold buffers
`HB1xp67` to `HB4xp67` among them, and with `BUFx2` alone hold repair stops at
the resizer's buffer limit. The configuration therefore allows the hold
buffers in the layout steps (synthesis keeps the platform's list) and repairs
hold to 10 ps above zero. Hold buffers add about 10% to the area of a unit.

The `bsw_regs` and `bsw_mem` figures come from the RTL of commit 0749cf0,
whose two units have not changed since, and the configuration of commit
87dee25, which is the current one, and `bsw_shoot` from its second run on
the RTL of commit f4de4eb. The third run of `bsw_mshr` and `bsw_l1` started
from the RTL of commit 85bb98c, and that of `bsw_walk` from commit 2282277,
which adds the walk unit's output register. A detailed route of one of these
units holds about 12 GB, so two of them side by side ran out of the
machine's 23 GB and the detailed route of `bsw_l1` was killed. After that the
detailed routes ran one at a time. `bsw_mshr` finished in 1 h 53 min, with
every net routed and no DRC violation, and missed setup at the slow corner.
`bsw_walk` then finished alone, also with every net routed and no DRC
violation, and missed setup at the slow corner.

The fourth run started from the RTL of commit 88bfbbc, which has the boundary
registers of the MSHR and the walk unit, on a machine kept for layout with
only unit tests beside it. Two flows ran at a time with four threads each,
and the detailed routes one at a time, because one holds about 12 GB.
`bsw_mshr` finished in 2 h 38 min (13.2 GB peak) and met every figure. The
other units' results were kept, and the flow later went on from them on the
same RTL. `bsw_walk` then finished its detailed route in 1 h 41 min (12.3 GB
peak) and met every figure. `bsw_l1` and `bsw_pwc` stopped after global
route. The whole `bsw_l2` at `L2_WAYS 2 L2_CAM 4` ran from synthesis to
global route beside that detailed route (2.4 GB peak) and misses setup
there. `bsw_net` ran again from synthesis on the RTL with the network's fill
buffer, which keeps its fill inputs off the arbiters (see below). The rows
of unfinished units give the last stage reached and the worst setup slack at
the slow corner from that stage's report (`5_global_route.rpt`).

| Unit (`SYN_PARAMS`) | Cells | Area (µm²) | Routed nets | DRC | Setup, slow (ps) | Hold, slow (ps) | Setup, fast (ps) | Hold, fast (ps) | Result |
|---|---|---|---|---|---|---|---|---|---|
| `bsw_regs` | 6,919 | 911 | 6,956 of 6,956 | 0 | +278.9 | +74.7 | +749.7 | +5.8 | met |
| `bsw_mem` | 10,900 | 1,427 | 11,329 of 11,329 | 0 | +51.8 | +74.8 | +360.6 | +7.2 | met |
| `bsw_shoot` | 25,285 | 3,366 | 25,598 of 25,598 | 0 | +25.1 | +73.7 | +642.3 | +6.6 | met |
| `bsw_mshr` | 35,224 | 4,794 | 35,085 of 35,085 | 0 | +31.2 | +64.5 | +374.9 | +6.4 | met |
| `bsw_walk` | 41,027 | 5,392 | 40,977 of 40,977 | 0 | +14.9 | +75.5 | +538.0 | +6.1 | met |
| `bsw_l1` (`ENTRIES 16`) | 34,785 | | | | +1.4 after global route | | | | stopped after global route |
| `bsw_net` (`NUM_L1 8`) | 30,683 | | | | -11.4 after global route | | | | stopped after global route, RTL with the fill buffer (-51.2 before it) |
| `bsw_pwc` (`PWC_ENTRIES 16`) | 34,691 | | | | +1.4 after global route | | | | stopped after global route |
| `bsw_l2` (`L2_WAYS 2 L2_CAM 4`) | 66,618 | | | | -58.1 after global route | | | | stopped after global route |

In the third run, the failing path of `bsw_mshr` after detailed route ran from the lookup
message input (`mshr_look_msg`) through the page compare of the miss
registers to the `p3_match` register. It had eight levels of logic and four
hold buffers of about 540 ps in all, two at the input and two inside the
compare. Hold repair pads every input that reaches a flop by about 150 ps,
because the external delay is taken from the ideal clock edge while the
flops see the clock tree's insertion delay, and here the padding landed on
the shared part of the compare. In the slice the input comes from a flop of
the L2 pipeline on the same clock tree. The fix that the flow rules allow is
a pipeline stage or a boundary register in the RTL and one more run. In
`bsw_walk` the output register removed the path from `sf_msg` to
`walk_rsp_msg`, and its worst path after detailed route (-6.8 ps) ran from
the input `sf_msg` through an engine's cover compare into its taint flop,
with hold buffers on it as well. Both units have since had their RTL fix
(the MSHR lookup, fence events and fill output registered at the MSHR's
boundary, the fence events registered at the walk unit's, see the design
document, Timing at the unit boundaries). On that RTL `bsw_mshr` met in the
fourth run, and `bsw_walk` met in its detailed route after it. The worst
path of `bsw_net` after global route in the fourth run ran from the fill
message input `sl_fill_msg` through the decode of the fill's L1 index and
the fill arbiters into a fill message register (-51.2 ps), with about 680 ps
of hold buffers on it, three at the input and three near the register. The
network now takes every fill into a two-entry buffer per slice, so the fill
inputs reach flops only and the arbiters start from those flops, at the cost
of one cycle on every fill. On that RTL `bsw_net` reached -11.4 ps after
global route (-13.0 ps in all, against -1,520 ps before), and its worst path
now runs from the miss input `l1_miss_msg` through the home fold of the VA
bits and the slice round robin into a slice buffer register, again with hold
buffers at the input. In `bsw_shoot`
the path from `fence_valid` into a hart's fence queue had -15.0 ps after
global route and was repaired in detailed route. In the whole `bsw_l2` the
worst path after global route (-58.1 ps) runs from the input
`mshr_free_count` through the park wake count to the output `miss_ready`, a
path from input to output through logic. After clock tree synthesis the
worst was -101.0 ps from the fill queue's read pointer to `miss_ready`,
whose flop sees about 470 ps of clock insertion delay in this unit of four
macros and 66,618 cells. The fix is a register at the L2's boundary for
`miss_ready` or for `mshr_free_count`, and it has not been made (see known
issues).

The `bsw_regs`, `bsw_mem` and `bsw_shoot` figures were printed by `make
pnr-report`. The RTL of `bsw_shoot` has not changed since commit f4de4eb, and
its layout has 5,447 cells more than its synthesis, nearly all of them hold
and repair buffers. It took 4 hours 5 minutes with 2 threads (7.0 GB peak).
The 6,919 cells of `bsw_regs` contain 1,079 hold and repair buffers, and the
10,900 of `bsw_mem` contain 2,779. The flow took 2 hours 7 minutes for
`bsw_regs` with 2 threads (3.8 GB peak) and 1 hour 6 minutes for `bsw_mem`
with 4 threads (4.3 GB peak).

## Known issues

| Issue | Reason |
|---|---|
| Release 1.0 is not made | A release must pass `make pnr` on every unit. `bsw_regs`, `bsw_mem`, `bsw_shoot`, `bsw_mshr` and `bsw_walk` pass. `bsw_l1` (`ENTRIES 16`, +1.4 ps) and `bsw_pwc` (`PWC_ENTRIES 16`, +1.4 ps) reached global route without a detailed route. The whole `bsw_l2` misses setup after global route on a path from input to output that needs a register at its boundary, and `bsw_net` with its fill buffer missed by 11.4 ps after global route on its miss path, which the home slice carried from the L1 now shortens, with no layout run since. The joined full-size netlist and the gate-level checks (`make gate`) were not built again on the current RTL. The unit proofs of the invariants have open steps (see the formal rows). No known issue is a data corruption or a hang. |
| `make pnr` has not been run on the full top | The full block is two million cells after synthesis. It was synthesized and timed after synthesis only (`make synth-top`, `make sta-top`), with the L1 netlist of hart 0 for every hart. The exact build, with sixteen L1 netlists (`make synth-top` without `HIER_SHARED`), has not been run, because each L1 run takes about ten minutes. Hold is repaired only in layout. |
| Layout has finished for `bsw_regs`, `bsw_mem`, `bsw_shoot`, `bsw_mshr` and `bsw_walk` only | The detailed route of a unit of about 35,000 to 41,000 cells holds about 12 to 13 GB and takes one and a half to two hours, so only one can run at a time on a 23 GB machine, and the whole `bsw_l2` (up to 18 GB) must run alone. `bsw_l1` (`ENTRIES 16`) and `bsw_pwc` (`PWC_ENTRIES 16`) reached +1.4 ps after global route in the fourth run, on their current RTL, and were not routed in detail. |
| Failing paths in layout | The whole `bsw_l2` (`L2_WAYS 2 L2_CAM 4`) misses setup by 58.1 ps after global route, from the input `mshr_free_count` through the park wake count to the output `miss_ready`, and by 101.0 ps after clock tree synthesis from the fill queue's read pointer to `miss_ready`, launched about 470 ps late by the unit's clock tree. `miss_ready` of the L2 is combinational from its pipeline state and from `mshr_free_count`. The fix is a register at the boundary (`miss_ready` from a flop, with the network's slice buffer taking the miss that a registered ready lets through, or `mshr_free_count` registered in the L2), which changes the slice intake and its bounds and has not been made. `bsw_net` (`NUM_L1 8`) missed by 51.2 ps after global route on the RTL before the fill buffer, on the fill path that the buffer now starts from flops. With the fill buffer it missed by 11.4 ps after global route on the miss path, from `l1_miss_msg` through the home fold of VA bits 49 to 21 and the slice round robin into a slice buffer register. The L1 now folds the home slice at acceptance and sends it with the miss, and the network routes by it. After synthesis alone the worst miss path gained 90 ps (+404.3 ps in 16 levels before, +494.4 ps in 12 levels after, `make synth SYN_TOP=bsw_net SYN_PARAMS="NUM_L1 8"` and `make sta SYN_TOP=bsw_net`), but the layout has not been run again on this RTL. |
| The joined full-size netlist predates the last L2, walk, MSHR and network changes | `make synth-top` and `make sta-top` ran on the RTL of commit f4de4eb. The arrival-order parking of L2 misses, the short-form lookup check in P2, the park wake count on `mshr_free_count`, the walk unit's output register, the MSHR's held-result mark and the network's fill buffer came after it. The slice alone (`make synth`, `make sta`) and the reduced top (`make gate`, `make sta`) were last synthesized and timed on the RTL of commit cc29fc4, before the walk unit's output register, and met setup. Neither they nor the joined top and its table of boundary paths were built again on the current RTL. |
| Paths to watch after placement | Every path from an input to an output of a unit is listed with its slack after synthesis in the design document (Timing at the unit boundaries). In `bsw_mshr` (32,915 cells at full size), `walk_rsp_msg` to `free_ptr` has +428.3 ps in 15 levels after synthesis and the worst register-to-register path +451.2 ps in 24 levels, and input paths there took about 150 ps of hold padding in the third route, before the fourth met with +31.2 ps. `bsw_walk` met with +14.9 ps after detailed route. The slice's `miss_ready` had +143.7 ps in 17 levels in the slice alone after synthesis, and misses in the whole `bsw_l2` after global route (see failing paths). |
| NAPOT installs clear more than they must, and some fences abandon more walks than they cover | A NAPOT install clears 4 KiB entries of its 16 rows that have its V, for V=1 its 4-bit VMID hash, its 6-bit hash of tag, SPACE, mode and VMID, and its 4-bit ASID hash (or either entry global), without overlapping it (about one such entry in 64). `test_range_hash_collision` in `dv/unit/slice/test_slice_range.py` makes such clears happen with a different tag, SPACE, mode or VMID, and inside the range with another ASID of the same hash. Each cleared entry is walked again and refilled with the current translation. A walk result that waits for the MSHR while more than 8 fences start in its slice is not installed if a fence older than the last 8 has its V and the same VMID or ASID hash, because those fences are kept without addresses and with hashed contexts. `test_old_result_hashed_context` shows the waiting miss answered with the walk's translation and the next miss to the range walking again, and the result installed when the matching fences are among the last 8. A by-address HFENCE.GVMA abandons every walk of its VMID that started from the walk cache, and a walk that faulted at level 0 is covered over 64 KiB. Each costs only a later walk or a retry. |
| A held walk result stops taking joins after any fence of its context | The MSHR marks the entry of a result waiting in the walk unit's output register one cycle after any fence of its V, VMID and ASID finishes, whatever the fence's address, so a later miss to that page walks again even when the fence named another page. A walk still running in an engine when a covering by-address fence finishes is abandoned but not marked, so a miss stamped with that fence can join it and be retried, which the interface allows. Each costs only a walk or a retry. |
| A walk restarted by a lost compare reads every level from memory | It skips the walk caches for that attempt. |
| One AtomicCompare at a time per slice | The next one is decided after both W beats of the last are taken, and new reads wait while a finished AtomicCompare waits for the shared response bus. This costs latency only when updates meet. |
| Fence acceptance waits for outstanding AtomicCompares | Up to twice the memory latency, and a stalled AW channel stalls it. The fence targets count from acceptance, as the specification says. |
| Fence done can exceed the latency targets while the aged hold is raised | A stamp 64 fences old anywhere, including a request outstanding across 64 fences, holds new fences until it has left its place, which can take as long as that request's answer bound. A busy L1 slot reports its count from acceptance until the answer, so while a slice is saturated with walks the hold stays raised for most of a fence stream. In `dv/top/test_top_age.py` (`make test`, reduced build, seed 1, 160 local fences of an unused ASID) the hold was raised for 4,608, 4,303 and 6,976 cycles in the three cases, and the fences that met it reached done up to 2,412, 2,253 and 4,056 cycles after acceptance. Without the cycles of the hold, every fence was done within 33 cycles of its presentation, against 258 from the interface specification (Fence wait and recovery). |
| Fences of other contexts can still retry a request in two cases | A slice judges fences older than its last eight by 4-bit hashes of the ASID and VMID, and an L1 drops a fill that arrives more than eight fences after its count. Under a fence stream either can retry a request for fences that do not cover it and close the starvation guard. No test produces either case. `dv/top/test_top_age.py` checks every fence against 2 * D + 2 cycles from presentation without the hold, and the replayed miss against 2 * Ttry + 16 * S (23,388 cycles on the reduced build) from the release of its slice. The request figure is loose: the replayed miss was answered 1,565 cycles after the release. A third case holds misses 64 fences in the network itself. |
| A walk-cache hit on a removed entry in a fence's start cycle is caught by the slice cases only | With `hit_live` planted without `pwc_valid` in `bsw_pwc_node.v` on a copy of the RTL, `a_twin_pwc_vs_no_hit` and `a_twin_pwc_gnode_no_hit` fire in `dv/unit/slice/test_slice_pwc.py`. The top-level fence tests make no such lookup, and at the ports the stale hit shows only as one PMA/PMP check of a walk that is abandoned three cycles after the start, before any AXI read. The twin watches `hit_live`, not the entry the array picks, so a fault after `hit_live` is left to the cases' own checks. |
| The broad guest fence cases cover Sv39 over Sv39x4 only | `dv/top/test_top_gvma.py` checks every HFENCE.GVMA form and faults that must not be kept under random traffic, on Sv39 over Sv39x4 on the reduced build, with no global pages. A request that joins a walk started before a fault's fix is left to the scoreboard, which accepts the old fault. The reference model reads HFENCE.GVMA with an address as covering only the G-stage leaves of its page, so it accepts a stale VS-stage PTE after that form, as the interface specification states. It accepts an older root if the hart held it at some cycle after the last covering fence, without tying that cycle to the PTE versions the walk read. `make sweep` on the exact model (seeds 2 to 11 of `traffic`, `fences`, `spaces`, `modes`, `ad` and `corners`, and seeds 2 to 7 of `hyper`, `reuse` and `age`, each from its own initial state and from `BSW_VERILATOR_SEED=1`, 156 runs on the reduced build) passed every run once the check of landed AtomicCompares also accepted updates from PTE versions between a request's acceptance and the update. No design fault was found. |
| Answers can take a few thousand cycles under nested-walk traffic on the reduced build | The slowest answer was 4,245 cycles (`GuestRewriteAdue` in `dv/top/test_top_hyper.py`, seed 7, 4,006 at seed 1), far inside the answer bound. The miss tracer (`BSW_MISS_TRACE=1`, see the test plan) breaks it down into waits for an L1 miss slot (384 cycles), the network while the park buffer was full (870), the park buffer (1,043), the MSHR for one of the two walk engines (1,462), six memory reads (396) and the walk itself, after a first walk was abandoned by a by-address HFENCE.GVMA of its VMID, which the interface allows. Every wait is queueing for the two walk engines of a reduced slice or memory latency. |
| The fence and exactly-once invariants are proved unit by unit with open steps | The test plan (Composition of the invariants) pairs every contract assumption with the proof that asserts it. Open: the slice side `p_fill_count` of the slice contract (the fill's count window), which the network and L1 proofs assume; `slice_once contracts` fails by induction there, outside `make formal`, because the slice checker has no lemmas that bound the numbers held in the L2 pipeline, queues, MSHR and walk engine, and `slice_fence slice` checks it bounded to 17 cycles only. In the slice, the by-address forms for walks and bank entries, the ASID and single-VMID forms for bank entries, the numbers in the fill queue, response queue and park buffer, and the MSHR's held-result mark are not proved. That answers come at all, and within the bound, is not proved for the whole cluster; only the fixed waits of the L1 (`l1 answer`), the network (`net bound`) and the shootdown unit are. The bounded cluster checks on `bsw_top_formal` still reach 14 cycles in `make formal`, short of a fence with a nested walk. |
| Single match in the L2 banks is proved at the formal size only | `l2_sa row` proves it by k-induction at 16 rows of 2 ways with one watched row per bank and a RAM stand-in that keeps that row, with the bank port rules from `top_match match`. At the full size (64 rows, 8 ways) its induction step did not finish in 13 minutes. |
| The answer part of one attempt's bound may be short when fills collide at the L1s | The interface specification (Answer bound) counts the other waiters of a walk as leaving the MSHR one per cycle. Each of them is a fill through the slice's response output register and the network's fill buffer head, and the slice alternates MSHR and pipeline answers on its response output, so with collisions at the L1s each handover can take `NUM_SLICES` cycles and more than `Q - 1 + 8 * NUM_SLICES` cycles can pass. This was found by reading the RTL and is not shown by a run. The row must be recounted, and the attempt constant that the checkers share raised with it. The slowest answer in the tests (4,245 cycles) is far inside the checkers' answer bound. |
| The L1's fill-to-response bound is proved only relative to other fills | `l1 answer` proves that a fill arriving with the fence queue empty is answered by cycle *f* + 3 + *c* while no fence arrives and `trsp_ready` is high, where *c* counts the fills of lower-numbered slots that take the compare port first. No proof bounds *c*, and the cycle count of one attempt in the interface specification (Answer bound) takes *c* as 0 and adds 3 cycles for it to the constant of one attempt, as an L1 has four miss slots. |
| No top-level test produces a fill whose count trails its miss's stamp | Such a fill comes from a miss that joins a walk result held in the walk unit's output register after fences of another context. The slice unit test `test_join_waiting_result` makes one, and the slice unit testbench binds the network and slice contract, so `p_fill_count` checks that window in simulation, at `NUM_SLICES` 1 (two fences looser than the reduced build in the two limits that depend on the slice count). The slice side of the window is still not proved. |
| Two unit proofs state their neighbours' rules in their own words | The slice proofs state the network rules, and the walk proof the sequencer rules, in their checkers' own words rather than through the contract text. The simulation twins of `shoot msg` check the queue head only, where the proof's lemma covers every queue entry. |
| `test_join_waiting_result` accepts a second walk in one round | With the MSHR's fill register, the resent miss of the nine-fence round reaches P1 one cycle before the install and walks again, which the interface allows. The round now accepts one or two walks and then requires every mapped page to hit in the L2. |
| Mutant row 26 is waived | It is equivalent at the top level by reading of the RTL, with the reason in the table, but eqy cannot prove it at the walk engine, whose result message carries the bit. |
| One register set drives the fence broadcast to all 20 targets | Its loads are the targets' fence queues only, and it has 673 ps of setup slack after synthesis, without wires. It must be checked after placement. |
| QEMU is kept as the second reference for the two-stage images | Spike runs the single-stage images. QEMU 10.0 differs from the specification in four known places, which run as expected failures, and a fetch shows only PA bits 15:0. |
| The reset smoke test runs on the reduced build in CI | The full-size model with every signal public takes over 30 minutes to compile. `BSW_SMOKE_SIZE=full` runs it at full size. |
| CI misses the half-hour aim | The last `.ci/run` (`BSW_JOBS=8` on 8 cores, with nothing else running, on commit 41d27b1) passed in 2,815 s: lint 105 s, test 1,232 s (218 passed, 4 expected failures), elab 160 s, coverage 4 s, formal 322 s (37 tasks), mutants 989 s. On two cores (`taskset -c 0,1` with `BSW_JOBS=2`) `.ci/run` took 4,338 s (72 minutes) on an older tree, before the stamp age tests, the NAPOT slice cases, the formal tasks on the formal top, the unit proofs and the simulation twins. The current tree has not been run on two cores, and its time there was not measured. |
