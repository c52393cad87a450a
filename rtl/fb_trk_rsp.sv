// RSP out merge of tracker and ingress responses under link credits.
module fb_trk_rsp
  import fb_pkg::*;
#(
  parameter type rsp_flit_t = fb_rsp_flit_t
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic trk_valid_i,
  input  rsp_flit_t trk_flit_i,
  output logic trk_ready_o,
  input  logic ing_valid_i,
  input  rsp_flit_t ing_flit_i,
  output logic ing_ready_o,

  output logic rsp_valid_o,
  output rsp_flit_t rsp_flit_o,
  input  logic rsp_credit_i
);

  localparam int unsigned OutCreditW = $clog2(OutCreditMax + 1);

  typedef logic [OutCreditW-1:0] out_credit_t;

  out_credit_t credits_q;
  logic ing_first_q;  // ingress wins the next tie
  logic credit;
  logic ing_open;
  logic pick_ing;
  logic send;
  logic valid_q;
  rsp_flit_t flit_q;

  // Arbitration
  // The ingress ready is built from flops only, so the ingress valid never runs back out of the unit
  assign credit = (credits_q != '0);
  assign ing_open = credit && (!trk_valid_i || ing_first_q);
  assign pick_ing = ing_valid_i && ing_open;
  assign send = pick_ing || (credit && trk_valid_i);
  assign ing_ready_o = ing_open;
  assign trk_ready_o = credit && !pick_ing;

  // Credits and output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
      ing_first_q <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      credits_q <= credits_q + out_credit_t'(rsp_credit_i) - out_credit_t'(send);
      valid_q <= send;
      if (send && trk_valid_i && ing_valid_i) begin
        ing_first_q <= !pick_ing;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      flit_q <= pick_ing ? ing_flit_i : trk_flit_i;
    end
  end

  assign rsp_valid_o = valid_q;
  assign rsp_flit_o = flit_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credits_q) <= OutCreditMax);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_credit_i |-> 32'(credits_q) < OutCreditMax || send);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(trk_ready_o && ing_valid_i && ing_ready_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_valid_i && !ing_ready_o |=> ing_valid_i && $stable(ing_flit_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rsp_credit_i));

endmodule
