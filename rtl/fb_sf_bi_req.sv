// Back-invalidation request of one SF pipe, chosen at P4 and sent from the P5 register.
module fb_sf_bi_req
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Operation in P4
  input set_t set_i,
  input line_t line_i,  // line of the operation
  input dir_entry_t [SfWays-1:0] entries_i,
  input logic victim_valid_i,
  input logic victim_select_i,  // victim content wins, chosen ahead of the replay decision
  input way_mask_t victim_pick_i,
  input logic hit_valid_i,  // hit entry in SA goes to a broadcast
  input logic hit_select_i,
  input logic sweep_valid_i,
  input backinv_req_t sweep_req_i,
  input logic uncorr_valid_i,  // body error in a free way goes to a broadcast
  input way_mask_t uncorr_pick_i,

  output logic p4_valid_o,
  output tag_t p4_tag_o,

  // P5
  output logic req_valid_o,
  output backinv_req_t req_o
);

  dir_entry_t victim_entry;
  tag_t uncorr_tag;
  backinv_req_t req;
  logic req_valid_q;
  backinv_req_t req_q;

  // ENTRY SELECTS
  always_comb begin
    victim_entry = '0;
    uncorr_tag   = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      victim_entry |= victim_pick_i[way] ? entries_i[way] : '0;
      uncorr_tag |= uncorr_pick_i[way] ? entries_i[way].tag.tag : '0;
    end
  end

  // REQUEST
  always_comb begin
    req = sweep_req_i;
    if (victim_select_i) begin
      req = '0;
      req.line = {victim_entry.tag.tag, set_i};
      req.reason = BI_VICTIM;
      req.state = victim_entry.tag.state;
      req.broadcast = (victim_entry.tag.state == DIR_SA);
      req.owner = victim_entry.body.owner;
      req.sharers = victim_entry.body.sharers;
    end else if (hit_select_i) begin
      req = '0;
      req.line = line_i;
      req.reason = BI_UNCORR;
      req.state = DIR_SA;
      req.broadcast = 1'b1;
    end else if (!sweep_valid_i) begin
      req = '0;
      req.line = {uncorr_tag, set_i};
      req.reason = BI_UNCORR;
      req.state = DIR_SA;
      req.broadcast = 1'b1;
    end
  end

  assign p4_valid_o = victim_valid_i || hit_valid_i || sweep_valid_i || uncorr_valid_i;
  assign p4_tag_o   = line_tag(req.line);

  // P5 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= p4_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= req;
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {victim_valid_i, hit_valid_i, sweep_valid_i, uncorr_valid_i}
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_valid_i |-> $onehot(
      victim_pick_i
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_valid_i |-> victim_select_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_valid_i |-> hit_select_i);

endmodule
