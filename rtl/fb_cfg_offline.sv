// Tracks tag loss since reset and reports the agents of an offline operation that met one.
module fb_cfg_offline
  import fb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input err_event_t [NumErrSources-1:0] err_i,
    input logic offline_done_i,  // sweep done and the agents idle
    input agent_mask_t offline_agents_i,
    input logic commit_accept_i,

    output logic tag_lost_o,  // a set was marked tag-lost before this cycle
    output agent_mask_t offline_kept_o,  // agents to keep snoopable at the completion
    output logic status_tag_lost_o,
    output err_event_t err_o
);

  logic tag_lost_q;  // a set was marked tag-lost since reset
  logic tag_lost;
  logic offline_tag_lost;
  agent_mask_t report_q;  // agents still to be reported
  agent_mask_t report_first;

  // TAG LOSS
  always_comb begin
    tag_lost = tag_lost_q;
    for (int s = 0; s < NumErrSources; s++) begin
      if (err_i[s].valid && err_i[s].code == ERR_ECC_TAG_UNCORR) tag_lost = 1'b1;
    end
  end

  assign offline_tag_lost = offline_done_i && (offline_agents_i != '0) && tag_lost;
  assign offline_kept_o   = offline_tag_lost ? offline_agents_i : '0;
  assign tag_lost_o       = tag_lost_q;

  // ONE EVENT PER AGENT, LOWEST FIRST
  assign report_first = report_q & (~report_q + 1'b1);

  always_comb begin
    err_o = '0;
    if (report_q != '0) begin
      err_o.valid = 1'b1;
      err_o.code  = ERR_OFFLINE_TAG_LOST;
      err_o.fatal = 1'b1;
      err_o.irq   = 1'b1;
    end
    for (int a = 0; a < NumAgents; a++) begin
      if (report_first[a]) err_o.agent = err_o.agent | agent_t'(a);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_lost_q        <= 1'b0;
      report_q          <= '0;
      status_tag_lost_o <= 1'b0;
    end else begin
      tag_lost_q <= tag_lost;
      report_q   <= (report_q & ~report_first) | (offline_tag_lost ? offline_agents_i : '0);
      if (commit_accept_i) begin
        status_tag_lost_o <= 1'b0;
      end
      if (offline_tag_lost) begin
        status_tag_lost_o <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(report_first));
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_accept_i |-> !offline_done_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_lost_q |=> tag_lost_q);

endmodule
