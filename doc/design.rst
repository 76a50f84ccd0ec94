#############################
Bandsaw-TLB microarchitecture
#############################

Bandsaw-TLB is built from eleven kinds of unit. Every hart owns two ``bsw_l1``
instances, an ITLB and a DTLB, which answer hits in two cycles and send their
misses through ``bsw_net`` to the home slice of the page. A slice
(``bsw_slice``) holds a quarter of the second-level TLB (``bsw_l2``), the miss
registers (``bsw_mshr``), the walk engines (``bsw_walk``), the walk caches
(``bsw_pwc``) and the memory port (``bsw_mem``) with its AXI5 manager and
PMA/PMP check port. ``bsw_shoot`` puts the fences of every hart in one global
order and broadcasts them to every L1 and slice, and ``bsw_regs`` holds the
APB4 registers. ``bsw_chk`` holds the permission rules and is shared by the L1
and the walk engines.

The block has one clock and one active-low asynchronous reset. Every size is a
parameter of ``bsw_top``, so the same RTL builds the full cluster, the reduced
configurations that most tests run, and the formal configuration of two L1s,
two slices and one walk engine.

What you can see at the ports and registers is specified in the interface
document. The sections below describe the units as built, in the order a
request passes through them, then the fence protocol that ties them together,
and last the timing of the paths that cross a unit from input to output and
the synthesis and layout figures. The
design review table lists the faults found in the plan and where each fix
is tested.

Source layout
=============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Folder
     - Content
   * - ``rtl/include``
     - Shared widths, encodings and message layouts (``bsw_defs.vh``),
       unit-local layouts, and the answer-bound functions of the checkers
       (``bsw_bound.vh``)
   * - ``rtl/common``
     - FIFO, round-robin arbiter and the single-port RAM wrapper
   * - ``rtl/chk``, ``rtl/l1``
     - Permission check and L1 TLB
   * - ``rtl/net``, ``rtl/shoot``, ``rtl/regs``, ``rtl/slice``
     - Network, shootdown, registers and slice wiring
   * - ``rtl/l2``, ``rtl/mshr``
     - Slice pipeline, superpage array, fence sequencer and miss registers
   * - ``rtl/walk``, ``rtl/pwc``, ``rtl/mem``
     - Walk engines, walk caches and memory port
   * - ``rtl/sva``
     - Bound SystemVerilog checkers and their bind files
   * - ``rtl/formal``
     - The formal-size top ``bsw_top_formal`` and the checkers and bind
       files that only SymbiYosys reads
   * - ``rtl/bsw_full.f``, ``rtl/bsw_formal.f``, ``rtl/bsw_sva.f``
     - File lists of the full build, the formal build and the checkers

.. include:: design/l1.rst

.. include:: design/cluster.rst

.. include:: design/l2.rst

.. include:: design/walk.rst

.. include:: design/protocol.rst

Timing at the unit boundaries
=============================

Every port of a unit is constrained as if a flop or a short wire faced it in
the neighbouring unit. ``syn/constraint.sdc`` gives every input a maximum
delay of 30% of the 1,667 ps period and every output the same, so a path that
runs from an input to an output through logic gets 40% of the period less the
50 ps uncertainty, 616.8 ps in all. Such a path joins the logic of the units
on either side of it in the slice or the top, so each one is listed here.

``make sta SYN_TOP=<unit>`` prints one ``sta: through`` line for each pair of
input and output ports that such a path connects, with the worst slack and
the levels of logic of that pair, or a line that the unit has none. It also
prints the worst register-to-register path (``sta: register``), in which the
L2 macros count as registers. The figures below were taken after ``make
synth`` at the slow corner, with an ideal clock and no wire delay, on RTL
with 8-bit fence numbers. Every unit was taken at its full size, ``bsw_l1``
at ``ENTRIES 32`` and ``ENTRIES 48`` and ``bsw_walk`` at ``NUM_WALK 4``,
except ``bsw_l2``, whose rows were taken at ``L2_WAYS 2 L2_CAM 4`` on the RTL
with the intake buffer (``make synth SYN_TOP=bsw_l2 SYN_PARAMS="L2_WAYS 2
L2_CAM 4"``, then ``make sta``). The ``bsw_net`` figures also predate the
network's fill buffer. The units that were synthesized again after the
change to 25-bit fence numbers are listed under `Synthesis and layout`_.

.. list-table:: Paths from an input to an output, slow corner
   :header-rows: 1
   :widths: 16 26 26 12 20

   * - Unit
     - Start port
     - End port
     - Levels
     - Slack (ps)
   * - ``bsw_mem``
     - ``mem_req_valid``
     - ``mem_req_ready``
     - 7
     - +358.8
   * - ``bsw_l2``
     - ``fill_ready``
     - ``mshr_rsp_ready``
     - 6
     - +391.3
   * - ``bsw_l2``
     - ``mshr_rsp_valid``
     - ``mshr_rsp_ready``
     - 5
     - +426.8
   * - ``bsw_l2``
     - ``mshr_alloc_ready``
     - ``mshr_alloc_valid``
     - 3
     - +552.5
   * - ``bsw_mshr``
     - ``mshr_fill_ready``
     - ``walk_rsp_ready``
     - 1
     - +591.7
   * - ``bsw_mem``
     - ``m_axi_arready``
     - ``cnt_walk_read``
     - 1
     - +594.7
   * - ``bsw_mem``
     - ``m_axi_awready``
     - ``cnt_ac_issue``
     - 1
     - +594.7

``bsw_regs``, ``bsw_shoot``, ``bsw_pwc``, ``bsw_net``, ``bsw_walk`` and
``bsw_l1`` at both sizes have no path from an input to an output. The paths
that remain are ready and valid handshakes between the slice's own units and
the memory port's counter pulses on the AR and AW handshakes. No path misses
setup or comes within 50 ps of it after synthesis. Wires can take about
120 ps from a long path, so a margin below that must be confirmed after
global route. The path from ``mshr_free_count`` to ``miss_ready``, which
missed in the layout of the whole ``bsw_l2`` (see `Layout`_), now ends at
the flop of ``miss_ready`` in front of the L2's intake buffer.

The MSHR presents its fills to the L2 from a register (see "L2 TLB, MSHR and
slice fence sequencing", Fills), so the only path through ``bsw_mshr`` runs
from ``mshr_fill_ready`` to ``walk_rsp_ready``. The miss select ends at the
fill register with +503.5 ps. The worst path that starts at an MSHR input
runs from the index bits of ``walk_rsp_msg`` through the waiter mask and the
next free pointer into ``free_ptr``, with +428.3 ps in 15 levels.

.. list-table:: Cells and worst register-to-register path, slow corner
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit (``SYN_PARAMS``)
     - Cells
     - Slack (ps)
     - Levels
   * - ``bsw_regs``
     - 5,342
     - +997.5
     - 9
   * - ``bsw_mem``
     - 8,381
     - +975.6
     - 12
   * - ``bsw_shoot``
     - 19,838
     - +937.6
     - 11
   * - ``bsw_walk``
     - 28,789
     - +858.5
     - 14
   * - ``bsw_mshr``
     - 32,915
     - +451.2
     - 24
   * - ``bsw_l1`` (``ENTRIES 32``)
     - 46,839
     - +495.4
     - 20
   * - ``bsw_net``
     - 55,323
     - +721.2
     - 16
   * - ``bsw_l1`` (``ENTRIES 48``)
     - 59,179
     - +439.9
     - 19
   * - ``bsw_pwc``
     - 68,314
     - +796.0
     - 14
   * - ``bsw_l2``
     - 204,089
     - +619.3
     - 17

Synthesis and layout
====================

The block is synthesized and laid out by the stock OpenROAD flow on ASAP7 at
600 MHz, from the one configuration in ``syn/`` (``config.mk`` and
``constraint.sdc``), unit by unit or at reduced size, because the full block
is well past 40,000 cells. ``SYN_TOP`` and ``SYN_PARAMS`` choose the unit and
its parameters, for example ``make synth SYN_TOP=bsw_l1 SYN_PARAMS="ENTRIES
48"``. The L2 bank words are mapped to ``fakeram7_64x256`` macros.

``make sta`` times a synthesized netlist with OpenSTA, setup at the slow
corner and hold at the fast corner (``STA_CORNER=FF``), with the separate
minimum and maximum port delays of ``syn/constraint.sdc``. After synthesis
every unit and the full-size top meet setup at 1,667 ps, and ``make sta``
finds no path from ``rst_n`` to an output through logic. Hold is negative by
up to 49 ps before placement. That is within the 50 ps clock uncertainty that
the constraints also charge to hold, and the worst case is a flop straight
into a macro input with its 50 ps hold time, so hold is left to the repair in
layout.

The units changed by the 25-bit fence numbers, the L2's miss intake and the
carried home slice were synthesized and timed alone again (``make synth`` and
``make sta``, slow corner), and every one meets setup. Each row is on the
current RTL except ``bsw_walk``, which was taken before MXR stopped applying
to the implicit read of a VS-stage PTE and has not been taken again. The
``bsw_walk`` layout under `Layout`_ is on the current RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 14 16 10 30

   * - Unit (``SYN_PARAMS``)
     - Cells
     - Worst setup slack (ps)
     - Levels
     - Worst path
   * - ``bsw_l1`` (``ENTRIES 48``)
     - 61,924
     - +237.4
     - 21
     - ``fill_msg`` slot bits to ``u_slots.fb_r2_cover``
   * - ``bsw_net`` (``NUM_L1 8``)
     - 39,682
     - +371.5
     - 17
     - ``l1_miss_msg`` home bits through a slice's round robin into a
       buffer entry (``net_buf_head_q``)
   * - ``bsw_l2`` (``L2_WAYS 2 L2_CAM 4``)
     - 81,961
     - +220.0
     - 14
     - ``p3_miss`` to ``mshr_alloc_valid``
   * - ``bsw_mshr``
     - 35,560
     - +453.4
     - 14
     - ``walk_rsp_msg`` to ``free_ptr``
   * - ``bsw_walk``
     - 29,659
     - +454.0
     - 13
     - ``sf_msg_q`` to ``mem_req_abandon``
   * - ``bsw_shoot``
     - 20,073
     - +700.1
     - 7
     - ``starve`` to ``fence_ready``

No path from an input of ``bsw_l2`` reaches ``miss_ready``. Its remaining
paths from an input to an output are ``mshr_rsp_valid`` to ``mshr_rsp_ready``
(+392.7 ps) and ``mshr_alloc_ready`` to ``mshr_alloc_valid`` (+585.2 ps). In
``bsw_net`` no path runs from ``l1_miss_msg`` through the home fold, and the
miss side has no path from an input to an output, and its worst miss path
(``l1_miss_valid`` into a skid register) has +380.8 ps. With the 25-bit
compares of the aged report running from ``fence_next_seq`` through the OR of
every place into ``miss_aged``, the network had +54.1 ps in 20 levels. The
fence number is now registered at the boundary and the aged flag of each L1
port, slice buffer and fill buffer before that OR, which costs the aged
report two cycles (see "Cluster units", Stamp age). The worst path of the
aged report is then ``l1_miss_msg`` into the aged flag of an L1 port
(+397.8 ps), and the worst from the fence register has +702.9 ps. The
``bsw_mshr``, ``bsw_walk`` and ``bsw_shoot`` figures were taken before the
L2's miss intake, which does not change them.

Full-size top
-------------

``make synth-top`` builds ``bsw_top`` at its default parameters (8 harts, 16
L1s, 4 slices, 4 walk engines each) from unit netlists. ``syn/hier.tcl``
reads the top with every unit as a black box and lists one unit run for each
distinct parameter set of an instance. Each unit run is an ordinary ``make
synth`` in its own folder under ``build/hier/``, and the script then writes
``build/hier/bsw_top.v``, which holds the top with the units as instances and
one module for each unit netlist. The four slices share one netlist, because
the slice logic does not read ``SLICE_INDEX``. The L1 index and hart number
are parameters of ``bsw_l1`` (they set the miss IDs and the hart compare of
the fence filter), so an exact netlist has sixteen L1 modules. With
``HIER_SHARED="L1_INDEX HART_INDEX"`` the L1s of hart 0 stand for all eight
harts, which leaves the timing unchanged but not the function of the other
harts. The figures below come from that build. The exact build, without
``HIER_SHARED``, has not been run. It needs sixteen L1 runs of 2 to 4 minutes
each instead of two.

``make sta-top`` times each unit netlist alone against the port budgets,
then the joined netlist flat (about 9.4 GB of memory for 2.4 million cells),
and reports the worst path through each boundary between units. Run it once
as it is for setup and once with ``STA_CORNER=FF`` for hold. Neither run
found a path from ``rst_n`` to an output.

Every row below and the boundary table were run on commit ``9e9165d``, which
holds the current RTL, with ``make synth-top HIER_SHARED="L1_INDEX
HART_INDEX"`` and then ``make sta-top`` at the slow and at the fast corner.
Every netlist meets setup alone and in the flat top.

.. list-table:: Full-size top from unit netlists (``make synth-top``, ``make sta-top``)
   :header-rows: 1
   :widths: 26 10 14 16 10 24

   * - Netlist (``SYN_PARAMS``)
     - Instances
     - Cells each
     - Worst setup slack alone (ps)
     - Levels
     - Worst hold slack alone, fast corner (ps)
   * - ``bsw_l1`` (``ENTRIES 32``)
     - 8
     - 50,211
     - +233.4
     - 18
     - -12.8
   * - ``bsw_l1`` (``ENTRIES 48``)
     - 8
     - 61,775
     - +130.3
     - 21
     - -12.6
   * - ``bsw_slice`` (defaults)
     - 4
     - 350,404
     - +302.6
     - 22
     - -48.9
   * - ``bsw_net``
     - 1
     - 64,075
     - +278.6
     - 15
     - -11.8
   * - ``bsw_shoot``
     - 1
     - 20,073
     - +700.1
     - 7
     - -21.7
   * - ``bsw_regs``
     - 1
     - 5,342
     - +601.6
     - 10
     - -11.5
   * - ``bsw_top``, flat
     - 1
     - 2,386,994
     - +274.6
     - 16
     - -48.9

The worst path of the flat top lies inside a 48-entry L1. It runs from an
entry of the fill buffer (``u_slots.fb_msg``) to the top output
``treq_ready`` and has +274.6 ps in 16 levels against the output budget. The
48-entry L1 alone is limited by a path from the slot bits of ``fill_msg``
into ``u_slots.fb_r1_cover`` (+130.3 ps, 21 levels), which is charged the
full input budget. In the flat top that input comes from the fill register
of the network, and the same path has +529.9 ps.

The slice is limited by a register path inside its VS-stage walk cache, from
``pwc_valid`` to ``pwc_ppn`` in ``u_pwc.u_vs_node`` (+302.6 ps, 22 levels).
The path from the fence queue through ``miss_ready`` into the network, which
limited the slice and the whole top on earlier RTL, now ends at the
``miss_ready`` flop. The network alone is limited by ``l1_miss_msg`` into the
aged flag of an L1 port (``net_l1_aged_q``). The worst hold path, alone and
in the flat top, is the flop into the write data of an L2 macro.

The table below gives the worst path through the ports of each boundary
between units in the flat top. Every boundary has +529.9 ps or more at the
slow corner, and the slowest is the fill path from the network into the L1s
described above.

.. list-table:: Worst path through each boundary (``make sta-top``)
   :header-rows: 1
   :widths: 52 16 10 22

   * - Boundary
     - Worst setup slack (ps)
     - Levels
     - Worst hold slack, fast corner (ps)
   * - Fence broadcast register, shootdown unit to all 20 targets
     - +648.0
     - 8
     - +88.5
   * - Starvation flags, shootdown unit and L1s
     - +903.7
     - 12
     - +44.5
   * - Fence acknowledgments, L1s and slices to shootdown unit
     - +1,307.3
     - 3
     - -19.2
   * - A/D hold, shootdown unit and slices
     - +1,048.8
     - 9
     - +4.1
   * - Fence sequence, shootdown unit and network
     - +1,318.4
     - 4
     - -9.5
   * - Stamp age flags, L1s and slices to shootdown unit
     - +1,259.0
     - 5
     - +17.1
   * - Misses, L1s to network
     - +644.2
     - 16
     - +3.7
   * - Misses, network to slices
     - +945.3
     - 14
     - +2.8
   * - Fills, slices to network
     - +825.4
     - 15
     - +13.0
   * - Fills, network to L1s
     - +529.9
     - 21
     - +2.7
   * - Counters, slices and shootdown unit to registers
     - +816.1
     - 15
     - -6.4
   * - Broadcast enables and spaces, registers to shootdown unit and L1s
     - +1,399.8
     - 3
     - +4.0

One register set drives the fence broadcast to all 20 targets. Its loads are
the targets' fence queues only, and its slack above is without wires, so it
must be checked after placement.

Reduced top and gate-level checks
---------------------------------

``make gate`` synthesizes the reduced top of the top-level tests (2 harts, 2
slices, 2 walk engines, with the sizes of ``SMALL_SIZE`` in
``dv/env/bsw_config.py``) whole, and runs two checks on the netlist in Icarus
with the ASAP7 RVT cell models of the flow and the project's own model of the
macro (``dv/gate/fakeram7_64x256.v``). Icarus is installed from Debian if it
is missing.

* Reset from X (``dv/gate/bsw_gate_reset_tb.v``). Every flop starts at X,
  reset is asserted before the first clock edge and released after four
  edges, and every input is zero. Every valid, ready and done, the AXI valids
  and readies and the APB ready must be known in reset and for 16 cycles
  after it.
* One top-level case (``WalksHitAndFence`` in ``dv/gate/gate_top_cases.py``)
  in the cocotb testbench of the top-level tests, with the reference model
  and scoreboard. It makes a single-stage Sv39 walk, an L1 hit, an Sv39 over
  Sv39x4 walk, and a remap fenced by address and translated again. Memory
  answers after four cycles, because the netlist simulates at a few cycles a
  second. The testbench resolves X to zero when it reads a whole vector,
  because idle ports can hold X, and the case fails on any unknown control
  output and on unknown data under a valid.

Either check fails on a crash, a missing file, a port width that does not
match the reduced size, or an unknown output. The testbench's observation
wires (``obs_aged_hold``, ``obs_net_aged``) read nets inside the top by their
hierarchical names, which the flattened netlist does not keep, so ``make
gate`` ties them to zero in its copy of the testbench. The gate-level case
raises no aged hold, and with ``obs_aged_hold`` at zero the testbench's A/D
fence check allows no AtomicCompare between a fence's acceptance and its
done, which is only stricter.

The figures below were taken on commit ``9e9165d``, which holds the current
RTL, and both checks pass. The timing rows come from ``make sta`` on the
netlist of ``make gate``. Neither timing run found a path from ``rst_n`` or
any other input to an output.

.. list-table:: Reduced top
   :header-rows: 1
   :widths: 40 35 25

   * - Result
     - Measured
     - Make target
   * - Cells
     - 423,863
     - ``make gate`` (synthesis step)
   * - Worst setup slack, slow corner
     - +297.2 ps, 22 levels (an L1's fill buffer entry, ``u_slots.fb_msg``,
       to the first-stage match, ``u_array.l1_match_s1``)
     - ``make sta BUILD_DIR=build/reduced``
   * - Worst hold slack, fast corner
     - -48.9 ps (flop into the L2 macro's write data)
     - ``make sta BUILD_DIR=build/reduced STA_CORNER=FF``
   * - Reset from X
     - every control output known in reset and 16 cycles after
     - ``make gate``
   * - ``WalksHitAndFence`` on the netlist
     - passes, 4 responses checked by the scoreboard, fence done 10 cycles
       after acceptance
     - ``make gate``

Layout
------

Each unit is laid out alone by ``make pnr``, with separate minimum and
maximum delays on every port, for example:

.. code-block:: sh

   make pnr SYN_TOP=bsw_l1 SYN_PARAMS="ENTRIES 16"
   make pnr-report PNR_UNITS="bsw_regs bsw_l1"

``make pnr-report`` reads each unit's flow reports under
``build/syn/<unit>`` (or the folders given in ``PNR_DIRS``) and prints one
row per unit: cells without fill and tap cells, area, routed signal nets,
router DRC violations after detailed route, and the worst setup and hold
slack at each corner on the parasitics extracted after detailed route. It
fails on a missing report, a line it cannot parse, or a unit that misses any
of these figures. The configuration adds ``syn/corner_report.tcl`` to the
flow's final report, because the flow's own report gives the worst slack
over both corners together.

A unit of more than 40,000 cells is laid out at a reduced size, chosen by
parameters only.

.. list-table:: Laid-out sizes
   :header-rows: 1
   :widths: 18 22 16 10 34

   * - Unit
     - Full size (cells, ``make synth``)
     - Laid out at (``SYN_PARAMS``)
     - Cells
     - Why this size
   * - ``bsw_l1``
     - 59,179 (``ENTRIES 48``), 46,839 (``ENTRIES 32``)
     - ``ENTRIES 16``
     - 37,839
     - Every structure of the 32 and 48-entry TLBs is kept (both lookup
       stages, the miss slots, the fence logic and the context shadow), and
       only the entry array is smaller
   * - ``bsw_net``
     - 55,323
     - ``NUM_L1 8``
     - 39,682
     - The L1 ports of four harts, with all four slices, the full fold of VA
       bits 21 and up, and the out-of-order return by miss ID
   * - ``bsw_pwc``
     - 68,314
     - ``PWC_ENTRIES 16``
     - 34,691
     - All three walk caches with half their entries each
   * - ``bsw_l2``
     - 204,089
     - ``L2_WAYS 2 L2_CAM 4``
     - 66,618
     - The smallest legal ``bsw_l2`` with its four ``fakeram7_64x256``
       macros. ``L2_ROWS`` must stay 64 for the macros, so this is the one
       unit laid out above 40,000 cells
   * - ``bsw_mshr``, ``bsw_walk``, ``bsw_mem``, ``bsw_shoot``, ``bsw_regs``
     - 32,915, 28,789, 8,381, 19,838, 5,342
     - full size
     - as synthesized
     - Under 40,000 cells

The port delays of ``syn/constraint.sdc`` are referenced to the clock pin of
one flop of the unit, the first by name that is not a RAM macro. Before clock
tree synthesis that pin sees the ideal clock edge. After it, every port is
timed from the insertion delay that the reference flop sees at each corner, as
it would be from a neighbouring flop on the same clock tree in the assembled
block. An input that goes straight to a flop is therefore checked for hold
like a path with no logic from the reference flop, and needs padding only
where the clock skew between the two flops calls for it. The platform's
dont-use list blocks every ``xp`` cell, the hold buffers ``HB1xp67`` to
``HB4xp67`` among them, and with ``BUFx2`` alone hold repair stops at the
resizer's buffer limit. The configuration therefore allows the hold buffers in
the layout steps (synthesis keeps the platform's list) and repairs hold to
10 ps above zero. Hold padding can land on the shared part of a long path when
the same input bits also reach flops directly, so an input that feeds deep
logic should be registered at the unit's boundary.

A detailed route of a unit of 35,000 to 41,000 cells needs about 12 GB of
memory, and the whole ``bsw_l2`` up to 18 GB, so run them one at a time on a
machine of 23 GB.

The rows of every unit but ``bsw_net`` and ``bsw_l2`` are on the current RTL
and constraint (laid out at commit 81f9a88, whose logic the later commits
keep). The ``bsw_net`` row is on the current RTL and constraint, laid out
with the network's boundary registers of commit ba2a241. The worst setup
path of ``bsw_l1`` runs from the second lookup stage's resend decision
through the enables of the miss slot registers. The ``bsw_l2`` row was laid
out with the port delays taken from the ideal clock edge, on RTL before the
L2's intake buffer, and stopped after global route, so it gives the worst
setup slack at the slow corner from that stage's report
(``5_global_route.rpt``). The whole ``bsw_l2`` must be laid out alone and
needs about 18 GB, and it has not been run on the current RTL and
constraint. The wall times of the rows on the current constraint were 9 to
65 minutes with four threads, and the detailed routes of ``bsw_mshr``,
``bsw_l1`` and ``bsw_net`` held 13.8, 13.4 and 14.9 GB.

.. list-table:: Layout at 600 MHz (``make pnr``, ``make pnr-report``)
   :header-rows: 1
   :widths: 16 8 8 12 5 10 8 8 8 17

   * - Unit (``SYN_PARAMS``)
     - Cells
     - Area (µm²)
     - Routed nets
     - DRC
     - Setup, slow (ps)
     - Hold, slow (ps)
     - Setup, fast (ps)
     - Hold, fast (ps)
     - Result
   * - ``bsw_regs``
     - 6,668
     - 886
     - 6,705 of 6,705
     - 0
     - +270.6
     - +14.4
     - +724.7
     - +5.4
     - met
   * - ``bsw_mem``
     - 9,693
     - 1,304
     - 10,122 of 10,122
     - 0
     - +188.1
     - +41.1
     - +450.5
     - +7.2
     - met
   * - ``bsw_shoot``
     - 23,433
     - 3,174
     - 23,737 of 23,737
     - 0
     - +416.7
     - +39.4
     - +783.0
     - +6.8
     - met
   * - ``bsw_mshr``
     - 36,529
     - 5,013
     - 36,402 of 36,402
     - 0
     - +31.5
     - +54.0
     - +504.4
     - +2.2
     - met
   * - ``bsw_walk``
     - 40,438
     - 5,362
     - 40,395 of 40,395
     - 0
     - +55.0
     - +36.0
     - +588.5
     - +2.1
     - met
   * - ``bsw_l1`` (``ENTRIES 16``)
     - 42,996
     - 6,292
     - 42,680 of 42,680
     - 0
     - +0.7
     - +32.7
     - +601.6
     - +3.8
     - met
   * - ``bsw_net`` (``NUM_L1 8``)
     - 47,151
     - 6,527
     - 48,798 of 48,798
     - 0
     - -0.7
     - +39.9
     - +534.2
     - +7.6
     - missed
   * - ``bsw_pwc`` (``PWC_ENTRIES 16``)
     - 39,896
     - 6,071
     - 39,775 of 39,775
     - 0
     - +94.7
     - +46.4
     - +637.9
     - +5.8
     - met
   * - ``bsw_l2`` (``L2_WAYS 2 L2_CAM 4``)
     - 66,618
     -
     -
     -
     - -58.1 after global route
     -
     -
     -
     - stopped after global route

Laid out with the port delays from the ideal clock edge, ``bsw_pwc`` missed
setup by 3.1 ps on a path from the input ``pwc_install_key`` through the
install compare of the VS-stage node cache into its ``wr_match`` register,
which hold repair had padded with about 765 ps of hold buffers. With the
ports referenced to a flop of the unit, the same RTL met with +94.7 ps, so
the unit has no boundary register for the install key.

The worst path of the whole ``bsw_l2`` after global route runs from the
input ``mshr_free_count`` through the park wake count to the output
``miss_ready``, a path from input to output through logic. After clock tree
synthesis the worst was -101.0 ps, from the fill queue's read pointer to
``miss_ready``, whose flop sees about 470 ps of clock insertion delay in this
unit of four macros. ``miss_ready`` now comes from a flop in front of a
two-entry intake buffer (see "L2 TLB, MSHR and slice fence sequencing",
Intake), so both paths end at that flop. The unit has not been laid out
again.

On the current RTL and constraint, ``bsw_net`` reached -127.2 ps after
global route on the path from ``fence_next_seq`` through the 25-bit age
compares of every place into ``miss_aged``. The network now registers the
fence number and the aged flag of each place at its boundary (see "Cluster
units", Stamp age), and the run on that RTL finished with -0.7 ps, the only
violating endpoint. That path runs from the input ``l1_miss_valid`` through
a slice's round robin into a slice buffer register, and hold repair put a
hold buffer of about 120 ps on the input, because the same bit also reaches
a flop directly. A boundary register there would add a cycle to every miss
and break the 12-cycle target of an L1 miss that hits in the L2, so the miss
is listed under the README's known issues.
