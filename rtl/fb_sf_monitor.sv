// Exclusive monitor answer of one SF pipe, brought up to date with the P4 updates of both pipes.
module fb_sf_monitor
  import fb_pkg::*;
#(
  parameter int unsigned PipeIndex = 0
) (
  input logic armed_i,  // monitor answer to the query of the cycle before
  input agent_t agent_i,
  input line_t line_i,
  input agent_mask_t online_i,

  input logic own_valid_i,
  input mon_update_t own_update_i,
  input logic peer_valid_i,
  input mon_update_t peer_update_i,

  output logic armed_o
);

  // Monitor of one agent on one line after a monitor update
  function automatic logic armed_after(logic armed, logic valid, mon_update_t update);
    logic result;
    result = armed;
    if (valid) begin
      unique case (update.kind)
        MON_ARM: begin
          if (update.agent == agent_i) result = (update.line == line_i);
        end
        MON_CLEAR_LINE: begin
          if ((update.agent != agent_i) && (update.line == line_i)) result = 1'b0;
        end
        MON_CLEAR_AGENT: begin
          if (update.agent == agent_i) result = 1'b0;
        end
        MON_CLEAR_ALL: begin
          if (update.line == line_i) result = 1'b0;
        end
        default: begin
        end
      endcase
    end
    return result;
  endfunction

  // PIPE ORDER
  // The monitor applies the updates of pipe 0 before those of pipe 1, and then drops the
  // agents that are not online.
  always_comb begin
    armed_o = armed_i;
    if (PipeIndex == 0) begin
      armed_o = armed_after(armed_o, own_valid_i, own_update_i);
      armed_o = armed_after(armed_o, peer_valid_i, peer_update_i);
    end else begin
      armed_o = armed_after(armed_o, peer_valid_i, peer_update_i);
      armed_o = armed_after(armed_o, own_valid_i, own_update_i);
    end
    armed_o = armed_o && online_i[agent_i];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({armed_i, agent_i, online_i})) begin
      assert (armed_i || !armed_o || own_valid_i || peer_valid_i);
    end
  end

  // A clear of every monitor on the line disarms the agent, unless an update of the cycle arms it
  logic cleared_all;
  logic rearmed;

  assign cleared_all = (own_valid_i && (own_update_i.kind == MON_CLEAR_ALL) &&
                        (own_update_i.line == line_i)) ||
                       (peer_valid_i && (peer_update_i.kind == MON_CLEAR_ALL) &&
                        (peer_update_i.line == line_i));
  assign rearmed = (own_valid_i && (own_update_i.kind == MON_ARM) && (own_update_i.agent == agent_i)) ||
                   (peer_valid_i && (peer_update_i.kind == MON_ARM) && (peer_update_i.agent == agent_i));

  always_comb begin
    if (!$isunknown({cleared_all, rearmed})) begin
      assert (!cleared_all || rearmed || !armed_o);
    end
  end
`endif

endmodule
