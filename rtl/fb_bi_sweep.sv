// Sweep engine that walks every set once per reconfiguration.
module fb_bi_sweep
  import fb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  input  logic cmd_valid_i,
  input  sweep_cmd_t cmd_i,
  input  logic [BiEntries-1:0] entry_live_i,  // back-invalidation entries not free
  input  logic [BiEntries-1:0] entry_alloc_i,
  output logic busy_o,
  output logic done_o,

  // Sweep operations into the pipes
  output logic [NumPipes-1:0] op_valid_o,
  output pipe_op_t [NumPipes-1:0] op_o,
  input  logic [NumPipes-1:0] op_ready_i,
  input  logic [NumPipes-1:0] result_valid_i,
  input  set_t [NumPipes-1:0] result_set_i,
  input  way_mask_t [NumPipes-1:0] result_done_ways_i,
  input  logic [NumPipes-1:0] result_complete_i
);

  localparam int unsigned CursorW = SetW - 1;  // sets of one pipe
  localparam int unsigned Window = 8;  // operations of a pipe loaded and not yet complete
  localparam int unsigned WindowW = $clog2(Window + 1);
  localparam int unsigned RevisitW = $clog2(Window);

  typedef struct packed {
    set_t set;
    way_mask_t done_ways;
  } revisit_t;

  logic busy_q;
  logic done_q;
  sweep_cmd_t cmd_q;
  logic [NumPipes-1:0] idle;
  logic passed;
  logic [BiEntries-1:0] wait_q;  // entries live when the last set was passed
  logic [BiEntries-1:0] waiting;

  // ==========================================================================
  // PER-PIPE WALK
  // ==========================================================================

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    logic [CursorW-1:0] cursor_q;
    logic walked_q;  // every set of the pipe loaded once
    logic [WindowW-1:0] outstanding_q;
    logic out_valid_q;
    set_t out_set_q;
    way_mask_t out_done_ways_q;

    revisit_t [Window-1:0] revisit_q;
    logic [RevisitW-1:0] revisit_head_q;
    logic [RevisitW-1:0] revisit_tail_q;
    logic [WindowW-1:0] revisit_count_q;

    logic can_load;
    logic revisit_pop;
    logic revisit_push;
    logic new_load;
    logic complete;

    assign can_load = !out_valid_q || op_ready_i[pipe];
    assign revisit_pop = can_load && (revisit_count_q != '0);
    assign new_load = can_load && (revisit_count_q == '0) && busy_q && !walked_q
                      && (outstanding_q < WindowW'(Window));
    assign complete = result_valid_i[pipe] && result_complete_i[pipe];
    assign revisit_push = result_valid_i[pipe] && !result_complete_i[pipe];

    // Sets still holding work come back with the ways already handled
    always_ff @(posedge clk_i) begin
      if (revisit_push) begin
        revisit_q[revisit_tail_q] <= '{
            set: result_set_i[pipe],
            done_ways: result_done_ways_i[pipe]
        };
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cursor_q <= '0;
        walked_q <= 1'b0;
        outstanding_q <= '0;
        out_valid_q <= 1'b0;
        out_set_q <= '0;
        out_done_ways_q <= '0;
        revisit_head_q <= '0;
        revisit_tail_q <= '0;
        revisit_count_q <= '0;
      end else begin
        if (cmd_valid_i && !busy_q) begin
          cursor_q <= '0;
          walked_q <= 1'b0;
        end else if (new_load) begin
          cursor_q <= cursor_q + 1'b1;
          if (cursor_q == '1) begin
            walked_q <= 1'b1;
          end
        end

        outstanding_q <= outstanding_q + WindowW'(new_load) - WindowW'(complete);

        if (revisit_pop) begin
          out_valid_q <= 1'b1;
          out_set_q <= revisit_q[revisit_head_q].set;
          out_done_ways_q <= revisit_q[revisit_head_q].done_ways;
        end else if (new_load) begin
          out_valid_q <= 1'b1;
          out_set_q <= {cursor_q, 1'(pipe)};
          out_done_ways_q <= '0;
        end else if (op_ready_i[pipe]) begin
          out_valid_q <= 1'b0;
        end

        if (revisit_pop) begin
          revisit_head_q <= revisit_head_q + 1'b1;
        end
        if (revisit_push) begin
          revisit_tail_q <= revisit_tail_q + 1'b1;
        end
        revisit_count_q <= revisit_count_q + WindowW'(revisit_push) - WindowW'(revisit_pop);
      end
    end

    assign idle[pipe] = walked_q && (outstanding_q == '0);

    pipe_op_t op;

    always_comb begin
      op = '0;
      op.kind = PIPE_SWEEP;
      op.req.line = line_t'(out_set_q);
      op.sweep = cmd_q;
      op.sweep_done_ways = out_done_ways_q;
    end

    assign op_o[pipe] = op;
    assign op_valid_o[pipe] = out_valid_q;

    // Per-pipe assertions
    a_revisit_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      revisit_push |-> revisit_count_q < WindowW'(Window) || revisit_pop);

    a_result_has_op :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i[pipe] |-> outstanding_q != '0);

    a_result_set_pipe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i[pipe] |-> result_set_i[pipe][0] == 1'(pipe));

`ifndef SYNTHESIS
    // Registered here rather than sampled inside the properties, because Verilator took a
    // different value of the pipe's ready than the flops did (that ready depends on this
    // operation's bank)
    logic op_stall;
    logic stall_q;
    pipe_op_t stalled_op_q;

    assign op_stall = op_valid_o[pipe] && !op_ready_i[pipe];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_q <= 1'b0;
        stalled_op_q <= '0;
      end else begin
        stall_q <= op_stall;
        stalled_op_q <= op;
      end
    end

    a_op_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stall_q |-> op_valid_o[pipe]);

    a_op_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stall_q |-> op == stalled_op_q);
`endif
  end

  // ==========================================================================
  // START AND COMPLETION
  // ==========================================================================

  assign passed = &idle;

  // Until the last set is passed every live entry is collected, victims included, because a
  // victim taken before the sweep reached its set may still be snooping an offline agent.
  // Afterwards an entry leaves the set once it has been free for a cycle.
  assign waiting = wait_q & entry_live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!passed) begin
      wait_q <= entry_live_i | entry_alloc_i;
    end else begin
      wait_q <= waiting;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      cmd_q  <= '0;
    end else begin
      done_q <= 1'b0;
      if (cmd_valid_i && !busy_q) begin
        busy_q <= 1'b1;
        cmd_q  <= cmd_i;
      end else if (busy_q && passed && (waiting == '0)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  a_cmd_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> !busy_q);

  a_done_after_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> $past(passed && (waiting == '0)));

  // A set comes back incomplete when one of its ways is busy
  c_busy_way :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(result_valid_i & ~result_complete_i));

endmodule
