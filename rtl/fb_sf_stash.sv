// P4 stash decision: drops, the offer or its deferral, the target's grant and its entry changes.
module fb_sf_stash
  import fb_pkg::*;
(
  input pipe_op_t op_i,
  input logic hit_i,
  input dir_entry_t entry_i,  // hit entry after bypass
  input logic tag_lost_i,
  input sharer_t requester_alone_i,  // sharer field naming the requester alone
  input logic requester_sharer_i,  // sharer field covers the requester

  // Target flags of the P3 view
  input logic early_drop_i,
  input logic named_i,
  input logic covered_i,
  input logic owner_i,

  // Entry change
  output logic own_o,  // first pass: UX with the target as owner, allocated on a miss
  output logic alloc_o,  // own_o on a miss
  output logic share_o,  // first pass: StashOnceShared on SD or UX, the owner joins the sharers
  output logic free_o,  // completion: the entry written UX for the target goes back to I
  output logic add_o,  // answer pass: the target joins the sharers
  output sharer_t added_o,  // hit entry's sharer field with the target added
  output logic share_sharers_o,  // the share snoop also takes requester or target from the job sharers
  output sharer_t share_targets_o,  // requester and target where the sharer field covers them

  // Result
  output logic stash_o,  // write stash or StashOnce
  output logic offer_o,
  output logic after_snoops_o,
  output logic drop_o,
  output line_state_e grant_o,
  output logic clear_all_o,  // clear every monitor on the line
  output logic clear_others_o  // clear every monitor on the line but the target's
);

  req_op_e opcode;
  agent_t target;
  dir_state_e state;
  logic write_stash;
  logic partial;
  logic once_shared;
  logic once_unique;
  logic once;
  logic stash;
  logic lookup;
  logic complete;

  assign opcode = op_i.req.opcode;
  assign target = op_i.req.stash_tgt;
  assign state = hit_i ? entry_i.tag.state : DIR_I;
  assign lookup = (op_i.kind == PIPE_LOOKUP);
  assign complete = (op_i.kind == PIPE_COMPLETE);

  // A StashOnce always carries its target, a write stash only with the flag set
  assign write_stash = op_i.req.stash &&
                       ((opcode == REQ_WRITE_UNIQUE_FULL) || (opcode == REQ_WRITE_UNIQUE_PTL));
  assign partial = write_stash && (opcode == REQ_WRITE_UNIQUE_PTL);
  assign once_shared = (opcode == REQ_STASH_ONCE_SHARED);
  assign once_unique = (opcode == REQ_STASH_ONCE_UNIQUE);
  assign once = once_shared || once_unique;
  assign stash = write_stash || once;

  // FIRST PASS
  // A lookup that hits SA goes to the back-invalidation and decides on the miss that follows.
  logic decided;
  logic first_drop;
  logic first_live;
  logic first_offer;
  logic first_after;

  assign decided = lookup && stash && (state != DIR_SA);
  assign first_drop = decided && (early_drop_i || tag_lost_i || (once && hit_i && named_i));
  assign first_live = decided && !first_drop;

  // A partial write stash offers only once its old line is in the slot
  assign first_offer = first_live && ((!hit_i && !partial) || (once_shared && (state == DIR_SC)));
  assign first_after = first_live && !first_offer;

  assign own_o = first_live && (write_stash || once_unique || !hit_i);

  // The same as own_o on a miss, written out because it reaches the replay decision
  assign alloc_o = lookup && stash && !hit_i && !early_drop_i && !tag_lost_i;
  assign share_o = first_live && once_shared && ((state == DIR_SD) || (state == DIR_UX));

  // OFFER PASS
  logic answered;
  logic offer_pass;
  logic offer_drop;
  logic answer_pass;

  assign answered = op_i.snp.stash_answered;
  assign offer_pass = complete && stash && !answered;
  assign offer_drop = offer_pass &&
                      ((state == DIR_SA) || tag_lost_i || (partial && op_i.stash_read_err));
  assign answer_pass = complete && stash && answered;

  // Only an entry that a first pass wrote UX for the target names it as owner here
  assign free_o = (offer_drop || (answer_pass && !op_i.snp.stash_accept)) &&
                  (state == DIR_UX) && owner_i;
  assign add_o = answer_pass && op_i.snp.stash_accept && once_shared && (state == DIR_SC);

  // RESULT
  assign stash_o = stash;
  assign offer_o = first_offer || (offer_pass && !offer_drop);
  assign after_snoops_o = first_after;
  assign drop_o = first_drop || offer_drop;

  always_comb begin
    grant_o = ST_I;
    if (offer_o || after_snoops_o) begin
      if (write_stash) grant_o = ST_M;
      else if (once_shared && hit_i) grant_o = ST_S;
      else grant_o = ST_E;
    end
  end

  // Monitors change at the first pass only
  assign clear_all_o = first_live && write_stash;
  assign clear_others_o = first_live && (once_unique || (once_shared && !hit_i));

  // TARGET CODES
  sharer_t target_alone;
  sharer_t pair;

  /* verilator lint_off PINCONNECTEMPTY */
  fb_sharer_enc u_added_enc (
    .sharers_i(entry_i.body.sharers),
    .agent_i  (target),
    .add_o    (added_o),
    .remove_o (),
    .named_o  (),
    .covered_o(),
    .empty_o  (),
    .expand_o ()
  );

  fb_sharer_enc u_alone_enc (
    .sharers_i('0),
    .agent_i  (target),
    .add_o    (target_alone),
    .remove_o (),
    .named_o  (),
    .covered_o(),
    .empty_o  (),
    .expand_o ()
  );

  fb_sharer_enc u_pair_enc (
    .sharers_i(requester_alone_i),
    .agent_i  (target),
    .add_o    (pair),
    .remove_o (),
    .named_o  (),
    .covered_o(),
    .empty_o  (),
    .expand_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The share snoop goes to the owner, and to the requester and the target where the sharer
  // field covers them, as for any snoop of a covered requester
  assign share_sharers_o = requester_sharer_i || covered_i;
  assign share_targets_o = !covered_i ? requester_alone_i : requester_sharer_i ? pair : target_alone;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({op_i, hit_i, entry_i, tag_lost_i, early_drop_i, named_i, covered_i, owner_i})) begin
      assert ($onehot0({offer_o, after_snoops_o, drop_o}));
      assert ($onehot0({own_o, share_o, free_o, add_o}));
      assert (!(offer_o || after_snoops_o) || (grant_o inside {ST_S, ST_E, ST_M}));
      assert (!after_snoops_o || lookup);
      assert (!(clear_all_o && clear_others_o));
      assert (alloc_o == (own_o && !hit_i));
      assert (stash || !(offer_o || after_snoops_o || drop_o || own_o || share_o || free_o || add_o));
    end
  end
`endif

endmodule
