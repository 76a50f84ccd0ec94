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
and last the timing of the paths that cross a unit from input to output. The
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
     - Shared widths, encodings and message layouts (``bsw_defs.vh``) and
       unit-local layouts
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
L2 macros count as registers. The figures below are after synthesis at the
slow corner, with an ideal clock and no wire delay. Every unit was taken at
its full size, ``bsw_l1`` at ``ENTRIES 32`` and ``ENTRIES 48``. The RTL is
that of commit 85bb98c, except ``bsw_mshr`` and ``bsw_walk``, which were
timed on commits 1325934 and e80d315 with the boundary registers of the MSHR
lookup, of the MSHR fill to the L2 and of the slice fence events (``make
synth SYN_TOP=bsw_mshr``, ``make synth SYN_TOP=bsw_walk SYN_PARAMS="NUM_WALK
4"`` and ``make sta`` of each).
The walk unit has not changed since commit e80d315.

On commit 85bb98c the L2 also had a path from ``mshr_free_count`` to
``miss_ready`` (+268.8 ps, 9 levels). Since commit ff6569b ``miss_ready`` is
a flop in front of the intake buffer, and that path ends at the flop. The
whole ``bsw_l2`` at ``L2_WAYS 2 L2_CAM 4`` was timed again on that RTL
(``make synth SYN_TOP=bsw_l2 SYN_PARAMS="L2_WAYS 2 L2_CAM 4"``, then ``make
sta``). Its only paths from an input to an output are ``fill_ready`` to
``mshr_rsp_ready`` (+391.3 ps, 6 levels), ``mshr_rsp_valid`` to
``mshr_rsp_ready`` (+426.8 ps, 5 levels) and ``mshr_alloc_ready`` to
``mshr_alloc_valid`` (+552.5 ps, 3 levels). The full-size rows of the L2
below are from commit 85bb98c.

.. list-table:: Paths from an input to an output, slow corner
   :header-rows: 1
   :widths: 14 22 22 10 14 18

   * - Unit
     - Start port
     - End port
     - Levels
     - Slack (ps)
     - RTL
   * - ``bsw_mem``
     - ``mem_req_valid``
     - ``mem_req_ready``
     - 7
     - +358.8
     - 85bb98c
   * - ``bsw_l2``
     - ``fill_ready``
     - ``mshr_rsp_ready``
     - 6
     - +379.3
     - 85bb98c
   * - ``bsw_l2``
     - ``mshr_rsp_valid``
     - ``mshr_rsp_ready``
     - 6
     - +385.8
     - 85bb98c
   * - ``bsw_l2``
     - ``mshr_alloc_ready``
     - ``mshr_alloc_valid``
     - 1
     - +585.2
     - 85bb98c
   * - ``bsw_mshr``
     - ``mshr_fill_ready``
     - ``walk_rsp_ready``
     - 1
     - +591.7
     - 1325934
   * - ``bsw_mem``
     - ``m_axi_arready``
     - ``cnt_walk_read``
     - 1
     - +594.7
     - 85bb98c
   * - ``bsw_mem``
     - ``m_axi_awready``
     - ``cnt_ac_issue``
     - 1
     - +594.7
     - 85bb98c

``bsw_regs``, ``bsw_shoot``, ``bsw_pwc``, ``bsw_net``, ``bsw_walk`` and
``bsw_l1`` at both sizes have no path from an input to an output. The paths
that remain are ready and valid handshakes between the slice's own units and
the memory port's counter pulses on the AR and AW handshakes. No path misses setup or
comes within 50 ps of it. Note that on the RTL of commit 85bb98c, before the
walk result was registered, ``bsw_walk`` (28,910 cells) had +8.5 ps in 12
levels from ``sf_msg`` through an engine's cover compare to ``walk_rsp_msg``
and +58.2 ps in 12 levels from ``sf_msg`` to ``mem_req_abandon``. That walk
path reached -113.7 ps after global route, so wires can take about 120 ps
from a long path.

The MSHR shows its fill to the L2 from a register (see "L2 TLB, MSHR and
slice fence sequencing", Fills). Before that, its path from ``walk_rsp_msg``
through the miss select to ``mshr_fill_miss`` had +133.5 ps in 11 levels
after synthesis and missed setup by 34.5 ps after detailed route, and the
path from ``walk_rsp_valid`` to ``mshr_fill_valid`` had +22.8 ps after that
route. The only path through ``bsw_mshr`` now is the one from
``mshr_fill_ready`` to ``walk_rsp_ready``. The miss select ends at the fill
register with +503.5 ps. The worst path that starts at an MSHR input runs
from the index bits of ``walk_rsp_msg`` through the waiter mask and the next
free pointer into ``free_ptr``, with +428.3 ps in 15 levels. It is the worst
setup path of the unit and must be checked after the next route.

.. list-table:: Cells and worst register-to-register path, slow corner
   :header-rows: 1
   :widths: 30 20 20 15 15

   * - Unit (``SYN_PARAMS``)
     - Cells
     - Slack (ps)
     - Levels
     - RTL
   * - ``bsw_regs``
     - 5,342
     - +997.5
     - 9
     - 85bb98c
   * - ``bsw_mem``
     - 8,381
     - +975.6
     - 12
     - 85bb98c
   * - ``bsw_shoot``
     - 19,838
     - +937.6
     - 11
     - 85bb98c
   * - ``bsw_walk``
     - 28,789
     - +858.5
     - 14
     - e80d315
   * - ``bsw_mshr``
     - 32,915
     - +451.2
     - 24
     - 1325934
   * - ``bsw_l1`` (``ENTRIES 32``)
     - 46,839
     - +495.4
     - 20
     - 85bb98c
   * - ``bsw_net``
     - 55,323
     - +721.2
     - 16
     - 85bb98c
   * - ``bsw_l1`` (``ENTRIES 48``)
     - 59,179
     - +439.9
     - 19
     - 85bb98c
   * - ``bsw_pwc``
     - 68,314
     - +796.0
     - 14
     - 85bb98c
   * - ``bsw_l2``
     - 204,089
     - +619.3
     - 17
     - 85bb98c
