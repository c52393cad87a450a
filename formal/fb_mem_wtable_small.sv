// fb_mem_wtable read as a proof block, without its simulation assertions.
module fb_mem_wtable_small
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [1:0] wr_valid_i,
  input mem_write_t [1:0] wr_i,
  output logic [1:0] wr_ready_o,
  output logic job_valid_o,
  output slot_t job_slot_o,
  output logic job_strobed_o,
  input logic job_ready_i,
  input line_t read_line_i,
  input logic read_issue_i,
  output logic read_hit_o,
  output logic [WriteTableW-1:0] read_hit_index_o,
  output logic read_hit_queued_o,
  output logic alloc_valid_o,
  output logic [WriteTableW-1:0] alloc_index_o,
  output line_t alloc_line_o,
  output logic aw_valid_o,
  output logic [WriteTableW-1:0] aw_index_o,
  output line_t aw_line_o,
  input logic aw_ready_i,
  input logic b_valid_i,
  input logic [WriteTableW-1:0] b_index_i,
  output line_t b_line_o,
  output logic idle_o
);

  fb_mem_wtable u_table (.*);

endmodule
