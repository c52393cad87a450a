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
     - Large (``rtl/fb_large.f``) by default, Small (``rtl/fb_small.f``) with
       ``SYNTH_BUILD=small``, for the whole slice and for the units
   * - Macros
     - ``fakeram_256x128``, ``fakeram7_256x32`` and ``fakeram7_64x256`` as black boxes, timed from
       their Liberty models
   * - Top constraints
     - ``syn/fb_home_slice.sdc``
   * - Unit constraints
     - ``syn/unit.sdc``
   * - Flop memories
     - at most 4,096 bits, as in the layout flow

Every unit is read from the file list of its build with the unit as top, so each run reads every
file of the list and builds only what the top instantiates. ``make synth-unit UNIT=<unit>`` runs
one unit and ``make synth-units`` all nine, into ``build/synth/unit/<build>/<unit>``, and both take
``SYNTH_BUILD=small`` for the Small build. A unit run fails if it misses the clock, if it has a path
from an input to an output without a register (listed in its summary and in ``through.txt``), or,
for the four units of the registered-output check (see Port budgets), if that check finds a fault or
leaves no result in the summary. The same check stops the layout run of such a unit before the
router starts. The macro simulation models in
``rtl/macros/`` are never read. The macro Liberty files give times in ns and the standard cells in
ps. The standard cells are read first, so ps is the unit. Every pin of an SF macro is driven from a
register with only buffers on the way, so the macro setup of 0.050 ns, read as 50 ps, meets a whole
cycle less the register's own delay.

Port budgets
~~~~~~~~~~~~

At the top level every input except ``clk_i`` and ``rst_ni`` arrives 40 percent into the period, and
every output must be valid 40 percent of the period before the next edge. Minimum delays of 20 ps
(inputs) and -20 ps (outputs) are set for the hold checks of layout.

The slice is laid out unit by unit, so the unit budgets are the only timing that a path between two
units gets after layout. The budgets of the two sides of a border must therefore add up to at least
110 percent of the period: the period, and a 10 percent margin for the wire between the units. By
default every unit port gets 55 percent as input or output delay, which leaves each side 45 percent
(1170 ps, 1120 ps after uncertainty). The minimum delays are 20 ps and -20 ps, as at the top. A path
that enters and leaves a unit without a register cannot meet both budgets, so every such path must be
registered. The unit runs of synthesis list these paths and fail on any of them.

A unit port that is wired straight to a port of ``fb_home_slice`` takes the slice budgets instead
(40 percent, minimum 20 ps and -20 ps), because the fabric, not a unit, is on the other side. These
ports are named per unit in ``syn/unit.sdc``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Ports with the slice budgets
   * - ``fb_cfg``
     - APB (``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``,
       ``pprot_i``, ``prdata_o``, ``pready_o``, ``pslverr_o``), ``irq_o``, ``way_drained_o``,
       ``way_power_good_i``, ``link_remote_ready_i`` (``link_ready_i`` of the slice)
   * - ``fb_req_ingress``
     - ``req_valid_i``, ``req_flit_i``, ``req_credit_o``
   * - ``fb_tracker``
     - ``rsp_valid_o``, ``rsp_flit_o``, ``rsp_credit_i`` (the RSP out channel)
   * - ``fb_snoop``
     - ``snp_valid_o``, ``snp_flit_o``, ``snp_credit_i``, ``rsp_valid_i``, ``rsp_flit_i``,
       ``rsp_credit_o`` (the SNP channel and the RSP in channel)
   * - ``fb_mem_if``
     - every ``m_axi_*`` port
   * - ``fb_databuf``
     - ``dat_in_valid_i``, ``dat_in_flit_i``, ``dat_in_credit_o``, ``dat_out_valid_o``,
       ``dat_out_flit_o``, ``dat_out_credit_i``, ``link_out_credit_i`` (``ldat_out_credit_i`` of
       the slice)
   * - ``fb_link``
     - the link port: ``lreq_valid_o``, ``lreq_flit_o``, ``lreq_credit_i``, ``lsnp_valid_i``,
       ``lsnp_flit_i``, ``lsnp_credit_o``, ``lrsp_out_valid_o``, ``lrsp_out_flit_o``,
       ``lrsp_out_credit_i``, ``lrsp_in_valid_i``, ``lrsp_in_flit_i``, ``lrsp_in_credit_o``,
       ``ldat_out_valid_o``, ``ldat_out_flit_o``, ``ldat_out_credit_i``, ``ldat_in_valid_i``,
       ``ldat_in_flit_i``, ``ldat_in_credit_o``, ``link_ready_o``, ``link_ready_i``

``fb_sf_pipe``, ``fb_backinv`` and ``fb_atomic`` have no slice port. ``link_ready_o`` of
``fb_link`` also feeds ``link_ready_i`` of ``fb_cfg``, which keeps the default 55 percent, so that
border adds up to 95 percent only. It holds because ``link_ready_o`` is the output of a register of
``fb_link`` (read in the RTL), and no netlist check confirms this.

Some borders have other figures, each named in ``syn/unit.sdc`` with its partner. ``fb_cfg`` drives
the configuration and the way and agent masks from registers, so its outputs get 80 percent and the
inputs that read them 30 percent, which again adds up to 110 percent. ``fb_req_ingress`` drives the
admitted request (``admit_req_o``) straight from the register at the head of its queue, and
``fb_tracker`` writes it into every free entry, a fan-out of 96 in the Large build. The first
layout of ``fb_tracker`` missed setup at WC by 71.4 ps from ``admit_req_i`` into an entry with the
default 55 percent, so this border also takes 80 percent at the ingress and 30 percent at the
tracker. ``fb_sf_pipe`` reads the same request in the same cycle for its P0 choice and takes the
30 percent too.

Every other input of the P0 choice of ``fb_sf_pipe`` either leaves a register of its driving unit,
and then forms a pair of the same kind, or is captured at the pipe's border. The tracker's free
flag and the slot of the next admitted request (``free_o``, ``alloc_slot_o``) and the sweep
operations of ``fb_backinv`` (``sweep_valid_o``, ``sweep_op_o``) leave registers. The operations
of the tracker's two issue ports leave its arbiters through logic and are captured in the pipe's
hold registers, one cycle ahead of their P0 (see the architecture notes, SF pipe). The admitted
request's valid (``admit_valid_o``) comes from the admission logic of the ingress, not from a
register, and capturing it would cost the cycle that the 8-cycle latency does not have. It keeps
the default 55 percent, and the pipe makes its choice without it and lets the valid select only at
the end, in front of the PA registers and the macro pin registers.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45 15

   * - Output
     - Output delay
     - Inputs of the reading units
     - Input delay
   * - ``cfg_o`` (``fb_cfg``)
     - 80 %
     - ``cfg_i`` (``fb_req_ingress``, ``fb_tracker``, ``fb_sf_pipe``, ``fb_backinv``,
       ``fb_atomic``)
     - 30 %
   * - ``way_live_o``, ``way_alloc_o`` (``fb_cfg``)
     - 80 %
     - ``way_live_i``, ``way_alloc_i`` (``fb_sf_pipe``)
     - 30 %
   * - ``agent_snoopable_o`` (``fb_cfg``)
     - 80 %
     - ``agent_snoopable_i`` (``fb_snoop``)
     - 30 %
   * - ``agent_evict_ok_o`` (``fb_cfg``)
     - 80 %
     - ``agent_evict_ok_i`` (``fb_req_ingress``)
     - 30 %
   * - ``admit_req_o`` (``fb_req_ingress``)
     - 80 %
     - ``admit_req_i`` (``fb_tracker``, ``fb_sf_pipe``)
     - 30 %
   * - ``free_o`` (``fb_tracker``)
     - 80 %
     - ``admit_free_i`` (``fb_sf_pipe``), ``trk_free_i`` (``fb_req_ingress``)
     - 30 %
   * - ``alloc_slot_o`` (``fb_tracker``)
     - 80 %
     - ``admit_slot_i`` (``fb_sf_pipe``)
     - 30 %
   * - ``sweep_valid_o``, ``sweep_op_o`` (``fb_backinv``)
     - 80 %
     - ``sweep_valid_i``, ``sweep_op_i`` (``fb_sf_pipe``)
     - 30 %
   * - ``line_o`` (``fb_backinv``)
     - 80 %
     - ``bi_line_i`` (``fb_tracker``)
     - 30 %
   * - ``admit_mark_o``, ``rsp_valid_o``, ``rsp_flit_o`` (``fb_req_ingress``)
     - 80 %
     - ``admit_mark_i``, ``ing_rsp_valid_i``, ``ing_rsp_flit_i`` (``fb_tracker``)
     - 30 %
   * - ``reserve_raise_o`` (``fb_req_ingress``)
     - 80 %
     - ``reserve_raise_i`` (``fb_cfg``)
     - 30 %

Such a pair holds only while every bit of the outputs leaves a register with at most one buffer on
the way. The ASAP7 registers with reset have only an inverted output, so the inverter that restores
the polarity is allowed too. ``syn/registered_outputs.tcl`` checks this on the netlist of every unit
run of ``fb_cfg``, ``fb_req_ingress``, ``fb_tracker`` and ``fb_backinv``, and the run fails on a bit
that breaks it. In ``make synth-units`` of both builds on ``f19e5b3`` every bit of the four units
passes. The 8 bits of ``fb_tracker`` in the Large build (``free_o`` and the 7 bits of
``alloc_slot_o``) and the 424 bits of ``fb_backinv`` (270 in the Small build) are checked, and 176
bits of the sweep operations (166 in the Small build) are constants, the fields that a sweep
operation does not use. In the Small build one bit of ``alloc_slot_o`` is a constant. On the RTL of
the first pair (``make synth-unit UNIT=fb_cfg`` in both builds) every bit passes. Each bit leaves its register through
one inverter. The bits of ``agent_evict_ok_o`` (64 in the Large build, 16 in the Small build) pass
one buffer after it, because synthesis shares their registers with those of ``agent_snoopable_o``,
which always hold the same value. In the Small build four bits of ``cfg_o`` (bits 11, 18, 25 and
32) are constants with no timed path.

The pair was first split 85 percent for the outputs and 25 percent for the inputs. That left the
outputs 340 ps after the clock edge, of which the synthesis estimate of
the Large build spent about 184 ps on the clock tree, 126 ps on the register and 35 ps on the
inverter, so ``make synth-unit UNIT=fb_cfg`` missed by 5 ps on a path of one cell. The split is now
80 and 30 percent, which still adds up to 110 percent and leaves the reading units 70 percent.

Unit-border clock
~~~~~~~~~~~~~~~~~

In the slice the register on the far side of a unit border hangs on the same balanced clock tree as
the unit's own registers. A border timed from the ideal clock edge at the port charges every output
with the unit's insertion delay and pads every input for hold by as much. In ``fb_sf_pipe``, whose
tree over 68 macros put its registers 300 to 600 ps behind the edge, that took more hold buffers
than logic cells (72,283 against 62,933 in the Large release run) and cost setup on the input paths
that the padding shared, and neither cost exists in the slice.

Every unit-border port, which is every port of ``syn/unit.sdc`` but the slice ports and the clock,
``rst_ni`` included, is therefore timed against the virtual clock ``clk_border``, with the same
period and the same 50 ps uncertainty as ``clk``. Its uncertainty also holds for the outputs, which it
captures. The budgets are unchanged. Synthesis sees the virtual clock without latency. After clock
tree synthesis the layout times each border port as if the far register were clocked at the
smallest and the largest clock latency of the unit's own registers at that corner: an input's latest
arrival and an output's hold requirement from the largest, an input's earliest arrival and an
output's setup requirement from the smallest. Every clock pin of a flip-flop or an SF macro counts.
The slice ports keep the ideal edge of ``clk``.

A virtual clock has one source latency in a timing mode, and both corners are timed in one mode in
the layout flow. The router's own command for virtual clocks takes the earliest latency of BC and the
latest of WC for both corners, and a latency set apart for early and late paths is read with a single
early and late value as well (``tools/README.rst``). Either would take the BC latency from the
setup of the outputs at WC and pad the outputs for hold at BC. The layout therefore moves each border
delay from ``clk_border`` onto ``clk`` with a reference pin, once at the register clock pin of the
smallest latency and once at that of the largest, for each corner. A delay with a reference pin
counts from the arrival of the clock at that pin, at each corner and for early and late paths apart,
and where two such delays of one kind meet on a port the worse holds. Each corner thus takes its own
smallest and largest latency. ``syn/hold.tcl`` does this after the clock tree is built, before the
repair of that step, which the flow's own clock tree step no longer runs, and ``syn/signoff.tcl``
does it once more on the routed tree before the figures are taken. Both write the latencies and the
pins to ``border_clock.rpt`` in the unit's reports folder. The figures of Results of make pnr come from
the second of these.

Reset
~~~~~

``rst_ni`` only feeds the reset synchronizer at the top, and is a false path in
``syn/fb_home_slice.sdc``. Inside a unit it stands for the output of that synchronizer, a register
of ``fb_home_slice`` with only the wire behind it, so ``syn/unit.sdc`` gives it 25 percent at most
and 20 ps at least, on the unit-border clock like every other border port.

The reset of a unit is not buffered until placement, so ``syn/unit.sdc`` keeps ``rst_ni`` a false
path, and synthesis and the layout steps up to the clock tree do not time it. Each step of the
layout flow reads the constraints that the step before it wrote, so the exception is lifted in the
flow itself. The hook after clock tree synthesis (``syn/hold.tcl``) removes the false path and turns
on the recovery and removal checks before it repairs hold, so removal is repaired with hold. The
constraints of every later step are written after that hook and no longer hold the exception.
``syn/signoff.tcl`` lifts it once more before the final figures are taken, in case the constraints
of that step were written earlier. From the clock tree on, every register with an asynchronous reset
is timed for recovery (setup-like, 650 ps after the edge at most) and removal (hold-like, 20 ps at
least) at WC and at BC, and a routed unit passes only if both are met.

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

Every unit run below was made by ``make synth-units SYNTH_THREADS=1 -j2`` and
``make synth-units SYNTH_BUILD=small SYNTH_THREADS=1 -j2`` on the release commit ``273da06``.
Every run met the clock and had no path from an input to an output, and the registered outputs of
``fb_cfg`` and ``fb_req_ingress`` left registers in both builds. Each figure comes from one run. The
depth counts the cells on a path after the launching register or input buffer. Area includes the
macros. Registers are flip-flops, without the macros.

Large build:

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 7 10 8 39

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - Slack (ps)
     - Worst path (depth)
   * - ``fb_sf_pipe``
     - 62,933
     - 11,237
     - 68
     - 98,206
     - 48
     - ``p4_valid_q`` to ``sweep_passed_valid_o`` (4)
   * - ``fb_tracker``
     - 147,303
     - 16,772
     - 0
     - 20,377
     - 32
     - ``g_issue[1].u_lo_port.winner_q`` to ``pipe_lo_valid_o`` (9)
   * - ``fb_snoop``
     - 81,366
     - 16,151
     - 0
     - 11,932
     - 32
     - ``slot_outstanding_q`` to ``u_done_arb.mask_q`` (50)
   * - ``fb_mem_if``
     - 67,364
     - 13,297
     - 0
     - 9,472
     - 52
     - ``u_wtable.queue_entry_valid_q`` to ``u_wtable.park_released_q`` (54)
   * - ``fb_databuf``
     - 55,249
     - 11,983
     - 4
     - 13,895
     - 62
     - ``clear_slot_i`` to ``be_mask_q`` (10)
   * - ``fb_req_ingress``
     - 35,004
     - 6,004
     - 0
     - 5,315
     - 4
     - ``head_q`` to ``admit_req_o`` (1)
   * - ``fb_backinv``
     - 9,285
     - 2,206
     - 0
     - 1,509
     - 261
     - ``stage_q`` to ``line_valid_o`` (4)
   * - ``fb_cfg``
     - 7,071
     - 1,446
     - 0
     - 1,101
     - 1
     - ``paddr_i`` to ``perf_count_q`` (29)
   * - ``fb_atomic``
     - 32,522
     - 5,036
     - 0
     - 4,440
     - 22
     - ``mon_update_valid_i`` to ``mon_armed_o`` (22)

Small build:

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 7 10 8 39

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - Slack (ps)
     - Worst path (depth)
   * - ``fb_sf_pipe``
     - 24,996
     - 5,088
     - 36
     - 48,935
     - 0
     - ``p4_hit_q`` to ``result_o`` (14)
   * - ``fb_tracker``
     - 68,342
     - 8,166
     - 0
     - 9,543
     - 27
     - ``victim_query_line_i`` to ``g_entry[41].u_entry.wants_q`` (21)
   * - ``fb_snoop``
     - 35,418
     - 7,701
     - 0
     - 5,525
     - 17
     - ``slot_outstanding_q`` to ``done_summary_q`` (53)
   * - ``fb_mem_if``
     - 55,616
     - 10,638
     - 0
     - 7,823
     - 70
     - ``u_wtable.queue_entry_valid_q`` to ``u_wtable.park_released_q`` (63)
   * - ``fb_databuf``
     - 38,411
     - 8,499
     - 4
     - 11,604
     - 28
     - ``clear_valid_i`` to ``arrived_q`` (13)
   * - ``fb_req_ingress``
     - 11,863
     - 2,177
     - 0
     - 1,724
     - 32
     - ``head_q`` to ``admit_valid_o`` (15)
   * - ``fb_backinv``
     - 7,618
     - 1,743
     - 0
     - 1,232
     - 157
     - ``stage_q`` to ``idle_o`` (5)
   * - ``fb_cfg``
     - 5,233
     - 1,015
     - 0
     - 814
     - 7
     - ``paddr_i`` to ``perf_count_q`` (30)
   * - ``fb_atomic``
     - 15,478
     - 2,972
     - 0
     - 2,178
     - 5
     - ``mon_update_i`` to ``mon_armed_o`` (18)

The whole slice was run by ``make synth SYNTH_THREADS=2`` and ``make synth SYNTH_BUILD=small
SYNTH_THREADS=2`` on the same commit.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 7 11 9 10 33

   * - Build
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - Slack (ps)
     - Netlist slack (ps)
     - Worst path (depth)
   * - Large
     - 562,802
     - 93,753
     - 140
     - 264,280
     - 109
     - -271
     - ``g_pipe[1].u_sf_pipe.p4_entries_q`` to ``g_pipe[1].u_sf_pipe.p4_hit_q`` (34)
   * - Small
     - 292,576
     - 52,120
     - 76
     - 138,532
     - 69
     - -286
     - ``u_mem_if.u_wtable.park_older_q`` to ``u_mem_if.u_wtable.park_released_q`` (59)

After the release, the macros, the bank arbitration and the request buffers of ``fb_databuf``
moved into ``fb_databuf_banks``. ``make synth-unit UNIT=fb_databuf SYNTH_THREADS=2`` (with
``SYNTH_BUILD=small`` for the Small build) gives the same figures as the release run, and no path
from an input to an output in either build.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 20 20

   * - Build
     - Cells
     - Slack (ps)
     - Cells at release
     - Slack at release (ps)
   * - Large
     - 55,249
     - 62
     - 55,249
     - 62
   * - Small
     - 38,411
     - 28
     - 38,411
     - 28

Under the unit-border clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the unit-border clock, the new register pairs and the capture of the issue ports in the SF
pipe, every unit was run again by ``make synth-units SYNTH_THREADS=1 -j2`` in both builds on
``f19e5b3``. Every run met the clock, had no path from an input to an output and passed the check of
its registered outputs. Synthesis sees the virtual clock without latency, so the border budgets are
the same as before for it. The SF pipe gained 332 registers in the Large build (11,569) and 190 in
the Small build (5,278), the second registers of its two captured sources. Its worst paths are now
the P4 results to ``result_o``, as before in the Small build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, Large
     - Slack (ps), Large
     - Cells, Small
     - Slack (ps), Small
   * - ``fb_sf_pipe``
     - 63,341
     - 47
     - 25,829
     - 43
   * - ``fb_tracker``
     - 147,701
     - 34
     - 69,365
     - 3
   * - ``fb_snoop``
     - 81,840
     - 105
     - 35,227
     - 3
   * - ``fb_mem_if``
     - 66,708
     - 65
     - 56,025
     - 68
   * - ``fb_databuf``
     - 55,240
     - 94
     - 38,261
     - 17
   * - ``fb_req_ingress``
     - 35,658
     - 7
     - 11,616
     - 9
   * - ``fb_backinv``
     - 9,283
     - 144
     - 7,628
     - 198
   * - ``fb_cfg``
     - 7,073
     - 10
     - 5,364
     - 23
   * - ``fb_atomic``
     - 32,583
     - 17
     - 15,586
     - 15

The whole slice was run by ``make synth SYNTH_THREADS=2`` and ``make synth SYNTH_BUILD=small
SYNTH_THREADS=3`` on the same commit. The slice constraints are unchanged, so these runs show the
RTL changes of the SF pipe alone.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 7 11 9 10 33

   * - Build
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - Slack (ps)
     - Netlist slack (ps)
     - Netlist worst path
   * - Large
     - 551,662
     - 92,474
     - 140
     - 262,436
     - 110
     - -298
     - ``u_snoop.slot_outstanding_q`` to ``u_snoop.u_done_arb.mask_q``
   * - Small
     - 287,127
     - 51,763
     - 76
     - 137,763
     - 97
     - -269
     - ``paddr_i`` to ``u_cfg.err_overflow_q``

The split of ``fb_sf_pipe.sv`` into the pipe, ``fb_sf_front.sv`` and ``fb_sf_history.sv``
(``26c5d0b``) left the synthesized unit as it was: ``make synth-unit UNIT=fb_sf_pipe`` gave the same
cells, registers, area and slack before and after it in both builds.

Early answers in the tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The early answers to evictions behind a waiting miss (``e346ecd``) give every tracker entry the slot
of its chain's head and two flags, and add the unlink of an entry freed from the middle of its
chain. We ran ``make synth-unit-fb_tracker`` and ``make synth-unit-fb_tracker SYNTH_BUILD=small`` on
``e346ecd`` and on the commit before it (``97be513``), one run at a time. Every run met the clock,
had no path from an input to an output and passed the check of its registered outputs. The worst
path of the estimate stays the victim query into an entry's port requests in both builds, and no
register of the new chain logic is among the 30 worst endpoints of the netlist timing
(``endpoints.txt``) in either build.

.. list-table::
   :header-rows: 1
   :widths: 8 10 10 10 10 9 33 10

   * - Build
     - Commit
     - Cells
     - Registers
     - Area (um²)
     - Slack (ps)
     - Worst path (depth)
     - Netlist slack (ps)
   * - Large
     - ``97be513``
     - 182,350
     - 19,653
     - 24,636
     - 30
     - ``victim_query_line_i`` to ``g_entry[73].u_entry.wants_q`` (22)
     - -129
   * - Large
     - ``e346ecd``
     - 193,712
     - 20,525
     - 26,193
     - 32
     - ``victim_query_line_i`` to ``g_entry[3].u_entry.wants_q`` (22)
     - -151
   * - Small
     - ``97be513``
     - 83,146
     - 9,511
     - 11,396
     - 27
     - ``victim_query_line_i`` to ``g_entry[40].u_entry.wants_q`` (21)
     - -52
   * - Small
     - ``e346ecd``
     - 88,821
     - 9,902
     - 12,112
     - 35
     - ``victim_query_line_i`` to ``g_entry[36].u_entry.wants_q`` (25)
     - -58

The change costs 6.3 percent of the unit's area in each build. The netlist slack is timed with an
ideal clock and no repair. Its worst path in the Large build moved from ``pipe_result_i`` into an
entry's port requests (-129 ps) to ``pipe_hi_ready_i`` into the mask of the hi port arbiter
(-151 ps), logic that the change does not touch. The unit was not laid out again.
Address map and link registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link and map registers, the map limits formed at the commit, the map decode at admission and the
link error source (``f24a971``) change ``fb_cfg`` and ``fb_req_ingress``. Both units were run by
``make synth-unit UNIT=<unit> JOBS=2`` and ``make synth-unit UNIT=<unit> SYNTH_BUILD=small JOBS=2``
on that commit and, for comparison, on the commit before the change (``97be513``), one run at a
time. Every run met the clock, had no path from an input to an output and passed the check of its
registered outputs. Slack is the synthesis estimate, and the netlist slack is given in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 16 8 12 14 12 14 24

   * - Unit
     - Build
     - Cells, before
     - Slack (ps), before
     - Cells, after
     - Slack (ps), after
     - Worst path after (depth)
   * - ``fb_req_ingress``
     - Large
     - 36,545
     - 8 (-119)
     - 40,864
     - 1 (-187)
     - ``rsp_ready_i`` to ``occupancy_q`` (14)
   * - ``fb_req_ingress``
     - Small
     - 12,576
     - 29 (75)
     - 13,817
     - 6 (111)
     - ``head_q`` to ``admit_valid_o`` (13)
   * - ``fb_cfg``
     - Large
     - 8,604
     - 10 (-108)
     - 12,440
     - 19 (-28)
     - ``err_i`` to ``err_overflow_q`` (25)
   * - ``fb_cfg``
     - Small
     - 6,499
     - 1 (-83)
     - 10,238
     - 42 (-37)
     - ``perf_i`` to ``perf_count_q`` (21)

``fb_cfg`` gained 1,178 registers in the Large build (2,880) and 1,171 in the Small build (2,346),
the shadow map, the active map with its limits and the two link words. ``fb_req_ingress`` gained 52
and 50. The worst paths before were ``overflow_q`` to ``granted_q`` and ``head_q`` to
``admit_valid_o`` in the ingress, and ``perf_i`` to ``perf_count_q`` in ``fb_cfg``.

A first version of the ingress, run the same way and not committed, selected the decode of the
loaded or of the kept request in front of one register. Synthesis then shared one decoder behind
``head_load``, which depends on ``rsp_ready_i``, and the worst path of both builds ran from
``rsp_ready_i`` into that register (19 ps Large, 5 ps Small). Each decode now has a register of its
own and the select follows them. None of the 12 paths that the estimate lists in either build
starts or ends at a decode register.

Failing paths
-------------

No unit run and no whole-slice run misses 2.6 ns under the current budgets. The paths that entered
and left a unit without a register, and so failed every unit run once the budgets added up, were
registered in the RTL:

- ``fb_tracker`` takes the speculative read into the memory read register in its admission cycle,
  so ``mem_rd_o`` leaves a register. The lookup whose line is in a P5 victim register is withdrawn
  one cycle later by the victim mark instead of in the same cycle, which the pipe allows because it
  cannot take that lookup while P5 writes the bank.
- ``fb_req_ingress`` decodes the head of its port queue into a register, so ``admit_req_o`` leaves
  a register and ``admit_valid_o`` is decoded from registers of the ingress alone. The tracker applies its own free count. Responses, events and
  the configuration copies go through registers.
- ``fb_sf_pipe`` has a hold register per source in front of P0, so every ready comes from a
  register, and the operations of the tracker's issue ports are captured there before the choice.
  It reports the lookup of an admitted request as taken from a register. The
  back-invalidation free count is compared at P3 with the requests, the peer's flags and the turn, and P4 only
  selects between the two registered results. The migratory
  settings are registered into P4. The sweep results leave from P5.
- ``fb_mem_if`` and ``fb_databuf`` take their write, W and atomic ports through queues or buffers
  whose ready comes from registers. ``fb_backinv`` keeps its free count and the turn in registers.

The paths with the least margin are these. They are where a change will show first.

- ``fb_sf_pipe`` meets by 0 ps in the Small build, from the P4 hit register to ``result_o``.
- ``fb_cfg`` meets by 1 ps (Large) and 7 ps (Small) from ``paddr_i`` into the performance
  counters, and ``fb_req_ingress`` by 4 ps in the Large build on the head register to
  ``admit_req_o``, a path of one cell.
- ``fb_atomic`` meets by 5 ps in the Small build on the monitor update from the pipes.
- ``fb_req_ingress`` meets by 1 ps in the Large build from ``rsp_ready_i`` into ``occupancy_q`` on
  ``f24a971`` (see Address map and link registers).

Layout
------

The slice is laid out unit by unit, because at more than 480,000 cells (``make synth``) it is far past
the 40,000 cells up to which a block is laid out whole. Each unit is synthesized with
``syn/unit.sdc``, then placed, clock-tree synthesized and routed by the stock OpenROAD flow on ASAP7
from the one configuration ``syn/config.mk``, in its own folder ``build/pnr/<build>/<unit>``. The
unit constraints give every port a maximum and a minimum delay, so each unit border is timed for
setup and for hold. ``make pnr`` runs the nine units one after the other, and ``make pnr-unit
UNIT=<unit>`` runs one. Both take the Large build unless ``SYNTH_BUILD=small`` is given, and the
build is passed on to ``syn/config.mk`` as ``SLICE_BUILD``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Setting
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), RVT cells, NLDM tables
   * - Clock
     - ``clk_i``, 2600 ps, 50 ps uncertainty for setup and hold
   * - Border ports
     - from the clock tree on, timed from the smallest and largest register clock latency of each
       corner (see Unit-border clock), the slice ports from the ideal edge
   * - Floorplan
     - 45 % core utilization (50 % for ``fb_sf_pipe``), placement density 0.55, 2 um halo around
       each macro (5 um for ``fb_databuf``)
   * - Clock tree
     - skew limited to 75 ps for ``fb_sf_pipe``, the router's default elsewhere
   * - Global routing
     - 45 % of M4 kept free for ``fb_databuf`` (``syn/fastroute.tcl``), the platform's 25 %
       elsewhere
   * - Setup margin
     - 30 ps
   * - Hold margin
     - 20 ps (60 ps for ``fb_sf_pipe``), repaired at every corner with no cap on the number of hold
       buffers (``syn/hold.tcl``)
   * - Reset
     - false path up to the clock tree, then recovery and removal timed and repaired at every
       register (``syn/hold.tcl``)
   * - Parasitics
     - extracted from the routed design with the platform's rules, then timed at each corner
       (``syn/signoff.tcl``)

A unit passes when every net is routed, the router reports no DRC violation, the worst setup, hold,
recovery and removal slack at WC and at BC are zero or more, and the routed netlist is proved equal
to the RTL. ``make pnr`` prints one line per unit and build with these figures and fails if any unit
misses one of them, or if a report or one of its lines is missing.

Hold needs many buffers in every unit. The 50 ps uncertainty applies to hold as well, and hold is
repaired with a margin, so most short register paths are padded. A slice input arrives 20 ps after
the ideal edge at the port while the tree delays each register clock by about 75 ps at BC in a small
unit, so it is padded by about the insertion delay. A border input now arrives 20 ps after the
earliest register clock of its corner and is padded only for the skew, the uncertainty and the
margin. In the release runs, which timed every border from the ideal edge, the hold buffers were 21
to 50 percent of the routed cells of a unit, the most in ``fb_sf_pipe`` and in ``fb_databuf`` of the
Small build. The flow's own hold repair stops at 20 percent added buffers, so ``syn/hold.tcl``
repairs hold once more after the clock tree without that limit. The reset takes hold buffers too,
because it is timed for removal.

The clock tree of ``fb_sf_pipe`` is the exception. With its 68 macros the tree was 15 or 16 levels
deep, against 3 to 7 in the other units, with a latency of about 360 to 610 ps at WC. The core at
65 % instead of 45 % shrank the die from 470 to 391 um square but left the tree as deep, so the
depth does not come from the die size alone. The router's clock tree allows a skew of 10 percent of
the period unless told otherwise, and on the placed unit it used 245 ps of it (latency 373 to
618 ps). Until the unit-border clock the launch latency was taken out of the output budget, which was
timed from the ideal clock edge at the port, and every input, every short register path and the
reset needed hold padding against the late registers. Under the earlier budgets both runs of the unit missed setup at WC, and
the last one missed hold at BC by 4.3 ps after routing, with hold repaired to a 20 ps margin. Two
settings now apply to this unit:

- Hold is repaired to 60 ps instead of 20 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``). It was
  45 ps until the stash case moved to P3, when a Small layout held at BC by 6.4 ps less than
  that, at a macro write-data pin where the repair after global routing stopped at its buffer
  limit.
- The skew of the clock tree is limited to 75 ps (``tools/pnr.mk``, because the limit is an option
  of the router's own). Clock tree synthesis alone on the placed trial unit then gave 63 ps of skew
  in 7 to 10 levels, with a latency of 366 to 429 ps.

Until the release the P0 logic of the pipe drove the address, chip enable, write enable and write
data of every macro of a bank in the cycle of the choice, and the Large build missed setup at WC by
45.0 ps at a macro address pin, on that path. Every macro pin is now driven from a register (see
the architecture notes, SF pipe). Those paths are gone from the misses: the pin registers meet the
macros with more than 2 ns to spare. The cost came elsewhere. The pin registers, the hold
registers of the sources and the PA op register take unit inputs (budgeted at 55 percent of the
period, at least 20 ps) into flops whose clocks arrive 300 to 430 ps after the edge at the port,
so every such input path must be padded by about 400 ps for hold, and the padding lands partly on
logic that the late setup paths share. In the runs below the failing setup paths of the Small
build run from ``lo_op_i`` and ``admit_req_i`` into the chip enable and address registers and the
PA op register, with 600 to 1,000 ps of hold buffers on them. In the Large build the misses are
the P4 results to the tracker and the snoop job (``result_o``, ``snoop_job_o``), launched 430 ps
after the edge against an output budget counted from the ideal edge, and the P3-entry bypass from
P4 into ``p3_entries_q``. The unit-border clock removes both causes: the inputs are padded only for
the skew, and the P4 outputs are due after the earliest register clock of the corner. The inputs of
the P0 choice now come from registers at 30 percent or from the pipe's own hold registers (see Port
budgets), and before stashing both builds met every check (Runs before stashing).

The core of ``fb_sf_pipe`` is set to 50 percent instead of 65. At 65 percent the second run left
hold repair no room near the pin registers, and hold failed by up to 191.3 ps in the Small build.
At 50 percent hold met in both builds, while setup at WC missed by more than at 65 percent.

Under the earlier budgets ``fb_databuf`` also missed after two attempts. The first run missed setup at WC by 10.8 ps at a
macro address pin, with 225 ps of skew between the registers and the macros. The setup margin was
then raised to 30 ps. The second run met timing at both corners but was left with two router DRC
violations (end-of-line keep-out on M4 between two signal nets). M4 holds the pins of the macros.
The global router now keeps 45 percent of M4 free instead of the platform's 25 percent
(``syn/fastroute.tcl``), and the macros get a 5 um halo instead of 2 um, so that the wires reach
the macro pins with room for the end-of-line spacing. Both settings apply to ``fb_databuf`` alone.

Layout with WriteClean, the early answers, the map and the link unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

WriteClean changed ``fb_req_ingress``, ``fb_sf_decide`` and ``fb_tracker``, the early answers
changed ``fb_tracker``, ``fb_trk_entry`` and ``fb_trk_pkg``, the address map changed ``fb_cfg`` and
``fb_req_ingress``, and ``fb_link`` is new. These five units were laid out again by ``make
pnr-unit-<unit> PNR_CORES=2 SYNTH_THREADS=2``, with ``SYNTH_BUILD=small`` for the Small build, the
two builds side by side, and all ten runs met every check: every net routed, no DRC, no negative
setup, hold, recovery or removal slack at either corner, and the routed netlist equal to its RTL.
``fb_sf_pipe``, ``fb_tracker`` and ``fb_link`` come from ``cb523c9``, and ``fb_req_ingress`` and
``fb_cfg`` from ``946868f``, whose sources of those two units are those of ``cb523c9`` (``git diff``
of ``rtl/``, ``syn/`` and ``tools/`` holds only ``fb_link``). Later commits change no RTL.

The first layout of ``fb_link`` (``946868f``, Small) met timing but its equivalence step ended
undecided, with the differences at the snoop output. Its snoop output buffer had three entries and
its own-answer FIFO 112 in the Large build, so a FIFO read index could pass the end of its array,
which the RTL leaves undefined. The buffer now has four entries and the FIFO a power-of-two depth
(``ffb9271``), and both builds then came out equal. These layouts gave every port of ``fb_link``
the default budget of 55 percent. Its link port now takes the slice budgets (see Port budgets), and
``fb_link`` has not been laid out with them. It is not in ``make synth-units``.

The other five units (``fb_backinv``, ``fb_atomic``, ``fb_mem_if``, ``fb_databuf`` and
``fb_snoop``) were not laid out again. Their last layout is that of Results of make pnr below
(``eca1b0e``). Since then only ``fb_pkg`` changed for them: a new opcode value, new error codes and
the map and link fields of the configuration, which ``fb_atomic`` and ``fb_backinv`` take on their
configuration input and do not read.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Commit
     - Synthesis cells
     - Hold buffers
     - Routed cells
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
   * - ``fb_sf_pipe``
     - Large
     - ``cb523c9``
     - 68,010
     - 47,853
     - 132,522
     - +56.2
     - +601.6
     - +93.2
     - +8.3
   * - ``fb_sf_pipe``
     - Small
     - ``cb523c9``
     - 27,435
     - 23,221
     - 58,113
     - +51.5
     - +602.1
     - +107.3
     - +35.6
   * - ``fb_tracker``
     - Large
     - ``cb523c9``
     - 192,585
     - 17,656
     - 253,584
     - +97.4
     - +315.4
     - +71.2
     - +17.8
   * - ``fb_tracker``
     - Small
     - ``cb523c9``
     - 88,976
     - 7,448
     - 113,576
     - +82.3
     - +308.7
     - +81.9
     - +17.9
   * - ``fb_req_ingress``
     - Large
     - ``946868f``
     - 40,222
     - 7,619
     - 52,820
     - +116.7
     - +317.7
     - +77.1
     - +17.3
   * - ``fb_req_ingress``
     - Small
     - ``946868f``
     - 13,765
     - 4,014
     - 19,527
     - +134.1
     - +323.0
     - +79.4
     - +18.1
   * - ``fb_cfg``
     - Large
     - ``946868f``
     - 12,440
     - 6,643
     - 22,137
     - +100.5
     - +342.8
     - +63.9
     - +15.7
   * - ``fb_cfg``
     - Small
     - ``946868f``
     - 10,238
     - 5,307
     - 18,098
     - +79.0
     - +333.4
     - +78.2
     - +10.9
   * - ``fb_link``
     - Large
     - ``cb523c9``
     - 9,606
     - 14,166
     - 26,394
     - +297.1
     - +723.3
     - +84.0
     - +10.6
   * - ``fb_link``
     - Small
     - ``cb523c9``
     - 7,236
     - 12,350
     - 22,010
     - +273.3
     - +711.3
     - +81.7
     - +11.3

``make synth`` on ``cb523c9`` met the clock in both builds, Large +54 ps (606,212 cells) and Small
+99 ps (316,858 cells), and ``make gate-test`` passed in both builds (top_rs_basic, 892 cycles, and
top_latency_small, 886 cycles, every listed control output known in every cycle after reset) once
the gate-level file list held the SECDED package that a later test reads (``359e592``). ``make
synth-units`` on ``cb523c9`` met the clock in every unit of both builds with no path from an input
to an output, from +1 ps (``fb_snoop`` Small) and +4 ps (``fb_req_ingress`` Large) to +194 ps
(``fb_backinv`` Small).

Results of make pnr
~~~~~~~~~~~~~~~~~~~

Every unit of both builds was laid out under the unit-border clock by the layout target of the unit
that ``make pnr`` runs (``make pnr-unit-<unit> PNR_CORES=2 SYNTH_THREADS=2``, with
``SYNTH_BUILD=small`` for the Small build), the two builds side by side, and all 18 met every check.
The runs come from three commits whose sources are those of the landed commit for the units they
laid out. Seven units were laid out from ``eca1b0e``, the first commit with the border-clock script
in ``syn/``: ``fb_backinv``, ``fb_cfg``, ``fb_req_ingress``, ``fb_atomic``, ``fb_mem_if``,
``fb_databuf`` and ``fb_snoop``. Later commits change only ``rtl/fb_sf_*.sv``, ``rtl/fb_trk_*.sv``
and the ``fb_sf_pipe`` lines of ``syn/config.mk``, which none of the seven reads (``git diff`` of
``rtl/``, ``syn/`` and ``tools/``). ``fb_tracker`` was laid out from ``4ce3b21``, after which only
``rtl/fb_sf_sweep.sv`` changed, and ``fb_sf_pipe`` from ``4046b7d``. After that layout the
assertions of the P4 decision became clocked checks, which gave ``fb_sf_decide`` and
``fb_sf_stash`` a clock, a reset and a valid input read only inside ``ifndef SYNTHESIS``
(``049a37f``). The routed netlists of ``4046b7d`` were compared once more with a reference built
from the RTL of ``0523d5d``, whose ``rtl/`` is that of the landed commit, by the equivalence step
of the layout target (``pnr-check-fb_sf_pipe``), and both builds were equal. A single ``make pnr``
call over all nine units was not made. ``make synth`` and ``make gate-test`` of both builds ran on ``4046b7d`` (Gate-level test), and
``make synth-units`` of both builds too: every unit met the clock with no path from an input to an
output and no registered-output fault, from 0 ps (``fb_sf_pipe`` Large) to +181 ps (``fb_backinv``
Small).

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Synthesis cells
     - Hold buffers
     - Routed cells
     - Area (um²)
     - Macros
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC
     - Recovery BC
     - Removal WC
     - Removal BC
     - DRC
     - Unrouted
     - Equivalence
     - Verdict
   * - ``fb_backinv``
     - Large
     - 9,292
     - 5,414
     - 16,955
     - 2,126
     - 0
     - +203.7
     - +343.4
     - +77.5
     - +11.1
     - +1314.6
     - +1617.8
     - +91.8
     - +25.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_cfg``
     - Large
     - 8,168
     - 3,523
     - 13,544
     - 1,716
     - 0
     - +73.0
     - +337.4
     - +84.1
     - +15.6
     - +1366.8
     - +1632.1
     - +95.6
     - +30.0
     - 0
     - 0
     - equal
     - met
   * - ``fb_req_ingress``
     - Large
     - 36,242
     - 10,406
     - 50,806
     - 6,818
     - 0
     - +132.6
     - +316.6
     - +95.0
     - +18.5
     - +934.1
     - +1430.2
     - +91.2
     - +23.3
     - 0
     - 0
     - equal
     - met
   * - ``fb_atomic``
     - Large
     - 32,409
     - 7,692
     - 43,230
     - 5,399
     - 0
     - +77.2
     - +614.3
     - +75.1
     - +14.0
     - +1561.0
     - +1736.9
     - +92.3
     - +22.2
     - 0
     - 0
     - equal
     - met
   * - ``fb_mem_if``
     - Large
     - 67,728
     - 32,095
     - 105,359
     - 12,717
     - 0
     - +115.2
     - +657.9
     - +66.9
     - +18.3
     - +1157.3
     - +1529.8
     - +122.1
     - +39.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_databuf``
     - Large
     - 55,240
     - 36,323
     - 97,825
     - 17,593
     - 4
     - +112.1
     - +630.6
     - +92.5
     - +13.3
     - +1271.5
     - +1567.4
     - +155.0
     - +54.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_snoop``
     - Large
     - 86,034
     - 23,765
     - 121,300
     - 15,671
     - 0
     - +150.4
     - +636.2
     - +81.7
     - +17.9
     - +847.4
     - +1384.7
     - +114.7
     - +36.1
     - 0
     - 0
     - equal
     - met
   * - ``fb_sf_pipe``
     - Large
     - 67,528
     - 47,407
     - 130,548
     - 105,851
     - 68
     - +66.1
     - +616.2
     - +38.4
     - +14.1
     - +853.0
     - +1383.9
     - +202.8
     - +88.9
     - 0
     - 0
     - equal
     - met
   * - ``fb_tracker``
     - Large
     - 182,181
     - 17,138
     - 239,002
     - 29,059
     - 0
     - +94.1
     - +311.1
     - +40.4
     - +10.6
     - +603.7
     - +1183.5
     - +148.2
     - +43.8
     - 0
     - 0
     - equal
     - met
   * - ``fb_backinv``
     - Small
     - 7,662
     - 3,807
     - 13,301
     - 1,687
     - 0
     - +201.1
     - +342.0
     - +76.8
     - +12.6
     - +1422.3
     - +1669.2
     - +84.9
     - +21.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_cfg``
     - Small
     - 6,039
     - 2,197
     - 9,528
     - 1,225
     - 0
     - +109.4
     - +334.0
     - +78.5
     - +15.0
     - +1469.1
     - +1690.7
     - +86.9
     - +21.1
     - 0
     - 0
     - equal
     - met
   * - ``fb_req_ingress``
     - Small
     - 12,158
     - 3,853
     - 17,184
     - 2,222
     - 0
     - +152.8
     - +323.9
     - +77.2
     - +18.4
     - +1345.3
     - +1624.0
     - +83.2
     - +23.7
     - 0
     - 0
     - equal
     - met
   * - ``fb_atomic``
     - Small
     - 15,926
     - 6,178
     - 24,045
     - 2,891
     - 0
     - +214.6
     - +677.5
     - +76.0
     - +17.0
     - +1665.2
     - +1786.3
     - +105.7
     - +34.4
     - 0
     - 0
     - equal
     - met
   * - ``fb_mem_if``
     - Small
     - 55,506
     - 21,593
     - 82,475
     - 10,199
     - 0
     - +251.7
     - +712.7
     - +55.9
     - +11.8
     - +1063.1
     - +1495.4
     - +97.3
     - +27.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_databuf``
     - Small
     - 38,261
     - 26,904
     - 69,702
     - 14,436
     - 4
     - +120.1
     - +636.1
     - +83.1
     - +15.8
     - +1352.1
     - +1640.9
     - +102.9
     - +24.9
     - 0
     - 0
     - equal
     - met
   * - ``fb_snoop``
     - Small
     - 41,758
     - 16,275
     - 62,365
     - 7,756
     - 0
     - +243.7
     - +685.3
     - +73.8
     - +17.9
     - +1280.3
     - +1598.5
     - +115.5
     - +35.0
     - 0
     - 0
     - equal
     - met
   * - ``fb_sf_pipe``
     - Small
     - 28,533
     - 24,726
     - 60,286
     - 52,912
     - 36
     - +91.9
     - +631.9
     - +95.5
     - +18.3
     - +965.9
     - +1425.0
     - +127.9
     - +59.4
     - 0
     - 0
     - equal
     - met
   * - ``fb_tracker``
     - Small
     - 83,311
     - 6,658
     - 107,247
     - 13,272
     - 0
     - +120.8
     - +320.9
     - +72.2
     - +14.5
     - +737.0
     - +1330.9
     - +107.7
     - +34.4
     - 0
     - 0
     - equal
     - met

Hold buffers over the nine units are 183,763 (Large) and 112,191 (Small), against 171,638 and 105,368
in the first layout with stashing, most of the rise in ``fb_sf_pipe`` (47,407 and 24,726 against
34,606 and 18,199), whose hold is now repaired to 60 ps instead of 45 ps. The worst setup paths of
``fb_sf_pipe`` at WC now run from the victim candidate registers through the victim choice and the
replay decision to ``result_o`` (Large, 25 cells) and from the P4 operation register to
``result_o`` (Small, 24 cells), in the run of the stash case at P3 before the sweep took SA entries.
At sign-off the unit-border clock took latencies of 318.0 to 413.7 ps (WC) and 209.5 to 254.8 ps
(BC) in the Large build, and 263.1 to 344.2 ps and 152.4 to 203.3 ps in the Small build, the
earliest at a macro clock pin in both.

The stash case moved to P3 in two steps, each laid out in both builds. The first, with the stash
rows selected over the base rows by one final select and the hold margin of 60 ps, met every check
at ``f035be8`` (Large +72.8 ps, Small +111.6 ps at WC). The offline sweep then took SA entries and
ways found idle (``4046b7d``), and the unit was laid out again for the figures above.

First layout with stashing
~~~~~~~~~~~~~~~~~~~~~~~~~~

One ``make pnr PNR_CORES=3 SYNTH_THREADS=3`` per build, the Large and the Small build side by side
on 8 cores, laid out all nine units from commit ``5d42be6``, the first commit with cache stashing in
every unit. ``make synth`` of both builds ran on the same commit beside it. The gate-level test of
``make synth-units`` of both builds followed on the same commit, and every unit met the clock with no
path from an input to an output and no registered-output fault, from +1 ps (``fb_snoop`` Small) to
+181 ps (``fb_backinv`` Small), the same figures as the synthesis step of each unit in ``make pnr``.
The gate-level test of ``make pnr`` passed in the Large build (``top_rs_basic``, 892 cycles, every listed output known in
each of the 882 cycles after reset). In the Small build ``make pnr`` ran ``top_rs_basic``, a test of
the Large build, which stalled on the Small netlist, so the target now picks ``top_latency_small``
for that build, and ``make gate-test SYNTH_BUILD=small GATE_TEST=top_latency_small`` on the same
netlist passed (886 cycles, every listed output known in each of the 876 cycles after reset).

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Synthesis cells
     - Hold buffers
     - Routed cells
     - Area (um²)
     - Macros
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC
     - Recovery BC
     - Removal WC
     - Removal BC
     - DRC
     - Unrouted
     - Equivalence
     - Verdict
   * - ``fb_backinv``
     - Large
     - 9,292
     - 5,414
     - 16,955
     - 2,126
     - 0
     - +203.7
     - +343.4
     - +77.5
     - +11.1
     - +1314.6
     - +1617.8
     - +91.8
     - +25.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_cfg``
     - Large
     - 8,168
     - 3,523
     - 13,544
     - 1,716
     - 0
     - +73.0
     - +337.4
     - +84.1
     - +15.6
     - +1366.8
     - +1632.1
     - +95.6
     - +30.0
     - 0
     - 0
     - equal
     - met
   * - ``fb_req_ingress``
     - Large
     - 36,242
     - 10,406
     - 50,806
     - 6,818
     - 0
     - +132.6
     - +316.6
     - +95.0
     - +18.5
     - +934.1
     - +1430.2
     - +91.2
     - +23.3
     - 0
     - 0
     - equal
     - met
   * - ``fb_atomic``
     - Large
     - 32,409
     - 7,692
     - 43,230
     - 5,399
     - 0
     - +77.2
     - +614.3
     - +75.1
     - +14.0
     - +1561.0
     - +1736.9
     - +92.3
     - +22.2
     - 0
     - 0
     - equal
     - met
   * - ``fb_mem_if``
     - Large
     - 67,728
     - 32,095
     - 105,359
     - 12,717
     - 0
     - +115.2
     - +657.9
     - +66.9
     - +18.3
     - +1157.3
     - +1529.8
     - +122.1
     - +39.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_databuf``
     - Large
     - 55,240
     - 36,323
     - 97,825
     - 17,593
     - 4
     - +112.1
     - +630.6
     - +92.5
     - +13.3
     - +1271.5
     - +1567.4
     - +155.0
     - +54.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_snoop``
     - Large
     - 86,034
     - 23,765
     - 121,300
     - 15,671
     - 0
     - +150.4
     - +636.2
     - +81.7
     - +17.9
     - +847.4
     - +1384.7
     - +114.7
     - +36.1
     - 0
     - 0
     - equal
     - met
   * - ``fb_sf_pipe``
     - Large
     - 66,161
     - 34,606
     - 122,213
     - 105,224
     - 68
     - -71.7
     - +511.5
     - +60.4
     - +1.3
     - +473.1
     - +1195.7
     - +94.1
     - +34.0
     - 0
     - 0
     - equal
     - missed
   * - ``fb_tracker``
     - Large
     - 183,245
     - 17,814
     - 245,531
     - 29,829
     - 0
     - +115.8
     - +314.9
     - +64.6
     - +13.3
     - +392.6
     - +1154.0
     - +190.3
     - +70.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_backinv``
     - Small
     - 7,662
     - 3,807
     - 13,301
     - 1,687
     - 0
     - +201.1
     - +342.0
     - +76.8
     - +12.6
     - +1422.3
     - +1669.2
     - +84.9
     - +21.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_cfg``
     - Small
     - 6,039
     - 2,197
     - 9,528
     - 1,225
     - 0
     - +109.4
     - +334.0
     - +78.5
     - +15.0
     - +1469.1
     - +1690.7
     - +86.9
     - +21.1
     - 0
     - 0
     - equal
     - met
   * - ``fb_req_ingress``
     - Small
     - 12,158
     - 3,853
     - 17,184
     - 2,222
     - 0
     - +152.8
     - +323.9
     - +77.2
     - +18.4
     - +1345.3
     - +1624.0
     - +83.2
     - +23.7
     - 0
     - 0
     - equal
     - met
   * - ``fb_atomic``
     - Small
     - 15,926
     - 6,178
     - 24,045
     - 2,891
     - 0
     - +214.6
     - +677.5
     - +76.0
     - +17.0
     - +1665.2
     - +1786.3
     - +105.7
     - +34.4
     - 0
     - 0
     - equal
     - met
   * - ``fb_mem_if``
     - Small
     - 55,506
     - 21,593
     - 82,475
     - 10,199
     - 0
     - +251.7
     - +712.7
     - +55.9
     - +11.8
     - +1063.1
     - +1495.4
     - +97.3
     - +27.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_databuf``
     - Small
     - 38,261
     - 26,904
     - 69,702
     - 14,436
     - 4
     - +120.1
     - +636.1
     - +83.1
     - +15.8
     - +1352.1
     - +1640.9
     - +102.9
     - +24.9
     - 0
     - 0
     - equal
     - met
   * - ``fb_snoop``
     - Small
     - 41,758
     - 16,275
     - 62,365
     - 7,756
     - 0
     - +243.7
     - +685.3
     - +73.8
     - +17.9
     - +1280.3
     - +1598.5
     - +115.5
     - +35.0
     - 0
     - 0
     - equal
     - met
   * - ``fb_sf_pipe``
     - Small
     - 27,002
     - 18,199
     - 52,406
     - 52,296
     - 36
     - -38.9
     - +541.8
     - +88.9
     - +0.5
     - +955.6
     - +1431.7
     - +173.2
     - +64.7
     - 0
     - 0
     - equal
     - missed
   * - ``fb_tracker``
     - Small
     - 84,041
     - 6,362
     - 108,668
     - 13,411
     - 0
     - +111.1
     - +319.6
     - +82.9
     - +17.4
     - +728.6
     - +1330.1
     - +142.8
     - +48.9
     - 0
     - 0
     - equal
     - met

Eight of nine units meet every check in each build. ``fb_sf_pipe`` misses setup at WC by 71.7 ps in
the Large build (at ``result_o[21]``) and by 38.9 ps in the Small build (at ``result_o[23]``), on
paths of about 25 cells from the P4 hit register through the decision rows, which the stash rows
made deeper. Before stashing the same unit met by 46.6 ps and 43.3 ps (Runs before stashing, below).
Every other check of the unit is met, hold at BC narrowly (+1.3 ps and +0.5 ps).

The unit-border clock took the latencies below at sign-off (ps, from ``border_clock.rpt``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - WC smallest
     - WC largest
     - BC smallest
     - BC largest
   * - ``fb_sf_pipe``
     - Large
     - 359.7
     - 443.6
     - 214.9
     - 269.8
   * - ``fb_sf_pipe``
     - Small
     - 272.2
     - 358.8
     - 157.0
     - 209.5
   * - ``fb_cfg``
     - Large
     - 96.2
     - 118.4
     - 60.0
     - 74.3
   * - ``fb_cfg``
     - Small
     - 85.6
     - 108.6
     - 52.3
     - 70.2

Hold buffers over the nine units fell from 281,549 (Large) and 163,131 (Small) in the release runs to
171,638 and 105,368, and in ``fb_sf_pipe`` from 72,283 and 32,238 to 34,606 and 18,199.

``fb_tracker`` changed after ``5d42be6``: a register that only an assertion reads moved into the
assertion section. ``make synth-unit UNIT=fb_tracker`` gives 183,340 cells against 183,245 with the
same 19,749 registers, because the entry record is packed differently. The routed netlist of
``5d42be6`` was not compared with the later RTL, and the unit was not laid out again.

One attempt at the P4 miss moved the stash case to a register at P3 and selected the stash rows with
one final multiplexer over the base rows. ``make pnr-unit UNIT=fb_sf_pipe SYNTH_BUILD=small`` then met
setup at WC by 60.5 ps but missed hold at BC by 6.4 ps on a macro write-data pin, where hold repair
stopped at its buffer limit. That change was not laid out in the Large build and is not in these
sources.

Runs before stashing
~~~~~~~~~~~~~~~~~~~~

Every unit of both builds was laid out under the unit-border clock by ``make pnr-unit UNIT=<unit>
PNR_CORES=2`` (with ``SYNTH_BUILD=small`` for the Small build), two units at a time, from commit
``f19e5b3``, the SF pipe with its border captures and split into three files. ``make pnr-report``
then printed the lines below for each build, and both ended with "9 of 9 units met every check".
The gate-level test of ``make pnr`` was run on its own (see Gate-level test). A single ``make pnr``
was not run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Synthesis cells
     - Hold buffers
     - Routed cells
     - Area (um²)
     - Macros
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC
     - Recovery BC
     - Removal WC
     - Removal BC
     - DRC
     - Unrouted
     - Equivalence
     - Verdict
   * - ``fb_backinv``
     - Large
     - 9,283
     - 5,541
     - 17,061
     - 2,136
     - 0
     - +201.6
     - +344.1
     - +80.3
     - +17.9
     - +1320.2
     - +1624.1
     - +89.4
     - +20.7
     - 0
     - 0
     - equal
     - met
   * - ``fb_cfg``
     - Large
     - 7,073
     - 2,968
     - 11,806
     - 1,491
     - 0
     - +68.0
     - +337.4
     - +77.3
     - +15.8
     - +1464.5
     - +1681.0
     - +89.6
     - +23.2
     - 0
     - 0
     - equal
     - met
   * - ``fb_req_ingress``
     - Large
     - 35,658
     - 7,317
     - 46,718
     - 6,219
     - 0
     - +145.9
     - +322.9
     - +82.7
     - +17.9
     - +965.3
     - +1438.0
     - +99.8
     - +28.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_atomic``
     - Large
     - 32,583
     - 7,266
     - 42,566
     - 5,304
     - 0
     - +115.3
     - +628.9
     - +72.2
     - +18.2
     - +1447.2
     - +1679.8
     - +75.8
     - +18.9
     - 0
     - 0
     - equal
     - met
   * - ``fb_mem_if``
     - Large
     - 66,708
     - 27,900
     - 101,122
     - 12,388
     - 0
     - +119.5
     - +708.0
     - +84.7
     - +17.3
     - +1289.4
     - +1592.5
     - +106.6
     - +33.1
     - 0
     - 0
     - equal
     - met
   * - ``fb_databuf``
     - Large
     - 55,240
     - 35,555
     - 96,571
     - 17,478
     - 4
     - +80.8
     - +625.1
     - +92.7
     - +12.9
     - +1181.4
     - +1554.0
     - +101.2
     - +22.2
     - 0
     - 0
     - equal
     - met
   * - ``fb_snoop``
     - Large
     - 81,840
     - 24,202
     - 115,851
     - 14,882
     - 0
     - +199.5
     - +646.3
     - +82.8
     - +16.3
     - +1241.5
     - +1574.0
     - +96.6
     - +29.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_sf_pipe``
     - Large
     - 63,341
     - 35,821
     - 119,737
     - 104,958
     - 68
     - +46.6
     - +558.8
     - +72.8
     - +3.2
     - +576.3
     - +1231.1
     - +195.6
     - +66.3
     - 0
     - 0
     - equal
     - met
   * - ``fb_tracker``
     - Large
     - 147,701
     - 15,823
     - 198,469
     - 24,217
     - 0
     - +113.6
     - +299.8
     - +83.3
     - +17.4
     - +508.3
     - +1198.7
     - +174.4
     - +61.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_backinv``
     - Small
     - 7,628
     - 4,137
     - 13,593
     - 1,718
     - 0
     - +203.1
     - +345.7
     - +86.1
     - +18.7
     - +1356.5
     - +1629.4
     - +76.4
     - +18.7
     - 0
     - 0
     - equal
     - met
   * - ``fb_cfg``
     - Small
     - 5,364
     - 2,035
     - 8,623
     - 1,075
     - 0
     - +73.4
     - +337.3
     - +80.9
     - +15.8
     - +1306.6
     - +1603.8
     - +80.4
     - +26.1
     - 0
     - 0
     - equal
     - met
   * - ``fb_req_ingress``
     - Small
     - 11,616
     - 3,624
     - 16,340
     - 2,116
     - 0
     - +142.4
     - +326.8
     - +87.2
     - +18.3
     - +1289.3
     - +1600.6
     - +94.7
     - +24.9
     - 0
     - 0
     - equal
     - met
   * - ``fb_atomic``
     - Small
     - 15,586
     - 6,092
     - 23,604
     - 2,855
     - 0
     - +195.0
     - +677.1
     - +77.3
     - +16.2
     - +1689.4
     - +1796.6
     - +80.7
     - +20.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_mem_if``
     - Small
     - 56,025
     - 22,018
     - 83,478
     - 10,257
     - 0
     - +276.4
     - +761.2
     - +84.7
     - +18.3
     - +1279.1
     - +1594.7
     - +89.7
     - +27.0
     - 0
     - 0
     - equal
     - met
   * - ``fb_databuf``
     - Small
     - 38,261
     - 27,947
     - 71,053
     - 14,507
     - 4
     - +150.8
     - +662.6
     - +88.2
     - +18.6
     - +1266.1
     - +1581.8
     - +116.0
     - +34.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_snoop``
     - Small
     - 35,227
     - 16,941
     - 56,242
     - 7,299
     - 0
     - +247.0
     - +690.3
     - +83.6
     - +17.1
     - +1187.9
     - +1545.3
     - +87.7
     - +25.3
     - 0
     - 0
     - equal
     - met
   * - ``fb_sf_pipe``
     - Small
     - 25,829
     - 19,312
     - 53,610
     - 52,377
     - 36
     - +43.3
     - +615.6
     - +78.2
     - +21.0
     - +986.4
     - +1461.6
     - +145.9
     - +55.2
     - 0
     - 0
     - equal
     - met
   * - ``fb_tracker``
     - Small
     - 69,365
     - 6,333
     - 88,263
     - 11,085
     - 0
     - +98.4
     - +319.8
     - +83.6
     - +18.3
     - +618.7
     - +1272.1
     - +108.3
     - +36.1
     - 0
     - 0
     - equal
     - met

``fb_cfg`` was also laid out in the Small build from ``e324b51``, with the unit-border clock and its
layout hooks alone, and gave the same line. ``fb_sf_pipe`` was laid out first from ``c9fa422``, with
the captures of the SF pipe but before the split, and met every check in both builds too:

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Synthesis cells
     - Hold buffers
     - Routed cells
     - Area (um²)
     - Macros
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC
     - Recovery BC
     - Removal WC
     - Removal BC
     - DRC
     - Unrouted
     - Equivalence
     - Verdict
   * - ``fb_sf_pipe``
     - Large
     - 63,341
     - 34,567
     - 114,457
     - 104,443
     - 68
     - +91.2
     - +604.6
     - +78.3
     - +9.3
     - +697.6
     - +1303.0
     - +253.9
     - +103.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_sf_pipe``
     - Small
     - 25,829
     - 19,022
     - 53,155
     - 52,345
     - 36
     - +61.2
     - +624.4
     - +78.2
     - +22.1
     - +1009.6
     - +1431.0
     - +148.1
     - +49.6
     - 0
     - 0
     - equal
     - met

The split changed the names of the unit's registers and so the placement. Setup at WC moved from
+91.2 to +46.6 ps in the Large build and from +61.2 to +43.3 ps in the Small build, on the P4
results to ``result_o`` in the runs of ``f19e5b3``. Hold at BC of the Large build is met by 3.2 ps,
inside the 45 ps margin of the repair, at a write data pin of an SF macro behind its pin register.

The hold buffers came down in every unit, from 9 percent (``fb_backinv``, Small) to 69 percent
(``fb_tracker``, Large). Over the nine units they fell from 281,549 to 162,393 in the Large build
and from 163,131 to 108,439 in the Small build. The SF pipe's figures also include its RTL changes
since the release, the captured sources among them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Hold buffers, release
     - Hold buffers, unit-border clock
     - Change
   * - ``fb_backinv``
     - Large
     - 6,257
     - 5,541
     - -11 %
   * - ``fb_cfg``
     - Large
     - 3,642
     - 2,968
     - -19 %
   * - ``fb_req_ingress``
     - Large
     - 10,493
     - 7,317
     - -30 %
   * - ``fb_atomic``
     - Large
     - 14,637
     - 7,266
     - -50 %
   * - ``fb_mem_if``
     - Large
     - 35,957
     - 27,900
     - -22 %
   * - ``fb_databuf``
     - Large
     - 45,719
     - 35,555
     - -22 %
   * - ``fb_snoop``
     - Large
     - 41,674
     - 24,202
     - -42 %
   * - ``fb_sf_pipe``
     - Large
     - 72,283
     - 35,821
     - -50 %
   * - ``fb_tracker``
     - Large
     - 50,887
     - 15,823
     - -69 %
   * - ``fb_backinv``
     - Small
     - 4,545
     - 4,137
     - -9 %
   * - ``fb_cfg``
     - Small
     - 2,455
     - 2,035
     - -17 %
   * - ``fb_req_ingress``
     - Small
     - 4,311
     - 3,624
     - -16 %
   * - ``fb_atomic``
     - Small
     - 10,051
     - 6,092
     - -39 %
   * - ``fb_mem_if``
     - Small
     - 26,915
     - 22,018
     - -18 %
   * - ``fb_databuf``
     - Small
     - 37,082
     - 27,947
     - -25 %
   * - ``fb_snoop``
     - Small
     - 25,439
     - 16,941
     - -33 %
   * - ``fb_sf_pipe``
     - Small
     - 32,238
     - 19,312
     - -40 %
   * - ``fb_tracker``
     - Small
     - 20,095
     - 6,333
     - -68 %

The release figures are those of Release runs of layout below. The SF pipe of the Large build took
35,821 hold buffers against 63,341 synthesis cells, where the release run took 72,283 against
62,933.

The smallest and largest register clock latency of each corner, as ``syn/signoff.tcl`` took them
on the routed tree of each run of ``f19e5b3`` (``border_clock.rpt``), in ps. The border ports of each
unit were timed from these at sign-off.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - WC
     - BC
   * - ``fb_backinv``
     - Large
     - 97.5 to 120.0
     - 60.0 to 76.9
   * - ``fb_cfg``
     - Large
     - 89.2 to 109.1
     - 55.7 to 70.6
   * - ``fb_req_ingress``
     - Large
     - 143.8 to 173.7
     - 86.3 to 105.5
   * - ``fb_atomic``
     - Large
     - 134.3 to 161.3
     - 81.8 to 100.8
   * - ``fb_mem_if``
     - Large
     - 203.5 to 239.6
     - 122.1 to 148.8
   * - ``fb_databuf``
     - Large
     - 162.5 to 259.6
     - 98.8 to 161.0
   * - ``fb_snoop``
     - Large
     - 207.7 to 248.7
     - 125.0 to 156.8
   * - ``fb_sf_pipe``
     - Large
     - 427.1 to 527.4
     - 253.4 to 326.6
   * - ``fb_tracker``
     - Large
     - 273.9 to 315.1
     - 159.4 to 192.9
   * - ``fb_backinv``
     - Small
     - 89.6 to 111.0
     - 55.5 to 72.5
   * - ``fb_cfg``
     - Small
     - 77.3 to 95.7
     - 47.0 to 59.9
   * - ``fb_req_ingress``
     - Small
     - 100.5 to 122.6
     - 62.8 to 78.7
   * - ``fb_atomic``
     - Small
     - 131.2 to 148.7
     - 74.2 to 86.5
   * - ``fb_mem_if``
     - Small
     - 188.7 to 219.2
     - 109.8 to 133.7
   * - ``fb_databuf``
     - Small
     - 131.8 to 229.5
     - 79.9 to 139.8
   * - ``fb_snoop``
     - Small
     - 164.9 to 195.1
     - 96.2 to 122.3
   * - ``fb_sf_pipe``
     - Small
     - 289.1 to 411.3
     - 179.3 to 234.8
   * - ``fb_tracker``
     - Small
     - 200.9 to 235.4
     - 118.8 to 142.8

After the clock tree, with placement estimates for the wires, the SF pipe's latencies were 479.5 to
562.5 ps at WC and 288.7 to 355.7 ps at BC in the Large build, and 354.0 to 423.1 ps and 208.4 to
274.0 ps in the Small build. The repairs of global and detailed routing used the pins chosen then.
In the runs of ``c9fa422`` the routed latencies were 361.0 to 458.7 ps (WC) and 216.7 to 287.8 ps
(BC) in the Large build, and 315.6 to 438.9 ps and 202.8 to 273.2 ps in the Small build.

Release runs of layout
~~~~~~~~~~~~~~~~~~~~~~

Every unit of both builds was laid out by ``make pnr-unit UNIT=<unit> PNR_CORES=<n>`` (2 to 4 cores,
with ``SYNTH_BUILD=small`` for the Small build), up to four units at a time on 8 cores that other
jobs shared. A single ``make pnr`` over all units was not run end to end. The release commit is
``273da06``, and the runs were made as follows, each from a commit whose files of that unit (its
RTL, the modules it instantiates, ``fb_pkg``), ``syn/unit.sdc``, the unit's settings in
``syn/config.mk`` and ``tools/`` equal those of the release commit, which ``git diff`` shows:

- ``fb_sf_pipe`` in both builds from ``273da06`` itself.
- ``fb_tracker`` and ``fb_cfg`` in the Large build from ``9e0ecaa``, in the Small build from
  ``9b5b91a``.
- The other six units in both builds from ``81f2c97``, the commit before the release changes, whose
  RTL of these units the release does not change.

The table gives one line per unit as ``make pnr`` prints it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Synthesis cells
     - Hold buffers
     - Routed cells
     - Area (um²)
     - Macros
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC
     - Recovery BC
     - Removal WC
     - Removal BC
     - DRC
     - Unrouted
     - Equivalence
     - Verdict
   * - ``fb_backinv``
     - Large
     - 9,285
     - 6,257
     - 17,774
     - 2,206
     - 0
     - +319.0
     - +751.7
     - +95.2
     - +18.9
     - +742.1
     - +1361.0
     - +136.0
     - +44.4
     - 0
     - 0
     - equal
     - met
   * - ``fb_cfg``
     - Large
     - 7,071
     - 3,642
     - 12,553
     - 1,546
     - 0
     - +59.3
     - +290.5
     - +94.0
     - +17.3
     - +1264.0
     - +1606.7
     - +148.1
     - +45.1
     - 0
     - 0
     - equal
     - met
   * - ``fb_req_ingress``
     - Large
     - 35,004
     - 10,493
     - 49,580
     - 6,572
     - 0
     - +17.1
     - +261.6
     - +98.4
     - +17.9
     - +958.6
     - +1468.5
     - +184.0
     - +60.2
     - 0
     - 0
     - equal
     - met
   * - ``fb_atomic``
     - Large
     - 32,522
     - 14,637
     - 50,453
     - 6,037
     - 0
     - +22.9
     - +614.0
     - +95.6
     - +18.7
     - +1383.8
     - +1653.5
     - +148.3
     - +41.9
     - 0
     - 0
     - equal
     - met
   * - ``fb_mem_if``
     - Large
     - 67,364
     - 35,957
     - 109,113
     - 13,247
     - 0
     - +158.6
     - +672.2
     - +96.1
     - +18.1
     - +1144.3
     - +1549.9
     - +196.2
     - +62.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_databuf``
     - Large
     - 55,249
     - 45,719
     - 106,976
     - 18,580
     - 4
     - +126.4
     - +600.1
     - +93.8
     - +15.7
     - +1085.5
     - +1521.6
     - +216.1
     - +74.0
     - 0
     - 0
     - equal
     - met
   * - ``fb_snoop``
     - Large
     - 81,366
     - 41,674
     - 132,857
     - 16,357
     - 0
     - +102.3
     - +652.9
     - +90.6
     - +18.9
     - +949.9
     - +1453.7
     - +223.8
     - +73.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_sf_pipe``
     - Large
     - 62,933
     - 72,283
     - 150,787
     - 107,534
     - 68
     - -136.2
     - +439.8
     - +75.2
     - +6.3
     - +797.0
     - +1384.8
     - +471.2
     - +181.6
     - 0
     - 0
     - equal
     - missed
   * - ``fb_tracker``
     - Large
     - 147,303
     - 50,887
     - 232,629
     - 27,558
     - 0
     - +10.1
     - +527.7
     - +85.1
     - +16.3
     - +395.1
     - +1157.2
     - +265.0
     - +97.3
     - 0
     - 0
     - equal
     - met
   * - ``fb_backinv``
     - Small
     - 7,618
     - 4,545
     - 13,997
     - 1,746
     - 0
     - +250.9
     - +718.1
     - +95.7
     - +18.4
     - +1320.0
     - +1621.8
     - +159.9
     - +50.4
     - 0
     - 0
     - equal
     - met
   * - ``fb_cfg``
     - Small
     - 5,233
     - 2,455
     - 8,929
     - 1,107
     - 0
     - +86.3
     - +314.3
     - +95.1
     - +18.9
     - +1466.7
     - +1703.4
     - +131.1
     - +36.0
     - 0
     - 0
     - equal
     - met
   * - ``fb_req_ingress``
     - Small
     - 11,863
     - 4,311
     - 17,218
     - 2,183
     - 0
     - +69.4
     - +288.5
     - +94.3
     - +18.2
     - +1178.0
     - +1566.3
     - +169.8
     - +58.5
     - 0
     - 0
     - equal
     - met
   * - ``fb_atomic``
     - Small
     - 15,478
     - 10,051
     - 27,495
     - 3,249
     - 0
     - +84.9
     - +631.4
     - +93.6
     - +17.9
     - +1640.3
     - +1782.6
     - +154.4
     - +50.7
     - 0
     - 0
     - equal
     - met
   * - ``fb_mem_if``
     - Small
     - 55,616
     - 26,915
     - 88,011
     - 10,747
     - 0
     - +174.7
     - +682.8
     - +97.3
     - +17.6
     - +1075.0
     - +1514.9
     - +171.5
     - +59.0
     - 0
     - 0
     - equal
     - met
   * - ``fb_databuf``
     - Small
     - 38,411
     - 37,082
     - 80,228
     - 15,466
     - 4
     - +174.3
     - +602.7
     - +100.6
     - +18.4
     - +1350.4
     - +1642.8
     - +203.3
     - +68.6
     - 0
     - 0
     - equal
     - met
   * - ``fb_snoop``
     - Small
     - 35,418
     - 25,439
     - 65,292
     - 8,098
     - 0
     - +160.4
     - +672.9
     - +96.1
     - +18.0
     - +861.7
     - +1404.8
     - +154.2
     - +40.4
     - 0
     - 0
     - equal
     - met
   * - ``fb_sf_pipe``
     - Small
     - 24,996
     - 32,238
     - 64,720
     - 53,183
     - 36
     - -97.2
     - +559.3
     - +102.8
     - +24.9
     - +963.0
     - +1454.0
     - +360.2
     - +143.1
     - 0
     - 0
     - equal
     - missed
   * - ``fb_tracker``
     - Small
     - 68,342
     - 20,095
     - 101,863
     - 12,233
     - 0
     - +76.9
     - +610.0
     - +95.0
     - +19.8
     - +684.5
     - +1327.2
     - +200.8
     - +68.9
     - 0
     - 0
     - equal
     - met

In the release runs eight of nine units of each build met every check, and ``fb_sf_pipe`` missed setup at WC, by
136.2 ps in the Large build (at ``snoop_job_o``) and by 97.2 ps in the Small build (at a chip enable
register of bank 0). Every other check of the unit, hold included, is met in both builds.

``fb_sf_pipe`` was laid out three times after its macro pins were registered. The first run
(``9b5b91a``) was the registered pins alone, the second (``9e0ecaa``) gave each bank's address
register the row of its own candidate, without the bank conflict and the other banks' grants, and
the third is the release run above with the core at 50 percent. The first two ran at 65 percent.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Synthesis cells
     - Hold buffers
     - Routed cells
     - Area (um²)
     - Macros
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC
     - Recovery BC
     - Removal WC
     - Removal BC
     - DRC
     - Unrouted
     - Equivalence
     - Verdict
   * - ``fb_sf_pipe``
     - Large
     - 63,129
     - 56,327
     - 137,492
     - 106,676
     - 68
     - -115.5
     - +454.3
     - +67.1
     - +3.4
     - +847.2
     - +1411.6
     - +398.9
     - +149.1
     - 0
     - 0
     - equal
     - missed
   * - ``fb_sf_pipe``
     - Small
     - 25,149
     - 24,256
     - 57,900
     - 52,657
     - 36
     - -17.5
     - +595.2
     - +76.8
     - +19.5
     - +743.4
     - +1354.3
     - +407.9
     - +164.5
     - 0
     - 0
     - equal
     - missed
   * - ``fb_sf_pipe``
     - Large
     - 62,933
     - 26,913
     - 111,968
     - 104,355
     - 68
     - -181.0
     - +451.2
     - -19.4
     - -43.3
     - +325.1
     - +1149.9
     - +180.8
     - +44.0
     - 0
     - 0
     - equal
     - missed
   * - ``fb_sf_pipe``
     - Small
     - 24,996
     - 9,059
     - 41,535
     - 51,300
     - 36
     - +58.3
     - +588.1
     - -191.3
     - -137.8
     - +475.6
     - +1222.9
     - +240.1
     - +80.0
     - 0
     - 0
     - equal
     - missed

The first two lines are the first run, the next two the second. The best setup at WC is the first
run's, 115.5 ps short in the Large build at ``snoop_job_valid_o`` and 17.5 ps short in the Small
build at an address register, each with every other check met. The second run met setup in the
Small build by 58.3 ps but left hold 191.3 ps short, because hold repair found no room for its
buffers. Before the pin registers, the same unit met every check in the Small build and missed
setup at WC by 45.0 ps in the Large build.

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
of ``dv/tests/top_tests.txt``, and ``SYNTH_BUILD=small`` takes the Small netlist, which needs a test of
that build. On the netlists of ``make synth`` on the release commit ``273da06``, ``top_rs_basic``
passed on the Large netlist (886 cycles) and ``top_latency_small`` on the Small netlist (884
cycles), and every listed output was known in each of the 876 and 874 cycles after reset. On the
netlists of ``f19e5b3``, ``top_rs_basic`` passed on the Large netlist (892 cycles) and
``top_latency_small`` on the Small netlist (886 cycles), with every listed output known in each of
the 882 and 876 cycles after reset. On the netlists of ``4046b7d`` the same two tests passed with
the same cycle counts, and every listed output was known in each of the 882 and 876 cycles after
reset.

Not checked in layout
~~~~~~~~~~~~~~~~~~~~~

- The wires between units. Each border is timed against the budgets of its two sides, which leave
  10 percent of the period for the wire between them. The routed wires of the slice are never
  timed, because the slice is not laid out whole.
- Recovery and removal before the clock tree. ``rst_ni`` is a false path up to clock tree synthesis,
  because the reset is not buffered before placement. From the clock tree on it is timed at every
  register (see Reset).
- The reset synchronizer and the reset wires of ``fb_home_slice`` outside the units. The units take
  the reset at 25 percent of the period, and the top-level run keeps ``rst_ni`` a false path.
- DRC and LVS beyond the router's own check. The platform has no sign-off deck for them.

Synthesis with the proxy
------------------------

The proxy changed every unit but ``fb_mem_if``. Their layouts follow under Layout
with the proxy. Before them we ran ``make synth-unit`` on the units that grew most, at
2.6 ns at the slow corner with the unit budgets of ``syn/unit.sdc`` of that time,
in which every port of ``fb_link`` had the default budget of 55 percent. The
tracker was run on the merged sources. The SF pipe, the ingress and the
configuration block were run on their own sources before the merge, which the
later merges did not change. Every run met the clock, found no path through the
unit without a register and no fault in the registered-output check.

.. list-table::
   :header-rows: 1
   :widths: 20 10 18 22 30

   * - Unit
     - Build
     - Estimate slack
     - Netlist slack (ideal clock, no repair)
     - Cells, notes
   * - ``fb_tracker``
     - Large
     - +33 ps
     - -287 ps
     - 272,227 (about 194,000 before the proxy); worst path from
       ``victim_query_line_i`` into an entry's request flags
   * - ``fb_tracker``
     - Small
     - +27 ps
     - -302 ps
     - 129,738
   * - ``fb_sf_pipe``
     - Large
     - +5 ps
     - -333 ps
     - -346 ps netlist slack on the commit before the proxy
   * - ``fb_sf_pipe``
     - Small
     - +19 ps
     - -217 ps
     -
   * - ``fb_req_ingress``
     - Large
     - +12 ps
     - -81 ps
     - +13 ps netlist slack before, the new gateway grant on the worst path
   * - ``fb_cfg``
     - Large
     - +18 ps
     - -90 ps
     - -72 ps netlist slack before

These figures predate the mends of the layouts below, which changed the tracker, the
ingress, the snoop unit, the SF pipe, the back-invalidation unit and the link unit.

Layout with the proxy
---------------------

Every unit that the proxy or the later mends changed was laid out again in both builds with
``make pnr-unit``, each from the commit below, whose RTL of that unit, constraints and layout
settings are those of the sources as they stand (``git diff`` of the unit's files, ``syn/`` and
``tools/`` from that commit on). Every layout met every check: every net routed, no router DRC
violation, no negative setup, hold, recovery or removal slack at WC or BC, the routed netlist equal
to the RTL, no path through the unit without a register, and no fault of the registered-output
check in ``fb_cfg``, ``fb_req_ingress``, ``fb_tracker`` and ``fb_backinv``. ``fb_tracker`` Large
meets setup at WC by only 0.5 ps. ``fb_mem_if``, which
neither the proxy nor the mends changed, keeps its layout under Results of make pnr. Slacks are in
ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Commit
     - Synthesis cells
     - Hold buffers
     - Routed cells
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
   * - ``fb_atomic``
     - Large
     - ``2dcb717``
     - 36,611
     - 7,218
     - 47,366
     - +82.1
     - +617.2
     - +75.8
     - +17.5
   * - ``fb_atomic``
     - Small
     - ``2dcb717``
     - 16,522
     - 6,202
     - 24,801
     - +104.9
     - +641.6
     - +83.0
     - +17.5
   * - ``fb_backinv``
     - Large
     - ``d849cd4``
     - 13,605
     - 5,580
     - 22,474
     - +119.1
     - +338.6
     - +78.0
     - +17.8
   * - ``fb_backinv``
     - Small
     - ``d849cd4``
     - 11,969
     - 4,761
     - 19,620
     - +129.8
     - +332.2
     - +81.4
     - +16.8
   * - ``fb_cfg``
     - Large
     - ``3f7dd18``
     - 14,195
     - 7,062
     - 24,621
     - +101.6
     - +328.7
     - +72.9
     - +17.2
   * - ``fb_cfg``
     - Small
     - ``3f7dd18``
     - 11,928
     - 5,751
     - 20,469
     - +75.2
     - +341.8
     - +77.3
     - +16.8
   * - ``fb_databuf``
     - Large
     - ``b38cf38``
     - 73,354
     - 43,799
     - 126,095
     - +95.3
     - +626.5
     - +81.2
     - +13.9
   * - ``fb_databuf``
     - Small
     - ``b38cf38``
     - 54,262
     - 35,867
     - 96,881
     - +75.6
     - +627.5
     - +76.0
     - +11.0
   * - ``fb_link``
     - Large
     - ``b38cf38``
     - 9,800
     - 14,862
     - 27,395
     - +266.3
     - +722.3
     - +92.7
     - +10.5
   * - ``fb_link``
     - Small
     - ``b38cf38``
     - 7,465
     - 12,795
     - 22,805
     - +180.8
     - +675.5
     - +74.8
     - +15.4
   * - ``fb_req_ingress``
     - Large
     - ``3f7dd18``
     - 41,672
     - 7,472
     - 54,377
     - +56.4
     - +316.3
     - +90.1
     - +18.5
   * - ``fb_req_ingress``
     - Small
     - ``3f7dd18``
     - 14,467
     - 4,586
     - 20,854
     - +129.1
     - +335.4
     - +72.8
     - +17.2
   * - ``fb_sf_pipe``
     - Large
     - ``096547d``
     - 69,463
     - 45,739
     - 137,040
     - +53.0
     - +591.6
     - +93.2
     - +20.8
   * - ``fb_sf_pipe``
     - Small
     - ``096547d``
     - 27,917
     - 24,648
     - 61,887
     - +41.3
     - +600.0
     - +94.5
     - +24.9
   * - ``fb_snoop``
     - Large
     - ``47df007``
     - 86,345
     - 22,225
     - 118,838
     - +153.7
     - +643.7
     - +78.6
     - +16.9
   * - ``fb_snoop``
     - Small
     - ``47df007``
     - 42,133
     - 16,407
     - 63,337
     - +203.6
     - +665.1
     - +64.8
     - +14.5
   * - ``fb_tracker``
     - Large
     - ``2c08cba``
     - 272,195
     - 22,851
     - 363,877
     - +0.5
     - +273.1
     - +52.9
     - +12.6
   * - ``fb_tracker``
     - Small
     - ``2c08cba``
     - 131,475
     - 9,493
     - 173,552
     - +69.5
     - +290.6
     - +71.4
     - +17.8

The layouts took these changes of the constraints and settings:

- The link port of ``fb_link``, ``link_remote_ready_i`` of ``fb_cfg`` and ``link_out_credit_i`` of
  ``fb_databuf`` take the slice budgets (see Port budgets).
- The back-invalidation entry lines (``line_o`` of ``fb_backinv``) leave its entry registers and
  take 80 percent, and the tracker reads them (``bi_line_i``) at 30 percent. The
  registered-output check covers the lines.
- ``fb_backinv`` has about 2,940 pins, more than a core at 45 percent takes on every second track,
  so its pins take every track (``PLACE_PINS_ARGS`` in ``syn/config.mk``).
- The retry, grant and error responses of ``fb_req_ingress`` (``rsp_valid_o``, ``rsp_flit_o``) and
  the marks of the admitted request (``admit_mark_o``) leave registers and take 80 percent, and the
  tracker reads them at 30 percent. The registered-output check covers them.
- The flag of a raised class reservation not yet backed (``reserve_raise_o`` of ``fb_req_ingress``)
  leaves a register and takes 80 percent, and ``fb_cfg`` reads it at 30 percent. The
  registered-output check covers it.
- The clock tree of ``fb_tracker`` takes the skew limit of ``fb_sf_pipe`` (75 ps, ``tools/pnr.mk``).
  Without it the tree over about 370,000 cells spans a wide range of register latencies, and every
  border input, whose early arrival is taken from the earliest register, gets hold buffers.

``make synth-units`` on ``d849cd4`` met the clock in every unit of both builds, with no path
through a unit without a register and no fault of the registered-output check, from 0 ps
(``fb_snoop`` Small) and +3 ps (``fb_databuf`` Large) to +93 ps (``fb_mem_if`` Small).
``fb_cfg``, ``fb_req_ingress`` and ``fb_tracker`` changed since, and their synthesis in the
layout runs of ``2c08cba`` (``fb_tracker``) and ``3f7dd18`` (the other two) met the same checks.
``make synth`` on ``3f7dd18`` met the clock in both builds, Large +101 ps (728,940 cells) and
Small +105 ps (390,969 cells), with -260 ps and -234 ps of netlist slack on ideal clocks without
repair. ``make gate-test`` on these netlists passed in both builds
(top_rs_basic, 892 cycles, and top_latency_small, 886 cycles), with every listed control output,
the link port's included, known in every cycle after reset.

Open issues
-----------

- The admitted request's valid (``admit_valid_i`` of ``fb_sf_pipe``) is the one input of the P0
  choice that neither leaves a register of its driving unit nor is captured at the pipe's border.
  It keeps the default 55 percent and selects only at the end of the choice (see Port budgets).
  Capturing it would lose the cycle that the 8-cycle latency does not have, and registering it in
  ``fb_req_ingress`` needs its admission decision a cycle earlier.
- The SF macros count as registers for the unit-border clock. In every run of ``fb_sf_pipe`` the
  smallest latency at each corner was that of a macro clock pin, so the border is timed from it.
  Against the flip-flops alone this is conservative for the hold of the inputs and the setup of the
  outputs, by an amount that was not measured.
- The reference pins of the border delays are chosen after the clock tree and again before
  sign-off. The repairs of global routing and detailed routing use the pins of the first choice,
  whose latencies can differ from the routed extremes by some tens of ps (see the latencies under
  Results of make pnr), so a routed unit can read worse at sign-off than in its last repair.
- The netlist slack of the whole slice, timed with ideal clocks and no repair, is -299 ps in the
  Large build and -181 ps in the Small build on ``4046b7d`` (``make synth``, estimates +99 ps with
  591,737 cells and +52 ps with 307,114 cells, the estimate's worst paths inside ``fb_mem_if``). Before that
  it was -298 ps in the
  Large build, inside ``fb_snoop`` (``slot_outstanding_q`` to ``u_done_arb.mask_q``), and -269 ps in
  the Small build, from ``paddr_i`` at the slice port to an error overflow register of ``fb_cfg``
  (``make synth`` on ``f19e5b3``). The synthesis estimate meets by 110 ps and 97 ps, and the unit
  layouts of both units met these paths after repair. On the release commit the figures were -271 ps
  inside ``fb_req_ingress`` and -286 ps from ``paddr_i`` to ``irq_o``, with estimates of 109 ps and
  69 ps. The paths
  between units are timed in layout only against the budgets of their two sides, and the wires
  between the units only against the 10 percent margin.

Not run
-------

- Hold timing and the fast corner in synthesis. Synthesis times setup at the slow corner only, and
  hold is left to layout.
- Recovery and removal in synthesis, where ``rst_ni`` is a false path in both constraint files.
- Equivalence of the synthesized netlists with the RTL. The checks on the routed units and the
  gate-level test of the whole slice are described under Layout.
- Repeats of the synthesis runs. Each figure comes from one run.
