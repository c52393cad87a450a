// Occupancy and order properties of fb_fifo at a small depth.
`ifndef FB_FIFO_DEPTH
`define FB_FIFO_DEPTH 3
`endif

module fb_fifo_props (
  input logic clk_i,
  input logic rst_ni,
  input logic in_valid_i,
  input logic [3:0] in_data_i,
  input logic out_ready_i,
  input logic pick_i  // follow the element pushed in this cycle
);

  localparam int unsigned Depth = `FB_FIFO_DEPTH;
  localparam int unsigned DataW = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic in_ready;
  logic out_valid;
  logic [DataW-1:0] out_data;
  logic push;
  logic pop;

  fb_fifo_small dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // REFERENCE OCCUPANCY AND TRACKED TOKEN
  logic [CountW-1:0] count_q;
  logic tracking_q;
  logic delivered_q;
  logic [CountW-1:0] ahead_q;  // elements still in front of the token
  logic [DataW-1:0] token_q;
  logic token_out;

  assign token_out = tracking_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tracking_q <= 1'b0;
      delivered_q <= 1'b0;
      ahead_q <= '0;
      token_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push) - CountW'(pop);
      if (!tracking_q && !delivered_q && push && pick_i) begin
        tracking_q <= 1'b1;
        ahead_q <= count_q - CountW'(pop);
        token_q <= in_data_i;
      end else if (token_out) begin
        tracking_q <= 1'b0;
        delivered_q <= 1'b1;
      end else if (tracking_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // PROOF FORM
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  a_no_overflow : assert property (@(posedge clk_i) !rst_ni || !push || count_q < CountW'(Depth));
  a_no_underflow : assert property (@(posedge clk_i) !rst_ni || !pop || count_q != '0);
  a_count_max : assert property (@(posedge clk_i) !rst_ni || count_q <= CountW'(Depth));
  a_ready : assert property (@(posedge clk_i) !rst_ni || in_ready == (count_q != CountW'(Depth)));
  a_valid : assert property (@(posedge clk_i) !rst_ni || out_valid == (count_q != '0));
  a_token_inside : assert property (@(posedge clk_i) !rst_ni || !tracking_q || ahead_q < count_q);
  a_token_order : assert property (@(posedge clk_i) !rst_ni || !token_out || out_data == token_q);

  c_full_pop : cover property (@(posedge clk_i) rst_ni && count_q == CountW'(Depth) && pop);
  c_token_last : cover property (@(posedge clk_i) rst_ni && token_out && delivered_q == 1'b0
                                 && count_q == CountW'(Depth));

  // SIMULATION FORM
`else
  a_no_overflow_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < CountW'(Depth));
  a_no_underflow_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);
  a_count_max_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
  a_ready_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready == (count_q != CountW'(Depth)));
  a_valid_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (count_q != '0));
  a_token_inside_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> ahead_q < count_q);
  a_token_order_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_out |-> out_data == token_q);
  a_token_once_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_out |=> !tracking_q && delivered_q);
`endif

endmodule
