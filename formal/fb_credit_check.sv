// Fabric side of one output channel: credit returns and the flit count they allow.
module fb_credit_check #(
  parameter int unsigned Max = 15,
  parameter int unsigned CountW = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic credit_i,  // credit pulse from the fabric
  input logic flit_i,  // flit valid at the port
  input logic [CountW-1:0] count_i  // credits the unit believes it holds
);

  // FABRIC MODEL
  // The fabric hands out Max credits after reset and one more for every flit it takes.
  logic [CountW:0] owed_q;  // credits the fabric may still return
  logic [CountW:0] held_q;  // credits returned and not yet used by a flit at the port

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= (CountW + 1)'(Max);
      held_q <= '0;
    end else begin
      owed_q <= owed_q - (CountW + 1)'(credit_i) + (CountW + 1)'(flit_i);
      held_q <= held_q + (CountW + 1)'(credit_i) - (CountW + 1)'(flit_i);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni && owed_q == '0) assume (!credit_i);
  end

  a_flit_with_credit : assert property (@(posedge clk_i) !rst_ni || !flit_i || held_q != '0);
  a_count_max : assert property (@(posedge clk_i) !rst_ni || 32'(count_i) <= Max);
  a_count_held : assert property (@(posedge clk_i) !rst_ni || (CountW + 1)'(count_i) <= held_q);
  c_all_used : cover property (@(posedge clk_i) rst_ni && held_q == (CountW + 1)'(Max) && flit_i);
`else
  a_flit_with_credit_sva : assert property (@(posedge clk_i) disable iff (!rst_ni) flit_i |-> held_q != '0);
  a_count_max_sva : assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_i) <= Max);
  a_count_held_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (CountW + 1)'(count_i) <= held_q);
`endif

endmodule
