// Round-robin arbiter, priority moves past the winner on advance.
module fb_rr_arb #(
  parameter int unsigned N = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic [N-1:0] req_i,
  output logic [N-1:0] gnt_o,  // one-hot
  input logic advance_i  // the grant was taken
);

  logic [N-1:0] mask_q;  // requesters above the last winner
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;
  assign masked_gnt = masked_req & ~(masked_req - 1'b1);
  assign plain_gnt  = req_i & ~(req_i - 1'b1);
  assign gnt_o      = (|masked_req) ? masked_gnt : plain_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (|gnt_o)) begin
      mask_q <= ~(gnt_o | (gnt_o - 1'b1));
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> (|gnt_o));

endmodule
