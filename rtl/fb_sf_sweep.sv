// P4 work of one sweep operation on a set: way drain, offline removal, way initialization.
module fb_sf_sweep
  import fb_pkg::*;
(
  input logic valid_i,  // a sweep operation is at P4
  input sweep_cmd_t cmd_i,
  input set_t set_i,
  input way_mask_t done_i,  // ways handled by earlier visits
  input dir_entry_t [SfWays-1:0] entries_i,
  input way_mask_t live_i,
  input way_mask_t blocked_i,  // busy in the tracker or held by an older operation
  input way_mask_t free_i,  // victim candidates that are invalid
  input way_mask_t body_err_i,  // uncorrectable body in this read
  input logic bi_free_i,
  input map_range_t [NumMapRanges-1:0] map_i,

  output way_mask_t change_o,  // ways that take change_entry_o, move_entry_o or the invalid entry
  output dir_entry_t change_entry_o,  // new content of the back-invalidated way
  output way_mask_t move_to_o,  // free way that takes move_entry_o
  output dir_entry_t move_entry_o,
  output logic moved_o,
  output logic drain_bi_o,
  output way_mask_t done_o,
  output logic complete_o,
  output way_mask_t flag_ways_o,  // ways with work that are busy
  output logic bi_wanted_o,  // a back-invalidation is due, whether or not an entry is free
  output logic bi_valid_o,
  output way_t bi_way_o,
  output backinv_req_t bi_req_o
);

  way_mask_t holds;
  way_mask_t drain_work;
  way_mask_t drain_ready;
  way_mask_t offline_work;
  way_mask_t offline_ready;
  way_mask_t drain_pick;
  way_mask_t offline_pick;
  way_mask_t choice;
  way_mask_t pick;
  way_mask_t init_work;
  way_mask_t empty_drain;
  way_mask_t offline_idle;  // live, not busy and holding nothing of the offline agents
  agent_mask_t [SfWays-1:0] offline_holders;
  agent_mask_t picked_holders;
  agent_t single_agent;
  logic single;
  dir_entry_t picked;
  logic picked_has_owner;
  sharer_t picked_removed;
  logic picked_removed_empty;
  way_mask_t done_next;
  way_mask_t move_target;
  way_mask_t move_from;
  logic move;

  // PER-WAY WORK
  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      holds[way] = live_i[way] && (entries_i[way].tag.state != DIR_I);
    end
  end

  // Each instance serves only some outputs of the shared encoder
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar way = 0; way < SfWays; way++) begin : g_way
    agent_mask_t expanded;
    agent_mask_t owner_bit;
    logic has_owner;

    fb_sharer_enc u_enc (
      .sharers_i(entries_i[way].body.sharers),
      .agent_i  (entries_i[way].body.owner),
      .add_o    (),
      .remove_o (),
      .named_o  (),
      .covered_o(),
      .empty_o  (),
      .expand_o (expanded)
    );

    assign has_owner = (entries_i[way].tag.state == DIR_SD) || (entries_i[way].tag.state == DIR_UX);
    assign owner_bit = has_owner ? (agent_mask_t'(1) << entries_i[way].body.owner) : '0;
    assign offline_holders[way] = (expanded | owner_bit) & cmd_i.offline_agents;
  end

  assign init_work   = cmd_i.init_ways & ~done_i;
  assign drain_work  = cmd_i.drain_ways & ~done_i & live_i;
  assign empty_drain = drain_work & ~holds;
  assign drain_ready = drain_work & holds & ~blocked_i;

  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      // A busy way stays pending even when its entry no longer names the agent, because the
      // transaction holding it may still be snooping that agent. An SA entry names nobody but
      // may cover the agent, so it is taken whole by a broadcast.
      offline_work[way] = !cmd_i.drain_ways[way] && !done_i[way] &&
                          ((holds[way] && (|offline_holders[way])) ||
                           (holds[way] && (entries_i[way].tag.state == DIR_SA) &&
                            (|cmd_i.offline_agents)) ||
                           (live_i[way] && blocked_i[way] && (|cmd_i.offline_agents)));
    end
  end

  assign offline_ready = offline_work & ~blocked_i;

  // An idle way found without the agents is done for good. The agents install nothing after the
  // sweep starts, and a move into the way clears its mark, so a later visit must not see the way
  // pending again only because a new transaction has taken it by then.
  assign offline_idle = (|cmd_i.offline_agents) ?
                        (live_i & ~blocked_i & ~cmd_i.drain_ways & ~offline_work) : '0;

  // ONE MOVE OR BACK-INVALIDATION PER VISIT
  assign drain_pick = drain_ready & ~(drain_ready - 1'b1);
  assign offline_pick = offline_ready & ~(offline_ready - 1'b1);
  assign choice = (|drain_ready) ? drain_pick : offline_pick;

  // A drained entry goes to the lowest free way unless it is SA or its body was lost in this
  // read, because then its holders are known only to a broadcast
  assign move_target = free_i & ~(free_i - 1'b1);
  assign move = valid_i && (|drain_ready) && (|free_i) && !(|(drain_pick & body_err_i)) &&
                (picked.tag.state != DIR_SA);
  assign move_from = move ? drain_pick : '0;
  assign move_to_o = move ? move_target : '0;
  assign moved_o = move;

  assign bi_wanted_o = valid_i && !move && (|choice);
  assign pick = (valid_i && bi_free_i && !move) ? choice : '0;
  assign bi_valid_o = |pick;
  assign drain_bi_o = bi_valid_o && (|drain_ready);

  always_comb begin
    bi_way_o = '0;
    picked = '0;
    picked_holders = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      bi_way_o |= choice[way] ? way_t'(way) : '0;
      picked |= choice[way] ? entries_i[way] : '0;
      picked_holders |= choice[way] ? offline_holders[way] : '0;
    end
  end

  assign single = $onehot(picked_holders);

  always_comb begin
    single_agent = '0;
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      single_agent |= picked_holders[agent] ? agent_t'(agent) : '0;
    end
  end

  fb_sharer_enc u_picked_enc (
    .sharers_i(picked.body.sharers),
    .agent_i  (single_agent),
    .add_o    (),
    .remove_o (picked_removed),
    .named_o  (),
    .covered_o(),
    .empty_o  (),
    .expand_o ()
  );

  fb_sharer_enc u_removed_enc (
    .sharers_i(picked_removed),
    .agent_i  (single_agent),
    .add_o    (),
    .remove_o (),
    .named_o  (),
    .covered_o(),
    .empty_o  (picked_removed_empty),
    .expand_o ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // A remote line keeps its unique socket when only its owner leaves
  logic picked_remote;

  assign picked_remote = map_remote({picked.tag.tag, set_i}, map_i);
  assign picked_has_owner = (picked.tag.state == DIR_SD) || (picked.tag.state == DIR_UX);
  assign move_entry_o = picked;

  // An offline agent alone in the entry is removed from it. With several offline agents
  // the whole entry is back-invalidated, which is safe and ends the visit.
  always_comb begin
    change_entry_o = '0;
    if (!(|drain_ready) && single) begin
      change_entry_o = picked;
      if (picked_has_owner && (picked.body.owner == single_agent)) begin
        change_entry_o.body.owner = '0;
        change_entry_o.tag.state = ((picked.tag.state == DIR_SD) && !picked_removed_empty) ?
                                   (picked_remote ? DIR_SCU : DIR_SC) : DIR_I;
      end else begin
        change_entry_o.body.sharers = picked_removed;
        if (((picked.tag.state == DIR_SC) || (picked.tag.state == DIR_SCU)) &&
            picked_removed_empty) begin
          change_entry_o.tag.state = DIR_I;
        end
      end
    end
  end

  always_comb begin
    bi_req_o = '0;
    bi_req_o.line = {picked.tag.tag, set_i};
    bi_req_o.state = picked.tag.state;
    bi_req_o.broadcast = (picked.tag.state == DIR_SA);
    bi_req_o.owner = picked.body.owner;
    bi_req_o.sharers = picked.body.sharers;
    if (|drain_ready) begin
      bi_req_o.reason = BI_DRAIN;
    end else begin
      bi_req_o.reason = BI_OFFLINE;
      bi_req_o.single_valid = single;
      bi_req_o.single = single_agent;
    end
  end

  // PROGRESS
  // The free way takes offline work with the entry, so a moved entry that covers an offline
  // agent keeps the set open, and the free way loses its done mark from an earlier offline
  // back-invalidation that left it empty.
  assign change_o = init_work | pick | move_from | move_to_o;
  assign done_next = (done_i | init_work | empty_drain | offline_idle | pick | move_from) & ~move_to_o;
  assign done_o = done_next;
  assign complete_o = !(|((drain_work | offline_work) & ~done_next)) &&
                      !(move && (|picked_holders));
  assign flag_ways_o = (drain_work & holds & blocked_i) | (offline_work & blocked_i);

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (valid_i && !$isunknown({drain_ready, offline_ready, bi_free_i, free_i, body_err_i})) begin
      assert ($onehot0(choice));
      assert (!bi_valid_o || bi_free_i);
      assert (bi_valid_o == (bi_wanted_o && bi_free_i));
      assert (!(move && bi_valid_o));
      assert ($onehot0(move_to_o));
      assert (!move || $onehot(move_from));
    end
  end
`endif

endmodule
