// SNP out credit properties of fb_snoop.
module fb_snoop_props
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,
  input agent_mask_t agent_snoopable_i,
  input logic [2:0] job_valid_i,
  input snoop_job_t [2:0] job_i,
  input logic snp_credit_i,
  input logic rsp_valid_i,
  input fb_rsp_flit_t rsp_flit_i,
  input logic dat_arrival_valid_i,
  input dat_arrival_t dat_arrival_i
);

  logic snp_valid;
  logic [CreditW-1:0] snp_credits;

  fb_snoop_small dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (init_done_i),
    .agent_snoopable_i  (agent_snoopable_i),
    .job_valid_i        (job_valid_i),
    .job_i              (job_i),
    .snp_valid_o        (snp_valid),
    .snp_flit_o         (),
    .snp_credit_i       (snp_credit_i),
    .rsp_valid_i        (rsp_valid_i),
    .rsp_flit_i         (rsp_flit_i),
    .rsp_credit_o       (),
    .dat_arrival_valid_i(dat_arrival_valid_i),
    .dat_arrival_i      (dat_arrival_i),
    .done_valid_o       (),
    .done_slot_o        (),
    .done_summary_o     (),
    .comp_ack_valid_o   (),
    .comp_ack_slot_o    (),
    .comp_ack_src_o     (),
    .dat_expect_o       (),
    .err_o              (),
    .perf_o             (),
    .snp_credits_o      (snp_credits)
  );

  fb_credit_check #(
    .Max   (OutCreditMax),
    .CountW(CreditW)
  ) u_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .credit_i(snp_credit_i),
    .flit_i  (snp_valid),
    .count_i (snp_credits)
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end
`endif

endmodule
