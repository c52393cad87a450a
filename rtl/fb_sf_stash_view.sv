// Stash target as the hit entry shows it at P3, registered for the P4 decision.
module fb_sf_stash_view
  import fb_pkg::*;
(
  input logic clk_i,

  // Operation in P3
  input agent_t target_i,
  input agent_t requester_i,
  input logic enabled_i,  // the target's stash enable bit at admission
  input dir_entry_t [SfWays-1:0] entries_i,
  input way_mask_t hit_i,
  input agent_mask_t online_i,

  // Operation in P4
  output logic early_drop_o,  // target is the requester, offline, or was not enabled at admission
  output logic named_o,  // hit entry names the target as owner, pointer or vector bit
  output logic covered_o,  // hit entry's sharer field covers the target
  output logic owner_o  // hit entry is UX with the target as owner
);

  way_mask_t named_ways;
  way_mask_t covered_ways;
  way_mask_t owner_ways;
  logic early_drop;

  // PER-WAY VIEW
  // An older operation on the set one cycle ahead can still rewrite the entry before P4, but it
  // only moves it, makes it SA or frees it, or removes an agent that an offline sweep takes
  // away. P4 checks the state, and an offline target is dropped by the online check, so the
  // flags of the P3 entry stay good for P4.
  for (genvar way = 0; way < SfWays; way++) begin : gen_way
    dir_state_e state;
    logic has_owner;
    logic owner_match;
    logic sharer_named;
    logic sharer_covered;

    assign state = entries_i[way].tag.state;
    assign has_owner = (state == DIR_SD) || (state == DIR_UX);
    assign owner_match = (entries_i[way].body.owner == target_i);

    /* verilator lint_off PINCONNECTEMPTY */
    fb_sharer_enc u_target_enc (
      .sharers_i(entries_i[way].body.sharers),
      .agent_i  (target_i),
      .add_o    (),
      .remove_o (),
      .named_o  (sharer_named),
      .covered_o(sharer_covered),
      .empty_o  (),
      .expand_o ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign named_ways[way] = (has_owner && owner_match) ||
                             (((state == DIR_SC) || (state == DIR_SD)) && sharer_named);
    assign covered_ways[way] = ((state == DIR_SC) || (state == DIR_SD)) && sharer_covered;
    assign owner_ways[way] = (state == DIR_UX) && owner_match;
  end

  assign early_drop = (target_i == requester_i) || !enabled_i || !online_i[target_i];

  always_ff @(posedge clk_i) begin
    early_drop_o <= early_drop;
    named_o      <= |(hit_i & named_ways);
    covered_o    <= |(hit_i & covered_ways);
    owner_o      <= |(hit_i & owner_ways);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked on the way terms, because the flags have no reset and start at any value
  always_comb begin
    if (!$isunknown({hit_i, owner_ways, named_ways})) begin
      assert ((hit_i & owner_ways & ~named_ways) == '0);
    end
  end
`endif

endmodule
