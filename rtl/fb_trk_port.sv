// Registered issue port that picks one tracker entry per cycle in round-robin order.
module fb_trk_port #(
  parameter type T = logic,
  parameter int unsigned N = 4,
  parameter bit Capture = 1'b0,  // register the payload, so the entry may change once taken
  parameter bit BypassFirst = 1'b0  // a bypass takes the register ahead of the arbiter
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic [N-1:0] req_i,
  input  T [N-1:0] data_i,  // stable while the entry waits in the register, unless Capture
  output logic [N-1:0] take_o,  // entry loaded into the register

  // New entry that skips the arbiter when nothing else waits
  input  logic bypass_valid_i,
  input  logic [N-1:0] bypass_onehot_i,
  output logic bypass_open_o,  // the register would take a bypass in this cycle
  output logic bypass_taken_o,
  input  logic bypass_drop_i,  // BypassFirst only: the claimed bypass leaves the register empty

  input  logic flush_i,  // drop the register instead of offering it

  output logic pending_o,  // the register holds an entry, offered or not
  output logic [N-1:0] winner_o,  // entry in the register
  output logic valid_o,
  output T data_o,
  input  logic ready_i
);

  // Without Capture only the winner is registered and its payload is selected after the register,
  // which keeps the wide selection out of the arbiter path.
  logic valid_q;
  logic [N-1:0] winner_q;
  logic load;
  logic any_req;
  logic [N-1:0] grant;
  logic bypass_first;
  logic arb_load;

  assign load = !valid_q || ready_i || flush_i;
  assign any_req = |req_i;
  assign bypass_first = BypassFirst && bypass_valid_i;
  assign arb_load = load && !bypass_first;

  fb_trk_arb #(
    .N(N)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .gnt_o    (grant),
    .advance_i(arb_load && any_req)
  );

  // A claimed bypass holds back the arbiter even when it is dropped, so the drop, which comes late,
  // reaches only the valid flop.
  assign take_o = arb_load ? grant : '0;
  assign bypass_open_o = BypassFirst ? load : load && !any_req;
  assign bypass_taken_o = bypass_open_o && bypass_valid_i && !(BypassFirst && bypass_drop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      winner_q <= '0;
    end else if (load) begin
      if (bypass_first) begin
        valid_q <= !bypass_drop_i;
        winner_q <= bypass_onehot_i;
      end else begin
        valid_q <= any_req || bypass_valid_i;
        winner_q <= any_req ? grant : bypass_onehot_i;
      end
    end
  end

  if (Capture) begin : g_capture
    T data_q;
    T data_d;
    logic [N-1:0] pick;

    assign pick = (any_req && !bypass_first) ? grant : bypass_onehot_i;

    always_comb begin
      data_d = '0;
      for (int i = 0; i < N; i++) begin
        if (pick[i]) begin
          data_d = data_d | data_i[i];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        data_q <= data_d;
      end
    end

    assign data_o = data_q;
  end else begin : g_select
    always_comb begin
      data_o = '0;
      for (int i = 0; i < N; i++) begin
        if (winner_q[i]) begin
          data_o = data_o | data_i[i];
        end
      end
    end
  end

  assign pending_o = valid_q;
  assign winner_o = valid_q ? winner_q : '0;
  assign valid_o = valid_q && !flush_i;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i |=> pending_o && $stable(
    data_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> $onehot(winner_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_valid_i |-> $onehot(
    bypass_onehot_i
  ));

  if (BypassFirst) begin : g_bypass_first_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_valid_i |-> take_o == '0);
  end else begin : g_bypass_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !bypass_drop_i);
  end

endmodule
