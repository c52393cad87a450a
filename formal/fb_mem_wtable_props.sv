// Line hazard properties of fb_mem_wtable for one watched line.
module fb_mem_wtable_props
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [1:0] wr_valid_i,
  input mem_write_t [1:0] wr_i,
  input logic job_ready_i,
  input line_t read_line_i,
  input logic read_issue_i,
  input logic aw_ready_i,
  input logic b_valid_i,
  input logic [WriteTableW-1:0] b_index_i,
  input line_t watch_line_i  // held for the whole run
);

  logic [1:0] wr_ready;
  logic read_hit;
  logic aw_valid;
  logic [WriteTableW-1:0] aw_index;
  line_t aw_line;

  fb_mem_wtable_small dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wr_valid_i      (wr_valid_i),
    .wr_i            (wr_i),
    .wr_ready_o      (wr_ready),
    .job_valid_o     (),
    .job_slot_o      (),
    .job_strobed_o   (),
    .job_ready_i     (job_ready_i),
    .read_line_i     (read_line_i),
    .read_issue_i    (read_issue_i),
    .read_hit_o      (read_hit),
    .read_hit_index_o(),
    .read_hit_queued_o(),
    .alloc_valid_o   (),
    .alloc_index_o   (),
    .alloc_line_o    (),
    .aw_valid_o      (aw_valid),
    .aw_index_o      (aw_index),
    .aw_line_o       (aw_line),
    .aw_ready_i      (aw_ready_i),
    .b_valid_i       (b_valid_i),
    .b_index_i       (b_index_i),
    .b_line_o        (),
    .idle_o          ()
  );

  // MEMORY SIDE AND WATCHED LINE
  logic [WriteTableEntries-1:0] issued_q;  // AW accepted, B not yet seen
  logic watch_busy_q;  // a write to the watched line is on AW or waits for its B
  logic [WriteTableW-1:0] watch_index_q;
  logic watch_on_aw;
  logic watch_busy;

  assign watch_on_aw = aw_valid && aw_line == watch_line_i;
  assign watch_busy  = watch_busy_q || watch_on_aw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      watch_busy_q <= 1'b0;
      watch_index_q <= '0;
    end else begin
      if (b_valid_i) begin
        issued_q[b_index_i] <= 1'b0;
      end
      if (aw_valid && aw_ready_i) begin
        issued_q[aw_index] <= 1'b1;
      end
      if (watch_on_aw) begin
        watch_busy_q <= 1'b1;
        watch_index_q <= aw_index;
      end else if (b_valid_i && b_index_i == watch_index_q) begin
        watch_busy_q <= 1'b0;
      end
    end
  end

  logic hazard_seen;
  logic single_write;

  assign hazard_seen  = !(read_line_i == watch_line_i && watch_busy) || read_hit;
  assign single_write = !(watch_busy_q && watch_on_aw && aw_index != watch_index_q);

`ifdef FORMAL
  logic started_q = 1'b0;
  line_t watch_first_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_first_q <= watch_line_i;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (watch_line_i == watch_first_q);
    if (b_valid_i) assume (issued_q[b_index_i]);
  end

  a_hazard_seen : assert property (@(posedge clk_i) !rst_ni || hazard_seen);
  a_single_write : assert property (@(posedge clk_i) !rst_ni || single_write);
  c_read_held : cover property (@(posedge clk_i) rst_ni && watch_busy_q && read_line_i == watch_line_i && read_hit);
`else
  a_hazard_seen_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_line_i == watch_line_i && watch_busy |-> read_hit);
  a_single_write_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_busy_q && watch_on_aw |-> aw_index == watch_index_q);
`endif

endmodule
