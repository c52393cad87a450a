// RSP out credit properties of fb_trk_rsp.
module fb_trk_rsp_props
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic trk_valid_i,
  input fb_rsp_flit_t trk_flit_i,
  input logic ing_valid_i,
  input fb_rsp_flit_t ing_flit_i,
  input logic rsp_credit_i
);

  logic trk_ready;
  logic ing_ready;
  logic rsp_valid;
  fb_rsp_flit_t rsp_flit;
  logic [CreditW-1:0] credits;

  fb_trk_rsp_small dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .trk_valid_i (trk_valid_i),
    .trk_flit_i  (trk_flit_i),
    .trk_ready_o (trk_ready),
    .ing_valid_i (ing_valid_i),
    .ing_flit_i  (ing_flit_i),
    .ing_ready_o (ing_ready),
    .rsp_valid_o (rsp_valid),
    .rsp_flit_o  (rsp_flit),
    .rsp_credit_i(rsp_credit_i),
    .credits_o   (credits)
  );

  fb_credit_check #(
    .Max   (OutCreditMax),
    .CountW(CreditW)
  ) u_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .credit_i(rsp_credit_i),
    .flit_i  (rsp_valid),
    .count_i (credits)
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  a_one_ready : assert property (@(posedge clk_i) !rst_ni || !(trk_ready && ing_valid_i && ing_ready));
`else
  a_one_ready_sva : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    !(trk_ready && ing_valid_i && ing_ready));
`endif

endmodule
