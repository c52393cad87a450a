// fb_snoop with its SNP credit count brought out for the proof.
module fb_snoop_small
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,
  input agent_mask_t agent_snoopable_i,
  input logic [2:0] job_valid_i,
  input snoop_job_t [2:0] job_i,
  output logic snp_valid_o,
  output fb_snp_flit_t snp_flit_o,
  input logic snp_credit_i,
  input logic rsp_valid_i,
  input fb_rsp_flit_t rsp_flit_i,
  output logic rsp_credit_o,
  input logic dat_arrival_valid_i,
  input dat_arrival_t dat_arrival_i,
  output logic done_valid_o,
  output slot_t done_slot_o,
  output snp_summary_t done_summary_o,
  output txn_t done_stash_txn_o,
  output logic comp_ack_valid_o,
  output slot_t comp_ack_slot_o,
  output agent_t comp_ack_src_o,
  output logic [NumSlots-1:0] dat_expect_o,
  output err_event_t err_o,
  output perf_vec_t perf_o,
  output logic [CreditW-1:0] snp_credits_o
);

  fb_snoop u_snoop (.*);

  assign snp_credits_o = u_snoop.snp_credit_q;

endmodule
