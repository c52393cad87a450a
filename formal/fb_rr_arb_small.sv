// fb_rr_arb at the proof size.
module fb_rr_arb_small (
  input logic clk_i,
  input logic rst_ni,
  input logic [3:0] req_i,
  output logic [3:0] gnt_o,
  input logic advance_i
);

  fb_rr_arb #(
    .N(4)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .gnt_o    (gnt_o),
    .advance_i(advance_i)
  );

endmodule
