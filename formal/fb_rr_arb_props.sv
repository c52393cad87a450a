// Grant and fairness properties of fb_rr_arb with four requesters.
module fb_rr_arb_props (
  input logic clk_i,
  input logic rst_ni,
  input logic [3:0] req_i,
  input logic advance_i
);

  localparam int unsigned N = 4;

  logic [3:0] gnt;
  logic [N-1:0] taken;
  logic [N-1:0][1:0] passed_q;  // grants taken by others while waiting

  fb_rr_arb_small dut (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .gnt_o    (gnt),
    .advance_i(advance_i)
  );

  assign taken = advance_i ? gnt : '0;

  // WAIT COUNTERS
  // A requester that holds its request high loses at most N-1 taken grants to others,
  // so with a grant taken every cycle it is served within N cycles.
  for (genvar index = 0; index < N; index++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[index] <= '0;
      end else if (!req_i[index] || taken[index]) begin
        passed_q[index] <= '0;
      end else if (|taken) begin
        passed_q[index] <= passed_q[index] + 2'd1;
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

  // Dropping a request while it waits is left to the requester, so it is not assumed away
  a_one_hot : assert property (@(posedge clk_i) !rst_ni || (gnt & (gnt - 4'd1)) == '0);
  a_granted_requested : assert property (@(posedge clk_i) !rst_ni || (gnt & ~req_i) == '0);
  a_work_conserving : assert property (@(posedge clk_i) !rst_ni || req_i == '0 || gnt != '0);
  for (genvar index = 0; index < N; index++) begin : gen_fair
    a_fair : assert property (@(posedge clk_i) !rst_ni || !req_i[index] || taken[index]
                              || (|taken) == 1'b0 || passed_q[index] != 2'(N - 1));
  end

  c_full_wait : cover property (@(posedge clk_i) rst_ni && passed_q[0] == 2'(N - 1) && taken[0]);

  // SIMULATION FORM
`else
  a_one_hot_sva : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
  a_granted_requested_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~req_i) == '0);
  a_work_conserving_sva : assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|gnt));
  for (genvar index = 0; index < N; index++) begin : gen_fair_sva
    a_fair_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_i[index] && !taken[index] && (|taken) |-> passed_q[index] != 2'(N - 1));
  end
`endif

endmodule
