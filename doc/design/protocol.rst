Fence protocol
==============

A fence must remove every translation it covers from all sixteen L1s, four
L2 slices, their walk caches and their walk engines, while misses, walks and
fills keep running. Every target therefore counts the fences it has applied
and stamps every result with a count, so that a result read before a fence
can be recognised wherever it arrives. The protocol was model-checked in
Murphi before ``bsw_shoot`` was written, and the rules below are the ones the
models check.

Counts and stamps
-----------------

``bsw_shoot`` gives every accepted fence the next sequence number and
broadcasts it to every L1 and slice. Each target applies fences one at a time
in sequence order and keeps two counts.

.. list-table:: Fence counts
   :header-rows: 1
   :widths: 18 41 41

   * - Target
     - Started (applied) count
     - Finished count
   * - L1
     - Advances in the compare cycle that invalidates the fence's entries.
       Rule 1, rule 2 and the stamp of every miss use this count.
     - Advances when rule 4 allows the acknowledgment.
   * - Slice
     - Advances in the cycle ``sf_start_valid`` is asserted, before the
       flash clear or probe. Rule 2 and rule 3 use this count.
     - Advances in the cycle after ``sf_finish_valid``, when the probe or
       flash clear has taken effect. The walk engines and the MSHR judge the
       fence in that cycle, from their registered copies of the fence
       events. The slice acknowledges with it.

A miss carries its L1's applied count (``BSW_MISS_SEQ``). A result carries in
``BSW_FILL_SEQ`` the finished count at which its data is known to be current.
An L2 hit takes the finished count of its P1 cycle. A walk takes the finished
count when it is dispatched, and at every finish of a fence that does not
cover it the walk is restamped with that fence's number, until its result is
loaded into the walk unit's output register. Counts are compared
modulo 2\ :sup:`25` over half the range, and a target keeps the filters of its
last eight fences to decide whether a fence between two counts covers a
result. A slice also keeps a short form of the last 128 fences, without
addresses and with hashed ASID and VMID, for results older than eight fences,
and treats a result or miss older than 128 fences as covered.

Rules
-----

The four rules of the design are applied as follows. You can take each as the
condition that a checker asserts.

1. An L1 drops a fill and resends its miss if a fence that covers the fill has
   been applied at the L1 after the fill's stamp, or if the gap exceeds the
   filter history. The comparison uses the applied count, so a fence that has
   invalidated the L1 but not yet been acknowledged also drops the fill.
2. A result is installed in an L1, L2 or walk cache only if no covering fence
   has started at that target since its stamp, and none has started at its
   L1 since the request was accepted. The L2 checks this in P1 against the
   started count, and adds a covering fence that starts in the fill's P1 or
   P2 cycle. A walk
   that a covering fence finds with its leaf read issued is marked NOCACHE
   from the edge after that fence's start.
3. A slice answers RETRY to a miss when a covering rs1 = x0 fence has started
   there since the miss's stamp. Fences older than the last eight are judged
   by their short forms, which may cover more than the fence does.
4. An L1 acknowledges a fence only after every response computed before the
   fence's compare cycle has been taken by the core.

A by-address fence covers a walk whose leaf read was issued, outstanding or
returned, when the fence started at the slice. A walk whose read issues later
reads a PTE at least as new as the fence, because the core makes its stores
visible before it presents a fence. An rs1 = x0 fence covers every walk of its
context. The slice judges its walks and waiting MSHR entries in the cycle
after ``sf_finish_valid``, in which its finished count takes the fence's
number. A covered one is abandoned, its outstanding read is
orphaned, and each waiter receives RETRY. The others are restamped. A walk
result in the output register is neither, and rules 1 and 2 judge it by its
stamp. The same holds for the copy that the MSHR keeps in its fill register
in the cycle after it takes the result, and for the fill queue behind it. A
fence that finishes while the copy waits there is judged only by rule 2 in
P1, and the waiters get the held stamp. After a fence of its context has finished, in any form, the MSHR lets
no further miss join that result, so a miss stamped with the fence leads a
walk of its own (L2 TLB, MSHR and slice fence sequencing, section Fence
sequencing). A slice may instead treat as covered every walk with a read
outstanding or done at the finish, which abandons more walks and is equally
safe, provided NOCACHE is still marked at the start. A variant of the message
model with that judgement passed (5,476,654 states) before the output
register was added to it.

Retries and misses ahead of a slice
-----------------------------------

A RETRY carries in ``BSW_FILL_SEQ`` the number of the fence that caused it
(the slice's started count for rule 3, the finishing fence for an abandoned
walk). The L1 holds the resend until its own applied count has reached that
number, then resends with its current context and applied count. A slice
takes a miss into P0 only when its finished count has reached the miss's
stamp. Such a miss waits with the parked requests, which never block fences
or fills. With both rules each fence causes at most one retry of a request, so
a request is retried at most ``BSW_RETRY_LIMIT`` times plus the number of
fences accepted and not done when the starvation guard closed.

Slice pipeline rules
--------------------

The L2 pipeline reads the row RAM in P1, compares tags against the valid flops
in P2 and writes the whole row in P3. The following stalls and priorities are
needed, and the pipeline model fails without each of them.

.. list-table:: Slice pipeline rules
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Failure without it
   * - P0 issues no fill or probe while a fill to the same row is in P1 to P3
     - A second fill writes back a row copy read before the first fill's
       write, with a stale way behind a valid flop that the first fill set.
   * - P0 issues nothing that reads the RAM while a fill is in P2
     - The single-port RAM gets a P1 read and a P3 write in one cycle.
   * - A fence that starts in a fill's P2 cycle counts for its rule 2, so a
       fill that commits in the cycle of that fence's flash clear is not
       installed. Letting the flash clear win over a same-cycle commit works
       as well. The CAM fill follows the same rule.
     - The P1 check misses the fence, its flash lands in the fill's P3 cycle,
       the commit wins, and the stale entry stays.
   * - A fence starting in a fill's P1 cycle counts for that fill's rule 2
     - The fill passes the check, the flash passes before its commit, and the
       stale entry is installed after the flash.
   * - A lookup samples the finished count no later than P1
     - A hit read before a fence's finish carries the new count and passes
       rule 1 at the L1.

NOCACHE is redundant at the L2 once the P1 check compares the stamp with the
started count, because a walk's stamp is never newer than a fence that found
its read outstanding. It is kept because the walk caches rely on it.

.. _protocol-stamp-age:

Stamp age
---------

Counts are compared modulo 2\ :sup:`25` over half the range, so a stamp
must never be 2\ :sup:`24` or more fences away from the count it meets. Two kinds of holder
keep stamps fresh by design. A walk engine is restamped at every fence
finish that does not abandon it, and an MSHR RETRY takes the finished count
when it is sent. Every other holder that can wait on traffic (L1 slots until
the answer, replay entries, miss register and fill buffers, the network, the
L2 intake and park buffers, the L2 response queue, the MSHR's result and answer register,
and a walk result shown to the MSHR) marks an entry aged at
``BSW_AGE_LIMIT`` (2\ :sup:`23`) fences behind its unit's count, and ``bsw_shoot`` broadcasts and accepts no fence while any
entry is aged. The limits, the worst case and the hold are specified in the
interface document (Sequence-number limit).

Nothing an aged entry waits for is a new fence. A parked miss ahead of its
slice and a RETRY held in an L1 wait for fences already broadcast, which
still complete. A miss waits for slots, MSHR entries and walks, and walks
get their A/D turns while fences are held. A fill buffer waits for its L1's
fence queue, which drains because no new fence arrives.

Message model
-------------

``model/bsw_fence_messages.m`` contains the messages between two L1s, the
network and two slices. Each step of a unit is atomic, and any interleaving of
steps is allowed.

.. list-table:: Contents of the message model
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Modelled as
   * - Software
     - One PTE with a version number, one store, two fences per run (by
       address, rs1 = x0, or no-op), at most two fences in flight
   * - L1 (2)
     - One entry, one request slot, the response register, applied and
       acknowledged counts, the filter history, rules 1, 2 and 4, the retry
       wait and the attempt counter of the starvation guard
   * - Network
     - One message in flight per slot, delivered in any order
   * - Home slice
     - One L2 entry, one MSHR entry with coalescing, one walk engine whose
       leaf read issues (memory samples the PTE then) and returns in separate
       steps, the walk unit's output register and the MSHR's mark on its
       result, one tracker entry for an orphaned read, start, probe and
       finish of each fence, rule 2 at the L2, rule 3, abandon and restamp
   * - Second slice
     - Counts and acknowledges fences only
   * - bsw_shoot
     - Sequence numbers, done when every target has acknowledged, the
       starvation guard holding back new fences

A finished walk is judged at every finish until it is loaded into the output
register, which can happen at any step (``WALK_HELD``). A held result is
never judged or restamped. The MSHR takes it in one step and answers every
waiter with the held stamp, so the L1 judges the fill by rule 1.

Misses join a held result until a fence of its context finishes at the slice.
The finish of a by-address or rs1 = x0 fence marks the result. The finish of
a no-op fence, which does not cover the page, is taken in two ways: as a
fence of another context, which leaves the result joinable, and as a
by-address fence of the same context to another page, which marks it. The
RTL sets the mark one cycle after the MSHR judges the finish, before a miss
stamped with the fence can reach P3. The model has no cycles, so the finish
and the mark are one step. A miss that was taken before the mark keeps its place among the
waiters.

A miss that would join a marked result instead stays in the network until
the MSHR has taken the result, and is then taken as a new miss. An L2 hit or
a rule-3 RETRY is answered at once as before. In the RTL such a miss leads a
walk of its own, which can run beside the held result. The model has one walk
engine, so it runs that walk after the held result has gone, with a stamp
and a PTE sample at least as new.

The model checks four properties. The PTE version of every response the core
takes is at least the version current at the acceptance of the last covering
fence whose done came before it. A fill that arrives for a slot that is not
waiting, or a second miss from one slot, is an error. A request is retried at
most ``RETRY_LIMIT + FENCES_IN_FLIGHT`` times. From every state, a state with
no fence in flight and every slot idle is reachable, so nothing deadlocks.

What it leaves out: a second walk running beside a held result (see above),
the cycle between a finish and the MSHR's mark, an L2 install after the MSHR
takes a walk result (the model installs when the leaf read returns, unless
NOCACHE is marked), multi-level walks and the walk caches, G-stage and nested
translation, ASIDs, VMIDs, SPACE and contexts (so the old-root hazard of
ASID reuse and rule 3's context check are only exercised as counts), page
sizes and the scope of non-broadcast fences (an L1 outside a fence's scope
treats it as a no-op fence, which the model contains), several slots per L1,
A/D updates, and more than two fences or one store per run. Counts and
stamps are unbounded in the model. In the RTL they are 25 bits wide, and no
stamp is compared after it has wrapped, because every place where a stamp can
wait reports it to the aged hold of ``bsw_shoot`` once it is
``BSW_AGE_LIMIT`` fences old,
and no further fence is broadcast until it has left (see `Stamp age <protocol-stamp-age_>`_).

Slice pipeline model
--------------------

``model/bsw_slice_pipeline.m`` advances the slice one clock cycle per rule,
with the environment's inputs (fence arrival and kind, PTE store, new lookup,
competing fill, memory progress) as rule parameters.

.. list-table:: Contents of the slice pipeline model
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Modelled as
   * - L2
     - One row of two ways in a single-port RAM, valid flops, page P under
       test and page Q for competing fills
   * - Pipeline
     - P0 arbitration (probe, fills, new lookups), RAM read in P1, compare,
       victim and probe mask in P2, row write, response or MSHR allocation
       in P3, the row interlock and the RAM bubble
   * - Fence sequencer
     - Start, flash clear one cycle later, probe through P0 to P3, finish,
       finished count one cycle after the finish, as ``bsw_l2_fence`` has it
   * - Walk
     - One walk engine, marked NOCACHE in the cycle after a start (a result
       loaded in that cycle included) and judged in the cycle after a finish
       (abandon or restamp), as the walk unit's boundary registers have it,
       with dispatch held in that judgement cycle, and the walk unit's output
       register, loaded in any cycle and held for any number of cycles
       without a judgement until its fill issues. This register also stands
       for the MSHR's fill register and the L2 fill queue, which neither
       judge nor restamp a fill
   * - Software
     - One store and two fences (by address with a probe, or rs1 = x0 with a
       flash clear)

The model checks that every response carries data at least as new as every
fence up to its stamp, that every valid L2 entry of page P is at least as new
as every finished fence, that the RAM is never read and written in one cycle,
and that every fence finishes and every walk result is delivered from any
state.

What it leaves out: the CAM, NAPOT installs and their range clear, the second
bank, more than one MSHR entry and walk, parked requests, rule 3 (lookups
arrive with the current count), the response queue and its backpressure, and
the L1. The
L1 has no separate pipeline model, because it applies a fence and a fill each
in one compare cycle and its second stage ANDs the match vector with the valid
flops, so the message model covers its state.

Counterexamples and tests
-------------------------

Each counterexample below was found by the models, either on the design as it
stood or with one of the decisions above removed. Each becomes a test.

.. list-table:: Counterexamples
   :header-rows: 1
   :widths: 6 44 22 28

   * - #
     - Case
     - Decision
     - Test
   * - M1
     - A fill older than a fence that the L1 has applied but not acknowledged
       is answered, rule 4 does not hold the acknowledgment, and the core
       takes the old translation after done.
     - Rule 1 uses the applied count
     - ``dv/top/test_top_protocol.py`` FillOlderThanAppliedFence
   * - M2
     - An L1 that stamps misses with its acknowledged count has every fill
       dropped while a fence waits for rule 4, and resends without bound.
     - Misses carry the applied count
     - ``dv/top/test_top_protocol.py`` FillOlderThanAppliedFence
   * - M3
     - A rule-3 RETRY is resent at once while the L1 lags the slice, and the
       slice retries it again without bound.
     - RETRY carries the fence number and the L1 waits for it
     - ``dv/unit/l1/test_l1.py`` retry_waits_for_fence and
       ``dv/top/test_top_protocol.py`` RetryWaitsForAppliedFence
   * - M4
     - A miss stamped ahead of its slice hits an L2 entry older than a fence
       the L1 has applied, is dropped by rule 1 and resent, repeatedly.
     - A slice takes a miss only when its finished count has reached the
       stamp
     - ``dv/unit/slice/test_slice.py`` test_miss_ahead and
       ``dv/top/test_top_protocol.py`` MissAheadOfSlice
   * - M5
     - A by-address fence does not cover a walk whose leaf read is in flight,
       and the old PTE is answered after done.
     - A read issued before the start is covered
     - ``dv/top/test_top_review.py`` FenceDuringLeafRead
   * - M6
     - A walk covered by an rs1 = x0 fence returns its data after the probe
       and installs it in the L2. Another L1 then hits it after done.
     - NOCACHE is marked at the fence's start
     - ``dv/top/test_top_protocol.py`` WalkReturnsAfterProbe
   * - M7
     - An L1 acknowledges a fence while a response computed before it is
       still presented, and the core takes it after done.
     - Rule 4
     - ``dv/top/test_top_protocol.py`` FenceWaitsForPresentedResponse
   * - M8
     - A store lands while an earlier fence is in flight. A check against the
       version at that fence's done rejects a correct response.
     - The scoreboard uses the version at acceptance
     - ``dv/model/test_model.py``
       test_acceptance_store_during_fence_is_not_covered
   * - P1
     - A fill commits in the cycle of a flash clear whose fence started
       while the fill was in P2, wins, and leaves the old entry valid. Found
       on the L2 as first written.
     - A fence starting in P2 counts for the fill
     - ``dv/unit/slice/test_slice_pipeline.py``
       test_flash_against_fill_commit
   * - P2
     - Two fills to one row one cycle apart restore a cleared way.
     - Row interlock
     - ``dv/unit/slice/test_slice.py`` test_row_fills_after_fence
   * - P3
     - A lookup's P1 read meets a fill's P3 write on the single-port RAM.
     - RAM bubble while a fill is in P2
     - ``dv/unit/slice/test_slice_pipeline.py``
       test_lookup_bubble_after_fill
   * - P4
     - A fence starting in a fill's P1 cycle is missed by its rule-2 check.
     - Start in P1 counts for the fill
     - ``dv/unit/slice/test_slice_pipeline.py``
       test_fence_start_in_fill_p1
   * - P5
     - A lookup stamped after its read carries a count newer than its data.
     - Stamp in P1
     - ``dv/unit/slice/test_slice_pipeline.py``
       test_lookup_stamp_at_p1
   * - P6
     - A walk result waiting in the walk unit's output register is restamped
       at a finish without being judged. Its fill of data older than that
       fence then passes rule 2 and is installed.
     - A result in the output register keeps its stamp
     - ``dv/top/test_top_walk_result.py`` FenceFinishBeforeResultLoad,
       FenceFinishOnHeldResult and FenceFinishInResultTake, which judge a
       covering finish in the load cycle (the cycle before the result is
       shown), while the result waits and in the cycle it is taken
   * - M9
     - A miss stamped at or after a by-address fence joins a walk result
       stamped before it that waits in the output register. The L1 drops the
       fill by rule 1 and sends the miss again, a second retry for one fence.
       In the trace the first retry is an L2 hit on the entry that the
       model installs when the leaf read returns. In the RTL a rule-3 RETRY
       for the same fence can take its place. With two fences the request is
       retried four times, past ``RETRY_LIMIT + FENCES_IN_FLIGHT``. Found
       with the output register added to the model.
     - The MSHR marks a held result when a fence of its context finishes,
       so no later miss joins it
     - ``dv/unit/slice/test_slice.py`` test_no_join_after_fence

Running the models
------------------

``make model`` generates the C verifiers into ``build/model/``, compiles them
with ``cc -O2 -mcx16`` and runs each with two threads and a limit of 300 s.
It fails on any error, time-out or missing summary and prints the state count
of each model. It is not part of CI.

The figures below were measured in one run of ``make model`` with its two
threads on a shared eight-core machine with a load average of about 9, with
the output register in both models, the MSHR's mark in the message model and
the judgement one cycle after each fence event in the pipeline model. Both
models passed. Before that judgement the pipeline model had 571,452 states
and 6,957,248 rules fired, in 84 s on one thread at a load average of about
5. About two thirds of a passing run goes to the liveness proof, which
follows the search. The message model takes most of its time limit, so a
more heavily loaded machine can push it past the limit, as a run at a load
average of about 11 did. A copy of the message model in which by-address
finishes do not mark the held result was run once by hand on one thread at a
load average of about 5. It finds M9 again after 8,356,370 states and
121 s.

.. list-table:: Model results
   :header-rows: 1
   :widths: 30 20 20 30

   * - Model
     - States
     - Rules fired
     - Run time
   * - Message model
     - 7,242,938
     - 36,208,716
     - 220 s, no error
   * - Slice pipeline model
     - 664,300
     - 8,000,032
     - 73 s, no error

Before the mark was added, two variants of the message model with the output
register were run once by hand on one thread, outside ``make model``. Both
found no error. With room for the extra retries of M9, the first finds no
other error. The second keeps a miss stamped after a held result from joining
it.

.. list-table:: Message model variants with the output register
   :header-rows: 1
   :widths: 40 20 20 20

   * - Variant
     - States
     - Rules fired
     - Run time
   * - Attempt bound raised to ``RETRY_LIMIT + 2 * FENCES_IN_FLIGHT``
     - 10,689,495
     - 52,887,129
     - 352 s
   * - A miss stamped after a held result waits until the MSHR takes it
     - 7,080,287
     - 35,300,197
     - 246 s

Two larger configurations were run once by hand, outside ``make model``,
because they exceed its time limit. Both found no error. Both runs predate
the output register of the walk unit.

.. list-table:: Larger runs
   :header-rows: 1
   :widths: 40 20 20 20

   * - Configuration
     - States
     - Rules fired
     - Run time
   * - Message model with three fences and a history of two, without the
       liveness proof
     - 65,280,251
     - 334,356,246
     - 648 s
   * - Slice pipeline model with three fences
     - 1,331,496
     - 18,717,696
     - 238 s
