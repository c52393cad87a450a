// Unit test of the sharer field encoder in the build it is compiled for.
module tb_sharer_enc;
  import fb_pkg::*;

  localparam int unsigned RandomCases = 200000;
  localparam int unsigned WalkSteps = 200000;

  sharer_t sharers;
  agent_t agent;
  sharer_t add;
  sharer_t remove;
  logic named;
  logic covered;
  logic empty;
  agent_mask_t expand;
  int errors;
  int coarse_seen;
  int overflow_seen;
  event cases_done;

  fb_sharer_enc u_dut (
    .sharers_i(sharers),
    .agent_i  (agent),
    .add_o    (add),
    .remove_o (remove),
    .named_o  (named),
    .covered_o(covered),
    .empty_o  (empty),
    .expand_o (expand)
  );

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("sharers %h agent %0d: %s", sharers, agent, what);
  endtask

  function automatic agent_mask_t agent_bit(agent_t id);
    return agent_mask_t'(1) << id;
  endfunction

  if (IsLarge) begin : gen_large
    localparam int unsigned GroupBits = CoarseGroups;

    // MODEL OF THE LIMITED-POINTER FIELD
    function automatic logic [AgentW-1:0] pointer(sharer_large_t field, int unsigned index);
      return field.payload[index*AgentW+:AgentW];
    endfunction

    function automatic agent_mask_t precise_set(sharer_large_t field);
      agent_mask_t set = '0;
      for (int unsigned index = 0; index < NumPointers; index++) begin
        if (field.ptr_valid[index]) set |= agent_bit(pointer(field, index));
      end
      return set;
    endfunction

    function automatic logic [GroupBits-1:0] groups_of(agent_mask_t set);
      logic [GroupBits-1:0] groups = '0;
      for (int unsigned id = 0; id < NumAgents; id++) begin
        if (set[id]) groups[id/GroupSize] = 1'b1;
      end
      return groups;
    endfunction

    function automatic agent_mask_t expand_groups(logic [GroupBits-1:0] groups);
      agent_mask_t set = '0;
      for (int unsigned id = 0; id < NumAgents; id++) begin
        if (groups[id/GroupSize]) set[id] = 1'b1;
      end
      return set;
    endfunction

    function automatic agent_mask_t covered_set(sharer_large_t field);
      return field.coarse ? expand_groups(field.payload[GroupBits-1:0]) : precise_set(field);
    endfunction

    // Valid pointers that do not hold the agent stay where they are
    function automatic logic others_kept(sharer_large_t old_field, sharer_large_t new_field,
                                         agent_t id);
      for (int unsigned index = 0; index < NumPointers; index++) begin
        if (old_field.ptr_valid[index] && pointer(old_field, index) != id) begin
          if (!new_field.ptr_valid[index] || pointer(new_field, index) != pointer(old_field, index))
            return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    task automatic check_case();
      sharer_large_t field;
      sharer_large_t added;
      sharer_large_t removed;
      agent_mask_t   set;
      int unsigned   holders;
      #1;
      field   = sharer_large_t'(sharers);
      added   = sharer_large_t'(add);
      removed = sharer_large_t'(remove);
      set     = covered_set(field);
      holders = $countones(precise_set(field));

      if (expand !== set) fail("expand");
      if (covered !== set[agent]) fail("covered");
      if (empty !== (set == '0)) fail("empty");

      if (!field.coarse) begin
        if (named !== set[agent]) fail("named");

        // Add: unchanged if present, a new pointer if one is free, else the coarse vector
        if (set[agent]) begin
          if (added !== field) fail("add of a named agent changed the field");
        end else if (holders < NumPointers) begin
          if (added.coarse) fail("add went coarse with a free pointer");
          if (precise_set(added) !== (set | agent_bit(agent))) fail("add set");
          if ($countones(added.ptr_valid) != holders + 1) fail("add pointer count");
          if (!others_kept(field, added, agent)) fail("add moved a pointer");
        end else begin
          overflow_seen++;
          if (!added.coarse) fail("fifth agent did not go coarse");
          if (added.payload[GroupBits-1:0] !== groups_of(set | agent_bit(agent)))
            fail("overflow groups");
        end

        // Remove: the agent's pointer goes, the others stay
        if (removed.coarse) fail("remove went coarse");
        if (precise_set(removed) !== (set & ~agent_bit(agent))) fail("remove set");
        if (!others_kept(field, removed, agent)) fail("remove moved a pointer");
      end else begin
        coarse_seen++;
        if (named !== 1'b0) fail("named in coarse mode");
        if (!added.coarse) fail("add left coarse mode");
        if (added.payload[GroupBits-1:0] !== (field.payload[GroupBits-1:0] | groups_of(
                agent_bit(agent)
            ))) begin
          fail("coarse add");
        end
        if (!removed.coarse || removed.payload[GroupBits-1:0] !== field.payload[GroupBits-1:0]) begin
          fail("coarse remove changed the groups");
        end
      end
    endtask

    // Random precise field with distinct agents and junk in the free pointers
    function automatic sharer_large_t random_precise();
      sharer_large_t field;
      agent_mask_t   used = '0;
      field = sharer_large_t'({$urandom(), $urandom()});
      field.coarse = 1'b0;
      for (int unsigned index = 0; index < NumPointers; index++) begin
        if (field.ptr_valid[index]) begin
          agent_t id;
          do id = agent_t'($urandom()); while (used[id]);
          used |= agent_bit(id);
          field.payload[index*AgentW+:AgentW] = id;
        end
      end
      return field;
    endfunction

    function automatic sharer_large_t random_coarse();
      sharer_large_t field;
      field = sharer_large_t'({$urandom(), $urandom()});
      field.coarse = 1'b1;
      if ($urandom_range(7) == 0) field.payload[GroupBits-1:0] = '0;
      return field;
    endfunction

    function automatic agent_t pick_agent(sharer_large_t field);
      agent_mask_t set = covered_set(field);
      if (set != '0 && $urandom_range(1) == 1) begin
        agent_t id;
        do id = agent_t'($urandom()); while (!set[id]);
        return id;
      end
      return agent_t'($urandom());
    endfunction

    initial begin : random_cases
      sharer_large_t field;
      for (int unsigned step = 0; step < RandomCases; step++) begin
        field   = ($urandom_range(3) == 0) ? random_coarse() : random_precise();
        sharers = sharer_t'(field);
        agent   = pick_agent(field);
        check_case();
      end
      ->cases_done;
    end

  end else begin : gen_small

    // Every field and agent: the field is the precise vector
    initial begin : random_cases
      for (int unsigned value = 0; value < (1 << SharerW); value++) begin
        for (int unsigned id = 0; id < NumAgents; id++) begin
          sharers = sharer_t'(value);
          agent   = agent_t'(id);
          #1;
          if (expand !== agent_mask_t'(sharers)) fail("expand");
          if (named !== sharers[agent] || covered !== sharers[agent]) fail("named or covered");
          if (empty !== (sharers == '0)) fail("empty");
          if (add !== (sharers | sharer_t'(agent_bit(agent)))) fail("add");
          if (remove !== (sharers & ~sharer_t'(agent_bit(agent)))) fail("remove");
        end
      end
      ->cases_done;
    end
  end

  // RANDOM WALK
  // The field starts empty and takes adds and removes. The agents it covers must always
  // include every true holder, and match them exactly while the field is precise.
  task automatic walk();
    agent_mask_t holders;
    int unsigned pool;
    sharers = '0;
    holders = '0;
    pool    = 4;
    for (int unsigned step = 0; step < WalkSteps; step++) begin
      if (step % 64 == 0) begin
        sharers = '0;
        holders = '0;
        pool    = $urandom_range(NumAgents, 2);
      end
      agent = agent_t'($urandom_range(pool - 1));
      #1;
      if ($urandom_range(2) != 0) begin
        sharers = add;
        holders |= agent_bit(agent);
      end else begin
        sharers = remove;
        holders &= ~agent_bit(agent);
      end
      #1;
      if ((holders & ~expand) != '0) fail("a holder is not covered");
      if (IsLarge ? (!sharers[SharerW-1] && expand !== holders) : (expand !== holders)) begin
        fail("precise field differs from the holders");
      end
    end
  endtask

  initial begin
    errors = 0;
    coarse_seen = 0;
    overflow_seen = 0;
    wait (cases_done.triggered);
    walk();
    if (IsLarge && (coarse_seen == 0 || overflow_seen == 0))
      fail("coarse mode or overflow never reached");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("%0d mismatches", errors);
    end
    $finish;
  end

endmodule
