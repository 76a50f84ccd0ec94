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
| `rtl/` | RTL by unit, shared include files, bound checkers in `rtl/sva/`, formal checkers in `rtl/formal/`, and the file lists `rtl/bsw_full.f` and `rtl/bsw_formal.f` |
| `dv/` | cocotb and pyuvm testbench, reference model, unit and top-level tests, coverage report, mutant table and runner |
| `formal/` | SymbiYosys tasks of `make formal` |
| `doc/` | Interface specification, design description and design review |
| `model/` | Murphi models of the fence and fill race |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | C register header |

## Features

Each feature below passes its tests in `make test`, at the top level on the
reduced build (two harts, two slices) unless a unit test is named.

- Bare and M-mode translation, and Sv39 and Sv48 with every page size, 64 KiB
  NAPOT pages, PBMT and global pages.
- NAPOT installs in one L2 pipeline slot, like any other fill. The install
  clears the 4 KiB entries of its range by flops kept with each entry, so
  there are no scrubs. A 4 KiB fill of a page inside a NAPOT range is
  therefore never dropped and never waits for a scrub. It waits only for the
  row interlock while the NAPOT install is in the pipeline, and the later of
  the two stays. Every walk result is in the L2 within 24 cycles of its
  answer unless a fence covers it (`dv/unit/slice/test_slice_napot.py`).
  Under steady traffic to NAPOT pages a slice looks up 0.904 misses per cycle
  against 0.889 on 4 KiB pages, and no NAPOT page is walked again after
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
  reads and AtomicCompares, and non-canonical addresses.
- Every fence form, local and broadcast, with traffic in flight, including
  ASID and VMID reuse and mode changes with misses outstanding. No fence
  sequence number is compared after it has wrapped: every place where a miss,
  fill or walk result can wait reports a stamp 64 fences old, and the
  shootdown unit then holds new fences until it has left. The fence latency
  targets do not hold while that hold is raised, because accepted fences wait
  in their queues.
- The review cases: per-hart address spaces (SPACE), a fence during a leaf
  read, the starvation guard under a fence storm, global entries over other
  ASIDs and across VMIDs, G-stage write protection, a split superpage fenced
  by its base, a stream of by-address HFENCE.GVMA, and an HFENCE.GVMA that
  write-protects a guest table page while A/D updates are in flight.
- Global translations shared by the harts of one SPACE, checked against a
  reference model that shares them.
- The fence and fill cases found by the Murphi message model.
- Coalesced misses, hits under four misses, and random traffic with
  backpressure, faults, denials, context switches and A/D updates.
- The APB register map with the per-slice AtomicCompare counters, reset in
  mid-traffic and with an AtomicCompare outstanding, and a request in the
  first cycle after reset. Every ready and valid output comes from a flop,
  so the readies rise at the first clock edge after reset.
- Unit testbenches of the L1 (`dv/unit/l1`), of the slice pipeline with the L2
  and MSHR (`dv/unit/slice`), of the memory port (`dv/unit/mem`) and of the
  permission check.

The reference model in `dv/model` predicts every response. As the second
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
| `make synth`, `make sta`, `make pnr` | The OpenROAD flow on ASAP7 at 600 MHz and OpenSTA on the synthesized netlist (outside CI, needs `FLOW_HOME`) |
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
| L1 miss, L2 hit, idle cluster | 12 cycles | 11 cycles | `make test` |
| Broadcast by-address fence, done after acceptance | 96 cycles | 20 cycles (mean 14.4) | `make test` |
| Full flush, done after acceptance | 128 cycles | 15 cycles (mean 10.1) | `make test` |
| Warm-cache Sv48 over Sv48x4 misses, memory reads | 2.5 | 2.06 (3,085 reads for 1,500 misses) | `make test` |
| Line and branch coverage | 90% | 98.6% of lines, 98.4% of branches, 7 of 7 SVA cover properties, 169 of 169 test-plan bins | `make coverage` |
| Mutants killed or proved equivalent | 30 | 28 of 30 (24 killed, 4 proved equivalent by eqy), 2 waived as equivalent | `make mutants` |
| Formal proofs | the three invariants | 11 proofs pass on the L1, L2 CAM and walk caches (see known issues) | `make formal` |
| Worst setup and hold slack at 600 MHz, after layout | 0 or more | `bsw_regs`: setup +278.9 ps (slow corner), hold +5.8 ps (fast corner), every net routed, no DRC violation. The other units did not finish layout (see known issues) | `make pnr`, `make pnr-report` |

Setup and hold slack after synthesis alone (ideal clock, no wire delay) were
measured unit by unit with `make synth SYN_TOP=<unit> SYN_PARAMS="..."` and
`make sta SYN_TOP=<unit>` (slow corner for setup, `STA_CORNER=FF` for hold),
at full size with the L2 bank words in `fakeram7_64x256` macros. These are
post-synthesis figures until layout runs. Every unit meets setup at 1,667 ps,
and `make sta` finds no path from `rst_n` to an output through logic. Hold is
negative by up to 49 ps before placement, within the 50 ps clock uncertainty
that the constraints also charge to hold, and is left to the hold repair of
layout. The whole top was synthesized only at the reduced size of the
top-level tests, and before the A/D update logic landed.

| Unit (`SYN_PARAMS`) | Cells | Worst setup slack (ps) | Levels | Worst hold slack, fast corner (ps) |
|---|---|---|---|---|
| `bsw_l1` (`ENTRIES 48`) | 59,065 | +325 | 17 | -12 |
| `bsw_l1` (`ENTRIES 32`) | 47,284 | +274 | 18 | -13 |
| `bsw_slice` (defaults) | 274,278 | +180 | 19 | -49 |
| `bsw_walk` (`NUM_WALK 4`) | 27,769 | +78 | 11 | -19 |
| `bsw_mem` (`NUM_WALK 4`) | 8,381 | +359 | 7 | -16 |
| `bsw_net` | 55,323 | +322 | 17 | -13 |
| `bsw_shoot` | 19,730 | +582 | 14 | -17 |
| `bsw_regs` | 5,342 | +602 | 10 | -12 |
| `bsw_top`, reduced size, before A/D update | 313,154 | +441 | 14 | -49 |

`bsw_shoot` was timed before its slice latency capture was gated by the fence's
live bit, which adds one gate to a path with over 500 ps of slack.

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
parameters only.

| Unit | Full size (cells, `make synth`) | Laid out at (`SYN_PARAMS`) | Cells | Why this size |
|---|---|---|---|---|
| `bsw_l1` | 59,065 (`ENTRIES 48`), 47,284 (`ENTRIES 32`) | `ENTRIES 16` | 35,982 | Every structure of the 32 and 48-entry TLBs is kept (both lookup stages, the miss slots, the fence logic and the context shadow), and only the entry array is smaller |
| `bsw_net` | 55,323 | `NUM_L1 8` | 30,729 | The L1 ports of four harts, with all four slices, the full fold of VA bits 21 and up, and the out-of-order return by miss ID |
| `bsw_pwc` | 68,314 | `PWC_ENTRIES 16` | 34,691 | All three walk caches with half their entries each |
| `bsw_l2` | 142,542 | not laid out | 50,502 at `L2_WAYS 2 L2_CAM 16` | No size with the `fakeram7_64x256` bank macros is under 40,000 cells (see known issues) |
| `bsw_mshr`, `bsw_walk`, `bsw_mem`, `bsw_shoot`, `bsw_regs` | 32,301, 27,769, 8,381, 19,730, 5,342 | full size | as synthesized | Under 40,000 cells |

Inputs that go straight to a flop need about 150 ps of padding at the slow
corner once the clock tree is in, because the external delay is taken from the
ideal clock edge while the capturing flop sees the clock tree's insertion
delay. The platform's dont-use list blocks every `xp` cell, the hold buffers
`HB1xp67` to `HB4xp67` among them, and with `BUFx2` alone hold repair stops at
the resizer's buffer limit. The configuration therefore allows the hold
buffers in the layout steps (synthesis keeps the platform's list) and repairs
hold to 10 ps above zero. Hold buffers add about 10% to the area of a unit.

The figures below come from the RTL of commit 0749cf0 and the configuration of
commit 87dee25, on a machine shared with other builds. A unit that did not
finish is listed with the last stage it reached, and its figures after clock
tree synthesis come from the flow's `4_cts_final.rpt`.

| Unit (`SYN_PARAMS`) | Cells | Area (µm²) | Routed nets | DRC | Setup, slow (ps) | Hold, slow (ps) | Setup, fast (ps) | Hold, fast (ps) | Result |
|---|---|---|---|---|---|---|---|---|---|
| `bsw_regs` | 6,919 | 911 | 6,956 of 6,956 | 0 | +278.9 | +74.7 | +749.7 | +5.8 | met |
| `bsw_mem` | | | | | | | | | not finished (in detailed route) |
| `bsw_mshr` | | | | | +0.9 after CTS | | | +10.0 after CTS | not finished (in global route) |
| `bsw_l1` (`ENTRIES 16`) | | | | | +12.9 after CTS | | | +10.0 after CTS | not finished (in global route) |
| `bsw_net` (`NUM_L1 8`), `bsw_walk`, `bsw_pwc` (`PWC_ENTRIES 16`) | | | | | | | | | not finished (in global placement) |
| `bsw_shoot` | | | | | | | | | not run |
| `bsw_l2` | | | | | | | | | not run (see known issues) |

The `bsw_regs` figures are printed by `make pnr-report`. Its 6,919 cells
contain 1,079 hold and repair buffers and 854 tie cells. The flow took 2 hours
7 minutes of wall time with 2 threads and peaked at 3.8 GB.

## Known issues

| Issue | Reason |
|---|---|
| The full top has not been synthesized | The full block is well over a million cells. Units were synthesized at full size and the top only at reduced size, before the A/D update logic landed. |
| Layout has finished for `bsw_regs` only | The flow ran on a shared machine, where `bsw_regs` alone took over two hours, so the other runs were stopped unfinished and none of them is a pass. `bsw_mem` was in detailed route, `bsw_mshr` and `bsw_l1` (`ENTRIES 16`) in global route, and `bsw_net`, `bsw_walk` and `bsw_pwc` in global placement. `bsw_shoot` was not started. Run them again with `make pnr`. |
| Paths to watch in layout | After clock tree synthesis, the MSHR's `walk_req_msg` output (a 16-entry select) has +0.9 ps of setup slack and the L1's `req_ready` output +12.9 ps. After global route, the memory unit's input-to-output path from `mem_req_valid` to `mem_req_ready` has +28.2 ps, with 30% of the period outside at each end. |
| `bsw_l2` is not laid out | No size that keeps the `fakeram7_64x256` bank macros is under 40,000 cells. `L2_ROWS` must stay 64 for the macro mapping, `L2_WAYS 2 L2_CAM 16` gives 50,502 cells, and `L2_WAYS 1` is not a legal size, because the bank index of `bsw_l2_sa` assumes at least two ways. |
| The `bsw_mshr` figures after clock tree synthesis come from an earlier configuration up to placement | Its floorplan and placement ran with a 20 ps setup repair margin and the platform's dont-use list, and clock tree synthesis with the configuration of commit 87dee25. |
| Paths to watch after placement | The walk unit's input-to-output path from the fence message through an engine's cover compare to `walk_rsp_msg` has +78 ps. The slice's `miss_ready` (19 levels, +180 ps) and the register path from the fence message through `mem_req_abandon` into the AW and W registers (23 levels, +393 ps) come next. |
| NAPOT installs clear more than they must, and some fences abandon more walks than they cover | A NAPOT install clears 4 KiB entries of its 16 rows whose 6-bit hash of tag, SPACE, mode and VMID and whose ASID hash match its own without overlapping it (about one such entry in 64). A walk result that waits for the MSHR while more than 8 fences start in its slice is not installed if one of the older ones has its V and the same VMID or ASID hash, because fences older than the last 8 are kept without addresses and with hashed contexts. A by-address HFENCE.GVMA abandons every walk of its VMID that started from the walk cache, and a walk that faulted at level 0 is covered over 64 KiB. Each costs only a later walk or a retry. |
| The closest meeting of a 4 KiB fill and a NAPOT install of its range is not produced by any test | A 4 KiB fill that reaches P3 one cycle before the NAPOT install of its range is not reached (the slice case sweeps to three cycles), and no test makes the range-clear hash collide. The L2 checker's overlap check at every bank write and the single-match check run in every test. |
| A walk restarted by a lost compare reads every level from memory | It skips the walk caches for that attempt. |
| One AtomicCompare at a time per slice | The next one is decided after both W beats of the last are taken, and new reads wait while a finished AtomicCompare waits for the shared response bus. This costs latency only when updates meet. |
| Fence acceptance waits for outstanding AtomicCompares | Up to twice the memory latency, and a stalled AW channel stalls it. The fence targets count from acceptance, as the specification says. |
| Fence done can exceed the latency targets while the aged hold is raised | A stamp 64 fences old anywhere, including a request outstanding across 64 fences, holds new fences until it has left its place, which can take as long as that request's answer bound. In `dv/top/test_top_age.py` (`make test`, reduced build, seed 1, one slice's R channel held under a stream of 160 local fences) the fences that met the hold reached done up to 1,306 cycles after acceptance, and the other fences within 24. |
| A request can wait long after an aged hold ends | In the L1 case of `dv/top/test_top_age.py` the request in the replay register was answered about 3,500 cycles after the held slice was released, and some fences that never met the hold waited up to 2,951 cycles from presentation to done, probably behind the starvation guard. No checker fired and every answer matched the model. The cause was not investigated. The network case raises the hold from misses waiting in the L1s, so a miss held 64 fences in the network itself is not shown by a test. |
| The fence and exactly-once invariants are checked on `bsw_top_formal` only to a small depth, and single match in the L2 banks is not proved | `make formal` checks the formal top (one hart, two slices, one walk engine) for 12 cycles after reset, and the deepest run outside CI reached 16 cycles (see the test plan). A fence with a nested walk, its A/D update and a fill takes at least 30 cycles, so the slice side of the fence invariant and exactly-once answers through the network and the MSHR still rest on simulation and on the L1 proofs. The black-box fence check also misses a stale non-leaf PTE whose leaf was not read before the store, a stale VS-stage leaf under an active G-stage, and staleness that only changes whether the response faults. Single match is proved by k-induction on the formal top for both L1 arrays, the CAM and the three walk caches, but the L2 banks are checked only bounded, for 7 cycles on `bsw_l2` with free inputs, which reaches one valid entry and not two. |
| Mutant row 26 is waived | It is equivalent at the top level by reading of the RTL, with the reason in the table, but eqy cannot prove it at the walk engine, whose result message carries the bit. |
| One register set drives the fence broadcast to all 20 targets | Its loads are the targets' fence queues only. It must be checked after placement. |
| QEMU is kept as the second reference for the two-stage images | Spike runs the single-stage images. QEMU 10.0 differs from the specification in four known places, which run as expected failures, and a fetch shows only PA bits 15:0. |
| The reset smoke test runs on the reduced build in CI | The full-size model with every signal public takes over 30 minutes to compile. `BSW_SMOKE_SIZE=full` runs it at full size. |
| CI takes about 31 minutes on 8 cores (1,855 s in the last clean run of `.ci/run`) | The half-hour aim is just missed. `make test` takes 13.5 minutes, most of it the full-size build and the serial full-size performance run, and `make mutants` 13 minutes. From the CPU time of each target, a 2-core machine should take about 80 minutes, inside the 120-minute limit, but that was not measured. |
