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
ps. The standard cells are read first, so ps is the unit. In the run of
``make synth-unit UNIT=fb_sf_pipe`` listed under Results, the required time at a macro chip enable is
2492 ps, which leaves room for the 0.050 ns setup of the macro model read as 50 ps.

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
unit it stands for the synchronized reset. Its recovery and removal timing is not checked in
synthesis, nor in the unit layouts (see Layout).

Reading the slack
~~~~~~~~~~~~~~~~~

The slack in the table is the synthesis estimate of the layout. It counts wire loads from a rough
placement, the clock tree latency, and the buffers that layout adds at the ports and on nets with
many loads. The make targets pass or fail on this figure. The netlist slack is the written netlist
timed with ideal clocks, wire loads by fan-out alone, and no buffering of wide nets. It is listed
because it shows where nets need repair in layout. It is the more pessimistic figure in every run
but ``fb_mem_if``, by 450 ps at the top in the Large build.

Synthesis uses spare time to save area, so a run that meets usually ends a few tens of ps above
zero. A small slack alone does not show that a path is near the limit of its logic. The figures
also move with small changes to the RTL. Adding three outputs to ``fb_tracker`` between
``86f37b3`` and ``6ab8750`` took its unit slack from 32 ps to 0 ps, on a different worst path.

Where a run misses the clock on its worst path, synthesis spends less on the other paths, so their
slack in that run understates them. We saw this on an earlier version of ``fb_tracker``, whose
register paths missed by up to 297 ps alone but met by 75 ps or more inside the top-level run, with
the same RTL.

Results
-------

Every run below was made with ``JOBS=3`` and the default flop memory limit of 4,096 bits, and
every one met the clock. The write table of ``fb_mem_if`` holds each line in its own register, so
no run needs a raised limit. The depth counts the cells on a path after the launching register or
input buffer. Area includes the macros. Registers are flip-flops, without the macros.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 8 5 8 7 8 26

   * - Make target
     - Commit
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - Slack (ps)
     - Netlist slack (ps)
     - Worst path (depth)
   * - ``make synth-unit UNIT=fb_sf_pipe``
     - ``6ab8750``
     - 52,056
     - 7,501
     - 68
     - 96,440
     - 21
     - -121
     - ``p4_entries_q`` to ``sweep_result_complete_o`` (22)
   * - ``make synth-unit UNIT=fb_tracker``
     - ``6ab8750``
     - 149,175
     - 16,821
     - 0
     - 20,551
     - 0
     - -133
     - ``p5_victim_line_i`` to ``pipe_lo_valid_o`` (7)
   * - ``make synth-unit UNIT=fb_snoop``
     - ``6ab8750``
     - 81,761
     - 16,151
     - 0
     - 11,958
     - 49
     - -27
     - ``slot_outstanding_q`` to ``u_done_arb.mask_q`` (47)
   * - ``make synth-unit UNIT=fb_mem_if``
     - ``6ab8750``
     - 64,985
     - 13,130
     - 0
     - 9,210
     - 73
     - 138
     - ``park_slot_q`` to ``rd_done_valid_o`` (23)
   * - ``make synth-unit UNIT=fb_databuf``
     - ``6ab8750``
     - 72,914
     - 11,591
     - 4
     - 15,582
     - 33
     - -193
     - ``mem_rd_beat_i`` to ``w_stage_strb_q`` (19)
   * - ``make synth-unit UNIT=fb_req_ingress``
     - ``6ab8750``
     - 38,004
     - 5,752
     - 0
     - 5,364
     - 50
     - -255
     - ``u_port_queue.read_ptr_q`` to ``rsp_flit_o`` (24)
   * - ``make synth-unit UNIT=fb_backinv``
     - ``6ab8750``
     - 9,314
     - 2,201
     - 0
     - 1,510
     - 415
     - 279
     - ``req_valid_i`` to ``stage_q`` (10)
   * - ``make synth-unit UNIT=fb_cfg``
     - ``6ab8750``
     - 6,717
     - 1,379
     - 0
     - 1,034
     - 45
     - -96
     - ``ecc_corrected_i`` to ``ecc_count_q`` (30)
   * - ``make synth-unit UNIT=fb_atomic``
     - ``6ab8750``
     - 32,199
     - 5,036
     - 0
     - 4,468
     - 31
     - -53
     - ``alu_op_q`` to ``result_flit_q`` (41)
   * - ``make synth`` (``fb_home_slice``, Large build)
     - ``6ab8750``
     - 529,502
     - 84,575
     - 140
     - 259,023
     - 109
     - -341
     - ``g_pipe[0].u_sf_pipe.p4_hit_q`` to ``u_atomic.mon_armed_o`` (41)
   * - ``make synth SYNTH_BUILD=small`` (``fb_home_slice``, Small build)
     - ``6ab8750``
     - 272,273
     - 47,590
     - 76
     - 135,526
     - 18
     - -343
     - ``u_atomic.alu_op_q`` to ``u_atomic.result_flit_q`` (53)

The worst path of a unit run often has a port at one end, where the budget stands in for the
neighbour. The same runs give the worst path between two registers of the run as follows.

.. list-table::
   :header-rows: 1
   :widths: 36 10 44 10

   * - Make target
     - Commit
     - Worst register path (depth)
     - Slack (ps)
   * - ``make synth-unit UNIT=fb_sf_pipe``
     - ``6ab8750``
     - ``p4_entries_q`` to ``p4_hit_q`` (41)
     - 73
   * - ``make synth-unit UNIT=fb_tracker``
     - ``6ab8750``
     - ``g_issue[1].u_hi_port.valid_q`` to ``g_entry[48].u_entry.wants_q`` (29)
     - 95
   * - ``make synth-unit UNIT=fb_snoop``
     - ``6ab8750``
     - ``slot_outstanding_q`` to ``u_done_arb.mask_q`` (47)
     - 49
   * - ``make synth-unit UNIT=fb_mem_if``
     - ``6ab8750``
     - ``park_slot_q`` to ``head_line_q`` (43)
     - 84
   * - ``make synth-unit UNIT=fb_databuf``
     - ``6ab8750``
     - ``u_in_fifo.read_ptr_q`` to ``be_mask_q`` (43)
     - 65
   * - ``make synth-unit UNIT=fb_req_ingress``
     - ``6ab8750``
     - ``u_port_queue.read_ptr_q`` to ``reserved_q`` (39)
     - 141
   * - ``make synth-unit UNIT=fb_backinv``
     - ``6ab8750``
     - ``stage_q`` to ``u_release_arb.mask_q`` (23)
     - 1,024
   * - ``make synth-unit UNIT=fb_cfg``
     - ``6ab8750``
     - ``u_offline.report_q`` to ``err_log_q`` (57)
     - 105
   * - ``make synth-unit UNIT=fb_atomic``
     - ``6ab8750``
     - ``alu_op_q`` to ``result_flit_q`` (41)
     - 31

At the top level the clock is met by 109 ps in the Large build and by 18 ps in the Small build,
and the worst path of each build runs between two registers. In the Large build it starts at the P4
hit register of SF pipe 0 and ends at the exclusive monitor of ``fb_atomic``
(``u_atomic.mon_armed_o``). The next paths run from the data buffer's input queue to
``u_databuf.r_valid_q`` (124 ps) and inside the write table of ``fb_mem_if`` to
``park_released_q`` (126 ps). In the Small build the worst path is the atomic ALU, from
``u_atomic.alu_op_q`` to the result flit register, and the four worst register paths of that build
all end in that register.

The APB read now leaves ``fb_cfg`` from a register, with one wait state on ``pready_o``, so it no
longer runs between the two port budgets. It is not among the worst paths of either build, and the
estimate of neither build lists a path from an input port to an output port.

Failing paths
-------------

No unit run and no top-level run misses 2.6 ns, so no path is listed here. The paths that failed
in the earlier unit runs of ``fb_sf_pipe`` and ``fb_tracker`` are gone:

- ``fb_sf_pipe`` builds the victim candidate masks at P3 and registers the back-invalidation
  request at the end of P4. ``bi_req_o`` and ``victim_query_line_o`` now leave from that register
  at P5. The monitor answer ``mon_armed_i`` arrives at P3 and is registered into P4, so it no
  longer runs through the P4 decision table.
- ``fb_tracker`` registers the speculative read at admission and offers it to the memory interface
  in the next cycle, so ``admit_req_i`` no longer reaches ``mem_rd_o``. The register paths through
  the 96-input arbiters and the atomic command select now meet, and the worst register path of the
  unit has 95 ps.

The paths with the least margin are these. They are where a change will show first.

- ``fb_tracker`` alone meets by less than 1 ps on ``p5_victim_line_i`` to ``pipe_lo_valid_o``
  (7 cells). This is the withdrawal of a lookup whose line is in its pipe's P5 victim register,
  which compares the victim line with the held request of the issue port. The path enters and
  leaves the unit without a register, so the unit run gives it only the 470 ps between the two
  budgets. At the top it starts at the back-invalidation register of the SF pipe, and it is not
  among the worst paths of ``make synth``.
- The atomic ALU of ``fb_atomic`` (``alu_op_q`` to ``result_flit_q``) has 31 ps alone and 18 ps in
  the Small build, at depths of 41 and 53 cells.
- ``fb_sf_pipe`` alone has 21 ps from the P4 entries to ``sweep_result_complete_o`` (22 cells).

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
     - 45 % core utilization (65 % for ``fb_sf_pipe``), placement density 0.55, 2 um halo around
       each macro
   * - Setup margin
     - 30 ps, from the second run of ``fb_databuf`` on (commit ``f138727``). Earlier runs had none.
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
padded. In the last run of each unit by ``make pnr-unit`` the hold buffers were 15 to 36 percent of
the routed cells of a unit without macros, and about 40 percent in the two units with macros. The flow's own hold repair stops at 20 percent added buffers, so
``syn/hold.tcl`` repairs hold once more after the clock tree without that limit.

The clock tree of ``fb_sf_pipe`` is the exception. With its 68 macros the tree is 15 or 16 levels
deep, against 3 to 7 in the other units, with a latency of about 360 to 610 ps at WC. The core at
65 % instead of 45 % shrank the die from 470 to 391 um square but left the tree as deep, so the
depth does not come from the die size alone. The launch latency is taken out of the output budget,
which is timed from the ideal clock edge at the port, and the inputs need far more hold padding.
That padding lands on paths that run from an input straight to an output. Both runs of the unit
miss setup at WC, and the second misses on ``peer_bi_valid_i`` to ``sweep_result_complete_o``, a
path without a register, which carries four hold buffers.

``fb_databuf`` also misses after two attempts. The first run missed setup at WC by 10.8 ps at a
macro address pin, with 225 ps of skew between the registers and the macros. The setup margin was
then raised to 30 ps. The second run met timing at both corners but was left with two router DRC
violations (end-of-line keep-out on M4 between two signal nets).

Results of layout
~~~~~~~~~~~~~~~~~

The table gives the last run of each unit, one line per unit as ``make pnr`` prints it. Each run was made
by ``make pnr-unit UNIT=<unit>`` (its layout and check steps), some of them side by side, and a single
``make pnr`` over all nine units was not run end to end. Every unit was laid out from the RTL of
``6ab8750``, which the later commits leave unchanged, except ``fb_mem_if`` (``b07dcd8``), whose files
are the same. The 30 ps setup margin came in at ``f138727``, so the runs of ``fb_mem_if``, ``fb_snoop`` and
``fb_sf_pipe`` were made without it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis cells
     - Hold buffers
     - Routed cells
     - Area (um²)
     - Macros
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted
     - Equivalence
     - Verdict
     - Commit
   * - ``fb_backinv``
     - 9,314
     - 6,352
     - 17,910
     - 2,236
     - 0
     - +569.0
     - +1,044.1
     - +94.4
     - +19.2
     - 0
     - 0
     - equal
     - met
     - ``eb5111f``
   * - ``fb_cfg``
     - 6,717
     - 3,715
     - 12,089
     - 1,466
     - 0
     - +76.9
     - +834.5
     - +92.8
     - +16.9
     - 0
     - 0
     - equal
     - met
     - ``eb5111f``
   * - ``fb_req_ingress``
     - 38,004
     - 7,504
     - 50,133
     - 6,366
     - 0
     - +121.1
     - +309.8
     - +95.3
     - +19.1
     - 0
     - 0
     - equal
     - met
     - ``eb5111f``
   * - ``fb_atomic``
     - 32,199
     - 12,769
     - 48,070
     - 5,881
     - 0
     - +154.2
     - +875.2
     - +94.2
     - +18.0
     - 0
     - 0
     - equal
     - met
     - ``eb5111f``
   * - ``fb_mem_if``
     - 64,985
     - 38,568
     - 109,649
     - 13,155
     - 0
     - +65.2
     - +284.5
     - +96.8
     - +17.8
     - 0
     - 0
     - equal
     - met
     - ``b07dcd8``
   * - ``fb_databuf``
     - 72,914
     - 54,380
     - 135,291
     - 21,031
     - 4
     - +44.0
     - +261.7
     - +37.0
     - +16.9
     - 2
     - 0
     - equal
     - missed
     - ``225d323``
   * - ``fb_snoop``
     - 81,761
     - 43,215
     - 135,312
     - 16,584
     - 0
     - +252.0
     - +933.4
     - +93.4
     - +16.5
     - 0
     - 0
     - equal
     - met
     - ``6ab8750``
   * - ``fb_sf_pipe``
     - 52,056
     - 43,891
     - 104,821
     - 102,679
     - 68
     - -390.8
     - +36.5
     - +1.4
     - -4.3
     - 0
     - 0
     - equal
     - missed
     - ``4b0e496``
   * - ``fb_tracker``
     - 149,175
     - 46,963
     - 229,551
     - 26,857
     - 0
     - +52.7
     - +273.9
     - +93.5
     - +19.0
     - 0
     - 0
     - equal
     - met
     - ``3920ebd``

``fb_sf_pipe`` and ``fb_databuf`` miss after two attempts each. The first run of ``fb_sf_pipe``, on an
earlier RTL, missed setup at WC by 333.5 ps at ``bi_req_o`` and hold at BC by 0.9 ps. The first run of
``fb_databuf``, without the setup margin, missed setup at WC by 10.8 ps at a macro address pin with no
DRC violation, and the second met timing but ended with two router DRC violations (end-of-line
keep-out on M4).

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

The target is ``make gate-test``, which ``make pnr`` also runs. ``GATE_TEST=<test>`` picks another test
of ``dv/tests/top_tests.txt``.

Not checked in layout
~~~~~~~~~~~~~~~~~~~~~

- Recovery and removal of the reset. ``rst_ni`` is a false path in ``syn/unit.sdc``, so the buffered
  reset tree of a unit is not timed.
- Paths that cross units. The port budgets stand in for the neighbours, and the whole slice is
  timed only by ``make synth``.
- DRC and LVS beyond the router's own check. The platform has no sign-off deck for them.

Open issues
-----------

- The netlist slack of the whole slice is -341 ps in the Large build and -343 ps in the Small
  build. In the Large build the worst netlist path runs from the REQ port queue of
  ``fb_req_ingress`` (``u_req_ingress.u_port_queue.read_ptr_q``) into the tracker entries
  (``u_tracker.g_entry[38].u_entry.wants_q``). In the Small build it runs from ``paddr_i`` into the
  agent masks of ``fb_cfg`` (``u_cfg.snoopable_q``). The estimate assumes that layout buffers the
  wide nets of these paths. The slice is laid out unit by unit, and a path
  that crosses two units is timed as a whole only by ``make synth``, so the buffered path from
  ``fb_req_ingress`` into ``fb_tracker`` is never timed.

Not run
-------

- The units in the Small build. Only the whole slice was run in that build.
- Hold timing and the fast corner. Synthesis times setup at the slow corner only, and hold is left
  to layout.
- Recovery and removal of the reset, which is a false path in both constraint files.
- Equivalence of the synthesized netlists with the RTL. The checks on the routed units and the
  gate-level test of the whole slice are described under Layout.
- Repeats of most runs. Each figure comes from one run, and only two unit runs were repeated.
  ``make synth-unit UNIT=fb_tracker`` gave the same figures a second time on ``6ab8750``, and
  ``make synth-unit UNIT=fb_sf_pipe`` gave the same figures on ``86f37b3``, where the RTL of the
  unit was the same.
