// fb_databuf with its DAT out credit count brought out for the proof.
module fb_databuf_small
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
  output logic dat_in_credit_o,
  output logic dat_out_valid_o,
  output fb_dat_flit_t dat_out_flit_o,
  input logic dat_out_credit_i,
  output logic arrival_valid_o,
  output dat_arrival_t arrival_o,
  input logic [1:0] clear_valid_i,
  input slot_t [1:0] clear_slot_i,
  input logic send_valid_i,
  input dat_send_t send_i,
  output logic send_ready_o,
  output logic sent_valid_o,
  output slot_t sent_slot_o,
  input logic mem_wr_valid_i,
  input slot_t mem_wr_slot_i,
  input logic mem_wr_beat_i,
  input data_t mem_wr_data_i,
  input logic mem_rd_valid_i,
  input slot_t mem_rd_slot_i,
  input logic mem_rd_beat_i,
  output logic mem_rd_ready_o,
  output logic mem_rd_data_valid_o,
  output data_t mem_rd_data_o,
  output be_t mem_rd_strb_o,
  input logic atom_rd_valid_i,
  input slot_t atom_rd_slot_i,
  input logic atom_rd_flit_i,
  output logic atom_rd_ready_o,
  output logic atom_rd_data_valid_o,
  output data_t atom_rd_data_o,
  input logic atom_wr_valid_i,
  input slot_t atom_wr_slot_i,
  input logic atom_wr_flit_i,
  input data_t atom_wr_data_i,
  output logic atom_wr_ready_o,
  output logic atom_result_valid_o,
  output slot_t atom_result_slot_o,
  output logic atom_result_flit_o,
  input data_t atom_result_data_i,
  input be_t atom_result_be_i,
  output err_event_t err_o,
  output logic [CreditW-1:0] out_credits_o
);

  // LINK SIDE
  // The proof is about DAT out and its credits, so the link inputs stay idle
  logic link_dat_valid_i;
  slot_t link_dat_slot_i;
  fb_dat_flit_t link_dat_i;
  logic link_dat_free_o;
  logic link_arrival_valid_o;
  dat_arrival_t link_arrival_o;
  logic bi_send_valid_i;
  dat_send_t bi_send_i;
  logic bi_send_ready_o;
  logic bi_sent_valid_o;
  slot_t bi_sent_slot_o;
  logic link_out_credit_i;
  logic link_out_valid_o;
  fb_dat_flit_t link_out_flit_o;
  logic link_out_ready_i;
  err_event_t link_err_o;

  assign link_dat_valid_i = 1'b0;
  assign link_dat_slot_i = '0;
  assign link_dat_i = '0;
  assign bi_send_valid_i = 1'b0;
  assign bi_send_i = '0;
  assign link_out_credit_i = 1'b0;
  assign link_out_ready_i = 1'b1;

  fb_databuf u_buf (.*);

  assign out_credits_o = u_buf.out_credits_q;

endmodule
