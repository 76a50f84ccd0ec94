Cluster units
=============

The cluster level of Bandsaw-TLB connects the sixteen L1s to the four slices
and spreads fences over all of them. ``bsw_top`` holds only instances and
wires. ``bsw_net`` carries misses from the L1s to their home slices and fills
back. ``bsw_shoot`` puts the fences of every hart in one order, broadcasts
them and collects the acknowledgments. ``bsw_regs`` is the APB4 register
block. ``bsw_slice`` wires one slice's L2, MSHR, walk engines, walk cache and
memory port together. The port-level behaviour is specified in the interface
document. This document describes how these units are built.

Top level
---------

``bsw_top`` takes the size parameters below and builds every other size from
them. ``NUM_L1`` is ``2 * NUM_HARTS``. L1 ``2h`` is the ITLB of hart *h* and
L1 ``2h + 1`` its DTLB. The L1 index is also the number that the network uses
in the miss ID, so you can find the L1 of any miss or fill from the upper four
bits of its ID.

.. list-table:: Parameters of bsw_top
   :header-rows: 1
   :widths: 22 12 12 54

   * - Parameter
     - Full
     - Formal
     - Meaning
   * - ``NUM_HARTS``
     - 8
     - 1
     - Harts, each with an ITLB and a DTLB
   * - ``NUM_SLICES``
     - 4
     - 2
     - L2 slices, a power of two
   * - ``NUM_WALK``
     - 4
     - 1
     - Walk engines per slice
   * - ``ITLB_ENTRIES``, ``DTLB_ENTRIES``
     - 32, 48
     - 4, 4
     - L1 entries
   * - ``L2_ROWS``, ``L2_WAYS``
     - 64, 8
     - 16, 2
     - Rows per bank and ways of the set-associative L2
   * - ``L2_CAM``
     - 64
     - 2
     - Entries of the superpage array
   * - ``MSHR_ENTRIES``
     - 16
     - 2
     - Miss registers per slice
   * - ``PWC_ENTRIES``
     - 32
     - 2
     - Entries of each of the three walk caches

.. list-table:: Instances of bsw_top
   :header-rows: 1
   :widths: 22 16 62

   * - Instance
     - Count
     - Connections
   * - ``g_l1[i].u_l1`` (``bsw_l1``)
     - ``NUM_L1``
     - Translation port *i*, the context port and SPACE field of hart
       ``i / 2``, miss and fill channel *i* of the network, the fence
       broadcast, its own acknowledgment, starve flag and aged flag
   * - ``u_net`` (``bsw_net``)
     - 1
     - Every miss and fill channel, the next sequence number and the aged
       flag
   * - ``g_slice[s].u_slice`` (``bsw_slice``)
     - ``NUM_SLICES``
     - Slice channel *s* of the network, AXI manager *s*, PMA/PMP port *s*,
       the fence broadcast, its acknowledgment, ``ac_hold``, its own
       ``ac_issued``, ``ac_waiting`` and aged flag, and event counts
   * - ``u_shoot`` (``bsw_shoot``)
     - 1
     - Every fence port, the broadcast enables, every acknowledgment,
       starve flag and aged flag, the latency reports and the A/D hold
   * - ``u_regs`` (``bsw_regs``)
     - 1
     - The APB4 port, the broadcast enables and SPACE fields, the event
       counts and latency reports

Both L1s of a hart receive every context write in the same cycle. The ITLB's
``ctx_ready`` drives the hart's ``ctx_ready`` port, and the top-level checker
asserts that the DTLB's ready always equals it.

Every ready and valid that these units drive comes straight from a flop with
an asynchronous reset, and no output passes ``rst_n`` through logic. A reset
flop goes low when ``rst_n`` falls, so the outputs are low for the whole
reset, and the readies rise at the first clock edge after it.

The slice contains ``bsw_l2``, ``bsw_mshr``, ``bsw_walk``, ``bsw_pwc`` and
``bsw_mem``. The L2 drives the slice fence events (``sf_start_valid``,
``sf_finish_valid``, ``sf_msg``, ``sf_seq``) to the MSHR, the walk engines and
the walk cache. The MSHR and the walk unit register the events at their
boundaries and judge each event in the cycle after it (see "L2 TLB, MSHR and
slice fence sequencing", Fence sequencing). Every other net inside the
slice runs point to point between two of these units under the same name.

Miss and fill network
---------------------

Each miss goes to its home slice, which is the XOR fold of VPN bits 37 to 9
(VA bits 49 to 21) taken in groups of ``log2(NUM_SLICES)`` bits, lowest group
first. The top group is padded with zeros. With one slice every miss goes to
slice 0. The L1 computes the fold when it accepts the request and sends it
in the ``HOME`` field of the miss message (bits ``BSW_MISS_HOME_LSB`` up,
``BSW_HOME_W`` wide), so the network routes by the low ``log2(NUM_SLICES)``
bits of that field and holds no fold of its own. A skid register keeps the
field with the rest of the message. The L1 and network contract requires the
field to equal the fold of the message's VPN, with the bits above the fold
zero (see Checkers).

Every slice has a round-robin arbiter over all L1s and a two-entry buffer in
front of its miss input. A miss that is presented while its home slice's
buffer has room and that wins the arbitration moves into the buffer in the
same cycle, so it reaches the slice one cycle after the L1 presents it. A miss
that loses is taken into a one-entry skid register of its L1 and competes
from there in the following cycles. ``miss_ready`` of an L1 is a flop that is
low exactly while its skid register is full, in reset and in the first cycle
after it. No combinational path runs from the miss input or from the slice's
``miss_ready`` to it. Each slice takes one miss per cycle. The arbiter moves
its priority past the winner only when the winner is taken. The two buffer
entries are separate registers, because the age check below reads both.

Every slice has a two-entry fill buffer, and every fill that the network
takes enters it. A fill is addressed by bits 5 to 2 of its ID (the L1 index),
and bits 1 to 0 name the miss slot. Every L1 has a round-robin arbiter over
the heads of the fill buffers and a fill register. The L1 takes a fill in
every cycle, so the fill register is loaded whenever a head is addressed to
that L1. A fill that enters an empty buffer and wins at once reaches the L1
two cycles after it is taken from the slice. Each slice can still send one
fill per cycle while the L1s do not collide. When several heads are
addressed to one L1, the losers stay at the head of their buffers, so a head
leaves within ``NUM_SLICES`` cycles and a fill that found another fill in its
buffer reaches its L1 at most ``2 * NUM_SLICES`` cycles after it was taken.
That fill waits even when its own L1 is idle, because only the head
competes. Fills of one slice leave in the order they arrived. ``fill_ready``
of a slice is a flop. It is low in reset and in the first cycle after it,
and from then on high exactly while an entry of the buffer is free, so a pop
from a full buffer raises it in the next cycle.

The fill buffer is there for timing. ``sl_fill_valid`` and ``sl_fill_msg``
reach flops only, with nothing but a load enable in between, and the
destination compare, the arbiters and the select start at the buffer's
flops. The ports carry a minimum input delay that needs hold padding on every
short path from an input to a flop, and before the buffer that padding sat
on the long path from the L1 index bits of the fill ID into the fill
registers as well. The valid bits, the write pointer and ``fill_ready``,
which the fill valid reaches, therefore toggle under an enable rather than
load a computed value. The read pointer chooses the head, which puts one
2-to-1 select in front of the destination compare. A structure with less
latency would have to decode the destination or arbitrate before the first
flop, which is the logic the buffer takes off the input, so the extra cycle
stays.

Both readies of the network are flop outputs. Its timing is given in
`Timing <cluster-timing_>`_.

Stamp age
~~~~~~~~~

The rule, the places that report and the worst case are given in the
interface document (Sequence-number limit). Each unit compares the numbers it
holds with its own count, marks an entry aged when it is
``BSW_AGE_LIMIT`` (2\ :sup:`23`) or more fences behind, and drives the OR of
its aged entries from a flop. In the L1s and the slice units the compare is a
``BSW_SEQ_W``-bit (25-bit) subtraction whose two top bits are ``01``, so
numbers ahead of the count are never aged. The network takes
``fence_next_seq`` into a register at its boundary (``net_fence_seq_q``),
subtracts each miss stamp from that copy and flags a difference above
``BSW_AGE_LIMIT``. No miss stamp there can be ahead of that
number, so the top-bit check is not needed. A fill's number can lead the last
number broadcast by up to four fences, so the fill buffers use the same
compare as the slices, against ``net_fence_seq_q - 1``.

The fill buffer must report, because a fill can wait there for up to
``2 * NUM_SLICES - 1`` cycles behind other fills. At four
slices that is seven cycles, more than the four cycles that the interface
document allows a place that does not report (Sequence-number limit).

.. list-table:: Aged flags
   :header-rows: 1
   :widths: 22 78

   * - Flag
     - Entries
   * - ``aged`` of each ``bsw_l1``
     - Busy slots until their answer, replay entries and the miss register
       against the applied count, and fill buffers against the same count
   * - ``miss_aged`` of ``bsw_net``
     - Misses presented by an L1, skid registers and both entries of every
       slice buffer against ``fence_next_seq``, the next number of
       ``bsw_shoot``, and both entries of every fill buffer against the last
       number broadcast
   * - ``aged`` of each ``bsw_slice``
     - The OR of ``l2_aged`` (intake buffer, park buffer and response queue),
       ``mshr_aged`` (the result being answered and the answer register) and
       ``walk_aged`` (the result in the walk unit's output register), each a
       flop in its unit. The walk unit also checks its busy engines, but an
       engine is restamped at every finish and never ages

``bsw_shoot`` registers the OR of all flags in ``shoot_aged_q``, the aged
hold, which ``bsw_top`` also carries as ``top_aged_hold`` for the checker
and the testbench. The hold therefore rises two cycles after an entry becomes
aged, and each OR tree starts and ends at a flop, so no unit boundary adds
to a combinational path. The network is the exception, because the fence
number fans out to every one of its compares and the compares of presented
misses start at the ``l1_miss_msg`` input. It registers the fence number at
its boundary, as above, and the flag of each L1 port, slice buffer and fill
buffer before its OR tree, so its entries raise the hold four cycles after
they become aged. The hold drops as many cycles after the last aged entry
has left its place. While it is high, the fences already broadcast
still complete, and A/D turns may start with fences in the queues (see `A/D
updates <shoot-ad-updates_>`_), so the walks that hold MSHR entries can finish.

Shootdown
---------

``bsw_shoot`` takes the fence ports, orders and broadcasts the fences, collects
the acknowledgments and keeps A/D updates apart from fences.

Fence ports
~~~~~~~~~~~

Each hart has a four-entry queue. ``fence_ready`` is a flop, loaded in each
cycle with whether the queue will have room in the next cycle and whether the
port may accept then. The port may accept when no L1 raises ``starve``,
the aged hold is low, no A/D turn is running or due (see `A/D updates <shoot-ad-updates_>`_), and
no slice raises ``ac_issued``. The starve flags therefore close the ports one
cycle after they rise. A fence is decoded into its broadcast message when it
is accepted, and the message is stored together with the hart's ``bcast_en``
bit of that cycle and the 16-bit cycle stamp of its acceptance.

.. list-table:: Fence decode
   :header-rows: 1
   :widths: 30 10 10 50

   * - Form
     - VIRT
     - GSTAGE
     - Address, ASID and VMID fields
   * - SFENCE.VMA, SINVAL.VMA with ``fence_virt`` 0
     - 0
     - 0
     - VPN from rs1 bits 49:12 unless rs1 is x0, ASID from rs2 bits 15:0
       unless rs2 is x0, VMID 0
   * - SFENCE.VMA, SINVAL.VMA with ``fence_virt`` 1
     - 1
     - 0
     - As above, VMID from ``fence_vmid``
   * - HFENCE.VVMA, HINVAL.VVMA
     - 1
     - 0
     - As above, VMID from ``fence_vmid``
   * - HFENCE.GVMA, HINVAL.GVMA
     - 1
     - 1
     - VPN from rs1 bits 47:10 (the GPA bits 49:12) unless rs1 is x0, no
       ASID, VMID from rs2 bits 13:0, or ALL_VMID when rs2 is x0
   * - SFENCE.W.INVAL, SFENCE.INVAL.IR
     - 0
     - 0
     - NOP set, address, ASID and VMID fields 0

USE_ADDR is set when rs1 is not x0 and USE_ASID when rs2 is not x0, for the
forms that have those operands. Fields that a form does not use are zero, so
two fences of the same form and operands from one hart give the same message.
The message also carries the form itself, the hart and its broadcast bit.

Broadcast
~~~~~~~~~

A round-robin arbiter over the non-empty queues picks one fence per cycle
while fewer than four fences are broadcast and not yet acknowledged by every
target, the aged hold is low, ``ac_hold`` has been high in this and the last
cycle and no slice raised ``ac_issued`` in the last cycle. The last two
conditions hold by themselves except after a turn that started with fences in
the queues. The fence receives the next sequence number and is loaded into the
broadcast register (``fb_valid``, ``fb_msg``). The first fence after reset has
sequence number 1, because every target starts its count at 0. The register
drives every L1 and slice directly. Its only loads are the targets' fence
queues, so the whole cycle is left for the fan-out tree to 20 targets. A fence
accepted in cycle *t* is broadcast in cycle *t* + 2 when the pipeline has room
and no other hart wins the arbitration.

Acknowledgment and done
~~~~~~~~~~~~~~~~~~~~~~~

The acknowledgment pulses of all targets are registered on arrival. The four
fences in flight sit in a table indexed by the two low bits of their sequence
number, each with one acknowledgment bit per target. Each target also has a
two-bit pointer to the next fence it will acknowledge, which works because
every target acknowledges in sequence order. When the oldest fence has every
bit set, it is retired and ``fence_done`` of its hart is pulsed in the next
cycle. Since every target acknowledges in order, fences complete in sequence
order, at most one per cycle, so done pulses of one hart come in acceptance
order. A fence whose last acknowledgment arrives in cycle *t* is done in cycle
*t* + 2.

Starvation guard
~~~~~~~~~~~~~~~~

From the cycle after any L1 raises ``starve``, ``fence_ready`` is low on every
hart. Fences already in a queue or in flight are still broadcast and
completed, so the guard never holds a done back.

.. _shoot-ad-updates:

A/D updates
~~~~~~~~~~~

``ac_hold`` goes to every slice. A slice launches an AtomicCompare only in a
cycle in which the hold is low and raises ``ac_waiting`` while one has passed
its PMA/PMP check and waits for the hold. ``ac_issued`` of a slice is a flop
that is high from the cycle after a launch decision until the AtomicCompare's
last response. The unit accepts or broadcasts a fence only when the hold was
high in the previous cycle and in this one and no ``ac_issued`` was high in
the previous cycle, so no launch can slip past the check.

The hold is high except in a turn. A turn is due when any slice raises
``ac_waiting`` and no presented fence is owed an acceptance. While a turn is
due, no fence is accepted. The turn starts when no fence is broadcast and not
done, no fence is being accepted and every queue is empty, or when
the aged hold is high and the queues cannot drain. The hold is then low for
at least two cycles and until every ``ac_waiting`` is low. Every hart that
presents a fence when the turn ends is owed its acceptance, and the next turn
waits until each of those fences has been accepted, so a steady stream of A/D
updates cannot hold a hart's fence back.

The hold covers the whole time from a fence's acceptance to its done, not
only the time before acceptance. A walk that a fence covers is abandoned when
the fence reaches its slice, which drops an AtomicCompare not yet launched but
lets a launched one finish on the bus after the slice has acknowledged. An
AtomicCompare launched between acceptance and abandonment could therefore
write the PTE after done. The cost is that an A/D update waits for the fences
in flight, at most the fence latency, which the answer bound already counts
once per AtomicCompare. When the aged hold lets a turn start with fences still
queued, those fences are broadcast only after the turn's AtomicCompares have
completed, so none of them can land after a done either.

While the starvation guard is closed, presented fences are owed nothing, so
turns start as soon as the accepted fences are done.

Latency reports
~~~~~~~~~~~~~~~

When a slice's acknowledgment is registered, the unit subtracts the fence's
acceptance stamp from the current cycle count and reports the difference on
``lat_valid`` and ``lat_cycles`` in the next cycle. The value is the number of
cycles from the acceptance cycle to the acknowledgment cycle, modulo 65,536.
An acknowledgment is reported only while its fence entry is live, so a stray
acknowledgment can never report the stamp of a free entry.

Registers
---------

``bsw_regs`` decodes the address and selects the read data in the APB setup
phase and registers both. ``pready`` and ``pslverr`` are flops that are
loaded in the cycle of a setup phase, so every transfer completes in its
first access cycle. An
access phase that was not preceded by a setup phase that the block saw (the
first cycle after reset) waits one cycle while the data is captured.

The five event pulses from each slice (``cnt_l2_hit``, ``cnt_l2_miss``,
``cnt_walk_read``, ``cnt_ac_issue`` and ``cnt_ac_lost``) are registered before
they reach the counters, so an event in cycle *t* is visible to a read whose setup phase is in
cycle *t* + 2 or later. The shootdown latency arrives registered from
``bsw_shoot`` and updates SHOOT_LAST and SHOOT_MAX in the next cycle.

The broadcast enables and SPACE fields go from their flops straight to
``bsw_shoot`` and the L1s.

.. _cluster-timing:

Timing
------

The network, the shootdown unit and the register block are synthesized alone
at full size (eight harts, sixteen L1s, four slices and four walk engines) and
timed with OpenSTA at 600 MHz, slow corner for setup and fast corner for hold.
You get the figures below with these commands, and with the same two
``make sta`` lines for ``bsw_shoot`` and ``bsw_regs``:

.. code-block:: sh

   make synth SYN_TOP=bsw_net SYN_PARAMS="NUM_L1 16 NUM_SLICES 4"
   make synth SYN_TOP=bsw_shoot SYN_PARAMS="NUM_HARTS 8 NUM_SLICES 4"
   make synth SYN_TOP=bsw_regs SYN_PARAMS="NUM_HARTS 8 NUM_SLICES 4 NUM_WALK 4"
   make sta SYN_TOP=bsw_net
   make sta SYN_TOP=bsw_net STA_CORNER=FF

These are post-synthesis figures with an ideal clock and no wire delay, with
the port budgets of ``syn/constraint.sdc``. They were taken on the RTL of
commit 9c1efb0. The register block has not changed since. The network and the
shootdown unit gained their aged flags afterwards, and the shootdown unit its
check that a latency report belongs to a live fence.

.. list-table:: Cluster unit timing after synthesis
   :header-rows: 1
   :widths: 14 11 20 55

   * - Unit
     - Cells
     - Worst setup slack
     - Worst path
   * - ``bsw_net``
     - 55,323
     - +322 ps, 17 levels
     - ``l1_miss_msg`` through the home fold and the arbiter of slice 2 into
       a buffer entry (``net_buf_head_q``)
   * - ``bsw_shoot``
     - 19,730
     - +582 ps, 14 levels
     - ``miss_aged`` through the broadcast decision into the broadcast
       message register (``fb_msg``), measured before the aged flags were
       registered in ``shoot_aged_q``
   * - ``bsw_regs``
     - 5,342
     - +602 ps, 10 levels
     - ``s_apb_paddr`` through the address decode into the AC_ISSUED counter
       of slice 2

Every worst path starts at an input. The worst register-to-register slacks are
+721 ps (network), +808 ps (shootdown) and +998 ps (registers). The worst hold
slacks at the fast corner (-13 ps, -17 ps and -12 ps) are smaller than the
50 ps clock uncertainty, which is charged to hold checks too.

On the RTL of commit f4de4eb, which has the aged flags, the unit runs of
``make synth-top`` gave 55,323 cells and +322 ps in 17 levels for the
network, 19,838 cells and +721 ps in 7 levels for the shootdown unit, and
5,342 cells and +602 ps in 10 levels for the register block, with worst hold
slacks of -13 ps, -13 ps and -12 ps. Their worst register-to-register paths
on the current RTL are listed in "Timing at the unit boundaries".

``bsw_shoot`` and ``bsw_regs`` have since been laid out at full size, with
every net routed, no DRC violation, and setup and hold met at both corners.
The layout of ``bsw_net`` was run at ``NUM_L1 8``. It reached +0.02 ps of
setup slack after clock tree synthesis and missed setup by 51 ps at the slow
corner after global route. The failing path ran from the L1 index bits of
``sl_fill_msg`` through the fill skid select, the destination compare, an
L1's round robin, the grant fan-out of about 75 loads and the select into
``net_fill_msg_q``, and about 680 ps of it were hold buffers. The same input
bits also went straight to flops (the fill skid register and the data leg of
that select), so the padding for those short paths landed on the long one.
The fill buffer above removes every such path. With it, the layout at
``NUM_L1 8`` (30,683 cells) reached -11.4 ps after global route (-13.0 ps
in all, against -1,520 ps before). Its worst path now runs from the VA bits
of ``l1_miss_msg`` through the home fold and a slice's round robin into a
slice buffer register, with hold buffers at the input.

The L1 now sends the home slice with each miss, so that path holds no fold.
The network was synthesized again at ``NUM_L1 8`` and timed at the slow
corner, with the commands below, and so was the RTL before the change. The
layout has not been run again.

.. code-block:: sh

   make synth SYN_TOP=bsw_net SYN_PARAMS="NUM_L1 8"
   make sta SYN_TOP=bsw_net

.. list-table:: Miss side of bsw_net at NUM_L1 8 after synthesis
   :header-rows: 1
   :widths: 40 30 30

   * - Path
     - Fold in the network
     - Home slice carried
   * - Cells
     - 30,683
     - 30,972
   * - Worst setup slack of the unit
     - +404.3 ps, 16 levels
     - +494.4 ps, 12 levels
   * - ``l1_miss_msg`` to a flop
     - +404.3 ps, 16 levels, into ``net_buf_head_q``
     - +495.2 ps, 14 levels, into ``net_skid_msg_q``
   * - ``l1_miss_valid`` to a flop
     - +523.6 ps, 12 levels, into ``net_skid_msg_q``
     - +494.4 ps, 12 levels, into ``net_skid_msg_q``
   * - ``sl_miss_ready`` to a flop
     - +794.9 ps, 7 levels
     - +779.7 ps, 8 levels
   * - ``fence_next_seq`` to ``miss_aged``
     - +515.1 ps, 12 levels
     - +571.8 ps, 12 levels
   * - Any input to any output
     - none
     - none

The worst miss paths now start at the home bits or the valid of a miss and
run through the slice compare and the round robin into the skid register's
load enable, the buffer entries and the arbiter's mask. The cell count grew
with the three home bits in every skid register and buffer entry. Loading
an empty skid register in every cycle takes the arbitration off its load
enable. It was tried and left out, because the synthesized netlist came out
at +439.4 ps in 16 levels, on a path from a home bit into a buffer entry.
Note that the home bits of ``l1_miss_msg`` also reach the skid registers
directly, so the hold padding of those short paths can land on the input
of the arbitration path in layout, as it did on the fold before.

Checkers
--------

The bound checkers are listed in ``rtl/bsw_sva.f``. Build them with the RTL of
``rtl/bsw_full.f`` and Verilator ``--assert``.

.. list-table:: Cluster-level checkers
   :header-rows: 1
   :widths: 22 78

   * - Checker
     - Properties
   * - ``bsw_top_sva``
     - Every ready output low in reset, and every valid output and
       ``fence_done`` low in reset. An AtomicCompare's ``awvalid`` rising
       only after a cycle with ``ac_hold`` low, and ``ac_issued`` high while
       it is presented and while its B response is due. Valid and payload
       held until the
       transfer on the request, response, context, fence, AXI and PMA/PMP
       request channels. Each request ID of each port answered exactly once,
       with ``trsp_valid`` raised within the answer bound of the interface
       specification. At most eight fences of a hart open, none done without
       an open fence, and the oldest done within ``FENCE_BOUND`` cycles, not
       counting the cycles in which the aged hold is raised or a core has
       held a presented response for more than ``CORE_STALL`` cycles. The two
       context readies of each hart equal.
   * - ``bsw_contract_l1``
     - One instance on every L1 port. Among its rules, ``p_miss_home``
       requires the carried home slice of each presented miss to equal the
       contract's own fold of the miss's VPN. The test plan lists every rule
   * - ``bsw_net_sva``
     - Miss and fill channels held until taken, each miss at the slice given
       by the fold, miss IDs naming their own L1, fills at the L1 named by
       their ID, no miss or fill lost or invented, nothing taken in reset,
       every miss taken by a slice less than half the number range
       (2\ :sup:`24` fences) behind the last broadcast. ``fill_ready`` low in the first cycle after reset and
       afterwards high exactly while a fill buffer entry is free, and every
       fill buffer head taken by its L1 within ``NUM_SLICES`` cycles
   * - ``bsw_shoot_sva``
     - Broadcast messages equal to an independent decode of the accepted
       fences in per-hart order, sequence numbers consecutive from 1, at most
       four fences in flight and four queued per hart, done in global order
       and only after every target's acknowledgment, one done per cycle,
       ``fence_ready`` low in the cycle after a starve flag is raised, each
       slice's latency report equal to the cycles from acceptance to
       acknowledgment, no fence accepted while ``ac_issued`` is high or
       unless ``ac_hold`` was high in that cycle and the one before, no
       broadcast after a cycle with ``ac_issued`` high or the aged hold
       high, the aged hold high two cycles after any aged flag, and no AtomicCompare waiting with ``ac_hold`` high, while none is
       outstanding, for ``(4 * NUM_HARTS + 4) * D + 64`` cycles, where ``D``
       is the larger of ``FENCE_LATENCY`` (128) and the longest time from
       acceptance to done so far
   * - ``bsw_formal_twin_shoot``
     - The port checks of the shootdown proof and the broadcast operands of
       every fence, listed in the test plan under Shootdown proof
   * - ``bsw_contract_fence``
     - One instance in every L1 and slice. Broadcast numbers consecutive, at
       most four fences unacknowledged, no broadcast two cycles after the
       target's aged flag, acknowledgments only for open fences, and for a
       slice the A/D hold rules between ``ac_hold``, ``ac_issued`` and
       ``ac_waiting``

``bsw_age_sva`` is bound to every place that reports to the aged hold, to
the answers behind the head of the L2 response queue and to the fills that
arrive at an L1, and checks the age of each stamp they hold, as the test plan
describes.

The answer bounds follow the formula of the interface specification (Answer
bound) with system limits that each checker measures in the run, so a
testbench with slow memory or long core holds needs no settings.
``LAT_READ``, ``LAT_ATOMIC``, ``LAT_PMP``, ``CORE_STALL``, ``FENCE_LATENCY``
and ``LOST_COMPARES`` are the least figures, and each checker raises them to
what it sees at its ports, as the test plan describes. ``FENCE_BOUND`` is
``(4 * NUM_HARTS + 4) * FENCE_LATENCY``.

Builds
------

``rtl/bsw_full.f`` lists every RTL file of the design with the include path,
and ``rtl/bsw_formal.f`` adds ``rtl/formal/bsw_top_formal.v``, a wrapper with
the formal sizes of the table above. The wrapper has the same ports as
``bsw_top``.

.. code-block:: sh

   verilator --lint-only -Wall -Wno-UNUSEDPARAM -Irtl/include -f rtl/bsw_full.f --top-module bsw_top
   slang --allow-use-before-declare -Werror -I rtl/include -f rtl/bsw_full.f --top bsw_top
   yosys -p "read_slang --allow-use-before-declare -I rtl/include -f rtl/bsw_full.f --top bsw_top; \
             hierarchy -check -top bsw_top; proc; flatten; check -assert -nolatches -noinit"

For the formal build, use ``rtl/bsw_formal.f`` and the top ``bsw_top_formal``.

``bsw_top`` and ``bsw_net`` refuse sizes out of range at elaboration. Each
illegal case instantiates a module that does not exist, because Verilog-2005
has no elaboration error, and the module's name states the rule. ``bsw_net``
also refuses a ``NUM_L1`` above 16, the reach of the 4-bit L1 index of a fill.
