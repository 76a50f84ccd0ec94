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
  ASID and VMID reuse and mode changes with misses outstanding. The shootdown
  unit holds fences back while a miss stamped 64 fences earlier still waits
  in the network, so sequence numbers never wrap under a miss.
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
ones, because the Spike package runs single-stage programs only in this
flow. Programs are built with `gcc-riscv64-unknown-elf`.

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

@@RESULTS@@
