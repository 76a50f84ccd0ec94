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
request passes through them, then the fence protocol that ties them together.
The design review table lists the faults found in the plan and where each fix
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
