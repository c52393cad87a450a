// SF pipe front end: the P0 choice, the macro read from PA to P2 and the SF array.
module fb_sf_front
  import fb_pkg::*;
#(
  parameter int unsigned PipeIndex = 0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic [3:0] sweep_share_i,
  input way_mask_t way_live_i,
  output logic open_o,  // no initialization write left to reach a macro

  // Operations in, highest priority first
  input logic hi_valid_i,
  input pipe_op_t hi_op_i,
  output logic hi_ready_o,
  input logic sweep_valid_i,
  input pipe_op_t sweep_op_i,
  output logic sweep_ready_o,
  input logic lo_valid_i,
  input pipe_op_t lo_op_i,
  output logic lo_ready_o,

  // Admitted request
  input logic admit_valid_i,
  input req_info_t admit_req_i,
  input logic admit_free_i,
  input slot_t admit_slot_i,
  output logic admit_taken_o,
  input logic admit_clear_i,

  // P1 and P2
  output set_t p1_set_o,
  output logic p2_valid_o,
  output pipe_op_t p2_op_o,
  output set_t p2_set_o,
  output way_mask_t p2_live_o,  // ways checked: live now and read at P0
  output dir_entry_t [SfWays-1:0] p2_entries_o,
  output way_mask_t p2_fix_o,
  output way_mask_t p2_corrected_o,
  output way_mask_t p2_tag_err_o,
  output way_mask_t p2_body_err_o,
  output plru_t p2_plru_o,
  output logic p2_tag_lost_o,
  output logic p2_plru_fix_o,

  // P5 write of one bank
  input logic write_valid_i,
  input logic [BankW-1:0] write_bank_i,
  input set_t write_set_i,
  input way_mask_t write_ways_i,
  input dir_entry_t [SfWays-1:0] write_entries_i,
  input logic write_plru_i,
  input plru_t plru_i,
  input logic tag_lost_i
);

  // ==========================================================================
  // P0 CHOICE
  // ==========================================================================

  logic open;
  logic p0_valid;
  logic p0_admit;
  pipe_op_t p0_op;
  set_t p0_set;
  logic [BanksPerPipe-1:0] p0_read_banks;
  logic [BanksPerPipe-1:0][BankRowW-1:0] p0_read_rows;
  logic admit_ok;
  logic admit_candidate;
  pipe_op_t admit_op;

  // The request, the free flag and the slot leave registers of their units and come early. The
  // valid comes late, and the choice takes it last.
  assign admit_ok = admit_free_i && (line_pipe(admit_req_i.line) == PipeIndex[0]);
  assign admit_candidate = admit_valid_i && admit_ok;

  // The lookup that the tracker would issue for the new entry
  always_comb begin
    admit_op      = '0;
    admit_op.kind = PIPE_LOOKUP;
    admit_op.slot = admit_slot_i;
    admit_op.req  = admit_req_i;
  end

  fb_sf_arb u_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sweep_share_i(sweep_share_i),
    .open_i       (open),
    .bank_write_i (write_valid_i),
    .bank_i       (write_bank_i),
    .hi_valid_i   (hi_valid_i),
    .hi_op_i      (hi_op_i),
    .hi_ready_o   (hi_ready_o),
    .sweep_valid_i(sweep_valid_i),
    .sweep_op_i   (sweep_op_i),
    .sweep_ready_o(sweep_ready_o),
    .lo_valid_i   (lo_valid_i),
    .lo_op_i      (lo_op_i),
    .lo_ready_o   (lo_ready_o),
    .admit_valid_i(admit_valid_i),
    .admit_ok_i   (admit_ok),
    .admit_op_i   (admit_op),
    .valid_o      (p0_valid),
    .op_o         (p0_op),
    .admit_o      (p0_admit),
    .read_banks_o (p0_read_banks),
    .read_rows_o  (p0_read_rows)
  );

  assign p0_set = line_set(p0_op.req.line);

  // ==========================================================================
  // SF ARRAY, PA, P1 AND P2
  // ==========================================================================

  logic pa_valid_q;
  logic pa_admit_q;
  pipe_op_t pa_op_q;
  set_t pa_set_q;
  way_mask_t pa_read_q;
  logic pa_valid;  // after the admission verdict
  logic p1_valid_q;
  pipe_op_t p1_op_q;
  set_t p1_set_q;
  way_mask_t p1_read_q;
  logic p2_valid_q;
  pipe_op_t p2_op_q;
  set_t p2_set_q;
  way_mask_t p2_read_q;
  way_mask_t p2_live;

  fb_sf_array u_array (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .open_o         (open),
    .read_banks_i   (p0_read_banks),
    .read_rows_i    (p0_read_rows),
    .read_ways_i    (way_live_i),
    .live_i         (p2_live),
    .entries_o      (p2_entries_o),
    .fix_o          (p2_fix_o),
    .corrected_o    (p2_corrected_o),
    .tag_err_o      (p2_tag_err_o),
    .body_err_o     (p2_body_err_o),
    .plru_o         (p2_plru_o),
    .tag_lost_o     (p2_tag_lost_o),
    .plru_fix_o     (p2_plru_fix_o),
    .write_valid_i  (write_valid_i),
    .write_set_i    (write_set_i),
    .write_ways_i   (write_ways_i),
    .write_entries_i(write_entries_i),
    .write_plru_i   (write_plru_i),
    .plru_i         (plru_i),
    .tag_lost_i     (tag_lost_i)
  );

  assign open_o = open;

  // An admitted lookup that the tracker does not call clear is dropped in PA, before
  // anything acts on it. Its read is wasted.
  assign pa_valid = pa_valid_q && (!pa_admit_q || admit_clear_i);
  assign admit_taken_o = pa_admit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pa_valid_q <= 1'b0;
      pa_admit_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      pa_read_q  <= '0;
      p1_read_q  <= '0;
      p2_read_q  <= '0;
    end else begin
      pa_valid_q <= p0_valid;
      pa_admit_q <= p0_admit;
      p1_valid_q <= pa_valid;
      p2_valid_q <= p1_valid_q;
      pa_read_q  <= p0_valid ? way_live_i : '0;
      p1_read_q  <= pa_valid ? pa_read_q : '0;
      p2_read_q  <= p1_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pa_op_q  <= p0_op;
    pa_set_q <= p0_set;
    p1_op_q  <= pa_op_q;
    p1_set_q <= pa_set_q;
    p2_op_q  <= p1_op_q;
    p2_set_q <= p1_set_q;
  end

  // A way is checked only if it is live now and was read at P0.
  assign p2_live = way_live_i & p2_read_q;

  assign p1_set_o = p1_set_q;
  assign p2_valid_o = p2_valid_q;
  assign p2_op_o = p2_op_q;
  assign p2_set_o = p2_set_q;
  assign p2_live_o = p2_live;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_valid |-> (line_pipe(
      p0_op.req.line
  ) == PipeIndex[0]));

  // Admitted lookups
  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_admit |-> p0_valid && admit_candidate);

  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_taken_o |-> pa_valid_q);

  // an admitted op dropped in PA never reaches P1
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pa_valid_q && pa_admit_q && !admit_clear_i |=> !p1_valid_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_valid_q |-> $past(pa_valid_q));

endmodule
