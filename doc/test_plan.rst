Test plan
=========

Bandsaw-TLB is verified in simulation with cocotb and pyuvm on Verilator, at
two levels. Unit testbenches drive the L1 TLB, the miss and fill network and
the slice pipeline on their own, and the top-level testbench drives ``bsw_top`` through every translation
port, hart port, AXI port and the APB registers. Every expected value comes
from the Python reference model in ``dv/model``, which is written from the
interface specification and is checked by its own tests and against QEMU.

In the top-level testbench, the AXI memory model versions every PTE write. The
scoreboard accepts a response only if every PTE that it depends on matches a
version that was current between the acceptance of the last covering fence
whose done came before the response and the response itself, as "What done
guarantees" in the interface specification states. The bound SystemVerilog
checkers of ``rtl/sva`` run in every top-level simulation except the reset
smoke test, which binds the cluster checkers only, and each unit testbench
binds the checkers of its units. An error from a checker, a monitor, a
memory model or the scoreboard fails the test at its end.

A top-level test has no cycle limit as a whole. Each wait for a response, a
fence's done or the drain fails the test when it passes its own cycle limit,
and the bound checkers fail a request or fence that was accepted and is not
answered or done within its bound. A wait on an event of the testbench
itself, such as a watched PTE read, the acceptance of a context write or the
end of a traffic sequence, has no limit.

Coverage follows "Forms and coverage" in the interface specification and is
judged for each PTE that a walk read. For a V=1 translation these are the
VS-stage reads, the G-stage reads of every implicit VS-stage table access and
the G-stage reads of the final address. HFENCE.GVMA without an address covers
all of them for its VMID, or for every VMID. HFENCE.GVMA with an address
covers the G-stage leaves whose page holds that guest physical address, final
or implicit. HFENCE.VVMA, and SFENCE.VMA with V 1, cover the VS-stage reads of
the VMID in ``fence_vmid`` only. A by-address form covers only the leaf of its
address, so a stale non-leaf PTE is still accepted after it.

The scoreboard tries every context that the hart held between the request's
acceptance and its response. It also lets a walk start at an older root of a
stage (``satp``, ``vsatp`` or ``hgatp``) that the hart held under the same
modes, ASID and VMID since the last reset, because the entries made under it
carry the same tag. Such a root counts as a non-leaf PTE whose version lasted
while the hart held it, so it is ruled out by the done of a fence without an
address that covers that stage and was accepted after the hart left the root.
Each G-stage translation of a walk can take its own root, as an entry of the
G-stage walk caches can serve one table access and a new walk the next.
The scoreboard accepts an older root if the hart held it at some cycle after
the last covering fence, without tying that cycle to the PTE versions that
the walk read.

Running the tests
-----------------

You run every test with ``make test``, which calls pytest over ``dv`` on
``BSW_JOBS`` pytest-xdist workers. ``BSW_JOBS`` also sets the Verilator
threads and the make jobs of every build, and it defaults to 2. Each test
file has a pytest function that builds its testbench and runs its cocotb
tests. A model that several files share, such as the reduced top, is built
once: the first worker builds it under a lock on its build folder, and the
others then find it up to date. One build for every four jobs, and at least
two, can run at a time, but no more than one for every 8 GB of memory,
because the two compile jobs of the full-size model held about 4.6 GB
together. Builds compile through ccache when it is installed.

``dv/conftest.py`` orders the simulations longest first, by the times in its
table, which were measured with ``pytest --durations=0`` on one file at a
time. The longest full-size item, ``test_top_perf_warm``, starts first and
builds the full-size model while the other worker builds the reduced top and
runs its longest files. The other full-size items are queued after about the
full-size build's time of reduced-top items, so that they find the model
built. Each simulation is followed by a quick Python test, because a
pytest-xdist worker holds one test in hand besides the one it runs, and a
second simulation there would wait while the other worker is idle. The two
cases of ``dv/top/test_top_perf.py`` are pytest items of their own, so that
they run on both workers. Set ``BSW_BUILD_DIR`` to a
folder outside the repository, because every build and run folder is placed
under it.

.. code-block:: sh

   export BSW_BUILD_DIR=$HOME/bsw_build
   python3 -m pytest -q dv/top/test_top_review.py

To run one case, or a comma-separated list of cases, name it in
``BSW_TESTCASE``:

.. code-block:: sh

   BSW_TESTCASE=NestedCachedPointerGvma python3 -m pytest -q dv/top/test_top_review.py

The top-level tests run on the reduced build (2 harts, 2 slices, 2 walk
engines, 8-entry L1s) from a random initial state, with assertions on and a
fixed seed. Only the target tests (``dv/top/test_top_targets.py`` and
``dv/top/test_top_perf.py``) and ``dv/top/test_top_answer.py`` use the full
size (8 harts, 4 slices, 4 walk engines). Every test logs its progress, and the scoreboard logs how many
responses it checked. The run folder of a top-level file is
``top_small_<file>`` (or ``top_full_<file>``) under the build folder, and it
holds the cocotb results and the cover points of each case.

Miss tracer
-----------

Set ``BSW_MISS_TRACE=1`` to record, in every cycle, when each miss crosses a
unit boundary: out of its L1, into its slice, into and out of the park buffer,
into the MSHR, into a walk engine, each read of that engine, each lost
AtomicCompare, and back through the slice and the network to its L1. The
tracer (``dv/env/bsw_trace.py``) reads the ``obs_`` wires of the testbench
wrapper, which are taken from the unit ports and a few signals of
``bsw_l2`` and ``bsw_walk``. It also counts the idle cycles of the walk
engines. ``dv/top/test_top_hyper.py`` then prints the timeline of its three
slowest answers, their time by stage and the fences accepted during each
try, and the largest and mean time of every stage over the run.
``AsidReuseOtherVmid`` in ``dv/top/test_top_fences.py`` prints how many
lookups its slices retried after each fence. The tracer slows the
simulation, so it is off by default.

.. code-block:: sh

   BSW_MISS_TRACE=1 BSW_SEED=7 python3 -m pytest -s -q dv/top/test_top_hyper.py -k adue

The slowest answers of the guest rewrite tests at seeds 1 and 7 on the
reduced build were broken down this way. Every wait was for an L1 miss
slot, an MSHR entry or a walk engine, with at most 11 idle engine cycles in
its slice while the miss waited, or for memory reads, plus whole tries
repeated for fences that covered the request or that the interface lets
remove more than they cover. The
slowest, 4,245 cycles in ``GuestRewriteAdue`` at seed 7, spent them as
follows.

.. list-table:: Slowest answer at seed 7 (Sv39 over Sv39x4, A/D update on)
   :header-rows: 1
   :widths: 60 20

   * - Stage
     - Cycles
   * - L1 lookup and wait for one of the four miss slots
     - 384
   * - Network and slice ``miss_ready``, park buffer full
     - 870
   * - Park buffer, waiting for an MSHR entry
     - 1,043
   * - MSHR, waiting for one of the two walk engines
     - 1,462
   * - Memory reads (6 reads, 2 of them AtomicCompares)
     - 396
   * - Walk engine between reads
     - 64
   * - Slice pipeline, answer path and resend
     - 26

Its first walk was abandoned by a by-address HFENCE.GVMA of another guest
physical page of its VMID, which abandons every walk of the VMID that began
from a VS-stage walk-cache entry, so the miss was sent again and queued a
second time.

Seed sweep
----------

The random top-level tests take their seed from ``BSW_SEED``, which is 1
when it is not set, so CI always runs seed 1. ``make sweep`` runs chosen
test files over a range of seeds, ``BSW_JOBS`` runs at a time, and is not
part of CI. Top-level files run on the reduced build. Each run gets its own
run folder (``top_small_<file>_seed<N>`` for a top-level file, and the unit
run folder with ``_seed<N>`` added for a unit file), and its log and cocotb
results are placed under ``sweep`` in the build folder. One line per file,
seed and initial state is appended to ``sweep/results.tsv`` with the
verdict, the run time, the number of cases and the first failing case or
error line. A run that leaves no case results fails. Runs already in that
table are skipped, so you can stop a sweep and start it again.

``RandomAdue`` of ``dv/top/test_top_ad.py`` sends 200 requests on each of its
four ports in ``make test`` and 400 when ``BSW_SEED`` is set, so a sweep runs
the longer stream, and ``BSW_SEED=1`` runs it at the seed of CI. On the
shared machine its pytest item took 54 s instead of 90 s. Run alone with
coverage at seed 1 on the current tree, the shorter stream hit all 74
test-plan bins and every SVA cover property and line that the longer one
hit, and every branch but two. These are the ``else`` arm of
``ad_read_ready`` in the AD_REQ state of ``bsw_walk_ad.v`` and the ``else``
arm of ``eng_glookup_grant`` in the ST_GREQ state of ``bsw_walk_step.v``.
``test_top_ad`` hits both, and the Sv48 cases of ``test_top_gvma.py`` hit the
second. On the tree before the L2 intake buffer the shorter stream missed
the first of them and ``c_rsp_load_abandon``, which
``dv/top/test_top_protocol.py`` and ``dv/top/test_top_walk_result.py`` hit.
No mutant row runs ``RandomAdue``.

.. code-block:: sh

   make sweep SWEEP_SEEDS=2-41 SWEEP_FILES="traffic fences hyper reuse"

You can run one file at one seed with pytest as well:

.. code-block:: sh

   BSW_SEED=17 python3 -m pytest -q dv/top/test_top_hyper.py

``BSW_SEED`` sets both the stimulus and the random initial state of the
model (``+verilator+seed``). Set ``BSW_VERILATOR_SEED`` as well to keep the
initial state of one seed while the stimulus changes, for example
``BSW_VERILATOR_SEED=1``, which is the state that CI runs from. A sweep
with ``BSW_VERILATOR_SEED`` set names its run folders and logs with the
state as well (``top_small_<file>_seed<N>_state<S>``) and records the state
in its own column of the table ("own" when it is not set), so the runs of
both states can share one build folder. ``SWEEP_STATES`` runs every file and
seed from each of several initial states, given as ``own`` or seeds (for
example ``SWEEP_STATES="own 1"``), and defaults to ``BSW_VERILATOR_SEED`` or
``own``.

The unit tests read the same two variables. In ``SWEEP_FILES`` you name a
unit file by its path under ``dv`` without ``.py`` (``unit/slice/test_slice``),
or every unit file at once by ``unit``. Each unit case names its own stimulus
seed, which it keeps when ``BSW_SEED`` is 1 or not set, and every step of
``BSW_SEED`` above 1 moves it by 1,000. Without ``BSW_SEED`` a unit file
starts from the initial state of its fixed seed (8 in the L1 testbench,
12345 in the slice and memory port testbenches), which is what CI runs. With
``BSW_SEED`` set it starts from the state of that seed, or of
``BSW_VERILATOR_SEED``. To run the unit cases with their own stimulus from
other initial states, keep the seed at 1 and choose the states:

.. code-block:: sh

   make sweep SWEEP_SEEDS=1 SWEEP_STATES=2-6 SWEEP_FILES=unit BSW_JOBS=1

The last sweep ran on the reduced build after the reference model's fence
judgement was made exact to the interface specification, with one run from
each initial state at a time on a machine shared with other builds. The table
counts one run per file, seed and initial state. "Own state" means the initial
state of the run's seed, and "state 1" means ``BSW_VERILATOR_SEED=1``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - File
     - Seeds run
     - Result
   * - ``traffic``, ``fences``, ``spaces``, ``modes``, ``corners``
     - 2 to 11, own state and state 1
     - All pass
   * - ``ad``
     - 2 to 11, own state and state 1
     - All pass with the AtomicCompare check fixed. Seed 6 failed from both
       states before the fix.
   * - ``hyper``, ``reuse``, ``age``
     - 2 to 7, own state and state 1
     - All pass

Each case of ``dv/top/test_top_gvma.py`` has run at seeds 1, 2 and 3 from
the initial state of its seed, one case at a time with pytest, and every run
passed. At seed 2 (memory latency of 60 to 120 cycles) a case took 160 to
175 s of simulation, at seed 1 75 to 105 s and at seed 3 47 to 65 s.
The Sv48 cases with global pages have run at seed 1 only, each alone with
``BSW_JOBS=2``, and passed in 45 s (``GvmaWholeFormsSv48``), 70 s
(``GvmaAddressFormsSv48``), 61 s (``FaultsNeverCachedSv48``) and 43 s
(``MixedGuestFencesSv48``) of wall time with the model already built.
Sv39 with global pages and Sv48 without them are not run. No run has shown
a global entry made under one ASID serving the other, although the harts
switch ASIDs with such entries cached.

At seed 6, ``RandomAdue`` in ``dv/top/test_top_ad.py`` failed from both
initial states at the same edge, because the check of landed AtomicCompares
found one that no request in flight needed. It set A on a VS-stage leaf for a
guest load that was accepted while the guest page holding that leaf was
read-only in the G-stage. The page was then made writable and fenced, and
made read-only again about 80 cycles before the update, and the HFENCE.GVMA
of that change was accepted about 110 cycles after the update. The walk
could therefore use the writable G-stage leaf, as the interface
specification allows until that fence is done.
The check walked memory only as it was at the request's acceptance and just
before the update, so it missed the version in between. It now also accepts
an update made by any walk that the model would accept for a response at the
update, and ``test_update_from_a_cached_table_permission_before_its_fence``
in ``dv/env/test_scoreboard.py`` covers the case. Both runs pass with the
fix. No run showed a wrong translation, a wrong fault, a stray A/D update or
a hang of the design.

Before this sweep, the run folders of ``dv/top/test_top_age.py`` did not
carry the file name, so the sweep found no case results for them and
recorded a pass. They now do, and a run that leaves no case results fails.
Earlier sweeps found two faults of the testbench, both fixed. The simulator
could take the random start value of ``clk`` as a rising edge at time 0, so
the top-level testbench holds the block's clock low until reset has been
asserted. The
AXI memory model cleared none of the R and B beats that cocotbext-axi queues
across a reset, so a read made before a reset was answered after it, and the
model now clears them at reset.

The unit testbenches of the L1, the slice and the memory port hold the clock
of their unit low in the same way. Their start-up also drives reset high and
then low before the first clock edge, as the top-level testbench does. If the
random start value of ``rst_n`` is 0, writing 0 makes no edge, so without the
pulse the flops would keep their random state until the first edge of the
held clock. With the hold alone, ``test_random_traffic`` of the memory port
testbench found ``pmp_req_valid`` and four other outputs high in the first
cycle of reset, from the fixed initial state of its file.

The unit sweep ran every unit file at seed 1, so each case kept its own
stimulus, from initial states 2 to 6 (``SWEEP_STATES=2-6``), one run at a
time on a machine shared with other builds. All 35 runs passed, and every
file also passed from its fixed initial state with the hold in place. The
run of ``test_l1.py`` includes the permission check cases. The unit files
have not been swept over other stimulus seeds.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - File
     - Runs
     - Passed
     - Failed
   * - ``dv/unit/l1/test_l1.py``
     - 5
     - 5
     - None
   * - ``dv/unit/l1/test_chk.py``
     - 5
     - 5
     - None
   * - ``dv/unit/mem/test_mem.py``
     - 5
     - 5
     - None
   * - ``dv/unit/slice/test_slice.py``
     - 5
     - 5
     - None
   * - ``dv/unit/slice/test_slice_napot.py``
     - 5
     - 5
     - None
   * - ``dv/unit/slice/test_slice_pipeline.py``
     - 5
     - 5
     - None
   * - ``dv/unit/slice/test_slice_range.py``
     - 5
     - 5
     - None

``dv/unit/slice/test_slice_intake.py`` was added after the sweep and has not
been swept.

Test files
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - File
     - What it covers
   * - ``dv/unit/l1/test_l1.py``
     - L1 TLB against its own model and a model slice, on an 8-entry and a
       48-entry L1 at once. First-cycle request after reset and hit latency,
       four busy slots with the replay register, overlapping and global
       fills, a split 2 MiB guest entry fenced by its base, stale and covered
       fills, HFENCE.GVMA by VMID, a retry held until its fence is applied,
       the starvation guard, a fill more than eight fences behind the L1
       count (see `Late fills at the L1`_), a store that must not use an
       entry with D clear, random traffic and reset with misses in flight. The home slice of
       every miss is compared with the testbench's own fold, for two slices
       on the 8-entry L1 and four on the 48-entry L1. The L1 contract is
       bound to both L1s.
   * - ``dv/unit/l1/test_l1_limits.py``
     - L1 TLB against its own model while the core holds presented responses
       far beyond 16 cycles, on both L1 sizes. A hit, a Bare request and four
       misses are accepted during a 2,000-cycle hold while their fills arrive
       and a remap of the hit's page is fenced. Random traffic with remaps,
       fences, context writes and retries runs through five holds of 300 to
       2,000 cycles, with fills of up to 1,200 cycles in the last two. No
       fence may be acknowledged before a response presented when it arrived
       has been taken. The unit testbench binds the answer bound of the full
       configuration, so these cases could not reach the bound of the
       checkers before they measured their limits.
   * - ``dv/unit/l1/test_chk.py``
     - Permission check against the model rules, with every MXR source of a
       load from an execute-only page and with random vectors. It runs in the
       L1 testbench build, once started by ``test_l1.py`` and once by its own
       pytest function.
   * - ``dv/unit/slice/test_slice_limits.py``
     - The whole ``bsw_slice`` in the slice walk testbench against the slice
       model, with a slow AXI subordinate and a late PMA/PMP checker. After a
       warm-up at a fast memory, random misses over two Sv48 spaces and one
       Sv48x4 G-stage-only space, with remaps, covering fences and other
       fences, run for 30,000 cycles with reads and AtomicCompares of 300 to
       1,500 cycles and checks of 100 to 600. Three stores set D with
       AtomicCompares of 1,400 cycles while a fence waits behind the first.
       The testbench gives A/D turns and holds fences as the shootdown unit
       does, and models the starvation guard.
   * - ``dv/unit/slice/test_slice.py``
     - ``bsw_l2`` and ``bsw_mshr`` against a walker model and the slice model.
       Random traffic over every page size, first-cycle miss, L2 hit latency,
       a miss stamped with an unfinished fence, coalescing, a miss that joins
       a walk whose result waits to be taken and gets the result's older
       stamp, which the L1 model uses or drops by rule 1 (in the nine-fence
       round the resent miss can reach P1 one cycle before the install and
       walk again, which the interface allows, so that round accepts one or
       two walks and then requires every mapped page to hit), a miss stamped with
       a fence of its context that finished while the walk result waited,
       which must lead its own walk, fill races on one
       row, global overlap, the fill and fence race, a covering fence that
       finishes while the old result waits in the MSHR's fill register,
       NAPOT installs, CAM
       superpages, ASID reuse, a fence storm, a full MSHR, the order in which
       two parked misses and a new one take MSHR entries when one entry
       frees, reset under traffic, the aged output while a hit waits at the
       head of the L2 response queue (see `Stamp age checks`_), and V=0
       misses and fences whose VMID fields differ (see `V=0 messages with
       another VMID field`_), misses parked across more than 128 fences
       (see `Old parked misses`_), and a walk result held across 120 to 160
       fences (see `Old walk results`_). An answer stamped before its miss's
       number is accepted only from such a join. The network and slice
       contract is bound to the testbench's ports in every slice file.
   * - ``dv/unit/slice/test_slice_napot.py``
     - NAPOT installs in the slice pipeline testbench, with the checkers
       bound and hot lookups in every cycle. Four NAPOT results back to back,
       twelve NAPOT walks in a row among 4 KiB fills and by-address fence
       probes with a full fill queue, a by-address fence that covers a NAPOT
       result at points from 0 to 240 cycles after its answer while a second
       range is installed behind it, 4 KiB entries of a range (one of them
       global) in the L2 when the range is walked as NAPOT, and reset at
       points from 0 to 260 cycles after a NAPOT answer. A page of an
       uncovered range that reaches the slice once the install bound has
       passed after the walk's answer must hit with the NAPOT translation, a
       covered range must walk, and after reset every page of the range must
       walk. Each case runs as its own pytest case.
   * - ``dv/unit/slice/test_slice_range.py``
     - A global 4 KiB fill of another ASID inside a NAPOT range swept around
       the NAPOT install, then lookups of the page from both contexts. A
       4 KiB fill of the range and the NAPOT install with their walk ends set
       to the cycle, where the checker's ``napot_meet_gap`` must show the
       fill one cycle before the install and never less than four cycles
       after it, and the later of the two must answer from the L2. 4 KiB
       entries whose range hash collides with an install's in tag, SPACE,
       mode or VMID, or whose ASID hash does inside the range, which must be
       cleared once (``range_collisions``), walk again and refill with the
       current translation. A NAPOT result held behind twelve fences while
       the answers wait for ``fill_ready``, installed when no fence older
       than the last eight matches its hashed context and dropped, with the
       waiting miss still answered and the next miss walking, when one does,
       including a by-address fence and a V=0 fence of another VMID hash.
   * - ``dv/unit/slice/test_slice_pipeline.py``
     - The counterexamples of the slice pipeline model (see the fence protocol
       description, Counterexamples and tests), each timed to its cycle from
       the pipeline registers of ``bsw_l2``. An ASID fence starts while a
       4 KiB or 2 MiB fill is in P2, or in P1, and the page must walk and
       answer its new translation after the fence is done. A covering fence
       of five forms (SFENCE.VMA by ASID, by address over a 4 KiB and a
       2 MiB fill, of everything over a 2 MiB fill, and HFENCE.GVMA by guest
       address over a guest fill) starts one cycle before the fill's P2
       cycle, in it and one cycle after it, and the page must walk and
       answer its new translation after done. Lookups of two
       pages with one tag in adjacent rows wait at P0 while fills of a third
       row pass P2, no lookup may read the RAM in a fill's write cycle, and
       every lookup must answer its own page. Lookups follow a by-address
       fence's probe one cycle behind, and the one in P2 in the probe's
       finish cycle must answer the old translation with the count before
       the fence.
   * - ``dv/unit/slice/test_slice_intake.py``
     - Misses that wait in the L2's intake buffer, in the slice pipeline
       testbench. See `L2 intake buffer`_.
   * - ``dv/unit/slice/test_slice_pwc.py``
     - The whole ``bsw_slice`` in the slice walk testbench, with models of
       the memory, the PMA/PMP checker, the L1s and the fence broadcast. A
       walk-cache lookup of a single-stage Sv48 walk, and a G-stage
       non-leaf lookup of a G-stage-only Sv48x4 walk, meets the start of a
       covering fence one cycle before, in and one cycle after its cycle,
       with the deepest cached pointer at each level. See `Walk-cache
       lookups at a fence start`_.
   * - ``dv/top/test_top_smoke.py``
     - Reset and register smoke test of ``bsw_top`` with the cluster checkers
       only. Nothing is accepted or driven during reset, and the ID and CONFIG
       registers read back. A request presented in the first cycle after
       reset must find every ready low, be taken in the second cycle and get
       its Bare translation two cycles later. It runs on the reduced build
       unless ``BSW_SMOKE_SIZE=full`` is set, because the full-size model
       with every signal public takes over 30 minutes to compile.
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
       ``MxrImplicitPteRead`` walks through a VS-stage table page whose
       G-stage leaf is execute-only and expects the guest-page fault of the
       implicit PTE read (cause 21, GPA 0x40001480, implicit 1,
       implicit_write 0) every time. It sends the read from cold walk caches
       with ``treq_mxr`` 1, again with ``treq_mxr`` 1, with neither MXR bit
       and with ``treq_vmxr`` 1 alone. Hart 1 then reads the table page
       itself through the G-stage alone (vsatp Bare, the same hgatp) with
       ``treq_vmxr`` 1 alone, ``treq_mxr`` 1, ``treq_vmxr`` 1 alone, neither
       bit and ``treq_mxr`` 1, so that the TLBs and walk caches hold the
       page. The reads with ``treq_mxr`` 1 must succeed and the others must
       fault (implicit 0). The
       implicit read is then repeated with ``treq_mxr`` 1, neither bit,
       ``treq_vmxr`` 1 alone and both bits. ``MxrExplicitLoads`` sends the
       implicit read with neither bit, and explicit reads of an
       execute-only G-stage data page with ``treq_vmxr`` 1 alone,
       ``treq_mxr`` 1, ``treq_vmxr`` 1 alone after that MXR fill, and
       neither bit. ``treq_vmxr`` alone must never make a G-stage page
       readable. Every answer is compared with the reference model.
   * - ``dv/top/test_top_limits.py``
     - Limits that the interface leaves to the system.
       ``WalklessBehindHeldResponse`` holds ``trsp_ready`` low on port 1 for
       400 cycles while three Bare requests are accepted in consecutive
       cycles, and requires the first response two cycles after its
       acceptance and every response after the release.
       ``FenceBehindHeldResponse`` holds a presented Bare response for 2,000
       cycles while SFENCE.VMA x0, x0 is accepted on both harts, and requires
       each done after the response is taken. ``AtomicCompareBehindSlowTurn``
       answers an AtomicCompare of slice 1 2,000 cycles after its AW,
       presents an HFENCE.GVMA meanwhile, and then stores to two clean pages
       of slice 0, the second once the first update is presented. The fence
       must be accepted after the slow AtomicCompare, each slice-0 update
       must be presented within four cycles, plus the PMA/PMP latency of the
       testbench, of the last of its write check, the earlier AtomicCompares
       and the fence's done, and one of them must wait for the slow one.
       ``MarkedLeafReadInFenceWindow`` maps a leaf to physical page
       0xDA_A55F_1C6000 (PPN bits 43:27 equal to ``MARK``) under random
       single-stage and nested traffic, reads it, and holds the leaf read of
       a second walk from hart 1 until an HFENCE.GVMA x0, x0 of hart 1 is
       accepted, so that a marked R beat comes between its acceptance and its
       done. ``RandomLongHolds`` runs 60 single-stage, nested and Bare
       requests on each port with A/D updates and fences, core holds of up to
       2,000 cycles and R and B stalls of up to 1,500 cycles. It fails unless
       some presented response was held at least 1,000 cycles and some AXI
       transaction waited at least 1,000 cycles from its AR to its R beat or
       from its AW to its B, both as the testbench sees them at the ports.
       Every case drains its ports and fences and requires the scoreboard to
       have judged every response.
   * - ``dv/top/test_top_fences.py``
     - Every fence type in local and broadcast scope. SFENCE.VMA,
       HFENCE.VVMA and HFENCE.GVMA run with every operand form, and the
       Svinval forms with both operands ``x0`` or both given. A by-address
       fence is moved cycle by cycle across the end of a walk. ASID and VMID
       are reused with misses in flight, and modes change without fences.
       ``AsidReuseOtherVmid`` reuses an ASID for a new root while V=0 misses
       of every port are in flight under a VMID in ``hgatp``, and fences it
       with SFENCE.VMA with V 0, with the ASID or with both operands ``x0``,
       either naming another VMID in ``fence_vmid`` or after ``hgatp`` has
       moved to another VMID. A V=0 translation has no VMID, so no walk may
       read the old tables after done, no response after done may use them
       once they are refilled with leaves to a poison page, and every port
       must then get the new root's translation from the model.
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
       HFENCE.GVMA. In ``GvmaCoversVsPointer`` the guest moves a VS level-1
       pointer and only HFENCE.GVMA of the VMID follows, with a walk that read
       the old pointer held at its leaf read until done, so every answer
       after done must come from the new level-0 table. In
       ``OldRootUntilFence`` the root of ``satp``, then ``vsatp``, then
       ``hgatp`` changes under the same ASID or VMID with both L1s warm. Until
       the covering fence is done the old root may answer, and after it only
       the new one.
   * - ``dv/top/test_top_corners.py``
     - Walk-cache, fence and register corners. Nested Sv39 and Sv48 walks
       whose guest table pages each sit in their own 2 MiB G-stage leaf run
       cold and then from the G-stage leaf cache. A by-address fence outside
       the 2 MiB region of a walk in flight must not retry the walk. A second
       single-stage miss in a 2 MiB region reads only its leaf, and
       WALK_READS matches the reads on the AXI port. SHOOT_LAST and SHOOT_MAX
       of every slice are checked against the fence latency at the hart port.
   * - ``dv/top/test_top_walk_result.py``
     - An SFENCE.VMA by ASID whose finish meets a walk result at the walk
       unit's result port of a slice, after both leaves were remapped. Two
       walks wait on held leaf reads, one with a miss from every port joined
       to it, so that the MSHR is still waking those waiters when the second
       result arrives. A calibration round with a fence of another ASID
       measures the fence's finish and the result's arrival, and the fence
       is then placed at offsets around the result. The finish, in the
       cycle in which the walk unit and the MSHR judge it, must be seen in
       the cycle before a result reaches the port, which is the load cycle
       of the walk unit's output register (``FenceFinishBeforeResultLoad``),
       while the register holds a result that the MSHR is not ready for
       (``FenceFinishOnHeldResult``) and in the cycle in which the MSHR takes
       a result (``FenceFinishInResultTake``). The cycles are counted from
       ``obs_walk_rsp_valid``, ``obs_walk_rsp_ready`` and
       ``obs_walk_fence_finish`` of the testbench wrapper, which shows the
       walk unit's registered finish (``sf_finish_q``). Every answer after
       done and a read on every port after done must give the new pages (see
       `Walk result port tests`_).
   * - ``dv/top/test_top_taint.py``
     - An SFENCE.VMA by ASID whose start meets a walk's level-1 pointer
       read as it returns, after software gave the pointer's 2 MiB region a
       new leaf table. The pointer read is held, a calibration round with a
       fence of another ASID measures the start and the return, and the
       return is then placed from two cycles before the start to two after
       it (``FenceStartAtPointerCheck``). The engine checks the pointer, and
       asks to cache it, in the cycle in which it judges the start. The case
       fails unless one return met its start in the same cycle, and every
       answer after done and a read of both pages on every port after done
       must give the new pages (see `Start judgement of the walk engines`_)
   * - ``dv/top/test_top_fence_timing.py``
     - An SFENCE.VMA of hart 0 whose start at the home slice meets the L2
       fill of a miss of hart 1 to the same page. The miss's leaf read is
       held while the leaf is rewritten to a new page, so the walk result
       carries the old PTE. A calibration round with a fence of another ASID
       measures the fence's start and the fill's P2 cycle, and the start is
       then placed from two cycles before the fill's P2 cycle to two after
       it, in each slice, for a fence by ASID over a 4 KiB page and by
       address over a 2 MiB and a 4 KiB page (``FenceStartAcrossFill``). The
       cycles are counted from ``obs_fence_start``, ``obs_fill_p2`` and
       ``obs_fill_p2_vpn`` of the testbench wrapper, and the case fails
       unless some start met the fill of its page in the fill's P2 cycle.
       The miss, when it is answered after done, and a read on every port
       after done must match the reference model's new translation (see
       `Fence start across the L2 fill`_)
   * - ``dv/top/test_top_twin.py``
     - Marked leaves for the cluster fence twin. For every local fence form a
       page is mapped into the marked region, read on both L1s of hart 0,
       remapped and fenced, with random traffic on both ports, and read
       again (see `Simulation twins`_).
   * - ``dv/top/test_top_traffic.py``
     - Coalesced misses from several L1s, hits under four outstanding misses,
       and random traffic on every port with stalls, faults, denials, AXI
       errors and context switches.
   * - ``dv/top/test_top_ad.py``
     - Hardware A/D update. A and D set on loads and stores in one stage and
       in both stages of a nested walk, a store to a clean page already in
       the L1 and L2, an AtomicCompare that loses to a concurrent store in
       one stage, in a nested walk and in the G-stage with vsatp Bare, a
       VS-stage update whose guest table page is write-protected in the
       G-stage, PMA/PMP denials and SLVERR and DECERR on R and on B, an
       HFENCE.GVMA that write-protects a guest table page while updates are
       in flight, a fence storm against waiting updates, reset with an
       AtomicCompare outstanding, and random traffic with ADUE on in either
       or both stages mixed with fences and context switches
       (``RandomAdue``, 200 requests on each of four ports in ``make test``
       and 400 in a sweep). The AC_ISSUED and AC_LOST counters are checked
       against the memory model.
   * - ``dv/top/test_top_cover.py``
     - Directed cases for cover-point bins that the other files leave unhit.
       Bare addresses above 56 bits in M-mode, S-mode and V 1, PMA/PMP
       denials and SLVERR on VS-stage-only, Sv48x4 and nested walks,
       SINVAL.VMA, HINVAL.VVMA and HINVAL.GVMA with one operand given, and
       reset with the block idle.
   * - ``dv/top/test_top_spaces.py``
     - Random traffic over global pages shared by the harts of one SPACE,
       with remaps, fences, ASID switches and ASID fences.
   * - ``dv/top/test_top_hyper.py``
     - A hypervisor rewrites the tables of a running guest while all four
       ports translate in it, one pytest function per case: Sv39 over Sv39x4
       (``GuestRewriteSv39``, ten rewrites), Sv48 over Sv48x4
       (``GuestRewriteSv48``, eight) and Sv39 over Sv39x4 with hardware A/D
       update in both stages, every data leaf clean and A clear in the
       G-stage leaves of the guest's table pages (``GuestRewriteAdue``,
       six). The rewrites are taken from this list
       in an order that the seed sets: a G-stage remap and a G-stage loss of
       W and X, each fenced by HFENCE.GVMA with the GPA and with or without
       the VMID; a VS-stage remap and a VS-stage loss of W and U, each fenced
       by HFENCE.VVMA, or by the guest's own SFENCE.VMA with V 1, with the
       address and with or without the ASID; a 64 KiB VS-stage NAPOT page
       split into rotated 4 KiB pages and fenced at one address of the range,
       then merged back under SFENCE.W.INVAL, sixteen HINVAL.VVMA and
       SFENCE.INVAL.IR; the same split and merge of a 64 KiB G-stage NAPOT
       leaf with HINVAL.GVMA; a 2 MiB leaf of either stage turned into a
       table of shifted 4 KiB pages, fenced at one address, and turned back
       into a leaf, fenced without an address; a VS-stage table page at any
       level moved by the hypervisor to a new host page and fenced by
       HFENCE.GVMA with its GPA; a VS-stage level 0 table copied by the guest
       to a new guest page, its pointer rewritten and fenced without an
       address; and the G-stage level 0 table that maps the guest's 4 KiB
       pages and its table pages copied to a new page and fenced by
       HFENCE.GVMA without an address. A page that a move frees is then
       filled with leaves to a poison page. Fences are broadcast from hart 0,
       or in about a third of the rewrites issued locally by every hart, , SPACE is
       changed between shared and private values as the rewrites go, and
       hart 1 presents bursts of 4 to 12 fences that change nothing (by-address
       HFENCE.VVMA and HFENCE.GVMA of other pages and SFENCE.VMA with V 1 of
       another ASID) without waiting for their done. After every done each changed address is read on every port and
       compared with the model on the new tables, and every run ends with
       HFENCE.GVMA and HFENCE.VVMA without operands. ``GuestRewriteReset``
       runs eight rewrites in Sv39 over Sv39x4 with two resets of the block
       in mid-traffic between them, after which SPACE, the contexts and the
       broadcast enables are written again and the guest goes on with the
       tables as they are. ``HotPageRewrite``:
       every port requests two guest pages back to back while the
       hypervisor remaps the G-stage or the VS-stage leaf of one of them 60
       times, 5 to 40 cycles apart, each fenced by address and awaited, so
       fences keep meeting walks and fills of the same translations. The
       memory latency of these cases and of ``dv/top/test_top_reuse.py`` is
       4 to 20, 30 to 90 or 60 to 120 cycles by seed, and 30 to 90 at seed 1.
       ``FaultsNotKept``: an
       invalid leaf, an invalid pointer, a missing W and a clear A in the
       single stage, an invalid leaf and a missing W in the VS stage, and an
       invalid final leaf, a missing W and an invalid leaf of a VS table page
       in the G stage fault on every port, are then fixed without a fence,
       and the next request of every port must get the translation, because
       faults are never cached. The model alone would also accept the old
       fault there. ``GvmaRemovesGuestEntries``: six VS-stage leaves of a
       nested guest are remapped with every L1 warm and fenced only by
       HFENCE.GVMA by VMID and then for every VMID. The interface
       lists every V 1 translation of the VMID as covered by these forms, so
       every port must then get the new leaves. The scoreboard rejects the
       old VS-stage leaves after done, and the case also compares with the
       model on memory as it is now.
   * - ``dv/top/test_top_gvma.py``
     - The broad guest fences and faults under random nested traffic, one
       pytest function per case, each run on Sv39 over Sv39x4 and on Sv48
       over Sv48x4 (the cases ending in ``Sv48``). In
       ``GvmaWholeForms`` and ``GvmaAddressForms`` two guests, VMID 9 and
       VMID 10 with the same ASID and the same guest physical addresses, run
       on their own harts while the hypervisor changes one of them and fences
       the change with HFENCE.GVMA alone. The changes are a VS-stage leaf, a
       VS-stage pointer (the level 0 table copied to another guest page with
       three leaves changed), a G-stage leaf of a data page, the G-stage leaf
       of a VS-stage table page (the table moved to a new host page with three
       leaves changed) and a G-stage pointer (the G-stage level 0 table copied
       with two leaves remapped). ``GvmaWholeForms`` fences each of them with
       rs1 ``x0`` for every VMID and for one VMID, and ``GvmaAddressForms`` by
       GPA for every VMID and for one VMID, so the two cases take each pair of
       change and form once. About a third of the one-VMID fences name the
       other guest, and a quarter are issued locally by every hart. After done
       the changed addresses are read on the ports of the changed guest. Where
       the form covers the change, every read must match the model on the new
       tables. Where the interface lets the old translation stay (another
       VMID named, a by-address form on a VS-stage change or a G-stage
       pointer), the reads are left to the scoreboard and counted, then a
       covering HFENCE.VVMA, SFENCE.VMA with V 1 or HFENCE.GVMA follows and
       the reads must match. A page that a move frees is then filled with
       leaves to an unmapped page, and three pages of the other guest are read
       and compared every round. ``FaultsNeverCachedSv39`` builds fifteen
       kinds of faulting guest page with hardware A/D update off: an invalid
       VS-stage leaf or pointer, a VS-stage leaf without W, U, A or D, an
       invalid G-stage leaf or pointer of the final GPA, a G-stage leaf
       without W, A or D, an invalid G-stage leaf or one without A of a
       VS-stage level 0 table page, and an invalid or execute-only G-stage leaf
       of a VS-stage level 1 table page, whose faults come from the G-stage
       walk of the VS-stage pointer read. Each page is requested only with
       access types that fault, alongside valid pages that stay cached. Five
       kinds at a time join the traffic of every port, and once each of their
       pages has faulted twice each is made valid by a PTE write with no
       fence. A request to the page accepted after the fix, while no request
       to it from before the fix or joined to one is outstanding, must get
       the new translation, and a final read on every port must too. The
       model alone would accept the old fault until a fence. The case also
       requires L1 hits on the valid pages. ``MixedGuestFencesSv39``: each hart
       runs host traffic on its ITLB port and guest traffic on its DTLB port.
       Fifteen rounds remap a VS-stage leaf (HFENCE.VVMA or SFENCE.VMA with V
       1 by address), remap a G-stage leaf (HFENCE.GVMA by GPA), give VMID 9 to
       the other guest image (HFENCE.GVMA by VMID or for every VMID), give
       guest ASID 4 to another VS-stage root (HFENCE.VVMA or SFENCE.VMA with V
       1 by ASID or for every ASID) or give host ASID 1 to another root
       (SFENCE.VMA by ASID). Each round's fence comes from a random hart while
       the other hart presents HFENCE.GVMA, HFENCE.VVMA and SFENCE.VMA forms
       that cover none of the change, and after every done the changed
       addresses are read on their ports and compared with the model on
       memory as it is now. The Sv48 cases also make every other 4 KiB
       VS-stage leaf and the 2 MiB VS-stage page global, and the guest harts
       switch between guest ASIDs 4 and 6 under one VS-stage root before
       each round, so global entries made under one ASID can serve the
       other. Every VS-stage fence of these cases that must cover a change
       then names no ASID, and a global page keeps its guest page in both
       VS-stage tables of ``MixedGuestFencesSv48`` and moves in both.
       ``MixedGuestFencesSv48`` runs ten rounds, so each kind of change comes
       twice.
   * - ``dv/top/test_top_reuse.py``
     - Address-space reuse and mode changes under traffic, one pytest
       function per case. ``AsidVmidReuseUnderTraffic``: each hart runs host
       traffic on its ITLB port and guest traffic on its DTLB port, both
       guests use ASID 7 with a global page at the same address in their own
       VMID, and the harts share one SPACE. A VMID is given to a new guest
       and fenced with HFENCE.GVMA by VMID, a guest reuses ASID 7 for a new
       table that keeps the global page and fences it with SFENCE.VMA with V
       1 and the ASID, a guest remaps its global page and fences its address
       for every ASID, a host reuses its ASID with a new root, and the two
       guests swap VMIDs. The port of the hart that switches is paused until
       its fence is done, as a hypervisor does, while the other ports keep
       translating. ``ModeFlipsInFlight``: 60 writes of ``satp``, ``vsatp``
       and ``hgatp`` that flip between Bare, Sv39 and Sv48 (Sv39x4 and
       Sv48x4) under one ASID and VMID with misses in flight and no fence,
       where every combination of modes maps the addresses to its own pages
       and one address is a 2 MiB page in Sv39 and a 64 KiB NAPOT page in
       Sv48. ``SvinvalUnderTraffic``: sixteen runs of SFENCE.W.INVAL, one to
       six SINVAL.VMA and SFENCE.INVAL.IR after remaps of 4 KiB, NAPOT,
       2 MiB and global pages, from one hart with broadcast, from both harts
       with local scope, with an SFENCE.VMA of the other hart inside the run,
       and with V 1 for a VS-stage-only guest, while every port translates.
       Only the done of SFENCE.INVAL.IR is awaited, and every remapped page
       is then read on every port and compared with the model.
       ``NapotChurn``: two 64 KiB NAPOT ranges of one table, one of them
       global, are split into rotated 4 KiB pages and merged back 24 times
       while every port translates pages of both ranges back to back, so
       4 KiB fills and NAPOT installs of one range meet in the slices. A
       split is fenced at one address of the range, and a merge by an ASID
       fence or by sixteen SINVAL.VMA between SFENCE.W.INVAL and
       SFENCE.INVAL.IR.
   * - ``dv/top/test_top_initial.py``
     - ``RegisterMap`` of ``dv/top/test_top_basic.py`` from the random
       initial state of seeds 6 and 11, at which the bound checkers fired
       at time 0 before the testbench held the block's clock low until
       reset.
   * - ``dv/top/test_top_age.py``
     - The sequence-number limit. The R channel of slice 1 is held while a
       hart presents 160 local SFENCE.VMA of an ASID that no translation uses.
       In the first case every port misses into both slices. In the second,
       hart 0's DTLB has four misses out to the held slice and a fifth in its
       replay register while the other ports miss into slice 0 and hart 1
       streams the fences. In the third, the R channels of both slices are
       held and every port misses into slice 1 only, so its MSHR and park
       buffer fill, ``miss_ready`` stays low and misses age in the network
       itself, which must raise the network's aged flag. The slices are
       released once the aged hold has been high for 400 cycles, the stream
       has been accepted, or no fence has been accepted for 1,500 cycles.
       Every translation is checked against the model, every fence must reach
       done, the hold must have risen, and no fence may be accepted once it
       has been high for two cycles. Every fence must be done within
       ``2 * D + 2`` (258) cycles of its presentation without the cycles of
       the hold, and the fifth miss of the second case must be answered
       within ``2 * Ttry + 16 * S`` of the release, both from Fence wait and
       recovery in the interface document with ``D`` 128, ``Lr`` 120,
       ``Lp`` 6, ``S`` 16 and an Sv39 walk of three reads. The fence
       latencies from acceptance and from presentation to done are printed
       for fences that saw the hold and for the others. At seed 1 the hold
       was raised for 4,608, 4,303 and 6,976 cycles in the three cases, and
       the fences that met it reached done up to 2,412, 2,253 and 4,056
       cycles after acceptance. Without the cycles of the hold every fence
       was done within 33 cycles of its presentation. The replay limit is
       25,412 cycles on the reduced build, and the replayed miss was
       answered 1,565 cycles after the release, so that check is loose.
   * - ``dv/top/test_top_bounds_aged_atomic.py``
     - A/D update turns under the aged hold, on the narrow build. Every read
       of slice 1 is held while port 1 has a read out to it, and hart 1
       streams local SFENCE.VMA until the hold rises. A store from port 3
       then sets D on a page of slice 0 with ADUE on, so its AtomicCompare
       rises under the hold while four fences of hart 1 wait accepted in
       their queue. Slice 1 is then released. Every fence that was open when
       ``awvalid`` rose must be done after the AtomicCompare has completed,
       and every fence and request must finish. ``AtomicTurnUnderAgedHold``
       runs at the usual latency. In ``SlowAtomicOutlastsAgedHold`` slice 0
       answers the AtomicCompare 5,000 cycles after its AW, so it is still
       outstanding when the hold drops, and the fence check of
       ``bsw_top_sva`` must leave those cycles out. At seed 1 the hold rose
       at edge 250 and dropped at edge 737 in both cases, and the
       AtomicCompare rose at edge 531. It completed at edge 652 and at edge
       5,532, and the four waiting fences were done from edge 744 and from
       edge 5,541. Both cases hit ``c_fence_behind_atomic``.
   * - ``dv/top/test_top_hashed.py``
     - Retries for fences of other contexts (interface specification,
       Answer bound). Hart 1 sends eight misses to slice 1 whose leaf reads
       are held, so every MSHR entry is taken, and a request of hart 0 parks
       behind them. ``ParkedMissHashedHistory`` then runs ten fences from
       hart 0 in each of seven rounds and releases the leaf reads. The
       request must be sent once more, after a RETRY, when the oldest fence
       is an rs1 ``x0`` form of its V whose ASID (V=0, SFENCE.VMA) or VMID
       (V=1, HFENCE.GVMA, G-stage-only request) hash equals its own. It must
       be sent once only when every fence is of a neutral context, when the
       colliding fence is one of only eight, when it is a by-address form,
       and when a V=0 fence names the V=1 request's ASID. The request ASID
       and VMID are 0x120 and the colliding ones 0x210, which collide under
       the XOR or the sum of the nibbles, the low nibble and the value modulo
       15, and the neutral ones are 0x125, which differ under all four.
       ``HashedRetriesCloseGuard`` parks four requests of hart 0's DTLB
       and, after each run of ten colliding fences from hart 1, releases one
       held walk, so the freed entry is taken by one request and every other
       parked request is retried. After four steps one slot has been
       retried four times, and ``fence_ready`` must be low on every hart from
       no later than two cycles after that slot's miss is sent again until
       its request is answered, must have stayed high on hart 0 before, and
       a fence presented meanwhile must be accepted only after the answer.
       Every request of both cases is checked by the scoreboard and within
       ``(2 + r) * Ttry + 16 * S`` of the release of the leaf reads, with
       *r* its retries (Fence wait and recovery in the interface document,
       with the terms of ``test_top_age.py``). ``WaitingResultBehindFences``
       holds walk B in the walk unit's output register while the MSHR
       answers walk A, joined by misses of every port, and walk C of the
       other slice meets A's answers at the L1s, with both harts streaming
       fences of a neutral ASID. It requires a fill that reaches its L1 more
       than eight fences after its count to be dropped and sent again. When
       no fill was dropped, the case raises ``NoLateFillDropped``, and only
       after the drain and every other check of the run have passed.
       ``test_top_hashed_late_fill`` is a strict expected failure for that
       exception alone, because B's fill trailed at most four fence starts
       of its slice in eight trials (listed under Known issues). A
       scoreboard error, a time-out, a bound checker that stops the
       simulation or a crash fails the test. The L1 side of that rule is shown on the L1 alone by
       ``late_fill_dropped`` (see `Late fills at the L1`_). The interface
       specification names 4-bit hashes without their function, which only the microarchitecture document gives, so
       the colliding contexts are chosen to collide under every usual fold.
       It also does not say at which port-visible cycle the retry that
       closes the guard falls. At seed 1 ``fence_ready`` fell on every hart
       in the cycle in which the fourth resend left the L1, three cycles
       after its RETRY reached the L1.
   * - ``dv/top/test_top_targets.py``
     - The latency and fence targets on the full-size build (see below).
   * - ``dv/top/test_top_answer.py``
     - On the full-size build, the answer of one walk joined by every L1
       while fills of all slices collide at the same L1s, against the answer
       row of the attempt bound (see `Answers that collide at the L1s`_).
   * - ``dv/top/test_top_perf.py``
     - On the full-size build, memory reads per miss with warm walk caches
       (Sv48 over Sv48x4, random 4 KiB pages over a 64 MiB guest footprint
       mapped with 4 KiB host pages), and lookups per cycle of the slices on
       NAPOT-mapped against 4 KiB-mapped traffic.
   * - ``dv/unit/mem/test_mem.py``
     - ``bsw_mem`` against its own model of the AXI and PMA/PMP rules.
       Orders of AW, W, B and R, backpressure on AW and W each alone, SLVERR
       and DECERR, a write denial where the read is allowed, abandon before
       and after issue, ID reuse, eight reads on consecutive cycles, the
       fence hold, and reset in mid-traffic. The slice and memory contract
       is bound to ``bsw_mem``.
   * - ``dv/unit/net/test_net.py``
     - ``bsw_net`` against the network model of ``dv/unit/net/net_model.py``,
       at 16 L1s and 4 slices and at 4 L1s and 2 slices. Reset and the first
       cycle after it, the home fold of every VPN bit, miss and fill
       latency, every L1 presenting to one slice at once, a stalled slice,
       every slice presenting a fill to one L1 at once, fill buffers that
       fill and drop ``fill_ready``, back-to-back fills of one slice against
       the fills of the others up to the ``2 * NUM_SLICES`` bound, random
       traffic with hot slices, hot L1s and fence streams, outputs that must
       not move when the inputs change within a cycle, the aged flag on
       presented and waiting misses and on fills held in a fill buffer, and
       reset in mid-traffic. The L1, slice and count
       contracts are bound to every port with both sides asserted, with the
       network checkers and its stamp age checks. See `Network testbench`_.
   * - ``dv/env/test_memory_rules.py``
     - The memory model's AtomicCompare checks and fence rules, driven pin
       by pin. The fence rules are those of "A/D updates and fences" in the
       interface specification. An AtomicCompare whose ``awvalid`` rises
       between a fence's acceptance and its done is allowed only if the aged
       hold was raised at or after that acceptance and ``fence_ready`` has
       been low on every hart from the last cycle of the hold, and it must
       then complete before that done. The ports cannot tell the hold from
       an A/D update that closes the fence ports while it waits, so the
       top-level testbench reads the design's own hold (``obs_aged_hold`` of
       the testbench wrapper) for this exception only. The gate-level
       wrapper ties that wire to zero, so the exception never applies there.
   * - ``dv/model/test_spaces.py``
     - The shared-SPACE acceptance model. Separate spaces, a shared global
       entry, a private entry never shared, a refill after a covering fence,
       a donor that has left its context, and a SPACE change.
   * - ``dv/env/test_scoreboard.py``
     - The scoreboard's fence judgement, fed directly without the simulator.
       A stale nested translation is rejected after the done of every
       HFENCE.GVMA form (every VMID, one VMID, and by guest physical address
       with and without a VMID, for the final G-stage leaf and for the leaf of
       the VS-stage tables) and of every HFENCE.VVMA form, and accepted before
       that done and after fences that do not cover it, including a fence of
       another hart without broadcast. An older VS-stage, G-stage or
       single-stage root serves requests until a covering fence is done, a
       by-address fence does not end it, an older root of another ASID never
       serves, and the mismatch report names the fence that ended a root. A
       landed AtomicCompare is accepted from a G-stage table permission that
       a walk could still use before its fence was done, and rejected after
       that done.
   * - ``dv/model/test_model.py``
     - The reference model's own tests. Walks in every mode, leaf and
       non-leaf rules, PBMT, A/D, privilege and MXR per stage, nested and
       G-stage-only translation, the page-table builder, fence coverage of
       every form and the acceptance window. Random runs check that a simple
       TLB that applies fences correctly is accepted and that one that skips
       fences is caught.
   * - ``dv/secondref/test_secondref.py``
     - The model against a second reference over the same page-table
       images. Spike runs the 16 single-stage images, and QEMU runs the 26
       images with V 1 (G-stage only, nested, HLV and HLVX). A missing tool
       fails ``test_tools_present`` and every image case. The five known QEMU
       10.0 deviations run as strict expected failures. QEMU reports only the
       first 16-bit parcel of a fetch, so a fetch checks PA bits 15:0 only.

Test cases
~~~~~~~~~~

The unit and top-level files hold cocotb cases (pyuvm tests at the top
level), and one pytest function of each file builds its testbench and runs
them. ``test_top_ad.py``, ``test_top_age.py``,
``test_top_bounds_aged_atomic.py``, ``test_top_hyper.py``,
``test_top_reuse.py``, ``test_top_gvma.py``, ``test_top_hashed.py``, ``test_top_perf.py`` and
``test_slice_napot.py`` have a pytest item for each case, except that ``test_top_ad`` runs every case of its
file but ``RandomAdue``, which ``test_top_ad_random`` runs alone, and that
``test_top_targets`` runs every case of its file but ``FenceStreamLatency``,
which ``test_top_targets_fence_stream`` runs alone. ``test_top_limits``
runs every case of its file but ``RandomLongHolds``, which
``test_top_limits_random`` runs alone.
``test_top_initial_state`` runs ``RegisterMap`` of ``test_top_basic.py`` at
seeds 6 and 11. The files under ``dv/env``, ``dv/model`` and
``dv/secondref`` are plain pytest files, and some of their cases are
parametrized. ``test_top_gvma.py`` has one item for each case with a ``sv39`` and a
``sv48`` parameter, which run the Sv39 case and its Sv48 twin.
``make test`` collects 244 pytest items.

.. list-table:: Cases of each test file
   :header-rows: 1
   :widths: 32 68

   * - File
     - Cases
   * - ``dv/unit/l1/test_l1.py``
     - ``first_cycle_and_hit_latency``, ``four_slots_busy``,
       ``overlapping_and_global_fills``, ``split_entry_fence``,
       ``stale_fill_dropped``, ``covered_fill_not_installed``,
       ``gstage_fence``, ``retry_waits_for_fence``, ``starvation_guard``,
       ``late_fill_dropped``, ``random_traffic``, ``reset_mid_traffic``,
       ``clean_entry_store``
   * - ``dv/unit/l1/test_l1_limits.py``
     - ``held_response_and_fence``, ``held_responses_random``
   * - ``dv/unit/l1/test_chk.py``
     - ``mxr_sources``, ``random_vectors``
   * - ``dv/unit/slice/test_slice_limits.py``
     - ``test_slow_memory_random``, ``test_slow_atomic_compares``
   * - ``dv/unit/slice/test_slice.py``
     - ``test_random_traffic``, ``test_miss_first_cycle``,
       ``test_hit_latency``, ``test_miss_ahead``, ``test_coalesce``,
       ``test_join_waiting_result``, ``test_no_join_after_fence``,
       ``test_row_fills_after_fence``, ``test_row_overlap_race``,
       ``test_global_overlap``, ``test_fill_fence_race``,
       ``test_fence_in_fill_register``, ``test_fence_inside_512g``,
       ``test_napot_scrub``, ``test_napot_scrub_race``,
       ``test_napot_install_bound``, ``test_cam_superpages``,
       ``test_cam_full_overlap``, ``test_asid_reuse``, ``test_fence_storm``,
       ``test_parked_full_mshr``, ``test_park_arrival_order``,
       ``test_reset_mid_traffic``, ``test_aged_response_head``,
       ``test_v0_other_vmid``, ``test_old_parked_miss``,
       ``test_old_walk_result``
   * - ``dv/unit/slice/test_slice_napot.py``
     - ``test_napot_back_to_back``, ``test_napot_full_queue``,
       ``test_napot_fence_mid_scrub``, ``test_napot_over_l2_4k``,
       ``test_napot_reset_mid_scrub``
   * - ``dv/unit/slice/test_slice_range.py``
     - ``test_range_fill_next_to_install``, ``test_old_result_installed``,
       ``test_old_result_hashed_context``, ``test_range_fill_meets_install``,
       ``test_range_hash_collision``
   * - ``dv/unit/slice/test_slice_pipeline.py``
     - ``test_flash_against_fill_commit``, ``test_fence_start_in_fill_p1``,
       ``test_lookup_bubble_after_fill``, ``test_lookup_stamp_at_p1``,
       ``test_fence_start_around_fill_p2``
   * - ``dv/unit/slice/test_slice_intake.py``
     - ``test_intake_behind_fills_and_probes``,
       ``test_intake_fence_while_waiting``, ``test_intake_reset_holding_miss``
   * - ``dv/unit/slice/test_slice_pwc.py``
     - ``test_vs_lookup_meets_fence_start``,
       ``test_gnode_lookup_meets_fence_start``
   * - ``dv/unit/mem/test_mem.py``
     - ``test_random_traffic``, ``test_atomic_orders``,
       ``test_errors_and_denial``, ``test_fence_hold_and_abandon``,
       ``test_ids_and_throughput``, ``test_reset_mid_traffic``
   * - ``dv/unit/net/test_net.py``
     - ``test_reset_first_cycle``, ``test_home_fold``,
       ``test_miss_latency``, ``test_miss_collision``,
       ``test_miss_backpressure``, ``test_fill_latency``,
       ``test_fill_collision``, ``test_fill_buffer_full``,
       ``test_fill_order_bound``, ``test_aged_fill_buffer``,
       ``test_random_traffic``, ``test_outputs_from_flops``,
       ``test_aged_presented``,
       ``test_aged_waiting``, ``test_reset_mid_traffic``, run by
       ``test_net_unit_full`` and ``test_net_unit_small``
   * - ``dv/top/test_top_ad.py``
     - ``SingleStageUpdates``, ``NestedUpdates``, ``CompareLost``,
       ``GStageCompareLost``, ``ConcurrentUpdates``, ``ImplicitWriteProtected``,
       ``AtomicCompareFaults``, ``GvmaProtectsTableInFlight``,
       ``ResetDuringAtomic``, ``FenceStormWithUpdates``, ``RandomAdue``
   * - ``dv/top/test_top_age.py``
     - ``AgedMissInNetwork``, ``AgedMissInL1``, ``AgedMissInNetworkBuffer``
   * - ``dv/top/test_top_basic.py``
     - ``RegisterMap``, ``BareAndMachine``, ``ResetUnderTraffic``,
       ``FirstCycleAfterReset``
   * - ``dv/top/test_top_bounds_aged_atomic.py``
     - ``AtomicTurnUnderAgedHold``, ``SlowAtomicOutlastsAgedHold``
   * - ``dv/top/test_top_corners.py``
     - ``NestedTablePagesInSuperpages``, ``AddressFenceOutsideWalkRegion``,
       ``SingleStageWalkCacheReuse``, ``ShootdownLatencyRegisters``
   * - ``dv/top/test_top_cover.py``
     - ``BareWideAddress``, ``WalkAccessFaults``, ``SvinvalOneOperand``,
       ``IdleReset``
   * - ``dv/top/test_top_faults.py``
     - ``PteRuleFaults``, ``GuestPageFaults``, ``AccessFaults``,
       ``NonCanonical``, ``MxrImplicitPteRead``, ``MxrExplicitLoads``
   * - ``dv/top/test_top_limits.py``
     - ``WalklessBehindHeldResponse``, ``FenceBehindHeldResponse``,
       ``AtomicCompareBehindSlowTurn``, ``MarkedLeafReadInFenceWindow``,
       ``RandomLongHolds``
   * - ``dv/top/test_top_fence_timing.py``
     - ``FenceStartAcrossFill``
   * - ``dv/top/test_top_fences.py``
     - ``FenceSweepAcrossWalk``, ``AsidReuseInFlight``,
       ``AsidReuseOtherVmid``, ``VmidReuseInFlight``,
       ``ModeChangesInFlight``, ``EveryFenceForm``
   * - ``dv/top/test_top_hyper.py``
     - ``GuestRewriteSv39``, ``GuestRewriteSv48``, ``GuestRewriteAdue``,
       ``GuestRewriteReset``, ``HotPageRewrite``, ``FaultsNotKept``,
       ``GvmaRemovesGuestEntries``
   * - ``dv/top/test_top_gvma.py``
     - ``GvmaWholeForms``, ``GvmaAddressForms``, ``FaultsNeverCachedSv39``,
       ``MixedGuestFencesSv39``, ``GvmaWholeFormsSv48``,
       ``GvmaAddressFormsSv48``, ``FaultsNeverCachedSv48``,
       ``MixedGuestFencesSv48``
   * - ``dv/top/test_top_hashed.py``
     - ``ParkedMissHashedHistory``, ``HashedRetriesCloseGuard``,
       ``WaitingResultBehindFences`` (expected failure)
   * - ``dv/top/test_top_initial.py``
     - ``test_top_initial_state``
   * - ``dv/top/test_top_modes.py``
     - ``SingleStage``, ``VsStageOnly``, ``GStageOnly``, ``LatencySmall``,
       ``NestedTwoStage``, ``HardwareAccessDirty``,
       ``SecondReferenceImages``, ``SecondReferenceImagesAdue``
   * - ``dv/top/test_top_perf.py``
     - ``WarmCacheReads``, ``NapotLookupRate``
   * - ``dv/top/test_top_protocol.py``
     - ``FillOlderThanAppliedFence``, ``MissAheadOfSlice``,
       ``WalkReturnsAfterProbe``, ``FenceWaitsForPresentedResponse``,
       ``RetryWaitsForAppliedFence``
   * - ``dv/top/test_top_reuse.py``
     - ``AsidVmidReuseUnderTraffic``, ``ModeFlipsInFlight``,
       ``SvinvalUnderTraffic``, ``NapotChurn``
   * - ``dv/top/test_top_review.py``
     - ``SameAsidPrivateSpaces``, ``FenceDuringLeafRead``,
       ``FenceStormStarvation``, ``GlobalOverNonGlobal``,
       ``GStageWriteProtect``, ``GlobalAcrossVmids``,
       ``SplitSuperpageFence``, ``GvmaStream``, ``NestedCachedPointerGvma``,
       ``GvmaCoversVsPointer``, ``OldRootUntilFence``
   * - ``dv/top/test_top_smoke.py``
     - ``smoke_reset_and_id``, ``first_cycle_after_reset``
   * - ``dv/top/test_top_spaces.py``
     - ``SharedGlobalTraffic``
   * - ``dv/top/test_top_taint.py``
     - ``FenceStartAtPointerCheck``
   * - ``dv/top/test_top_targets.py``
     - ``HitLatencies``, ``BroadcastFenceLatency``, ``FullFlushLatency``,
       ``FenceStreamLatency``
   * - ``dv/top/test_top_answer.py``
     - ``CollidingAnswers``
   * - ``dv/top/test_top_traffic.py``
     - ``CoalescedMisses``, ``HitsUnderMisses``, ``RandomTraffic``
   * - ``dv/top/test_top_twin.py``
     - ``MarkedLeafEveryForm``
   * - ``dv/top/test_top_walk_result.py``
     - ``FenceFinishBeforeResultLoad``, ``FenceFinishOnHeldResult``,
       ``FenceFinishInResultTake``
   * - ``dv/env/test_memory_rules.py``
     - ``test_atomic_compare_lands``,
       ``test_atomic_compare_loses_to_a_store``,
       ``test_encoding_errors_are_reported``,
       ``test_errors_on_r_or_b_leave_the_pte``, ``test_fence_rules``,
       ``test_guarded_page_after_gvma``,
       ``test_w_with_the_first_awvalid_and_one_at_a_time``
   * - ``dv/env/test_scoreboard.py``
     - ``test_gvma_rejects_a_stale_combined_translation``,
       ``test_vvma_rejects_a_stale_vs_leaf``,
       ``test_fence_that_does_not_cover_keeps_the_stale_translation``,
       ``test_fence_of_another_hart_without_broadcast``,
       ``test_old_root_serves_until_the_fence_is_done``,
       ``test_old_satp_root_and_its_fences``,
       ``test_old_root_of_another_asid_is_never_used``,
       ``test_gvma_rules_out_an_old_vs_root``,
       ``test_explain_names_the_fence_that_ended_an_old_root``,
       ``test_update_from_a_cached_table_permission_before_its_fence``,
       ``test_update_from_a_table_permission_ended_by_a_done_fence``
   * - ``dv/model/test_model.py``
     - ``test_sv39_4k_walk``, ``test_sv39_unmapped_and_canonical``,
       ``test_bare_and_machine``, ``test_superpages_and_alignment``,
       ``test_sv48_512g_page``, ``test_napot``, ``test_leaf_rules``,
       ``test_nonleaf_rules``, ``test_pointer_at_level_zero``, ``test_pbmt``,
       ``test_access_and_dirty``, ``test_privilege_rules``,
       ``test_access_fault_on_pte_read``, ``test_nested_translation``,
       ``test_gstage_only``, ``test_gstage_user_bit_and_implicit_fault``,
       ``test_implicit_write_fault``, ``test_final_gstage_fault_and_pbmt``,
       ``test_mxr_per_stage``, ``test_mxr_not_for_implicit_pte_read``,
       ``test_outcome_normalization``,
       ``test_builder_single_stage``, ``test_builder_fault_kinds``,
       ``test_builder_nested``, ``test_memory_versions_and_pattern``,
       ``test_fence_removes_forms``, ``test_acceptance_window``,
       ``test_acceptance_store_during_fence_is_not_covered``,
       ``test_acceptance_asid_and_global``,
       ``test_acceptance_nonleaf_needs_full_fence``,
       ``test_acceptance_retry_context``, ``test_acceptance_gstage_fences``,
       ``test_acceptance_pbmte_change``, ``test_acceptance_maybe_denied``,
       ``test_legal_ad_update``,
       ``test_random_fence_rules_accept_a_correct_tlb``,
       ``test_random_fence_rules_catch_a_tlb_that_skips_fences``,
       ``test_reset_empties_every_cache``,
       ``test_global_mapping_from_another_asid``,
       ``test_guest_global_mapping_under_an_older_gstage_root``,
       ``test_widened_gstage_root_index``, ``test_hlv_with_user_spvp``,
       ``test_gstage_napot_and_vs_superpage_split``,
       ``test_fence_in_napot_range_covers_the_whole_page``,
       ``test_random_guest_fences_accept_a_correct_tlb``,
       ``test_random_guest_fences_catch_a_tlb_that_skips_gvma``,
       ``test_scenario_install_replaces_an_earlier_image``,
       ``test_explain_names_the_fence``,
       ``test_gvma_by_address_covers_implicit_table_reads``,
       ``test_vvma_asid_filter_and_other_vmid``,
       ``test_vs_fences_spare_gstage_only_entries``,
       ``test_nested_updates_in_both_stages``,
       ``test_lost_compare_answers_from_the_new_pte``
   * - ``dv/model/test_spaces.py``
     - ``test_global_entry_of_another_hart``,
       ``test_space_change_after_the_walk``
   * - ``dv/secondref/test_secondref.py``
     - ``test_tools_present``, ``test_secondref``,
       ``test_secondref_known_deviation``

Pipeline counterexample tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case of ``dv/unit/slice/test_slice_pipeline.py`` reproduces one
counterexample of the slice pipeline model and asserts from the stage
registers of ``bsw_l2`` that the named cycle was reached. The fix of each
counterexample was removed on a copy of the tree, one at a time, and every
case of the file was run against each copy. Every copy failed its own case
and passed the other three. The changes below were made on the copies only,
and the design keeps every fix. The five cases take about 4 s together on the
slice build.

.. list-table:: Cases without their fix
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Change on the copy
     - Result
   * - test_flash_against_fill_commit
     - ``p3_covered`` takes ``p2_covered`` alone, so a fence that starts in
       the fill's P2 cycle does not count for it
     - ``a_sa_fenced`` fails in the first round, and ``a_cam_fenced`` when
       only the 2 MiB rounds run. With both checkers disabled as well, the
       scoreboard rejects the old translation and the case reports a hit
       after done, for either page size.
   * - test_fence_start_in_fill_p1
     - ``p2_covered`` takes the P1 rule-2 check alone, so a fence that
       starts in the fill's P1 cycle does not count for it
     - The same failures as test_flash_against_fill_commit, with and
       without the two checkers.
   * - test_lookup_bubble_after_fill
     - ``ram_bubble`` is tied low
     - A lookup reads the RAM in a fill's write cycle in every round, and
       the scoreboard rejects the neighbouring page's translation that it
       answers.
   * - test_lookup_stamp_at_p1
     - The answer carries the finished count of its P3 cycle
     - The lookup that met the probe carries the fence's own number with
       the old translation.

The fifth case, ``test_fence_start_around_fill_p2``, sweeps the start of a
covering fence over the cycles next to a fill's P2 cycle. It takes the fill's
P2 cycle from the stage registers and the start from ``sf_start_valid`` and
the fence number on ``sf_msg``, and fails unless the start is exactly one
cycle before, in or one cycle after that cycle. The expected answer after done
is the new translation in the slice model's page map, reached by a walk. It
was run against the deliberate test bug below, applied to a copy of the tree
and never to the product, and was not run against the copies of the table
above.

.. list-table:: Fence start around P2 against a deliberate test bug
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Change on the copy
     - Result
   * - test_fence_start_around_fill_p2
     - ``p3_covered`` takes ``p2_covered`` alone, so a fence that starts in
       the fill's P2 cycle does not count for it
     - ``a_sa_fenced`` fails at the finish of the fence of the P2 round of
       the first form. With ``a_sa_fenced`` and ``a_cam_fenced`` disabled,
       the scoreboard rejects the old translation and the case reports a
       hit after done. With its assertions turned into log lines on the
       copy, the P2 round fails for four of the five forms and every round
       one cycle before or after P2 passes. The by-address fence over a
       4 KiB fill passes, because its probe waits for the fill to leave P3
       and then removes the entry. ``a_twin_l2_rule2``, which the slice
       testbench did not bind then, failed in the P2 round of the first
       form when it was bound on the copy, and stayed silent in every round
       when it was bound on an unchanged copy. The slice testbench now binds
       it (see `Simulation twins`_), and on a copy of that tree with the
       same change the case stops at 925 ns on ``a_twin_l2_rule2`` in the P2
       round of the first form, with a fill stamped 2 installed after
       covering fence 3 started.

Walk result port tests
~~~~~~~~~~~~~~~~~~~~~~

The three cases of ``dv/top/test_top_walk_result.py`` take about 10 s
together on the reduced build. Each counts the cycles in which the fence
finish met its relation and fails when there was none. At seed 1 the load
cycle was met twice, a held result three times in its own case, and a taken
result twice. The runs also hit ``c_rsp_load_finish``, ``c_rsp_held_finish``
and ``c_rsp_taken_finish`` of ``bsw_walk_sva`` and ``c_fence_at_walk_fill``.

The file was run by hand against the deliberate test bugs below, each
applied to a copy of the tree and never to the product. The design keeps
its judgement.

.. list-table:: Walk result cases against deliberate test bugs
   :header-rows: 1
   :widths: 30 16 54

   * - Change on the copy
     - RTL
     - Result
   * - In ``bsw_walk_engine``, ``judge_hit`` is 0 for a finished walk, so a
       finishing fence restamps the result with its own number and never
       abandons it
     - Commit 2282277 (output register)
     - FenceFinishBeforeResultLoad and FenceFinishInResultTake fail. The
       scoreboard rejects the old leaf that all four ports of walk A get
       after done. FenceFinishOnHeldResult passes, because a result in the
       register is not judged by the walk unit.
   * - In ``bsw_walk_engine``, ``eng_judged`` leaves out a finished walk, so
       a result waiting in its engine or loaded in a finish cycle keeps its
       old stamp
     - Commit 2282277
     - ``a_rsp_load_stamp`` of ``bsw_walk_sva`` stops the first case. With
       that assertion also removed, all three cases pass and no stale
       translation reaches a port. The result keeps its old stamp, by which
       the L2 and the L1 judge it (see Sequence-number limit in the
       interface specification), so only the aged bound is at stake, and
       these cases do not reach it.
   * - The output register of ``bsw_walk`` takes the number of every fence
       that finishes while it holds a result, with no cover check
     - Commit 2282277
     - ``a_rsp_hold`` of ``bsw_walk_sva`` stops the first case. With that
       assertion reduced to its valid term on the copy, all three cases fail.
       In FenceFinishOnHeldResult the held result of walk B is answered with
       the old leaf after done and installed in the L2, so the reads of B on
       every port after done get the old leaf too.
   * - The same change to ``judge_hit`` as in the first row
     - Commit 85bb98c (result passed through)
     - All three cases fail on the old leaf after done.
       FenceFinishOnHeldResult fails where the finish met the second
       result in its first cycle at the port, which was still judged then.

Join after a fence
~~~~~~~~~~~~~~~~~~

The case ``test_no_join_after_fence`` of ``dv/unit/slice/test_slice.py`` was
run by hand against a deliberate test bug, the ``bsw_mshr.v`` of commit
4029477 from before the mark on a shown result, in three copies of the tree.
None of these changes is in the design.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Copy
     - Result
   * - Old ``bsw_mshr.v``, new checker
     - ``a_held_fenced_mark`` fails two cycles after the first by-address
       fence finishes, and the simulation stops
   * - Old ``bsw_mshr.v``, new checker without ``a_held_fenced_mark``
     - ``a_held_fenced_join`` fails when the miss stamped with the fence
       joins the waiting result
   * - Old ``bsw_mshr.v`` and old checker
     - The miss stamped with the fence joins the waiting result in the
       first round, and the case fails on its join check

V=0 messages with another VMID field
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A V=0 translation does not depend on ``hgatp``, and the interface
specification (Forms and coverage) makes every V=0 fence form cover V=0
translations whatever ``fence_vmid`` holds. The L1s and ``bsw_shoot`` send
VMID 0 in every V=0 miss and fence, so the top-level tests cannot show a slice
that compares the field for V=0. The slice ignores the VMID and ALL_VMID
fields of V=0 misses, fills and fences ("L2 TLB, MSHR and slice fence
sequencing", sections Fills and Fence sequencing), and the slice model does
the same. No contract requires the field to be 0.

``test_v0_other_vmid`` in ``dv/unit/slice/test_slice.py`` uses two V=0
contexts of one ASID, root and SPACE that differ only in the VMID field of
their misses (0x15 and 0x2A, with VMID hashes 4 and 8). It checks the
following against the slice model:

* A miss with the second field hits the 4 KiB, 64 KiB and 2 MiB entries
  that a miss with the first field installed, and walks no page.
* Each of the four V=0 SFENCE.VMA forms with the second field, sent after
  the page was remapped, removes the entry filled under the first field. The
  next miss walks and gets the new translation.
* A miss with the first field, stamped before a V=0 fence with rs1 x0 and
  the second field, with or without the ASID, is answered RETRY (rule 3).
  So is the same fence with the first field. A V=0 by-address fence with
  the second field and a V=1 fence with rs1 x0 and the first field do not
  retry it.
* The two retried rounds with the second field are repeated with nine V=1
  fences of another VMID after the covering fence, so that the slice judges
  it by its short form. The miss must again be answered RETRY.

The case was run by hand against the deliberate test bugs below, each applied
to a copy of the tree and never to the design, at stimulus seed 39.

.. list-table:: V=0 cases against deliberate test bugs
   :header-rows: 1
   :widths: 45 55

   * - Change on the copy
     - Result
   * - In ``bsw_l2_cover_miss.v``, ``vmid_ok`` compares the VMID for V=0
       too (the rule 3 check of the L2, which the MSHR's abandonment
       shares)
     - The first rule 3 round fails. The miss is answered with an entry
       where the model expects a retry. No checker fires, and the
       scoreboard accepts the entry, because the page did not change.
   * - In ``bsw_l2_sa.v``, ``look_match`` compares the VMID for V=0 too
     - The first lookup round fails. The 4 KiB miss with the second field
       misses the L2.
   * - In ``bsw_l2_fence.v``, the rule 3 check of a lookup by short forms
       compares the VMID hash for V=0 too
     - The first short-form round fails. The miss is answered with an entry
       where the model expects a retry.
   * - In ``bsw_l2_sa.v``, the flash clear compares the VMID hash for V=0
       too
     - ``a_sa_fenced`` fails in the first fence round (an entry still valid
       after fence 1), and the simulation stops.

Old parked misses
~~~~~~~~~~~~~~~~~

``test_old_parked_miss`` in ``dv/unit/slice/test_slice.py`` fills the
slice's four MSHR entries with walks that the walker model holds, parks one
miss behind them, starts 130 or 131 fences and then releases the walks, so
the slice judges the miss more than 128 fences after its number, by the
context buckets ("L2 TLB, MSHR and slice fence sequencing", section Fence
sequencing). The ASID and VMID 0x120 and 0x210 collide under the XOR and the
sum of the nibbles, the low nibble and the value modulo 15, and 0x125
differs from 0x120 under all four. The expected outcome comes from the slice
model's rule 3 (``lookup_retried``) under each of the four readings, which
must agree. The cases are:

* V=0 with fences of other contexts only (an SFENCE.VMA of ASID 0x125, V=1
  fences of VMID 0x125, by-address fences of the miss's ASID and of every
  ASID), which must walk;
* the same after a V=0 rs1 x0 fence of ASID 0x210 or of the miss's own
  ASID, which must be retried;
* V=1 with fences of other contexts only (HFENCE.VVMA and HFENCE.GVMA of
  VMID 0x125, one with the miss's ASID, and a V=0 fence of its ASID), which
  must walk;
* the same after an HFENCE.VVMA with rs1 x0 of the miss's VMID, or an
  HFENCE.GVMA of VMID 0x210, which must be retried.

At seed 40 each case reached the slice 130 or 131 fences behind and was
answered as the model expects. The sequencer twin (``a_twin_far_retry``) is
bound in the slice testbench and checks every lookup more than 128 fences
behind against the exact contexts of the fences since its number.

Old walk results
~~~~~~~~~~~~~~~~

``test_old_walk_result`` in ``dv/unit/slice/test_slice.py`` holds a walk
result in the walker model's output register, which stands for the walk
unit's output register, while fences start. The answers are held (``fill_ready``
low) behind three earlier walks, as in the join case, so the MSHR does not
take the result and the walker model does not restamp it. A second miss to
the page joins the waiting result. Fences of other contexts then start, about
one in 3.5 cycles: an SFENCE.VMA of ASID 0x125, by address and without,
an HFENCE.VVMA and an HFENCE.GVMA of VMID 0x125. None of them covers the V=0
fill of ASID 0x120 or matches its hashes under any of the four readings.
After the fences are done the answers are released, and after
``INSTALL_BOUND`` cycles a third miss looks the page up.

The expected install comes from the slice model's rule 2
(``fill_installed``), which drops a fill with more than 128 fences started
since its stamp whatever their forms. Both waiting misses must be answered
with the walk's translation and stamp, and the L2 must take the result from
the MSHR's fill register once, so that P1 judges it.

.. list-table:: Old walk results at stimulus seed 41
   :header-rows: 1
   :widths: 30 35 35

   * - Fences since the stamp
     - Model
     - Seen
   * - 120
     - installed, L2 hit
     - L2 hit
   * - 128
     - installed, L2 hit
     - L2 hit
   * - 129
     - not installed, walk
     - walk
   * - 160
     - not installed, walk
     - walk

The case was also run against two deliberate test bugs, each applied to a
copy of the tree outside the repository and never to the design. With
``fill_beyond`` in ``bsw_l2_fence.v`` tied low, the 129 and 160 rounds hit
the L2 where the model expects a walk. With ``fill_gap >= OLD`` in place of
``fill_gap > OLD``, the 128 round walks where the model expects a hit. No
bound checker fired on either copy, because the rule 2 twin judges a fill
only by the 120 fences after its number.

The L1 model of the slice testbench judges only answers stamped before
their miss's number. An L1 would drop these answers, which arrive more than
eight fences after their stamp, and send the misses again. That is not part
of this case, and `Late fills at the L1`_ shows the drop on the L1 alone.


Late fills at the L1
~~~~~~~~~~~~~~~~~~~~

An L1 keeps the filters of its last eight fences, so it drops a fill that
reaches it more than eight fences after the fill's count and sends the miss
again, and such a resend counts toward the starvation guard (interface
specification, Answer bound and Starvation guard). No top-level test
produces such a fill on the reduced build, so ``late_fill_dropped`` in
``dv/unit/l1/test_l1.py`` shows the L1 side alone, on both L1 sizes.

The model slice holds each miss while the testbench, in the place of the
shootdown unit, applies fences of other contexts and waits until every one
is acknowledged. It then sends the miss's walk stamped with the count that
the miss carried. The fences repeat five forms, none of which covers the
V=0 page of ASID 1 that the request reads:

* SFENCE.VMA of ASID 2;
* SFENCE.VMA of the page's address with ASID 3;
* HFENCE.VVMA of VMID 6;
* HFENCE.GVMA of every VMID;
* a broadcast SFENCE.VMA of ASID 2 from another hart.

The expected action comes from ``fill_dropped`` in the L1 model, which
drops a fill stamped more than ``L1_FENCE_HISTORY`` (8) fences behind the L1
count, and a fill within eight only when a fence of the L1's scope applied
after its stamp covers it. A dropped fill must give no response, and its
miss must be sent again once, for the same VPN and with the L1's count. An
answered fill must not be followed by a resend. The scoreboard checks every
response. Each round uses a page of its own, so no entry from an earlier
round can answer it.

.. list-table:: Rounds of late_fill_dropped (stimulus seeds 152 and 192)
   :header-rows: 1
   :widths: 34 18 24 24

   * - Round
     - Fences behind
     - Model
     - Seen at both sizes
   * - Control, first page
     - 8
     - answered
     - answered
   * - Second page
     - 9
     - dropped, resent with count 17
     - dropped, resent with count 17
   * - Second page, fresh fill
     - 0
     - answered
     - answered
   * - Third page, late fills 1 to 4
     - 9 each
     - dropped, resent with the L1 count
     - dropped, resent with the L1 count
   * - Third page, fresh fill
     - 0
     - answered
     - answered

``starve`` must stay low through the first three retries of the third page.
After the fourth, which brings the slot to ``BSW_RETRY_LIMIT`` (4), it must
be high from the cycle after the resend is taken until the response, and
low from the cycle after the response. At both sizes it rose two cycles
after the fourth late fill was presented, one cycle before its resend was
taken, and fell in the cycle in which the response was presented, three
cycles after the fresh fill.

The case does not send a fill that is eight or fewer fences behind the L1
count but more than eight fences after its request's acceptance, which rule
2 of the L1 answers without installing. No deliberate test bug in the L1
RTL has been run against the case. A scratch change of the model that set
``L1_FENCE_HISTORY`` to 9 made it fail from the control round on.


Start judgement of the walk engines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engines judge a fence start in the cycle after ``sf_start_valid`` and
apply the taint in that cycle. One deliberate test bug was applied to copies
of the tree, never to the design: ``eng_tainted`` in ``bsw_walk_engine`` was
reduced to the ``eng_taint`` flop, so a covering start reaches ``NOCACHE``
and the walk-cache installs one cycle late. On the copy of commit ae95a63,
``dv/top/test_top_protocol.py``, ``dv/top/test_top_fences.py`` and
``dv/top/test_top_review.py`` all pass, because none places a start in the
cycle before a walk asks to cache a pointer, and the slice pipeline model
does not depend on it either, because rule 2 at the L2 already drops such a
fill. ``dv/top/test_top_taint.py`` was written for that cycle. With the test
bug it fails on the return that meets its start: the old pointer is cached
after the walk cache has been cleared, and the page next to the walked one
answers its old translation on every port after done. The case passes on
the design and on commit 8207dcc, from before the boundary registers, and
its simulation takes about 2 s on the reduced build.

Fence start across the L2 fill
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A covering fence that starts at a slice in a fill's P2 cycle is seen only by
the fill's P3 register (rule 2). ``FenceStartAcrossFill`` in
``dv/top/test_top_fence_timing.py`` places that start at the top level, with
a fence from hart 0 and a miss from hart 1, and memory that answers every
read after 8 cycles. At seed 1 on the reduced build, the calibration rounds
measured the start 3 cycles after the fence is presented and the fill's P2
cycle 11 cycles after the leaf read is released. Each of the 30 rounds
started its fence exactly at its target, so six starts met the fill in its
P2 cycle, one for each form and slice, and the scoreboard checked 165
responses. The simulation takes about 17 s, besides the build of the reduced
top that the other top-level files share.

The case was run twice against the deliberate test bug below, applied to a
copy of the tree and never to the design, on the reduced build at seed 1.
For the second run the copy's testbench raised the simulator's error limit
to 20 (``+verilator+error+limit+20``), so that the case ran to its end.

.. list-table:: Fence start across the L2 fill against a deliberate test bug
   :header-rows: 1
   :widths: 30 15 55

   * - Change on the copy
     - Run
     - Result
   * - ``p3_covered`` takes ``p2_covered`` alone, so a fence that starts in
       the fill's P2 cycle does not count for it
     - As in CI
     - The case stops at 1,256 ns on ``a_twin_l2_rule2`` in slice 0, with a
       fill stamped 3 installed after covering fence 4 started. The log
       shows the first start that met the fill in its P2 cycle one cycle
       earlier, at edge 627 in the round by ASID at target 0.
   * - The same change
     - Error limit 20
     - The case fails. It counts all six starts in the fill's P2 cycle, and
       ``a_twin_l2_rule2`` fails in each of those rounds. In the rounds by
       ASID and by address over a 2 MiB page, ``a_sa_fenced`` or
       ``a_cam_fenced`` also fails, and the miss and the four reads after
       done get the old page, so the scoreboard rejects 20 answers and the
       case reports each of the four rounds. The rounds by address over a
       4 KiB page give the new page, because the fence's probe removes the
       entry once the fill has left P3.

Walk-cache lookups at a fence start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/slice/test_slice_pwc.py`` runs the whole ``bsw_slice`` in the slice
walk testbench (``dv/unit/slice/bsw_slice_walk_tb.v``) with two walk engines,
a 16-row L2 and eight entries in each walk cache. The testbench stands in for
the memory, which answers every read with one beat six cycles after its
address, for the PMA/PMP checker, which allows every check in the next
cycle, and for the L1s and the shootdown unit. It writes four-level page
tables into its own memory image and computes from them the PTE addresses
that each walk must read. Every leaf has A and D set, so an AtomicCompare
fails the case. The L2, MSHR, walk, walk-cache and memory port checkers, the
network and memory contracts and the six slice fence twins are bound.

Each case runs nine rounds, each under a new ASID
(``test_vs_lookup_meets_fence_start``, single-stage Sv48 walks and SFENCE.VMA
by ASID) or a new VMID (``test_gnode_lookup_meets_fence_start``,
G-stage-only Sv48x4 walks and HFENCE.GVMA by VMID). A round walks one page
and expects all four reads. It then walks a second page that shares the table
of one level with the first and expects the walk to start at that table, which
shows that the pointer is cached. The root entry of a third page, which shares
that table too, is then pointed at a new subtree, and the third page's miss is
sent with a covering fence timed to start one cycle before its walk-cache
lookup, in the lookup cycle, or one cycle after it. The rounds cover the
deepest cached pointer at level 2 (from the root entry), level 1 and level 0.
The lookup cycle is taken from ``pwc_lookup_valid`` or ``pwc_glookup_valid``
at the walk-cache port and the start from ``sf_start_valid`` and the number on
``sf_msg``, and the round fails unless they are exactly that far apart.

A lookup made in the start cycle or later must miss every entry that the
fence removes, so every PTE address that the walk presents at the PMA/PMP
port or on AR after its lookup must follow the new tables from the root. Only
a lookup made one cycle before the start may also take the cached table. The
answer must be a RETRY or the new translation, or the old one after a lookup
before the start. After done, a walk of the page must read all four levels of
the new subtree and answer the new translation.

Every fence that removes walk-cache entries is a flash fence, so it finishes
two cycles after its start. The walk of the third page is covered by it and
is abandoned in the cycle after the finish. A walk whose lookup is in the
start cycle presents its first PTE request in that cycle, and the request is
taken as an orphan, checked at the PMA/PMP port and never issued on AXI. That
check is the only sign at the ports of the table the lookup chose, so a
start-cycle round fails if no check follows the lookup. A lookup one cycle
after the start leaves the walk no time for a request, and one cycle before
it gives one check at the cached table. On the design every round was
answered with a RETRY, and the start-cycle rounds were checked at the root
entry. Each case takes about 4 s on its build.

The cases were run against the deliberate test bug below, applied to copies
of the tree and never to the product.

.. list-table:: Walk-cache lookups at a fence start against a deliberate test bug
   :header-rows: 1
   :widths: 30 40 30

   * - Change on the copy
     - Checkers
     - Result
   * - ``hit_live`` in ``bsw_pwc_node`` leaves out ``pwc_valid``, so the
       second cycle of a lookup compared in a start cycle still hits the
       removed entry
     - As bound in the product
     - ``a_twin_pwc_vs_no_hit`` fails in the start-cycle round of the level 2
       pointer, the first one, of ``test_vs_lookup_meets_fence_start`` and
       stops the simulation. ``a_twin_pwc_gnode_no_hit`` fails in the same
       round of ``test_gnode_lookup_meets_fence_start`` when it runs alone.
   * - The same change
     - ``bsw_formal_twin_pwc_fence`` not bound, and each round's failure
       logged instead of ending the case
     - All six start-cycle rounds fail, because the only PTE check of the
       walk is at the cached table of the removed pointer, not at the root
       entry. The twelve rounds one cycle before and after the start pass,
       and no AXI read follows the stale lookup in any round.

The same change had earlier passed ``dv/top/test_top_fences.py``,
``dv/top/test_top_taint.py`` and ``dv/top/test_top_reuse.py``, where the twin
is bound as well. The twin's cover terms for the VS-stage and G-stage
non-leaf arrays are those of the arrays' own fence match, and on the copy
``hit_live`` differs from the design only for an entry that matched a lookup
compared in the cycle that removed it. So by this reasoning those top-level
runs made no lookup in a start cycle that matched an entry the fence removed,
and the twin did not miss one. Such a lookup would not have failed their
scoreboards either, because the walk that takes the removed entry is
abandoned before it issues a read and is answered with a RETRY.

Lost compares with the VS stage Bare
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``GStageCompareLost`` of ``dv/top/test_top_ad.py`` makes the AtomicCompare
of a G-stage leaf lose with vsatp Bare and menvcfg.ADUE set, first with
hgatp Sv39x4 and then with Sv48x4. A 4 KiB leaf is remapped by a store just
ahead of its AtomicCompare and read by a load. A 2 MiB leaf is remapped
between the walk's read of it and its AtomicCompare and written by a store.
A third leaf is made invalid ahead of its AtomicCompare and read at a
nonzero page offset. The first two must be answered from the new PTE, with
A (and D for the store) set on the new value. The third must be a load
guest-page fault at its full GPA, and its PTE must keep the stored value.
For each leaf the case checks that exactly one compare was lost, that the
first two had one more that landed, and that the reads between the lost
compare and the next one (or the answer) are the PTE addresses of every
level from the hgatp root down to the leaf, with no walk cache in between.
The AC_ISSUED and AC_LOST counters must match the memory model. The case
takes about 3 s on the reduced build and passed at seeds 1 to 4.

With the VS stage Bare, the retried walk goes straight to the G-stage root,
so it must start again at the G-stage top level. In the other cases with a
lost compare the walk is single-stage or has a VS stage, and the G-stage
level is set again before each G-stage walk of a nested walk. The leaves
are placed so that their index at their own level names root entry 3,
which stays empty (the case checks it), so a retry that indexed the root at
the leaf's level reads an invalid PTE.

The case was run against the deliberate test bugs below, each applied to a
copy of the tree and never to the product. Each copy changes one statement
of the retry after a lost compare in ``bsw_walk_step`` into an empty
statement. The copies were run with ``CompareLost``, ``GStageCompareLost``
and ``NestedUpdates``, with the checkers as bound in the product, and each
one that ``a_restart_root`` of ``bsw_walk_sva`` stopped was run again with
that assertion reduced to true.

.. list-table:: Retry after a lost compare against deliberate test bugs
   :header-rows: 1
   :widths: 24 38 38

   * - Statement removed
     - Checkers as bound
     - ``a_restart_root`` reduced to true
   * - ``eng_g_level <= eng_g_top``
     - ``a_restart_root`` stops ``GStageCompareLost`` at the first retried
       read, which is root entry 3. ``CompareLost`` passes.
     - All four answers that must come from the new PTE are guest-page
       faults (cause 21 for the loads, 23 for the stores), which the
       scoreboard rejects because no walk over any version of the tables
       gives them. The leaves keep A and D clear and the read check fails.
   * - ``eng_g_table <= eng_s2_root``
     - ``a_restart_root`` stops ``GStageCompareLost``
     - The scoreboard rejects a load guest-page fault
   * - ``eng_bypass <= 1'b1``
     - ``a_restart_root`` stops ``CompareLost``
     - ``GStageCompareLost`` fails the read check in all six walks, because
       the retry reads the leaf alone from a cached pointer. The answers are
       right, and ``CompareLost`` passes.
   * - ``eng_phase_g <= !eng_s1_on``
     - ``a_restart_root`` stops ``CompareLost``
     - The scoreboard rejects the GPA of a nested G-stage fault
   * - ``eng_vs_level``, ``eng_vs_table``
     - ``a_restart_root`` stops ``CompareLost``
     - The scoreboard rejects a load page fault
   * - ``eng_g_final``, ``eng_target_page``, ``eng_target_offset``,
       ``eng_g_looked``
     - All three cases pass
     - Not run. Each register is written again before it is read, or is
       read only while ``eng_bypass`` is set, so the change cannot show at
       the ports.
   * - ``eng_gl_valid``, ``eng_g_rec_valid``
     - All three cases pass
     - Not run. With the walk caches bypassed, every implicit leaf is read
       again before use, and stale fence records can only widen a fence's
       cover (an extra retry, never a stale answer).
   * - ``eng_g_write``, ``eng_global``, ``eng_vs_done``
     - All three cases pass
     - Not run. These can show at the ports, and no test makes them show
       (see the README's known issues)

The last three rows, and the reasoning in the two rows before them, come
from reading ``bsw_walk_step``, not from a proof.

Contracts in the unit testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The L1, network, slice pipeline and memory port testbenches bind the
contracts of their own boundaries with both sides asserted. In a unit testbench the
neighbour is the testbench itself, so the neighbour's side of the contract
checks the stimulus, and a failure there is a testbench fault. The contracts
read the fence numbers from the fence port that the testbench drives, and
the stamps from the misses that the L1 or the testbench presents. In the
slice testbench both come from the testbench's own fence count (the number
of each broadcast and the last acknowledged fence), never from the design.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Testbench
     - Contract and binding
     - Neighbour side checks
   * - L1 (``dv/unit/l1``)
     - ``bsw_contract_l1`` by ``rtl/sva/bsw_bind_contract_l1.sv``, on both
       L1s, as in the top-level tests
     - The model slice's fills and the fence broadcast (NET)
   * - Slice pipeline (``dv/unit/slice``)
     - ``bsw_contract_slice`` by ``dv/unit/slice/bsw_slice_unit_bind.sv``,
       with ``NUM_L1`` 16 and ``NUM_SLICES`` 1
     - The testbench's misses and fence broadcast (NET)
   * - Memory port (``dv/unit/mem``)
     - ``bsw_contract_mem`` by ``dv/unit/mem/bsw_mem_unit_bind.sv``, on
       ``bsw_mem``
     - The AXI subordinate and the PMA/PMP checker (MEM)
   * - Slice walk (``dv/unit/slice``)
     - ``bsw_contract_slice`` by ``dv/unit/slice/bsw_slice_walk_bind.sv``,
       as in the slice pipeline testbench, and ``bsw_contract_mem`` by
       ``rtl/sva/bsw_bind_contract_mem.sv``, on ``bsw_slice``
     - The testbench's misses and fence broadcast (NET), and its AXI
       subordinate and PMA/PMP checker (MEM)
   * - Network (``dv/unit/net``)
     - ``bsw_contract_l1`` on every L1 port, ``bsw_contract_slice`` on
       every slice port and ``bsw_contract_count``, by
       ``dv/unit/net/bsw_net_unit_bind.sv``
     - The testbench's misses and fills, its fence broadcast and
       ``fence_next_seq`` (L1, SLICE, SHOOT)

The slice pipeline testbench has no memory port, because it stands in for
the walk unit at the walk request and result ports, so the memory contract
is bound to the memory port testbench instead. The slice testbench sends
misses to addresses of every home, so its contract instance describes a
cluster of one slice, where every miss is home. The two limits that depend
on ``NUM_SLICES`` (see `Network proof`_) are therefore checked at their
one-slice values, two fences looser than on the reduced build. The window
around the miss's stamp (77 fences behind, four ahead of the last
broadcast) does not depend on it. The fence contract needs the shootdown unit and a
fence target and is bound in the top-level tests only. The count contract
is bound in the top-level tests and in the network testbench, whose fence
broadcast stands in for the shootdown unit.

Binding the slice contract found two testbench faults, both fixed in the
testbench.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Property and case
     - Fault
     - Fix
   * - ``p_miss_age`` in ``test_miss_ahead``
     - A miss stamped with a fence was presented before that fence had been
       broadcast, so its stamp was ahead of the last broadcast. An L1
       applies a fence only after it has been broadcast.
     - A miss waits until the fence of its number has been broadcast. In
       the rounds without a wait the miss reaches the slice one cycle later,
       still before the fence finishes there.
   * - ``p_miss_fresh`` in ``test_coalesce``
     - A miss answered with a retry was resent in the cycle in which its
       fill was taken, while its ID was still open at the slice.
     - The retried miss is resent from the next cycle.

To check that the widened fill window is now checked in simulation, a
deliberate test bug was applied to copies of the tree, never to the design,
and ``test_join_waiting_result`` was run on each copy with the contract
bound.

.. list-table:: Fill window against deliberate test bugs
   :header-rows: 1
   :widths: 45 55

   * - Change on the copy
     - Result
   * - In ``bsw_mshr``, every miss answered from a walk result that it
       joined carries its own stamp less 78 instead of the result's stamp
     - ``p_fill_count`` fails in the first round (one fence of another
       ASID), on the joined miss's fill five cycles after the join, and the
       simulation stops. The testbench's stamp check also rejects the
       answer in that cycle, because no walk result carries its stamp.
   * - The same with its own stamp less 77, the widest lag that the window
       allows
     - The contract passes. The testbench's stamp check rejects the answer,
       and the case fails on its join check.

Network testbench
~~~~~~~~~~~~~~~~~

``dv/unit/net/test_net.py`` drives ``bsw_net`` through the wrapper
``dv/unit/net/bsw_net_unit_tb.v`` and stands in for every L1, every slice and
the fence broadcast. Each L1 stand-in has four miss slots and reuses a slot
only after its fill has arrived, and puts the fold of each miss's VPN in its
``HOME`` field, as an L1 does. Each slice stand-in raises ``miss_ready`` at
random or as a case forces it, and answers each miss it takes with one fill
after a random delay, with random payload and a count inside the window of
``p_fill_count``. A directed case can also hold a slice's fills and release
them in a chosen L1 order, and set each count to the miss's stamp, to the
last number broadcast or to four fences ahead of it. The fence broadcast
numbers fences from 1, drives ``fence_next_seq`` one past the last, and holds
fences while ``miss_aged`` was high in the current or either of the two
cycles before, or while a further fence would leave an open miss more than 71
fences behind, or past a limit that a case sets. The seed comes from
``BSW_SEED`` as in the other unit testbenches, the clock of the network is
held until reset has been asserted, and each case stops with an error after
20,000 cycles.

The model in ``dv/unit/net/net_model.py`` is written from the interface
specification (Answer bound, Sequence-number limit and Reset) and from the
design document ("Cluster units", Miss and fill network and Stamp age).
Because ``miss_ready`` is low exactly while its skid register is full, the
model reads from the ready of the next cycle whether each miss that was
handed over won its arbiter, and from that knows the contents of every skid
register and slice buffer. On the fill side it keeps each slice's two-entry
fill buffer in handover order and does not infer the winner of an L1's round
robin. Instead it matches each fill presented to an L1 with a head of the
cycle before that is addressed to that L1, and accepts any winner that the
rules below allow. It then checks these rules in every cycle:

* Every miss handed over carries the model's own XOR fold of VPN bits 37
  to 9 in its ``HOME`` field.
* Every miss is taken by the slice of that fold, exactly once and
  unchanged, and every fill reaches the L1 named by bits 5 to 2 of its ID
  exactly once and unchanged.
* The misses of one L1 to one slice arrive in handover order, a slice is
  presented the oldest entry of its buffer, and the fills of one slice leave
  in handover order, each from the head of its fill buffer.
* ``miss_ready`` falls only in the cycle after a handover that lost, at most
  one miss enters a slice buffer per cycle and none past two entries, and a
  buffer with room takes one of its candidates.
* Every L1 that has a fill buffer head addressed to it in a cycle is
  presented one of those heads in the next cycle.
* ``fill_ready`` is high in every cycle in which the fill buffer holds fewer
  than two fills, and low in every cycle in which it holds two and the head
  does not leave. No fill is handed over into a buffer without room.
* No waiting miss or fill head loses its round robin twice to the same L1 or
  slice.
* A miss that enters an empty buffer is presented to the slice
  ``MISS_MIN_DELAY`` cycles after its handover, and a miss is taken by its
  slice within ``NUM_L1 + MISS_WAIT_EXTRA`` cycles while the slice's
  ``miss_ready`` stays high.
* A fill is presented to its L1 at least ``FILL_MIN_DELAY`` and at most
  ``FILL_WAIT_FACTOR * NUM_SLICES`` cycles after its handover, and at most
  ``NUM_SLICES`` cycles after it reaches the head of its fill buffer.
* ``miss_aged`` in each cycle is the OR, over the state of ``AGED_DELAY``
  cycles before, of two compares with the ``fence_next_seq`` of the cycle
  before that state, or ``SEQ_RESET`` in the first cycle after reset. A
  miss presented by an L1, in a skid register or in either entry of a
  slice buffer counts when its stamp is more than 64 behind that number. A
  fill in either entry of a fill buffer counts when its count is 64 to 127
  behind that number less one, so a count ahead of the last number
  broadcast never counts.
* Every ready and valid output, and ``miss_aged``, is low in reset and in
  the first cycle after it, and the readies are high in the second cycle.

The latency figures are constants at the top of the model, so that a change
of the specification changes only them.

.. list-table:: Latency constants of the network model
   :header-rows: 1
   :widths: 22 8 70

   * - Constant
     - Value
     - Source
   * - ``FILL_MIN_DELAY``
     - 2
     - The interface specification (Answer bound): a fill is presented to
       its L1 two cycles after the slice hands it over when no other slice
       sends a fill to that L1, and the path without waiting counts one of
       the two cycles in the fill buffer
   * - ``FILL_WAIT_FACTOR``
     - 2
     - The interface specification (Answer bound): a fill is presented at
       most ``2 * NUM_SLICES`` cycles after the handover
   * - ``FILL_BUFFER_DEPTH``
     - 2
     - The design document (Miss and fill network): the two-entry fill
       buffer of each slice
   * - ``MISS_MIN_DELAY``
     - 1
     - The path without waiting (Answer bound, "network 1"), and the design
       document: a miss that wins into a buffer with room reaches the slice
       one cycle after the L1 presents it
   * - ``MISS_WAIT_EXTRA``
     - 1
     - The interface specification (Answer bound): a miss is taken by its
       home slice at most ``L + 1`` cycles after the handover while the
       slice's ``miss_ready`` is high
   * - ``AGED_DELAY``
     - 2
     - The design document (Stamp age): the network registers the aged flag
       of each L1 port and buffer before the OR that drives ``miss_aged``
   * - ``SEQ_RESET``
     - 1
     - The design document (Stamp age): the network compares with its
       register of ``fence_next_seq``, which reset sets to the first fence
       number

The directed cases add their own checks, listed below.

.. list-table:: Directed checks of the network testbench
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus and check
   * - ``test_home_fold``
     - Compares the slice of each VPN bit alone, and of random VPNs, with a
       fold computed bit by bit apart from the model. The stand-in L1 sends
       each of them with the model's fold in its ``HOME`` field, so the case
       checks both folds and the routing by the field.
   * - ``test_miss_collision``
     - Requires every L1's miss to one ready slice to be taken in
       ``NUM_L1`` consecutive cycles.
   * - ``test_fill_latency``
     - Sends one fill at a time for every L1 and slice, and requires the
       worst wait to be ``FILL_MIN_DELAY``.
   * - ``test_fill_collision``
     - Has two to ``NUM_SLICES`` slices present one fill each to one L1 in
       the same cycle, and requires the worst wait to be
       ``FILL_MIN_DELAY + NUM_SLICES - 1``, because the L1 takes one head
       per cycle.
   * - ``test_fill_buffer_full``
     - Holds one fill of a target L1 and one of each of three other L1s in
       every slice, then releases every slice in one cycle with the target
       L1's fill first. The heads that lose the target L1 fill their buffers
       with the next fill. At least ``NUM_SLICES - 1`` slices must drop
       ``fill_ready``, and each must raise it again. Eight rounds.
   * - ``test_fill_order_bound``
     - Slice 0 streams fills back to back to the four L1s that the other
       slices stream to, one cycle after them, in six random rounds. Four
       timed rounds follow. Slice 0 first wins L1s *a* and *b* alone, so it
       has the lowest priority at both under round robin. Then it sends a
       fill to *a* and one to *b* back to back, every other slice sends one
       to *a* in the same cycle, and every other slice sends one to *b*
       ``NUM_SLICES`` cycles later, when the second fill of slice 0 reaches
       its head. Per-slice order and the bound are checked from the port
       samples apart from the model, and each timed round must reach
       ``2 * NUM_SLICES``.
   * - ``test_aged_fill_buffer``
     - Holds a fill in slice 0's fill buffer for at least two cycles
       behind a head that loses its L1 to every other slice, in five
       rounds. With no fences, a count 63 behind the last broadcast must
       leave ``miss_aged`` low and one 64 behind must raise it. With one
       fence per cycle, the count enters the buffer 63 behind the number
       that the network compares with (the ``fence_next_seq`` of the cycle
       before) and must raise the flag only after it crosses 64 there. A
       count four ahead of the last broadcast must leave the flag low.
   * - ``test_outputs_from_flops``
     - Drives random values on every input for part of each cycle and
       requires every output to stay unchanged.
   * - ``test_aged_presented``
     - Presents misses 63, 64, 65 and 71 fences behind the last broadcast.
   * - ``test_aged_waiting``
     - Holds misses in the skid registers and a slice buffer while fences
       are broadcast in every cycle until the flag rises, then drains them.

The file runs every case at 16 L1s and 4 slices (``test_net_unit_full``)
and at 4 L1s and 2 slices (``test_net_unit_small``). The L1, slice and count
contracts are bound with both sides asserted (see `Contracts in the unit
testbenches`_), together with ``bsw_net_sva``, ``bsw_formal_twin_net`` and
the network's stamp age checks. Both sizes pass all 15 cases at the default
seed. In one run of each with coverage on, on a shared machine at low
priority, the cases took 60 s and 9 s of simulation.

The model leaves four things open. Whether a full slice buffer that its
slice empties in the same cycle takes a new miss is not stated, so the
model accepts either. The design document says that ``fill_ready`` is high
while the fill buffer "will have room for a fill in the next cycle", which
does not settle a cycle in which both entries are held and the head leaves,
so the model accepts either level there. In every run above the design held
``fill_ready`` low in such cycles. The timed rounds of
``test_fill_order_bound`` and ``test_aged_fill_buffer`` rely on the usual
round robin, in which the last winner has the lowest priority, because the
specification states only that a head loses at most once to each other
slice. No stamp ahead of ``fence_next_seq`` is driven, because none can
reach the network. Sizes with one or eight slices, and L1 counts other than
4 and 16, are not run.

To show that the testbench finds faults, deliberate test bugs were applied
to copies of the tree, one at a time and never to the design. Each copy ran
the whole file at 4 L1s and 2 slices (``test_net_unit_small``, seed 12345,
coverage off) twice: as shipped, and with every checker left out of the
copy's build, so that the model alone judges it. With the checkers bound,
the first failing assertion stops the simulation, and every case after it
fails without running. The first five rows were run on the design before
the fill buffer, with the twelve cases that the file had then, and the fill
skid register of the second row was replaced by the fill buffer. The last
three rows were run on the design with the fill buffer and the 15 cases
above.

.. list-table:: Network testbench against deliberate test bugs
   :header-rows: 1
   :widths: 28 36 36

   * - Change on the copy
     - With the checkers
     - Model alone
   * - The home fold leaves out VPN bit 37 (``b < FOLD_BITS - 1``)
     - ``test_reset_first_cycle`` fails. The model reports slice 0
       presented miss ID 0x2 while its oldest buffer entry is ID 0x4, and
       ``p_miss_home`` of ``bsw_contract_slice`` stops the simulation at
       21 ns.
     - All 12 cases fail. In ``test_home_fold`` the miss with only bit 37
       set (VPN 0x2000000000) reaches slice 0 instead of slice 1, which both
       the model and the case's own fold report.
   * - A fill that loses its L1's round robin is not kept in the fill skid
       register, so it is dropped when two slices collide
     - ``a_fill_count`` of ``bsw_net_sva`` (fills lost or invented) stops
       the simulation at 59 ns, in ``test_reset_first_cycle``.
     - ``test_reset_first_cycle``, ``test_fill_collision``,
       ``test_random_traffic``, ``test_outputs_from_flops`` and
       ``test_reset_mid_traffic`` fail, each on a fill that won its L1 by
       the ready of its slice and was not presented a cycle later. The
       cases without collisions pass.
   * - A skid register that wins stays full for one more cycle, so its
       miss is offered twice
     - ``test_reset_first_cycle`` fails. The model reports ``miss_ready``
       of L1 2 falling without a handover, and ``p_miss_fresh`` of
       ``bsw_contract_slice`` stops the simulation at 43 ns.
     - Eight cases fail, among them ``test_miss_collision``,
       ``test_miss_backpressure``, ``test_random_traffic`` and
       ``test_aged_waiting``, on a ready that fell without a handover, a
       slice presented a miss that is not its oldest entry, or a buffer
       with room that took no candidate.
   * - ``miss_ready`` of each L1 is computed from the candidate of the
       next L1
     - ``test_reset_first_cycle`` fails on a slice presented a miss that is
       not its oldest entry, and ``a_miss_count`` of ``bsw_net_sva``
       (misses lost or invented) stops the simulation at 61 ns.
     - Eight cases fail, among them ``test_miss_collision``,
       ``test_random_traffic`` and ``test_outputs_from_flops``, on a slice
       presented the wrong miss or a ready that fell without a handover.
   * - A presented miss is aged at 64 behind ``fence_next_seq`` instead of
       more than 64 (``>=`` for ``>``)
     - ``test_aged_presented`` fails on the miss 63 fences behind the last
       broadcast, with ``miss_aged`` 1 where 0 is expected, and
       ``a_twin_net_aged`` of ``bsw_formal_twin_net`` stops the simulation,
       so ``test_aged_waiting`` and ``test_reset_mid_traffic`` fail without
       running.
     - ``test_aged_presented`` and ``test_aged_waiting`` fail on the same
       rule. ``test_random_traffic`` passes, because only a miss presented
       exactly 63 fences behind the last broadcast shows the change, and
       the skid and buffer compares are untouched.
   * - ``fill_ready`` of a slice is never dropped when the second entry
       of its fill buffer fills, so a third fill is handed over into a
       full buffer
     - ``a_fill_ready_room`` of ``bsw_net_sva`` stops the simulation at
       123 ns, in ``test_reset_first_cycle``, and all 15 cases fail.
     - Six cases fail: ``test_reset_first_cycle``,
       ``test_fill_buffer_full``, ``test_fill_order_bound`` (on the
       watchdog), ``test_random_traffic``, ``test_outputs_from_flops`` and
       ``test_reset_mid_traffic``. In the first case the model reports an
       L1 that took none of the fill heads addressed to it, then a fill
       past its bound, ``fill_ready`` high with both entries held and the
       head not leaving, and a fill handed over into a buffer that holds
       two. The cases whose fill buffers never fill pass.
   * - The read pointer of each fill buffer stops toggling once it reaches
       the second entry, so after the first wrap every head is taken from
       the second entry
     - ``test_reset_first_cycle`` fails. The model reports L1 0 presented
       fill ID 0x2 that no fill buffer head held, and ``p_fill_open`` of
       ``bsw_contract_l1`` stops the simulation at 37 ns.
     - All 15 cases fail. In the first case the model reports, from cycle
       18 on, a fill that no fill buffer head held and a head that its L1
       never took. The cases end with L1s still waiting for fills after the
       drain, and ``test_fill_order_bound`` on the watchdog.
   * - The aged compare of each fill buffer leaves out the second entry
     - The first nine cases pass. ``test_aged_fill_buffer`` fails in its
       second round, the fill 64 behind, with ``miss_aged`` 0 where the
       model expects 1 for the fill held in slice 0's buffer, and
       ``a_twin_net_aged`` of ``bsw_formal_twin_net`` stops the simulation
       at 6,047 ns.
     - ``test_aged_fill_buffer``, ``test_random_traffic`` and
       ``test_aged_waiting`` fail, each with ``miss_aged`` 0 where an aged
       fill in a fill buffer is expected. ``test_aged_fill_buffer`` also
       fails its own check that a fill 64 behind raises the flag.

Carried home slice against deliberate test bugs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The home slice is folded in the L1 and checked at its boundary, so two
deliberate test bugs were applied to copies of the tree, one at a time and
never to the design. The first flips bit 0 of the ``HOME`` field as the L1's
miss register is loaded (``req[BSW_L1_RQ_HOME_LSB+:BSW_HOME_W] ^ 3'd1`` in
``miss_pack`` of ``bsw_l1_slots.v``), so every miss names a wrong slice. The
copy ran ``dv/unit/l1/test_l1.py`` (seed 8, coverage off) and the ``l1
stale`` proof. The second leaves the RTL alone and has the network
testbench's stand-in L1s send the model's fold with bit 0 flipped. That copy
ran ``test_net_unit_small`` (seed 12345, coverage off) as shipped, and again
with every checker left out of its build, so that the model alone judges it.

.. list-table:: Carried home slice against deliberate test bugs
   :header-rows: 1
   :widths: 26 37 37

   * - Change on the copy
     - With the checkers
     - Without them
   * - The L1 flips bit 0 of the home slice of every miss
     - In ``first_cycle_and_hit_latency`` both L1s report a miss whose
       home slice differs from the testbench's fold at 44 ns (VPN 0xf0cc
       carries 1 where the two-slice fold gives 0), and ``p_miss_home`` of
       ``bsw_contract_l1`` stops the simulation at 45 ns, so all 14 cases
       fail. ``l1 stale`` does not pass: its induction step fails on
       ``p_miss_home`` and its basecase, three steps deep, ends before the
       first miss, so the task ends UNKNOWN.
     - Not run
   * - The network testbench sends every miss with bit 0 of its home slice
       flipped
     - ``p_miss_home`` of the L1 contract on L1 port 0, the side that checks
       the stimulus, stops the simulation at 11 ns in
       ``test_reset_first_cycle``, and every case fails.
     - All 15 cases fail. The first error is the model's: L1 0 handed over
       miss ID 0x0 with home slice 0 where the fold of its VPN gives 1.
       The misses then reach the wrong slice, which the model reports as
       lost or misrouted, and ``test_home_fold`` reports VPN 0x1 at slice 1
       where its own fold gives 0.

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
     - Cross of mode and outcome, without the pairs that cannot occur (see
       below)
   * - ``top.fence.kind``
     - The eight fence types
   * - ``top.fence.operands``
     - rs1 and rs2 each given or ``x0``
   * - ``top.fence.broadcast``
     - BCAST_EN bit of the issuing hart clear or set
   * - ``top.fence.virt``
     - ``fence_virt`` 0 or 1
   * - ``top.fence.kind_x_operands``
     - Cross of fence type and operands, without operands for SFENCE.W.INVAL
       and SFENCE.INVAL.IR
   * - ``top.context.write``
     - satp, vsatp, hgatp, menvcfg, henvcfg
   * - ``top.context.mode``
     - Mode field Bare, Sv39 and Sv48 (Sv39x4 and Sv48x4 for hgatp)
   * - ``top.reset.with_traffic``
     - Reset with the block idle or busy
   * - ``top.ad.update``
     - single, vs, g-final, g-implicit-read, g-implicit-write
   * - ``top.ad.bits``
     - a, ad, d
   * - ``top.ad.stage_x_bits``
     - Cross of the two above, without the bins that cannot occur
       (implicit-read ad and d, implicit-write a)
   * - ``top.ad.compare``
     - landed, lost, R first, B first, same cycle
   * - ``top.ad.fault``
     - PMA/PMP denial, SLVERR on R, SLVERR on B, DECERR on R, DECERR on B,
       guest-page fault on the implicit write

The crosses leave out the bins that the architecture rules out, so that an
unhit bin always names a case that a test still has to reach. A page fault
needs a single-stage or VS-stage walk and a guest-page fault needs a G-stage
walk. Bare mode therefore has neither, the V 0 and VS-stage-only modes have
no guest-page fault, and the G-stage-only modes have no page fault.
SFENCE.W.INVAL and SFENCE.INVAL.IR take no operands ("Svinval Extension for
Fine-Grained Address-Translation Cache Invalidation"), so only their ``x0,x0``
form is counted. Access faults stay in every mode, because a Bare address
above 56 bits and a denied or failed PTE read give one.

The bound checkers also hold ``cover property`` statements for the corner
cases below. Verilator counts them through ``--coverage-user``, and a
property is hit when any instance of its checker hits it, in a unit test or
at the top level.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Property
     - Checker
     - Case
   * - ``c_fence_at_walk_fill``
     - ``bsw_l2_sva``
     - A fence reaches the L2 in the cycle a walk result is taken from the
       MSHR
   * - ``c_napot_over_lookup``
     - ``bsw_l2_sva``
     - A NAPOT install takes the P0 slot while a new miss waits
   * - ``c_look_due``
     - ``bsw_l2_sva``
     - A fill waits at the head of the fill queue while ``look_due`` holds
       the slot for a lookup
   * - ``c_fence_over_ac``
     - ``bsw_shoot_sva``
     - A fence is accepted while an AtomicCompare waits for ``ac_hold`` to
       drop
   * - ``c_ac_lost``
     - ``bsw_walk_sva``
     - An AtomicCompare loses and the walk restarts
   * - ``c_implicit_guest_fault``
     - ``bsw_top_sva``
     - A response carries a guest-page fault on an implicit VS-stage PTE
       access
   * - ``c_slots_full_replay``
     - ``bsw_l1_sva``
     - Every L1 miss slot is busy and the replay register holds a request
   * - ``c_full``
     - ``bsw_mshr_sva``
     - Every MSHR entry is in use
   * - ``c_reset_busy``
     - ``bsw_top_sva``
     - Reset is asserted while an L1 has a request outstanding
   * - ``c_waiters_woken``
     - ``bsw_mshr_sva``
     - A walk result is taken for a leader with at least one joined miss,
       so the waiters are woken together
   * - ``c_held_fenced``
     - ``bsw_mshr_sva``
     - A fence of a leader's context finishes while the leader's walk
       result is shown and waits to be taken
   * - ``c_addr_fence_walk``
     - ``bsw_walk_engine_sva``
     - A by-address fence finishes while it covers a walk that has not
       reached its result, and the engine abandons the walk
   * - ``c_rsp_load_finish``
     - ``bsw_walk_sva``
     - A walk result is loaded into the output register in the cycle in
       which the engines judge a fence finish
   * - ``c_rsp_load_abandon``
     - ``bsw_walk_sva``
     - The engine whose result is loaded is abandoned in the load cycle
   * - ``c_rsp_held_finish``
     - ``bsw_walk_sva``
     - A fence finish is judged while a result waits in the output register
       with ``walk_rsp_ready`` low
   * - ``c_rsp_taken_finish``
     - ``bsw_walk_sva``
     - A fence finish is judged in the cycle the MSHR takes a result from the
       output register
   * - ``c_rsp_back_to_back``
     - ``bsw_walk_sva``
     - The output register is loaded in the cycle its result is taken
   * - ``c_orphan_read``
     - ``bsw_mem_sva``
     - The R beat of a read whose walk was abandoned returns and is dropped
   * - ``c_aged_hold``
     - ``bsw_shoot_sva``
     - A fence is presented while the aged hold is raised
   * - ``c_napot_after_fill``
     - ``bsw_l2_sva``
     - A 4 KiB fill of a NAPOT range reaches P3 one cycle before the install
       of the range
   * - ``c_napot_range_collision``
     - ``bsw_l2_sva``
     - A NAPOT install's range clear removes a 4 KiB entry that does not
       overlap it, by a collision of the range hash and the context hashes
   * - ``c_fill_past_history``
     - ``bsw_l2_sva``
     - A fill reaches P1 more than 8 fences behind the slice's started count,
       so the short forms of old fences judge it
   * - ``c_twin_top_fence``
     - ``bsw_formal_twin_top``
     - A covered request of the fence twin's round is answered, without a
       fault, after the chosen fence's done (see `Simulation twins`_)

In the last run, ``dv/top/test_top_traffic.py`` (CoalescedMisses) hit
``c_waiters_woken``, ``dv/top/test_top_review.py`` hit
``c_addr_fence_walk`` and ``c_orphan_read``, and the memory port unit test
also hit ``c_orphan_read``. ``dv/unit/slice/test_slice_range.py`` hits
``c_napot_after_fill``, ``c_napot_range_collision`` and
``c_fill_past_history``, which the join case of
``dv/unit/slice/test_slice.py`` also hits. The no-join case of that file
hits ``c_held_fenced``.
Of the output-register properties, ``dv/top/test_top_fences.py`` hits
``c_rsp_load_finish``, ``c_rsp_load_abandon`` and ``c_rsp_back_to_back``.
``dv/top/test_top_walk_result.py`` hits ``c_rsp_load_finish``,
``c_rsp_held_finish`` and ``c_rsp_taken_finish``.
On the RTL with the
walk unit's output register, ``c_fence_at_walk_fill`` was hit by
``dv/top/test_top_hyper.py`` (GuestRewriteSv39, GuestRewriteSv48,
GuestRewriteAdue, GuestRewriteReset and HotPageRewrite),
``dv/top/test_top_walk_result.py`` and, once, by FenceSweepAcrossWalk of
``dv/top/test_top_fences.py``.

At seed 1, ``dv/top/test_top_gvma.py`` reaches the nested mode with a PA
and with load and store page faults and guest-page faults, and HFENCE.GVMA
with every operand form. Its fence cases hit ``c_held_fenced``,
``c_addr_fence_walk``, ``c_orphan_read`` and ``c_rsp_held_finish``, and
``MixedGuestFencesSv39`` also hits ``c_fence_at_walk_fill``,
``c_rsp_load_finish`` and ``c_rsp_taken_finish``. ``FaultsNeverCachedSv39``
hits ``c_implicit_guest_fault``.
In ``dv/top/test_top_hashed.py``, every case hits ``c_full``, and
``WaitingResultBehindFences`` also hits ``c_rsp_held_finish``,
``c_rsp_load_finish``, ``c_rsp_taken_finish``, ``c_fence_at_walk_fill``
and ``c_waiters_woken``, but not ``c_fill_past_history``, because no walk
result fell more than eight fences behind its slice.

Answer bound of the checkers
----------------------------

``bsw_l1_sva``, ``bsw_l2_sva`` and ``bsw_top_sva`` compute their answer bound
from the formula of the interface specification ("Answer bound"), with the
cluster size of the build they are bound in and the environment limits of
the testbench. ``bsw_top`` passes ``NUM_HARTS`` and ``NUM_WALK`` down to each
L1 and slice for this. The function is in ``rtl/include/bsw_bound.vh``.
``Q`` is the build's ``MSHR_ENTRIES`` in the top-level checker only. Neither
``bsw_l1`` nor ``bsw_l2`` has the MSHR size, so their checkers take 16, the
largest size that the 4-bit MSHR index of a walk request can name
(``1 << BSW_WREQ_MSHR_W``). The bound grows with ``Q``, so their figure is
never below the bound of the build, and on a build with a smaller MSHR it is
looser than the top-level checker's.

The system limits are not constants of the checkers. Each checker starts
from the figures below, those of the targets, and raises a limit to the
longest it has seen in the run. A hold, access or fence that is still open
counts with its age so far, so a long wait of the system raises the bound
while it lasts. A request that is never answered while the system keeps
answering still fails, because the measured limits then stop growing.

.. list-table:: Least figures of the limits
   :header-rows: 1
   :widths: 40 20

   * - Limit
     - Value
   * - PTE read latency ``Lr`` and AtomicCompare latency ``La``
     - 120 cycles
   * - PMA/PMP check latency ``Lp``
     - 8 cycles
   * - Core stall of a presented response ``S``
     - 16 cycles
   * - Fence latency ``D``
     - 128 cycles
   * - Lost AtomicCompares ``C``
     - 0

.. list-table:: Limits measured in the run
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Measures
   * - ``bsw_top_sva``
     - ``S``, the longest time any port presents a response with
       ``trsp_ready`` low. ``Lr``, from the first ``arvalid`` to the R beat.
       ``La``, from the first ``awvalid`` to the later of B and R. ``Lp``,
       from the first ``pmp_req_valid`` to its response, in request order.
       ``D``, from acceptance to done, every cycle counted. ``C``, the
       AtomicCompares of any slice whose OKAY R beat differs from the compare
       value, since the request's acceptance
   * - ``bsw_formal_twin_top``
     - ``S``, the walk time and the lost compares of ``bsw_top_sva``,
       connected in its bind
   * - ``bsw_l1_sva``
     - ``S`` at its own port, and as the walk time the longest round trip of
       its misses, from handover to the fill of the slot
   * - ``bsw_l2_sva``
     - As the walk time, the longest stay of a miss in the MSHR, from
       allocation to the MSHR's answer. It keeps ``S`` at 16 and stops its
       ages while a presented answer is not taken

A round trip and an MSHR stay each hold a whole walk, so they stand in for
the walk time. Neither checker can tell a slow memory from an answer lost
below it, so misses lost in the network or a slice are caught by the
top-level checker.

The fence check of ``bsw_top_sva`` (``FENCE_BOUND``) does not count the
cycles with the aged hold raised or an AtomicCompare outstanding at any AXI
port, nor those in which a core has held a presented response for more than
16 cycles. ``a_ac_wait`` of
``bsw_shoot_sva`` does not count the cycles with an AtomicCompare
outstanding on any slice, and allows ``(4 * NUM_HARTS + 4) * D + 64``
cycles. ``dv/top/test_top_limits.py`` hits ``c_fence_behind_stall`` and
``c_ac_behind_ac``, and ``dv/top/test_top_bounds_aged_atomic.py`` hits
``c_fence_behind_atomic``.

At the least figures one walk attempt takes at most 8,832 cycles. Every checker uses the
bound of a request that first waits for a miss slot of its L1, because it
cannot tell which requests did. The top-level checker counts to
``trsp_valid``, as the formula does. The L1 checker keeps an ID open until
its response is taken, so it adds one core stall. The L2 checker counts from
the slice's acceptance of a miss to the acceptance of its answer. A miss is
one attempt of a request and is answered before the request is, so the
request bound is used for it.

.. list-table:: Answer bound by build, at the least figures
   :header-rows: 1
   :widths: 30 10 10 10 14 13 13

   * - Build
     - ``NUM_HARTS``
     - ``NUM_WALK``
     - ``MSHR_ENTRIES``
     - Top checker
     - L2 checker
     - L1 checker
   * - Full configuration
     - 8
     - 4
     - 16
     - 11,619,492
     - 11,619,492
     - 11,619,508
   * - Reduced build of the top-level tests
     - 2
     - 2
     - 8
     - 4,817,988
     - 7,220,292
     - 7,220,308
   * - ``bsw_top_formal``
     - 1
     - 1
     - 2
     - 3,684,404
     - 10,114,100
     - 10,114,116

The L1 and slice unit testbenches leave ``NUM_HARTS`` and ``NUM_WALK`` at
their defaults, which are those of the full configuration, so their checkers
use the bound of the full configuration. Their arrays are smaller (8 and 48
L1 entries, and an L2 of 16 rows of 4 ways with 8 CAM entries and a 4-entry
MSHR in the slice testbench).

Answers that collide at the L1s
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CollidingAnswers`` in ``dv/top/test_top_answer.py`` runs on the full-size
build and measures the answer row of the interface specification (Answer
bound) at the ports and the observation wires of ``bsw_tb_top``. It maps 96
stream pages in 2 MiB regions that cover all four slices and walks each once.
Every hart runs the same table under one ASID, so the case first sets SPACE
to 0 for every hart. Left at its reset value, SPACE gives each hart its own
space, and a page walked by one hart then misses the L2 for the other seven,
whose misses do not join its walk either. All 16 ports then issue reads to
random stream pages, and the case reads L2_HITS and L2_MISSES to check that
every slice hits and none misses in the first 200 cycles of the stream.

While the stream runs, all 16 ports read one fresh page of one slice, in
four rounds, one per slice. A fifth round reads one fresh page of every slice
at once, so that the answers of four walks meet at the same L1s. The leaf
read of each walk is held until the MSHR has taken the miss of every L1
(``obs_mshr_alloc`` with the miss ID in ``obs_p3_id``), or for 1,000 cycles.
These 16 misses are the waiters of the walk, and the case requires all of
them and exactly one walk of the page.

The walk's end is the first cycle in which its result is shown at the walk
unit's output (``obs_walk_rsp_valid`` with the walk's MSHR entry). The case
follows every fill that the home slice hands to the network during the
round, in order, to the cycle in which its L1 is shown it. A fill that does
not lose at the head of the fill buffer is shown two cycles after its
handover, or one cycle after the fill ahead of it in the same buffer,
whichever is later. Any later cycle counts as lost at the head, to a head of
another slice addressed to the same L1.

.. list-table:: Checks of each walk
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Bound
     - Source of the bound
   * - Handover to L1 of each waiter's fill
     - 8 cycles
     - ``2 * NUM_SLICES``, interface specification (Answer bound)
   * - Walk's end to the last ``trsp_valid`` of a waiter
     - 307 cycles
     - Path after the walk 9 (walk end to answer 4, answer to L1 fill 2,
       fill to ``trsp_valid`` 3), the answer row 292 and the L1's earlier
       fills 6
   * - Waiters' fills that lost at the head, over all rounds
     - at least 1
     - Shows that the fills collided

A figure outside its bound fails the case. The case writes an ``ANSWER``
line to the measured targets. The figures below come from runs of
``dv/top/test_top_answer.py`` alone, which ``make test`` includes.

.. list-table:: Colliding answers, full configuration
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Seed 1
     - Seed 2
     - Seed 3
   * - Last response after the walk's end (bound 307)
     - 44
     - 41
     - 41
   * - Longest handover of a waiter's fill (bound 8)
     - 5
     - 5
     - 6
   * - Waiters' fills that took more than 2 cycles
     - 32 of 128
     - 27 of 128
     - 25 of 128
   * - Waiters' fills that lost at the head
     - 17 of 128
     - 17 of 128
     - 13 of 128

The case takes about 35 seconds once the full-size model is built. The
build is shared with ``dv/top/test_top_targets.py`` and takes five to ten
minutes on its own.

Note that the answers stay far inside the row. The stream keeps the other
slices' fills colliding with the waiters' fills, but it does not build the
worst case that the row counts, in which the answer engine is running
another pass when the result is shown and a full response queue alternates
with every MSHR answer. The case shows that collisions happen and that the
answers of one walk survive them. It does not show that the row is tight.

L2 intake buffer
----------------

``miss_ready`` of the L2, and so of the slice, is a flop in front of a
two-entry intake buffer. A miss that waits there has been accepted by the
slice but not yet looked up. The cases of ``test_slice_intake.py`` hold
misses in the buffer and check the result against the slice model. Which
miss waits in the buffer is established from the testbench's own acceptance
record and the P1 register of ``bsw_l2``: a miss waits while it has been
accepted and has not entered P1.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Stimulus and expected result
   * - ``test_intake_behind_fills_and_probes``
     - Eight rounds of four walks (three 4 KiB pages and one 2 MiB page)
       that end together, with three hits queued at the port in every cycle
       and three by-address fences of another ASID whose probes take P0
       among the fills. The case fails unless P0 goes to a fill and to a
       probe in cycles in which the intake holds two misses (21 and 5 times
       at seed 81). Every miss must enter P1 in the order in which the
       testbench saw it accepted, and every answer must match the model.
   * - ``test_intake_fence_while_waiting``
     - Answers are held until a hit stays in the intake, then a miss to a
       page in the L2 is queued behind it, the page is remapped and a
       covering fence is sent. The answers are released in the cycle in
       which the fence starts at the slice, or only after it is
       acknowledged, for SFENCE.VMA by ASID, by address, by address and
       ASID, and of everything. The miss must be retried when the model's
       rule 3 retries it, and otherwise answered with the new translation,
       or with the old one only if it is stamped before the fence. After
       the acknowledgment only the new translation is correct.
   * - ``test_intake_reset_holding_miss``
     - Reset is asserted for three cycles with two misses in the intake, and
       a miss is presented in the first cycle after reset. ``miss_ready``
       must be low in reset and in that cycle, the miss must be taken in the
       second cycle and answered from a walk, and no miss accepted before
       reset may be answered after it (the new testbench leaves their IDs
       unused, so such an answer has no open miss).

The L2 checker adds the intake properties listed under Checkers in the L2
design document. Both cover points (``c_intake_bypass``, ``c_intake_full``)
are reached by ``test_slice.py`` as well.

Stamp age checks
----------------

Narrow build of the age tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the product width (``BSW_SEQ_W`` 25, ``BSW_AGE_LIMIT`` 2\ :sup:`23`) an
entry ages only after millions of fences, which no test can stream in CI
time. The cases that must reach the aged hold therefore run on a narrow
build, compiled with the define ``BSW_SEQ_NARROW``, which gives 8-bit numbers
and a limit of 64. Each narrow build has a build folder of its own, and its
simulation gets ``BSW_SEQ_NARROW=1`` in the environment so that the Python
models read the same widths from the definitions include. Every other test
runs the product width.

.. list-table:: Narrow builds
   :header-rows: 1
   :widths: 34 30 36

   * - Test
     - Build folder
     - Cases
   * - ``dv/top/test_top_age.py``
     - ``top_small_narrow``
     - All three cases
   * - ``dv/top/test_top_bounds_aged_atomic.py``
     - ``top_small_narrow``
     - Both cases
   * - ``test_net_unit_narrow`` in ``dv/unit/net/test_net.py``
     - ``net_unit_small_narrow``
     - ``test_aged_fill_buffer``, ``test_aged_presented``,
       ``test_aged_waiting`` and ``test_random_traffic``
   * - ``test_slice_unit_narrow`` in ``dv/unit/slice/test_slice.py``
     - ``slice_unit_narrow``
     - ``test_aged_response_head``

The product-width runs of the network and slice testbenches skip the aged
cases, and their random traffic does not require the aged flag to rise. The
fence distances that the checkers and contracts hold numbers to are derived
from the limit in the definitions include. The figures that this plan gives
for the age tests, contracts and proofs are those of the limit of 64, and
the table gives both widths.

The twins of the L1 fill judgement (``bsw_formal_twin_l1_fill``) and of rule 2
(``bsw_formal_twin_l2_fenced``) keep the last 128 started fences instead of
one entry for every number. At the product width they therefore judge a fill
only by the 128 (L1) or 120 (rule 2) fences after its number, and the L1 twin
takes a fill from before those as stale, as the L1 drops it. At the product
width ``test_old_parked_miss`` (see `Old parked misses`_) makes a miss
wait across more than 128 fences of its slice, and ``test_old_walk_result``
(see `Old walk results`_) holds a walk result across 129 and 160, which the
slice answers but does not install. The narrow build cannot reach either
case, because no gap there exceeds ``BSW_AGE_FILL``.

.. list-table:: Fence distances of the checkers
   :header-rows: 1
   :widths: 34 36 15 15

   * - Name
     - Meaning
     - Narrow
     - Product
   * - ``BSW_AGE_LIMIT``
     - Aged at this many fences behind
     - 64
     - 8,388,608
   * - ``BSW_AGE_WAIT``
     - Most a waiting entry trails the last broadcast
     - 70
     - 8,388,614
   * - ``BSW_AGE_PASS``
     - Most an entry trails when it is compared after pipeline registers
     - 71
     - 8,388,615
   * - ``BSW_AGE_FILL``
     - Most a fill trails the started count in P1
     - 77
     - 8,388,621
   * - ``BSW_AGE_WINDOW``
     - Stamps must stay less than this far behind
     - 96
     - 12,582,912
   * - ``BSW_AGE_MISS_LIMIT``
     - Lead of the last fence over the miss of a fill
     - 124
     - 16,777,212

Bound checkers
~~~~~~~~~~~~~~

``bsw_age_sva`` is bound once for each place that reports to the aged hold
(see Sequence-number limit in the interface document), for the answers
behind the head of the L2 response queue and for the fills that arrive at an
L1. In every cycle it checks each valid entry's stamp against the count that
the place compares it with, and fails when the stamp is ``BSW_AGE_WINDOW`` or
more fences behind that count or more than eight ahead of it. Because a count moves by
one fence at a time, a stamp cannot wrap without first failing the check.
``bsw_age_ring_sva`` marks the valid entries of the L2 intake buffer, the
park buffer and the response queue from their head pointer and fill count, and
``bsw_age_net_sva`` reaches the tail entry of each network slice buffer,
which the slice port does not show, and both entries of each network fill
buffer. The instances are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - Instance
     - Entries
     - Count
   * - ``u_age_slot_sva``, ``u_age_replay_sva``, ``u_age_miss_sva``
     - L1 slots from acceptance until the answer, replay entries, miss
       register
     - The L1's applied count
   * - ``u_age_fill_sva``, ``u_age_arrive_sva``
     - L1 fill buffers, fills arriving from the network
     - The L1's applied count
   * - ``u_age_l1_sva``, ``u_age_skid_sva``, ``u_age_buf_sva``,
       ``u_age_tail_sva``
     - Network: presented misses, skid registers, both entries of each
       slice buffer and of each fill buffer
     - The last number broadcast
   * - ``u_age_intake_sva``, ``u_age_park_sva``
     - Every miss in the L2 intake buffer, every parked miss
     - The slice's finished count
   * - ``u_age_queue_sva``, ``u_age_out_sva``
     - Every answer in the L2 response queue, its output register
     - The slice's finished count
   * - ``u_age_result_sva``, ``u_age_answer_sva``
     - MSHR result being answered, answer register
     - The slice's finished count
   * - ``u_age_engine_sva``, ``u_age_output_sva``
     - Busy walk engines, walk unit output register
     - The slice's finished count
   * - ``u_age_output_sva``
     - Walk result held in the walk unit's output register
     - The slice's finished count

Only the head of the response queue reports to the aged hold. The interface
specification derives no figure for the answers behind it, so they are held
to the same window as the head. Every answer in the queue comes from the L2
pipeline, and its stamp is the finished count of its P1 cycle or, for a
RETRY, the started count. Neither is older than the miss's number, because a
miss ahead of the finished count parks. The L1 slot of that miss reports
until the answer arrives, so by this reasoning a queued answer with a correct
stamp trails the finished count by no more than the 70 fences that the
interface specification derives for a reporting place, even when the
queue's own report is missing. Only a wrong stamp can reach the window.

The queue's own report is therefore checked at the slice boundary, by
``test_aged_response_head`` in ``dv/unit/slice/test_slice.py``. The
testbench's ``aged`` output is the OR of ``l2_aged`` and ``mshr_aged``, as in
``bsw_slice`` without the walk unit, which the testbench models. The case
first moves the count to 200 with fences of an unused ASID, so the head ages
across the wrap of the sequence numbers. It holds ``fill_ready`` low, sends
two misses that hit, and opens ``fill_ready`` for exactly one cycle once the
MSHR shows the answer of a walk that the walker model restamped with eight
fences. The first hit leaves, the walk answer (stamp 208) takes the output
register and the second hit (stamp 200) waits at the head of the queue. The
case checks from its own counts that both hits were looked up, that only the
first was answered, and that 63 and then 64 fences finished with the head
still open. Fences of the unused ASID then finish one at a time. The
expected flag of every cycle comes from the slice model. It is high when an
answer held in the place in the cycle before is 64 to 127 fences behind the
finished count of that cycle, and the count takes a fence's number in the
cycle after ``sf_finish_valid``. So the flag must stay low while the head is
63 behind, rise two cycles after the finish that makes it 64 behind, and
fall two cycles after the cycle in which the head's answer is taken. The
hold, one cycle later, then meets the two cycles of Sequence-number limit in
the interface specification. At stimulus seed 38 the flag rose in cycle
1060 after the finish in cycle 1058, and fell in cycle 1103 after the
answer was taken in cycle 1101.

The ring and network checkers were run by hand against the deliberate test bugs below,
each applied to a copy of the tree and never to the product. Every run was
on the reduced build at seed 1.

.. list-table:: Stamp age checks against deliberate test bugs
   :header-rows: 1
   :widths: 38 22 40

   * - Change on the copy
     - Test
     - Result
   * - In ``bsw_l2_rsp``, the queue stores every pipeline answer with its
       stamp 100 fences back, while the bypass to the output register keeps
       the right stamp
     - ``dv/top/test_top_fences.py``
     - FenceSweepAcrossWalk and AsidReuseInFlight pass, because no answer
       waited in the queue. In AsidReuseOtherVmid ``u_age_queue_sva`` fails
       at 31,390 ns on an entry stamped 157 against a finished count of 1,
       and the simulation stops, so the three cases after it fail without
       running.
   * - In ``bsw_l2_rsp``, ``rsp_aged`` leaves out the head of the queue
     - ``dv/top/test_top_age.py``
     - All three cases pass and no checker fires, as the reasoning above
       expects. This test bug is not caught there.
   * - The same change
     - ``test_aged_response_head`` in ``dv/unit/slice/test_slice.py``
     - The case fails. The aged output is low from cycle 1060, when the
       model expects it high, until the head reaches the output register
       in cycle 1101, 42 cycles in all.
   * - In ``bsw_net``, the tail entry of each slice buffer stores its miss
       with the stamp 100 fences back
     - ``dv/top/test_top_age.py``, AgedMissInNetworkBuffer
     - ``u_age_tail_sva`` fails at 64 ns on the tail entry of slice 1,
       stamped 156 against a broadcast count of 0.
   * - In ``bsw_l2_park``, every parked miss is stored with its stamp 100
       fences back
     - ``dv/top/test_top_age.py``, AgedMissInNetworkBuffer
     - ``u_age_park_sva`` fails at 62 ns on entry 0 of slice 1, stamped 156
       against a finished count of 0. That entry was the head, so this run
       does not show the entries behind it apart from the head.

A fill is compared with a count once more, in P1 of the L2 pipeline, after
it has left the walk engine. ``a_fill_age_p1`` in ``bsw_l2_sva`` checks that
every fill in P1 is at most 77 fences behind the slice's started count, the
bound that Sequence-number limit in the interface specification derives, and
never ahead of it. The limit is the checker's ``FILL_BEHIND_LIMIT``. A
temporary case of the slice testbench, which has no aged hold, kept a walk
result waiting to be taken while 77 fences finished, and the fill passed the
check. With 78 fences it failed.

``bsw_shoot_sva`` checks that every aged flag raises the hold in the next
cycle, that no fence is broadcast and no fence port is open in the cycle
after the hold is high, and covers a fence presented while the hold is
raised (``c_aged_hold``). ``bsw_top_sva`` leaves the cycles with the hold
raised out of its fence-latency bound.

Code coverage
-------------

Every testbench model is built with Verilator's ``--coverage-line`` and
``--coverage-user``, so ``make test`` collects coverage without a second
build. Each run writes ``coverage.dat`` into its own run folder and records
that folder under ``coverage/runs`` in the build folder. ``make coverage``
then merges the recorded files with ``verilator_coverage`` into
``coverage/merged.dat``, writes annotated sources to ``coverage/annotated``
and the full report to ``coverage/report.txt``, and prints the figures per
unit (the folder under ``rtl``) and in total. You run it after ``make test``
with the same ``BUILD_DIR``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Figure
     - What is counted
   * - Lines
     - Every source line that holds a statement of an ``always`` block. A
       line is hit when the block, or the arm of the ``if`` or ``case`` that
       holds it, ran. Continuous assignments carry no line point in Verilator.
   * - Branches
     - Every arm of an ``if``, ``case`` or ``?:``, including the ``?:`` of
       continuous assignments
   * - SVA cover properties
     - Each ``cover property`` of the bound checkers in ``rtl/sva`` that a
       testbench compiles. ``rtl/bsw_sva.f`` lists every checker, so the
       top-level build holds all of them, and a property that no build
       compiles would not be counted at all
   * - Test-plan cover points
     - Each bin of the cover points above, merged over the
       ``coverage_<case>.xml`` files of every top-level run

Only the files under ``rtl`` count as RTL. The bound checkers in ``rtl/sva``
and the formal wrapper in ``rtl/formal`` are left out, and so is every
testbench file. The instances of a module are folded, so a point is hit when
any instance hits it, in a unit test or at the top level.

The target fails when lines or branches are below 90% in total. It also
fails when no run was recorded, when a recorded run left no
``coverage.dat`` or a top-level run left no cover-point file, when a line of
the merged file or a cover-point file cannot be parsed, and when an exclusion
is malformed, and when an SVA cover property or a test-plan bin is unhit.
Bins that cannot occur by the specification (a page fault in Bare mode, for
example) are left out of the cover model, with the reason beside each.

The figures below come from ``make coverage`` in an earlier ``.ci/run``,
after ``make test`` had run every test file, the full-size target tests
included. No exclusion was needed. The last column counts the unhit line and
branch points of each file.

.. list-table::
   :header-rows: 1
   :widths: 16 19 19 46

   * - Unit
     - Lines
     - Branches
     - Unhit points
   * - ``chk``
     - 19 of 19
     - 19 of 19
     -
   * - ``common``
     - 29 of 29
     - 24 of 24
     -
   * - ``include``
     - 0 of 13
     - none
     - ``bsw_bound.vh`` (13, the answer-bound functions, which only the
       checkers call)
   * - ``l1``
     - 498 of 512
     - 223 of 230
     - ``bsw_l1_slots.v`` (9), ``bsw_l1.v`` (8), ``bsw_l1_array.v`` (1)
   * - ``l2``
     - 502 of 509
     - 185 of 185
     - ``bsw_l2_sa.v`` (7, the body of the function ``lowest``, which is
       never called)
   * - ``mem``
     - 200 of 200
     - 79 of 79
     -
   * - ``mshr``
     - 125 of 126
     - 68 of 69
     - ``bsw_mshr.v`` (1)
   * - ``net``
     - 128 of 128
     - 31 of 32
     - ``bsw_net.v`` (1)
   * - ``pwc``
     - 159 of 159
     - 61 of 61
     -
   * - ``regs``
     - 122 of 124
     - 57 of 59
     - ``bsw_regs.v`` (3)
   * - ``shoot``
     - 129 of 129
     - 45 of 45
     -
   * - ``walk``
     - 584 of 594
     - 191 of 194
     - ``bsw_walk_step.v`` (13, most of them the result of a walk with both
       stages Bare, which no miss asks for)
   * - Total
     - 2,495 of 2,542 (98.2%)
     - 983 of 997 (98.6%)
     -

In the same run all 169 test-plan bins and all 14 SVA cover properties of
that tree were hit. The table above came before the boundary registers of
``bsw_walk`` and ``bsw_mshr`` and the MSHR's fill register. On the current
RTL, ``make coverage`` in ``.ci/run`` (see `Continuous integration`_)
reported 99.1% of lines and 98.9% of branches in total, all 28 SVA cover
properties and all 169 test-plan bins, and its figures by unit are not
recorded here.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, as the
RTL file, the exact text of the excluded line and the reason, split by tabs.
The text is matched instead of a line number so that an exclusion follows its
line when the file is edited. An exclusion whose text matches no line, or
more than one, fails the target and has to be looked at again. Every line and
branch point of an excluded line is left out of both figures.

Mutants
-------

``dv/mutants/table.tsv`` holds 30 deliberate test bugs, each a one-line RTL
fault given by its file, line, old text, new text and the test that must catch
it. The rows were drawn once by ``scripts/mutants.py`` with ``shuf``, half of
them in control logic, and later draws only add rows. A row leaves the table
only when its mutated design does not build or its line is gone. Rows 7 and
12 left when the scrub operation was removed from the L2, which took the
line of row 12 and joined the line of row 7 with the next. Rows 31 and 32
were drawn in their place from the L2 lines (``scripts/mutants.py --count 1
--units l2`` with seeds 12 and 7). Row 4 left when the age counters of the
park buffer were removed, which took its line, and row 33 was drawn in its
place the same way with seed 4. The faults are applied to copies of the
committed tree, never to the product.

``make mutants`` runs ``dv/mutants/runner.py`` on every row. The runner
exports the committed tree once and groups the rows by the folder of their
test (``dv/unit/slice``, ``dv/unit/l1``, ``dv/unit/mem`` and ``dv/top``).
Each group gets one copy of the tree and one build folder, and the groups and
the eqy rows run ``BSW_JOBS`` at a time, largest first by the times of the
last results. In a group, the rows' cases first run on the unmutated copy.
This run builds every testbench of the group once and is the baseline, and a
failure there turns a kill into ``baseline-failed``. Each row then writes its
new text into its line, runs its test with a wall-clock limit of
``MUTANT_TIMEOUT`` (1,200 s) and puts the line back before the next row. A
row finds its line by the old text. The drawn line number is used while it
still holds that text, otherwise the line that now holds it, or the nearest
one if several do. Set ``MUTANT_IDS`` to run only some rows.

The mutant runs compile every generated C++ file on its own
(``--output-groups 0``, set by ``BSW_SPLIT_BUILD=1``), so that ccache, which
``.ci/run`` installs, compiles again only the files that the mutated module
changes. Because the group's copy keeps its path, the rest hit the cache. A
one-line change in ``bsw_shoot.v`` rebuilt the reduced top in about 30 s,
against about 65 s for a cold build, with one of 44 compiles missing the
cache. A run that leaves no case results is checked with a Verilator lint
pass of the mutated tree, and a failed pass makes the row ``build-error``.
Every mutated line is in a file that the row's testbench compiles, so a fault
that does not compile also fails the test's build. An eqy row gets a copy of
its own, and its lint pass runs only when the proof fails.

Each row names the quickest test found to kill it: one case, or a short list
of cases, of a unit file where a unit testbench catches the fault, and one
case of a top-level file otherwise. The walk unit rows 21, 25 and 27 are
caught by ``test_vs_lookup_meets_fence_start`` of
``dv/unit/slice/test_slice_pwc.py``, which runs the whole ``bsw_slice``, and
the memory port row 11 by ``dv/unit/mem/test_mem.py``. Rows 5 and 14 survive
that file and keep their top-level cases, and the shootdown unit rows have no
unit testbench. Cases that the earlier runs of the whole ``dv/unit/slice``
folder named as failing did not always fail alone. Rows 2, 3 and 32 survived
``test_cam_superpages``, row 33 ``test_row_overlap_race``, and row 2 also
``test_fence_storm``. Each row's test was therefore taken from a run of that
row alone on the current tree.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Outcome
     - Meaning
   * - ``killed``
     - A case of the row's test failed on the mutant, including a cycle
       limit of the testbench that ran out, and the test passes on the
       committed tree
   * - ``equivalent``
     - The row names eqy instead of a test, and eqy proved the mutated
       module equivalent to the committed one
   * - ``survived``
     - The test passed on the mutant, or eqy found no proof
   * - ``timeout``
     - The build and test ran past the wall-clock limit
   * - ``build-error``
     - The mutated tree does not pass the Verilator lint pass
   * - ``test-error``
     - pytest failed without a failed case, for example when the model did
       not compile
   * - ``baseline-failed``
     - The test also fails on the committed tree
   * - ``gone``
     - The file is gone, or no line holds the old text

Only ``killed`` counts as a kill. A row whose fault leaves the logic
unchanged names ``eqy`` in its test column. The runner then proves the module
that holds the line against the committed one with eqy, using SymbiYosys
k-induction at depth 5 on every partition and a limit of 900 s, instead of
running a test. eqy's own ``sat`` strategy is not used, because with the
installed tools it passes sequential partitions that are not equivalent (a
flop loaded with ``x`` against one loaded with ``~x``).

A reset value that is always overwritten before it is read needs a proof of
its own. Such a row names ``eqy:dv/mutants/equivalence/<row>.eqy`` in its test
column, and the runner runs that configuration in the row's folder, where
``gold/`` is the committed tree and ``gate/`` the mutated copy, with a limit of
900 s. Each configuration flattens the unit and cuts it only at
its ports and named registers. The mutated register is left unmatched, and it
is kept in one partition with the registers that guard its read (the live
bits for rows 17 and 30, the state register for row 18). The per-bit partitions of
wide outputs are joined, because SymbiYosys starts once per partition. Each
partition is proved with SymbiYosys, by k-induction where that is enough and
otherwise with the ABC ``pdr`` engine, which finds the invariant that
k-induction misses (for row 30, that every live fence has had its hart
written). Row 18 is elaborated without ``opt_merge``, because a state decode
shared with an output port would otherwise cut the state machine apart and
give a false counterexample. A proof that fails, is undecided or runs past
the limit leaves the row a survivor. Before you commit a configuration, check
that it fails on a real fault in the same register, such as a write of the
inverted value.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Row
     - Test column
     - Unit and size proved
   * - 17
     - ``eqy:dv/mutants/equivalence/17.eqy``
     - ``bsw_shoot`` at the full top configuration (8 harts, 4 slices)
   * - 18
     - ``eqy:dv/mutants/equivalence/18.eqy``
     - ``bsw_walk_engine``, which has no parameters
   * - 23
     - ``eqy:dv/mutants/equivalence/23.eqy``
     - ``bsw_shoot`` at the full top configuration (8 harts, 4 slices)
   * - 30
     - ``eqy:dv/mutants/equivalence/30.eqy``
     - ``bsw_shoot`` at the full top configuration (8 harts, 4 slices)

When several lines hold a row's old text and the drawn line does not, the
runner takes the one nearest the drawn line and names every candidate in the
note of ``dv/mutants/results.tsv``.

``make mutants`` fails unless every row is killed, proved equivalent or
carries a waiver in the table's last column, and at most two rows may be
waived, each with its reason. The runner writes every row's outcome,
line and time to ``dv/mutants/results.tsv``, which is generated and is
committed after a run. Rows that a run leaves out keep their earlier
outcome there.

``dv/mutants/results.tsv`` holds the last outcome of every row, from runs of
the grouped runner on one row at a time (``--jobs 1``) on a machine shared
with other builds. 24 rows were killed by their tests, rows 17, 18, 23 and 30
were proved equivalent by eqy, and rows 1 and 26 survived with their waivers.
The rows of the ``dv/unit/slice``, ``dv/unit/l1`` and ``dv/top`` groups were
run on the current tree. Row 11 and the four eqy rows were run on the tree
before the L2 intake buffer and the home slice carried from the L1, which
left ``bsw_mem``, ``bsw_shoot`` and ``bsw_walk_engine`` unchanged. The times
in the results file are each row's own rebuild and test, without the
baseline of its group.

Row 1 (``park_counted``) and row 26 (the G-stage R bit of a walk engine) are
waived as equivalent, each with its reason in the table. Row 1 runs the two
park cases of ``test_slice.py``. Row 26 was shown equivalent at the top level
by reading the RTL: the bit is written by every walk that ends in an entry,
and no unit reads the G-stage permissions of a fault or retry result. eqy
cannot prove it at the walk engine, whose result message carries the bit.

.. list-table:: Grouped runs, one row at a time on a shared machine
   :header-rows: 1
   :widths: 22 10 26 42

   * - Group or row
     - Rows
     - Baseline
     - Rows' own times
   * - ``dv/top``
     - 8
     - 166 s, three cases of ``test_top_corners.py``, ``EveryFenceForm``
       and ``GStageOnly``
     - 26 to 99 s each, 345 s in all
   * - ``dv/unit/slice``
     - 13
     - 52 s with ccache warm, 141 s after an RTL change and 158 s cold, for
       both slice testbenches
     - 10 to 27 s each, 192 s in all
   * - ``dv/unit/l1``
     - 4
     - 33 s
     - 9 to 11 s each
   * - ``dv/unit/mem``
     - 1
     - 11 s
     - 5 s
   * - eqy rows 17, 18, 23 and 30
     - 4
     - none
     - 63, 131, 45 and 54 s

In the former runner every row built its model from scratch in its own copy
of the tree, after a lint pass of the full design, and the baseline ran each
row's test file again. Scheduled two at a time, largest first, the groups
above add up to about 640 s on the shared machine. This is an estimate from
the times above, because ``make mutants`` was not run whole.

Four rows were caught only after cases were added for them. The test column
of rows 5, 14 and 28 names the added case, and row 21 is now caught sooner by
``test_vs_lookup_meets_fence_start`` of the slice walk testbench.

.. list-table::
   :header-rows: 1
   :widths: 8 10 40 42

   * - Row
     - Unit
     - Fault
     - Case that catches it
   * - 5
     - pwc
     - The 2 MiB page mask of the G-stage leaf cache is cleared
     - ``dv/top/test_top_corners.py`` NestedTablePagesInSuperpages
   * - 14
     - walk
     - A walk in a 2 MiB region is covered by every by-address fence of its
       context
     - ``dv/top/test_top_corners.py`` AddressFenceOutsideWalkRegion
   * - 21
     - walk
     - The VS walk-cache lookup is made for Bare walks instead of
       single-stage ones
     - ``dv/top/test_top_corners.py`` SingleStageWalkCacheReuse
   * - 28
     - shoot
     - The shootdown latency adds the stamp instead of subtracting it
     - ``dv/top/test_top_corners.py`` ShootdownLatencyRegisters

Row 17 (the reset value of a fence's stamp) was not equivalent in
``bsw_shoot`` alone, because a slice acknowledgment with no fence in flight
read the reset stamp into ``lat_cycles``. A slice acknowledges only a fence
that was broadcast, so this could not be seen at the top level. The latency
capture now takes an acknowledgment only for a live fence entry, and eqy
proves the row equivalent.

Continuous integration
----------------------

``.ci/run`` runs on a clean clone. It installs the missing Debian packages
(rumur, gcc-riscv64-unknown-elf, qemu-system-misc, make, ccache and
device-tree-compiler) without recommended packages, and the Python packages
with pip, including pytest-xdist. It fails at once if Verilator,
``verilator_coverage``, slang, Yosys, SymbiYosys or eqy is not on the path.
It then runs ``make lint``, ``test``, ``elab``, ``coverage``,
``formal`` and ``mutants`` in one build folder with ``BSW_JOBS`` set to the
core count. Every target runs even after an earlier one failed, so that one
run reports all of them. The script prints each target's time and the total,
and it ends with pytest's summary line and a ``tests: N passed, N failed``
line.

The aim is under 60 minutes on two cores, because machines differ in speed
by up to two times and CI's limit is 120 minutes. The table gives the last
run of the whole ``.ci/run`` on a clean clone with an empty ``HOME``, on cores
0 and 1 (``taskset -c 0,1``, ``BSW_JOBS=2``) of an eight-core machine with
nothing else running. It passed in 3,297 s (55 minutes). The earlier two-core measurement of 4,015 s, on a tree before the
limits cases, compiled the top-level models at ``-O0``. They now compile at
``-Og``, which runs the top-level cases about 2.3 times faster.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Target
     - Two cores
     - Note
   * - ``lint``
     - 82 s
     -
   * - ``test``
     - 1,246 s
     - 238 passed, 6 expected failures
   * - ``elab``
     - 88 s
     -
   * - ``coverage``
     - 2 s
     - 99.1% of lines, 98.9% of branches, 29 of 29 SVA cover properties,
       169 of 169 test-plan bins
   * - ``formal``
     - 1,308 s
     - 43 tasks, of which ``slice_once count`` took 1,026 s
   * - ``mutants``
     - 569 s
     - 24 killed, 4 proved equivalent, 2 waived
   * - Total
     - 3,297 s
     - About 55 minutes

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
   * - Broadcast by-address fence, accept to done, in a stream of 320 from
       one hart under mostly nested traffic on all 16 ports
     - 96 cycles
     - ``dv/top/test_top_targets.py`` FenceStreamLatency
   * - Full flush, accept to done, during that stream
     - 128 cycles
     - ``dv/top/test_top_targets.py`` FenceStreamLatency
   * - Warm walk caches, Sv48 over Sv48x4 misses to random 4 KiB pages
       across a 64 MiB guest footprint mapped with 4 KiB host pages
     - 2.5 memory reads per miss
     - ``dv/top/test_top_perf.py`` WarmCacheReads

The L1 unit test also checks the 2-cycle hit, and the slice unit test checks
its own L2 hit latency of 4 cycles from the miss. ``LatencySmall`` in
``dv/top/test_top_modes.py`` logs both top-level hit latencies on the reduced
build for information only.

Fence stream
~~~~~~~~~~~~

``FenceStreamLatency`` measures the fence targets in the way a hypervisor
uses the block every day, with one hart that moves pages and fences each of
them by address. Every port issues random reads and writes with gaps of up
to 2 cycles and core response stalls of up to 16 cycles, and every slice
answers its reads in 60 to 120 cycles. The harts run the following contexts,
with one SPACE value for all of them and every BCAST_EN bit set.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Harts
     - Context and traffic
   * - 0 and 1
     - Sv48, ASID 5, 48 host pages (V=0)
   * - 2 to 4
     - Sv48 over Sv48x4, guest ASID 0x11, VMID 0x21, 192 guest pages (V=1)
   * - 5 to 7
     - As harts 2 to 4 with VMID 0x22 and its own pair of tables

Each guest page and each guest-physical page lies in its own 2 MiB region,
so each has its own level 0 table in both stages, and twelve of the 16
ports make nested walks. A by-address HFENCE.GVMA also removes every V=1
TLB entry and VS-stage walk-cache entry of its VMID, so the guests keep
walking throughout the stream.

After 1,000 cycles of traffic, hart 0 presents 320 broadcast by-address
fences as fast as its fence port takes them. Before each fence it moves one
page that the traffic uses to a new host page. Three quarters of the fences
are HFENCE.GVMA of a guest page's GPA, with the guest's VMID or with rs2
``x0``, and the others are SFENCE.VMA of a host page's VA, with ASID 5 or
with rs2 ``x0``. Meanwhile hart 1 presents a full flush (rs1 and rs2 ``x0``)
every 100 to 300 cycles, alternating SFENCE.VMA and HFENCE.GVMA, and waits
for its done each time. The traffic runs 500 cycles past the last done and
then drains. The scoreboard judges every response against the moved pages.

Every by-address fence must be done within 96 cycles of its acceptance and
every full flush within 128. The case counts raw cycles and does not leave
out cycles with the aged hold raised. It fails if the stream has not been
presented in full 60,000 cycles after it began. It writes one ``TARGET``
line for each kind of fence (largest, mean, count, late fences, fences that
met the aged hold and the largest of those that did not) and a
``MEASURED fence_stream`` line with the cycles of the stream, the rises and
cycles of the aged hold (``obs_aged_hold`` of the testbench wrapper), the
cycles in which hart 0 presented a fence that was not taken, and the share
of nested requests. ``make test`` prints these lines with the other measured
targets at its end.

Formal proofs
-------------

The three invariants of the requirements are proved with SymbiYosys on the
units that hold the state they are about, joined through contracts at the
unit boundaries (see `Composition of the invariants`_), and the fence
invariant and exactly-once answers are also checked, bounded, on the formal
top (see `Cluster proofs`_). Each unit proof reads the sources of one
unit and binds a checker from ``rtl/formal`` to it, so every other unit is
replaced by free inputs that the checker constrains with assumptions. A
checker states each property as an immediate assertion of one expression over
registered state, using small monitor flops of its own. The unit checkers are
read only by SymbiYosys and are in no file list, so synthesis and the
simulation builds never see them. The contracts in ``rtl/sva`` are read by
both SymbiYosys and Verilator, and ``rtl/bsw_sva.f`` binds them in every
top-level simulation. One request ID and one fence sequence number are
watched in the L1 proofs. Both are free constants chosen by the prover, so a
proof covers every ID and every fence. ``rst_n`` is low in the first cycle
and free afterwards, so every proof also covers a reset at any time.

You run the proofs with ``make formal``. It calls ``formal/run_formal.sh``,
which runs the 43 SymbiYosys tasks that the script lists, ``BSW_JOBS`` at a
time (2 by default), with a limit of ``FORMAL_TIMEOUT`` seconds each (240 by
default). Of the 43, 35 are proved by k-induction and ``l1 fence`` by abc
pdr, ``l1 bound``, ``l2_sa match``, ``top ci``, ``net wide`` and ``net
bound_wide`` are bounded checks, and ``shoot reach`` and ``shoot
harts_reach`` are cover tasks. Four of the k-induction proofs (``net once``,
``net aged``, ``net exact`` and ``net bound``) run with 8-bit fence numbers,
as described in `Network proof`_. Eleven tasks have their own limit in the
script. ``slice_once count`` has 3,600 s, because its induction step of the
whole slice took 939 s in ``.ci/run`` on eight cores and 1,177 s on two,
``top ci``, ``top_match match``, ``l1 answer``, ``l1 fill`` and ``l1
install`` have 600 s (``l1 fill`` and ``l1 install`` took 113 s and 145 s on
two cores), and ``l2_sa match``, ``l2_sa lemmas``, ``l2_sa row``,
``slice_once contracts`` and ``slice_fence l2fence`` have 400 s. The model of
``top ci`` alone takes up to three minutes to build on a loaded machine, and
its last steps take about a minute each. The target fails if any task fails,
is undecided or runs out of time. Each task runs in
``formal/<file>_<task>`` under the build folder, and its log is next to that
folder.

The other tasks of ``formal/*.sby`` are run by hand and are not in ``make
formal``: ``l1 reach``, ``l1 answer_reach`` and ``l1 bound_reach``, ``l2_sa
ind``, ``l2_sa reach`` and ``l2_sa row_reach``, ``slice_once reach`` and
``slice_once slice``, ``slice_fence l2addr`` and ``slice_fence slice``,
``top_match sa``, ``top_match sa_full`` and ``top_match sa_reach``, and the
``top`` tasks other than ``ci``. Each is described with its proof below.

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
   * - The placement of a fence number against a count (``bsw_l1_seq_place``)
       gives the same retry hold, the same older flag and the same result
       of every distance compare up to ``BSW_FENCE_HIST`` as a subtract of
       the whole numbers, for every count and every number from 16 fences
       ahead of it to 2\ :sup:`24` - 1 behind. The neighbours of the count
       are derived from it as the L1 keeps them.
     - ``bsw_l1_seq_place``, 25-bit and 8-bit numbers
     - ``l1_seq place``, ``l1_seq place_narrow``
     - smtbmc, bitwuzla
     - k-induction, depth 1 (combinational)
   * - No two valid entries can match one lookup, and no lookup hits two
       entries.
     - ``bsw_l2_cam``, 4 entries
     - ``l2_cam match``
     - smtbmc, yices
     - k-induction, depth 3
   * - No two valid entries of the two banks can match one lookup, and no
       lookup hits two ways. The port rules of the banks are assumed.
     - ``bsw_l2_sa``, 16 rows of 2 ways in each bank, one watched row per
       bank
     - ``l2_sa row``
     - smtbmc, bitwuzla
     - k-induction, depth 1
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
     - smtbmc, bitwuzla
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
     - smtbmc, bitwuzla
     - k-induction, depth 4
   * - No request waits 12 cycles for its response, in the restricted
       environment described below.
     - ``bsw_l1``, 4 entries
     - ``l1 bound``
     - abc bmc3
     - Bounded, depth 18
   * - A fill that arrives while the fence queue is empty is answered by
       the third cycle after it, plus one cycle for each fill of another
       slot that takes the compare port first, while no fence arrives and
       the core takes every response. At most two fills of each
       lower-numbered slot take the port first while no fill comes within
       6 cycles of its miss. A RETRY, a dropped fill and a fill that needs
       an A/D update resend the miss instead.
     - ``bsw_l1``, 4 entries
     - ``l1 answer``
     - smtbmc, bitwuzla
     - k-induction, depth 12
   * - The L1 keeps its side of the L1 contract and the TARGET side of the
       fence contract (see `L1 proof`_). A presented miss is held unchanged
       until it is taken, carries the L1's index and the fold of its VA as
       its home slice, never names a slot whose miss is open, and trails the
       last fence sent to the L1 by fewer than 96 fences. Every miss that was taken and not yet filled trails that
       fence by at most 71 fences and is never ahead of it. ``fence_ack``
       pulses only while a fence is unacknowledged.
     - ``bsw_l1``, 4 entries
     - ``l1 stale``, ``l1 once``, ``l1 fill``, ``l1 install``
     - smtbmc, bitwuzla
     - k-induction, depth 3 or 4 as above
   * - Every fence is done exactly two cycles after its last acknowledgment
       and never before it, fences are broadcast with consecutive sequence
       numbers, and the fence ports, the A/D hold and the aged hold follow
       the interface specification (see `Shootdown proof`_). The SHOOT side
       of the count contract holds (see `Count contract`_).
     - ``bsw_shoot``, 1 hart, 2 slices, and 2 harts, 2 slices
     - ``shoot fence``, ``shoot harts``
     - smtbmc, yices (``shoot fence``) and bitwuzla (``shoot harts``)
     - k-induction, depth 4
   * - Every miss that the network presents to a slice was taken from an L1
       and has not been presented to a slice since, goes to its home slice
       and keeps its stamp. The watched miss arrives with its whole message
       unchanged. Every fill presented to an L1 was taken from a slice and
       has not been presented since, names an open miss of that L1 and lies
       in the L1's count window. The watched fill arrives unchanged. The
       network sides of the L1 and slice contracts hold at every port, in
       this task and in the other network tasks. Among them, every miss
       presented to a slice or open at it trails the last fence broadcast by
       at most 71 fences.
     - ``bsw_net``, 2 L1s, 2 slices, 8-bit fence numbers
     - ``net once``
     - smtbmc, bitwuzla
     - k-induction, depth 3, and bounded to depth 5 at 25 bits in
       ``net wide``
   * - ``miss_aged`` is high two cycles after a miss presented by an L1 or
       held in the network, or a fill held in a fill buffer, is 64 to 127
       fences behind the last number broadcast before that cycle, and high
       only two cycles after some such miss or fill is at least 64 fences
       behind it, modulo 256.
     - ``bsw_net``, 2 L1s, 2 slices, 8-bit fence numbers
     - ``net aged``
     - smtbmc, bitwuzla
     - k-induction, depth 3, and bounded to depth 5 at 25 bits in
       ``net wide``
   * - ``miss_aged`` is high exactly two cycles after a miss presented by
       an L1 or held in the network, or a fill held in a fill buffer, is 64
       to 127 fences behind the last number broadcast before that cycle,
       and every miss held in the network is less than 100 fences behind
       the last fence broadcast.
     - ``bsw_net``, 2 L1s, 2 slices, 8-bit fence numbers
     - ``net exact``
     - smtbmc, bitwuzla
     - k-induction, depth 4, and bounded to depth 5 at 25 bits in
       ``net wide``
   * - A miss is taken by its home slice at most 3 cycles after an L1 hands
       it over, if that slice's ``miss_ready`` is high meanwhile, and a fill
       reaches its L1 at most 4 cycles after a slice hands it over.
     - ``bsw_net``, 2 L1s, 2 slices, 8-bit fence numbers
     - ``net bound``
     - smtbmc, bitwuzla
     - k-induction, depth 6, and bounded to depth 5 at 25 bits in
       ``net bound_wide``
   * - Every miss taken from the network is held in exactly one place in
       the slice until its fill is taken, and a fill is presented only for
       an open ID, so every miss is answered by exactly one fill. The slice
       keeps its side of the slice contract (``p_fill_stable``,
       ``p_fill_open`` and ``p_fill_count``) under the network side of the
       same contract, and the target side of the fence contract. Every miss
       waiting in the intake buffer, the park buffer or P1 to P3 keeps the
       stamp that the network sent.
     - ``bsw_slice``, formal size
     - ``slice_once contracts``
     - smtbmc, bitwuzla
     - k-induction, depth 3
   * - Every fence number that the slice holds for an answer (walk engine,
       walk output register, MSHR result and answer register, L2 pipeline,
       response queue and fill output register) lies between two fences
       ahead of the finished count and ``BSW_AGE_LIMIT`` + 9 fences behind
       the last broadcast (see `Slice exactly-once proofs`_).
     - ``bsw_slice``, formal size
     - ``slice_once count``
     - smtbmc, bitwuzla
     - k-induction, depth 2
   * - The same through the L2 pipeline, park buffer, response queue and
       output register, with the MSHR ports free.
     - ``bsw_l2``, 16 rows, 2 ways, 2 CAM entries
     - ``slice_once l2``
     - smtbmc, yices
     - k-induction, depth 3
   * - An allocated miss is held in exactly one entry or in the output
       register until its answer is taken, an answer comes only for an
       allocated ID, and no walk is issued for an entry that is walking.
     - ``bsw_mshr``, 2 entries
     - ``slice_once mshr``
     - smtbmc, yices
     - k-induction, depth 3
   * - Every walk request is held by its engine or the output register
       until its answer is taken, and an answer comes only for a dispatched
       MSHR index.
     - ``bsw_walk``, 1 engine
     - ``slice_once walk``
     - smtbmc, yices
     - k-induction, depth 3
   * - The memory port obeys the slice side of the memory contract.
     - ``bsw_mem``, 1 engine
     - ``slice_once mem``
     - smtbmc, yices
     - k-induction, depth 2
   * - The n-th broadcast of a hart carries the operands of the n-th fence
       accepted from that hart, in every field that its form uses.
     - ``bsw_shoot``, 2 harts, 2 slices
     - ``shoot msg``
     - smtbmc, bitwuzla
     - k-induction, depth 4

In an L1, the fence invariant of the requirements follows from the four
fence rows together. Entries that the fence covered are gone at its
acknowledgment, responses computed before it are taken before the
acknowledgment, a fill whose walk may have read the page tables before the
fence is dropped, and a covered fill of a request from before the fence
answers its request without being installed. This rests on the slice, which
must stamp every fill with the count of the last fence it had applied when
the walk began. The slice's part is proved unit by unit (see `Slice fence
proofs`_) and checked as a whole only in simulation, by the scoreboard.

The bank proof assumes only the port rules that the slice pipeline keeps at
``bsw_l2_sa``, and ``top_match match`` proves them on the formal top (see
`Single match on the formal top`_, which also gives its lemmas).

Several proofs need strengthening invariants, which are asserted and proved
in the same task. The CAM and walk-cache proofs add that the fill or install
in flight has marked every valid entry that it overlaps. The stale-response
proof adds the pointer and count relations of the response buffer and the
acknowledgment queue, that the queued targets never decrease, and that the
acknowledgments owed at the port before the watched fence are those still
in the queue plus a pending one. The fill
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

The answer bound of a whole request is a bounded check only. Its environment
returns every fill by the fifth cycle after the miss is taken, as an entry
with A and D set or as a fault, never as a retry, and with a count that does
not trail the miss's stamp. The core and the slice never stall, and no fence
arrives. Without a fence no walk result can be older than the miss, so the
count restriction removes only fills that cannot occur. With the wider window
of ``p_fill_window`` alone, abc bmc3 found a fill 64 fences behind the stamp
at step 17, which the L1 drops as past its filter history and sends again. At depth 18 it covers the requests
accepted in the first four cycles after reset, that is up to three requests
and their misses. A fence stream or repeated retries can delay an answer far
beyond any depth a bounded check reaches, so the bound as a whole is checked
only in simulation, by ``a_answer_bound``. The L1's own part of the bound,
from the fill to the response, is proved by ``l1 answer`` (see `L1 proof`_).

Composition of the invariants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit proofs meet at six contracts, one per boundary that the invariants
cross. Each contract is one checker in ``rtl/sva`` that both neighbours read.
A parameter per side turns that side's rules into assertions or assumptions,
so the unit that drives the signals proves its side and its neighbour assumes
the same text. Each rule is a clocked property of one expression, so the same
file is the proof obligation in SymbiYosys and a concurrent assertion in
Verilator. Every top-level test but the reset smoke test binds every
contract with both sides asserted. The L1, network, slice and memory port
testbenches also bind the contracts of their own boundaries with both sides
asserted, so a
case that only a unit testbench reaches is checked against the same text (see
`Contracts in the unit testbenches`_).

.. list-table:: Contracts
   :header-rows: 1
   :widths: 20 14 40 26

   * - Contract
     - Sides
     - Boundary
     - Bound in simulation
   * - ``bsw_contract_l1``
     - L1, NET
     - One L1 and the network: the miss port, the fill port and the fence
       broadcast that the L1 sees
     - Every top-level test, both L1s of the L1 testbench, and every L1
       port of the network testbench
   * - ``bsw_contract_slice``
     - NET, SLICE
     - The network and one slice: miss and fill handshakes and the fence
       broadcast
     - Every top-level test, every slice port of the network testbench,
       and the slice pipeline testbench at ``NUM_SLICES`` 1
   * - ``bsw_contract_fence``
     - SHOOT, TARGET
     - The shootdown unit and one fence target (an L1 or a slice), with the
       AtomicCompare hold and the aged report for a slice
     - Every top-level test only
   * - ``bsw_contract_count``
     - SHOOT, NET
     - The shootdown unit and the network: the fence numbers and the aged
       hold against ``miss_aged``
     - Every top-level test, and the network testbench
   * - ``bsw_contract_mem``
     - SLICE, MEM
     - One slice and its AXI5 and PMA/PMP ports. MEM is the testbench's
       memory and checker, so its side is always assumed and is a rule of
       the interface specification
     - Every top-level test, and the memory port testbench
   * - ``bsw_contract_seq``
     - SEQ only
     - The slice fence sequencer and the walk unit and MSHR inside the slice:
       the start and finish events, ``sf_msg`` and the finished count
       ``sf_seq``. Its one parameter (``SEQ_ASSERT``) asserts or assumes
       the rules, and the monitor state is exported for the walk proof
     - Every top-level test, on the sequencer of every slice

Each invariant follows from the proved guarantees below. A step marked open
is not proved and is not counted.

.. list-table:: How the invariants follow
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Proved guarantees and open steps
   * - No array holds two entries that match one lookup
     - Closed at the formal size. ``l1_array match``, ``l2_cam match``,
       ``pwc node``, ``pwc gnode`` and ``pwc leaf`` prove each array under
       its port rules, and ``top_match match`` proves those port rules and
       the arrays together on the formal top with every input free.
       ``l2_sa row`` proves the L2 banks under the bank port rules, which
       ``top_match match`` also proves. No contract is involved, because
       every port rule is internal to one unit and proved there.
   * - Every request is answered exactly once
     - The L1 answers each accepted request at most once and only from an
       open slot (``l1 once``), if the network keeps ``p_fill_open`` and
       ``p_fill_index`` of the L1 contract. The network proves both, and
       delivers every miss to its home slice and every fill to its L1
       exactly once (``net once``), if the slice keeps ``p_fill_open`` and
       ``p_fill_stable`` of the slice contract. ``slice_once contracts``
       proves both on the whole slice, through the contract text, with the
       network side of the same contract assumed, and also that the slice
       holds every taken miss in exactly one place until its fill is taken.
       That answers come at all, and within the
       bound, is not proved as a whole (open): the proofs are safety
       properties, and the bound rests on ``a_answer_bound`` and the cluster
       twins in simulation. The parts where a unit's own wait is fixed are
       proved: ``l1 answer`` (fill to response), ``net bound`` (three
       cycles for a miss while the slice is ready, two for a fill) and
       ``shoot fence`` (done two cycles after the last acknowledgment).
   * - Nothing a fence covered is used after its done
     - The shootdown unit signals done only after every target has
       acknowledged, numbers fences without a gap and broadcasts none under
       the AtomicCompare or aged hold (``shoot fence``, ``shoot harts``,
       the SHOOT sides of the fence and count contracts), and every
       broadcast carries the operands of the fence it was accepted as
       (``shoot msg``). The L1 removes
       covered entries by its acknowledgment (``l1 fence``), presents no
       response computed before it (``l1 stale``) and answers or installs no
       covered fill whose count is older than the fence (``l1 fill``,
       ``l1 install``). This rests on the count of every fill, which the L1
       takes from ``p_fill_window`` and ``p_fill_age`` of the L1 contract.
       The network proves those from ``p_fill_count`` of the slice contract
       (``net once``), which ``slice_once contracts`` proves on the whole
       slice with the number lemmas of ``slice_once count``. In the slice,
       ``slice_fence`` proves unit by unit
       that the fence sequencer counts and orders fences (``seq``), that a
       walk running at a covering start is abandoned or carries the number
       before it and writes nothing into the walk caches (``walk``), that
       the walk caches lose every covered entry at the start (``pwc``),
       that the L2 answers with the numbers of its own counts (``l2``),
       removes covered CAM entries and whole-space bank entries and refuses
       a covered fill by rule 2 for every form (``l2fence``), and that the
       MSHR answers with the stamp of the walk result it took (``mshr``).
       The walk proof also shows that a walk which read memory before a
       covering SFENCE.VMA or HFENCE.VVMA with an address finished answers
       from no page that holds the address (``walk``), and the L2 proof that
       the ASID and single-VMID forms remove their bank entries by the finish
       (``l2fence``). Open: the by-address forms for bank entries,
       HFENCE.GVMA with an address and faults for walks, the numbers in the
       fill queue, and the MSHR's held-result mark. These rest on the
       simulation checkers and the scoreboard.

.. list-table:: Assumptions and the proofs that assert them
   :header-rows: 1
   :widths: 30 30 40

   * - Assumption (contract, side: rules)
     - Assumed by
     - Asserted by
   * - L1 contract, L1: ``p_miss_stable``, ``p_miss_index``,
       ``p_miss_home``, ``p_miss_fresh``, ``p_miss_stamp``, ``p_open_age``
     - ``net`` tasks, and ``l1 fence``
     - ``l1 stale``, ``l1 once``, ``l1 fill``, ``l1 install``,
       ``l1 answer``
   * - L1 contract, NET: ``p_fill_open``, ``p_fill_index``,
       ``p_fill_window``, ``p_fill_age``
     - every ``l1`` task
     - every ``net`` task
   * - Slice contract, NET: ``p_miss_stable``, ``p_miss_home``,
       ``p_miss_l1``, ``p_miss_fresh``, ``p_miss_age``, ``p_open_age``
     - ``slice_once contracts``, which also asserts the stability and
       freshness rules of its checkers as they follow from the contract.
       ``slice_once slice`` (by hand) assumes those rules in its checkers'
       own words, and ``slice_fence slice`` these and the age limit
     - every ``net`` task
   * - Slice contract, SLICE: ``p_fill_stable``, ``p_fill_open``,
       ``p_fill_count``
     - every ``net`` task
     - ``slice_once contracts``. Its number lemmas are assumed there and
       proved by ``slice_once count``, under the shootdown side of the
       fence contract only, which ``slice_once contracts`` also assumes
   * - Fence contract, SHOOT: ``p_seq_next``, ``p_open_limit``,
       ``p_aged_stop``, and for a slice ``p_hold_bcast``, ``p_hold_idle``
     - every ``l1`` task, ``slice_once contracts``, ``slice_once count``
       (without the hold rules), ``slice_fence`` ``seq``, ``l2``,
       ``l2fence``
     - ``shoot fence``, ``shoot harts``
   * - Fence contract, TARGET: ``p_ack_open``, and for a slice
       ``p_issue_hold``, ``p_issue_wait``
     - ``shoot fence``, ``shoot harts``
     - every ``l1`` task (L1), ``slice_once contracts`` (slice)
   * - Count contract, SHOOT: ``p_fence_step``, ``p_next_seq``,
       ``p_aged_hold``
     - every ``net`` task
     - ``shoot fence``, ``shoot harts``
   * - Count contract, NET: ``p_aged_reset``
     - ``shoot fence``, ``shoot harts``
     - every ``net`` task
   * - Memory contract, SLICE: every rule
     - Nothing (the memory is a testbench model)
     - ``slice_once contracts``
   * - Memory contract, MEM: ``p_r_open``, ``p_b_open``,
       ``p_pmp_rsp_open``
     - ``slice_once contracts``, ``slice_fence slice``
     - Not proved. These are rules of the interface specification for the
       memory and checker outside the block (AXI5 manager, PMA/PMP check
       port), and the testbench models keep them with the contract bound
   * - Sequencer contract: ``p_seq_count``, ``p_seq_apart``,
       ``p_seq_start``, ``p_seq_finish``, ``p_seq_msg``
     - ``slice_fence walk``
     - ``slice_fence seq``, and ``slice_fence l2``, ``l2fence`` and
       ``slice``, which bind the same sequencer checker
   * - Bank port rules (read follows, bubble, fill size, row interlock)
     - ``l2_sa row``, ``l2_sa lemmas``
     - ``top_match match``
   * - Core side of the L1: request held until taken, legal privilege and
       access type, no open ID reused, ``trsp_ready`` rules of each task
     - every ``l1`` task
     - Not proved. These are rules of the interface specification for the
       core outside the block

L1 proof
~~~~~~~~

Every L1 task binds ``rtl/formal/bsw_formal_l1.sv`` to one ``bsw_l1`` and
takes the environment of its miss, fill and fence ports from two contracts.
The L1 contract ``rtl/sva/bsw_contract_l1.sv`` covers the boundary between
one L1 and the network, and the fence contract covers the boundary with the
shootdown unit (see `Shootdown proof`_). The L1's own sides (L1 and TARGET)
are asserted and the neighbours' sides (NET and SHOOT) are assumed. The
request and response ports are constrained by the checker itself, as the
environment table below gives. In simulation
``rtl/sva/bsw_bind_contract_l1.sv`` binds the L1 contract with both sides
asserted into every L1, in the top-level tests and in the L1 testbench.

The L1 contract keeps a monitor of every miss that was taken and not yet
filled, with its stamp, and of the last fence sent to the L1. It exports
them (``miss_open``, ``miss_open_seq``, ``fence_last``) so that a
neighbour's proof can relate them to its own state. ``L1_ASSERT`` and
``NET_ASSERT`` choose whether each side's properties are assertions or
assumptions, ``L1_INDEX`` gives the L1's index, and ``NUM_SLICES`` the
slice count of the home fold.

.. list-table:: L1 contract
   :header-rows: 1
   :widths: 20 10 70

   * - Property
     - Side
     - Rule
   * - ``p_miss_stable``
     - L1
     - A miss that is presented and not taken is presented again in the
       next cycle with the same message.
   * - ``p_miss_index``
     - L1
     - The miss ID carries the L1's index.
   * - ``p_miss_home``
     - L1
     - The ``HOME`` field equals the fold of the miss's VPN bits 37 to 9
       (VA bits 49 to 21) in groups of log2(``NUM_SLICES``) bits, with the
       bits above the fold zero. The contract computes the fold on its own.
       For a G-stage-only miss the VPN field holds the GPA, so the fold is
       that of the GPA, as the interface specification states it of
       ``treq_va``.
   * - ``p_miss_fresh``
     - L1
     - No miss names a slot whose previous miss was taken and has not been
       filled.
   * - ``p_miss_stamp``
     - L1
     - The stamp trails the last fence sent to the L1 by fewer than 96
       fences, so it is never ahead of it.
   * - ``p_open_age``
     - L1
     - The stamp of every miss that was taken and not yet filled trails the
       last fence sent to the L1 by at most 71 fences (``OPEN_AGE`` is 72),
       so it is never ahead of it. The slot reports its miss aged at 64
       fences behind the applied count, the fence queue holds at most four
       more, and the registered flag and ``p_aged_stop`` let three more
       arrive.
   * - ``p_fill_open``
     - NET
     - A fill comes only for a slot whose miss was taken and not yet
       filled, so every miss gets at most one fill.
   * - ``p_fill_index``
     - NET
     - The fill ID carries the L1's index.
   * - ``p_fill_window``
     - NET
     - The fill's count is at most 77 fences behind the stamp of its miss
       and at most four fences past the last fence sent to the L1. A count
       behind the stamp comes from a miss that joined a walk result held in
       the walk unit's output register, which keeps its older stamp, and the
       L1 judges that fill by rule 1. The limit of 77 is the largest compared
       distance of the interface specification (Sequence-number limit). A
       count ahead comes from a slice that applied the fences of the
       broadcast pipeline first. The count is also less than 96 fences
       behind the last fence sent, so the L1 can still compare it.
   * - ``p_fill_age``
     - NET
     - Fewer than 124 fences were sent to the L1 after the stamp of the miss
       that is filled.

.. list-table:: Contract sides in the L1 tasks
   :header-rows: 1
   :widths: 24 40 36

   * - Contract and side
     - Properties
     - Role
   * - L1 contract, L1
     - ``p_miss_stable``, ``p_miss_index``, ``p_miss_home``,
       ``p_miss_fresh``, ``p_miss_stamp``, ``p_open_age``
     - Asserted in ``l1 stale``, ``l1 once``, ``l1 fill``, ``l1 install``,
       ``l1 answer`` and ``l1 bound``, assumed in ``l1 fence``
   * - L1 contract, NET
     - ``p_fill_open``, ``p_fill_index``, ``p_fill_window``,
       ``p_fill_age``
     - Assumed in every task
   * - Fence contract, TARGET
     - ``p_ack_open``
     - Asserted in every task
   * - Fence contract, SHOOT
     - ``p_seq_next``, ``p_open_limit``, ``p_aged_stop``
     - Assumed in every task

``l1 fence`` runs abc pdr, which did not finish in six minutes with the L1
side asserted, so that task takes it as an assumption. The other tasks prove
that side under the same environment, so the assumption admits no run that
the L1 can produce.

The L1 side needs lemmas of its own, which every k-induction task asserts.
The fence queue and the acknowledgment queue keep their pointer relations,
the fences not acknowledged equal those in both queues, the fence queue holds
the numbers that follow the applied count, and every busy, sent slot is in
exactly one phase. Every stamp held in a slot, a replay entry or the miss
register trails the applied count by no more than it trails the last fence
received, and trails that fence by at most 68 while the aged flag is low, 69
if the flag was low in the previous cycle, 70 if it was low two cycles
before, and 71 otherwise, because ``p_aged_stop`` lets at most two more
fences through. The contract's stamp of every open slot equals the slot's
own stamp, and the miss register carries the stamp of its slot, so
``p_open_age`` follows from the same limit. The request in the second stage
of a lookup, every busy slot and every valid replay entry carry the fold of
their own VA in the ``HOME`` field, so ``p_miss_home`` holds for the miss
register whichever of them it is loaded from. The L1 tasks run at
``NUM_SLICES`` 2, the size of the network proofs.

``l1 answer`` follows the fill of the watched request from its arrival. The
task assumes that no fence arrives and that ``rsp_ready`` is high until the
answer, and the fill must arrive while the fence queue is empty and must not
be a RETRY. The delay counts the cycles since the fill, except those in which
a fill of another slot takes the compare port before it, and must not exceed
3 before the response is presented or the slot is resent. Its lemmas state
that the watched fill waits in its buffer with the fence queue empty and room
in the response buffer until it takes the port, spends one cycle in the
second stage and is then at the head of the response buffer. A first version
of the task with a fixed bound of 10 cycles from the fill, without the
allowance for other fills, was run once with smtbmc at depth 12 and once with
abc pdr. Neither finished, after about five and ten minutes, and that version
was not kept.

The same task bounds the fills taken first. Only fills of lower-numbered
slots can take the port before the watched fill, and the task asserts that
at most two of each do: the slot's fill, and the slot's own answer when that
fill is dropped or needs an A/D update and the resent address is out of
range under the current context. A third needs a new miss and its fill. The
task assumes that no fill comes within 6 cycles of its miss (counted from
the cycle after the handover), where the network and the slice take at
least 7 (network 1, slice P0 to its response output register 4, fill buffer
and L1 fill register 2). No proof asserts that minimum. It is the count of
the fastest path in the interface specification (Answer bound). Without the
assumption a slot
can be resent and filled again within four cycles, and the count has no
bound. The task runs at depth 12, longer than the longest watch of nine
cycles, and passed in 174 s with smtbmc and yices. Note that its base case
reaches no watched fill, because under the fill gap the earliest fill of a
watched request arrives at step 12. The check therefore rests on the
induction step, and ``answer_reach`` shows that the same environment reaches
the watch (see the cover points below). The twin
``a_fill_taken_first`` drops its count when a fill comes within 6 cycles of
its miss, as the L1 unit testbench allows.

The fence checks decide the scope of each fence from its message and the
L1's hart (``BCAST``, ``HART`` and ``NOP``), as the Scope table of the
interface specification gives, and not from ``fq_applied`` of
``bsw_l1_fence``. While the checker read ``fq_applied``, an L1 that skipped
fences in its scope passed ``l1 fence``. The simulation checkers decide the
scope the same way, from the message and their ``HART_INDEX`` parameter:
``a_fence_clears`` and ``a_no_stale_response`` in ``bsw_l1_sva``, and
``a_fill_not_stale`` and ``a_fill_covered_install`` in
``bsw_formal_twin_l1_fill``. None of them reads ``fq_applied``.

This was checked once with a deliberate test bug on a copy of the RTL, not in
the design. In the copy, ``fq_applied`` of ``bsw_l1_fence`` also required
``BCAST``, so the L1 skipped every fence sent for its own hart alone and
still acknowledged it. ``dv/unit/l1/test_l1.py`` (seed 8) failed at 439 ns
in ``four_slots_busy`` on ``a_fence_clears`` of the 48-entry L1, which
stopped the simulation before any check of the testbench had failed. The
same copy with ``bsw_l1_sva`` as it was when it read ``fq_applied`` ran
every test to its end with no assertion failing. ``four_slots_busy`` passed,
and the testbench's own checks failed 5 of the 14 tests, the first in
``split_entry_fence``.

The stale-response check ends its watch at the L1's ``fence_ack``. The
acknowledgments still owed for earlier fences are counted from the fence
contract when the watched fence takes the compare port, and a lemma equates
them with the fences in the acknowledgment queue plus a pending
acknowledgment. While the check followed ``aq_done`` of the queue instead,
an L1 that acknowledged every fence in the cycle after it took the port
failed ``l1 stale`` only at a counting lemma, and passed ``l1 fence``.

Three cover tasks show that the environment of the L1 tasks leaves the
guarded behaviours reachable. They are run by hand, for example with ``sby
-f l1.sby reach`` in ``formal``, and are not in ``make formal``. ``reach``
has the environment of the k-induction tasks, ``answer_reach`` adds the
assumptions of ``l1 answer`` and ``bound_reach`` those of ``l1 bound``.
``reach`` and ``bound_reach`` took 13 s to 19 s each, and ``answer_reach``
took 44 s at its depth of 24 (smtbmc with yices, run alone). The step given
for each cover point is the first at which it is reached.

.. list-table:: Cover points of the L1 tasks
   :header-rows: 1
   :widths: 64 20 16

   * - Cover
     - Task
     - Step
   * - The watched request is answered, and its ID is accepted again in the
       cycle in which its response is taken
     - ``reach``
     - 4
   * - The watched fence is acknowledged after a response was buffered
       ahead of it
     - ``reach``
     - 5
   * - A fill is installed
     - ``reach``
     - 8
   * - A covered fill of a request from before the watched fence takes the
       compare port (the case that ``l1 install`` judges)
     - ``reach``
     - 8
   * - An applied fence covers a valid entry when it takes the compare port
     - ``reach``
     - 9
   * - A fill older than the watched fence and covered by it takes the
       compare port (the case that ``l1 fill`` judges)
     - ``reach``
     - 9
   * - A fence is acknowledged after it covered a valid entry
     - ``reach``
     - 11
   * - The slot of the watched fill is resent
     - ``answer_reach``
     - 13
   * - The watched fill is in the second stage at delay 2, and is presented
       at delay 3
     - ``answer_reach``
     - 14, 15
   * - Six fills of lower-numbered slots take the compare port before the
       watched fill
     - ``answer_reach``
     - 22
   * - The watched request is answered 6, 8 and 9 cycles after it is
       accepted
     - ``bound_reach``
     - 11, 13, 14

An answer 10 cycles after acceptance is not reached within the 18 steps of
``bound_reach``, so ``l1 bound`` holds with two cycles to spare for the
requests that it covers.

``answer_reach`` needs a depth of 24 because of the fill gap of ``l1
answer``. The miss of a watched request is handed over at step 6 at the
earliest, so its fill arrives at step 12 and its watch starts at step 13.
Six fills taken first also need three lower-numbered slots that each fill
and then answer themselves. At its earlier depth of 12 the task reached none
of its four cover points, at 25-bit and at 8-bit (``BSW_SEQ_NARROW``) fence
numbers alike, and each point run alone was unreached as well. With the fill
gap assumption removed from a copy of the checker, the first three points
were reached at steps 8, 9 and 10 within depth 12, which are the steps that
the task reached before the gap was added. The failure therefore came from
the depth and not from an over-constrained environment, and ``l1 answer`` is
not vacuous on that account.

.. list-table:: Where the assumptions of the L1 tasks are proved
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Proved by
   * - A request is held until it is accepted, privilege 2 and access type
       3 are not used, and an ID is not reused before its response is taken
     - The request port rules of the interface specification (the core)
   * - NET side of the L1 contract
     - The network proofs, which assert it with the same contract and
       ``L1_INDEX``. They assume ``p_fill_count`` of the slice contract,
       which no slice proof closes yet.
   * - SHOOT side of the fence contract
     - ``shoot fence`` and ``shoot harts``, with ``SLICE`` 0 for the L1
       targets
   * - L1 side of the L1 contract (``l1 fence`` only)
     - The other L1 tasks, under the same environment
   * - The restrictions of ``l1 bound`` and ``l1 answer``
     - Nothing. They narrow each check to the runs that its row states.
       The fill gap of ``l1 answer`` (no fill within 6 cycles of its miss)
       rests on the count of the network and slice path, not on a proof.

``p_fill_window`` lets the count of a fill lie up to 77 fences below the
stamp of its miss. A slice sends a lower count when a miss joins a walk
result that was held while fences of other contexts finished, so the L1
proofs cover that case. Before the window was widened, when it still started
at the stamp, the six proved tasks were run once on a copy of the tree in
which the rule read "the fill's count is at most four fences ahead of the
last fence sent to the L1 and fewer than 124 behind it", with no bound from
the stamp, and each passed in 24 s to 60 s.

Shootdown proof
~~~~~~~~~~~~~~~

``bsw_shoot`` is proved on its own at the formal size, one hart and two
slices, so it has four fence targets: L1s 0 and 1 on bits 0 and 1 of
``l1_ack`` and the two slices on ``slice_ack`` (task ``shoot fence``). Task
``shoot harts`` proves the same properties with two harts, six targets, so
that fences of different harts share the queues' arbiter, the in-flight
table and the done pulses. The checker
``rtl/formal/bsw_formal_shoot.sv`` is bound to the unit by
``rtl/formal/bsw_formal_bind_shoot.sv``. It instantiates one fence contract
per target with the SHOOT side asserted and the TARGET side assumed, the
count contract with the SHOOT side asserted (see `Count contract`_), and the
port checks of ``rtl/sva/bsw_formal_twin_shoot.sv``. Every other input is
free. A hart may withdraw a presented fence or change its operands, and the
starve flags, the aged flags and ``ac_waiting`` change at will, so no
property depends on the behaviour of the cores or of the units that raise
those flags. ``rst_n`` is low in the first cycle and free afterwards.

The fence contract ``rtl/sva/bsw_contract_fence.sv`` covers the boundary
between ``bsw_shoot`` and one target. ``SHOOT_ASSERT`` and ``TARGET_ASSERT``
choose whether each side's properties are assertions or assumptions, and
``SLICE`` adds the A/D hold rules of a slice. In simulation
``rtl/sva/bsw_bind_contract_fence.sv`` binds one instance with both sides
asserted into every L1 and every slice. The contract exports the last
sequence number broadcast (``last_seq``), the number of fences the target has
not acknowledged (``open_count``) and the number of the last fence it has
acknowledged (``acked_seq``), so that a target's proof can relate them to its
own counts.

.. list-table:: Fence contract
   :header-rows: 1
   :widths: 20 14 66

   * - Property
     - Side
     - Rule
   * - ``p_seq_next``
     - SHOOT
     - A broadcast carries the number one past the previous broadcast. The
       first after reset carries 1.
   * - ``p_open_limit``
     - SHOOT
     - A fence is broadcast only while fewer than four fences are
       unacknowledged by the target.
   * - ``p_aged_stop``
     - SHOOT
     - No fence is broadcast two cycles after the target's aged flag was
       high, so at most two fences follow the rise of the flag.
   * - ``p_hold_bcast``
     - SHOOT, slice
     - A fence is broadcast only if ``ac_hold`` was high in the two previous
       cycles and ``ac_issued`` was low two cycles before.
   * - ``p_hold_idle``
     - SHOOT, slice
     - While ``ac_hold`` is low, no fence is broadcast and none is
       unacknowledged by the slice.
   * - ``p_ack_open``
     - TARGET
     - ``fence_ack`` pulses only while a fence broadcast in an earlier cycle
       is unacknowledged. An acknowledgment carries no number, so it counts
       for the oldest unacknowledged fence.
   * - ``p_issue_hold``
     - TARGET, slice
     - ``ac_issued`` rises only after a cycle with ``ac_hold`` low.
   * - ``p_issue_wait``
     - TARGET, slice
     - ``ac_issued`` rises only after a cycle with ``ac_waiting`` high.

The contract, the checker and the port checks write every property as a
clocked assertion of one expression, which SymbiYosys and Verilator both
read, so the proof and the simulation check the same text.

The shootdown proofs take the TARGET rows of every target as assumptions
(``p_ack_open`` of each L1 and slice, ``p_issue_hold`` and ``p_issue_wait``
of each slice) and assert the SHOOT rows of every target, the port checks
below and the lemmas. Counts are kept modulo 256 and compared
over the window that the design allows, at most four fences in flight and
four queued.

.. list-table:: Port checks of the shootdown unit
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Rule
   * - ``a_done_acked``
     - The fences done up to any cycle were acknowledged by every target at
       least two cycles earlier.
   * - ``a_done_prompt``
     - A fence that every target has acknowledged is done two cycles after
       the last acknowledgment. With ``a_done_acked`` this fixes each done to
       exactly one cycle, so no fence gets a second done or none.
   * - ``a_done_single``, ``a_done_open``, ``a_done_flight``
     - At most one done per cycle, a hart's done only while one of its
       fences is broadcast and not done, and at most four fences broadcast
       and not done.
   * - ``a_queue_count``, ``a_queue_room``
     - At most four fences of a hart are accepted and not broadcast, and
       ``fence_ready`` is high only while fewer than four are.
   * - ``a_next_seq``
     - ``fence_next_seq`` is one past the last number broadcast.
   * - ``a_ready_reset``
     - ``fence_ready`` is low in reset and in the first cycle after it.
   * - ``a_ready_starve``, ``a_ready_aged``
     - ``fence_ready`` is low in the cycle after any starve flag or the aged
       hold was high.
   * - ``a_ready_issued``, ``a_ready_hold``, ``a_accept_issued``
     - ``fence_ready`` is high only if ``ac_hold`` is high and was high in
       the previous cycle and no ``ac_issued`` was high in the previous
       cycle. No fence is accepted while any ``ac_issued`` is high.
   * - ``a_ready_wait``
     - While an AtomicCompare waited in the previous cycle, ``fence_ready``
       is high only for a hart that is owed its acceptance from the end of
       the last turn.
   * - ``a_turn_owed``
     - A turn (``ac_hold`` low) starts only when no hart that presented a
       fence at the end of the last turn, and kept presenting it while its
       port stayed open, is still waiting for its acceptance.
   * - ``a_turn_idle``, ``a_turn_accepted``
     - While ``ac_hold`` is low, every fence broadcast is done, and every
       fence accepted is done unless the turn started with the aged hold
       raised.
   * - ``a_bcast_issued``, ``a_bcast_aged``
     - No fence is broadcast while any ``ac_issued`` is high or was high in
       the previous cycle, or after a cycle with the aged hold raised.
   * - ``a_aged_hold``
     - The aged hold is the OR of every aged flag in the previous cycle.

The port checks count fences from the ports only and run unchanged in every
top-level test but the reset smoke test, where
``rtl/sva/bsw_formal_twin_bind_shoot.sv`` binds them to
``bsw_shoot``. They read the hart of a broadcast from its message, so at the
full size simulation checks them per hart as well.

One fence, whose sequence number is a free constant chosen by the prover, is
watched from its broadcast to its done. ``a_done_hart`` asserts that its done
pulses on the hart named in its broadcast message, so with the counts above
every hart gets exactly the dones of its own fences, in the global order.

The lemmas relate the contract and port counts to the unit's state: the
occupancy, head pointer and live bits of the in-flight table, each entry's
acknowledgment bits against each target's count and its hart against the
hart counts, the per-target pointers and registered acknowledgments, each
queue's occupancy, pointers and the sequence and hart fields of every
occupied entry, and the turn registers and owed flags against the port
monitors. With them both tasks close at depth 4.

``shoot reach`` and ``shoot harts_reach`` are cover tasks that show the
proofs are not vacuous: a done, four fences in flight, a full queue behind
them, a turn after a done, a turn under the aged hold with fences queued, an
acceptance while an AtomicCompare waits, and a done of the last hart while
both harts have fences in flight are all reached, the deepest at step 11.

The proofs say nothing about progress. Whether every accepted fence is
broadcast and done depends on the targets' acknowledgments, which the
contract does not bound. The latency targets of 96 and 128 cycles, the
latency reports and the wait of an AtomicCompare (``a_ac_wait``) are
checked only in simulation, by ``bsw_shoot_sva``, ``bsw_top_sva`` and the
target tests.

Task ``shoot msg`` (two harts) checks the operands of every broadcast. One
accepted fence is watched, chosen by the prover as the n-th acceptance of
one hart, and its fields are decoded at the port by the form table of the
interface specification. When that hart's n-th broadcast is sent, its type,
hart, ``BCAST``, ``NOP``, V, G-stage and filter fields must match wherever
the form uses them (``a_msg_operands``). Two lemmas carry the recorded
fields through the hart's queue. The task is proved by k-induction at depth
4. At 8-bit fence numbers it took 68 s on yices. At 25 bits its induction
step on yices was stopped unfinished after 10 minutes, and on bitwuzla it
proved in 58 s, so it runs on bitwuzla. The watched acceptance number is
drawn from a free constant of its own, because a 25-bit number no longer fits
beside the hart in one 32-bit constant. Two covers in ``shoot harts_reach`` show a broadcast
HFENCE.VVMA with an address and an ASID from hart 1 at step 5 and an
HFENCE.GVMA of one VMID at step 6. Without this task, ``shoot harts`` passes
with ``BCAST`` forced to 0 in every broadcast, although the L1s of every
other hart then keep the entries that a broadcast fence covers, because the
L1 and slice proofs take the message as a free input. ``shoot msg`` runs in
``make formal``.

Its simulation twin is in ``bsw_formal_twin_shoot`` and is switched on by
``CHECK_OPERANDS`` in ``rtl/sva/bsw_formal_twin_bind_shoot.sv``, so it runs
in every top-level test. It follows every fence, not one watched fence. Each
accepted fence is decoded at the port by the same form table into a value
and a mask of the fields its form uses, and kept by its hart's acceptance
count. There is one concurrent property for each property of the task.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proved in ``shoot msg``
     - Twin
   * - ``a_msg_operands``
     - ``a_msg_operands``: every broadcast of a hart matches, under the mask,
       the oldest fence of that hart not yet broadcast
   * - ``a_lemma_cmd_taken``
     - ``a_msg_recorded``: the hart's queue holds exactly the fences that
       were accepted and not yet broadcast
   * - ``a_lemma_cmd_entry``
     - ``a_msg_queue_entry``: every occupied entry of a hart's queue matches
       its fence under the mask. The entry at offset *k* from the read
       pointer is compared with the fence accepted *k* places after the
       oldest one not yet broadcast. The queue memory has no port, so the
       twin reads it and the read pointer through the hierarchy of
       ``bsw_shoot``.

The proof instance leaves ``CHECK_OPERANDS`` at 0, because no lemma ties the
twin's record to the queues. A Yosys elaboration of the ``shoot msg``
configuration gives the same cells and checks with the operand twin in the
file as without it. The shoot tasks were not run again after the change. The
new ports of the twin are not connected in the proof instance, and
``read_slang`` warns about each of them.
``bsw_shoot_sva`` also compares every broadcast message with a decode of
its own, as immediate assertions in procedural code.

The twin was checked with three deliberate test bugs, each applied to a copy
of the RTL and not in the design. In each copy ``bsw_shoot_sva`` was left out
of the file list, so only the twin could see the messages, and
``dv/top/test_top_fences.py`` was run (reduced build, seed 1). The first two
were run when the twin compared the queue head only, which is why they fail
on ``a_msg_queue_head``. The third was run with the check of every entry and
again with the head-only twin, on the tree before the fence numbers were
widened.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Test bug
     - Result
   * - The decode takes the VPN of every form from rs1 bits 47:10, the
       HFENCE.GVMA field
     - Failed at 2,008 ns in ``FenceSweepAcrossWalk`` on
       ``a_msg_queue_head`` of hart 1, before the fence was broadcast
   * - The broadcast register clears ``BCAST`` in every message
     - Failed at 2,010 ns in ``FenceSweepAcrossWalk`` on ``a_msg_operands``
       of hart 1, at the first broadcast of a fence accepted with its
       ``BCAST_EN`` bit set
   * - A fence accepted while its hart's queue holds two or more is stored
       with ``BCAST`` inverted, so the bad entry is written behind another
     - Failed at 39,948 ns in ``AsidReuseOtherVmid`` on
       ``a_msg_queue_entry`` of hart 1, queue entry 3. With the head-only
       twin on the same copy, ``a_msg_queue_head`` failed one cycle later,
       at 39,950 ns, when the entry reached the head

The TARGET side that the shootdown proofs assume is asserted by the L1 tasks
for the L1s and by the slice proofs for the slices, with the same contract
and ``SLICE`` parameter. ``shoot reach`` and ``shoot harts_reach`` were run
again and reach every cover.

Count contract
~~~~~~~~~~~~~~

The count contract ``rtl/sva/bsw_contract_count.sv`` covers the numbers that
``bsw_shoot`` hands to ``bsw_net``: the fence broadcast, ``fence_next_seq``
and the network's ``miss_aged`` flag. ``SHOOT_ASSERT`` and ``NET_ASSERT``
choose whether each side's properties are assertions or assumptions. The
shootdown tasks assert the SHOOT side and assume the NET side, and the
network tasks do the reverse. In simulation
``rtl/sva/bsw_bind_contract_count.sv`` binds one instance with both sides
asserted into ``bsw_top``. The contract exports the number of the last fence
broadcast (``fence_last``). The shootdown checker relates it to the count of
broadcasts of its port checks.

.. list-table:: Count contract
   :header-rows: 1
   :widths: 20 14 66

   * - Property
     - Side
     - Rule
   * - ``p_fence_step``
     - SHOOT
     - A broadcast carries the number one past the previous broadcast, and
       the first after reset carries 1.
   * - ``p_next_seq``
     - SHOOT
     - ``fence_next_seq`` is one past the fence broadcast in the same cycle,
       or one past the last fence broadcast if there is none.
   * - ``p_aged_hold``
     - SHOOT
     - No fence is broadcast two cycles after ``miss_aged`` was high.
   * - ``p_aged_reset``
     - NET
     - ``miss_aged`` is low in the first cycle after reset.

Sequencer contract
~~~~~~~~~~~~~~~~~~

The sequencer contract ``rtl/sva/bsw_contract_seq.sv`` covers the fence
events that ``bsw_l2_fence`` hands to the rest of its slice. Task
``slice_fence seq`` asserts it (``SEQ_ASSERT`` 1) in
``bsw_formal_l2_fence``, and ``slice_fence walk`` assumes it (``SEQ_ASSERT``
0) and reads the contract's monitor of the fence in progress, its message
and the last finished number. In simulation
``rtl/sva/bsw_bind_contract_seq.sv`` binds it, asserted, to the sequencer
of every slice.

.. list-table:: Sequencer contract
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Rule
   * - ``p_seq_count``
     - ``sf_seq`` is the number of the last fence finished, and 0 after
       reset.
   * - ``p_seq_apart``
     - A start and a finish never share a cycle.
   * - ``p_seq_start``
     - A fence starts only while none is in progress, with the number one
       past ``sf_seq``.
   * - ``p_seq_finish``
     - A fence finishes only while one is in progress, and not in the cycle
       after its start.
   * - ``p_seq_msg``
     - ``sf_msg`` keeps the message of the fence in progress until it
       finishes.

To tie the contract's monitor to the unit, ``bsw_formal_l2_fence`` adds
lemmas that its fence in progress, its start flag and its message equal the
sequencer's own state. With them ``slice_fence seq`` closes at depth 3 as
before.

Network proof
~~~~~~~~~~~~~

The network proofs bind ``rtl/formal/bsw_formal_net.sv`` to ``bsw_net`` at
the formal size. The checker places the contract checker ``bsw_contract_l1``
on each L1 port and ``bsw_contract_slice`` on each slice port, with the
network side of both asserted and the other side assumed, and drives one
fence broadcast to all of them. The table lists every assumption.

.. list-table:: Assumptions of the network proofs
   :header-rows: 1
   :widths: 28 22 50

   * - Source
     - Name
     - Rule
   * - ``bsw_contract_slice``, slice side
     - ``p_fill_stable``
     - A presented fill stays presented and unchanged until it is taken.
   * - ``bsw_contract_slice``, slice side
     - ``p_fill_open``
     - A fill names a miss that is open at that slice.
   * - ``bsw_contract_slice``, slice side
     - ``p_fill_count``
     - The fill's count is at most 77 fences behind the miss's stamp and at
       most four fences past the last fence broadcast, as ``p_fill_window``
       of the L1 contract has it, and that fence is less than
       ``124 - 2 * NUM_SLICES`` fences past the stamp. The count is less
       than ``96 - 2 * NUM_SLICES`` fences behind the last fence broadcast.
   * - ``bsw_contract_l1``, L1 side
     - ``p_miss_stable``
     - A presented miss stays presented and unchanged until it is taken.
   * - ``bsw_contract_l1``, L1 side
     - ``p_miss_index``
     - A miss names its own L1.
   * - ``bsw_contract_l1``, L1 side
     - ``p_miss_home``
     - The home slice that a miss carries is the fold of its VPN. The
       network routes by the carried field, so its proof that every miss
       reaches the slice of the fold rests on this rule.
   * - ``bsw_contract_l1``, L1 side
     - ``p_miss_fresh``
     - A miss uses no slot whose fill the L1 has not received.
   * - ``bsw_contract_l1``, L1 side
     - ``p_miss_stamp``
     - A presented miss is less than 96 fences behind the last fence
       broadcast.
   * - ``bsw_contract_l1``, L1 side
     - ``p_open_age``
     - A miss taken from the L1 and not yet filled is at most 71 fences
       behind the last fence broadcast and never ahead of it.
   * - ``bsw_contract_count``, shootdown side
     - ``p_fence_step``
     - Each fence broadcast carries the number after the previous one.
   * - ``bsw_contract_count``, shootdown side
     - ``p_next_seq``
     - ``fence_next_seq`` is one past the last fence broadcast, counting a
       fence broadcast in the same cycle.
   * - ``bsw_contract_count``, shootdown side
     - ``p_aged_hold``
     - No fence is broadcast two cycles after ``miss_aged`` is high.
   * - Checker, ``net bound`` only
     - Ready
     - The home slice's ``miss_ready`` is high from the cycle in which the
       watched miss is taken until the slice takes it.

Every network task assumes the shootdown side of the count contract and
asserts its network side. ``net exact`` needs the numbering and the aged hold
to show that no stamp held in the network comes near a wrap, so a number
ahead of the count is never flagged. One miss ID is watched. It is a
free constant, so the proofs cover every ID. The checker follows every ID
through the network with one bit for the miss path and one for the fill
path, and the lemmas state where each open ID is. An ID open at its L1 is in
exactly one of the miss path, a slice and the fill path, and within a path
in exactly one skid register, buffer entry, fill buffer entry or fill
register, with the stamp recorded at its L1. A skid register holds a miss of
its own L1 whose carried home slice is the fold of its VPN. The checker also records the count of every
fill as the network takes it, and the ``net aged`` and ``net exact`` tasks
compare the fill buffer entries with those records. In a fill buffer, a head
that lost its L1's round robin in the last cycle is first in that round
robin, so it leaves in this cycle, and a full buffer always has such a head.
Each position therefore has its own limit on the fences since the fill was
taken and on the age of the watched fill: one cycle in the second entry,
two at a head that has not lost, three at a head that has, and four at the
L1's fill register. The bound task needs depth 6 because a miss that meets a
full buffer and a lost round robin stays in the network for three cycles.

The four network proofs read the network and the checkers with
``BSW_SEQ_NARROW``, so fence numbers are 8 bits wide and the aged limit is
64 fences. This is a reduction of the proof, like the formal size of two L1s
and two slices. At 25 bits the induction steps of the network tasks did not
finish within their limits with bitwuzla, and that of ``net aged`` did not
finish with yices, boolector or abc pdr either.
Without the fill buffer lemma the step of ``net once`` fails within seconds
on the L1's fill window, so the solver time goes into the 25-bit window
arithmetic of the fill buffers. A form of that lemma stated against the
fence at which each fill entered the network did not finish either. The
network logic depends on the width only through the stamp comparisons, whose
limits are derived from ``BSW_AGE_LIMIT`` at both widths.

Two bounded tasks run the same checkers at 25 bits from reset to depth 5.
``net wide`` asserts the properties of ``net once``, ``net aged`` and ``net
exact`` with the lemmas, and ``net bound_wide`` those of ``net bound`` under
its own assumption. In five steps a miss reaches its slice buffer and a fill
reaches its L1, so they check the 25-bit message fields and the delivery
paths end to end. No cover shows which aged cases they reach.

The network and slice contract ``rtl/sva/bsw_contract_slice.sv`` covers the
boundary between the network and one slice. It keeps a monitor of every ID
that the slice has taken and not yet filled, with its stamp, and of the last
fence broadcast, and exports them (``miss_open``, ``miss_stamp``,
``fence_seq``). ``NET_ASSERT`` and ``SLICE_ASSERT`` choose whether each
side's properties are assertions or assumptions. In simulation
``rtl/sva/bsw_bind_contract_slice.sv`` binds it with both sides asserted on
every slice port of ``bsw_top``, and ``dv/unit/slice/bsw_slice_unit_bind.sv``
binds one instance to the ports of the slice pipeline testbench.

.. list-table:: Network and slice contract
   :header-rows: 1
   :widths: 20 10 70

   * - Property
     - Side
     - Rule
   * - ``p_miss_stable``
     - NET
     - A miss that is presented and not taken is presented again in the
       next cycle with the same message.
   * - ``p_miss_home``
     - NET
     - The miss's VPN folds to this slice.
   * - ``p_miss_l1``
     - NET
     - The miss ID names an existing L1.
   * - ``p_miss_fresh``
     - NET
     - No miss names an ID that is open at this slice.
   * - ``p_miss_age``
     - NET
     - A presented miss is at most 71 fences behind the last fence
       broadcast and never ahead of it.
   * - ``p_open_age``
     - NET
     - The stamp of every ID open at this slice is at most 71 fences behind
       the last fence broadcast and never ahead of it.
   * - ``p_fill_stable``
     - SLICE
     - A fill that is presented and not taken is presented again in the next
       cycle with the same message.
   * - ``p_fill_open``
     - SLICE
     - A fill names an ID that is open at this slice.
   * - ``p_fill_count``
     - SLICE
     - The fill's count is at most 77 fences behind the stamp of its miss
       and at most four fences past the last fence broadcast, and that fence
       is less than ``124 - 2 * NUM_SLICES`` fences past the stamp. The count
       is less than ``96 - 2 * NUM_SLICES`` fences behind the last fence
       broadcast, one fence less for each cycle that a fill can spend in the
       network.

``p_miss_age`` and ``p_open_age`` use the limit of ``p_open_age`` in the L1
contract (``OPEN_AGE`` is 72 in both). The network tasks prove them from that
rule, which they assume, and from their own lemmas: every L1 contract and
every slice contract see one broadcast, so their last fences are equal, an ID
open at a slice is open at its L1 with the same stamp, and a miss in a slice
buffer is open at its L1 and carries the stamp recorded there.

Memory contract
~~~~~~~~~~~~~~~

``rtl/sva/bsw_contract_mem.sv`` states the rules of the AXI5 manager and the
PMA/PMP check port of one slice, as the interface specification gives them.
Parameter ``SLICE_ASSERT`` makes the slice's rules assertions and
``MEM_ASSERT`` the memory's, and 0 makes them assumptions. In simulation,
``rtl/sva/bsw_bind_contract_mem.sv`` binds it on every slice with both sides
asserted, so the testbench memory and PMA/PMP checker are checked too.
``dv/unit/mem/bsw_mem_unit_bind.sv`` binds it the same way to ``bsw_mem`` in
the memory port testbench, whose ports are those of the slice. The
monitor state (open reads and AtomicCompares by ID, the AtomicCompare being
sent, the open check count, the held handshakes and the compare value) is
exported for the lemmas of the proofs.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Property
     - Side
     - Rule
   * - ``p_ar_stable``, ``p_aw_stable``, ``p_w_stable``, ``p_pmp_stable``
     - SLICE
     - A request that was not taken is presented again with the same ID,
       address, data, ``wlast`` or PMA/PMP fields.
   * - ``p_ar_fields``
     - SLICE
     - A read is one aligned 8-byte INCR beat with the PTE attributes.
   * - ``p_aw_fields``
     - SLICE
     - A write is an aligned AtomicCompare of two 8-byte beats, INCR for
       address bit 3 clear and WRAP for bit 3 set.
   * - ``p_ar_id_free``, ``p_aw_one``, ``p_ar_aw_ids``
     - SLICE
     - A new AR or AW takes an ID with no transaction outstanding, counted
       from the first cycle of its valid, and a new AW comes only after both W
       beats of the previous AtomicCompare are taken. Because IDs are 3 bits
       wide, at most eight reads are outstanding.
   * - ``p_aw_with_w``, ``p_w_inside``, ``p_w_fields``
     - SLICE
     - W beat 0 is presented in the first cycle of its AW, W comes only for
       the AtomicCompare being sent, ``wstrb`` is all ones, and ``wlast`` is
       set on beat 1 only.
   * - ``p_w_swap``
     - SLICE
     - Beat 1 is beat 0 with A set, and D set or kept.
   * - ``p_rb_ready``
     - SLICE
     - ``rready`` and ``bready`` are low in the first cycle after reset and
       high afterwards.
   * - ``p_r_open``, ``p_b_open``
     - MEM
     - An R beat has ``rlast`` set and an ID of an open read or of an
       AtomicCompare whose AW and both W beats were taken. A B response has
       the ID of such an AtomicCompare.
   * - ``p_pmp_rsp_open``
     - MEM
     - A PMA/PMP response comes only while an accepted check is unanswered.
   * - ``p_*_ready_limit``, ``p_*_latency``
     - MEM
     - With ``LIMITS`` 1, the readiness and latency limits of the cluster
       environment (``READY_WAIT``, ``LAT_READ``, ``LAT_ATOMIC`` and
       ``LAT_PMP``). The simulation binding and the exactly-once proofs
       leave them out.

Slice exactly-once proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/slice_once.sby`` proves on ``bsw_slice`` that every miss accepted
from the network is answered by exactly one fill with its ID. The slice has
the parameters it has inside ``bsw_top_formal``: one walk engine, 16 rows of
2 ways, 2 CAM entries, 2 MSHR entries and 2 entries in each walk cache. One
miss ID is watched. It is a free constant chosen by the prover, so the proof
covers every ID. The checkers count the copies of the watched ID in every
place that can hold a miss, and assert that the count is one while the ID is
open (accepted and its fill not yet taken) and zero otherwise. A fill with
the watched ID is presented only while it is open, so no miss is answered
twice or without a request.

.. list-table:: Places that hold a miss
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Places
   * - ``bsw_l2``
     - The two intake entries between head and tail, P1, P2 and P3
       lookups, the four park entries between head and tail,
       the six response queue entries, the fill output register, and a flag
       for a miss handed to the MSHR
   * - ``bsw_mshr``
     - Every entry that is not free, whatever its state (HOLD, WALK, JOIN,
       ANSWER, RETRY or DOOM), and the output register
   * - ``bsw_walk``
     - The busy engine, by its MSHR index, and the output register

The proof is split at the internal ports of the slice, and each unit has its
own checker in ``rtl/formal``, bound to the unit. In the unit tasks (``l2``,
``mshr``, ``walk`` and ``mem``) the rules of a neighbouring unit are
assumptions. Task ``slice`` reads the whole slice with every unit checker
and the slice checker ``bsw_formal_slice_once``, and ``BSW_SLICE_WHOLE``
turns those assumptions into assertions, so they are proved there against
the real neighbour. The slice checker ties the units' views together: the L2
and the MSHR watch one ID, the L2's flag of a miss in the MSHR equals the
MSHR's own record, and the walks open in the walk unit are those that the
MSHR holds as walking.

.. list-table:: Internal port rules
   :header-rows: 1
   :widths: 22 18 60

   * - Rule
     - Proved by
     - Statement
   * - ``a_mshr_answer``
     - ``bsw_mshr``
     - The MSHR answers the watched ID only while the L2 has handed it a
       miss with that ID that is not yet answered.
   * - ``a_alloc_closed``
     - ``bsw_l2``
     - The L2 does not allocate the watched ID while the MSHR holds it.
   * - ``a_walk_answer``
     - ``bsw_walk``
     - The walk unit answers an MSHR index only while its walk is open.
   * - ``a_walk_closed``
     - ``bsw_mshr``
     - The MSHR dispatches no index whose walk is open.
   * - ``a_req_aligned``
     - ``bsw_walk``
     - Every request to the memory port has an 8-byte aligned address.

The L2 checker also asserts that a P3 lookup leaves by at most one way
(answer, park buffer or MSHR). The lemmas that make the proofs inductive state where the
state of a unit stands. In the L2, the intake pointers and count agree, the
intake is not full while ``miss_ready`` is high, the park pointers and count
agree, the response queue pointers and count agree, and the park and response room that P0 checks
holds for the lookups in P1 to P3 (count plus lookups in flight at most 4
and 6). In the MSHR, the free pointer is the lowest free entry from the
second cycle after reset, the one-hot grant of a presented walk request
names its index, an entry is ANSWER exactly when the engine holds it, an entry is WALK or DOOM exactly when its walk is open, and a JOIN entry
has another entry as its leader, in HOLD, WALK or DOOM, with the same V,
VMID and ASID. In the walk unit, the engine state is a defined state and the
PTE address registers are 8-byte aligned. No lemma reads ``p3_match`` of the
MSHR or the taint flops of the walk engines. A JOIN entry that was given its
leader through ``p3_match`` is covered by the induction depth of 3 instead.

The memory port proof relates the ring pointers of ``bsw_mem`` to the open
check count of the contract, places every AXI ID either in the AR register,
in the AW and W registers, or among the contract's open reads and
AtomicCompares, and keeps the swap value in the W register equal to the
compare value sent with A and D set. It assumes that the walk engine sends
8-byte aligned addresses, which task ``slice`` proves.

Task ``slice`` also proves the target side of ``bsw_contract_fence`` for the
slice and assumes its shootdown side. Three more lemmas carry it. The count
of unacknowledged fences in the contract equals the fences in the slice
sequencer's queue, plus the one it is working on, plus a pending
acknowledgment. The sequencer's queue pointers agree with its count, and its
state is a defined one. The ``ac_issued`` register of the memory port equals
the tracker's record of an open AtomicCompare. ``fill_ready`` is free. The
network is constrained only by two rules, which are written in the slice
checker with the same expressions as ``p_miss_stable`` and ``p_miss_fresh``
of ``bsw_contract_slice``: a miss is held stable until it is accepted, and an
open ID is not presented again. The memory is constrained by the MEM side of
``bsw_contract_mem``. Task ``slice_once contracts`` replaces the two
network rules with the contract text (see below).

.. list-table:: Assumptions and guarantees of task ``slice``
   :header-rows: 1
   :widths: 26 14 60

   * - Contract
     - Side
     - Properties
   * - ``bsw_contract_mem``
     - MEM, assumed
     - ``p_r_open``, ``p_b_open``, ``p_pmp_rsp_open``
   * - ``bsw_contract_mem``
     - SLICE, asserted
     - ``p_ar_stable``, ``p_ar_fields``, ``p_ar_id_free``, ``p_ar_aw_ids``,
       ``p_aw_stable``, ``p_aw_fields``, ``p_aw_one``, ``p_aw_with_w``,
       ``p_w_inside``, ``p_w_stable``, ``p_w_fields``, ``p_w_swap``,
       ``p_rb_ready``, ``p_pmp_stable``
   * - ``bsw_contract_fence``, ``SLICE`` 1
     - SHOOT, assumed
     - ``p_seq_next``, ``p_open_limit``, ``p_aged_stop``, ``p_hold_bcast``,
       ``p_hold_idle``
   * - ``bsw_contract_fence``, ``SLICE`` 1
     - TARGET, asserted
     - ``p_ack_open``, ``p_issue_hold``, ``p_issue_wait``
   * - Network rules of ``bsw_formal_slice_once``
     - NET, assumed
     - ``a_miss_stable`` (as ``p_miss_stable``), ``a_miss_closed`` in
       ``bsw_formal_slice_l2`` (as ``p_miss_fresh`` for the watched ID)
   * - Slice rules of ``bsw_formal_slice_once`` and ``bsw_formal_slice_l2``
     - SLICE, asserted
     - ``p_fill_stable`` (as ``p_fill_stable``), ``p_fill_open`` (as
       ``p_fill_open`` for the watched ID), ``p_held_once``

Each task was checked against at least one deliberate test bug on a copy of
the tree. None of them is in the design.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Fault
     - Task
     - Result
   * - A miss joins a leader whose walk result the MSHR takes in the same
       cycle
     - ``slice_once slice``
     - Induction fails
   * - The response queue also takes a pipeline answer that bypasses it
     - ``slice_once l2``
     - Induction fails
   * - The park room check lets a fifth miss into the park buffer
     - ``slice_once l2``
     - Induction fails
   * - A RETRY entry stays in RETRY after its answer
     - ``slice_once mshr``
     - Induction fails
   * - The walk output register drops a result that was not taken
     - ``slice_once walk``
     - Induction fails
   * - A read ID is taken without checking that it is free
     - ``slice_once mem``
     - Induction fails
   * - ``arlen`` is 1
     - ``slice_once mem``
     - Induction fails

Task ``slice_once reach`` (cover mode, not in ``make formal``) shows that the
watched miss can be answered after a walk. It reaches such an answer at step
9. On this machine, under a load average of 8 to 12 on 8 cores, ``slice``
took 47 s to 151 s, ``l2`` 27 s, ``mem`` 6 s, ``walk`` 3 s and ``mshr`` 2 s,
each run by itself, with 8-bit fence numbers. ``slice`` is now run by hand,
because ``slice_once contracts`` proves everything it proves.

The proofs show that no miss is lost or answered twice. They do not show
that a miss is answered within a bound, because a fence stream or repeated
retries can hold a miss for longer than any induction depth reaches. The
answer bound is checked in simulation by ``a_answer_bound``.

Task ``slice_once contracts`` proves the slice side of
``bsw_contract_slice`` (``p_fill_stable``, ``p_fill_open`` and
``p_fill_count``) on the whole slice, with the network side of the same
contract assumed. It reads everything that task ``slice`` reads. The two
network rules that ``slice`` assumes in its checkers' words are asserted
here instead, so they follow from the contract text and are not assumed.
Because the contract checks the fill of every ID, the slice checker adds
lemmas over every ID at this task: an ID is open exactly when one of the 19
places of the table above holds it (the L2's flag of a miss in the MSHR is
replaced by the two MSHR entries and its output register), and no two
places hold one ID. With the same lemmas written as counts per ID instead of
pairs, an earlier run took 768 s.

``p_fill_count`` asks that the number of a fill be at most ``BSW_AGE_FILL``
fences behind the stamp of its miss and at most four past the last
broadcast, and that the stamp be less than ``BSW_AGE_MISS_LIMIT`` fences
behind the last broadcast, both lowered by the network's cycles. The
contracts give it two rules that the slice cannot see for itself.

* A miss can wait in an MSHR entry (HOLD or WALK) for as long as the memory
  and the A/D retries of other walks take, and neither the slice's ``aged``
  output nor ``p_aged_stop`` of the fence contract covers its stamp there.
  The limit holds because the L1 slot of the miss reports its age (see
  "Sequence-number limit" in the interface specification). ``p_open_age``
  of the L1 contract states it for every miss that the L1 has handed over,
  and the network carries it to ``p_miss_age`` and ``p_open_age`` of the
  slice contract, which this task assumes. They also exclude a miss stamped
  ahead of the last broadcast.
* By the protocol, misses may join a walk result held in the walk unit's
  output register until a fence of its context finishes. Fences of another
  context can finish first, and a miss stamped with them is then answered
  with the held number, below its stamp. The case
  ``test_join_waiting_result`` of ``dv/unit/slice/test_slice.py`` makes such
  fills, one to nine fences below the stamp.

The rest comes from the number lemmas of ``bsw_formal_slice_count``, which
bound every number that the slice holds for an answer. They need no stamp of
any ID. Every such number is at most two fences ahead of the finished count
(a RETRY carries the started count), and once it is ``BSW_AGE_LIMIT``
fences behind the finished count its place reports it on ``aged``. From
then on the shootdown unit can broadcast only while the report travels
through the slice's flag and the two flops of ``p_aged_stop``. The lemma
counts those broadcasts as the allowance, one for each of ``aged``,
``cf_aged_q`` and ``cf_aged_qq`` that is still low, and holds the distance
from the number to the last broadcast plus the allowance to
``BSW_AGE_LIMIT`` + 9. A broadcast uses up one unit of allowance, so the sum
never grows. With the stamp of an open miss at or behind the last
broadcast, every fill is then at most ``BSW_AGE_LIMIT`` + 9 fences behind
its miss's stamp, inside the window of ``BSW_AGE_FILL``.

.. list-table:: Number lemmas of ``slice_once count``
   :header-rows: 1
   :widths: 30 70

   * - Place
     - Lemma
   * - Fence sequencer
     - The last broadcast leads the finished count by the queued fences plus
       the one in progress, the started count is the finished count plus
       one while a fence is in progress, and the queued fences carry the
       numbers after it in order. The queue pointers and state are in
       range and agree with the contract's open count.
   * - Walk engine and walk output register
     - A busy engine's result carries the finished count. The output
       register is in the window and, once aged, within the budget.
   * - MSHR result and answer register
     - In the window and, once aged, within the budget.
   * - L2 P2 and P3
     - From the second cycle after reset, the P2 stamp is at most one fence
       behind the finished count, the P3 stamp one behind the P2 stamp, and
       the started count in P3 at most two ahead of the P3 stamp.
   * - L2 response queue
     - A ghost copy keeps the P3 stamp of each answer as it is pushed. The
       answer is at most two ahead of its stamp, the stamps do not
       decrease from head to tail, the P3 stamp is not behind the tail's,
       and the head is in the window and, once aged, within the budget by
       its stamp. The queue pointers and the room kept for lookups in
       flight are those of the exactly-once checker.
   * - Fill output register
     - In the window and, once aged, within the budget.

Task ``slice_once contracts`` adds one more lemma, ``l_stamp_held``, in the
slice checker. Every miss waiting in the L2's intake buffer, the park buffer
or a lookup in P1 to P3 carries the stamp that the network sent with its ID,
which the contract records. The age rules ``p_miss_age`` and ``p_open_age``
then bound the stamp of every waiting miss, so these places need no lemma of
their own against the finished count.

A RETRY pushed while a fence is in progress carries the started count, one
ahead of the finished count, and an answer pushed behind it in the next
cycle can carry the finished count. The queue is then one fence out of
order, so the budget of the head is taken from the P3 stamp of the answer,
which never decreases, and not from its number.

Task ``slice_once count`` proves the number lemmas on the whole slice with
only the shootdown side of the fence contract assumed, without its A/D hold
rules, and with the memory and network inputs free. Task
``slice_once contracts`` assumes them (``BSW_SLICE_COUNT_PROVED``). This is
sound because its environment is a restriction of that of ``count``, which
assumes less. Both tasks have their own copy of the fence contract, and
``l_net_seq`` ties the last broadcast of the network contract to it.

Both tasks are in ``make formal``. On the current RTL, each run alone on a
machine loaded by two layout runs, ``count`` proved by k-induction at depth 2
in 853 s and ``contracts`` at depth 3 in 111 s, both on bitwuzla. In
``.ci/run`` on 8 cores, beside the other tasks, ``count`` took 939 s. The walk
step without the MXR install rule took ``count`` from 251 s to that figure
(899 s in a second run). On yices, ``count`` at depth 2 was stopped
unfinished after 10 minutes in its induction step, on this RTL and before, and so was a version of ``contracts`` that asserted the
number lemmas itself instead of assuming them, after 15 minutes at depth 3.

To check that the lemmas can fail, ``count`` was run once on a copy of the
tree with a deliberate test bug, which is not in the design.

.. list-table:: Deliberate test bugs of ``slice_once count``
   :header-rows: 1
   :widths: 60 40

   * - Fault
     - Result
   * - The L2 response path reports an aged answer at the queue head only,
       not in the fill output register (``rsp_aged`` without ``out_aged``)
     - The base case passes at depth 2, and the induction step fails at
       ``l_fill_budget`` in 8 s. From reset the bug shows only after
       ``BSW_AGE_LIMIT`` fences, which no bounded run reaches.

Slice fence proofs
~~~~~~~~~~~~~~~~~~

The slice's side of the fence protocol is proved on the units of one slice,
each at the size it has inside ``bsw_top_formal``: one hart, one walk engine,
two MSHR entries, L2 banks of 16 rows by two ways, two CAM entries and two
entries in each walk cache. The tasks are in ``formal/slice_fence.sby``. Each
task reads one unit and binds its checker from ``rtl/formal``. The outputs of
the other units are free inputs, except where the assumption table below
constrains them. The watched fence is a free constant sequence number, so a
proof covers every fence. Where a property speaks of a fence that covers an
entry, a walk or a fill, the checker decides coverage from the fence message
and the stored context, by the coverage table of the interface specification
(Fences, Forms and coverage), and not from the design's own compare logic.

.. list-table:: Slice fence properties
   :header-rows: 1
   :widths: 40 16 14 12 18

   * - Property
     - Unit and size
     - Task
     - Engine
     - Proof
   * - The sequencer applies fences one at a time in sequence order. The
       finished count equals the number of acknowledgments, and the started
       count is one ahead of it exactly while a fence is in progress. A fence
       starts with the number after the finished count, a start and a finish
       never share a cycle, a finish comes two cycles or more after its
       start, and ``sf_msg`` is stable from start to finish. The queue never
       overflows and no acknowledgment precedes its fence.
     - ``bsw_l2_fence``
     - ``slice_fence seq``
     - smtbmc, yices
     - k-induction, depth 3
   * - Every context bucket's high three bits plus its lap count equal
       those of the started count. The buckets of a started rs1=x0 fence
       hold numbers from its own up to the started count. A lookup more than
       128 and less than half the number range behind the started count,
       with a covering rs1=x0 fence that started after its number and before
       its P1 cycle, is retried by the buckets. The P2 lookup fields are
       assumed to be those of P1, and each start to carry the number after
       the started count, as ``slice_fence seq`` proves.
     - ``bsw_l2_fence``, 25-bit numbers
     - ``slice_fence far``
     - smtbmc, bitwuzla
     - k-induction, depth 2
   * - A busy walk engine carries the finished count as its stamp. A result
       loaded into the output register carries the finished count of the
       load cycle and does not change while it is held. A walk that is in
       its engine when a covering fence without an address starts is
       answered as RETRY, or carries the number just before that fence. In
       the second case NOCACHE is set unless the result left the engine in
       the start cycle. Such a walk writes nothing into the walk caches after
       the start. A fence with an ASID is taken to cover a walk that is not
       global at its start. A walk that is global at the engine's judgement
       in the cycle after the start, or becomes global later, is left out of
       the NOCACHE, install and stamp checks, because every walk-cache entry
       it writes after that is global or G-stage and no ASID form covers it.
       A walk that has read memory when a covering SFENCE.VMA or HFENCE.VVMA
       with an address finishes does not answer with an entry whose VS-stage
       or single-stage leaf page holds the fence's address, unless the fence
       names an ASID and the entry is global.
     - ``bsw_walk``, one engine
     - ``slice_fence walk``
     - smtbmc, yices
     - k-induction, depth 3
   * - Every walk-cache entry that a fence covers when it starts is invalid
       from the next cycle until it is written again. No install is written
       in the start cycle or the cycle after it. A VS-stage or single-stage
       non-leaf entry is covered by a fence without an address that matches
       its V bit, VMID and ASID, and by every HFENCE.GVMA of its VMID. A
       G-stage non-leaf entry is covered by HFENCE.GVMA without an address
       of its VMID, and a G-stage leaf by HFENCE.GVMA of its VMID whose
       address, if it has one, falls in the leaf's page.
     - ``bsw_pwc``, two entries in each cache
     - ``slice_fence pwc``
     - smtbmc, yices
     - k-induction, depth 2
   * - Every hit or fault that the L2 pipeline queues carries a finished
       count at most one fence behind the current one and not older than its
       miss. Every RETRY carries a started count at most one behind the
       current one and newer than its miss.
     - ``bsw_l2``, 16 rows by 2 ways, 2 CAM entries
     - ``slice_fence l2``
     - smtbmc, yices
     - k-induction, depth 3
   * - When a fence without an address or ASID finishes, no CAM entry that it
       covered at its start is still valid unless written again. The same
       holds for bank entries when the fence covers a whole V=0 or V=1 space
       (SFENCE.VMA with both operands ``x0``, HFENCE.GVMA with both operands
       ``x0``). For one bank entry that the prover chooses, the checker keeps
       the entry's whole V bit, VMID, ASID and G bit, and the same holds for
       every fence form without an address, the ASID and single-VMID forms
       included. A fill stamped before a fence of any form that covers it is
       not installed if the fence started by the fill's P2 cycle, while the
       fill's stamp is at most 120 fences behind the last fence started. An
       address is compared at the larger of the fill's size and its VS-stage
       leaf size, and HFENCE.GVMA covers every V 1 fill of its VMID.
     - ``bsw_l2``, 16 rows by 2 ways, 2 CAM entries
     - ``slice_fence l2fence``
     - smtbmc, yices
     - k-induction, depth 3
   * - Every answer carries the stamp of the last walk result taken, or is a
       RETRY with the finished count of the cycle before it is shown. Every
       result shown to the L2 for install carries the stamp of the last walk
       result taken, and is shown only in the cycle after a take or while
       the L2 has not yet taken it.
     - ``bsw_mshr``, 2 entries
     - ``slice_fence mshr``
     - smtbmc, yices
     - k-induction, depth 2

The walk, L2 and sequencer proofs need strengthening invariants, which are
asserted and proved in the same task. They relate the sequencer queue to the
numbers in flight, the watched fence to the started count, the filter
history and the short forms of old fences, and a marked walk to its engine's
state and stored context.

.. list-table:: Assumptions of the slice fence proofs
   :header-rows: 1
   :widths: 52 20 28

   * - Assumption
     - Tasks
     - Source
   * - Fences arrive in sequence order from 1 (``p_seq_next``), and a fence
       is broadcast only while fewer than four are unacknowledged
       (``p_open_limit``).
     - ``seq``, ``l2``, ``l2fence``, ``slice``
     - ``bsw_contract_fence``, shootdown side
   * - No fence is broadcast two cycles after the slice raises ``aged``
       (``p_aged_stop``), and the A/D hold rules (``p_hold_bcast``,
       ``p_hold_idle``).
     - ``slice``
     - ``bsw_contract_fence``, shootdown side
   * - The network side of the slice contract (``p_miss_stable``,
       ``p_miss_home``, ``p_miss_l1``, ``p_miss_fresh``, and the age
       limits ``p_miss_age`` and ``p_open_age``).
     - ``slice``
     - ``bsw_contract_slice``, network side
   * - The memory side of the memory contract.
     - ``slice``
     - ``bsw_contract_mem``, memory side
   * - The fence events inside the slice follow the sequencer rules of the
       first row (``bsw_contract_seq``).
     - ``walk``
     - ``bsw_contract_seq``, asserted by ``seq``

The tasks that read the fence contract assert its target side
(``p_ack_open``). Task ``slice`` also asserts the slice sides of the slice and
memory contracts, bounded only. ``slice_once contracts`` proves
``p_fill_count`` without a bound (see `Slice exactly-once proofs`_).

The ``pwc`` and ``mshr`` tasks take no assumption. Every other input of every
task is free, which includes page-table data, walk-cache hits and memory
responses.

The stamp rule rests on these rows as follows. A fill leaves the slice from
the L2 response queue, which holds the L2's own answers and the MSHR's
answers. An L2 answer carries a count of its P1 or P2 cycle, and an MSHR
answer carries the stamp of a walk result or the count of the cycle it is
sent. A walk result carries the finished count of the cycle it leaves its
engine, which is the count of the last fence applied when its walk began or
the number of a later fence that was judged not to cover it. A miss that
joined a held walk result takes the result's stamp, which is older than the
miss's own count when fences of other contexts have finished while the result
was held. The windows of ``p_fill_count`` of ``bsw_contract_slice`` and
``p_fill_window`` of ``bsw_contract_l1`` admit such fills down to 77 fences
below the miss's stamp (see `Slice exactly-once proofs`_ for the case that
makes them).

For a fence without an address or ASID, the removal rows combine as
follows. The L2 and walk-cache entries that the fence covered are gone by its
finish. A walk in flight at its start is abandoned with RETRY at the finish or
leaves with a stamp before the fence. A fill with a stamp before the fence is
not installed in the L2, and the L1 drops it by rule 1. The rule-2 row holds
for every fence form.

The proofs leave out by-address fences for bank entries, HFENCE.GVMA with an
address and faults for walks, the transit of stamps through the fill queue,
and the MSHR's mark on a held result. These are checked in simulation only.
The numbers in the response queue and on their way to it, the bound on the
age of a fill's number against its miss's stamp, and the stamps of misses in
the intake buffer, park buffer and pipeline are proved by ``slice_once
count`` and ``slice_once contracts``.

Task ``slice`` runs on the whole slice outside ``make formal``. You run it
with ``cd formal && sby -f slice_fence.sby slice``. It checks, bounded, that
no fill is ahead of the started count or ``BSW_AGE_WINDOW`` fences or more
behind it, with the sequencer checker and its contract bound in, to depth 17.
It takes the age of a miss from the network side of the slice contract. At
8-bit fence numbers, with an age limit of its own in place of the contract's
rules, a run at depth 20 was stopped after 30 minutes in its eighteenth
step.

.. list-table:: Slice fence results
   :header-rows: 1
   :widths: 30 30 40

   * - Task
     - Time
     - Result
   * - ``slice_fence seq``
     - 7 s to 20 s
     - Proved
   * - ``slice_fence far``
     - 52 s to 67 s
     - Proved
   * - ``slice_fence walk``
     - 4 s to 14 s
     - Proved, at depth 3 with the by-address form
   * - ``slice_fence pwc``
     - 2 s
     - Proved
   * - ``slice_fence l2``
     - 16 s to 38 s
     - Proved
   * - ``slice_fence l2fence``
     - 66 s to 163 s
     - Proved, in 132 s and 203 s with the ASID and single-VMID forms
   * - ``slice_fence mshr``
     - 1 s
     - Proved
   * - ``slice_fence l2addr``
     - 414 s
     - No failure in the first 13 cycles after reset (bounded, not a proof).
       The induction step fails (see below)
   * - ``slice_fence slice``
     - 970 s
     - No failure in the first 17 cycles after reset (bounded, not a proof),
       at 25-bit fence numbers with the L2's intake buffer

The times were measured one task at a time on the shared machine, with a load
average between 8 and 14. The proved tasks are in ``make formal``. The six
besides ``far`` took between 96 s and about 4 minutes in all when run one
after another. With the sequencer contract added and 25-bit fence numbers,
before the L2's intake buffer, ``seq`` proved in 13 s, ``walk`` in 5 s,
``l2`` in 31 s and ``l2fence`` in 112 s. ``pwc``, ``mshr`` and ``far`` were
not run again. Task ``l2fence``
has its own limit of 400 s in the script, because it took up to 163 s while
another proof ran beside it.

With the context buckets in the sequencer and 25-bit fence numbers, the tasks
``seq``, ``far``, ``walk``, ``l2``, ``l2fence``, ``mshr`` and ``slice``
were run alone and passed, as were ``slice_once l2`` and ``l2_sa match``.
All but ``seq``, ``far`` and ``l2fence`` ran before the L2's registered miss
intake was added, and were not run again after it. ``pwc`` was not run
again, because it does not read the sequencer.

With the by-address form for walks, ``walk`` proved in 4 s at depth 3 (its
induction step fails at depth 2), and with the ASID and single-VMID forms for
bank entries ``l2fence`` proved in 132 s at depth 3, and in 203 s once the
checker also held the state of ``l2addr``. Each was run alone as
``make formal`` runs it, with a load average of about 5. The other slice fence
tasks were not run again, because their checkers did not change.

Task ``l2addr`` checks the by-address forms for bank entries and is not in
``make formal``. You run it with ``cd formal && sby -f slice_fence.sby
l2addr``. It reads the same L2 as ``l2fence`` with ``BSW_CHECK_BANK_ADDRESS``
defined, which adds ``p_entry_address_removed``. The watched bank entry is
marked when the watched fence starts if the fence has an address and covers
it. For SFENCE.VMA and HFENCE.VVMA that means the entry's context and a page
that holds the fence's address, taken at the entry's size for V=0 and at the
larger of its size and its VS-stage leaf size for V=1. HFENCE.GVMA with an
address covers every V=1 entry of its VMID, because the block removes those.
From the cycle after the finish, a marked entry must be invalid unless it was
written again. The check starts one cycle after the finish because the probe
clears its entries at the edge that ends the finish cycle. A first version
that checked in the finish cycle itself failed for that reason at step 10.
A second one failed at step 11 because it took the VS-stage size of a V=0
fill, which is a free input of the unit proof. The current version passed
its bounded check of 13 steps from reset in 414 s, run alone with a load
average of about 5. In k-induction at depth 3, with the lemmas of
``l2fence``, its base case passed and its induction step failed on
``p_entry_address_removed`` after 32 s. No lemma yet ties the kept entry to
the bank RAM and to a probe in flight, so the form stays open. A bounded run
to depth 14 passed steps 0 to 12 in about 5 minutes and was stopped after 10
minutes in step 13.

The by-address check for walks marks a walk that is in its engine and has
read memory in the cycle in which the watched fence is judged. A walk that
has read nothing yet reads its leaf after the finish, and a walk that loses
its AtomicCompare reads every PTE again from its root, so neither is
marked. The page of the result is taken at its VS-stage leaf size. Two
cases are left out. A fault is not checked, because its page is that of the
PTE at which the walk stopped, which the checker does not record. HFENCE.GVMA
with an address is not checked for walks, because the G-stage leaves that a
walk used are not visible at the walk unit's ports. The induction step needs
lemmas that carry the walk's region through the A/D update and through the
held VS-stage leaf of a two-stage walk.

Each task was also run once against a deliberate test bug applied to a copy
of its unit, at the depth given in the table. These bugs are not in the
design.

.. list-table:: Deliberate test bugs of the slice fence proofs
   :header-rows: 1
   :widths: 56 16 28

   * - Fault
     - Task, depth
     - Result
   * - The finished count takes the number after the finishing fence
     - ``seq``, 8
     - Counterexample at step 5
   * - The P1 select swaps the V=0 and V=1 buckets of every ASID
     - ``far``, 2
     - Induction fails (``p_far_retry``)
   * - A walk is not restamped at a finish
     - ``walk``, 4
     - Induction fails
   * - A fence start keeps a walk-cache install in flight, and a marked
       engine still installs
     - ``walk``, 4
     - Induction fails
   * - A covering fence never abandons a walk
     - ``walk``, 12
     - Counterexample at step 6
   * - The walk cover ignores the ASID of a fence
     - ``walk``, 12
     - Counterexample at step 4
   * - A fence start clears no VS-stage walk-cache entry
     - ``pwc``, 2
     - Induction fails
   * - A G-stage leaf install is written in a fence start cycle
     - ``pwc``, 2
     - Induction fails
   * - An MSHR RETRY carries the finished count plus one
     - ``mshr``, 10
     - Counterexample at step 5
   * - A miss stamped ahead of the finished count is answered at once
     - ``l2``, 8
     - Induction fails
   * - A fence that starts in a fill's P2 cycle does not count for the fill
     - ``l2fence``, 8
     - Counterexample at step 5
   * - The flash clear is never issued
     - ``l2fence``, 8
     - Induction fails
   * - The fill cover ignores the address of a fence
     - ``l2fence``, 8
     - Counterexample at step 5
   * - The walk cover never matches a VS-stage or single-stage address
     - ``walk``, 24, without the lemmas
     - Counterexample at step 10 (``p_addr_abandoned``)
   * - The flash clear ignores the ASID of a fence
     - ``l2fence``, 14, without the lemmas
     - Counterexample at step 8 (``p_entry_removed``)
   * - The flash clear of HFENCE.GVMA ignores its VMID
     - ``l2fence``, 14, without the lemmas
     - Counterexample at step 8 (``p_entry_removed``)

Cluster proofs
~~~~~~~~~~~~~~

``formal/top.sby`` checks the fence invariant and exactly-once answers on
``bsw_top_formal`` (see the parameter table of the interface specification):
one hart with its two L1s of four entries, two slices with one walk engine
each, L2 banks of 16 rows by two ways, two CAM entries, two MSHR entries and
two entries in each walk cache. Sixteen rows is the smallest L2 that keeps
every VPN bit of a 4 KiB entry in its row index or tag. The L1 miss slots
(four), the replay entries (two), the fence history (eight) and the AXI
tracking of ``bsw_mem`` are fixed by localparams and stay at their full size.

The checker ``rtl/formal/bsw_formal_top_env.sv`` is bound to
``bsw_top_formal`` by ``rtl/formal/bsw_formal_bind_top.sv`` and sees only
its ports. No internal signal is read, so every check below is black-box and
no ghost bit is placed in the design or in a bound checker. Every input is
free except for the rules in the table. ``rst_n`` is low in the first cycle
and free afterwards.

.. list-table:: Cluster environment
   :header-rows: 1
   :widths: 22 78

   * - Port
     - Rule
   * - Translation requests
     - A request is held stable until accepted. Privilege 2 and access type
       3 are never used, HLVX comes with HLV and a read, HLV with V 1, and
       V 1 never with privilege M. An ID is not presented while it is open
       on its port.
   * - Translation responses
     - ``trsp_ready`` is high at the latest in the second cycle of a
       presented response (``CORE_STALL`` 1).
   * - Context writes
     - Held stable until accepted. ``ctx_sel`` is 0 to 4, and the MODE of
       ``satp``, ``vsatp`` and ``hgatp`` is Bare, Sv39 or Sv48.
   * - Fences
     - Held stable until accepted. Type and operands are free.
   * - AXI
     - ``arready``, ``awready`` and ``wready`` are high at the latest in the
       second cycle of a presented transfer (``READY_WAIT`` 1). An R beat
       comes only for an open read ID, or for the open AtomicCompare once
       both W beats are taken, and has ``rlast`` set. A B response comes only
       for the open AtomicCompare once both W beats are taken. While a read
       is open, an R beat comes at most ``LAT_READ`` (2) cycles after the
       previous one, and while an AtomicCompare is open, an R or B comes at
       most ``LAT_ATOMIC`` (3) cycles after the previous one. Data and
       responses are free.
   * - PMA/PMP checks
     - The request is taken at the latest in its second cycle, a response
       comes only for an open check and at most ``LAT_PMP`` (2) cycles
       after the previous one, and ``pmp_rsp_deny`` is free.
   * - APB
     - Idle, so every register keeps its reset value.

The fence invariant is checked against a versioned memory. A free constant
``mark`` names a 512 GiB region (PA bits 55:39), and a free input marks the
cycle of a store. R beats before the store carry any data, marked leaf PPNs
included. From the store on, no R beat carries PPN bits 43:27 equal to
``mark``, and no request VA has bits 55:39 equal to ``mark``, so a response
that is not a fault and whose PA lies in the marked region was computed from
a PTE read before the store. The chosen fence is the first one accepted after
the store, and its done is found by counting the done pulses of the fences
accepted before it. One request, on a port and with an ID that are free
constants, is watched. After the chosen fence's done, its response must not
be in the marked region if the fence covers it. Coverage is decided from the
watched request's V, privilege, VPN and the context of its hart at
acceptance, and the request counts only if no context write was accepted
from its acceptance to its response.

.. list-table:: Coverage of the watched request
   :header-rows: 1
   :widths: 30 70

   * - Chosen fence
     - The watched request is covered when
   * - SFENCE.VMA or SINVAL.VMA, V 0
     - it has V 0, privilege S or U and ``satp`` not Bare. With rs1, its 4 KiB
       page holds rs1. With rs2, its ASID is rs2 and no PTE has G set.
   * - HFENCE.VVMA, HINVAL.VVMA, or SFENCE.VMA and SINVAL.VMA with V 1
     - it has V 1, the VMID of ``fence_vmid``, ``vsatp`` not Bare and
       ``hgatp`` Bare, so its PA comes from the VS-stage leaf. The rs1 and
       rs2 rules are those of SFENCE.VMA with the ``vsatp`` ASID.
   * - HFENCE.GVMA or HINVAL.GVMA
     - it has V 1 and ``hgatp`` not Bare, so its PA comes from the G-stage
       leaf. With rs2, its VMID is rs2. With rs1, ``vsatp`` is Bare and its
       4 KiB guest page holds the address in rs1.

Whether PTEs may have G set is a free constant, so the forms without rs2 are
also checked with global leaves.

Exactly-once answers are checked for every ID of both ports. A response is
presented only for an ID that is open on its port, so no request is answered
twice and no answer comes without a request, and a presented response stays
presented until it is taken. No request is accepted in the cycle after a
context write. The watched request must be presented by its answer bound.
When it needs no walk (privilege M with V 0, or a Bare context), that bound
is 2 + 16 * ``CORE_STALL`` cycles. Otherwise it is the bound of the interface
specification at the formal sizes, with ``D`` set to 128 cycles and with
``Lr`` 17, ``La`` 32 and ``Lp`` 16 cycles, which the rules above give for a
transfer that waits behind eight others of its port. That bound is 1,218,116
cycles, far beyond any depth that a bounded check reaches, so within the
depth it is never at stake.

The fence check and the exactly-once checks run in one task, because the
model takes longer to build than the first steps take to check.

The latencies in the environment table are those of ``top ci``, ``top
full`` and ``top reach``. The tasks that run deeper set the environment at
the fastest that the AXI and PMA/PMP rules allow, through the
``BSW_ENV_*`` macros of the checker: every ready is high, and while a read,
an AtomicCompare or a PMA/PMP check is open, an R beat, an R or B, or a check
response comes in every cycle (``READY_WAIT``, ``LAT_READ``, ``LAT_ATOMIC``
and ``LAT_PMP`` 0). Such a task is a bounded check under that environment
only, so a fault that needs a slow memory or a late ready is outside it. These
tasks also hold ``rst_n`` high after the first cycle (``BSW_ENV_ONE_RESET``).
No run within the depth is lost, because every register without a reset is
free in the first cycle, so a run from a later reset is also a shorter run
from the first one.

Two restrictions narrow the stimulus further. The task table says which task
uses them.

.. list-table:: Stimulus restrictions
   :header-rows: 1
   :widths: 28 72

   * - Macro
     - Restriction
   * - ``BSW_ENV_SINGLE``
     - Only the watched request is presented, on its port, and only one
       fence, which is accepted after the store and so is the chosen fence.
       The other L1 port stays idle. A fault that needs a second request or
       a second fence is missed.
   * - ``BSW_ENV_NESTED_ONLY``
     - Context writes go only to ``vsatp`` and ``hgatp`` (Sv39 and Sv39x4,
       root table at 0, ASID and VMID 0) and to ``menvcfg`` and ``henvcfg``
       (ADUE set, every other bit clear). The watched request is a V=1 read
       at privilege U or S, without HLV, SUM or MXR, with VA bits 63:30
       zero. Fence types and operands and PTE data stay free.

Task ``top nested`` asserts that no run holds the done of a chosen fence, an
AtomicCompare and a page-table read after the watched request was accepted,
and then a response that is not a fault to that request, with V 1 and both
``vsatp`` and ``hgatp`` not Bare. Its first counterexample would be the
shortest run with a fence, a complete nested walk with its A/D update and a
fill. Task ``top timed`` is the same probe with the stimulus fixed at its
earliest, which keeps the search small. The store and an HFENCE.GVMA with
rs1 and rs2 x0 come at once, ``hgatp``, ``vsatp`` and ``menvcfg`` are written
in the first cycles that take them, and the watched request (a V=1 read at
privilege U of VA 0) follows. Only PTE data, AXI IDs and responses and the
PMA/PMP answers are free. A counterexample of ``top timed`` is also a run of
the environment of every other task, so its length is the depth that the
checks must reach. Task ``top reach`` holds covers of walks, A/D updates,
fence done and covered answers of every fence form.

.. list-table:: Cluster tasks
   :header-rows: 1
   :widths: 12 22 26 16 24

   * - Task
     - Checks
     - Environment
     - Engine and kind
     - Run
   * - ``top ci``
     - fence, exactly once, both bounds
     - as in the cluster environment table
     - smtbmc yices, bounded, depth 14
     - ``make formal`` (CI)
   * - ``top full``
     - fence, exactly once, both bounds
     - as in the cluster environment table
     - abc bmc3, bounded
     - Outside CI
   * - ``top deep``
     - fence, exactly once, both bounds
     - fastest latencies, one reset
     - smtbmc yices, bounded
     - Outside CI
   * - ``top single``
     - fence, exactly once, both bounds
     - fastest latencies, one reset, ``BSW_ENV_SINGLE``
     - smtbmc yices, bounded
     - Outside CI
   * - ``top nest``
     - fence, exactly once, both bounds
     - fastest latencies, one reset, ``BSW_ENV_SINGLE``,
       ``BSW_ENV_NESTED_ONLY``
     - smtbmc yices, bounded
     - Outside CI
   * - ``top nested``
     - shortest nested run
     - fastest latencies, one reset, core never stalls
     - abc bmc3, bounded
     - Outside CI
   * - ``top timed``
     - shortest nested run
     - as ``top nest``, stimulus fixed at its earliest, core never stalls
     - abc bmc3, bounded
     - Outside CI
   * - ``top reach``
     - covers
     - as in the cluster environment table
     - smtbmc yices, cover
     - Outside CI

You run a task outside CI from the ``formal`` folder with ``sby -f top.sby
<task> -d <folder>``. Each of them has a depth far beyond what it reaches, so
it runs until you stop it, and ``<folder>/logfile.txt`` shows the last step
that passed.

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
     - The SHOOT side of the fence contract. Sequence numbers advance by one
       for each fence, at most four fences are unacknowledged, and no fence
       arrives two cycles after the L1's aged flag was high.
     - ``p_seq_next``, ``p_open_limit``, ``p_aged_stop`` in
       ``bsw_contract_fence``
   * - L1 fill port
     - The NET side of the L1 contract. A fill comes only for a slot whose
       miss was taken and not yet answered, with this L1's index. Its count
       is at most 77 fences behind the count of the miss and at most four
       fences past the last fence sent to this L1.
     - ``p_fill_open``, ``p_fill_index``, ``p_fill_window``, ``p_fill_age``
       in ``bsw_contract_l1``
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
   * - Network miss and fill ports
     - The L1 side of ``bsw_contract_l1`` and the slice side of
       ``bsw_contract_slice``
     - The contract checkers, bound with both sides asserted
   * - Network fence inputs
     - The SHOOT side of the count contract. Each fence carries the number
       after the previous one, ``fence_next_seq`` is one past the last fence
       broadcast, and no fence is broadcast two cycles after ``miss_aged``
       is high.
     - ``p_fence_step``, ``p_next_seq``, ``p_aged_hold`` in
       ``bsw_contract_count``

Simulation twins
~~~~~~~~~~~~~~~~

Every proved property must also run in Verilator as concurrent SVA, and the
table below gives the twin of each. The properties of ``shoot msg`` have no
twin of their own yet. The twins written for the proofs are in
``rtl/sva/bsw_formal_twin_*.sv`` and are bound by
``rtl/sva/bsw_formal_twins.sv``, ``rtl/sva/bsw_formal_twin_bind_top.sv``,
``rtl/sva/bsw_formal_twin_bind_net.sv``,
``rtl/sva/bsw_formal_twin_bind_shoot.sv``,
``rtl/sva/bsw_formal_twin_bind_slice.sv``,
``rtl/sva/bsw_formal_twin_bind_fence.sv`` and
``rtl/sva/bsw_formal_twin_bind_l2_fenced.sv``, which ``rtl/bsw_sva.f`` lists,
so they run in every top-level test but the reset smoke test. The unit
testbenches of the L1 and the slice list their own checkers file by file.
The L1 testbench binds no twin. The slice testbench builds the L2 removal
twin (``rtl/sva/bsw_formal_twin_l2_fenced.sv``) with the binding file that
the top-level tests use, so ``a_twin_l2_bank_removed``,
``a_twin_l2_cam_removed`` and ``a_twin_l2_rule2`` run in every case of
``dv/unit/slice``. The other slice fence twins are not bound there.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Twin
   * - Single match in the L1 array
     - ``a_single_match`` in ``bsw_l1_sva``, ``a_array_no_overlap``
   * - Single match in the L2 CAM
     - ``a_cam_single`` in ``bsw_l2_sva``, ``a_cam_no_overlap``
   * - Single match in the L2 set-associative banks
     - ``a_sa_single`` in ``bsw_l2_sva``, ``a_sa_no_overlap`` in
       ``bsw_formal_twin_l2_sa``. The twin compares the row written in the
       last cycle with every valid entry of both banks, because an entry
       becomes valid only by a write of its row.
   * - Port rules of the L2 banks
     - ``a_sa_read_follows``, ``a_sa_read_bubble``, ``a_sa_fill_size`` and
       ``a_sa_row_interlock`` in ``bsw_formal_twin_l2_sa``, and
       ``a_l2_fill_size_p1`` and ``a_l2_row_interlock_p1`` in
       ``bsw_formal_twin_l2_pipe``
   * - Row lemmas of the L2 banks
     - ``a_sa_read_current``, ``a_sa_write_way``, ``a_sa_write_place``,
       ``a_sa_write_flops`` and ``a_sa_write_row`` in
       ``bsw_formal_twin_l2_sa``
   * - Entry lemmas of the L2 banks
     - ``a_sa_write_marks`` and ``a_sa_flops_agree`` in
       ``bsw_formal_twin_l2_sa``, over every entry in every cycle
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
     - ``a_answer_bound`` in ``bsw_l1_sva`` (from the formula of the interface
       specification for the build's cluster size)
   * - Cluster exactly-once answers
     - ``a_twin_top_once``, ``a_twin_top_hold`` and ``a_twin_top_ctx_gap`` in
       ``bsw_formal_twin_top``
   * - Cluster answer bounds
     - ``a_twin_top_walkless`` and ``a_twin_top_bound`` (from the formula of
       the interface specification at the simulated configuration, with the
       limits that ``bsw_top_sva`` measures)
   * - Cluster fence invariant
     - ``a_twin_top_fence``, with the covers ``c_twin_top_fence`` and
       ``c_twin_top_mark_window``
   * - Shootdown port checks
     - The same properties in ``bsw_formal_twin_shoot``, which the proof
       instantiates and simulation binds
   * - Shootdown broadcast operands
     - ``a_msg_operands``, ``a_msg_recorded`` and ``a_msg_queue_entry`` in
       ``bsw_formal_twin_shoot``, for every fence of every hart (see
       `Shootdown proof`_)
   * - Fence contract
     - The same properties in ``bsw_contract_fence``, bound to every L1 and
       slice with both sides asserted
   * - L1 contract
     - The same properties in ``bsw_contract_l1``, bound to every L1 with
       both sides asserted
   * - Count contract
     - The same properties in ``bsw_contract_count``, bound to ``bsw_top``
       with both sides asserted
   * - L1 fill answered by the third cycle plus one per fill taken first,
       with at most two fills of each lower-numbered slot taken first
     - ``a_fill_answer`` and ``a_fill_taken_first`` in
       ``bsw_formal_twin_l1_answer``, which follow every fill of every slot.
       A watch ends without a verdict when a fence arrives or ``rsp_ready``
       is low before the answer, and ``a_fill_taken_first`` also stops
       counting when any fill comes within 6 cycles of its miss.
   * - Network delivery and the network sides of the L1 and slice
       contracts
     - ``a_twin_net_miss`` and ``a_twin_net_fill`` in
       ``bsw_formal_twin_net``, which follow every ID, and the contract
       checkers themselves, bound at every L1 and slice with both sides
       asserted
   * - Network age flag
     - ``a_twin_net_aged`` (the exact form of ``net exact``)
   * - Network bounds
     - ``a_twin_net_miss_bound`` and ``a_twin_net_fill_bound``, with the
       bounds ``NUM_L1 + 1`` and ``2 * NUM_SLICES`` of the simulated build
   * - Slice exactly-once answers
     - ``a_slice_held_once``, ``a_slice_fill_open`` and
       ``a_slice_alloc_closed`` in ``bsw_formal_twin_slice_l2``,
       ``a_mshr_held_once``, ``a_mshr_answer_open`` and ``a_mshr_walk_fresh``
       in ``bsw_formal_twin_slice_mshr``, and ``a_walk_held_once`` and
       ``a_walk_answer_open`` in ``bsw_formal_twin_slice_walk``, for every ID
       and MSHR index at once, bound by
       ``rtl/sva/bsw_formal_twin_bind_slice.sv``
   * - Memory and fence contracts of a slice
     - The contract checkers themselves, bound on every slice with both sides
       asserted by ``rtl/sva/bsw_bind_contract_mem.sv`` and
       ``rtl/sva/bsw_bind_contract_fence.sv``
   * - Slice fence sequencer (``slice_fence seq``)
     - ``a_twin_seq_no_overflow``, ``a_twin_seq_finished_count``,
       ``a_twin_seq_started_count``, ``a_twin_seq_start_next``,
       ``a_twin_seq_start_finish_apart``, ``a_twin_seq_finish_busy``,
       ``a_twin_seq_msg_stable`` and ``a_twin_seq_msg_started`` in
       ``bsw_formal_twin_l2_fence``. The finished count is compared with the
       acknowledgments that the twin counts itself.
   * - Context buckets (``slice_fence far``)
     - ``a_twin_far_lap`` for every bucket and ``a_twin_far_retry`` in
       ``bsw_formal_twin_l2_fence``. The retry check keeps the start count of
       the last rs1=x0 fence of every exact context, which the proof does
       not, and requires a retry of every lookup more than 128 fences behind
       that such a fence started after. The slice testbench binds it as well.
   * - Walk stamps and covered walks (``slice_fence walk``)
     - ``a_twin_walk_engine_stamp`` for every engine,
       ``a_twin_walk_load_stamp``, ``a_twin_walk_held_stable``,
       ``a_twin_walk_marked_stamp``, ``a_twin_walk_marked_nocache``,
       ``a_twin_walk_marked_install`` and ``a_twin_walk_addr_abandoned`` in
       ``bsw_formal_twin_walk_fence``, for every fence and every engine. For
       the by-address check, a walk keeps the last such fence that marked it
   * - Walk-cache removal at a fence start (``slice_fence pwc``)
     - ``a_twin_pwc_vs_removed``, ``a_twin_pwc_gnode_removed``,
       ``a_twin_pwc_gleaf_removed`` and ``a_twin_pwc_install_dropped`` in
       ``bsw_formal_twin_pwc_fence``, for every fence and every entry of the
       three arrays
   * - No walk-cache hit on a covered entry after a fence start (no proof)
     - ``a_twin_pwc_vs_no_hit``, ``a_twin_pwc_gnode_no_hit`` and
       ``a_twin_pwc_gleaf_no_hit`` in ``bsw_formal_twin_pwc_fence``
   * - L2 answer stamps (``slice_fence l2``)
     - ``a_twin_l2_retry_started``, ``a_twin_l2_retry_newer``,
       ``a_twin_l2_answer_finished`` and ``a_twin_l2_answer_not_older`` in
       ``bsw_formal_twin_l2_stamp``
   * - L2 removal at a finish and rule 2 (``slice_fence l2fence``)
     - ``a_twin_l2_bank_removed`` and ``a_twin_l2_cam_removed`` for every
       bank and CAM entry, and ``a_twin_l2_rule2`` for every fence in the
       window of each fill, in ``bsw_formal_twin_l2_fenced``. The twin keeps
       the whole context of every bank entry, so the bank check covers every
       form without an address
   * - MSHR answer stamps (``slice_fence mshr``)
     - ``a_twin_mshr_answer_stamp``, ``a_twin_mshr_install_taken`` and
       ``a_twin_mshr_install_stamp`` in ``bsw_formal_twin_mshr_stamp``

The cluster twin follows every request of every port, not one watched
request. A store to a page table cannot be seen at the ports in simulation,
so the fence twin starts a round at the first R beat that carries a marked
leaf (PA bits 55:39 equal to ``MARK``, 0x1B5), takes the first accepted fence
of the round that removes anything as the chosen fence, and checks the L1s
of the issuing hart. A marked R beat starts the next round, whether it comes
after the chosen fence's done or between its acceptance and its done,
because the interface allows any PTE value at any time. A marked leaf with G
set keeps the forms with rs2 from covering requests for the rest of the run,
because those forms leave global entries in place. The formal top keeps the
proof's assumption that every marked PTE is replaced before the fence is
presented. The test
``test_top_twin`` (``MarkedLeafEveryForm``) maps a page into the marked
region for every local fence form, warms both L1s of hart 0, remaps the page,
presents the fence and reads the page again, with random traffic on both
ports. ``MarkedLeafReadInFenceWindow`` in ``test_top_limits`` reads a marked
leaf inside the window (``c_twin_top_mark_window``). Other tests read a
marked PTE only when a random frame number falls in the marked region.

The network twin was run once against the second deliberate fault of the
network proof (see `Results`_), applied to a copy of ``bsw_net``.
``test_top_traffic`` failed at 672 ns on ``a_fill_count`` of ``bsw_net_sva``,
and with that checker left out, at 674 ns on ``a_twin_net_fill``.

The slice fence twins are bound by ``rtl/sva/bsw_formal_twin_bind_fence.sv``
and, for the L2 removal twin, ``rtl/sva/bsw_formal_twin_bind_l2_fenced.sv``,
to every sequencer, walk unit, walk cache, L2 and MSHR of the simulated
build, at the build's own size, in the top-level tests and in the slice walk
testbench. Where a proof watches one fence number chosen as a
free constant (``walk``, ``pwc``, ``l2fence``), its twin watches every fence
at once. The walk-cache and L2 twins mark, at each start, every entry that
the fence covers by the coverage table of the interface specification, read
from the entry's stored context and not from the design's compare, and check
every entry in every cycle. The L2 twin keeps the message of every fence
started since reset by its number. It judges a fill in P3 against each fence
that started by the fill's P2 cycle with a number after the fill's stamp,
while the stamp is at most 120 fences behind, as the proof does.

The walk twin keeps, for each engine, the fences that covered its walk when
they started. A fence without an ASID counts until the walk leaves its
engine. A fence with an ASID stops counting once the walk is seen global,
because the proof leaves such a walk out for that fence. A result that leaves
with one counted fence must be a RETRY or carry the number before that
fence, and one that leaves with two must be a RETRY, because no stamp is
before both. The twin reads the global flag of each engine by an upward
hierarchical name, because a bind port list cannot loop over the engines.

No proof states that a walk-cache lookup never hits a covered entry after a
fence has started. The arrays clear covered entries at the edge that ends
the start cycle, and the second cycle of a lookup masks its hits with the
valid flags, so a hit after the start cycle can name no covered entry.
``a_twin_pwc_vs_no_hit``, ``a_twin_pwc_gnode_no_hit`` and
``a_twin_pwc_gleaf_no_hit`` check this on the hit vector of each array from
the cycle after the start until the entry is written again. A hit shown in the start cycle comes from a lookup made
before the start, and its walk is in an engine that judges the start in the
next cycle.

The strengthening lemmas of the six tasks, which are compiled only with
``BSW_CHECK_LEMMA``, have no twin, because they serve only the induction.
They relate the queue pointers and contents to the fences in flight
(``seq``), the ghost marks to the engine state and stored request (``walk``),
the pipeline stamps to the sequencer state (``l2``), the watched fence to
the filter history and the short forms of old fences (``l2fence``), and the
captured MSHR result to the last walk result taken (``mshr``). The
assumptions of ``walk`` are the sequencer rules, which the sequencer twin
checks in the same runs.

On the design, ``dv/top/test_top_fences.py`` (6 cases),
``dv/top/test_top_walk_result.py`` (3), ``dv/top/test_top_taint.py`` (1)
and ``dv/top/test_top_reuse.py`` (4) pass with these twins bound, on the
reduced build at seed 1, and so does ``dv/top/test_top_fence_timing.py`` (1).
The twins were also run against the deliberate test
bugs below, each applied to a copy of the tree and never to the design, with
the same build and seed.

.. list-table:: Slice fence twins against deliberate test bugs
   :header-rows: 1
   :widths: 40 20 40

   * - Change on the copy
     - Test
     - Result
   * - In ``bsw_pwc_node``, the fence term of ``valid_keep`` applies only
       when ``GSTAGE`` is set, so a fence start leaves every VS-stage and
       single-stage non-leaf entry in place
     - ``dv/top/test_top_fences.py``
     - FenceSweepAcrossWalk passes. AsidReuseInFlight stops 436 ns into the
       case on ``a_twin_pwc_vs_removed`` in slice 1, with three covered
       entries still valid.
   * - In ``bsw_mshr``, every answer from a walk result takes ``sf_seq`` as
       its stamp instead of the result's own
     - ``dv/top/test_top_fences.py``
     - FenceSweepAcrossWalk stops at 6,636 ns on
       ``a_twin_mshr_answer_stamp`` in slice 0, with an answer stamped 8 for
       a walk result stamped 7.
   * - In ``bsw_walk_engine``, ``eng_tainted`` is reduced to the
       ``eng_taint`` flop, as in `Start judgement of the walk engines`_
     - ``dv/top/test_top_taint.py``
     - FenceStartAtPointerCheck passes its targets -2 and -1 and stops at
       1,610 ns, in the next target, on ``a_twin_walk_marked_install`` in
       slice 1. The scoreboard had not yet seen a stale answer.
   * - The same change
     - ``dv/top/test_top_fences.py``
     - All six cases pass, and no twin fails, as `Start judgement of the
       walk engines`_ reports for this file without the twins.
   * - In ``bsw_l2``, ``p3_covered`` leaves out a fence that starts in the
       fill's P2 cycle
     - ``dv/top/test_top_fences.py``
     - All six cases pass. Whether the file never starts a covering fence in
       a fill's P2 cycle or ``a_twin_l2_rule2`` misses it was not determined,
       so this row does not show that twin biting.
   * - The same change
     - ``dv/top/test_top_fence_timing.py``
     - FenceStartAcrossFill stops at 1,256 ns on ``a_twin_l2_rule2`` in
       slice 0, with a fill stamped 3 installed after covering fence 4
       started (see `Fence start across the L2 fill`_).
   * - In ``bsw_l2``, ``p2_covered`` keeps only a fence that starts in the
       fill's P1 cycle, so a fill is never judged against fences started
       before it
     - ``dv/top/test_top_fences.py``
     - FenceSweepAcrossWalk stops at 9,968 ns on ``a_twin_l2_rule2`` in
       slice 0, with a fill stamped 12 installed after covering fence 13
       started.

The sequencer, walk-cache, L2 stamp and L2 removal twins were run against
the deliberate test bugs below in the same way. Each bug is one line changed
on a copy of the tree and never in the design, and was run with
``dv/top/test_top_fences.py`` on the reduced build at seed 1. Except for the
first run of the sequencer bug and the run of the walk-cache bug with this
file, the copy's testbench also raised the simulator's error limit to 20
(``+verilator+error+limit+20``), so every checker that fails before the
limit is named and not only the first. With the limit raised, a failed
assertion does not stop the case, so a case can still report a pass while
the file fails on the assertion errors.

.. list-table:: Sequencer, walk-cache and L2 twins against deliberate test bugs
   :header-rows: 1
   :widths: 40 20 40

   * - Change on the copy
     - Test
     - Result
   * - In ``bsw_l2_fence``, the acknowledgment flop takes the start and not
       the finish (``fence_ack_q <= fence_finish;`` becomes
       ``fence_ack_q <= fence_start;``), so every fence is acknowledged in
       the cycle after its start
     - ``dv/top/test_top_fences.py``
     - FenceSweepAcrossWalk stops at 2,014 ns on ``a_ack_after_finish`` of
       ``bsw_l2_sva``. Run again with the raised limit, it shows
       ``a_twin_seq_finished_count`` failing in the same cycle in both slices
       (finished count 0 after 0 acknowledgments).
   * - In ``bsw_pwc_node``, the second cycle of a lookup no longer masks its
       hits with the valid flags (``hit_live = lookup_hit_s1 & pwc_valid;``
       becomes ``hit_live = lookup_hit_s1;``), so a lookup made in a fence's
       start cycle can hit an entry that the fence removed
     - ``dv/top/test_top_fences.py``
     - All six cases pass and no checker fails. This row does not show
       ``a_twin_pwc_vs_no_hit`` biting. Whether the file never makes a
       lookup in a start cycle that matches a covered entry, or the twin
       misses it, was not determined.
   * - The same change
     - ``dv/top/test_top_taint.py``
     - FenceStartAtPointerCheck passes (3,250 ns) and no checker fails, with
       the raised limit.
   * - The same change
     - ``dv/top/test_top_reuse.py``
     - All four cases pass and no checker fails, with the raised limit. The
       walk-cache bug is not caught by any of the three files.
   * - In ``bsw_l2``, every answer other than a RETRY takes the started
       count as its stamp (``(rsp_kind == RSP_RETRY) ? p3_started :
       p3_stamp`` becomes ``(rsp_kind == RSP_RETRY) ? p3_started :
       p3_started``)
     - ``dv/top/test_top_fences.py``
     - The first five cases pass. EveryFenceForm fails at 82,414 ns, during
       form 2, on ``a_twin_l2_answer_finished`` in slice 0 (answer stamped 3,
       finished count 2), and eight more times up to 155,254 ns. No other
       checker fails, and the scoreboard does not fail any case.
   * - In ``bsw_l2_sa``, the flash clear ignores the all-VMID flag of a
       fence (``!ent_virt[e] || f_all_vmid || (ent_vhash[e*H+:H] ==
       f_vhash)`` becomes ``!ent_virt[e] || (ent_vhash[e*H+:H] ==
       f_vhash)``), so HFENCE.GVMA with rs2 x0 leaves V 1 entries of other
       VMIDs in the bank
     - ``dv/top/test_top_fences.py``
     - The first five cases pass. EveryFenceForm fails at 120,038 ns, after
       form 17, on ``a_twin_l2_bank_removed`` in slice 1. One cycle later
       ``a_sa_fenced`` of ``bsw_l2_sva`` also fails, on four bank entries
       still valid after fence 27. The scoreboard had reported no mismatch
       when the case stopped.

Results
~~~~~~~

The tasks were run again, one at a time, after the fence numbers were
widened to 25 bits, on a machine with a load average of 9 to 15 on 8 cores.
Eight induction steps did not finish within the task's limit (``l1 once``,
``l1 answer``, ``shoot harts``, ``shoot msg`` and the four network proofs).
The table gives these tasks as they run now, with the two bounded network
tasks that were added. Each was run alone with ``sby`` under a load of about
7 to 9 on 8 cores. A full ``make formal`` was not run.

.. list-table:: Tasks changed for 25-bit fence numbers
   :header-rows: 1
   :widths: 22 14 14 12 12 26

   * - Task
     - Engine
     - Depth
     - Fence bits
     - Time
     - Result
   * - ``l1 once``
     - bitwuzla
     - 4
     - 25
     - 38 s
     - Pass
   * - ``l1 answer``
     - bitwuzla
     - 12
     - 25
     - 78 s
     - Pass
   * - ``shoot harts``
     - bitwuzla
     - 4
     - 25
     - 46 s
     - Pass
   * - ``shoot msg``
     - bitwuzla
     - 4
     - 25
     - 52 s
     - Pass
   * - ``net once``
     - bitwuzla
     - 3
     - 8
     - 32 s
     - Pass at the narrow width
   * - ``net aged``
     - bitwuzla
     - 3
     - 8
     - 40 s
     - Pass at the narrow width
   * - ``net exact``
     - bitwuzla
     - 4
     - 8
     - 41 s
     - Pass at the narrow width
   * - ``net bound``
     - bitwuzla
     - 6
     - 8
     - 51 s
     - Pass at the narrow width
   * - ``net wide``
     - bitwuzla
     - 5, bounded
     - 25
     - 11 s
     - Pass
   * - ``net bound_wide``
     - bitwuzla
     - 5, bounded
     - 25
     - 12 s
     - Pass

The four L1 and shootdown tasks passed once the engine was changed from
yices to bitwuzla, with no change to their lemmas or depths. At 25 bits,
``net aged`` did not finish with boolector in 150 s or with abc pdr in 240 s,
besides bitwuzla and yices in the earlier run, so the four network proofs run
at the narrow width (see `Network proof`_). The other 29 tasks passed at 25
bits in the earlier run and were not run again. In that run ``slice_once
slice`` stood where ``slice_once count`` and ``slice_once contracts`` now
are, and both of these passed at 25 bits (see `Slice exactly-once proofs`_).
The earlier results below are those of the 8-bit numbers.

The tasks of ``formal/l1.sby`` were run again one at a time after the fill
judgement's number compare was split (L1 TLB and permission check, Number
placement), on a machine with a load average of 8 to 10 on 8 cores, before
``l1 once`` and ``l1 answer`` were moved to bitwuzla. ``l1 fence`` (59 s),
``l1 stale`` (36 s), ``l1 fill`` (124 s), ``l1 install`` (184 s, close to its
240 s limit) and ``l1 bound`` (28 s) passed. On yices, ``l1 once`` (240 s) and
``l1 answer`` (600 s) passed their base cases and timed out in the induction
step, and ``l1 answer`` timed out in the same way on the RTL before the split.
Of the cover tasks, ``l1 reach`` and ``l1 bound_reach`` passed, and ``l1
answer_reach`` failed at its depth of 12 with its four cover points
unreached, on the RTL before the split as well as after it. With bitwuzla,
``l1 once`` (38 s) and ``l1 answer`` (65 s) passed on the split compare.
``l1 answer_reach`` was then run to depth 24 and passed in 44 s, and ``l1
answer`` passed again in 83 s (bitwuzla, depth 12, run alone with ``sby``
under a load of about 5).

Every task of ``make formal`` passed in the runs recorded here and in the
section of its proof, but those runs were made task by task or in partial
runs of the script as the tasks were added, and ``make formal`` with all 43
tasks has not been run. The last full run of the target, in the last
``.ci/run``, had 15 tasks. The run times below,
except those of the L1 tasks, were measured by ``make formal`` with two
tasks at a time, on a machine with a load average of about 13 on 8 cores.
The whole target took 3 minutes 26 seconds. Under a load of about 16 the
same target took 4 minutes 32 seconds before the install task was added.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Task
     - Time
   * - ``l1_array match``
     - 6 s
   * - ``l1_seq place``, ``l1_seq place_narrow``
     - 1 s each, run alone
   * - ``l2_cam match``
     - 10 s
   * - ``l2_sa row``
     - 18 s to 38 s, run alone and not yet within the whole target
   * - ``pwc node``, ``pwc gnode``, ``pwc leaf``
     - 6 s, 8 s, 10 s
   * - ``l1 fence``
     - 32 s
   * - ``l1 stale``
     - 13 s on bitwuzla with the port watch (201 s on yices)
   * - ``l1 once``
     - 45 s
   * - ``l1 fill``
     - 39 s
   * - ``l1 install``
     - 62 s
   * - ``l1 bound``
     - 33 s
   * - ``l1 answer``
     - 114 s at depth 3, and 174 s at depth 12 with the bound on the fills
       taken first, run alone with ``sby``

The L1 tasks were timed again after they took their environment from the
contracts, with a copy of ``formal/run_formal.sh`` that lists only those
seven tasks, two at a time, under a load of about 10. A full ``make
formal`` was not run.

The shootdown tasks were timed with ``sby`` alone, two at a time, not in a
full ``make formal``, under a load of about 12 to 14. ``shoot fence`` took 9
to 26 s over several runs, ``shoot harts`` 31 to 58 s, and the two cover
tasks 10 to 19 s, model build included.

After the fill window was widened and the count contract was added, every
L1, network and shootdown task was run again with ``sby`` alone, two at a
time under a load of about 7 to 9, and all passed. ``net exact`` took 84 s
and ``shoot harts`` 60 s, and every other task took under a minute.

The network tasks were added later and timed by ``formal/run_formal.sh``
with only their four lines, two at a time under a load of about 10. ``net
once`` took 31 s, ``net aged`` 44 s, ``net exact`` 79 s and ``net bound``
49 s. With yices in place of bitwuzla, the induction step of ``net once``
alone took 4 minutes 55 seconds. The bounds of ``net bound`` are exact. With a miss bound of 2 or a fill bound
of 1, a bounded run of the same task finds a counterexample at step 7.

After the age rules (``p_open_age`` and ``p_miss_age``) were added, the L1
and network tasks were run with ``sby`` alone, two at a time under a load of
about 10 to 12. ``l1 stale`` took 256 s with yices and 14 s with bitwuzla,
so it now runs on bitwuzla. The other L1 tasks took 19 s (``fence``) to
109 s (``once``), and the network tasks 30 s to 69 s.

After the L1 began to carry the home slice with each miss (``p_miss_home``
and its lemmas), the four network tasks, the seven L1 tasks of ``make
formal`` and ``top ci`` were run with ``sby`` alone, one at a time, with the
limits of ``formal/run_formal.sh``. All twelve passed. The network tasks took
36 s to 67 s, the L1 tasks 16 s (``stale``) to 126 s (``answer``), and ``top
ci`` 119 s. The L1 cover tasks and the other tasks of ``make formal`` were
not run again. These runs used 8-bit fence numbers. With the 25-bit numbers,
``l1 fence``, ``l1 bound`` and ``top ci`` still pass, while ``net exact`` and
``net bound`` fail and the other L1 and network tasks end UNKNOWN on the
stamp and count lemmas of their checkers (the 100-fence limit of ``net
exact``, ``fill_fits`` of the fill buffers in the other network tasks and
``stamp_fresh`` in the L1 tasks), which still hold 8-bit constants. The RTL
without the carried home slice fails ``net once``, ``net exact``, ``net
bound`` and ``l1 once`` on the same lemmas.

The ``slice_once`` tasks were added after these runs and have not been run
by ``make formal``. Their times when run alone are given in `Slice
exactly-once proofs`_.

With ``top ci`` added at depth 12, ``make formal`` took 5 minutes 47
seconds for the twelve tasks under a load of about 21, and ``top ci`` itself
took 255 s, of which about two thirds is the model build. Run alone it took
152 s at a lower load and 438 s under a load of 25.

``top ci`` now checks 14 cycles. Run alone with ``taskset -c 2-7 timeout 600
sby -f top.sby ci`` under a load of about 23, it passed in 341 s, of which
160 s was the model build and 180 s the solving. A run of the same task to
depth 15 under a load of about 21 took 83 s of solving for steps 0 to 11,
30 s for step 12 and 54 s for step 13, and step 14 had not finished a minute
later, so depth 15 would not fit. The task's own limit is therefore 600 s.
``make formal`` as a whole was not run again at depth 14.

The deeper runs below were made once, outside CI, each with ``taskset -c
2-7 sby -f top.sby <task> -d <folder>`` in the ``formal`` folder, on a
machine with a load average of 20 to 30 on 8 cores. Each ran until it was
stopped, and the table gives the last step that finished without a
counterexample. The ``top full`` rows ran on the design before the
scrub-free NAPOT install of the L2 banks, with the engine line of ``top
full`` changed for the smtbmc and btormc rows. The others ran on the current
design, the bitwuzla row with the engine line of ``top deep`` changed.

.. list-table:: Cluster runs outside CI
   :header-rows: 1
   :widths: 25 75

   * - Task and engine
     - Result
   * - ``top timed``, abc bmc3
     - No run with a fence, a nested walk with its A/D update and a fill in
       the first 63 cycles (frames 0 to 62), after 60 minutes 29 seconds of
       solving and 6 minutes 30 seconds of model and AIG build. The run was
       stopped during frame 63, with each frame taking about two minutes.
       No such run has been found at any depth, so it is not shown either
       that the probe can be reached at all in this environment.
       A second run, in which every R beat also carried a leaf at PPN 0
       with only its A and D bits free, was no faster (frames 0 to 48 in
       409 s) and was stopped.
   * - ``top nested``, abc bmc3
     - No such run in frames 0 to 28 after 50 s of solving, with the
       latencies of ``top deep``. Frame 29 did not finish in 8 minutes. With
       the latencies of ``top ci`` the result was the same (frames 0 to 28
       in 106 s, frame 29 not finished in 41 minutes).
   * - ``top deep``, smtbmc yices
     - No counterexample in the first 16 cycles (steps 0 to 15) after 3
       minutes 16 seconds of solving and 1 minute 23 seconds of model build.
       A second run under a load of about 22 passed steps 0 to 15 in 3
       minutes 47 seconds of solving and step 16 after 13 minutes 7 seconds,
       so it found no counterexample in the first 17 cycles. Step 17 had not
       finished 8 minutes later, when it was stopped.
   * - ``top deep``, smtbmc bitwuzla
     - Steps 0 to 10 took 2 minutes 5 seconds, against 38 s with yices,
       so the run was stopped.
   * - ``top single``, smtbmc yices
     - No counterexample in the first 21 cycles (steps 0 to 20) after 6
       minutes 30 seconds of solving and 2 minutes 20 seconds of model build.
   * - ``top nest``, smtbmc yices
     - No counterexample in the first 24 cycles (steps 0 to 23) after 19
       minutes of solving and 2 minutes 43 seconds of model build. Step 24
       did not finish in a further 5 minutes, when the run was stopped.
       This run was made with one restriction more than the task now has,
       the watched request at privilege S only.
   * - ``top full``, smtbmc yices
     - No counterexample in the first 16 cycles (steps 0 to 15) after 4
       minutes 35 seconds of solving and 3 minutes of model build. Step 16
       did not finish in a further 17 minutes.
   * - ``top full``, btor btormc
     - No counterexample in the first 13 cycles (bounds 0 to 12) after 17
       minutes 36 seconds of solving and 3 minutes of model build. At bound
       13, eight of the nine properties had passed when the run was stopped
       4 minutes later.
   * - ``top full``, abc bmc3
     - No counterexample in the first 11 cycles (frames 0 to 10) after 61 s
       of solving and 11 minutes of model and AIG build under a load of 25.
       Frame 11 did not finish in 10 minutes.
   * - ``top reach``, smtbmc yices
     - Not run on the current design. On an earlier version, whose L2 had
       16 rows, the cover of a fence's done was reached at step 11 and no
       other cover by step 14 (about 8 minutes).

The step times of every smtbmc run grow with depth. In ``top nest`` the
steps took about 7 s each up to step 14, then 11, 20, 31, 45 and 99 s for
steps 15 to 19, and 2 to 4.5 minutes each for steps 20 to 23. The
restrictions of ``top single`` and ``top nest`` barely change the time per
step, so they are not what limits the depth. With every input free, ``top
deep`` reaches 17 cycles, and the smallest environment, ``top nest``, 24
cycles. The shortest run with a fence, a nested walk with its A/D update and
a fill needs more than 63 cycles, so no check on the formal top reaches the
depth that the requirements ask for.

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
   * - The acknowledgment pulses in the cycle after a fence takes the
       compare port, before the responses ahead of it are taken
       (``fc_ack_q`` loaded from ``fq_take``)
     - ``l1 fence``, ``l1 stale``
     - ``l1 fence`` passes. ``l1 stale`` fails in the induction step, and a
       bounded run without the lemmas fails at the stale check at step 4
   * - An L1 ignores the BCAST bit, so it keeps the entries of another
       hart's broadcast fence (the ``BCAST`` term of ``fq_scope`` removed)
     - ``l1 fence``
     - Passed while the checker took the scope from ``fq_applied``. With
       the checker's own scope, counterexample at step 19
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
   * - The miss register also reloads slots whose miss was sent, so a slot
       is sent again while its miss is open
     - ``l1 once``
     - Induction fails
   * - The compare port keeps one more response buffer entry free, so a
       waiting fill can find the port idle
     - ``l1 answer``
     - Induction fails
   * - A buffered fill is not judged again when a covering fence is applied
     - ``l1 fill``
     - Induction fails
   * - A buffered fill is not marked as not to be installed when a covering
       fence is applied
     - ``l1 install``
     - Induction fails
   * - The L1 response buffer is never popped, so a taken response is
       presented again
     - ``top ci``
     - Counterexample at step 5
   * - A fence retires without the acknowledgment of L1 0
     - ``shoot fence``
     - Induction fails
   * - A fence is broadcast while an AtomicCompare was outstanding in the
       previous cycle
     - ``shoot fence``
     - Induction fails
   * - ``fence_ready`` ignores the room in the hart's queue
     - ``shoot fence``
     - Induction fails
   * - A fence is broadcast while the aged hold is raised
     - ``shoot fence``
     - Induction fails
   * - A turn starts while a hart is owed its acceptance
     - ``shoot fence``
     - Induction fails
   * - The sequence number advances by two
     - ``shoot fence``
     - Induction fails
   * - Every broadcast carries ``BCAST`` 0
     - ``shoot harts``, ``shoot msg``
     - ``shoot harts`` passes. ``shoot msg`` fails in the induction step, and
       a bounded run fails at step 4
   * - The done of a retiring fence pulses on every hart except its own
     - ``shoot harts``
     - Induction fails
   * - A miss skid register is loaded again while it is full
     - ``net once``
     - Induction fails, counterexample at step 5 in a bounded run
   * - A fill of slice 1 counts as taken when the fill of slice 0 wins an
       L1's round robin, not when its own does
     - ``net once``
     - Induction fails, counterexample at step 5 in a bounded run
   * - The tail entry of a slice buffer is left out of the age check
     - ``net aged``, ``net exact``
     - Induction fails in ``net aged``, counterexample at step 5 in a
       bounded run of either task

"Induction fails" means that the base case within the proof depth passed
but the induction step did not. Like a counterexample or a time-out, it
fails the target.

The base case of the shootdown tasks covers only four cycles, too few for these
faults to show. Each of the seven was therefore also run as a bounded check
to depth 16, which found a counterexample for every one, at steps 8, 9, 11,
5, 6, 5 and 8 in the order of the table. For the last fault the bounded run
was repeated with the lemmas removed, and ``a_done_hart`` failed at step 8.

Single match on the formal top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The single-match invariant is also proved on ``bsw_top_formal``, the whole
cluster at one hart (two L1s), two slices and one walk engine, with 4 entries
in each L1, 16 rows of 2 ways in each L2 bank (the fewest rows at which the
banks compare every VPN bit), 2 CAM entries and 2 entries in each walk
cache. ``formal/top_match.sby`` reads every RTL file of the formal build and
binds the unit checkers into every instance of their arrays, so both L1
arrays and the CAM and the three walk caches of both slices are checked in
one task. No environment is bound, so every input of the top is
free and the proofs hold whatever the cores, the memory and the PMA/PMP
checker do. The port rules that the L1 array and CAM proofs assume (see
`Environment`_) are asserted here instead (``BSW_FORMAL_TOP``), so the
units that drive those ports are proved to obey them. The lemmas of the unit
proofs (the overlap marks of the fill or install in flight) are asserted and
proved in the same task, and no further lemma was needed. The same task also
proves the port rules of the L2 bank proof on both slices, with the pipeline
checker ``bsw_formal_l2_pipe`` (see the lemma table below).

The set-associative banks have their own checker, ``bsw_formal_l2_sa``. It
reads each row from the RAM words of its bank and places every valid entry as
the VPN bits that its bank, row and tag fix (all of them for a 4 KiB entry,
all but bits 3 to 0 for a NAPOT entry). No two valid entries of the two banks
may share a page under contexts that one lookup can match, and no lookup may
hit two ways. The check compares one pair of entries that the prover
chooses (two free constants), which covers every pair at a fraction of the
cost, and asserts that a lookup does not hit both entries of the pair. With
``BSW_CHECK_ALL_PAIRS`` it compares every pair at once and checks the hit
vector of the lookup instead. The placement needs at least 16 rows, and the
checker refuses to elaborate below that.

.. list-table:: Single-match checks of the whole cluster
   :header-rows: 1
   :widths: 30 16 12 14 28

   * - Property
     - Arrays and design
     - Task
     - Engine
     - Proof
   * - No two valid entries match one lookup, in each array, with the
       lemmas and port rules above
     - Both L1 arrays, and the CAM and the three walk caches of both
       slices, on ``bsw_top_formal``
     - ``top_match match``
     - smtbmc, yices
     - k-induction, depth 3
   * - The port rules of the bank proof (see the lemma table below)
     - The slice pipelines of both slices, on ``bsw_top_formal``
     - ``top_match match``
     - smtbmc, yices
     - k-induction, depth 3
   * - No two valid entries of the two banks match one lookup, and no lookup
       hits two ways
     - The set-associative banks, on ``bsw_l2`` with every input free
       (16 rows, 2 ways, 2 CAM entries)
     - ``l2_sa match``
     - abc bmc3
     - Bounded, depth 7
   * - The row lemmas of the bank proof, with its port rules assumed
     - ``bsw_l2_sa`` alone (16 rows, 2 ways)
     - ``l2_sa lemmas``
     - smtbmc, yices
     - k-induction, depth 1
   * - No two valid entries of the two banks match one lookup, and no lookup
       hits two ways, on one watched row of each bank, with the port rules
       assumed
     - ``bsw_l2_sa`` alone (16 rows, 2 ways)
     - ``l2_sa row``
     - smtbmc, bitwuzla
     - k-induction, depth 1
   * - The single-match check of the banks over every row, with every lemma
       and the port rules assumed
     - ``bsw_l2_sa`` alone (16 rows, 2 ways)
     - ``l2_sa ind``
     - smtbmc, yices
     - Undecided (induction step unfinished, by hand, not in CI)
   * - As above
     - The set-associative banks of both slices, on ``bsw_top_formal``
     - ``top_match sa``
     - smtbmc, yices
     - Bounded, depth 12 (by hand, not in CI)
   * - As above, over every pair of entries at once
       (``BSW_CHECK_ALL_PAIRS``), without the bank lemmas
     - The set-associative banks of both slices, on ``bsw_top_formal``
     - ``top_match sa_full``
     - smtbmc, yices
     - k-induction, depth 4 (by hand, not in CI). Undecided: in its one
       recorded run, on the design before the scrub-free NAPOT install, the
       base case passed and the induction step failed at the pair check
       after 22 minutes

``make formal`` runs ``top_match match``, ``l2_sa match``, ``l2_sa
lemmas`` and ``l2_sa row`` with limits of 600, 400, 400 and 400 seconds,
ahead of the unit proofs.
Run by itself on a machine with a load average of about 25 on 8 cores, with
the pipeline checker added, ``top_match match`` took 234 s (133 s of CPU
time). ``l2_sa lemmas`` took 269 s (157 s of CPU time) and ``l2_sa match``
74 s under the same load.
The whole target was not run again after these two changes. In an earlier
run of the whole target, with two tasks at a time on a machine with a load
average of about 19 on 8 cores, every one of its 14 tasks passed. ``top_match match`` took 188 s,
most of it reading and preparing the design, and ``l2_sa match`` took 140 s
at depth 10. That run was made before the scrub-free NAPOT install landed.
The whole target took 7 minutes 48 seconds (7 minutes 46 seconds of CPU
time), past the budget of about 6 minutes. An earlier run under a load of
about 22 took 15 minutes 32 seconds.

To check that the cluster proof can fail, ``top_match match`` was run once
against each of two deliberate faults, applied to a copy of the tree. With an
L1 fill that clears no overlapping entry, induction fails at the L1 array
check. With a CAM commit that clears no overlapping entry, induction fails at
the CAM check.

The bank check is proved without a bound by task ``l2_sa row``. A fill
reads its rows in P1, compares them in P2 and writes its row in P3, so an
induction step needs facts about the pipeline that the single-match check
alone does not state. They are written as lemmas, which are asserted and
proved like any other property. Every lemma is white-box and reads the RAM
words, the entry flops and the P2 and P3 registers of ``bsw_l2_sa`` through
the binding.

.. list-table:: Lemmas of the bank check
   :header-rows: 1
   :widths: 44 16 40

   * - Lemma
     - Checker
     - Kind
   * - An operation in P2 that reads the banks was in P1 in the cycle before,
       with the same VPN. No bank is read while P3 holds a fill. A 4 KiB fill
       carries size 4 KiB and a NAPOT install 64 KiB, in P1 and P2. A fill in
       P1 reads neither row that the fill in P2 writes, and a fill in P2
       neither row that P3 writes (the row interlock).
     - ``bsw_formal_l2_pipe``
     - Port rules of the banks, proved on the slice
   * - The read data of each bank in P2 equals the current content of the row
       that the operation in P2 read.
     - ``bsw_formal_l2_sa``, ``bsw_formal_l2_sa_row``
     - Row lemma
   * - While P3 holds a fill, its victim is one way, its row and bank are
       those of its VPN and size, the way being written holds its tag and
       key, every other way of the row equals the current RAM row, and its new
       flop values (V, G, ASID and VMID hashes, 4 KiB bit, range hash) are
       those of its key.
     - ``bsw_formal_l2_sa``, ``bsw_formal_l2_sa_row``
     - Row lemma
   * - Every valid entry that the fill in P3 overlaps is its victim, is marked
       by its own clear of the 4 KiB or NAPOT row, or, for a NAPOT install,
       is a 4 KiB entry that the range clear removes.
     - ``bsw_formal_l2_sa``, ``bsw_formal_l2_sa_row``
     - Entry lemma
   * - The V, G, hash and 4 KiB flops of a valid entry agree with its RAM
       word.
     - ``bsw_formal_l2_sa``, ``bsw_formal_l2_sa_row``
     - Entry lemma

A lookup reads exactly one row of each bank, the 4 KiB row in the bank of
VPN bit 4 and the NAPOT row in the other bank. Two entries of one bank in
different rows never share a page, because the placement puts the row into
the page (bits 3 to 0 for a 4 KiB entry, the low tag bits for a live NAPOT
entry). Every pair of entries that one lookup can match therefore lies in one
row of each bank. The watched-row checker ``bsw_formal_l2_sa_row`` follows
one row of each bank, chosen by the prover as a free constant per bank, so a
proof covers every pair of rows and every lookup. It asserts that no two of
the four watched entries (two ways in each watched row) can match one
lookup, and that a lookup that reads both watched rows hits at most one way.
The row and entry lemmas above are asserted for the watched rows and their
entries and proved in the same task.

In this task the RAM model is replaced by ``bsw_formal_ram_watch.sv``, which
declares a module of the same name and ports. It keeps the content of its
watched row only and answers a read of any other row with a free value, so
every behaviour of the real RAM at the watched row is included. Each RAM word
draws its own watched row, and the checker assumes that the words of a
bank agree. The entry flops of every row are left as they are, and every
input of ``bsw_l2_sa`` is free apart from the port rules. ``rst_n`` is low in
the first cycle and free afterwards.

.. list-table:: Assumptions and assertions of ``l2_sa row``
   :header-rows: 1
   :widths: 50 14 36

   * - Property
     - Kind
     - Where it is proved
   * - The port rules in the first row of the lemma table, at the ports of
       ``bsw_l2_sa`` (``p_read_follows``, ``p_read_bubble``,
       ``p_fill_size``, ``p_install_size``, ``p_row_interlock``)
     - Assumed
     - ``top_match match``, by ``bsw_formal_l2_pipe`` on both slices of
       ``bsw_top_formal`` (k-induction, depth 3)
   * - The RAM words of a bank watch one row (``p_watch_tied``)
     - Assumed
     - Not a property of the design. It chooses the rows that the stand-in
       keeps.
   * - The row lemmas (``p_read_current``, ``p_write_row``,
       ``p_range_write``, ``p_write_way``, ``p_write_place``,
       ``p_write_flops``, ``p_write_data``) and the entry lemmas
       (``p_write_marks``, ``p_flops_agree``), on the watched rows
     - Asserted
     - ``l2_sa row``
   * - No two valid watched entries can match one lookup
       (``p_no_overlap``), and a lookup of both watched rows hits at most
       one way (``p_single_hit``)
     - Asserted
     - ``l2_sa row``

With the port rules proved in ``top_match match``, the single-match
invariant of the banks is proved at the formal size (16 rows of 2 ways)
without a gap. ``l2_sa row`` passed by k-induction at depth 1 on bitwuzla in
18 s to 38 s, run alone with ``sby -f l2_sa.sby row`` under a load average
of 10 to 12 on 8 cores. On yices the same task took 65 s. Task ``l2_sa
row_reach`` (cover mode, run by hand) shows that the assumptions leave the
interesting states reachable. In under 30 s it reached a 4 KiB fill over a
valid watched entry at step 4, valid entries in both watched rows and a
lookup hit in them at step 5, and NAPOT installs over a valid watched 4 KiB
entry and over a valid watched NAPOT entry at step 6.

To check that the proof can fail, ``l2_sa row`` was run against each of the
deliberate test bugs below, each applied to a copy of ``bsw_l2_sa.v``. Every
run that failed did so in the induction step within 20 s, on yices and on
bitwuzla alike.

.. list-table:: Deliberate test bugs of the watched-row proof
   :header-rows: 1
   :widths: 55 45

   * - Fault
     - Result
   * - A 4 KiB fill no longer clears the NAPOT entries that it overlaps
       (``p3_clear_napot`` loaded for installs only)
     - Fails at the entry-mark lemma
   * - A 4 KiB fill no longer clears the ways of its own row that it
       overlaps (``p3_clear_4k`` loaded for probes only)
     - Fails at the entry-mark lemma. The same copy run as a bounded check
       from reset fails there at step 9, so the fault is real. A global fill
       can overlap two ways of its row that hold its page under different
       ASIDs, and only one of them is the victim.
   * - The range clear of a NAPOT install works in the wrong bank
     - Fails at the pair check
   * - Every fill writes the row of its 4 KiB index (``p3_row`` loaded from
       ``row_4k_p2``)
     - Fails at the placement lemma
   * - A lookup ignores the ASID of a non-global entry
     - Fails at the hit check
   * - A global fill no longer clears the ways of its rows that hold its
       page under another ASID (the ``G`` term of the new key dropped from
       ``overlap_match``)
     - Fails at the entry-mark lemma in 9 s
   * - The victim ignores the overlapping ways and takes the first free way
       or the round-robin way
     - Passes. The fill also clears every way of its row that it overlaps,
       so the choice of victim does not matter for single match.

The RAM stand-in keeps the watched row exactly, with the read, write and
hold behaviour of the RAM model, and answers a read of any other row with a
free value, so it admits every run of the real RAM. The five port rules are
stated twice with the same expressions, as assumptions in
``bsw_formal_l2_sa_row`` and as assertions in ``bsw_formal_l2_pipe``, which
``top_match match`` proves. Two of them (``p_read_bubble`` and
``p_row_interlock``) also read ``p3_write`` of ``bsw_l2_sa``, which the slice
pipeline tracks as its own fill in P3. Keeping the rules in one contract
module with a parameter for each side would make the two texts one.

Before the watched-row proof, the same check was stated over every row of
both banks, with the pair of entries chosen as two free entry indices, in
task ``l2_sa ind``. It reads the whole RAM model, where ``l2_sa row`` reads
one row of each bank. Its base case passes, but its induction step (depth 1)
was stopped unfinished after 21 minutes of CPU time on yices, with every
lemma above in place. No counterexample to induction was found. The other
runs below were also stopped unfinished, under a load average of 20 to 26 on
8 cores. The task is kept in ``formal/l2_sa.sby`` and is run by hand with
``sby -f l2_sa.sby ind`` in ``formal``.

.. list-table:: Unfinished runs of the bank induction over every row
   :header-rows: 1
   :widths: 60 40

   * - Run
     - Stopped after
   * - ``bsw_l2_sa``, entry lemmas over every entry, yices, depth 1
     - 8 minutes of CPU time in the induction step
   * - ``bsw_l2``, every pair, without the pipeline lemmas, yices, depth 3
     - 14 minutes in the induction step
   * - ``bsw_l2``, every pair, with the pipeline lemmas, yices, depth 2
     - 9 minutes in the induction step
   * - ``bsw_l2``, one chosen pair, bitwuzla, depth 1
     - 5 minutes in the induction step
   * - ``bsw_l2`` without lemmas, abc pdr
     - 10 minutes, at frame 8
   * - ``bsw_l2`` and ``bsw_l2_sa`` with lemmas, abc pdr
     - 4 to 6 minutes, per-property time-outs from frame 1

Task ``l2_sa lemmas`` proves the row lemmas over every row, with the port
rules assumed, by induction at depth 1 on ``bsw_l2_sa`` with the real RAM
model. It runs in ``make formal``. The row lemmas alone prove in about two
and a half minutes of CPU time, of which the read-data lemma takes the
largest share. To check that the lemma task can fail, ``l2_sa lemmas`` was
run once on a copy of the tree in which P3 keeps the old row without the new
way (``p3_row_data`` loaded from ``write_old``). The induction step failed at
the row-data lemma in 7 s.

On the formal top a bounded check of the banks says little, because no entry
of a bank can be valid within 17 cycles of reset even with every input free.
Task ``top_match sa_reach`` (cover mode, run by hand) found no such state up
to step 17, at about a minute of solver time per step from there. The
bounded check therefore runs on ``bsw_l2`` alone in CI, where free miss, fill
and fence inputs make the first entry valid at step 6 and two entries at
step 7 (task ``l2_sa reach``). Before the scrub-free NAPOT install landed,
depth 10 passed in 140 s within ``make formal``, each step past 8 taking about
twice as long as the one before. On the current RTL step 7 alone did not
finish in 5 minutes, so CI runs depth 7 (56 s by itself), which reaches the
first valid entry of a bank but not two. It adds little to ``l2_sa row``,
which is the proof of the banks.

Limitations
~~~~~~~~~~~

* The cluster checks on ``bsw_top_formal`` are bounded, and the depths
  they reach are small. ``top ci`` checks 14 cycles after reset. Outside
  CI, ``top deep`` reached 17 cycles with every input free and the fastest
  latencies, and ``top nest`` 24 cycles with one request, one fence and
  nested Sv39 contexts only (see `Results`_). A run with a fence, a nested
  walk with its A/D update and a fill needs more than 63 cycles even
  with the stimulus at its earliest, so none of them reaches it. The unit
  proofs take their place (see `Composition of the invariants`_).
* The cluster fence check is black-box and sees only the PTE whose PPN
  reaches the PA. It misses a stale non-leaf PTE unless the leaf under it was
  also read before the store, a stale VS-stage leaf under an active G-stage,
  a stale PTE that changes only whether the response faults, and requests in
  another 4 KiB page of the superpage that a by-address fence names.
  HFENCE.VVMA forms are checked with ``hgatp`` Bare only, and HFENCE.GVMA by
  address with ``vsatp`` Bare only.
* The formal top has one hart with APB idle, so the broadcast scope, other
  harts' L1s and the SPACE register are not in the cluster checks. The
  shootdown proofs run at one and two harts.
* The slice fence proofs leave out the by-address forms for bank entries,
  HFENCE.GVMA with an address and faults for walks, the numbers in the fill
  queue, and the MSHR's held-result mark. The open steps are listed in
  `Composition of the invariants`_.
* The slice side of the fill count window (``p_fill_count``) is proved at
  the formal size (one walk engine, two MSHR entries). The number lemmas
  name the places of that size, so a slice with more engines or MSHR
  entries needs a lemma for each added place.
* The bounded ``slice_fence slice`` states the miss age limit in its
  checker's own words, not through the slice contract.
* That every request is answered, and within the bound, is proved only for
  the fixed waits of the L1, the network and the shootdown unit. The whole
  bound is checked in simulation by ``a_answer_bound`` and the cluster
  twins.
* The single-match invariant of the L2 set-associative banks is proved at
  the formal size only (16 rows of 2 ways), on ``bsw_l2_sa`` with its port
  rules assumed from ``top_match match``. The proof uses a RAM stand-in that
  keeps one row, so the RAM model itself is not in it. The same task at the
  full size (``L2_ROWS`` 64, ``L2_WAYS`` 8), run once by hand, passed its
  base case, and its induction step was stopped unfinished after 9 minutes
  on yices and 13 minutes on bitwuzla, under a load average of 8 to 12. In
  simulation the invariant is checked at every size by ``a_sa_single`` on
  every lookup, by ``a_sa_overlap`` and ``a_sa_no_overlap`` after every bank
  write, and by the twins of every lemma in every cycle.
* The L1 answer bound as a whole is bounded and holds in the restricted
  environment above. ``l1 answer`` proves the fill-to-response part up to
  the fills of other slots that take the compare port first, which no proof
  bounds.

Planned
-------

The items below are not tested yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Plan
   * - Deeper formal checks at the top level
     - The fence invariant and exactly-once answers on ``bsw_top_formal``
       to a depth that holds a nested walk with its A/D update and a fill,
       and the items under "Limitations" in `Formal proofs`_.
