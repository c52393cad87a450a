// Sharer field operations: add, remove, lookup and expansion.
module fb_sharer_enc
  import fb_pkg::*;
(
  input sharer_t sharers_i,
  input agent_t agent_i,
  output sharer_t add_o,
  output sharer_t remove_o,  // precise removal, a coarse group bit stays
  output logic named_o,  // agent named precisely
  output logic covered_o,  // named, or inside a coarse group
  output logic empty_o,
  output agent_mask_t expand_o  // every agent covered
);

  if (IsLarge) begin : gen_large
    localparam int unsigned GroupW = $clog2(CoarseGroups);

    sharer_large_t sharers;
    sharer_large_t added;
    sharer_large_t removed;
    logic [NumPointers-1:0][AgentW-1:0] pointers;
    logic [NumPointers-1:0] match;
    logic [NumPointers-1:0] free;
    logic [NumPointers-1:0] first_free;
    logic [CoarseGroups-1:0] groups;
    logic [CoarseGroups-1:0] pointer_groups;
    logic [GroupW-1:0] agent_group;
    logic [CoarseGroups-1:0] agent_group_bit;

    assign sharers         = sharer_large_t'(sharers_i);
    assign pointers        = sharers.payload;
    assign groups          = sharers.payload[CoarseGroups-1:0];
    assign agent_group     = agent_i[AgentW-1-:GroupW];
    assign agent_group_bit = CoarseGroups'(1) << agent_group;

    // Pointer match and free slots
    always_comb begin
      for (int unsigned index = 0; index < NumPointers; index++) begin
        match[index] = sharers.ptr_valid[index] && (pointers[index] == agent_i);
      end
    end

    assign free = ~sharers.ptr_valid;
    assign first_free = free & ~(free - 1'b1);

    // Groups of the four pointers, for the overflow to coarse mode
    always_comb begin
      pointer_groups = '0;
      for (int unsigned index = 0; index < NumPointers; index++) begin
        if (sharers.ptr_valid[index]) begin
          pointer_groups[pointers[index][AgentW-1-:GroupW]] = 1'b1;
        end
      end
    end

    // Add
    // Continuous assignments, like the removal below: in fb_sf_stash one instance's add_o feeds
    // another's sharers_i, and synthesis reports a block that writes added and reads it back
    // through that wire as a read-before-write.
    logic [NumPointers-1:0][AgentW-1:0] filled_pointers;
    logic [NumPointers*6-1:0] coarse_payload;
    logic [NumPointers*6-1:0] overflow_payload;

    for (genvar index = 0; index < NumPointers; index++) begin : gen_fill
      assign filled_pointers[index] = first_free[index] ? agent_i : pointers[index];
    end

    assign coarse_payload   = (NumPointers * 6)'(groups | agent_group_bit);
    assign overflow_payload = (NumPointers * 6)'(pointer_groups | agent_group_bit);

    // Coarse stays coarse, a named agent changes nothing, a free pointer takes the agent, and
    // a full pointer set overflows to the coarse vector
    assign added.coarse    = sharers.coarse || (!(|match) && !(|free));
    assign added.ptr_valid = sharers.coarse ? '0 : (|match) ? sharers.ptr_valid :
                             (|free) ? (sharers.ptr_valid | first_free) : '0;
    assign added.payload   = sharers.coarse ? coarse_payload : (|match) ? sharers.payload :
                             (|free) ? filled_pointers : overflow_payload;

    // Remove
    // Continuous assignments, not a block: in fb_sf_decide and fb_sf_sweep one instance's remove_o
    // feeds another's sharers_i, and synthesis reports a block that writes removed and reads it
    // back through that wire as a read-before-write.
    logic [NumPointers-1:0][AgentW-1:0] kept_pointers;

    for (genvar index = 0; index < NumPointers; index++) begin : gen_keep
      assign kept_pointers[index] = match[index] ? '0 : pointers[index];
    end

    assign removed.coarse    = sharers.coarse;
    assign removed.ptr_valid = sharers.coarse ? sharers.ptr_valid : sharers.ptr_valid & ~match;
    assign removed.payload   = sharers.coarse ? sharers.payload : kept_pointers;

    // Expand
    always_comb begin
      expand_o = '0;
      if (sharers.coarse) begin
        for (int unsigned group = 0; group < CoarseGroups; group++) begin
          expand_o[group*GroupSize+:GroupSize] = {GroupSize{groups[group]}};
        end
      end else begin
        for (int unsigned index = 0; index < NumPointers; index++) begin
          if (sharers.ptr_valid[index]) begin
            expand_o[pointers[index]] = 1'b1;
          end
        end
      end
    end

    assign add_o     = sharer_t'(added);
    assign remove_o  = sharer_t'(removed);
    assign named_o   = !sharers.coarse && (|match);
    assign covered_o = sharers.coarse ? groups[agent_group] : (|match);
    assign empty_o   = sharers.coarse ? !(|groups) : !(|sharers.ptr_valid);

  end else begin : gen_small
    always_comb begin
      add_o = sharers_i;
      add_o[agent_i] = 1'b1;
      remove_o = sharers_i;
      remove_o[agent_i] = 1'b0;
    end

    assign named_o   = sharers_i[agent_i];
    assign covered_o = sharers_i[agent_i];
    assign empty_o   = !(|sharers_i);
    assign expand_o  = agent_mask_t'(sharers_i);
  end

  // ASSERTIONS
  // X checks would trip synthesis, so these sit outside it
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({sharers_i, agent_i})) begin
      assert final (covered_o == expand_o[agent_i]);
      assert final (!named_o || covered_o);
      assert final (empty_o == (expand_o == '0));
    end
  end
`endif

endmodule
