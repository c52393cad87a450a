// fb_trk_rsp with its credit count brought out for the proof.
module fb_trk_rsp_small
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic trk_valid_i,
  input fb_rsp_flit_t trk_flit_i,
  output logic trk_ready_o,
  input logic ing_valid_i,
  input fb_rsp_flit_t ing_flit_i,
  output logic ing_ready_o,
  output logic rsp_valid_o,
  output fb_rsp_flit_t rsp_flit_o,
  input logic rsp_credit_i,
  output logic [CreditW-1:0] credits_o
);

  fb_trk_rsp u_rsp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .trk_valid_i (trk_valid_i),
    .trk_flit_i  (trk_flit_i),
    .trk_ready_o (trk_ready_o),
    .ing_valid_i (ing_valid_i),
    .ing_flit_i  (ing_flit_i),
    .ing_ready_o (ing_ready_o),
    .rsp_valid_o (rsp_valid_o),
    .rsp_flit_o  (rsp_flit_o),
    .rsp_credit_i(rsp_credit_i)
  );

  assign credits_o = u_rsp.credits_q;

endmodule
