L2 TLB, MSHR and slice fence sequencing
=======================================

Each slice holds one quarter of the second-level TLB. ``bsw_l2`` looks up
one miss per cycle in a four-stage pipeline (P0 to P3), answers hits and
stage-1 faults from its arrays, installs the results of walks, and applies
every fence that the shootdown unit broadcasts. ``bsw_mshr`` holds the misses
that go on to a walk, joins misses to the same page, sends walk requests to
``bsw_walk`` and answers every waiter when the walk ends. The port behaviour
of the block is specified in the interface document. This document describes
the two units as built.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``bsw_l2``
     - P0 arbitration, stage registers, P3 outcome with ``bsw_chk``, fill
       queue
   * - ``bsw_l2_park``
     - Park buffer of misses that wait for an MSHR entry or for a fence
   * - ``bsw_l2_napot``
     - NAPOT install register, scrub counter and ``scrub_due``
   * - ``bsw_l2_sa``
     - The two set-associative banks (one ``bsw_ram_sp`` each), per-entry
       flops, tag compare, victim choice, row merge and write, flash clear
   * - ``bsw_l2_cam``
     - The fully associative array for 2 MiB and larger pages, in flops
   * - ``bsw_l2_fence``
     - Fence queue, started and finished counts, filter history, the
       ``sf_*`` events, the rule-2 and rule-3 checks
   * - ``bsw_l2_rsp``
     - Response queue and the arbitration of L2 and MSHR answers onto
       ``fill_*``
   * - ``bsw_l2_cover_entry``, ``bsw_l2_cover_miss``
     - Whether one fence covers one entry, or one miss by an rs1=x0 form
       (combinational)
   * - ``bsw_mshr``
     - Miss entries, coalescing compare, walk issue, result capture and
       waiter answers

The entry layout, operation codes and queue depths are in
``rtl/include/bsw_l2.vh``.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 22 12 66

   * - Parameter
     - Full size
     - Meaning
   * - ``L2_ROWS``
     - 64
     - Rows per bank, a power of two from 16
   * - ``L2_WAYS``
     - 8
     - Ways per row
   * - ``L2_CAM``
     - 64
     - Entries of the superpage array
   * - ``MSHR_ENTRIES``
     - 16
     - Miss entries, at most 16 (the walk request carries a 4-bit index)

Arrays
------

The set-associative array holds 4 KiB and 64 KiB NAPOT entries in two banks.
Every lookup reads one row of each bank in the same cycle, because the two
index functions always select opposite banks.

.. list-table:: Index functions (64 rows)
   :header-rows: 1
   :widths: 20 20 60

   * - Probe
     - Bank
     - Row
   * - 4 KiB
     - VPN[4]
     - {VPN[6:5], VPN[3:0]}
   * - 64 KiB
     - ~VPN[4]
     - VPN[10:5]

With fewer rows the 4 KiB row is the low bits of {VPN[37:5], VPN[3:0]} and
the NAPOT row is VPN[ROW_W+4:5]. The tag is VPN[37:ROW_W+1] (VPN[37:7] at full
size), and the size field of the entry tells the two kinds apart. The 16 pages
of one NAPOT range share VPN[4], so their 4 KiB entries lie in the bank
opposite to the NAPOT entry, in 16 different rows.

A row of a bank holds ``L2_WAYS`` entries (1,056 bits at full size) and is
split over ``bsw_ram_sp`` instances of 64 rows by 256 bits, five per bank at
full size, which share address and enables so that they act as one RAM. The
RAM has a single port and no write mask, so a fill reads its row
in P1, merges the new entry in P2 and writes the row in P3. Each entry also
has flops for valid, V, G, split and 4-bit hashes of its ASID and VMID, which
is what fences clear. An entry is split when V=1 and its size is smaller than
its VS-stage leaf.

.. list-table:: Entry contents
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - Tag, size, VS-stage leaf size
     - Address and page sizes of the combined translation, held at the
       smaller of the two stage sizes
   * - V, VMID, ASID, G, SPACE, mode tag
     - Context of the miss that made the entry; the mode tag is the
       stage-1 mode of that miss and, for V=1, its G-stage mode
   * - PPN, PBMT
     - Combined translation
   * - Stage-1 R, W, X, U, A, D and G-stage R, W, X, D
     - Permissions for ``bsw_chk``; G-stage U and A are set in every entry

A lookup matches an entry with the same V, SPACE and mode tag, the same VMID
when V=1, and the same ASID unless the entry is global. The superpage CAM
holds 2 MiB, 1 GiB and 512 GiB entries with the same fields in flops and
compares VPN[37:9] under each entry's size.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - P0
     - Chooses one operation and registers it
   * - P1
     - Reads both banks, compares the CAM, samples the finished count as the
       stamp of the lookup, checks a fill against the filter history
   * - P2
     - Compares tags and context of both rows, selects the hitting way and
       the CAM hit, compares the miss with the MSHR entries, checks rule 3,
       chooses a fill's victim and merges its row
   * - P3
     - Qualifies the hit through ``bsw_chk`` and answers, allocates an MSHR
       entry or parks the miss; writes fills and applies the clears of
       fills, probes and scrubs

P0 takes, in this order: the probe of a by-address fence, the install of a
scrubbed NAPOT entry, the fill at the head of the fill queue, the parked miss
at the head of the park buffer, a new miss, and a NAPOT scrub. A scrub
normally uses only a cycle in which nothing else issues. Once a scrub has
waited ``BSW_L2_SCRUB_WAIT`` (16) cycles, a flop (``scrub_due``) holds back
parked and new misses until it issues, so under steady lookups a scrub takes
one lookup slot in 17 and the NAPOT install cannot starve. The flop depends
only on the scrub counter, which keeps ``miss_ready`` a function of flops.

Two rules keep the read-modify-write of a row correct. P0 issues no fill,
probe or scrub that reads a row which a fill in P1, P2 or P3 will write. P0
issues nothing in the cycle in which a fill is in P2, because that fill writes
its bank in the next cycle, when the newly issued operation would read it.
Each fill therefore costs one cycle in which nothing issues.

A new or parked miss issues only while the response queue (6 entries) and
the park buffer (4 entries) have room for every lookup in P1 to P3, so the
pipeline never stalls. ``miss_ready`` is low in reset and in the first cycle
after it.

An L2 hit on an idle slice is answered four cycles after its miss is accepted:
P3 loads the answer straight into the ``fill_*`` output register when the
response queue is empty.

Lookup outcome
~~~~~~~~~~~~~~

When both arrays hit, the set-associative entry is used.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition at P3
     - Outcome
   * - BSW_MISS_SEQ ahead of the stamp
     - Parked until ``sf_seq`` reaches it, then looked up again
   * - Hit, ``chk_s1_deny``
     - FILL_FAULT with the page-fault cause of the access
   * - Hit, ``chk_qualify``
     - FILL_ENTRY with the entry, and the PPN of the requested 4 KiB page
   * - Rule 3, or parked across 15 fence starts
     - FILL_RETRY stamped with the started count
   * - Otherwise, MSHR entry free
     - To the MSHR (a hit that needs a G-stage check or an A/D update walks)
   * - Otherwise
     - Parked until an MSHR entry is free

The check uses the ADUE bits carried by the miss. A hit whose A bit, or whose
D bit for a store, would need an update at either stage is therefore never
answered from the array. It walks, and a joined miss that the walk result does
not qualify leads a walk of its own.

FILL_SEQ of an L2 answer is the finished count sampled in P1. Each accepted
miss pulses ``cnt_l2_hit`` or ``cnt_l2_miss`` once, when its outcome is first
decided. A miss parked only because it was ahead of the slice is counted when
it is looked up again.

Fills
-----

``bsw_mshr`` sends every walk result of kind FILL_ENTRY without NOCACHE to
the two-entry fill queue, together with the miss of the walk. A result that
finds the queue full is not installed.

Each fill first looks up its own VA and removes every entry that overlaps it.
Two entries overlap when their pages intersect and they have the same V,
SPACE, mode tag and, for V=1, VMID, and the same ASID unless either of them is
global. The ASID is ignored for a global entry because a lookup would match
both entries.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Size
     - Install
   * - 4 KiB
     - Reads its row and the NAPOT row of its VA, clears the overlapping
       entries of both and writes its row in P3
   * - 64 KiB
     - Goes to the one-entry NAPOT register. Sixteen scrubs read the rows of
       the 16 pages of the range and clear the overlapping 4 KiB entries.
       Then the install reads and writes the NAPOT row. A 4 KiB fill inside
       the range is not installed while the register is busy, and a second
       NAPOT fill that finds the register busy is not installed.
   * - 2 MiB and larger
     - Compares the CAM in P1 under the larger of each pair of sizes, picks
       the victim in P2, clears every overlapping entry and writes one entry
       in P3. Only one CAM fill is in P1 to P3.

With no other fill or fence probe in the slice, each scrub issues at most
17 cycles after the previous one, and the install is in P3 at most
16 * 17 + 8 cycles after the NAPOT result leaves the fill queue. The
interface document states the bound seen at the ports as 300 cycles from the
answer to the walking miss. Each other fill or probe in that time can delay a
scrub by its own slot, the RAM bubble and the row interlock.

The replaced way is the first overlapping way, else the first invalid way,
else the way named by a round-robin counter of the bank. The CAM uses the
same order with its own counter.

A fill is installed only if no fence that covers it has started since its
FILL_SEQ (rule 2). P1 checks the fences in the filter history, P1 and P2 each
check a fence starting in that cycle, and a gap of more than 8 fences
installs nothing. A fill that fails the check is dropped, since its waiters
are answered by the MSHR in any case.

MSHR
----

Each entry holds one miss. An entry that leads a walk is in HOLD until its
walk request is accepted and then in WALK. A miss to the same 4 KiB VPN with
the same V, stage modes and roots, ASID, VMID, ADUE and PBMTE bits and SPACE
joins the leader and waits in JOIN. The P2 compare runs against every leader
and against the miss allocated in the cycle before, and P3 takes the free
entry named by a one-hot pointer in flops.

``bsw_mshr`` accepts one walk result at a time, only while the fill queue has
room, and answers its waiters one per cycle, freeing each entry. The leader receives the result as it is. A
joined miss is checked against its own access with ``bsw_chk``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Result and check
     - Answer to a joined miss
   * - ENTRY, qualifies
     - The result
   * - ENTRY, ``chk_s1_deny``
     - FILL_FAULT with the page-fault cause of its access
   * - ENTRY, G-stage deny or A/D update
     - None; the entry leads a new walk
   * - FAULT, same access, privilege and status bits as the leader
     - The result
   * - FAULT, otherwise
     - None; the entry leads a new walk
   * - RETRY
     - The result

Walk requests are chosen round-robin among HOLD entries and presented from
a held index. ``walk_req_valid`` stays high until the request is accepted,
except that a request abandoned by a fence finish is withdrawn in the next
cycle. ``bsw_walk`` accepts no request in an ``sf_start`` or ``sf_finish``
cycle.

Fence sequencing
----------------

The slice queues up to four fences and applies them one at a time, in order.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Action
   * - *s*
     - ``sf_start_valid``, the started count takes the fence's seq, the
       filters enter the history, walk caches invalidate
   * - *s* + 1
     - Flash clear of every flop that matches, and a request for the probe
       of a by-address fence
   * - *f*
     - ``sf_finish_valid``: at *s* + 2, or when the probe is in P3;
       ``bsw_walk`` and ``bsw_mshr`` judge walks and waiting entries
   * - *f* + 1
     - ``sf_seq`` (the finished count) holds the fence's seq and
       ``fence_ack`` pulses

.. list-table:: What each fence clears
   :header-rows: 1
   :widths: 35 65

   * - Fence
     - Clear
   * - NOP
     - Nothing
   * - rs1=x0 forms, HFENCE.GVMA in every form
     - Flash clear by V, VMID hash, ASID hash and G (all VMIDs when
       ALL_VMID is set)
   * - By-address, V=0
     - Probe of both rows of the VA, CAM compared under each entry's size
   * - By-address, V=1
     - As V=0, plus a flash clear of the split entries of the VMID

A hash collision only clears more than the fence asks for. The counts reset
to 0 and take the seq field of each fence, so the first fence after reset
must carry seq 1.

In the finish cycle ``bsw_mshr`` abandons every HOLD entry, and every JOIN
entry of a HOLD leader, that an rs1=x0 fence covers by V, VMID and ASID. Each
is answered FILL_RETRY with the finished count as FILL_SEQ. A covered entry in
WALK is marked so that no later miss joins it, and its waiters are answered
by the RETRY result of the walk.

A miss that arrives after a covering rs1=x0 fence has started, counted from
its BSW_MISS_SEQ, is retried instead of walked (rule 3). A gap of more than 8
fences also retries. A parked miss ages by one at each fence start and is
retried once it has seen 15, so its count never wraps.

Checkers
--------

``rtl/sva/bsw_bind_l2.sv`` binds ``bsw_l2_sva`` into ``bsw_l2`` and
``bsw_mshr_sva`` into ``bsw_mshr``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Handshakes
     - ``miss``, ``fill``, MSHR answers, walk requests and walk results
       hold until accepted (walk requests except after a finish)
   * - Queues
     - No overflow of the fence, response and park queues, no underflow of
       the park buffer
   * - Single match
     - The set-associative hit vector and the CAM hit vector of every
       lookup have at most one bit set
   * - Fence coverage
     - In the ``fence_ack`` cycle no valid entry of either array is covered
       by the acknowledged fence (tags kept in a shadow of the RAM writes)
   * - Answers
     - Every accepted miss ID is answered exactly once, within
       ``ANSWER_BOUND`` cycles (parameter of ``bsw_l2_sva``, 50,000 by
       default)
   * - MSHR
     - No walk request is accepted in a finish cycle, results name an entry
       with a walk, the free pointer names one free entry

Timing
------

The slice is synthesized at full size, with the bank words in
``fakeram7_64x256`` macros, and timed with OpenSTA at 600 MHz. You get the
figures below with these commands:

.. code-block:: sh

   make synth SYN_TOP=bsw_slice
   make sta SYN_TOP=bsw_slice
   make sta SYN_TOP=bsw_slice STA_CORNER=FF

These are post-synthesis figures with an ideal clock and no wire delay.
Placement and routing have not been run. The port budgets are those of
``syn/constraint.sdc``, so a path that ends at an output has only 70 % of the
period.

.. list-table:: Slice timing after synthesis
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 274,278
   * - Worst setup slack, slow corner
     - +180 ps, 19 levels
   * - Worst path
     - Fence queue read pointer (``u_l2.u_fence``) to ``miss_ready``
   * - Worst register-to-register setup slack
     - +393 ps, 23 levels
   * - Worst hold slack, fast corner
     - -49 ps, at the data inputs of the RAM macros

The worst path runs from the fence queue read pointer through the queue head,
the slot choice (fence probe, install, fill and parked miss) and ``new_ok``
to ``miss_ready``. The register-to-register path starts at the same pointer.
The queue head is ``sf_msg`` while the fence unit is idle, so the path
continues through the fence cover compare of a walk engine and
``mem_req_abandon`` into the AW and W registers of ``bsw_mem``. These two paths
are the first to check after placement.

The hold figure is for information only. The worst hold failure is smaller
than the 50 ps clock uncertainty, which is charged to hold checks too, and hold
is repaired after the clock tree is built.

Slice pipeline testbench
------------------------

``dv/unit/slice/test_slice.py`` builds ``bsw_l2`` and ``bsw_mshr`` at 16 rows,
4 ways, 8 CAM entries and 4 MSHR entries with the checkers bound, and drives
them from a model of the L1 side, a shootdown model that keeps at most four
fences unacknowledged, and a walker model with two to four engines and random
or fixed delays. ``slice_model.py`` holds the page map with the lifetime of
every mapping, the permission rules and the fence coverage, written from the
specification. The scoreboard accepts an answer only if it matches a mapping
that existed after every covering fence up to its FILL_SEQ, checks every
answer's FILL_SEQ against the miss's count, and checks that each retry has a
fence of the miss's context. A retried miss is sent again once the L1 model
has applied the fence named by FILL_SEQ, with the context current then.

Run it with ``pytest dv/unit/slice/test_slice.py``. The simulation takes about
6 seconds and the Verilator build, compiled without C++ optimization, about a
minute. Every case uses its own
fixed seed, and all 19 pass.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - random traffic
     - Every page size, five contexts, remaps with covering fences, ``fill_ready`` at 80 %
   * - first cycle
     - A miss presented in the first cycle after reset
   * - hit latency
     - An idle L2 hit of each array, answered after exactly 4 cycles
   * - miss ahead
     - A miss stamped with a fence the slice has not finished
   * - coalesce
     - Four misses to one page from different IDs with different accesses
   * - row fills
     - Eight pages of one row refilled after each ASID fence
   * - row overlap race
     - Fills to one row in consecutive cycles, one replacing an overlapping way
   * - global overlap
     - Global fills over another ASID's entry in each array, and a 1 GiB
       global fill over two 2 MiB entries
   * - fill and fence race
     - A walk result and a covering fence swept over nine relative cycles
   * - NAPOT scrub, NAPOT scrub race
     - NAPOT fills over 4 KiB entries, and global 4 KiB fills during the scrub
   * - NAPOT install bound
     - A NAPOT walk under a hit in every cycle; a miss to another page of the
       range 300 cycles after the answer must not walk
   * - CAM superpages
     - Several 2 MiB entries, then a 1 GiB page over them
   * - ASID reuse
     - New root under misses in flight; no walk may start from the freed root
   * - fence storm
     - Fences of every form at 30 % of cycles under traffic
   * - parked
     - Walks of 60 to 120 cycles with four MSHR entries
   * - reset mid-traffic
     - Reset under traffic and a miss in the first cycle after it

Each of these one-line faults, applied to a copy, fails at least one case:
flash clear removed, rule-2 check removed in P1 or in P2, row interlock
removed, RAM bubble removed, NAPOT eviction by a 4 KiB fill removed, CAM
overlap clear removed, probe clear removed, MSHR abandonment removed,
rule 3 removed, ahead parking removed, coalescing key without the context,
hit without the permission check, and the NAPOT scrub guard removed. The
NAPOT install bound case fails on the RTL without ``scrub_due``, where the
second miss walks again.
