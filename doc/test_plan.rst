Test plan
=========

Bandsaw-TLB is verified in simulation with cocotb and pyuvm on Verilator, at
two levels. Unit testbenches drive the L1 TLB and the slice pipeline on their
own, and the top-level testbench drives ``bsw_top`` through every translation
port, hart port, AXI port and the APB registers. Every expected value comes
from the Python reference model in ``dv/model``, which is written from the
interface specification and is checked by its own tests and against QEMU.

In the top-level testbench, the AXI memory model versions every PTE write. The
scoreboard accepts a response only if every PTE that it depends on matches a
version that was current between the acceptance of the last covering fence
whose done came before the response and the response itself, as "What done
guarantees" in the interface specification states. The bound SystemVerilog
checkers of ``rtl/sva`` run in every simulation, and an error from a checker,
a monitor, a memory model or the scoreboard fails the test at its end.

Running the tests
-----------------

You run every test with ``make test``, which calls ``pytest dv``. Each test
file has a pytest function that builds its testbench and runs its cocotb
tests. Set ``BSW_BUILD_DIR`` to a folder outside the repository, because every
build and run folder is placed under it.

.. code-block:: sh

   export BSW_BUILD_DIR=$HOME/bsw_build
   python3 -m pytest -q dv/top/test_top_review.py

To run one case of a top-level file, pass its name to ``run_top``:

.. code-block:: sh

   python3 -c "import sys; sys.path.insert(0, 'dv/top'); from top_build import run_top; \
   run_top('dv/top/test_top_review.py', testcase='NestedCachedPointerGvma')"

The top-level tests run on the reduced build (2 harts, 2 slices, 2 walk
engines, 8-entry L1s) from a random initial state, with assertions on and a
fixed seed. Only the target tests use the full size (8 harts, 4 slices, 4 walk
engines). Every test logs its progress, and the scoreboard logs how many
responses it checked. The run folder of a top-level file is
``top_small_<file>`` (or ``top_full_<file>``) under the build folder, and it
holds the cocotb results and the cover points of each case.

Test files
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - File
     - What it covers
   * - ``dv/unit/l1/test_l1.py``
     - L1 TLB against its own model and a model slice. First-cycle request
       after reset and hit latency, four busy slots with the replay register,
       overlapping and global fills, a split 2 MiB guest entry fenced by its
       base, stale and covered fills, HFENCE.GVMA by VMID, a retry held until
       its fence is applied, the starvation guard, random traffic and reset
       with misses in flight.
   * - ``dv/unit/l1/test_chk.py``
     - Permission check against the model rules with random vectors. It runs
       in the L1 testbench and is started by ``test_l1.py``.
   * - ``dv/unit/slice/test_slice.py``
     - ``bsw_l2`` and ``bsw_mshr`` against a walker model and the slice model.
       Random traffic over every page size, first-cycle miss, L2 hit latency,
       a miss stamped with an unfinished fence, coalescing, fill races on one
       row, global overlap, the fill and fence race, NAPOT scrubs, CAM
       superpages, ASID reuse, a fence storm, a full MSHR and reset under
       traffic.
   * - ``dv/top/test_top_smoke.py``
     - Reset and register smoke test of ``bsw_top`` with the cluster checkers
       only. Nothing is accepted or driven during reset, and the ID and CONFIG
       registers read back.
   * - ``dv/top/test_top_basic.py``
     - Register map, Bare and M-mode translation with every access type, and
       reset under traffic with a request and a fence across the release.
   * - ``dv/top/test_top_modes.py``
     - Sv39 and Sv48 with every page size, NAPOT, PBMT and global pages,
       VS-stage only with HLV and HLVX, G-stage only with the widened root
       index, nested two-stage walks, hardware A/D update, and the
       second-reference images with A/D update off and on. Hit latencies are
       logged for information.
   * - ``dv/top/test_top_faults.py``
     - Every fault cause. PTE rule faults, G-stage guest-page faults with
       their GPA, access faults from PMA/PMP denials and from SLVERR and
       DECERR at every level, and non-canonical addresses.
   * - ``dv/top/test_top_fences.py``
     - Every fence type in local and broadcast scope. SFENCE.VMA,
       HFENCE.VVMA and HFENCE.GVMA run with every operand form, and the
       Svinval forms with both operands ``x0`` or both given. A by-address
       fence is moved cycle by cycle across the end of a walk. ASID and VMID
       are reused with misses in flight, and modes change without fences.
   * - ``dv/top/test_top_protocol.py``
     - Fence and fill cases found by the protocol model. A fill older than an
       applied fence, a miss ahead of its slice, leaf data that returns after
       a probe, a fence waiting for a presented response, and a retry waiting
       for its fence.
   * - ``dv/top/test_top_review.py``
     - Design-review cases. Private address spaces under one ASID, a fence
       during a leaf read, a fence storm against Sv48 misses, global entries
       over non-global ones and across VMIDs, G-stage write protection, a
       split guest superpage, a stream of HFENCE.GVMA, and a nested walk from
       a cached VS pointer whose table page is moved and fenced with
       HFENCE.GVMA.
   * - ``dv/top/test_top_traffic.py``
     - Coalesced misses from several L1s, hits under four outstanding misses,
       and random traffic on every port with stalls, faults, denials, AXI
       errors and context switches.
   * - ``dv/top/test_top_targets.py``
     - The latency and fence targets on the full-size build (see below).
   * - ``dv/model/test_model.py``
     - The reference model's own tests. Walks in every mode, leaf and
       non-leaf rules, PBMT, A/D, privilege and MXR per stage, nested and
       G-stage-only translation, the page-table builder, fence coverage of
       every form and the acceptance window. Random runs check that a simple
       TLB that applies fences correctly is accepted and that one that skips
       fences is caught.
   * - ``dv/secondref/test_secondref.py``
     - The model against QEMU on 42 images (4,113 loads, stores and fetches,
       single-stage, nested, HLV and HLVX). The four known QEMU 10.0
       deviations run as strict expected failures.

The tests below are expected failures, because hardware A/D update is not
built yet. They stay in the suite and are listed as known issues in the
README.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``dv/top/test_top_modes.py`` HardwareAccessDirty
     - A and D are not set by AtomicCompare yet
   * - ``dv/top/test_top_modes.py`` SecondReferenceImagesAdue
     - The images with ADUE set need hardware A/D update

Cover points
------------

The top-level scoreboard samples the cover points below with cocotb-coverage
on every response, fence acceptance and context write. Reset is sampled by
the tests that assert it. Each test case writes its cover points to
``coverage_<case>.xml`` in its run folder and logs the percentage of each
group.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Bins
   * - ``top.response.outcome``
     - A PA, or each of the nine access, page and guest-page fault causes
   * - ``top.response.mode``
     - bare, sv39, sv48, vs-sv39, vs-sv48, g-sv39x4, g-sv48x4, nested
   * - ``top.response.size``
     - 4K, 64K, 2M, 1G, 512G
   * - ``top.response.access``
     - Read, write, execute
   * - ``top.response.latency``
     - 2, 3 to 12, 13 to 200 and over 200 cycles from acceptance
   * - ``top.response.mode_x_outcome``
     - Cross of mode and outcome
   * - ``top.fence.kind``
     - The eight fence types
   * - ``top.fence.operands``
     - rs1 and rs2 each given or ``x0``
   * - ``top.fence.broadcast``
     - BCAST_EN bit of the issuing hart clear or set
   * - ``top.fence.virt``
     - ``fence_virt`` 0 or 1
   * - ``top.fence.kind_x_operands``
     - Cross of fence type and operands
   * - ``top.context.write``
     - satp, vsatp, hgatp, menvcfg, henvcfg
   * - ``top.context.mode``
     - Mode field Bare, Sv39 and Sv48 (Sv39x4 and Sv48x4 for hgatp)
   * - ``top.reset.with_traffic``
     - Reset with the block idle or busy

Measured targets
----------------

Each target test logs a ``TARGET`` line with the measured value, and a missed
target fails the test. Whether a target is met is recorded in the known-issues
list of the README.

.. list-table::
   :header-rows: 1
   :widths: 38 14 48

   * - Target
     - Limit
     - Measured by
   * - L1 hit latency
     - 2 cycles
     - ``dv/top/test_top_targets.py`` HitLatencies
   * - L1 miss that hits in L2, idle cluster
     - 12 cycles
     - ``dv/top/test_top_targets.py`` HitLatencies
   * - Broadcast by-address fence, accept to done, under random traffic on
       all 16 ports with 60 to 120 cycles of memory latency
     - 96 cycles
     - ``dv/top/test_top_targets.py`` BroadcastFenceLatency
   * - Full flush, accept to done, same traffic
     - 128 cycles
     - ``dv/top/test_top_targets.py`` FullFlushLatency

The L1 unit test also checks the 2-cycle hit, and the slice unit test checks
its own L2 hit latency of 4 cycles from the miss. ``LatencySmall`` in
``dv/top/test_top_modes.py`` logs both top-level hit latencies on the reduced
build for information only.

Formal proofs
-------------

The three invariants of the requirements are proved with SymbiYosys on the
units that hold the state they are about. Each proof reads the sources of one
unit and binds a checker from ``rtl/formal`` to it, so every other unit is
replaced by free inputs that the checker constrains with assumptions. A
checker states each property as an immediate assertion of one expression over
registered state, using small monitor flops of its own. The checkers are read
only by SymbiYosys and are in no file list, so synthesis and the simulation
builds never see them. One request ID and one fence sequence number are
watched in the L1 proofs. Both are free constants chosen by the prover, so a
proof covers every ID and every fence. ``rst_n`` is low in the first cycle
and free afterwards, so every proof also covers a reset at any time.

You run the proofs with ``make formal``. It calls ``formal/run_formal.sh``,
which runs the SymbiYosys tasks of ``formal/*.sby`` two at a time
(``BSW_JOBS``) with a limit of ``FORMAL_TIMEOUT`` seconds each (240 by
default). The target fails if any task fails, is undecided or runs out of
time. Each task runs in ``formal/<file>_<task>`` under the build folder, and
its log is next to that folder.

.. list-table:: Proved properties
   :header-rows: 1
   :widths: 30 16 12 14 28

   * - Property
     - Unit and size
     - Task
     - Engine
     - Proof
   * - At a lookup in the second stage, at most one valid entry matches the
       VPN and context of the lookup. No two valid entries can match one
       lookup, except in the cycle in which a fill's second stage clears the
       older one.
     - ``bsw_l1_array``, 4 entries
     - ``l1_array match``
     - smtbmc, yices
     - k-induction, depth 4
   * - No two valid entries can match one lookup, and no lookup hits two
       entries.
     - ``bsw_l2_cam``, 4 entries
     - ``l2_cam match``
     - smtbmc, yices
     - k-induction, depth 3
   * - No two valid entries of one level can match one lookup.
     - ``bsw_pwc_node``, 4 entries, VS-stage and G-stage forms
     - ``pwc node``, ``pwc gnode``
     - smtbmc, yices
     - k-induction, depth 3
   * - No two valid entries can match one lookup.
     - ``bsw_pwc_leaf``, 4 entries
     - ``pwc leaf``
     - smtbmc, yices
     - k-induction, depth 3
   * - When a fence is acknowledged, no entry that it covered when it took
       the compare port is still valid, unless the entry was written again.
     - ``bsw_l1``, 4 entries
     - ``l1 fence``
     - abc pdr
     - Unbounded
   * - No response that was buffered or in the second stage when a fence
       took the compare port is presented after the fence is acknowledged.
     - ``bsw_l1``, 4 entries
     - ``l1 stale``
     - smtbmc, yices
     - k-induction, depth 3
   * - Once a fence has taken the compare port, no fill from the slice whose
       count is older than the fence and whose translation the fence covers
       is answered or installed. Counts are compared as in the fill
       judgement, so a count more than 127 behind the L1 is taken as ahead.
     - ``bsw_l1``, 4 entries
     - ``l1 fill``
     - smtbmc, bitwuzla
     - k-induction, depth 3
   * - Once a fence has taken the compare port, no fill that it covers is
       installed for a request accepted or resent before it. A request more
       than 127 fences old is left out, because its count can no longer be
       compared.
     - ``bsw_l1``, 4 entries
     - ``l1 install``
     - smtbmc, bitwuzla
     - k-induction, depth 3
   * - A response is presented only for an ID that was accepted and has not
       been answered, so no request is answered twice and no answer appears
       without a request.
     - ``bsw_l1``, 4 entries
     - ``l1 once``
     - smtbmc, yices
     - k-induction, depth 4
   * - No request waits 12 cycles for its response, in the restricted
       environment described below.
     - ``bsw_l1``, 4 entries
     - ``l1 bound``
     - abc bmc3
     - Bounded, depth 18

In an L1, the fence invariant of the requirements follows from the four
fence rows together. Entries that the fence covered are gone at its
acknowledgment, responses computed before it are taken before the
acknowledgment, a fill whose walk may have read the page tables before the
fence is dropped, and a covered fill of a request from before the fence
answers its request without being installed. This rests on the slice, which
must stamp every fill with the count of the last fence it had applied when
the walk began. That is checked only in simulation, by the scoreboard.

Several proofs need strengthening invariants, which are asserted and proved
in the same task. The CAM and walk-cache proofs add that the fill or install
in flight has marked every valid entry that it overlaps. The stale-response
proof adds the pointer and count relations of the response buffer and the
acknowledgment queue, and that the queued targets never decrease. The fill
proof adds that the fence queue holds consecutive sequence numbers, that the
filter history holds the watched fence at its place, and that every buffered
fill that the watched fence covers is already marked for dropping. The
install proof adds that the fence age of every slot and replay entry equals
its distance from the L1 count up to the saturation value, and that every
buffered fill of a request older than the watched fence is already marked as
not to be installed. A slot that answers itself after a resend is left out
of the fill proof, because that answer (a Bare translation or an address
fault) reads no PTE. The exactly-once proof adds that the watched request is
held in exactly one place (second stage, slot, replay entry or response
buffer) while it is open and nowhere otherwise, and that every busy, sent
slot is in exactly one phase (miss register, at the slice, fill buffer,
second stage).

The answer bound is a bounded check only. Its environment returns every fill
by the fifth cycle after the miss is taken, as an entry with A and D set or
as a fault, never as a retry. The core and the slice never stall, and no
fence arrives. At depth 18 it covers the requests accepted in the first four
cycles after reset, that is up to three requests and their misses. A fence
stream or repeated retries can delay an answer far beyond any depth a bounded
check reaches, so the bound as a whole is checked only in simulation, by
``a_answer_bound``.

Environment
~~~~~~~~~~~

The assumptions below stand in for the units that are not in a proof. Each is
also asserted in simulation, where the real units drive the signals, so a
unit that breaks one fails the top-level tests that reach the case. The
request rules are those of the interface specification, and the testbench
core obeys them.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Inputs
     - Assumption
     - Simulation check
   * - L1 request port
     - A request is held stable until it is accepted, and privilege 2 and
       access type 3 are never used. The watched ID is not presented again
       until its response is taken, at the latest in the same cycle.
     - ``a_hold_req``, ``a_id_unique``
   * - L1 fence port
     - Sequence numbers advance by one for each fence, and at most four
       fences are unacknowledged.
     - ``a_env_fence_seq``
   * - L1 fill port
     - A fill comes only for a slot whose miss was taken and not yet
       answered, with this L1's index. Its count lies between the count of
       the miss and four fences past the last fence sent to this L1, because
       a slice can apply the fences of the broadcast pipeline first.
     - ``a_env_fill_open``, ``a_env_fill_count``
   * - L1 array port
     - An entry is written only with a fill on the compare port, compared
       under the fill's own page size, and the VS-stage size is at least the
       entry size.
     - ``a_array_write_fill``
   * - L2 CAM port
     - At most one CAM fill is in P1 to P3, and a commit comes only from the
       CAM fill in P3.
     - ``a_cam_one_fill``, ``a_cam_commit_p3``
   * - Walk-cache ports
     - None. Every input is free.
     - None needed

Simulation twins
~~~~~~~~~~~~~~~~

Every proved property has a concurrent SVA twin that runs in Verilator. The
new twins are in ``rtl/sva/bsw_formal_twin_*.sv`` and are bound by
``rtl/sva/bsw_formal_twins.sv``, which ``rtl/bsw_sva.f`` lists, so they run
in every top-level test. The unit testbenches of the L1 and the slice name
their checkers one by one and do not bind them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Twin
   * - Single match in the L1 array
     - ``a_single_match`` in ``bsw_l1_sva``, ``a_array_no_overlap``
   * - Single match in the L2 CAM
     - ``a_cam_single`` in ``bsw_l2_sva``, ``a_cam_no_overlap``
   * - Single match in the walk caches
     - ``a_node_no_overlap``, ``a_leaf_no_overlap``
   * - Covered entries cleared at the acknowledgment
     - ``a_fence_clears`` in ``bsw_l1_sva``
   * - No stale fill answered or installed
     - ``a_fill_not_stale``
   * - No covered fill installed
     - ``a_fill_covered_install``
   * - No stale response after the acknowledgment
     - ``a_no_stale_response`` in ``bsw_l1_sva``
   * - Each request answered once
     - ``a_answer_once`` and ``a_id_unique`` in ``bsw_l1_sva``
   * - Answer bound
     - ``a_answer_bound`` in ``bsw_l1_sva`` (20,000 cycles)

Results
~~~~~~~

Every task passes. The run times below were measured by ``make formal``
with two tasks at a time, on a machine with a load average of about 13 on 8
cores. The whole target took 3 minutes 26 seconds. Under a load of about 16
the same target took 4 minutes 32 seconds before the install task was
added.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Task
     - Time
   * - ``l1_array match``
     - 6 s
   * - ``l2_cam match``
     - 10 s
   * - ``pwc node``, ``pwc gnode``, ``pwc leaf``
     - 6 s, 8 s, 10 s
   * - ``l1 fence``
     - 32 s
   * - ``l1 stale``
     - 31 s
   * - ``l1 once``
     - 53 s
   * - ``l1 fill``
     - 92 s
   * - ``l1 install``
     - 103 s
   * - ``l1 bound``
     - 40 s

To check that the proofs can fail, each was run once against a deliberate
fault applied to a copy of its unit. The faults are test faults only and are
not in the design.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Fault
     - Task
     - Result
   * - A fill clears no overlapping entry
     - ``l1_array match``
     - Induction fails
   * - The fill overlap compare keeps the ASID of a global entry
     - ``l1_array match``
     - Counterexample
   * - A CAM commit clears no overlapping entry
     - ``l2_cam match``
     - Induction fails
   * - An install that overlaps the one being written is kept
     - ``pwc node``
     - Induction fails
   * - An install clears no overlapping leaf entry
     - ``pwc leaf``
     - Induction fails
   * - A fence clears no entry
     - ``l1 fence``
     - Counterexample
   * - A V=1 entry is fenced under its own size, not its VS-stage size
     - ``l1 fence``
     - Undecided in 300 s
   * - A fence's acknowledgment target leaves out the response pushed in
       the cycle the fence takes the port
     - ``l1 stale``
     - Induction fails
   * - A replayed miss stays in the replay entry after it moves to a slot
     - ``l1 once``
     - Induction fails
   * - A buffered fill is not judged again when a covering fence is applied
     - ``l1 fill``
     - Induction fails
   * - A buffered fill is not marked as not to be installed when a covering
       fence is applied
     - ``l1 install``
     - Induction fails

"Induction fails" means that the base case within the proof depth passed
but the induction step did not. Like a counterexample or a time-out, it
fails the target.

Limitations
~~~~~~~~~~~

* No proof runs on ``bsw_top_formal`` (two L1s, two slices, one walker).
  A bounded check of the L1 alone slows down sharply past about 18 cycles,
  and one walk at the top level takes longer than that, so each invariant is
  proved on the units that hold its state. The AXI and PMA/PMP ports are
  therefore not abstracted in any proof.
* The fence invariant is proved in the L1 only. The slice side (L2 entries,
  walk caches and the kill of walks that began before the fence) is checked
  in simulation only.
* The single-match invariant is not proved for the L2 set-associative
  banks, whose rows sit in RAM and are cleared by NAPOT scrubs. It is
  checked by ``a_sa_single`` in simulation.
* Exactly-once answers are proved in the L1 only, not in the MSHR or the
  network.
* The answer bound is bounded and holds in the restricted environment above.

Planned
-------

The items below are not tested yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Plan
   * - Second-review case 5
     - A walk issues an AtomicCompare to set A or D in a guest table page
       just before a fence that write-protects that page. The memory model
       checks that no AtomicCompare lands after the fence's done. This needs
       hardware A/D update.
   * - Hardware A/D update
     - HardwareAccessDirty and SecondReferenceImagesAdue become passing tests
       once AtomicCompare is built. Until then they are expected failures.
   * - Warm walk-cache memory reads
     - Sv48 over Sv48x4 misses to random 4 KiB pages across a 64 MiB guest
       footprint mapped with 4 KiB host pages, after one warming pass, must
       average at most 2.5 memory reads. This is not measured at the top
       level.
   * - Design-review case 11
     - Lookups per cycle of a slice on NAPOT-mapped traffic at the top level.
       The scrub rules are covered by the slice unit tests, but the
       throughput is not measured.
   * - Coverage target
     - 90% of RTL lines and branches with every exclusion given a reason,
       and the cover points above. The cover points are recorded per test
       case but are not merged or checked against a goal, and line and
       branch coverage is not collected.
   * - Formal proofs at the top level
     - The invariants at two L1s, two slices and one walker on
       ``bsw_top_formal``, with the AXI and PMA/PMP ports abstracted, and
       the items under "Limitations" in `Formal proofs`_.
   * - Mutant rows of the other units
     - The table ``dv/mutants/table.tsv`` holds 30 one-line RTL faults. CI
       runs the 14 rows of ``bsw_chk``, ``bsw_l1``, ``bsw_l2`` and
       ``bsw_mshr`` against their own testbenches. The 16 rows of
       ``bsw_walk``, ``bsw_mem``, ``bsw_pwc`` and ``bsw_shoot`` are tested
       only at the top level and have not been run, because each needs a
       top-level build and run of several minutes.
