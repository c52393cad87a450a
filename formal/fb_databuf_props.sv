// DAT out credit properties of fb_databuf.
module fb_databuf_props
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,
  input logic [NumSlots-1:0] snoop_expect_i,
  input logic [TrkEntries-1:0] write_expect_i,
  input logic [TrkEntries-1:0] evict_expect_i,
  input logic [TrkEntries-1:0] atomic_expect_i,
  input logic dat_in_valid_i,
  input fb_dat_flit_t dat_in_flit_i,
  input logic dat_out_credit_i,
  input logic [1:0] clear_valid_i,
  input slot_t [1:0] clear_slot_i,
  input logic send_valid_i,
  input dat_send_t send_i,
  input logic mem_wr_valid_i,
  input slot_t mem_wr_slot_i,
  input logic mem_wr_beat_i,
  input data_t mem_wr_data_i,
  input logic mem_rd_valid_i,
  input slot_t mem_rd_slot_i,
  input logic mem_rd_beat_i,
  input logic atom_rd_valid_i,
  input slot_t atom_rd_slot_i,
  input logic atom_rd_flit_i,
  input logic atom_wr_valid_i,
  input slot_t atom_wr_slot_i,
  input logic atom_wr_flit_i,
  input data_t atom_wr_data_i,
  input data_t atom_result_data_i,
  input be_t atom_result_be_i
);

  logic dat_in_credit_o;
  logic dat_out_valid_o;
  fb_dat_flit_t dat_out_flit_o;
  logic arrival_valid_o;
  dat_arrival_t arrival_o;
  logic send_ready_o;
  logic sent_valid_o;
  slot_t sent_slot_o;
  logic mem_rd_ready_o;
  logic mem_rd_data_valid_o;
  data_t mem_rd_data_o;
  be_t mem_rd_strb_o;
  logic atom_rd_ready_o;
  logic atom_rd_data_valid_o;
  data_t atom_rd_data_o;
  logic atom_wr_ready_o;
  logic atom_result_valid_o;
  slot_t atom_result_slot_o;
  logic atom_result_flit_o;
  err_event_t err_o;
  logic [CreditW-1:0] out_credits_o;

  fb_databuf_small dut (.*);

  fb_credit_check #(
    .Max   (OutCreditMax),
    .CountW(CreditW)
  ) u_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .credit_i(dat_out_credit_i),
    .flit_i  (dat_out_valid_o),
    .count_i (out_credits_o)
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end
`endif

endmodule
