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
   * - ``bsw_l2_intake``
     - Intake buffer of two misses behind the registered ``miss_ready``, and
       the age check of both entries
   * - ``bsw_l2_park``
     - Park buffer of misses that wait for an MSHR entry or for a fence, and
       the age check of every parked miss
   * - ``bsw_l2_sa``
     - The two set-associative banks (one ``bsw_ram_sp`` each), per-entry
       flops, tag compare, victim choice, row merge and write, flash clear
       and the range clear of NAPOT installs
   * - ``bsw_l2_cam``
     - The fully associative array for 2 MiB and larger pages, in flops
   * - ``bsw_l2_fence``
     - Fence queue, started and finished counts, filter history, the short
       forms of the last 128 fences, the context buckets of older lookups,
       the ``sf_*`` events, the rule-2 and rule-3 checks
   * - ``bsw_l2_rsp``
     - Response queue and the arbitration of L2 and MSHR answers onto
       ``fill_*``, and the age check of the queue head and the output
       register
   * - ``bsw_l2_cover_entry``, ``bsw_l2_cover_miss``
     - Whether one fence covers one entry, or one miss by an rs1=x0 form
       (combinational)
   * - ``bsw_mshr``
     - Miss entries, coalescing compare, walk issue, result capture, waiter
       answers and the aged flag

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
     - Ways per row, a power of two from 2
   * - ``L2_CAM``
     - 64
     - Entries of the superpage array
   * - ``MSHR_ENTRIES``
     - 16
     - Miss entries, at most 16 (the walk request carries a 4-bit index)
   * - ``NUM_HARTS``, ``NUM_WALK``
     - 8, 4
     - Cluster size of ``bsw_l2``, read only by the bound checker for its
       answer bound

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
size). The row read for the 4 KiB probe is compared only with 4 KiB entries
and the row read for the NAPOT probe only with NAPOT entries, by the size
field of each entry, so a NAPOT entry whose row and tag bits equal a 4 KiB
probe's never hits it. The 16 pages
of one NAPOT range share VPN[4], so their 4 KiB entries lie in the bank
opposite to the NAPOT entry, in 16 different rows.

A row of a bank holds ``L2_WAYS`` entries (1,056 bits at full size) and is
split over ``bsw_ram_sp`` instances of 64 rows by 256 bits, five per bank at
full size, which share address and enables so that they act as one RAM. The
RAM has a single port and no write mask, so a fill reads its row
in P1, merges the new entry in P2 and writes the row in P3. Each entry also
has flops for valid, V, G, split and 4-bit hashes of its ASID and VMID, which
is what fences clear, and a 4 KiB bit and a 6-bit range hash, which is what
NAPOT installs clear. The range hash folds the tag, SPACE, the mode tag and,
for V=1, the VMID, which are the fields that overlap compares exactly apart
from the ASID. An entry is split when V=1 and its size is smaller
than its VS-stage leaf.

.. list-table:: Entry hashes
   :header-rows: 1
   :widths: 18 10 72

   * - Hash
     - Bits
     - Function
   * - ASID hash
     - 4
     - ASID[3:0] ^ ASID[7:4] ^ ASID[11:8] ^ ASID[15:12]
   * - VMID hash
     - 4
     - VMID[3:0] ^ VMID[7:4] ^ VMID[11:8] ^ {2'b00, VMID[13:12]}
   * - Range hash
     - 6
     - Bit *j* is the XOR of every bit *i* of {VMID, mode tag, SPACE, tag}
       with *i* mod 6 = *j*, counted from the LSB of the tag. The VMID is
       taken as zero for V=0.

The tag is VPN[37:ROW_W+1] as above, SPACE has 3 bits and the mode tag is
{G-stage mode, stage-1 mode} with 2-bit codes (Bare 0, Sv39 and Sv39x4 1,
Sv48 and Sv48x4 2). The G-stage mode of a V=0 entry is Bare. The fence
message's ASID and VMID are hashed by the same functions.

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
       entry or parks the miss; writes fills, applies the clears of fills
       and probes and the range clear of a NAPOT install

P0 takes, in this order: the probe of a by-address fence, the fill at the
head of the fill queue (4 KiB, NAPOT or CAM), the parked miss at the head of
the park buffer, and a new miss from the intake. When no fill or probe takes
the slot, the L2 starts one lookup per cycle.

Intake
~~~~~~

Every miss enters the L2 through a two-entry intake buffer
(``bsw_l2_intake``, ``BSW_L2_INTAKE_DEPTH``). ``miss_ready`` is the flop
``intake_ready_q``, so no path runs from an input of ``bsw_l2`` to
``miss_ready``. The flop is loaded at every edge with whether the buffer
holds fewer than two misses after that cycle. ``miss_ready`` is therefore
high exactly while the buffer has room, and low in reset and in the first
cycle after it.

The new miss offered to P0 is the oldest miss in the buffer or, when the
buffer is empty, the miss at the port. A miss that arrives at an empty buffer
in a cycle in which P0 takes a new miss goes straight to P1, so an idle slice
takes a miss in the same cycle as a slice without the buffer, and the L2 hit
latency is unchanged. Otherwise the miss is written into the buffer and waits
behind the misses already there. Misses leave the buffer in the order in
which the slice accepted them.

A miss in the buffer has not been looked up yet. It is stamped, judged by the
fence rules and counted only when it reaches P1 to P3, as a miss that
arrives later would be. The buffer only delays misses, so no miss reaches P1
earlier than it could without it, and every rule stated below for a new miss
holds for it. Each entry is checked for age against ``sf_seq`` like a parked
miss (see ``l2_aged`` below). Reset empties the buffer, and the misses it
held get no answer.

Fills and lookups share the slots as follows. A counter (``fill_run``) counts
the fills that issue in a row while a lookup could issue, that is, while the
response queue has room and either a new miss is presented with room in the
park buffer or the parked head may wake. Once it reaches
``BSW_L2_FILL_RUN`` (2), ``look_due``, decoded from that counter, holds fills
back for one slot.
The counter clears when a lookup issues and in any cycle in which no lookup
could issue, so a slot held for a lookup that has gone is lost at most once
after every two fills. A bank fill leaves idle the cycle two after its own,
when it is in P2 (see the bubble rule below), and a CAM fill, which writes no
bank, leaves none. Under a steady stream of bank fills to different rows and
lookups, and no probes, the slots run fill, fill, bubble, bubble, lookup, so
neither side can starve the other. A fill held by the row interlock takes no
slot.
``look_due`` and the other slot conditions depend only on flops.

Two rules keep the read-modify-write of a row correct. P0 issues no fill or
probe that reads a row which a fill in P1, P2 or P3 will write. P0
issues nothing that reads the banks in the cycle in which a bank fill is in
P2, because that fill writes its bank in the next cycle, when the newly issued
operation would read it. Only a CAM fill, which reads no bank, can issue in
that cycle. Each bank fill therefore costs one cycle in which no lookup,
probe or bank fill issues.

A new miss issues only while the response queue (6 entries) has room for
every lookup in P1 to P3 and for itself, and the park buffer (4 entries) has
room for every lookup in P1 to P3 and for itself. The parked head needs the
same room in the response queue but none in the park buffer, because it
frees its own slot when it issues. The park buffer's occupancy plus the
lookups in P1 to P3 is therefore never more than 4, and the pipeline never
stalls. While a new miss cannot issue, misses collect in the intake buffer,
and ``miss_ready`` falls in the cycle after the second one is written.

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
   * - Rule 3
     - FILL_RETRY stamped with the started count
   * - Otherwise, MSHR entry free, and the miss came from the park buffer
       or no miss is parked or on its way back from the park buffer
     - To the MSHR (a hit that needs a G-stage check or an A/D update walks)
   * - Otherwise
     - Parked until an MSHR entry is free

The check uses the ADUE bits carried by the miss. A hit whose A bit, or whose
D bit for a store, would need an update at either stage is therefore never
answered from the array. It walks, and a joined miss that the walk result does
not qualify leads a walk of its own.

Parked misses take free MSHR entries in arrival order. Every miss that goes
to the MSHR, to lead a walk or to join one, parks behind any miss in the park
buffer or in P1 and P2 on its way back from it, even when an entry is free. A
parked miss chosen in P0 still counts in the park buffer in that cycle.
Without this rule a new miss already in P1 or P2 takes the entry whose
release woke the parked head, which then goes back to the tail, and under
steady traffic a parked miss can lose every time.

The parked head wakes only while ``mshr_free_count``, a flop in ``bsw_mshr``,
is larger than the number of parked misses in P1 to P3. Every parked miss on
its way back therefore has a free entry of its own, which no new miss can
take, so a woken miss never returns to the tail. Waking on any free entry
would let two parked misses leave for one entry, and a new miss that reached
P3 between them would park ahead of the second.

A head parked because it was ahead of its slice wakes once ``sf_seq``
reaches its number, whatever the count, because it may hit. If it then needs
an entry and none is free, it parks again at the tail. Such a miss takes its
place in arrival order when it is looked up again, not when it first
arrived. While it waits for its fence it holds back every miss behind it.
Misses that go to the MSHR park behind it even while entries are free, and
once the park buffer is full the intake fills and ``miss_ready`` stays low, so
L2 hits wait too.
This lasts until the slice finishes the fences already broadcast, at most
four.

FILL_SEQ of an L2 answer is the finished count sampled in P1. Each accepted
miss pulses ``cnt_l2_hit`` or ``cnt_l2_miss`` once, when its outcome is first
decided. A miss parked only because it was ahead of the slice is counted when
it is looked up again.

``l2_aged`` is a flop that is set in the cycle after a miss in the intake
buffer, a parked miss, the head of the response queue or the answer in the
output register carries a sequence number ``BSW_AGE_LIMIT`` or more fences
behind ``sf_seq``. A number ahead of ``sf_seq``, such as the started count of a retry, is never
aged. The fill queue is not checked, because a walk result leaves it within
17 cycles (see `Fills <l2-fills_>`_).

.. _l2-fills:

Fills
-----

``bsw_mshr`` sends every walk result of kind FILL_ENTRY without NOCACHE to
the two-entry fill queue, together with the miss of the walk, through its
fill register (``fill_valid_q``, ``fill_msg_q`` and ``fill_miss_q``). It takes
a walk result only while the queue has room (``mshr_fill_ready``), and only
the fill register pushes into the queue, so the queue still has room in the
next cycle. The register therefore shows each fill for exactly the cycle
after the take, and no result is lost to a full queue. The register holds
its fill while ``mshr_fill_ready`` is low, although that never happens, so
the handshake does not rest on the L2.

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
     - Reads its NAPOT row, clears the overlapping entries of that row,
       writes it in P3 and, in the same cycle, applies the range clear
       described below, which removes the overlapping 4 KiB entries
   * - 2 MiB and larger
     - Compares the CAM in P1 under the larger of each pair of sizes, picks
       the victim in P2, clears every overlapping entry and writes one entry
       in P3. Only one CAM fill is in P1 to P3.

A fill at the head of the fill queue issues within ``BSW_L2_FILL_WAIT`` (8)
cycles. In the worst case the fill ahead of it issued in the cycle before and
writes a row it reads, so it waits for that fill to leave P3 (3 cycles), then
for one probe and one slot held by ``look_due``. Probes come at most one in
five cycles, because a fence finishes when its probe is in P3 and the next
fence starts after that. A CAM fill waits the same 3 cycles for the CAM fill
ahead of it. A walk result taken by ``bsw_mshr`` in cycle *t* is pushed into
the queue in cycle *t* + 1. At most one fill is ahead of it, which was
already at the head in cycle *t* and issues by *t* + 8, so the result issues
by *t* + 2 * 8 + 1 and is in P3 by *t* + 20. The fill register delays a fill
only when no fill is still waiting ahead of it, so the bound is the same as
with a push in the take cycle.
The MSHR answers the walking miss after *t*, so the interface document states
the bound at the ports as 24 cycles from that answer.

NAPOT installs
~~~~~~~~~~~~~~

A NAPOT entry must never be valid together with a 4 KiB entry of its range
that overlaps it, because a lookup of that page reads both rows and would
match both. The 16 pages of the range lie in 16 rows of the bank opposite to
the NAPOT row, so one read cannot find their entries. A NAPOT install
therefore clears them by the per-entry flops, in the P3 cycle in which it
writes its own row. This range clear removes every valid entry with all of
the following:

* bank VPN[4] of the install, and row bits above bit 3 equal to those of the
  install's 4 KiB row (every row when ``L2_ROWS`` is 16);
* the 4 KiB bit set and the range hash of the install;
* the same V, the same VMID hash when V=1, and the same ASID hash unless
  either entry is global.

SPACE, the mode tag, the VMID and the tag enter only through the 6-bit hash,
so a collision clears a 4 KiB entry that does not overlap the install, at
full size about one in 64 of the entries in the range's 16 rows with the
same V and ASID hash. That entry is walked again when it is next used. The
interface document lets a model accept such walks. A covered install, which
writes nothing, clears nothing.

A bank write wins over any clear of the same way in its cycle, a flash clear
of a fence, a probe clear or a range clear, because the write's own rule-2
check has already seen every fence that started before it.

The range clear sees every entry written before it. A 4 KiB fill of a page in
the range that issues before the install writes its row at least one cycle
before the install's P3, and is cleared. One that issues after the install
reads the NAPOT row, which the row interlock holds until the install has
written it, and clears the NAPOT entry as its own overlap. Neither is dropped,
and the later of the two stays.

The closest the two come is a fill one cycle ahead of the install. The MSHR
passes on at most one walk result every two cycles and nothing issues while a
fill is in P2, so the fill must wait at the head of the fill queue, for
example behind the row interlock of an earlier fill of its row, until the
NAPOT result is queued behind it. The two then issue in consecutive cycles,
and the install's range clear sees the fill's flops, which were set at the
end of the cycle before. A fill behind the install waits until the install
has left P3 and reaches P3 four cycles after it at the earliest. P3 holds
one operation, so the two never share a cycle there.

A fence that covers a NAPOT result cancels its install by rule 2, as for any
fill, whether the result is in the fill queue or in P1 to P3. Reset clears
every valid flop, and an install changes the arrays only in its P3 cycle, so
a reset never leaves part of an install behind.

The install used to wait for 16 scrub operations, one per row of the range,
each taking a P0 slot and a RAM read. That needed a register of pending
installs, a share of the lookup slots for the scrubs, and rules for a second
NAPOT result, for a 4 KiB fill into a range being scrubbed, for a fence that
covers a pending install and for reset in the middle of the scrubs. A queue
of pending installs with interleaved scrubs would have kept all of those
rules and made the installs slower still. The range clear needs none of them.
An install costs one P0 slot and one RAM bubble like any fill, and no state
outlives it. The price is 7 flops and one comparator per entry, 7,168 flops
at full size, beside the 12 flops per entry that fences already use.

The replaced way is the first overlapping way, else the first invalid way,
else the way named by a round-robin counter of the bank. The CAM uses the
same order with its own counter.

A fill is installed only if no fence that covers it has started since its
FILL_SEQ (rule 2). The FILL_SEQ of a walk result is the sequence number of
the last fence that finished in the slice before the MSHR saw the result,
because the walk engine restamps its walk at every finish until then. P1
checks the fences in the filter history, and P1 and P2 each check a fence
starting in that cycle. Each of these checks compares the full VMID and ASID
of the fill, and a by-address fence under the page size of the fill (64 KiB
for a NAPOT result). For a V=0 fill, and in every other fence compare of the
slice for V=0, the VMID and ALL_VMID fields are ignored. A fill that fails
the check is dropped, since its waiters are answered by the MSHR in any
case.

A walk result waits at most 18 cycles from the MSHR taking it to P1, in
which fences start at most one in three cycles, so a gap of more than 8
fences arises only while the result waits to be taken. That wait is not
bounded by the slice, because the MSHR answers one waiter per cycle and its
answers wait for ``fill_ready``. For such a fill P1 also checks a short form
of the last 128 fences (``BSW_L2_OLD``), kept in flops by the low seven bits
of their sequence numbers: live, rs1=x0, V, ASID-filtered, all VMIDs and 4-bit hashes
of the ASID and VMID, without the address. Every live form counts for a
fill, that is every form but NOP, by-address forms included. Their address
is not kept, so a by-address form is taken to cover every page of its
context, and an HFENCE.GVMA by guest-physical address every V=1 fill of its
VMID hash. The fill is dropped if a fence since its stamp and older than the
last 8 has the fill's V, for V=1 the fill's VMID hash or all VMIDs, and no
ASID filter or, unless the fill is global, the fill's ASID hash. This is a
superset of coverage. The last 8 are compared in full from the history as
before, so a fence among them drops the fill only if it covers it. The rule 3
check of a lookup in P2 reads the same short forms, but only those of rs1=x0
forms (see `Fence sequencing`_). The short forms cost 1,664 flops per slice,
and the two checks each compare all 128 of them.

The short forms reach back 128 fences, and the gap at P1 can reach
``BSW_AGE_LIMIT + 13`` fences (interface specification, Sequence-number
limit), so a fill whose FILL_SEQ is further behind the started count is
treated as covered (``fill_beyond``). It still
answers its waiters, which the MSHR does in any case, but it is not
installed, and the next miss to the page walks again. Such a fill is rare.
The walk engines restamp a walk at every finish until the MSHR takes its
result, so a fill falls this far behind only while its result waits in the
walk unit's output register, behind MSHR answers held by ``fill_ready``. The context
buckets of the rule 3 check are not used for fills, because they record
rs1=x0 fences only, and a fill must also be judged against every by-address
fence of its context. Buckets for by-address fences would cost as much again
for a fill that only loses its install.

MSHR
----

Each entry holds one miss. An entry that leads a walk is in HOLD until its
walk request is accepted and then in WALK. A miss to the same 4 KiB VPN with
the same V, stage modes and roots, ASID, VMID, ADUE and PBMTE bits and SPACE
joins the leader and waits in JOIN. The P2 compare runs against every leader
and against the miss allocated in the cycle before, and P3 takes the free
entry named by a one-hot pointer in flops. The L2 presents each lookup to the
MSHR in P1 (``mshr_look_valid`` and ``mshr_look_msg``), and the MSHR registers
it at its boundary (``look_valid_p2`` and ``look_msg_p2``), so the compare
starts from a flop in the slice and in a layout of the MSHR alone. The two
registers hold exactly what the L2 holds in P2, because the pipeline never
stalls, and the compare sees the entries of the P2 cycle. The miss in P3 is
written in every cycle into the entry that the free pointer names, whether or
not it is allocated, because the miss of a free entry is never read. This
keeps ``mshr_alloc_valid``, which the L2 decides late in P3, off the write
enables of the miss flops. A leader stays in WALK until the
MSHR takes its walk result, so a miss can join a walk whose result is
already presented and waits to be taken, until a fence of the walk's context
finishes (see `Fence sequencing`_). The joined miss is answered with
that result and its FILL_SEQ, which can then be older than the miss's own
number. The L1 checks such a fill against more fences, or drops it and sends
the miss again when it is more than 8 fences behind.

``bsw_mshr`` accepts one walk result at a time, only while the fill queue has
room, and answers its waiters one per cycle, freeing each entry. An
installable result goes to the L2 from the fill register in the next cycle
(see `Fills <l2-fills_>`_), so no path runs from ``walk_rsp_*`` to an output
through logic. The leader receives the result as it is. A joined miss is checked against its own access
with ``bsw_chk``. ``mshr_aged`` is a flop that is set in the cycle after the
result being answered or the answer register carries a number
``BSW_AGE_LIMIT`` or more fences behind ``sf_seq``.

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
a held index, with the entry's miss copied into a register when the request
is chosen (``issue_miss``), so ``walk_req_msg`` comes from flops. A held
entry's miss never changes, and the request is chosen again or dropped in
the first cycle in which its entry is out of HOLD, so the copy always equals
the entry. The grant is also held one-hot (``issue_onehot``), so
``walk_req_valid`` needs no decode of the index. ``walk_req_valid`` stays high until the request is accepted,
except that a request abandoned by a fence finish is withdrawn in the cycle
after the judgement. ``bsw_walk`` accepts no request in the judgement cycle
of a finish (see `Fence sequencing`_).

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
     - ``sf_finish_valid``: at *s* + 2, or when the probe is in P3
   * - *f* + 1
     - ``sf_seq`` (the finished count) holds the fence's seq and
       ``fence_ack`` pulses. ``bsw_walk`` and ``bsw_mshr`` judge walks and
       waiting entries from their registered copies of ``sf_finish_valid``
       and ``sf_msg``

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

The walk unit and the MSHR register ``sf_finish_valid`` and ``sf_msg`` at
their boundaries (``sf_finish_q`` and ``sf_msg_q`` in each), so that no
abandon compare starts at an input port, and judge the fence in cycle *f* + 1.
The judgement cycle is the first in which ``sf_seq`` holds the fence, so a
walk or an answer stamped with the new count has been judged against it. The
cycles below count from the judgement.

In the judgement cycle ``bsw_mshr`` abandons every HOLD entry, and every JOIN
entry of a HOLD leader, that an rs1=x0 fence covers by V, VMID and ASID. Each
is answered FILL_RETRY with the finished count as FILL_SEQ. A covered entry in
WALK is marked so that no later miss joins it, and its waiters are answered
with the result of the walk. That is a RETRY when the walk unit abandons the
walk at the same finish. When the result already waits in the walk unit's
output register, the fence does not judge it, and the waiters get the result
as loaded, stamped before the fence. The L2 does not install such an ENTRY
(rule 2), and the L1 drops it and sends the miss again (rule 1).

No fence judges a result that waits in the walk unit's output register, so
the MSHR also marks the entry that the shown result names when a fence of the
entry's V, VMID and ASID finishes, in any form and whatever its address. The
waiters already joined get the result as it is. A miss stamped with the fence
leads a new walk instead of getting the result's older FILL_SEQ, which its L1
would drop by rule 1 when it has applied the fence. Fences of other contexts
leave the result joinable.

The mark is set in the cycle after the judgement from ``shown_finish_q`` and
``shown_index_q``, which hold the judgement, the context compare and the
index of the shown result. Setting it from ``walk_rsp_msg`` in the judgement
cycle would load the index bits that select the miss of the fill register,
which was the MSHR's worst path before that register was added. A miss
stamped with the fence enters P1 in the judgement cycle at the earliest, because the L2 takes
it only once ``sf_seq`` holds the fence, so it reaches P3 two cycles later,
when the mark is in the entry state. P3 checks that the leader still walks,
so the late mark is in time. The fence address is not compared, because that
would need the VPN of the shown entry, selected by the same index bits. A
by-address fence of the same context to another page therefore marks the
entry as well, and a miss to the page that arrives while the result waits
walks a second time.

A miss that arrives after a covering rs1=x0 fence has started, counted from
its BSW_MISS_SEQ, is retried instead of walked (rule 3). The fences in the
filter history are compared in full. When more than 8 fences separate the miss
from the started count, the older ones are judged by their short forms (see
`Fills <l2-fills_>`_). The miss is retried if any rs1=x0 fence among them has
its V, for V=1 its VMID hash or all VMIDs, and no ASID filter or its ASID
hash. By-address forms never retry a lookup, neither from the history nor by
their short forms, and for a V=0 miss the VMID fields are ignored.

A miss more than 128 fences behind is older than the short forms, and the
context buckets judge it instead. A bucket holds the number of the last
rs1=x0 fence of one hashed context. Every live rs1=x0 fence writes its number
into one bucket of its V=0 or V=1 ASID hash, or into the bucket of every ASID
when it has no ASID filter (HFENCE.GVMA included). A V=1 fence also writes
the bucket of its VMID hash, or the bucket of every VMID. The miss is retried
when a bucket of its ASID hash or of every ASID, and for V=1 also a bucket of
its VMID hash or of every VMID, holds a number after its own. At V=1 the two
buckets can name different fences, so an HFENCE.VVMA of another VMID with the
miss's ASID hash, together with one of the miss's VMID hash and another ASID,
retries it. A bucket number is after the miss's when it leads it by less
than half the number range, which is exact while the miss stays within the
window that the aged hold keeps.

.. list-table:: Context buckets
   :header-rows: 1
   :widths: 30 25 45

   * - Buckets
     - Count
     - Written by a live rs1=x0 fence with
   * - V=0 ASID hash
     - 16
     - V=0 and an ASID filter of that hash
   * - V=0 every ASID
     - 1
     - V=0 and no ASID filter
   * - V=1 VMID hash
     - 16
     - V=1 and one VMID of that hash
   * - V=1 every VMID
     - 1
     - V=1 and ALL_VMID
   * - V=1 ASID hash
     - 16
     - V=1, no G-stage form and an ASID filter of that hash
   * - V=1 every ASID
     - 1
     - V=1 and no ASID filter, or a G-stage form

A bucket is only ever moved to a later number, so it never falls behind the
last fence written into it. A stale bucket can therefore add a retry but never
hide a covering fence. A bucket also counts laps of ``BSW_L2_FAR_LAP``
(4,194,304) numbers since its last write, in a 2-bit lap count, and a
fence whose number is a multiple of the lap is the tick of every bucket it
does not write. At a tick a bucket with three laps is moved forward to three
laps behind the tick. The high three bits of a bucket plus its lap count
always equal those of the started count, so a bucket is never four laps, half
the number range, behind it, and the modulo compare never wraps. A moved
bucket is 1.5 times ``BSW_AGE_LIMIT`` behind, which no miss reaches while the
aged hold stands, so the move retries nothing. In the narrow build of the age
tests half the number range is 128, so no miss is judged more than 128
behind and the buckets never decide.

P1 selects the four buckets of the lookup (its ASID hash, every ASID, its
VMID hash and every VMID) into flops, and P2 compares them with the miss's
number. A fence that starts in the P1 cycle is not in the selected values,
and it is among the last 8, which P2 compares in full. The buckets cost 1,377
flops per slice and the P2 copies 100.

A miss therefore waits in the park buffer, the network or its L1 for any
number of fences of other contexts without being retried, apart from the
hashed cases above. Its count cannot wrap, because the aged hold stops new
fences when it is ``BSW_AGE_LIMIT`` behind.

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
     - No overflow of the fence, response and park queues and of the intake
       buffer, no underflow of the park and intake buffers
   * - Intake
     - ``miss_ready`` is high exactly while the intake buffer holds fewer
       than two misses, and never in the first cycle after reset
       (``a_intake_ready``). Misses enter P0 in acceptance order, checked
       against the checker's own queue of accepted misses
       (``a_intake_order``), and at most two accepted misses wait for P0
       (``a_intake_depth``)
   * - Single match
     - The set-associative hit vector and the CAM hit vector of every
       lookup have at most one bit set
   * - Overlap at write
     - In the cycle after every bank write, the written way is valid and no
       other valid entry of the banks overlaps it (tags kept in a shadow of
       the RAM writes)
   * - Fill queue
     - No walk result is pushed into a full fill queue, and the head issues
       within ``BSW_L2_FILL_WAIT`` cycles
   * - Fill age in P1
     - A fill in P1 is at most ``BSW_AGE_LIMIT + 13`` fences behind the started count, the bound
       that Sequence-number limit in the interface specification derives
       (``a_fill_age_p1``, limit in ``FILL_BEHIND_LIMIT``)
   * - Fence coverage
     - In the ``fence_ack`` cycle no valid entry of either array is covered
       by the acknowledged fence (tags kept in a shadow of the RAM writes)
   * - Answers
     - Every accepted miss ID is answered exactly once, within the
       answer bound of the interface specification for the cluster size,
       with the walk time that the checker measures at the MSHR (see the
       test plan). The ages do not advance while a presented answer is not
       taken
   * - MSHR
     - No walk request is accepted in the judgement cycle of a finish,
       results name an entry with a walk, the free pointer names one free
       entry. The checker is bound to the MSHR's registered copies of
       ``sf_finish_valid`` and ``sf_msg``, so its finish is the judgement
   * - Fill register
     - Each installable walk result is shown to the L2 in exactly the cycle
       after its take, with the result and the leader's miss
       (``a_fill_register``), and a fill held by ``mshr_fill_ready`` low
       stays unchanged (``a_fill_stable``)
   * - Held result and fence
     - An entry whose shown result waited through the judgement of a fence
       of its context is out of WALK from the second cycle after it
       (``a_held_fenced_mark``), and no miss stamped with that fence or a
       later one joins it (``a_held_fenced_join``)

The L2 checker also covers a miss that goes straight to P1 from an empty
intake (``c_intake_bypass``), a full intake (``c_intake_full``), a NAPOT
install that takes the P0 slot while a new miss waits
(``c_napot_over_lookup``), a fill held back for a lookup by
``look_due`` (``c_look_due``) and a fill that reaches P1 more than 8 fences
behind the started count (``c_fill_past_history``).

For NAPOT installs the L2 checker rebuilds the entry of every bank write from
the written row. ``napot_meet`` is high in the cycle of a bank write whose
entry overlaps the last written entry of the other size, that is, a NAPOT
install and a 4 KiB fill of its range. ``napot_meet_gap`` then gives the
cycles from the install's P3 to the fill's, negative when the fill came
first. ``range_collisions`` counts the cycles after an install in which
a 4 KiB entry of its bank that does not overlap it went invalid with no fence
flash clear, that is, a range clear by a hash collision. The slice tests read
these signals. ``c_napot_after_fill`` covers a fill one cycle before the
install and ``c_napot_range_collision`` such a clear.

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
Placement and routing of the whole slice have not been run. The port budgets
are those of ``syn/constraint.sdc``, so a path that ends at an output has only
70 % of the period. The first column was measured on the RTL of commit
984833d, before the aged flags of the L2, MSHR and walk engines, the NAPOT
range clear (7 flops and one comparator per bank entry), ``look_due``, the
short forms of old fences (1,664 flops) with their two 128-entry compares in
P1 and P2, the wake count of the park buffer and the split of the walk engine
were added. The second column was measured on the RTL of commit cc29fc4,
which has all of these. Its register-to-register slack was not recorded.
Neither run has the walk unit's output register, the MSHR's held-result
mark, the boundary registers of the MSHR lookup and the slice fence events,
or the MSHR's fill register, and the slice has not been synthesized since
them.

.. list-table:: Slice timing after synthesis
   :header-rows: 1
   :widths: 36 32 32

   * - Figure
     - Commit 984833d
     - Commit cc29fc4
   * - Cells
     - 274,278
     - 333,644
   * - Worst setup slack, slow corner
     - +180 ps, 19 levels
     - +143.7 ps, 17 levels
   * - Worst path
     - Fence queue read pointer (``u_l2.u_fence``) to ``miss_ready``
     - The same
   * - Worst register-to-register setup slack
     - +393 ps, 23 levels
     - Not recorded
   * - Worst hold slack, fast corner
     - -49 ps, at the data inputs of the RAM macros
     - -48.9 ps, at the write data of a RAM macro

The worst path runs from the fence queue read pointer through the queue head,
the slot choice (fence probe, fill and parked miss) and ``new_ok``
to ``miss_ready``. On commit 984833d the register-to-register path starts at
the same pointer. The queue head is ``sf_msg`` while the fence unit is idle, so in that netlist
the path continued through the fence cover compare of a walk engine and
``mem_req_abandon`` into the AW and W registers of ``bsw_mem``. The walk unit
now judges a finish from a registered copy of ``sf_msg``, so that part of the
path ends at a flop in the walk unit.

The whole ``bsw_l2`` at ``L2_WAYS 2 L2_CAM 4`` (66,618 cells with its four
macros) was laid out to global route on the RTL of commit 88bfbbc. It misses
setup there by 58.1 ps at the slow corner, on the path from the input
``mshr_free_count`` through the park wake count and ``new_ok`` to
``miss_ready``, and missed by 101.0 ps after clock tree synthesis on the path
from the fill queue's read pointer to ``miss_ready``. The clock tree of this
unit reaches its flops about 470 ps after the clock edge, which the 30%
output budget does not allow for. Both paths now end at the intake's ready
flop (see `Intake`_), and the unit has not been laid out again since.

.. list-table:: Whole ``bsw_l2`` after synthesis, ``L2_WAYS 2 L2_CAM 4``, commit ff6569b
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells (``make sta``)
     - 69,922
   * - Worst setup slack, slow corner
     - +391.3 ps, 6 levels, ``fill_ready`` to ``mshr_rsp_ready``
   * - Worst register-to-register setup slack
     - +721.1 ps, 15 levels, ``mshr_look_msg`` register to ``p2_covered``
   * - Paths from an input to an output
     - ``fill_ready`` to ``mshr_rsp_ready`` (+391.3 ps), ``mshr_rsp_valid``
       to ``mshr_rsp_ready`` (+426.8 ps), ``mshr_alloc_ready`` to
       ``mshr_alloc_valid`` (+552.5 ps)
   * - Paths to ``miss_ready``
     - None from an input, and none from ``mshr_free_count`` to any output

These are post-synthesis figures with an ideal clock, from ``make synth
SYN_TOP=bsw_l2 SYN_PARAMS="L2_WAYS 2 L2_CAM 4"`` and ``make sta`` with the
same parameters.

The MSHR was first laid out alone on the RTL before the held-result mark.
Every net was routed without a DRC violation, and setup
missed by 55.0 ps at the slow corner on the path from ``mshr_look_msg``
through the page compare into ``p3_match`` (see the README). The flow reports
only the worst path, so the routed netlist of that run was timed again with
OpenSTA, with its extracted parasitics and propagated clocks at the slow
corner. It has 83 failing endpoints (-1,290.8 ps in all) in the groups
below. Each of them had more than +120 ps after synthesis, and the hold
buffers on the inputs and the buffer trees of the wide selects took the
rest.

.. list-table:: Failing endpoints of the MSHR layout and the RTL now
   :header-rows: 1
   :widths: 34 10 12 44

   * - Path
     - Endpoints
     - Worst (ps)
     - RTL now
   * - ``mshr_look_msg`` through the page compare to ``p3_match``
     - 7
     - -55.0
     - Starts at ``look_msg_p2`` (see `MSHR`_)
   * - ``walk_rsp_msg`` index through the miss select to
       ``mshr_fill_miss``
     - 40
     - -34.5
     - Ends at ``fill_miss_q`` (see `Fills <l2-fills_>`_)
   * - ``mshr_alloc_valid`` to the write enables of ``ent_miss``
     - 29
     - -20.0
     - Gone, the write is enabled by the free pointer alone
   * - ``sf_msg`` through the abandon compare to ``ent_state``
     - 3
     - -14.1
     - Starts at ``sf_msg_q`` (see `Fence sequencing`_)
   * - ``issue_index`` through the miss select to ``walk_req_msg``
     - 3
     - -36.4
     - Gone, ``walk_req_msg`` comes from ``issue_miss``
   * - ``mshr_alloc_valid`` to ``ent_state``
     - 1
     - -7.2
     - Unchanged. The input now drives far fewer flops

After synthesis of the RTL with the fill register, the miss select ends at
``fill_miss_q`` with +503.5 ps, and no path runs from ``walk_rsp_*`` to an
output (see "Timing at the unit boundaries" for the paths that remain).

The MSHR was laid out again on the RTL with these registers (commit 88bfbbc,
``make pnr SYN_TOP=bsw_mshr``). Every net was routed without a DRC violation,
and setup met with +31.2 ps at the slow corner and hold with +6.4 ps at the
fast corner, as ``make pnr-report`` printed.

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
that existed after every covering fence up to its FILL_SEQ, and checks that
each retry has a fence of the miss's context. A retried miss is sent again
once the L1 model has applied the fence named by FILL_SEQ, with the context
current then.

An answer's FILL_SEQ must not be older than the miss's own number, with one
exception. A miss that joined a walk whose result was shown to the MSHR and
not yet taken can carry that result's FILL_SEQ. The testbench accepts such an
answer only if a walk result of the same walk key was shown before it was
taken, taken after the miss was accepted, and carried exactly that FILL_SEQ.
It then judges the fill as the L1 does. When more than 8 fences lie between
the FILL_SEQ and the L1 model's count, or a fence among them covers the
fill's translation (a fault as a 512 GiB page), the fill is dropped and the
miss is sent again. Otherwise the answer must match a mapping that existed
after every covering fence up to the L1 model's count.

Run it with ``pytest dv/unit/slice/test_slice.py``. The simulation takes about
6 seconds and the Verilator build, compiled without C++ optimization, about a
minute. Every case uses its own
fixed seed, and every case passes.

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
   * - join waiting result
     - A miss that joins a walk whose result waits to be taken, held there
       by ``fill_ready`` low, after 1, 8 or 9 fences of another ASID, and
       after one such fence with a covering fence that follows the join. The
       join is read from the MSHR entry states and must occur. The joined
       answer must carry the leader's FILL_SEQ, and the L1 model must use it
       after 1 or 8 fences and drop it after 9 or after the covering fence.
       A fifth round joins a fault result after 3 fences. Every mapped page
       must then hit in the L2. The miss resent after the nine fences may
       walk a second time, because it can reach P1 before the old result is
       installed.
   * - no join after fence
     - A new leaf is stored and a fence finishes while the page's walk result
       waits to be taken: SFENCE.VMA by address with and without ASID,
       HFENCE.VVMA by address and HFENCE.GVMA by guest address. A miss to
       the page stamped with the fence must then take an MSHR entry as a
       leader (read from the entry states), walk the page again and get no
       answer stamped before its number. A by-address fence of another ASID
       must leave the join in place, and the joined answer must be used.
   * - row fills
     - Eight pages of one row refilled after each ASID fence
   * - row overlap race
     - Fills to one row in consecutive cycles, one replacing an overlapping way
   * - global overlap
     - Global fills over another ASID's entry in each array, and a 1 GiB
       global fill over two 2 MiB entries
   * - fill and fence race
     - A walk result and a covering fence swept over nine relative cycles
   * - fence in the fill register
     - A remapped page's old walk result held as shown, then its covering
       fence (by address, rs1=x0 and ASID) with the answers released 0 to
       11 cycles later. The fence must finish while the old result is in
       the MSHR's fill register at least once for each form, and the next
       miss to the page must get the new translation
   * - NAPOT scrub, NAPOT scrub race
     - NAPOT fills over fenced 4 KiB entries, and global 4 KiB fills of the
       range racing the NAPOT install
   * - NAPOT install bound
     - A NAPOT walk under a hit in every cycle; a miss to another page of the
       range 300 cycles after the answer must not walk
   * - fence inside 512 GiB
     - A by-address fence outside the first 1 GiB of a 512 GiB page swept
       over the page's walk end, fill and installed entry
   * - CAM superpages
     - Several 2 MiB entries, then a 1 GiB page over them
   * - CAM full overlap
     - A global fill over one entry of a full CAM replaces only that entry
   * - ASID reuse
     - New root under misses in flight; no walk may start from the freed root
   * - fence storm
     - Fences of every form at 30 % of cycles under traffic
   * - parked
     - Walks of 60 to 120 cycles with four MSHR entries
   * - park arrival order
     - Two misses parked on a full MSHR when one entry frees, with a new
       miss and the probe of a by-address fence of another ASID swept around
       that cycle. The walks must start in the order the slice accepted the
       three misses.
   * - reset mid-traffic
     - Reset under traffic and a miss in the first cycle after it

Each of these one-line faults, applied to a copy, fails at least one case:
flash clear removed, rule-2 check removed in P1 or in P2, row interlock
removed, RAM bubble removed, NAPOT eviction by a 4 KiB fill removed, CAM
overlap clear removed, probe clear removed, MSHR abandonment removed, rule 3
removed, ahead parking removed, coalescing key without the context, and hit
without the permission check. Waking the parked head on any free MSHR entry,
instead of by the free count, fails the park arrival order case. The NAPOT
range clear removed fails only the case with 4 KiB entries of the range in the
L2 below, through the overlap check, because the NAPOT cases above fence the
4 KiB entries away before the install. In ``test_slice_range.py`` it fails the
fill next to install and fill meets install cases through the overlap check,
and the hash collision case by its count of range clears. With the short-form
check reaching the last 8 fences as well, the case of an old result with a
hashed context fails on its round with the matching fences among the last 8.
The same case fails on its by-address rounds when the short-form fill check
counts only rs1=x0 forms, and on its V=0 round when it compares the VMID hash
of V=0 fills.
A fill register that takes the number of a fence finishing while it shows
its fill, without judging it, fails the fence in the fill register case on
the scoreboard, once for each fence form, with the checker
``a_fill_register`` taken out of the copy. A joined miss answered with a
FILL_SEQ one fence older than its walk result's fails the join waiting
result case on its first round. An L1 model
that uses every joined answer fails the same case on its round with nine
fences, by the case's own check of the verdict. Without that check it fails
on the round with the covering fence, where the scoreboard finds the old
translation used after the fence.

``dv/unit/slice/test_slice_napot.py`` runs the NAPOT install cases on the
same testbench, with three 4 KiB pages looked up in every cycle. Each NAPOT
walk is followed, 24 cycles after its answer, by misses to pages of its range
that must be answered from the L2 with the NAPOT translation.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - back to back
     - Four NAPOT walks ending in one cycle, one cycle apart and nine apart
   * - full queue
     - Twelve NAPOT walks as fast as four engines allow, among 4 KiB fills
       and by-address fence probes, so the fill queue fills up
   * - fence in the install
     - A by-address fence covering one range at eight points from its answer
       to past its install, with a second range behind it uncovered
   * - over 4 KiB entries
     - 4 KiB entries of the range, one global from another ASID, in the L2
       when the range is rewritten as NAPOT without a fence, with lookups of
       them through the install
   * - reset in the install
     - Reset at eight points from the answer on, then every page walks again
       and a new install of the range lands

``dv/unit/slice/test_slice_range.py`` holds the cases below, which run in
one simulation of about 6,400 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - fill next to install
     - A global 4 KiB fill of another ASID inside a NAPOT range, its walk
       ending from six cycles before to six cycles after the NAPOT walk's
       end, so the two reach P3 three to five cycles apart in either order,
       then lookups of the page from both contexts
   * - fill meets install
     - The ends of a 4 KiB walk inside a NAPOT range and of the NAPOT walk
       set to the cycle, from three cycles before to three after, with and
       without a blocker fill of the same 4 KiB row, for a global 4 KiB page
       of another ASID and a private one of the NAPOT's ASID. The distance
       of each meeting is read from ``napot_meet_gap``, the fill one cycle
       before the install must occur and no fill may reach P3 less than four
       cycles after it. The later of the two must then answer its own
       context from the L2 with its own translation.
   * - hash collision
     - A 4 KiB entry outside a NAPOT range whose range hash, computed in the
       test from the table above, equals the install's with a different
       tag, SPACE, mode or VMID, and one inside the range of an ASID with the
       same ASID hash. Each must hit before the install, must be counted
       once in ``range_collisions``, must walk after a remap without a fence
       and answer the new translation, and must then hit again. A neighbour
       with another range hash and the NAPOT range must keep hitting.
   * - old result installed
     - A NAPOT result held as shown while twelve fences of another ASID
       start, by keeping ``fill_ready`` low so that the MSHR cannot answer.
       Every page of the range must then hit.
   * - old result with a hashed context
     - As above, with four fences of an ASID (or VMID) with the result's
       ASID hash (or VMID hash) before eight of another ASID, after which the
       waiting miss gets the walk's translation and the next miss to the
       range must walk, and with the eight last fences of the matching hash,
       after which the range must hit. Three more rounds put one fence
       before eleven of another ASID: a by-address SFENCE.VMA of the range
       with the result's ASID, one outside the range with an ASID of the
       same hash, and a V=0 ASID fence of the same hash with another VMID
       hash. Each must drop the install.
