// Order, loss, duplication and progress of the link snoop queue at a small size.
`ifndef FB_SNQ_ENTRIES
`define FB_SNQ_ENTRIES 6
`endif

module fb_link_snq_props (
  input logic clk_i,
  input logic rst_ni,
  input logic push_i,
  input logic [3:0] push_data_i,
  input logic pop_ready_i,
  input logic pick_i  // follow the snoop pushed in this cycle
);

  localparam int unsigned Entries = `FB_SNQ_ENTRIES;
  localparam int unsigned DataW = 4;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned StallMax = 2;  // cycles from a push into an empty queue to its output

  logic [CountW-1:0] count_q;  // reference occupancy
  logic push;
  logic pop_valid;
  logic [DataW-1:0] pop_data;
  logic [CountW-1:0] count;
  logic pop;

  // As under the sender's credits, nothing is pushed into a full queue
  assign push = push_i && (count_q < CountW'(Entries));

  fb_link_snq_small dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push),
    .push_data_i(push_data_i),
    .pop_valid_o(pop_valid),
    .pop_ready_i(pop_ready_i),
    .pop_data_o (pop_data),
    .count_o    (count)
  );

  assign pop = pop_valid && pop_ready_i;

  // REFERENCE OCCUPANCY AND TRACKED SNOOP
  logic tracking_q;
  logic delivered_q;
  logic [CountW-1:0] ahead_q;  // snoops still in front of the tracked one
  logic [DataW-1:0] token_q;
  logic token_out;
  logic [2:0] stall_q;  // cycles with a snoop inside and none offered

  assign token_out = tracking_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tracking_q <= 1'b0;
      delivered_q <= 1'b0;
      ahead_q <= '0;
      token_q <= '0;
      stall_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push) - CountW'(pop);
      if (!tracking_q && !delivered_q && push && pick_i) begin
        tracking_q <= 1'b1;
        ahead_q <= count_q - CountW'(pop);
        token_q <= push_data_i;
      end else if (token_out) begin
        tracking_q <= 1'b0;
        delivered_q <= 1'b1;
      end else if (tracking_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if ((count_q != '0) && !pop_valid) begin
        stall_q <= (stall_q == '1) ? stall_q : stall_q + 1'b1;
      end else begin
        stall_q <= '0;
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

  a_count : assert property (@(posedge clk_i) !rst_ni || count == count_q);
  a_no_underflow : assert property (@(posedge clk_i) !rst_ni || !pop_valid || count_q != '0);
  a_token_inside : assert property (@(posedge clk_i) !rst_ni || !tracking_q || ahead_q < count_q);
  a_token_order : assert property (@(posedge clk_i) !rst_ni || !token_out || pop_data == token_q);
  a_progress : assert property (@(posedge clk_i) !rst_ni || stall_q <= 3'(StallMax));

  c_full_drain : cover property (@(posedge clk_i) rst_ni && count_q == CountW'(Entries) && pop);
  c_token_last : cover property (@(posedge clk_i) rst_ni && token_out && ahead_q == '0 &&
                                 count_q == CountW'(Entries));

  // SIMULATION FORM
`else
  a_count_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == count_q);
  a_no_underflow_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid |-> count_q != '0);
  a_token_inside_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> ahead_q < count_q);
  a_token_order_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_out |-> pop_data == token_q);
  a_token_once_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_out |=> !tracking_q && delivered_q);
  a_progress_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall_q <= 3'(StallMax));
`endif

endmodule
