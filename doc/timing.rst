Synthesis and timing
====================

We synthesize the slice for the ASAP7 reference flow at the slow corner and time it against the
single 2.6 ns clock. The whole slice is run as one block, and each large unit is also run alone so
that a unit can be timed before the top level is complete. The commands and the synthesis settings
are kept in ``tools/``, and the constraints in ``syn/``.

Setup
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Setting
   * - Corner
     - ASAP7 SS, RVT cells, NLDM tables, with the platform's own list of cells kept out of use
   * - Clock
     - ``clk_i``, 2600 ps, 50 ps uncertainty
   * - Build
     - Large (``rtl/fb_large.f``), and the whole slice also in the Small build (``rtl/fb_small.f``)
   * - Macros
     - ``fakeram_256x128``, ``fakeram7_256x32`` and ``fakeram7_64x256`` as black boxes, timed from
       their Liberty models
   * - Top constraints
     - ``syn/fb_home_slice.sdc``
   * - Unit constraints
     - ``syn/unit.sdc``
   * - Flop memories
     - at most 4,096 bits, as in the layout flow

Every unit is read from the same file list with the unit as top, so each run reads every file of
``rtl/fb_large.f`` and builds only what the top instantiates. The macro simulation models in
``rtl/macros/`` are never read. The macro Liberty files give times in ns and the standard cells in
ps. The standard cells are read first, so ps is the unit. In an earlier run of
``make synth-unit UNIT=fb_sf_pipe`` the required time at a macro chip enable was 2493 ps, which
leaves room for the 0.050 ns setup of the macro model read as 50 ps.

Port budgets
~~~~~~~~~~~~

At the top level every input except ``clk_i`` and ``rst_ni`` arrives 40 percent into the period, and
every output must be valid 40 percent of the period before the next edge. Minimum delays of 20 ps
(inputs) and -20 ps (outputs) are set for the hold checks of layout.

A unit alone gets the same 40 percent on each border, because its neighbours are unknown to the run.
The configuration outputs of ``fb_cfg`` (``cfg_i``, ``way_live_i``, ``way_alloc_i``,
``agent_snoopable_i`` and ``agent_evict_ok_i`` at the units) leave straight from registers, so they
arrive at 10 percent instead. A path that enters and leaves a unit without a register has only
20 percent of the period (470 ps after uncertainty) in a unit run. Such a path is judged by the
top-level run, where the real neighbours replace the budgets.

``rst_ni`` is a false path in both files. At the top it only feeds the reset synchronizer. Inside a
unit it stands for the synchronized reset, whose recovery timing is checked in layout after the
reset tree is buffered.

Reading the slack
~~~~~~~~~~~~~~~~~

The slack in the table is the synthesis estimate of the layout. It counts wire loads from a rough
placement, the clock tree latency, and the buffers that layout adds at the ports and on nets with
many loads. The make targets pass or fail on this figure. The netlist slack is the written netlist
timed with ideal clocks, wire loads by fan-out alone, and no buffering of wide nets. It is listed
because it shows where nets need repair in layout. It is the more pessimistic figure in every run
but ``fb_backinv``, by about 640 ps at the top.

Where a run misses the clock on its worst path, synthesis spends less on the other paths, so their
slack in that run understates them. We saw this on ``fb_tracker``, whose register paths miss by up
to 297 ps alone but meet by 75 ps or more inside the top-level run, with the same RTL.

Results
-------

The depth counts the cells on a path after the launching register or input buffer. Area includes
the macros. Registers are flip-flops, without the macros.

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 6 9 8 8 37

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - Slack (ps)
     - Netlist slack (ps)
     - Worst path (depth)
   * - ``fb_sf_pipe``
     - 51,428
     - 7,443
     - 68
     - 96,342
     - -200
     - -298
     - ``p4_entries_q`` to ``bi_req_o`` (34)
   * - ``fb_tracker``
     - 139,710
     - 15,533
     - 0
     - 19,296
     - -344
     - -735
     - ``admit_req_i`` to ``mem_rd_o`` (18)
   * - ``fb_snoop``
     - 80,574
     - 16,149
     - 0
     - 11,881
     - 75
     - -76
     - ``slot_outstanding_q`` to ``u_done_arb.mask_q`` (46)
   * - ``fb_mem_if``
     - 64,752
     - 12,951
     - 0
     - 9,134
     - 21
     - -228
     - ``u_wtable.u_queue.read_ptr_q`` to ``u_wtable.park_released_q`` (50)
   * - ``fb_databuf``
     - 71,131
     - 10,999
     - 4
     - 15,253
     - 64
     - -186
     - ``atom_wr_slot_i`` to ``mem_rd_ready_o`` (9)
   * - ``fb_req_ingress``
     - 16,704
     - 2,602
     - 0
     - 2,341
     - 15
     - -104
     - ``used_q`` to ``rsp_flit_o`` (28)
   * - ``fb_backinv``
     - 9,268
     - 2,201
     - 0
     - 1,502
     - 133
     - 322
     - ``stage_q`` to ``free_o`` (20)
   * - ``fb_cfg``
     - 6,198
     - 1,278
     - 0
     - 967
     - 6
     - -121
     - ``paddr_i`` to ``prdata_o`` (8)
   * - ``fb_atomic``
     - 30,383
     - 4,732
     - 0
     - 4,183
     - 16
     - -83
     - ``mon_update_i`` to ``mon_armed_o`` (21)
   * - ``fb_home_slice``
     - 485,820
     - 78,412
     - 140
     - 252,557
     - 14
     - -624
     - ``paddr_i`` to ``prdata_o`` (10)
   * - ``fb_home_slice``, Small build
     - 254,632
     - 44,916
     - 76
     - 132,995
     - 5
     - -374
     - ``paddr_i`` to ``prdata_o`` (9)

The unit rows were measured by ``make synth-unit UNIT=<unit>``, except ``fb_mem_if``, which was
measured by ``make synth-unit UNIT=fb_mem_if SYNTH_MEMORY_MAX_BITS=8192``. The ``fb_home_slice``
rows were measured by ``make synth SYNTH_MEMORY_MAX_BITS=8192``, with ``SYNTH_BUILD=small`` for the
Small build (file list ``rtl/fb_small.f``). Every other row is the Large build. The raised limit is
needed because the write table of ``fb_mem_if`` is over the flop memory limit in both builds (see
Open issues), and the plain ``make synth`` stops there.

At the top level the clock is met by 14 ps in the Large build and by 5 ps in the Small build. In
the Large build the worst register path runs from ``u_mem_if.u_ar_queue.read_ptr_q`` to
``u_mem_if.park_released_q`` (depth 64) with 75 ps to spare. The worst path of all is the APB read,
from ``paddr_i`` through the register read select of ``fb_cfg`` to ``prdata_o``. It is
combinational because ``pready_o`` is tied high, so it has the 20 percent left between the two port
budgets.

Failing paths
-------------

Two units miss 2.6 ns when run alone. Both meet inside the top-level run, so no path of the slice
fails today. The paths below are the ones that will break first when a neighbour adds logic on
the same border, and the designers can re-pipeline them from these descriptions.

``fb_sf_pipe``
~~~~~~~~~~~~~~

The worst path starts at the P4 entry registers (``p4_entries_q``, the corrected entries of the
set) and runs through the victim select of P4. The select takes a free way that may allocate
first, else the pseudo-LRU choice among non-busy UX ways, else among the other non-busy ways. The
chosen way then selects one of the 16 entries, whose line, state, owner and sharers leave as
``bi_req_o``. The same victim line leaves as ``victim_query_line_o`` for the tracker compare. The
path is 34 cells deep and is 200 ps late against the unit output budget.

The second group starts at ``mon_armed_i`` (the exclusive monitor answer from ``fb_atomic``, at P4)
and runs through the decision table without a register. It reaches ``bi_req_o`` 57 ps late, and
``p4_hit_q`` 40 ps late through the bypass that hands the P4 result to the operation behind it on
the same set. The P4 hit register ``p4_hit_q`` also reaches ``bi_req_o`` 57 ps late.

Register-to-register paths of the unit meet with 265 ps or more. Ways to gain time on the border
are:

- register the victim way at the end of P4 and form the back-invalidation request and the victim
  query from the P5 registers, where ``p5_victim_line_o`` is already registered. The victim
  compare then runs a cycle later, so the admission compare must also cover the request admitted
  in the cycle of the victim choice, to keep the admission and victim race closed.
- build the candidate masks (invalid, UX, non-busy) at P3, so that P4 keeps only the last pick

``fb_tracker``
~~~~~~~~~~~~~~

The worst path is the speculative read at admission. The line field of ``admit_req_i`` is
compared with the 96 tracker entries, the 16 back-invalidation lines and the victim lines of both
pipes. The
result (``admit_clear``) enables ``spec_fire``, which selects ``mem_rd_o`` between the speculative
read and the demand read register, and drives ``mem_rd_valid_o``. The path has 18 cells from input
to output and misses the unit budget by 344 ps. At the top level the path runs from the request
queue of ``fb_req_ingress`` into ``fb_mem_if`` and meets.

Three register paths miss inside the unit run:

- ``entry_q`` of an entry (the request opcode) through the atomic command select of ``fb_trk_out``
  to ``u_out.atom_dword_q``, 66 cells, -297 ps
- ``entry_q`` valid through the entry's issue request and the 96-input round-robin arbiter of the
  low-priority issue port to ``g_issue[1].u_lo_port.u_arb.mask_q``, -244 ps
- ``entry_q`` (the request opcode) through the 96-input arbiter of the response port to
  ``u_out.u_rsp_port.u_arb.mask_q``, -232 ps

These arbiters and selects take all 96 entries in one cycle. They meet inside the top-level run, as
noted above, so we do not count them as failures. If they fail in layout, the arbiter request
vectors can be registered a cycle earlier, or the 96 entries split into groups with a registered
winner per group.

Layout
------

The slice is laid out unit by unit, because at more than 480,000 cells (``make synth``) it is far past
the 40,000 cells up to which a block is laid out whole. Each unit is synthesized with
``syn/unit.sdc``, then placed, clock-tree synthesized and routed by the stock OpenROAD flow on ASAP7
from the one configuration ``syn/config.mk``, in its own folder ``build/pnr/<unit>``. The unit
constraints give every port a maximum and a minimum delay, so each unit border is timed for setup
and for hold. ``make pnr`` runs the nine units one after the other, and ``make pnr-unit UNIT=<unit>``
runs one.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Setting
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), RVT cells, NLDM tables
   * - Clock
     - ``clk_i``, 2600 ps, 50 ps uncertainty for setup and hold
   * - Floorplan
     - 45 % core utilization, placement density 0.55, 2 um halo around each macro
   * - Hold margin
     - 20 ps, repaired at every corner with no cap on the number of hold buffers
       (``syn/hold.tcl``)
   * - Parasitics
     - extracted from the routed design with the platform's rules, then timed at each corner
       (``syn/signoff.tcl``)

A unit passes when every net is routed, the router reports no DRC violation, the worst setup and
hold slack at WC and at BC are zero or more, and the routed netlist is proved equal to the RTL.
``make pnr`` prints one line per unit with these figures and fails if any unit misses one of them,
or if a report or one of its lines is missing.

Hold needs many buffers in every unit. An input arrives 20 ps after the clock edge at the port,
while the clock tree delays each register clock by about 75 ps at BC in a small unit, and the 50 ps
uncertainty applies to hold as well. Every input path and most short register paths are therefore
padded. In the runs of ``make pnr-unit`` the hold buffers were 24 to 37 percent of the routed cells
of a unit without macros. The flow's own hold repair stops at 20 percent added buffers, so
``syn/hold.tcl`` repairs hold once more after the clock tree without that limit.

The clock tree of ``fb_sf_pipe`` is the exception. Its 68 macros spread the die to about 470 um
square, and the tree is 8 to 16 levels deep, against 3 to 5 in the other units. The launch latency
of about 590 ps at WC is taken out of the output budget, which is timed from the ideal clock edge
at the port, and the input paths need far more hold padding (52,042 buffers on 53,019 synthesized
cells).

Equivalence
~~~~~~~~~~~

The routed netlist of each unit, without fillers and taps, is compared with the RTL of the unit,
with the SRAM macros compared at their pins. The check asks that every power-up state of the netlist
behaves as some power-up state of the RTL, with registers free to be merged or copied, and an X of
the RTL free to take any value. The intermediate netlists of synthesis guide the proof but are not
trusted. Only a proof passes. A difference, a time-out or an undecided run fails the unit.

Gate-level test
~~~~~~~~~~~~~~~

The whole-slice netlist of ``make synth`` runs ``top_rs_basic`` in the simulator with the ASAP7 cell
models and the macro models, with timing checks off. Every register starts at X. Besides the checks
of the test, ``dv/gate/fb_gate_checks.sv`` requires that the following outputs are known in every
cycle after reset is released, and a single X fails the test:

- the valid and credit outputs of the four agent channels
- ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_arvalid_o``, ``m_axi_bready_o`` and
  ``m_axi_rready_o``
- ``pready_o``, ``pslverr_o``, ``irq_o`` and ``way_drained_o``

The target is ``make gate-test``, which ``make pnr`` also runs.

Not checked in layout
~~~~~~~~~~~~~~~~~~~~~

- Recovery and removal of the reset. ``rst_ni`` is a false path in ``syn/unit.sdc``, so the buffered
  reset tree of a unit is not timed.
- Paths that cross units. The port budgets stand in for the neighbours, and the whole slice is
  timed only by ``make synth``.
- DRC and LVS beyond the router's own check. The platform has no sign-off deck for them.

Open issues
-----------

- ``make synth`` and ``make synth-unit UNIT=fb_mem_if`` stop before timing. The line array
  ``line_q`` of the write table (``rtl/fb_mem_wtable.sv``) holds 128 lines of 42 bits, which is
  5,376 bits. It is written at a run-time index without reset, so it is built as a flop memory, and
  that is over the 4,096-bit limit of synthesis and of the layout flow. The table is compared at
  every entry anyway, so it should be written as one register per entry (or reset as a whole) and
  not as a memory. Until then the figures above come from runs with the limit raised to 8,192 bits.
- The APB read path has 14 ps to spare at the top level (5 ps in the Small build). Registering
  ``prdata_o`` with one wait state on ``pready_o`` would remove it from the port budgets.

Not run
-------

- The units in the Small build. Only the whole slice was run in that build.
- Hold timing and the fast corner. Synthesis times setup at one corner only, and hold is a layout
  check.
- Layout (``make pnr``), equivalence of the netlist to the RTL, and simulation of the netlist.
