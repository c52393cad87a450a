// fb_link_snq at the proof size, with flat ports and the wrapper's flops for RAM.
`ifndef FB_SNQ_ENTRIES
`define FB_SNQ_ENTRIES 6
`endif

module fb_link_snq_small (
  input logic clk_i,
  input logic rst_ni,
  input logic push_i,
  input logic [3:0] push_data_i,
  output logic pop_valid_o,
  input logic pop_ready_i,
  output logic [3:0] pop_data_o,
  output logic [$clog2(`FB_SNQ_ENTRIES + 1)-1:0] count_o
);

  fb_link_snq #(
    .T       (logic [3:0]),
    .Entries (`FB_SNQ_ENTRIES),
    .UseMacro(1'b0)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .push_data_i(push_data_i),
    .pop_valid_o(pop_valid_o),
    .pop_ready_i(pop_ready_i),
    .pop_data_o (pop_data_o),
    .count_o    (count_o)
  );

endmodule
