Design review
=============

The architecture was reviewed twice before its RTL was written, by reviewers
who had only the requirements and the plan. Each fault below was shown with a
concrete case and the design was changed as the table says. The first table
holds the first review and the second table the later review of the same plan.
The third table holds the review of the NAPOT install without scrubs, which
replaced the scrub sequence of the L2 and was reviewed from its
specification before its RTL was written. The fourth table holds the review
of the arrival-order parking of L2 misses and the short-form rule-3 check,
which was made from the interface and design documents after their RTL had
been written. The fifth table holds the output register of the walk unit,
which moved the cycle in which a fence meets a finished walk. The sixth table
holds the review of the boundary registers on the fence events of the walk
unit and on the MSHR lookup, made from the documents and the RTL after the
RTL had been written. The seventh table holds the review of the network's
fill buffer, made from the documents, the RTL and the contracts after the
RTL had been written. The eighth table holds the review of the 25-bit fence
numbers, the L2 intake buffer, the home slice carried from the L1 and the
recounted answer bound, made from the requirements and the documents only.
Faults that the Murphi models found in the fence protocol are listed with
their tests in the fence protocol document.

A test named "planned" has not landed yet. A named test that has landed is
given by file and test case. This table does not record whether a test
passes, because the known-issues list of the README does.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 9 27 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A guest maps a 2 MiB page over 4 KiB host pages, so the L1 and L2 hold
       several 4 KiB combined entries. A fence by the 2 MiB page's base
       address removes only the first, and another 4 KiB piece still hits
       after done. The G-stage leaf cache has the same gap inside a G-stage
       superpage.
     - critical
     - V=1 entries keep their VS-stage leaf size and the L1 matches a
       by-address fence under it. L2 entries carry a split flop, and a V=1
       by-address fence flash-clears the split entries of its VMID. The
       G-stage leaf cache keeps the G-stage leaf size.
     - ``dv/top/test_top_review.py`` SplitSuperpageFence and
       ``dv/unit/l1/test_l1.py`` split_entry_fence
   * - 2
     - The host write-protects a guest page in the G-stage. A guest store hits
       the combined entry, but the entry has no GPA for the guest-page fault.
       With ADUE off, a store to an entry with VS-stage D set and G-stage D
       clear was reported as a page fault.
     - high
     - Any G-stage check failure or needed D update on an L1 or L2 hit is a
       miss, and the walk reports the fault with its GPA. The L1 and L2 use
       one qualification function.
     - ``dv/top/test_top_review.py`` GStageWriteProtect
   * - 3
     - A fill wins P0 one cycle before a by-address fence's probe. The probe
       reads the set before the fill's write and finds nothing, the fill is
       installed, and the stale entry hits after done. L1 fills and walk-cache
       inserts have the same window.
     - critical
     - Every target keeps a started count and installs a result only if no
       covering fence has started there since its data was read.
     - ``dv/unit/slice/test_slice.py`` test_fill_fence_race, and
       ``make model`` (both models)
   * - 4
     - Two fills to one L2 row enter P0 on consecutive cycles. The second
       reads the row before the first writes it and writes back its old copy,
       which restores an entry that a fence had cleared while the first fill
       set that way's valid flop.
     - critical
     - P0 issues no fill or probe to a row that an earlier fill in P1 to P3
       will write.
     - ``dv/unit/slice/test_slice.py`` test_row_fills_after_fence, and
       ``make model`` (slice pipeline model)
   * - 5
     - Two waiters of one L1 are answered on consecutive cycles and the second
       fill takes a second entry for the same page. A 1 GiB fill over two
       2 MiB entries removes only one of them. Two entries then match one
       lookup and give a wrong PA.
     - high
     - A fill compares every entry under the larger page size, removes every
       overlapping entry of its context and also checks the fill of the cycle
       before. Only one CAM fill is in the L2 pipeline at a time.
     - ``dv/unit/l1/test_l1.py`` overlapping_and_global_fills,
       ``dv/unit/slice/test_slice.py`` test_row_overlap_race and
       test_cam_superpages, and the no-duplicate checker in every top-level
       test
   * - 6
     - The kernel reuses ASID 9 with a new root and fences. A walk killed by
       the fence restarts from the old root after that page has become data,
       and its AtomicCompare writes into another process's data.
     - critical
     - A covered walk is abandoned and makes no further memory access. Its
       waiters are retried and the L1 resends them with its current context.
       A miss that reaches a slice after a covering rs1 = x0 fence started
       there is retried, not walked.
     - ``dv/top/test_top_fences.py`` AsidReuseInFlight
   * - 7
     - A hypervisor fences guest pages by GPA every 250 cycles. If every such
       fence abandons every walk of the VM, a nested walk of over 300 cycles
       never finishes. The orphaned reads also outgrow the eight-entry
       tracker.
     - high
     - A by-address fence covers only a walk that has used, or is reading, a
       leaf that contains the address. A tracker entry is freed only when its
       response returns, and a read waits for a free entry.
     - ``dv/top/test_top_review.py`` GvmaStream, and ``make model``
       (message model tracker and attempt bound)
   * - 8
     - A guest loops on ASID-selective fences. With 64-cycle sweeps, lookups
       stalled, queued fences missed the 96 and 128 cycle targets, and L1s
       ahead of the slices dropped every fill in flight.
     - high
     - There are no sweeps. Valid, V, G, split and hash flops clear the L2 in
       a probe and one cycle. An L1 drops a fill only if a fence between the
       two counts covers it, judged from a history of eight filters, or if
       more than eight fences lie between them.
     - ``dv/unit/slice/test_slice.py`` test_fence_storm, and the fence
       latency targets in ``dv/top/test_top_targets.py``
   * - 9
     - An L1 has four misses out and a fifth in stage 2. Fills need the
       compare port and stage 2, so no slot ever frees and the L1 deadlocks.
     - critical
     - A miss without a slot moves to the replay register and request ready
       drops. Fills and fences take the compare port ahead of it, and stage 2
       ANDs the match vector with the valid flops.
     - ``dv/unit/l1/test_l1.py`` four_slots_busy
   * - 10
     - The MSHR match and allocate over a 209-bit key in P3 takes about 18
       logic levels, and the L1 compare from the request port including the
       context about 12 before the port's input delay.
     - high
     - The MSHR compare moves to P2 with a one-hot free pointer and a bypass
       of the last allocation. Each L1 entry's context match is kept in
       flops, and the L1 takes no request in the cycle after a context write.
     - ``make synth`` at 600 MHz
   * - 11
     - Each NAPOT fill's 16 scrub reads take lookup slots, so a slice loses
       over half its lookups on NAPOT-mapped traffic.
     - medium
     - Scrubs use idle P0 slots only, and the NAPOT install waits for its
       scrub under the install rule.
     - ``dv/unit/slice/test_slice.py`` test_napot_scrub and
       test_napot_scrub_race, and ``dv/top/test_top_perf.py``
       NapotLookupRate, which measures lookups per cycle on NAPOT-mapped
       traffic. The scrubs were later replaced by the range clear (third
       table).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 9 27 24

   * - #
     - Failing case
     - Severity
     - Fix or status
     - Test or run
   * - 1
     - Two harts of one guest both use ASID 0 for different processes. The
       L2 and walk caches are shared by the cluster, so hart 1 hits the entry
       that hart 0's walk made and reaches hart 0's page.
     - critical
     - Fixed in the design. Every miss carries its hart's SPACE value, and L2
       entries, MSHR coalescing and walk-cache entries match only the same
       SPACE. Harts share entries only when software gives them equal SPACE
       values. Fences ignore SPACE.
     - ``dv/top/test_top_review.py`` SameAsidPrivateSpaces
   * - 2
     - A walk has issued its leaf read and memory has returned the old PTE
       value when a by-address fence for that page is accepted. The walk has
       not yet used the leaf, so the fence does not cover it. The old PTE is
       answered after done, and a later miss can join the walk and install
       it.
     - critical
     - Fixed in the design. A by-address fence also covers a walk with a PTE
       read outstanding or done at a level whose page size contains the
       address (64 KiB at the last level).
     - ``dv/top/test_top_review.py`` FenceDuringLeafRead,
       ``dv/top/test_top_fences.py`` FenceSweepAcrossWalk, and ``make model``
       (message model)
   * - 3
     - A walk starts from a cached VS-stage pointer to a guest table. The
       hypervisor remaps that table page and fences it with HFENCE.GVMA. The
       walk never used the G-stage leaf of the remapped page, so it is
       restamped and answers from the old table after done.
     - critical
     - Fixed in the design. A by-address HFENCE.GVMA covers every V=1 walk
       of its VMID that started from a VS walk-cache entry.
     - ``dv/top/test_top_review.py`` NestedCachedPointerGvma
   * - 4
     - Hart 0 issues SFENCE.VMA x0, x0 every 100 cycles without broadcast.
       Every slice still abandons the walks of that VMID, and hart 1's Sv48
       miss, which needs at least 240 cycles of dependent reads, is never
       answered.
     - high
     - Fixed in the design. An L1 raises starve while a slot has been retried
       BSW_RETRY_LIMIT times, and bsw_shoot then holds fence_ready low on
       every hart. Fences already accepted still complete.
     - ``dv/top/test_top_review.py`` FenceStormStarvation,
       ``dv/unit/l1/test_l1.py`` starvation_guard, and ``make model``
       (message model attempt bound)
   * - 5
     - A walk has issued an AtomicCompare to set D in a guest table page. The
       hypervisor write-protects the page for migration and fences it. The
       slice acknowledges before the AtomicCompare lands, the hypervisor
       copies the PTE with D clear, and the late AtomicCompare then sets D in
       the page being migrated.
     - high
     - Fixed in the design. ``bsw_shoot`` holds every slice's AtomicCompares
       from a fence's acceptance to its done, accepts a fence only when no
       AtomicCompare is outstanding in any slice, and gives waiting
       AtomicCompares a turn before it accepts the next fence. A hart that
       presents a fence when a turn ends is owed its acceptance before the
       next turn.
     - ``dv/top/test_top_ad.py`` GvmaProtectsTableInFlight and
       FenceStormWithUpdates, with the memory model checking that no
       AtomicCompare lands after the done of a fence that covers it, and
       the ``bsw_shoot_sva`` check ``a_ac_accept`` that no AtomicCompare is
       outstanding when a fence is accepted
   * - 6
     - A VA maps to page a under ASID 1 without G and to page b under ASID 2
       with G. The L1 holds the ASID 1 entry when the global entry is filled,
       and the fill removes only overlapping entries of its own ASID. Back
       under ASID 1 both entries match, and an AND-OR select returns a mix of
       the two page numbers.
     - critical
     - Fixed in the design. The overlap check of every L1 and L2 fill ignores
       the ASID when either the existing or the new entry is global.
     - ``dv/top/test_top_review.py`` GlobalOverNonGlobal and
       GlobalAcrossVmids, ``dv/unit/l1/test_l1.py``
       overlapping_and_global_fills, ``dv/unit/slice/test_slice.py``
       test_global_overlap

NAPOT install review
--------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 9 27 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A NAPOT walk of ASID 1 ends, and while its result waits for the MSHR
       more than 8 fences of ASID 2 start in the slice. In P1 the gap from
       FILL_SEQ exceeds the 8-entry filter history, so the install is
       dropped although no fence covers it, and a later miss to the range
       reads the page table, which the install bound did not allow.
     - high
     - The slice keeps a short form of the last 128 fences (V, ASID filter,
       all VMIDs, 4-bit ASID and VMID hashes, no address), and a fill more
       than 8 fences behind is dropped only if one of the fences since its
       stamp and older than the last 8 may cover its context by these
       fields. The interface lists that case as an exception.
     - ``dv/unit/slice/test_slice_range.py`` test_old_result_installed,
       where a NAPOT result waits behind twelve fences of another ASID (it
       fails on the 8-entry check alone), and
       test_old_result_hashed_context, where fences of the same ASID or VMID
       hash drop the result when they are older than the last 8 and not when
       they are among them
   * - 2
     - Two harts with different SPACE values, or one process in Sv39 and one
       in Sv48, use ASID 1. A NAPOT install of one clears the other's 4 KiB
       entry of the same range, which does not overlap it, and the interface
       gave no reason for the page-table read that follows.
     - medium
     - The range hash folds the tag with SPACE, the mode tag and, for V=1,
       the VMID, so only a 6-bit collision clears such an entry. The
       interface states which translations a NAPOT install can remove and
       that a model must accept the walks and miss counts that follow.
     - ``dv/unit/slice/test_slice_napot.py`` test_napot_over_l2_4k (a
       global entry of another ASID in the range) with ``a_sa_overlap``, and
       ``dv/unit/slice/test_slice_range.py`` test_range_hash_collision, where
       entries whose range hash collides in tag, SPACE, mode or VMID are
       cleared, walked again and refilled (``c_napot_range_collision``)
   * - 3
     - The install bound was stated from the slice's answer and for a miss
       that reaches the slice, and excepted results marked not cacheable.
       None of these is visible at a port.
     - medium
     - The interface states the rule at the ports, from the ``trsp``
       transfer of the walked request, for a request accepted at any L1
       port 24 cycles later, with the exceptions by fence acceptance in
       place of the not-cacheable mark.
     - ``dv/unit/slice/test_slice_napot.py`` (every case probes the range
       24 cycles after the answer) and ``dv/top/test_top_perf.py``
       NapotLookupRate
   * - 4
     - The slice testbench section still described the scrubs and their
       mutant, counted 19 cases against 17 rows, and no case or mutant aimed
       at the range clear. The bound case probed 300 cycles after the answer.
     - medium
     - The section describes the range clear and lists the NAPOT cases.
       Removing the range clear fails the case with 4 KiB entries of the
       range in the L2.
     - ``dv/unit/slice/test_slice_napot.py``, whose probes come at the
       stated 24 cycles, and ``dv/unit/slice/test_slice_range.py``
       test_range_fill_next_to_install, where a global 4 KiB fill of the
       range and the install reach P3 three to five cycles apart in either
       order, and test_range_fill_meets_install, where the fill reaches P3
       one cycle before the install (``c_napot_after_fill``) and, behind
       the install, four cycles after it at the earliest
   * - 5
     - A flash clear of a fence and an install write fall on one way in the
       same cycle, and the documents did not say which wins. If the clear
       won, an uncovered install would be lost.
     - medium
     - The write wins, as the RTL already did, because its rule-2 check has
       seen every fence started before it. The design document states it
       and the checker asserts that a written way is valid in the next cycle.
     - ``a_write_wins`` in ``bsw_l2_sva``, in every slice and top-level test
   * - 6
     - The documents did not say whether the rule-2 check compares full
       ASIDs and VMIDs or their hashes, under which size a by-address fence
       judges a NAPOT result, or what FILL_SEQ a walk result carries.
     - low
     - Stated in the design document. The check compares full values, a
       NAPOT result is judged at 64 KiB, and FILL_SEQ is the last fence
       finished before the MSHR saw the result.
     - ``dv/unit/slice/test_slice.py`` test_fill_fence_race and
       ``dv/unit/slice/test_slice_napot.py`` test_napot_fence_mid_scrub
   * - 7
     - A NAPOT entry whose row and tag bits equal a 4 KiB probe's sits in
       the row that the 4 KiB probe reads. The documents did not say that it
       is never compared as a 4 KiB entry.
     - low
     - Stated in the design document. Each probed row is compared only with
       entries of its own size.
     - ``a_sa_single`` on every lookup of every slice and top-level test
   * - 8
     - The bubble falls two cycles after a fill, so a steady stream runs
       fill, fill, bubble, bubble, lookup, not fill, bubble, fill, bubble,
       lookup. The interface hid that a bank fill costs two cycles, that an
       interlocked fill costs none and whether CAM fills leave a bubble.
     - low
     - Both documents give the schedule as built. A CAM fill leaves no
       bubble.
     - ``c_look_due`` in ``bsw_l2_sva``, hit by
       ``dv/unit/slice/test_slice_napot.py``
   * - 9
     - The interface said RAM contents are never read before an entry is
       written, but every fill and lookup reads its row before that.
     - low
     - The interface says that unwritten data is read but never used,
       because the valid flops gate it.
     - ``dv/unit/slice/test_slice.py`` test_reset_mid_traffic

Park order and short-form review
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 9 27 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A walk result waits to be taken while a fence of another ASID with the
       same hash finishes. A request R of the walk's page is accepted after
       that done and joins the walk, which is still in WALK. The install is
       then dropped by the short form of that fence, which is not among the
       8 fences accepted after R, so a later request walks although the
       interface promised to keep the translation.
     - medium
     - The interface counts the fences of that exception from the end of
       the walk when R joined a walk that had already ended. The design
       document states that a leader can be joined until its result is taken
       and that the joiner's answer then carries the older FILL_SEQ.
     - ``dv/unit/slice/test_slice.py`` test_join_waiting_result. Its
       scoreboard accepts an answer stamped older than its miss only if a
       walk result of the same key carried that stamp and was taken after
       the miss was accepted
   * - 2
     - The interface said a walk result enters the fill queue with the
       finished count and is at most 16 fences behind at P1, while its stamp
       is fixed when the MSHR is first shown it and it can wait there for
       any number of fences, as with ``fill_ready`` held low.
     - medium
     - The interface derives the real bound: at most 70 behind when the MSHR
       takes it, one more fence started then and six in the 18 cycles to P1,
       so at most 77, below 128. No checker asserted 16.
     - ``u_age_engine_sva`` asserts less than 96 at the walk engine in every
       top-level test, and ``a_fill_age_p1`` in ``bsw_l2_sva`` asserts at
       most 77 at P1 in every slice and top-level test
   * - 3
     - Two parked misses wake on one free MSHR entry, and a new miss reaches
       P3 between them. The second finds no entry and parks behind the new
       miss, so a newer miss takes an entry first and the ``Ttry`` premise
       of arrival order fails.
     - medium
     - The parked head wakes only while ``mshr_free_count``, a flop in the
       MSHR, exceeds the parked misses in P1 to P3, so each woken miss has
       its own entry. A head parked ahead of its slice still wakes on its
       fence alone and takes its place when looked up again.
     - ``dv/unit/slice/test_slice.py`` test_park_arrival_order, which sweeps
       the new miss and a probe around the first free entry and fails with
       the earlier wake rule, and ``a_free_count`` in ``bsw_mshr_sva``
   * - 4
     - The text did not say which short forms drop a fill. Had one
       comparator of rs1=x0 forms been shared with rule 3, an older
       by-address SFENCE.VMA of the fill's page and ASID would not drop it,
       and the stale entry would hit after done.
     - high
     - The RTL already counted every live form for fills and only rs1=x0
       forms for rule 3. The design document states both, and that a
       by-address form covers every page of its context in short form.
     - ``dv/unit/slice/test_slice_range.py`` test_old_result_hashed_context,
       with a by-address fence of the range and one outside it with the
       ASID hash, both older than the last 8
   * - 5
     - The design text judged fills and lookups by V, VMID and ASID, so a
       V=0 miss or fill might be compared with the VMID of a V=0 fence,
       and a V=0 ASID fence issued under another VMID would not cover it.
     - high
     - The RTL already ignored the VMID fields for V=0 in the full and the
       short-form compares. Both documents now say so.
     - ``dv/unit/slice/test_slice_range.py`` test_old_result_hashed_context,
       with a V=0 fence of the ASID hash and another VMID hash, for fills.
       ``AsidReuseOtherVmid`` in ``dv/top/test_top_fences.py`` checks
       lookups end to end, but the L1 and ``bsw_shoot`` send VMID 0 in every
       V=0 miss and fence, so it also passes with a slice that compares the
       VMID for V=0. ``dv/unit/slice/test_slice.py`` test_v0_other_vmid
       sends V=0 misses and fences with differing nonzero VMID fields and
       checks lookups, every V=0 fence form, and rule 3 in full and by
       short forms
   * - 6
     - The room rule did not say whether the parked head needs room in the
       park buffer. Read that way, a full park buffer could never issue its
       head and the slice would hang.
     - high
     - The RTL already exempted the head. The design document gives the room
       rule of each source and the resulting limit of 4 on occupancy plus
       lookups in P1 to P3.
     - ``dv/unit/slice/test_slice.py`` test_parked_full_mshr with the park
       overflow and underflow checks of ``bsw_l2_sva``
   * - 7
     - The text said that a new miss that needs a walk parks behind parked
       misses. A miss that would join a walk might bypass them and take the
       entry that woke the parked head.
     - low
     - The RTL decides at P3 without knowing about joins, so joiners park
       too. The design document says so.
     - No dedicated case
   * - 8
     - A head parked ahead of its slice makes every later miss that goes to
       the MSHR park, and once the park buffer is full ``miss_ready`` drops
       and L2 hits wait for up to four fences. The 64 cycles of ``Ttry``
       are not broken down, so it cannot be checked that this wait fits.
       The text also said that such a miss leaves the MSHR.
     - low
     - The design document states the stall and corrects the wording. The
       interface breaks the cycles outside walks down. The stall fits in 64
       alone, but with the walk unit's output register the parts add up to
       125 at full size, so ``Ttry`` now counts 128, and the checkers use
       that figure.
     - The miss tracer's breakdown of the slowest answers of
       ``dv/top/test_top_hyper.py`` (``BSW_MISS_TRACE``)
   * - 9
     - The ``ceil((M - 1) / E)`` premise of ``Ttry`` rests on arrival order
       at the slice, but the network's arbitration of misses held while
       ``miss_ready`` is low and the round-robin over HOLD entries are not
       argued. No full-size break was shown.
     - low
     - The interface bounds the walks ahead by the slice's capacity and
       defines ``Ttry`` by that figure, 16 walk times at full size and 15 on
       the reduced build, and the checkers compute it from ``NUM_L1``,
       ``NUM_WALK`` and ``MSHR_ENTRIES``.
     - None
   * - 10
     - The two 128-entry short-form compares, in P1 and P2, have not been
       synthesized, and the slice's last figures had +180 ps of slack.
     - low
     - The slice was synthesized again with both compares and the park
       wake count. The Timing section of the design document gives the
       figures.
     - ``make synth SYN_TOP=bsw_slice`` and ``make sta SYN_TOP=bsw_slice``
       on the RTL of commit cc29fc4: +143.7 ps in 17 levels on the path from
       the fence queue's read pointer to ``miss_ready``

Walk output register
--------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 9 27 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The walk unit failed setup after global route on the path from
       ``sf_msg`` through an engine's fence cover compare, the RETRY and
       ``SEQ`` selection and the result arbiter to ``walk_rsp_msg``. With a
       register on the result, a fence that finishes in the cycle in which
       the MSHR first sees a result no longer abandons or restamps it, as
       the engine used to.
     - high
     - The result leaves ``bsw_walk`` from an output register. An engine
       judges its walk up to and including the load cycle, and a loaded
       result keeps its stamp, so rules 1 and 2 judge it against later
       fences. The register reports an aged stamp, and the interface counts
       it among the places that report. The finish judgement compares a
       copy of ``sf_msg`` from the cycle before, so no fence compare feeds
       an output.
     - ``a_rsp_hold``, ``a_rsp_load_stamp``, ``a_rsp_load_retry``,
       ``a_rsp_aged`` and ``u_age_output_sva`` in every slice and top-level
       test. Slice pipeline model with the output register (P6 in the
       fence protocol document). ``dv/top/test_top_walk_result.py`` finishes
       a covering fence in the cycle before a result is loaded, while it is
       held and in the cycle it is taken
   * - 2
     - Harts 1 and 2 share SPACE and satp, and hart 0 has BCAST_EN 0. The
       result of a walk for page P waits in the output register while the
       MSHR cannot take it, and hart 0 stores a new leaf for P and finishes
       SFENCE.VMA P, x0. The MSHR marked walks only for rs1=x0 forms, so a
       miss from hart 2 stamped with the fence joins the waiting result.
       The L2 drops the fill by rule 2, and a third hart's miss 24 cycles
       later walks again, where Throughput and latency promises no
       page-table read. If hart 0's own miss joins, its L1 drops the answer
       and resends it, a retry that Answer bound does not allow.
     - medium
     - The MSHR marks the entry of the shown result one cycle after it
       judges the finish of any fence form of its context, so no miss
       stamped with the fence joins it and such a miss leads its own walk.
       The interface states when a miss stops joining.
     - ``a_held_fenced_mark`` and ``a_held_fenced_join``.
       ``dv/unit/slice/test_slice.py`` test_no_join_after_fence
   * - 3
     - An rs1 = x0 fence finishes while the result of a covered walk waits in
       the output register. The L2 document said that the waiters of the
       WALK entry get the walk's RETRY, but they get the ENTRY as loaded,
       stamped before the fence.
     - low
     - The L2 document gives both outcomes. The L2 does not install the held
       ENTRY (rule 2) and the L1 drops it (rule 1).
     - Message model with the held result (M9 in the fence protocol
       document). ``c_rsp_held_finish`` in ``bsw_walk_sva``, hit by
       ``dv/top/test_top_walk_result.py``
   * - 4
     - The walk document said that a walk is always in the MSHR or in an
       engine when a fence is judged, so none is missed. A result in the
       output register is in neither and no fence judges it.
     - low
     - The text names the register as a third place whose result keeps its
       stamp and is judged by rules 2 and 1 at the L2 and the L1.
     - Slice pipeline model (P6) and message model with the held result
   * - 5
     - The cluster document gave ``walk_aged`` as the flag of every busy
       engine. It covers the output register, and only the register can
       age, because the engines are restamped at every finish.
     - low
     - The cluster document is corrected.
     - ``a_rsp_aged`` and ``u_age_output_sva`` in every slice and top-level
       test
   * - 6
     - The walk document said that ``sf_msg`` reaches the output register
       only through flops. The ``SEQ`` field of a result loaded in a finish
       cycle takes the live ``sf_msg`` number into ``rsp_msg_q``.
     - low
     - None in the RTL. The path has no compare and ends at a flop, and
       every input-to-flop path of ``bsw_walk`` had +511 ps or more after
       synthesis. The walk document stated the path until the fence
       boundary registers (last table) removed it. A judged walk now takes
       its ``SEQ`` from ``sf_msg_q``.
     - ``a_rsp_load_stamp``. The layout of ``bsw_walk`` with the register
       finished and missed setup by 6.8 ps, on the start compare into
       ``eng_taint`` rather than on this path
   * - 7
     - The L2 document said that a taken walk result waits at most 17 cycles
       to P1. Its own derivation and the interface give 18.
     - low
     - Corrected to 18. The 77-fence bound in P1 already counted 18.
     - ``a_fill_age_p1`` in ``bsw_l2_sva``
   * - 8
     - The message model judged a result waiting in the output register at
       every finish, like a walk in an engine. A miss stamped at or after a
       covering fence therefore never got that fence's data in the model,
       while the RTL gives a miss that joins the held result its older stamp
       and relies on L1 rule 1.
     - medium
     - The model holds the result in a state of its own that no finish
       judges or restamps. Without the MSHR's mark it finds M9. With the
       mark, set at the finish of any fence of the result's context, it
       passes.
     - ``make model`` (message model with the held result and the mark,
       7,242,938 states)
   * - 9
     - The breakdown of the answer bound counted the path without waiting
       as 15 cycles, without the output register's cycle on every walk
       result.
     - low
     - The path counts 16, and the total outside walks is 125 at full size
       and 89 on the reduced build, within the 128 of ``Ttry``.
     - The answer-bound checkers of every slice and top-level test

Fence boundary registers
------------------------

The walk unit and the MSHR register ``sf_start_valid``, ``sf_finish_valid``
and ``sf_msg`` and judge each fence event one cycle later, and the MSHR
registers the P1 lookup for its P2 compare. In the table, *s* is the cycle of
``sf_start_valid`` and *f* the cycle of ``sf_finish_valid``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 9 27 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A fence starts in cycle 1 after reset and finishes in cycle 3. A
       walk with both stages Bare, dispatched in cycle 2, goes straight to
       its result and is loaded into the output register in cycle 3. It is
       shown in cycle 4 with ``SEQ`` 0 while ``sf_seq`` is 1, as the walk
       document now specifies for any load in the cycle of
       ``sf_finish_valid``. The walk fence proof still
       asserts the count of the cycle after the load (``p_load_stamp``),
       and its lemma requires a covered walk to be RETRY as soon as the
       fence is no longer busy, although the engine abandons it in *f* + 1.
       Task ``slice_fence walk`` fails by induction on that lemma, and the
       same task run bounded from reset fails ``p_load_stamp`` in cycle 4.
       The test plan lists the task as proved.
     - medium
     - None in the RTL, because the design does what the walk document
       says. The checker must move both properties to the judgement cycle
       (the count of the load cycle, and a covered walk that is RETRY from
       *f* + 2) and take over the global case of row 2. The test plan row
       and results follow once the task passes.
     - ``formal/slice_fence.sby`` task ``walk``, and a copy of it run as
       bounded model check to depth 12
   * - 2
     - A walk checks a leaf with G set in cycle *s* of SFENCE.VMA x0, ASID
       and is loaded in *s* + 1. The start judgement sees the G bit and
       leaves the walk out, so its result has no ``NOCACHE`` and it can
       still install global walk-cache entries. A walk-cache hit with G set
       in *s* does the same. Judged in *s*, the walk used to be tainted.
       The walk document named only a pointer, a smaller leaf and a missed
       lookup as ways to leave a start's coverage.
     - low
     - None in the RTL. A fence with an ASID does not cover global
       translations (interface specification, Forms and coverage), and
       the L2's rule-2 check exempts global fills the same way. The walk
       document names the G bit. The walk fence proof needs the global
       exception on its ``NOCACHE`` lemma, ``p_marked_nocache`` and
       ``p_marked_install``, as it already has on the stamp.
     - Counterexample of ``slice_fence walk`` on a copy of the checker with
       the row 1 changes
   * - 3
     - The change as a whole, with these cases worked cycle by cycle. A
       covering start in the cycle a walk is dispatched, checks a pointer,
       reads its leaf, or is loaded, and in the cycle before a load. An
       install requested from *s* - 3 to *s* is dropped in ``bsw_walk`` or
       ``bsw_pwc``, and one from *s* + 1 by the combined taint. A covering
       finish in the cycle a walk is dispatched (judged in its engine, DOOM
       in the MSHR), loaded (shown unjudged and marked in *f* + 2, before a
       miss stamped with the fence reaches P3 in *f* + 3), loaded in
       *f* + 1 (RETRY or restamp in the message), taken by the MSHR (the
       take wins over DOOM), and on a walk already abandoned. An MSHR
       allocation whose P2 compare falls in *f* + 1 on a leader that is
       abandoned, and one allocated in *f* + 1, which rule 3 retries in P2.
       A request withdrawn after its entry is abandoned, the copy of its
       miss, and the miss flops written through the free pointer. A start
       in *f* + 1 behind a finish, and a reset in the cycle after a fence
       event. No case uses a stale translation or leaves a request
       unanswered.
     - none
     - No change.
     - ``dv/unit/slice/test_slice.py``, ``dv/top/test_top_taint.py`` and
       ``dv/top/test_top_walk_result.py``. ``make model`` (message model
       7,242,938 states, slice pipeline model 664,300 states). Tasks
       ``seq``, ``pwc``, ``l2``, ``l2fence`` and ``mshr`` of
       ``slice_fence``, ``slice``, ``walk`` and ``mshr`` of
       ``slice_once``, and ``ci`` of ``top``

Network fill buffer
-------------------

Every fill enters a two-entry buffer of its slice, and only the buffer heads
reach the L1 round robins, so that ``sl_fill_valid`` and ``sl_fill_msg``
reach flops only. A fill takes one more cycle, the network bound for a fill
is ``2 * NUM_SLICES`` cycles, and the change raised the attempt constant of
the answer bound to 133. In the table, *h* is the cycle in which a slice
hands a fill over and *N* is ``NUM_SLICES``. The proofs named below were not run in this review.

.. list-table::
   :header-rows: 1
   :widths: 4 36 9 27 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Two slices. In *h* - 1 slice 0 hands over fill A for L1 1, and in
       *h* fill B for L1 0, which no other slice addresses. In *h* the head
       A loses L1 1 to slice 1 and wins in *h* + 1, B is head in *h* + 2
       and reaches L1 0 in *h* + 3. The interface specification said that a
       fill is presented two cycles after the handover whenever no other
       slice sends a fill to its L1, so a model written from it would flag
       this design.
     - low
     - Fixed in the interface specification (Answer bound) and the design
       document (Miss and fill network). The two-cycle case now requires an
       empty buffer, or a head that leaves in *h*, and no other head for the
       L1 in *h* + 1. The bound of ``2 * N`` cycles was right. The
       Sequence-number limit now says that a fill in the network waits for
       other fills, not only for those of other slices.
     - Worked by hand. ``formal/net.sby`` task ``bound`` covers the bound
       only
   * - 2
     - One fill in the buffer, a push and no pop in *h*. ``fill_ready`` is
       high in *h* and low in *h* + 1, because the buffer is then full. The
       design document said that the ready is high while the buffer will
       have room in the next cycle, which is false in *h*.
     - low
     - Fixed in the design document. The ready is high exactly while an
       entry is free, as ``a_fill_ready_room`` checks.
     - ``a_fill_ready_room`` of ``bsw_net_sva``
   * - 3
     - At two slices a fill waits in the buffer for at most three cycles,
       not more than the four that the interface allows a place that does
       not report. The design document gave ``2 * N - 1`` cycles as always
       more than four.
     - low
     - Fixed in the design document, which now gives seven cycles at four
       slices. The buffer reports at every size, which is harmless.
     - None needed
   * - 4
     - The idle path of an L1 miss that hits in the L2 is now 2 + 1 + 4 +
       2 + 3 = 12 cycles by the path of the answer bound (L1 to miss,
       network, L2 hit, answer to L1 fill, fill to ``trsp_valid``). That is
       the whole 12-cycle target, and the measured figure in the README
       (11 cycles) predates the fill buffer.
     - medium
     - Closed by measurement. ``make test`` measures 12 cycles in every
       sample, which meets the 12-cycle target with no cycle to spare, and
       the README gives that figure.
     - ``dv/top/test_top_targets.py`` HitLatencies in ``make test``
   * - 5
     - The attempt constant 133 equals the table total at full size. With
       128 over a total of 124 there were four cycles of margin, which the
       known issue on the L1's fill-to-response bound uses for the fills of
       lower-numbered slots (*c*, counted as 0 in the table). That margin
       is now gone.
     - low
     - Fixed. The constant was raised to 136 for three fills of *c*, and
       row 6 then raised it to 386. That is the table total of 380, the
       largest at any size up to the full configuration, and 6 cycles for
       *c*, as the interface specification (Answer bound) derives it.
       ``bsw_bound.vh``, the formal top environment and
       ``dv/top/test_top_age.py`` hold 386, and ``bsw_formal_twin_top.sv``
       takes it from ``bsw_bound.vh``.
     - None
   * - 6
     - Outside the change. The answer row counts the other waiters of the
       walk as leaving the MSHR one per cycle. Each of them is a fill
       through the same response output register and the same fill buffer
       head, and ``bsw_l2_rsp`` alternates MSHR and pipeline answers, so
       with collisions at the L1s each handover can take *N* cycles. Up to
       Q - 1 waiters and as many pipeline answers can then be ahead, which
       is more than ``Q - 1 + 8 * N``.
     - medium
     - Fixed in the interface specification (Answer bound). The row now
       counts every answer that can pass the head of the fill buffer ahead
       of the request's own, ``(4 * Q + 9) * N`` cycles, and the attempt
       constant of the checkers is 386, which also counts six fills of the
       L1's lower-numbered slots (*c*).
     - Worked by hand from the RTL of ``bsw_mshr``, ``bsw_l2_rsp``,
       ``bsw_net`` and ``bsw_l1_slots``. ``l1 answer`` proves the bound on
       *c*. ``CollidingAnswers`` in ``dv/top/test_top_answer.py``
       makes fills of four slices collide at the L1s and measures 44
       cycles against the 307 that the row allows after the walk (test
       plan, Answers that collide at the L1s)
   * - 7
     - Slice contract, full size, where ``FILL_TRAIL`` is now 87 and
       ``FENCE_LEAD_LIMIT`` 116. An open miss is at most 71 fences behind
       the last broadcast. An MSHR answer, which can carry the older number
       of a walk result, waits only in the MSHR's answer register and the
       response output register, both reporting places, so it is at most 70
       behind at the slice port. A pipeline answer carries the finished
       count of its P2 cycle and waits behind the queue head for at most
       the handovers of the entries ahead of it. The tightened limits are
       therefore met at every legal slice count (79 and 108 at eight
       slices).
     - none
     - No change. The fill buffer reports, so a fill 64 or more behind when
       it enters raises the hold and meets at most four more fences (*h* to
       *h* + 3) before its L1. ``FILL_TRAIL`` could be 95 - min(2 * N, 4)
       rather than 95 - 2 * N, which would keep 91 at full size. The slice
       side of ``p_fill_count`` stays unproved.
     - ``dv/unit/slice/test_slice.py`` at ``NUM_SLICES`` 1, which checks
       ``p_fill_count`` with the new limits
   * - 8
     - ``sl_fill_valid`` reaches the enable of ``fill_ready``'s flop
       through one gate that also takes the pop from the L1 round robins,
       and the enables of the valid bits through an OR with the pop. Hold
       buffers placed at those flops rather than on the input net would
       delay the pop path, as they did the old fill path.
     - low
     - Open. The RTL meets its rule (the input reaches only load enables
       and the data of the message flops). Whether the hold repair keeps to
       the input net is known only from the next layout of ``bsw_net``.
     - ``make pnr`` of ``bsw_net``, not run
   * - 9
     - The change as a whole, with these cases worked cycle by cycle.
       Reset and the first cycle after it (ready low, buffer empty, both
       pointers at entry 0). A push into an empty buffer, a push and a pop
       on one entry, a push and a pop at each pointer wrap, a pop from a
       full buffer and the push in the next cycle, a full buffer whose head
       loses. Order per slice, no entry written while full, none read while
       empty. A head losing once to each other slice and no more, and a
       fill behind it reaching its L1 in *h* + 2 * N at the latest. The age
       compare of each entry against ``fence_next_seq - 1``: a fill 1 to
       127 fences ahead is never flagged, one 64 to 127 behind is, and the
       flag takes the same flop as the miss flags. The slice contract
       limits, the answer table sums (17, 47 and 23, 133 and 93) and the
       formal harness lemmas at two slices. No case loses, duplicates or
       reorders a fill.
     - none
     - No change.
     - ``make lint``. Tasks ``once``, ``aged``, ``exact`` and ``bound`` of
       ``formal/net.sby`` passed in ``make formal`` after the review
   * - 10
     - The test plan's section on the network unit testbench still gives the
       model of the fill skid register (``FILL_MIN_DELAY`` 1, a fill wait of
       ``NUM_SLICES`` cycles, readies low only after a lost handover) and
       says that both sizes pass. The model in ``dv/unit/net`` is the same,
       so ``dv/unit/net/test_net.py`` is expected to fail on this RTL. The
       README's measured figures for ``bsw_net`` (synthesis, boundary paths
       and layout) and the figure of ``dv/top/test_top_age.py`` (23,372
       cycles, now 23,382) also predate the change.
     - low
     - Fixed. The network testbench's model now holds the fill buffer
       (``FILL_MIN_DELAY`` 2, a wait of ``2 * NUM_SLICES``, the new ready
       rule), and ``dv/unit/net/test_net.py`` passes at both sizes.
       ``dv/top/test_top_age.py`` computes its figure from the attempt
       constant, now 386 (rows 5 and 6), and the README no longer gives it.
       The synthesis and boundary figures of ``bsw_net`` follow its next
       runs.
     - ``dv/unit/net/test_net.py``, 15 cases at each size
   * - 11
     - No simulation holds an aged fill in a fill buffer. The three cases of
       ``dv/top/test_top_age.py`` age misses in an L1, in the network's
       skid registers and in a slice buffer, so the new flag path is
       covered only by the ``aged`` and ``exact`` tasks of
       ``formal/net.sby`` and by ``a_twin_net_aged``.
     - low
     - Fixed. ``test_aged_fill_buffer`` in ``dv/unit/net/test_net.py`` holds
       fills 63 and 64 fences behind, across 64 while fences run, and four
       ahead of the last broadcast behind collisions at one L1, and checks
       ``miss_aged`` against the model.
     - ``dv/unit/net/test_net.py``

Fence numbers, intake buffer and carried home slice
---------------------------------------------------

The cases below were worked by hand from the interface specification, the
design documents and the test plan, before and after the merge of the context
buckets. No RTL or test source was read and nothing was run.

.. list-table::
   :header-rows: 1
   :widths: 4 36 9 27 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Full configuration, Lr 60 to 120. All 16 MSHR entries of slice 0
       lead Sv48 over Sv48x4 walks, each well over 1,000 cycles. Miss M of
       port 3 (ASID 5, home slice 0, number *n*) finds no free entry in P3
       and parks. Hart 7 issues local SFENCE.VMA by address with ASID 9
       back to back, and slice 0 starts more than 128 of them within about
       600 cycles. When the first walk ends, M wakes and is looked up again
       with a gap of more than 128. With the record of 128 short forms it
       was answered FILL_RETRY whatever the fences were, the resend parked
       again at the tail, and a fourth such retry closed the starvation
       guard on every hart. The L2 design said at the same time that a
       parked miss waits for any number of fences of other contexts without
       being retried.
     - medium
     - Fixed by the context buckets (L2 design, Fence sequencing), which
       judge every lookup more than 128 fences behind. By-address fences
       write no bucket, so M now walks. A V=1 miss can still be retried by
       two fences that together match its hashes, as the README lists.
     - none read. The test plan (Old parked misses) describes
       ``test_old_parked_miss`` for this case, and its source was not read
       in this review
   * - 2
     - The narrow build cannot reach the slice's drop of a walk result
       beyond its record of 128 fences, because every compared gap there is
       at most ``BSW_AGE_FILL`` (77). At the product width no test holds a
       walk result across 128 fences, although at one fence in three cycles
       that takes only about 400 cycles of a slice unit test. The test plan
       still said that no test makes a miss wait that long either.
     - low
     - No change to the design. A product-width slice case that holds a
       walk result in the walk unit's output register across 129 fences
       would cover the drop. The test plan (Stamp age checks) now states
       what is and is not exercised.
     - ``test_old_walk_result`` in ``dv/unit/slice/test_slice.py`` holds
       the result across 120, 128, 129 and 160 fences of other contexts.
       It passed at seed 41, with the result installed after 120 and 128
       and not after 129 and 160
   * - 3
     - Plain errors in the documents. The aged flags of the MSHR and of the
       walk unit and the README feature list gave 64 fences, the narrow
       limit, instead of ``BSW_AGE_LIMIT``. The README still gave the
       answer part of the attempt bound as unrecounted after the bound had
       been recounted with the constant 386.
     - low
     - Fixed in the L2 and walk design documents, the test plan and the
       README.
     - None needed
   * - 4
     - The changes as a whole, with these cases worked. A resend under a
       new context keeps the VA and so the carried home slice, since the
       fold reads only VA bits 49 to 21, and a resend that the new context
       makes Bare answers itself in the L1. A fence that starts or finishes
       while a miss waits in the intake buffer meets it at P1 as it would
       meet a later miss, and a miss ahead of the slice parks until
       ``sf_seq`` reaches it. An intake full behind a full park buffer
       while fills wait for P0 drains, because probes and fills come first
       in P0 and a head parked ahead of its slice wakes once the at most
       four broadcast fences finish. The idle L1-miss L2-hit path is 2 + 1
       + 4 + 2 + 3 = 12 cycles with the intake bypass. The Sequence-number
       limit figures (8,388,614, 8,388,615, 8,388,621, 12,582,912 and
       25,165,824 cycles) and the answer bound of 11,538,148 cycles (Twalk
       8,770, Ttry 140,706, ``N`` 41) recompute as given, and so do the
       table totals 380 and 154, the constant 386 and the factor 16 of
       ``Twalk`` at both sizes.
     - none
     - No change.
     - Worked by hand
