// fb_fifo at the proof size, with flat ports.
`ifndef FB_FIFO_DEPTH
`define FB_FIFO_DEPTH 3
`endif

module fb_fifo_small (
  input logic clk_i,
  input logic rst_ni,
  input logic in_valid_i,
  output logic in_ready_o,
  input logic [3:0] in_data_i,
  output logic out_valid_o,
  input logic out_ready_i,
  output logic [3:0] out_data_o
);

  fb_fifo #(
    .T    (logic [3:0]),
    .Depth(`FB_FIFO_DEPTH)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
  );

endmodule
