// Requester flags and stash case of the P3 hit entry, registered for the P4 decision.
module fb_sf_stash_view
  import fb_pkg::*;
(
  input logic clk_i,

  // Operation in P3
  input pipe_op_t op_i,
  input dir_entry_t [SfWays-1:0] entries_i,
  input way_mask_t hit_i,
  input dir_entry_t hit_entry_i,
  input logic tag_lost_i,  // set mark or a tag error in the operation's own read
  input agent_mask_t online_i,
  input link_cfg_t link_i,
  input logic migratory_enable_i,
  input logic [1:0] migratory_threshold_i,

  // Requester in the hit entry, for P4
  output logic owner_is_requester_o,
  output logic requester_named_o,  // pointer or vector bit, not the owner
  output logic requester_covered_o,  // sharer field covers the requester
  output logic rest_empty_o,  // sharer field without the requester is empty
  output logic sharers_empty_o,
  output logic migrate_o,  // the migratory detector would grant

  // Requester in the hit entry, unregistered, for the P3 socket view
  output logic p3_owner_is_requester_o,
  output logic p3_requester_named_o,
  output logic p3_requester_covered_o,
  output logic p3_rest_empty_o,
  output logic p3_sharers_empty_o,
  output logic p3_migrate_o,

  // Stash case, for P4
  output logic first_o,  // first pass of a stash, not on an SA entry
  output logic first_drop_o,  // the first pass drops the stash
  output logic own_o,  // first pass writes UX with the target as owner
  output logic alloc_o,  // own_o on a miss
  output logic share_o,  // first pass of a StashOnceShared on SD or UX
  output logic complete_o,  // offer or answer pass of a stash
  output logic offer_pass_o,
  output logic offer_drop_o,  // the offer pass drops the stash
  output logic decline_o,  // answer pass after a decline
  output logic add_o,  // answer pass after the accept of a StashOnceShared
  output logic target_unique_o,  // hit entry is UX with the target as owner
  output logic covered_o,  // hit entry's sharer field covers the target
  output line_state_e grant_o,  // state the target gets if it accepts
  output logic remote_drop_o  // first pass drops the stash because its line is remote
);

  req_op_e opcode;
  agent_t target;
  logic write_stash;
  logic partial;
  logic once_shared;
  logic once_unique;
  logic once;
  logic stash;
  logic lookup;
  logic complete;
  logic hit;
  dir_state_e state;
  way_mask_t named_ways;
  way_mask_t covered_ways;
  way_mask_t owner_ways;
  dir_state_e [SfWays-1:0] states;

  assign opcode = op_i.req.opcode;
  assign target = op_i.req.stash_tgt;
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

  // PER-WAY VIEW
  // Between P3 and P4 the operation one cycle ahead on the set can still rewrite the hit entry
  // through the P4-entry bypass. A lookup's line is held by no transaction, so that operation
  // only moves the entry with its content, or sends it to a back-invalidation, which replays the
  // lookup. The way of an offer or answer pass is busy, so nothing but an error changes it. An
  // error that the operation ahead finds in its own read is in this operation's read too,
  // because nothing writes the set between the two reads, so the SA state and the tag-lost
  // mark seen here are those of P4. P4 checks the mark again, for a fault put in between the
  // two reads.
  for (genvar way = 0; way < SfWays; way++) begin : gen_way
    logic has_owner;
    logic owner_match;
    logic sharer_named;
    logic sharer_covered;
    logic sharer_state;

    assign states[way] = entries_i[way].tag.state;
    assign has_owner = (states[way] == DIR_SD) || (states[way] == DIR_UX);
    assign owner_match = (entries_i[way].body.owner == target);

    /* verilator lint_off PINCONNECTEMPTY */
    fb_sharer_enc u_target_enc (
      .sharers_i(entries_i[way].body.sharers),
      .agent_i  (target),
      .add_o    (),
      .remove_o (),
      .named_o  (sharer_named),
      .covered_o(sharer_covered),
      .empty_o  (),
      .expand_o ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign sharer_state = (states[way] == DIR_SC) || (states[way] == DIR_SCU) ||
                          (states[way] == DIR_SD);
    assign named_ways[way] = (has_owner && owner_match) || (sharer_state && sharer_named);
    assign covered_ways[way] = sharer_state && sharer_covered;
    assign owner_ways[way] = (states[way] == DIR_UX) && owner_match;
  end

  // The hit entry is empty on a miss
  assign state = hit_entry_i.tag.state;

  assign hit = |hit_i;

  // REQUESTER
  agent_t requester;
  logic requester_named;
  logic requester_covered;
  logic sharers_empty;
  logic rest_empty;
  logic migrate;
  sharer_t rest;

  assign requester = op_i.req.src;

  /* verilator lint_off PINCONNECTEMPTY */
  fb_sharer_enc u_requester_enc (
    .sharers_i(hit_entry_i.body.sharers),
    .agent_i  (requester),
    .add_o    (),
    .remove_o (rest),
    .named_o  (requester_named),
    .covered_o(requester_covered),
    .empty_o  (sharers_empty),
    .expand_o ()
  );

  fb_sharer_enc u_rest_enc (
    .sharers_i(rest),
    .agent_i  (requester),
    .add_o    (),
    .remove_o (),
    .named_o  (),
    .covered_o(),
    .empty_o  (rest_empty),
    .expand_o ()
  );

  fb_migratory u_migratory_check (
    .mig_i             (hit_entry_i.body.mig),
    .enable_i          (migratory_enable_i),
    .threshold_i       (migratory_threshold_i),
    .dirty_read_i      (1'b0),
    .upgrade_nonowner_i(1'b0),
    .grant_i           (1'b0),
    .wasted_grant_i    (1'b0),
    .mig_o             (),
    .migrate_o         (migrate)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic owner_is_requester;

  assign owner_is_requester = ((state == DIR_SD) || (state == DIR_UX)) &&
                              (hit_entry_i.body.owner == requester);
  assign p3_owner_is_requester_o = owner_is_requester;
  assign p3_requester_named_o = requester_named;
  assign p3_requester_covered_o = requester_covered;
  assign p3_rest_empty_o = rest_empty;
  assign p3_sharers_empty_o = sharers_empty;
  assign p3_migrate_o = migrate;

  always_ff @(posedge clk_i) begin
    owner_is_requester_o <= owner_is_requester;
    requester_named_o    <= requester_named;
    requester_covered_o  <= requester_covered;
    rest_empty_o         <= rest_empty;
    sharers_empty_o      <= sharers_empty;
    migrate_o            <= migrate;
  end

  // FIRST PASS
  // A lookup that hits SA goes to the back-invalidation and decides on the miss that follows
  logic first;
  logic remote_drop;
  logic gateway_drop;
  logic early_drop;
  logic first_drop;

  // A remote line is never stashed, and neither is the gateway agent
  assign first = lookup && stash && (state != DIR_SA);
  assign remote_drop = op_i.req.remote;
  assign gateway_drop = link_i.enable && (target == link_i.gateway_id);
  assign early_drop = (target == op_i.req.src) || !op_i.req.stash_enabled || !online_i[target] ||
                      remote_drop || gateway_drop;
  assign first_drop = early_drop || tag_lost_i || (once && |(hit_i & named_ways));

  // OFFER AND ANSWER PASSES
  logic offer_pass;
  logic answer_pass;

  assign offer_pass = complete && stash && !op_i.snp.stash_answered;
  assign answer_pass = complete && stash && op_i.snp.stash_answered;

  // GRANT
  // A StashOnceShared that missed wrote UX for the target and grants E at its offer pass
  line_state_e grant;

  always_comb begin
    if (write_stash) grant = ST_M;
    else if (once_unique) grant = ST_E;
    else if (complete) grant = |(hit_i & owner_ways) ? ST_E : ST_S;
    else grant = hit ? ST_S : ST_E;
  end

  always_ff @(posedge clk_i) begin
    first_o         <= first;
    first_drop_o    <= first_drop;
    own_o           <= write_stash || once_unique || !hit;
    alloc_o         <= first && !hit && !early_drop && !tag_lost_i;
    share_o         <= once_shared && ((state == DIR_SD) || (state == DIR_UX));
    complete_o      <= complete && stash;
    offer_pass_o    <= offer_pass;
    offer_drop_o    <= offer_pass && ((state == DIR_SA) || tag_lost_i ||
                                      (partial && op_i.stash_read_err));
    decline_o       <= answer_pass && !op_i.snp.stash_accept;
    add_o           <= answer_pass && op_i.snp.stash_accept && once_shared;
    target_unique_o <= |(hit_i & owner_ways);
    covered_o       <= |(hit_i & covered_ways);
    grant_o         <= grant;
    remote_drop_o   <= first && remote_drop;
  end

  logic unused_op;

  assign unused_op = ^{op_i.slot, op_i.way, op_i.sweep, op_i.sweep_done_ways, op_i.req.txn_id,
                       op_i.req.line, op_i.req.offset, op_i.req.qos, op_i.req.atomic_op,
                       op_i.req.atomic_dword, op_i.snp.data_to_home, op_i.snp.dirty,
                       op_i.snp.forwarded, op_i.snp.owner_kept, op_i.snp.count,
                       op_i.link_answered, op_i.link_grant, link_i.link_agent_id,
                       link_i.gw_reserve};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked on the way terms, because the registers have no reset and start at any value
  always_comb begin
    if (!$isunknown({hit_i, owner_ways, named_ways})) begin
      assert ((hit_i & owner_ways & ~named_ways) == '0);
      assert ($onehot0(hit_i) || !(first || offer_pass || answer_pass));
      assert ($onehot0({first, offer_pass, answer_pass}));
    end
  end
`endif

endmodule
