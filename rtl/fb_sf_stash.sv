// P4 stash verdict from the case registered at P3, with the target's entry changes.
module fb_sf_stash
  import fb_pkg::*;
(
  input logic clk_i,  // assertions only
  input logic rst_ni,
  input logic valid_i,  // P4 holds an operation
  input pipe_op_t op_i,
  input logic hit_i,
  input dir_entry_t entry_i,  // hit entry after bypass
  input logic tag_lost_i,
  input sharer_t requester_alone_i,  // sharer field naming the requester alone
  input logic requester_sharer_i,  // sharer field covers the requester

  // Case of the P3 view
  input logic first_i,
  input logic first_drop_i,
  input logic own_i,
  input logic alloc_i,
  input logic share_i,
  input logic complete_i,
  input logic offer_pass_i,
  input logic offer_drop_i,
  input logic decline_i,
  input logic add_i,
  input logic target_unique_i,
  input logic covered_i,
  input line_state_e grant_i,

  // Entry change
  output logic rows_o,  // the stash rows replace the base rows
  output logic own_o,  // first pass: UX with the target as owner, allocated on a miss
  output logic alloc_o,  // own_o on a miss
  output logic share_o,  // first pass: StashOnceShared on SD or UX, the owner joins the sharers
  output logic free_o,  // completion: the entry written UX for the target goes back to I
  output logic add_o,  // answer pass: the target joins the sharers
  output sharer_t added_o,  // hit entry's sharer field with the target added
  output logic share_sharers_o,  // the share snoop also takes requester or target from the job sharers
  output sharer_t share_targets_o,  // requester and target where the sharer field covers them

  // Result
  output logic offer_o,
  output logic after_snoops_o,
  output logic drop_o,
  output line_state_e grant_o,
  output logic clear_all_o,  // clear every monitor on the line
  output logic clear_others_o  // clear every monitor on the line but the target's
);

  agent_t target;
  logic write_stash;
  logic once_shared;
  logic once_unique;
  logic lost_body;
  logic unique_entry;
  logic shared_entry;

  assign target = op_i.req.stash_tgt;
  assign write_stash = (op_i.req.opcode == REQ_WRITE_UNIQUE_FULL) ||
                       (op_i.req.opcode == REQ_WRITE_UNIQUE_PTL);
  assign once_shared = (op_i.req.opcode == REQ_STASH_ONCE_SHARED);
  assign once_unique = (op_i.req.opcode == REQ_STASH_ONCE_UNIQUE);

  // P4 CHECKS
  assign lost_body = hit_i && (entry_i.tag.state == DIR_SA);
  assign unique_entry = hit_i && (entry_i.tag.state == DIR_UX);
  assign shared_entry = hit_i && ((entry_i.tag.state == DIR_SC) || (entry_i.tag.state == DIR_SCU));

  // FIRST PASS
  // Every first pass that keeps the stash defers the offer to the offer pass
  logic first_live;

  assign first_live = first_i && !first_drop_i && !lost_body && !tag_lost_i;

  assign own_o = first_live && own_i;
  assign alloc_o = alloc_i && !tag_lost_i;
  assign share_o = first_live && share_i;

  // OFFER AND ANSWER PASSES
  logic offer_drop;

  assign offer_drop = offer_pass_i && (offer_drop_i || lost_body || tag_lost_i);

  // Only an entry that a first pass wrote UX for the target names it as owner here
  assign free_o = (offer_drop || decline_i) && target_unique_i && unique_entry;
  assign add_o = add_i && shared_entry;

  // RESULT
  assign rows_o = first_live || complete_i;
  assign offer_o = offer_pass_i && !offer_drop;
  assign after_snoops_o = first_live;
  assign drop_o = (first_i && !lost_body && (first_drop_i || tag_lost_i)) || offer_drop;
  assign grant_o = (offer_o || after_snoops_o) ? grant_i : ST_I;

  // Monitors change at the first pass only
  assign clear_all_o = first_live && write_stash;
  assign clear_others_o = first_live && (once_unique || (once_shared && own_i));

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
  // Checked at the clock edge while P4 holds an operation, because the case registers have no
  // reset and hold any value until the first edge in reset
  logic case_valid;
  logic check;

  assign case_valid = !(first_i && complete_i) && !(own_i && share_i) &&
                      (complete_i || !(offer_pass_i || decline_i || add_i)) &&
                      !(offer_pass_i && (decline_i || add_i)) && !(decline_i && add_i) &&
                      (offer_pass_i || !offer_drop_i) &&
                      (!alloc_i || (first_i && !first_drop_i && own_i)) &&
                      (grant_i inside {ST_S, ST_E, ST_M});
  assign check = valid_i &&
                 !$isunknown({op_i, hit_i, entry_i, tag_lost_i, first_i, first_drop_i, own_i, alloc_i,
                              share_i, complete_i, offer_pass_i, offer_drop_i, decline_i, add_i,
                              target_unique_i, grant_i});

  assert property (@(posedge clk_i) disable iff (!rst_ni) check |-> case_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> $onehot0({offer_o, after_snoops_o, drop_o}));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> $onehot0({own_o, share_o, free_o, add_o}));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> (!(offer_o || after_snoops_o) || (grant_o inside {ST_S, ST_E, ST_M})));
  assert property (@(posedge clk_i) disable iff (!rst_ni) check |-> !(clear_all_o && clear_others_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) check |-> (!alloc_o || own_o));
`endif

endmodule
