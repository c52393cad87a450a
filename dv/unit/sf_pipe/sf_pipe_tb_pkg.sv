package sf_pipe_tb_pkg;
  import fb_pkg::*;

  // DIRECTORY MODEL
  // The functions here are kept out of line in Verilator, which otherwise copies them into every
  // caller and needs many minutes to compile the bench.
  typedef struct {
    logic valid;
    tag_t tag;
    dir_state_e state;
    agent_t owner;
    logic coarse;
    agent_mask_t precise;
    logic [CoarseGroups-1:0] groups;
    logic [1:0] counter;
    logic dirty_read;
    logic mig_grant;
  } entry_t;

  function automatic entry_t empty_entry();
    /* verilator no_inline_task */
    entry_t entry;
    entry.valid = 1'b0;
    entry.tag = '0;
    entry.state = DIR_I;
    entry.owner = '0;
    entry.coarse = 1'b0;
    entry.precise = '0;
    entry.groups = '0;
    entry.counter = '0;
    entry.dirty_read = 1'b0;
    entry.mig_grant = 1'b0;
    return entry;
  endfunction

  function automatic agent_mask_t agent_bit(agent_t agent);
    /* verilator no_inline_task */
    agent_mask_t mask = '0;
    mask[agent] = 1'b1;
    return mask;
  endfunction

  function automatic int unsigned group_of(agent_t agent);
    /* verilator no_inline_task */
    return int'(agent) / GroupSize;
  endfunction

  function automatic agent_mask_t group_agents(logic [CoarseGroups-1:0] groups);
    /* verilator no_inline_task */
    agent_mask_t mask = '0;
    for (int agent = 0; agent < NumAgents; agent++) begin
      if (groups[agent / GroupSize]) mask[agent] = 1'b1;
    end
    return mask;
  endfunction

  function automatic agent_mask_t sharer_agents(entry_t entry);
    /* verilator no_inline_task */
    return entry.coarse ? group_agents(entry.groups) : entry.precise;
  endfunction

  function automatic agent_mask_t holders(entry_t entry);
    /* verilator no_inline_task */
    agent_mask_t mask = sharer_agents(entry);
    if (entry.state inside {DIR_SD, DIR_UX}) mask |= agent_bit(entry.owner);
    return mask;
  endfunction

  function automatic logic sharer_named(entry_t entry, agent_t agent);
    /* verilator no_inline_task */
    return !entry.coarse && entry.precise[agent];
  endfunction

  // Owner, pointer or precise vector bit
  function automatic logic named(entry_t entry, agent_t agent);
    /* verilator no_inline_task */
    if (entry.state inside {DIR_SD, DIR_UX} && entry.owner == agent) return 1'b1;
    return sharer_named(entry, agent);
  endfunction

  function automatic logic covered(entry_t entry, agent_t agent);
    /* verilator no_inline_task */
    return holders(entry)[agent];
  endfunction

  // The Large build overflows from four pointers to 4-agent groups, and the Small build is precise
  function automatic entry_t add_sharer(entry_t entry, agent_t agent);
    /* verilator no_inline_task */
    if (entry.coarse) begin
      entry.groups[group_of(agent)] = 1'b1;
    end else if (entry.precise[agent]) begin
      return entry;
    end else if (IsLarge && $countones(entry.precise) >= NumPointers) begin
      entry.coarse = 1'b1;
      entry.groups = '0;
      for (int member = 0; member < NumAgents; member++) begin
        if (entry.precise[member]) entry.groups[member / GroupSize] = 1'b1;
      end
      entry.groups[group_of(agent)] = 1'b1;
      entry.precise = '0;
    end else begin
      entry.precise[agent] = 1'b1;
    end
    return entry;
  endfunction

  function automatic entry_t remove_sharer(entry_t entry, agent_t agent);
    /* verilator no_inline_task */
    if (!entry.coarse) entry.precise[agent] = 1'b0;
    return entry;
  endfunction

  function automatic logic sharers_empty(entry_t entry);
    /* verilator no_inline_task */
    return entry.coarse ? (entry.groups == '0) : (entry.precise == '0);
  endfunction

  function automatic entry_t set_state(entry_t entry, dir_state_e state);
    /* verilator no_inline_task */
    entry.state = state;
    entry.valid = (state != DIR_I);
    if (state == DIR_I) begin
      entry.coarse = 1'b0;
      entry.precise = '0;
      entry.groups = '0;
    end
    return entry;
  endfunction

  // Sharer field as the pipe encodes it
  function automatic agent_mask_t decode_sharers(sharer_t sharers);
    /* verilator no_inline_task */
    agent_mask_t mask = '0;
    if (IsLarge) begin
      sharer_large_t encoded;
      encoded = sharer_large_t'(sharers);
      if (encoded.coarse) begin
        mask = group_agents(encoded.payload[CoarseGroups-1:0]);
      end else begin
        for (int pointer = 0; pointer < NumPointers; pointer++) begin
          if (encoded.ptr_valid[pointer]) mask[encoded.payload[pointer*6+:6]] = 1'b1;
        end
      end
    end else begin
      mask = agent_mask_t'(sharers);
    end
    return mask;
  endfunction

  function automatic agent_mask_t job_targets(snoop_job_t job);
    /* verilator no_inline_task */
    agent_mask_t mask = '0;
    if (job.broadcast) begin
      mask = '1;
    end else begin
      if (job.include_owner) mask |= agent_bit(job.owner);
      if (job.include_sharers) mask |= decode_sharers(job.sharers);
    end
    if (job.exclude_valid) mask &= ~agent_bit(job.exclude);
    return mask;
  endfunction

  // EXPECTED OUTCOME OF ONE PASS
  typedef struct {
    logic allocate;  // a miss that takes a way
    logic change;  // the entry is written
    entry_t next;
    logic snoop;
    snp_op_e snoop_op;
    agent_mask_t targets;
    logic forward;
    data_src_e data_src;
    logic check_data;
    rsp_op_e rsp_op;
    logic check_rsp;
    line_state_e grant;
    logic check_grant;
    logic comp_ack;
    logic check_comp_ack;
    logic comp_pass;
    logic write_memory;
    logic check_write_memory;
    mon_update_e mon_kind;
    logic mon_target;  // the monitor update names the stash target, not the requester
    logic cancel;
    logic check_cancel;
    logic strobed;
    logic check_strobed;
    logic stash_offer;
    logic stash_after;
    logic stash_drop;
    line_state_e stash_grant;
    logic stash_drop_remote;
    // Remote lines
    logic link_req;
    req_op_e link_op;
    logic socket_evict;
    logic link_forward;
    logic lsnp_answer;
    line_state_e lsnp_kept;
  } expect_t;

  function automatic expect_t no_action();
    /* verilator no_inline_task */
    expect_t outcome;
    outcome.allocate = 1'b0;
    outcome.change = 1'b0;
    outcome.next = empty_entry();
    outcome.snoop = 1'b0;
    outcome.snoop_op = SNP_SHARED;
    outcome.targets = '0;
    outcome.forward = 1'b0;
    outcome.data_src = DATA_NONE;
    outcome.check_data = 1'b1;
    outcome.rsp_op = RSP_COMP;
    outcome.check_rsp = 1'b1;
    outcome.grant = ST_I;
    outcome.check_grant = 1'b0;
    outcome.comp_ack = 1'b0;
    outcome.check_comp_ack = 1'b1;
    outcome.comp_pass = 1'b0;
    outcome.write_memory = 1'b0;
    outcome.check_write_memory = 1'b1;
    outcome.mon_kind = MON_NONE;
    outcome.mon_target = 1'b0;
    outcome.cancel = 1'b0;
    outcome.check_cancel = 1'b0;
    outcome.strobed = 1'b0;
    outcome.check_strobed = 1'b0;
    outcome.stash_offer = 1'b0;
    outcome.stash_after = 1'b0;
    outcome.stash_drop = 1'b0;
    outcome.stash_grant = ST_I;
    outcome.stash_drop_remote = 1'b0;
    outcome.link_req = 1'b0;
    outcome.link_op = REQ_READ_SHARED;
    outcome.socket_evict = 1'b0;
    outcome.link_forward = 1'b0;
    outcome.lsnp_answer = 1'b0;
    outcome.lsnp_kept = ST_I;
    return outcome;
  endfunction

  // A UX owner holding a migratory grant that is snooped for another agent needs the completion
  // pass, which finds out whether the grant was wasted
  function automatic logic grant_snooped(entry_t entry, logic hit, agent_t requester);
    /* verilator no_inline_task */
    return hit && (entry.state == DIR_UX) && (entry.owner != requester) && entry.mig_grant;
  endfunction

  function automatic entry_t unique_entry(tag_t tag, agent_t owner, logic [1:0] counter);
    /* verilator no_inline_task */
    entry_t entry = empty_entry();
    entry.tag = tag;
    entry = set_state(entry, DIR_UX);
    entry.owner = owner;
    entry.counter = counter;
    return entry;
  endfunction

  // An Upgrade by a non-owner in SD with the dirty-read flag counts, however it is served
  function automatic logic [1:0] upgrade_counter(entry_t entry, req_info_t req);
    /* verilator no_inline_task */
    if (req.opcode == REQ_UPGRADE && entry.state == DIR_SD && entry.dirty_read && entry.owner != req.src &&
        entry.counter != 2'd3) begin
      return entry.counter + 2'd1;
    end
    return entry.counter;
  endfunction

  function automatic expect_t read_unique(entry_t entry, logic hit, req_info_t req, tag_t tag);
    /* verilator no_inline_task */
    expect_t outcome = no_action();
    agent_mask_t others;
    outcome.comp_ack = 1'b1;
    outcome.mon_kind = MON_CLEAR_LINE;
    outcome.change = 1'b1;
    outcome.check_grant = 1'b1;
    outcome.grant = ST_E;
    if (!hit) begin
      outcome.allocate = 1'b1;
      outcome.next = unique_entry(tag, req.src, 2'd0);
      outcome.data_src = DATA_MEMORY;
      return outcome;
    end

    outcome.next = unique_entry(tag, req.src, upgrade_counter(entry, req));
    outcome.next.mig_grant = grant_snooped(entry, hit, req.src);
    outcome.comp_pass = grant_snooped(entry, hit, req.src);
    outcome.check_write_memory = 1'b0;
    others = holders(entry) & ~agent_bit(req.src);
    outcome.snoop = 1'b1;
    outcome.targets = holders(entry);
    if (entry.state inside {DIR_SD, DIR_UX} && others == agent_bit(entry.owner) && !covered(entry, req.src)) begin
      outcome.snoop_op = SNP_UNIQUE_FWD;
      outcome.forward = 1'b1;
      outcome.data_src = DATA_FORWARD;
      outcome.check_grant = 1'b0;  // the owner passes M or E
    end else begin
      outcome.snoop_op = SNP_UNIQUE;
      outcome.data_src = DATA_HOME_AFTER_SNOOP;
    end
    return outcome;
  endfunction

  // A shared-type request snoops the owner, and the requester too when the entry covers it. The
  // forward goes out only when the owner is the single target.
  function automatic expect_t shared_snoop(expect_t outcome, entry_t entry, agent_t requester, snp_op_e opcode);
    /* verilator no_inline_task */
    outcome.snoop = 1'b1;
    outcome.targets = agent_bit(entry.owner);
    if (covered(entry, requester)) outcome.targets |= agent_bit(requester);
    outcome.check_write_memory = 1'b0;
    if (opcode == SNP_SHARED_FWD && outcome.targets == agent_bit(entry.owner)) begin
      outcome.snoop_op = SNP_SHARED_FWD;
      outcome.forward = 1'b1;
      outcome.data_src = DATA_FORWARD;
    end else begin
      outcome.snoop_op = (opcode == SNP_SHARED_FWD) ? SNP_SHARED : opcode;
      outcome.data_src = DATA_HOME_AFTER_SNOOP;
    end
    return outcome;
  endfunction

  function automatic expect_t base_first_pass(entry_t entry, logic hit, req_info_t req, tag_t tag,
                                              fb_cfg_t cfg, logic armed);
    /* verilator no_inline_task */
    expect_t outcome = no_action();
    agent_t requester = req.src;
    case (req.opcode)
      REQ_READ_SHARED: begin
        outcome.comp_ack = 1'b1;
        outcome.check_grant = 1'b1;
        if (!hit) begin
          outcome.allocate = 1'b1;
          outcome.change = 1'b1;
          outcome.next = unique_entry(tag, requester, 2'd0);
          outcome.data_src = DATA_MEMORY;
          outcome.grant = ST_E;
          outcome.mon_kind = MON_CLEAR_LINE;
        end else if (entry.state == DIR_SC) begin
          outcome.change = 1'b1;
          outcome.next = add_sharer(entry, requester);
          outcome.data_src = DATA_MEMORY;
          outcome.grant = ST_S;
        end else if (entry.owner == requester) begin
          outcome.change = 1'b1;
          outcome.next = add_sharer(set_state(entry, DIR_SC), requester);
          outcome.snoop = 1'b1;
          outcome.snoop_op = SNP_SHARED;
          outcome.targets = agent_bit(requester);
          outcome.data_src = DATA_HOME_AFTER_SNOOP;
          outcome.grant = ST_S;
          outcome.check_write_memory = 1'b0;
        end else if (cfg.migratory_enable && entry.counter >= cfg.migratory_threshold) begin
          outcome.change = 1'b1;
          outcome.next = unique_entry(tag, requester, entry.counter);
          outcome.next.mig_grant = 1'b1;
          outcome.comp_pass = grant_snooped(entry, hit, requester);
          outcome.snoop = 1'b1;
          outcome.targets = holders(entry);
          outcome.grant = ST_E;
          outcome.mon_kind = MON_CLEAR_LINE;
          outcome.check_write_memory = 1'b0;
          if (holders(entry) == agent_bit(entry.owner)) begin
            outcome.snoop_op = SNP_UNIQUE_FWD_CLEAN;
            outcome.forward = 1'b1;
            outcome.data_src = DATA_FORWARD;
          end else begin
            outcome.snoop_op = SNP_UNIQUE;
            outcome.data_src = DATA_HOME_AFTER_SNOOP;
          end
        end else begin
          outcome.change = 1'b1;
          outcome.next = add_sharer(set_state(entry, DIR_SD), requester);
          outcome.grant = ST_S;
          outcome.comp_pass = 1'b1;
          outcome = shared_snoop(outcome, entry, requester, SNP_SHARED_FWD);
        end
      end

      REQ_READ_UNIQUE: outcome = read_unique(entry, hit, req, tag);

      REQ_STORE_EXCL, REQ_UPGRADE: begin
        if (req.opcode == REQ_STORE_EXCL && !armed) begin
          outcome.rsp_op = RSP_EXCL_FAIL;
        end else if (hit && named(entry, requester)) begin
          agent_mask_t others = holders(entry) & ~agent_bit(requester);
          logic owner_upgrade = entry.state inside {DIR_SD, DIR_UX} && entry.owner == requester;
          outcome.change = 1'b1;
          outcome.next = unique_entry(tag, requester, upgrade_counter(entry, req));
          outcome.snoop = (others != '0);
          outcome.snoop_op = SNP_UNIQUE;
          outcome.targets = others;
          outcome.check_write_memory = !outcome.snoop;  // a snooped owner may send dirty data
          outcome.comp_ack = 1'b1;
          outcome.check_grant = 1'b1;
          outcome.grant = owner_upgrade ? ST_M : ST_E;
          outcome.mon_kind = MON_CLEAR_LINE;
        end else begin
          outcome = read_unique(entry, hit, req, tag);
        end
      end

      REQ_EVICT_CLEAN: begin
        if (hit && named(entry, requester)) begin
          outcome.change = 1'b1;
          outcome.next = remove_named(entry, requester);
        end
      end

      REQ_EVICT_DIRTY: begin
        if (hit && entry.state inside {DIR_SD, DIR_UX} && entry.owner == requester) begin
          outcome.change = 1'b1;
          outcome.next = remove_named(entry, requester);
          outcome.rsp_op = RSP_COMP_DBID;
          outcome.data_src = DATA_FROM_REQUESTER;
          outcome.write_memory = 1'b1;
        end else if (hit && named(entry, requester)) begin
          outcome.change = 1'b1;
          outcome.next = remove_named(entry, requester);
        end
      end

      // The owner keeps a clean copy: UX stays as it is, SD becomes SC with the owner a sharer
      REQ_WRITE_CLEAN: begin
        outcome.check_strobed = 1'b1;
        if (hit && entry.state inside {DIR_SD, DIR_UX} && entry.owner == requester) begin
          outcome.rsp_op = RSP_COMP_DBID;
          outcome.data_src = DATA_FROM_REQUESTER;
          outcome.write_memory = 1'b1;
          outcome.strobed = 1'b1;
          if (entry.state == DIR_SD) begin
            outcome.change = 1'b1;
            outcome.next = add_sharer(set_state(entry, DIR_SC), requester);
          end
        end
      end

      REQ_READ_EXCL: begin
        outcome.comp_ack = 1'b1;
        outcome.check_grant = 1'b1;
        outcome.grant = ST_S;
        outcome.mon_kind = MON_ARM;
        outcome.change = 1'b1;
        if (!hit) begin
          outcome.allocate = 1'b1;
          outcome.next = add_sharer(set_state(empty_entry(), DIR_SC), requester);
          outcome.next.tag = tag;
          outcome.data_src = DATA_MEMORY;
        end else if (entry.state == DIR_SC) begin
          outcome.next = add_sharer(entry, requester);
          outcome.data_src = DATA_MEMORY;
        end else if (entry.owner != requester) begin
          outcome.next = add_sharer(set_state(entry, DIR_SD), requester);
          outcome.comp_pass = 1'b1;
          outcome = shared_snoop(outcome, entry, requester, SNP_SHARED_FWD);
        end else begin
          outcome.next = add_sharer(set_state(entry, DIR_SC), requester);
          outcome.snoop = 1'b1;
          outcome.snoop_op = SNP_SHARED;
          outcome.targets = agent_bit(requester);
          outcome.data_src = DATA_HOME_AFTER_SNOOP;
          outcome.check_write_memory = 1'b0;
        end
      end

      REQ_READ_ONCE, REQ_CLEAN_SHARED: begin
        if (req.opcode == REQ_READ_ONCE) begin
          outcome.check_grant = 1'b1;
          outcome.grant = ST_I;
        end
        if (hit && entry.state inside {DIR_SD, DIR_UX}) begin
          outcome.comp_pass = 1'b1;
          outcome = shared_snoop(outcome, entry, requester, SNP_CLEAN_SHARED);
          outcome.data_src = (req.opcode == REQ_READ_ONCE) ? DATA_HOME_AFTER_SNOOP : DATA_NONE;
        end else begin
          outcome.data_src = (req.opcode == REQ_READ_ONCE) ? DATA_MEMORY : DATA_NONE;
        end
      end

      REQ_CLEAN_INVALID, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_ATOMIC: begin
        logic write = (req.opcode != REQ_CLEAN_INVALID);
        outcome.check_data = (req.opcode != REQ_ATOMIC);  // old line and operand both come to the slot
        outcome.check_write_memory = 1'b0;
        outcome.check_rsp = 1'b1;
        outcome.rsp_op = write ? RSP_COMP_DBID : RSP_COMP;
        outcome.data_src = write ? DATA_FROM_REQUESTER : DATA_NONE;
        outcome.mon_kind = write ? MON_CLEAR_LINE : MON_NONE;
        if (hit) begin
          outcome.change = 1'b1;
          outcome.next = set_state(entry, DIR_I);
          outcome.snoop = 1'b1;
          outcome.snoop_op = write ? SNP_UNIQUE : SNP_CLEAN_INVALID;
          outcome.targets = holders(entry);
        end
      end

      default: begin
        outcome.check_rsp = 1'b0;
        outcome.check_comp_ack = 1'b0;
        outcome.check_write_memory = 1'b0;
      end
    endcase
    return outcome;
  endfunction

  // A miss in a tag-lost set first broadcasts SnpCleanInvalid for its own line, the requester
  // included, and is then served as a miss. Evictions and WriteClean do not broadcast, and an
  // EvictDirty or WriteClean that misses there is taken with its data.
  function automatic expect_t tag_lost_miss(expect_t outcome, req_info_t req);
    /* verilator no_inline_task */
    if (req.opcode inside {REQ_EVICT_CLEAN, REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE}) return outcome;
    if (req.opcode inside {REQ_EVICT_DIRTY, REQ_WRITE_CLEAN}) begin
      outcome.rsp_op = RSP_COMP_DBID;
      outcome.data_src = DATA_FROM_REQUESTER;
      outcome.write_memory = 1'b1;
      outcome.check_write_memory = 1'b1;
      outcome.strobed = 1'b1;
      return outcome;
    end
    outcome.snoop = 1'b1;
    outcome.snoop_op = SNP_CLEAN_INVALID;
    outcome.targets = '1;
    outcome.forward = 1'b0;
    outcome.check_write_memory = 1'b0;
    if (outcome.data_src inside {DATA_MEMORY, DATA_FORWARD}) outcome.data_src = DATA_HOME_AFTER_SNOOP;
    return outcome;
  endfunction

  // Removal of an agent the entry names: the owner, or a sharer pointer or vector bit
  function automatic entry_t remove_named(entry_t entry, agent_t agent);
    /* verilator no_inline_task */
    if (entry.state inside {DIR_SD, DIR_UX} && entry.owner == agent) begin
      return set_state(entry, sharers_empty(entry) ? DIR_I : DIR_SC);
    end
    entry = remove_sharer(entry, agent);
    if (entry.state == DIR_SC && sharers_empty(entry)) entry = set_state(entry, DIR_I);
    return entry;
  endfunction

  // Completion pass, from what the snooped owner answered
  function automatic expect_t completion_pass(entry_t entry, req_op_e opcode, snp_summary_t summary);
    /* verilator no_inline_task */
    expect_t outcome = no_action();
    outcome.check_rsp = 1'b0;
    outcome.check_comp_ack = 1'b0;
    outcome.check_write_memory = 1'b0;
    outcome.change = 1'b1;
    outcome.next = entry;

    // The new UX owner's pass after a snooped migratory grantee. Only a new migratory grant
    // keeps the flag.
    if (opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_STORE_EXCL} &&
        (entry.state == DIR_UX) && entry.mig_grant) begin
      if (!summary.dirty && outcome.next.counter != 0) outcome.next.counter--;
      outcome.next.mig_grant = (opcode == REQ_READ_SHARED);
      return outcome;
    end

    if (opcode inside {REQ_READ_ONCE, REQ_CLEAN_SHARED}) begin
      if (summary.owner_kept == ST_S) begin
        outcome.next = add_sharer(set_state(entry, DIR_SC), entry.owner);
      end else if (summary.owner_kept == ST_I) begin
        outcome.next = set_state(entry, sharers_empty(entry) ? DIR_I : DIR_SC);
      end
    end else if (summary.forwarded && summary.owner_kept == ST_S) begin
      outcome.next = add_sharer(set_state(entry, DIR_SC), entry.owner);
    end else if (summary.forwarded && summary.owner_kept == ST_O) begin
      outcome.next.dirty_read = 1'b1;
    end else begin
      outcome.next = set_state(entry, DIR_SC);
    end
    if (entry.mig_grant) begin
      outcome.next.mig_grant = 1'b0;
      if (!summary.dirty && outcome.next.counter != 0) outcome.next.counter--;
    end
    return outcome;
  endfunction

  // CACHE STASHING
  // Rows of the protocol notes (Cache stashing, and the stash tables under Home transitions)
  function automatic logic write_stash(req_info_t req);
    /* verilator no_inline_task */
    return req.stash && (req.opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL});
  endfunction

  function automatic logic stash_once(req_info_t req);
    /* verilator no_inline_task */
    return req.opcode inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE};
  endfunction

  function automatic logic is_stash(req_info_t req);
    /* verilator no_inline_task */
    return write_stash(req) || stash_once(req);
  endfunction

  function automatic expect_t stash_offer(expect_t outcome, req_info_t req);
    /* verilator no_inline_task */
    outcome.stash_offer = 1'b1;
    outcome.snoop = 1'b1;
    outcome.snoop_op = (req.opcode == REQ_STASH_ONCE_SHARED) ? SNP_STASH_SHARED : SNP_STASH_UNIQUE;
    outcome.targets = agent_bit(req.stash_tgt);
    outcome.forward = 1'b0;
    return outcome;
  endfunction

  // The first pass drops the stash for a target that is the requester, offline or not enabled,
  // in a tag-lost set, and for a StashOnce whose entry names the target precisely
  function automatic logic stash_dropped(entry_t entry, logic hit, req_info_t req, fb_cfg_t cfg,
                                         logic set_lost);
    /* verilator no_inline_task */
    agent_t target = req.stash_tgt;
    return (target == req.src) || !cfg.agent_online[target] || !req.stash_enabled || set_lost ||
           req.remote || (cfg.link.enable && target == cfg.link.gateway_id) ||
           (stash_once(req) && hit && named(entry, target));
  endfunction

  // A first pass that keeps the stash never offers. The offer leaves from the offer pass, which
  // follows at once where the first pass sent no snoop.
  function automatic expect_t stash_after(expect_t outcome);
    /* verilator no_inline_task */
    outcome.stash_after = 1'b1;
    outcome.comp_pass = 1'b1;
    return outcome;
  endfunction

  function automatic expect_t stash_first_pass(entry_t entry, logic hit, req_info_t req, tag_t tag,
                                               fb_cfg_t cfg, logic set_lost);
    /* verilator no_inline_task */
    expect_t outcome;
    agent_t target = req.stash_tgt;
    if (stash_dropped(entry, hit, req, cfg, set_lost)) begin
      if (write_stash(req)) begin
        req_info_t plain = req;
        plain.stash = 1'b0;
        outcome = base_first_pass(entry, hit, plain, tag, cfg, 1'b0);
      end else begin
        // RSP_COMP and nothing else, the speculative read cancelled
        outcome = no_action();
        outcome.check_cancel = 1'b1;
        outcome.cancel = 1'b1;
      end
      outcome.stash_drop = 1'b1;
      outcome.stash_drop_remote = req.remote;
      return outcome;
    end

    outcome = no_action();
    outcome.check_grant = 1'b1;
    outcome.grant = ST_I;
    outcome.check_cancel = 1'b1;
    outcome.check_strobed = 1'b1;
    if (write_stash(req)) begin
      logic full = (req.opcode == REQ_WRITE_UNIQUE_FULL);
      outcome.rsp_op = RSP_COMP_DBID;
      outcome.data_src = DATA_FROM_REQUESTER;
      outcome.cancel = full;
      outcome.mon_kind = MON_CLEAR_ALL;
      outcome.stash_grant = ST_M;
      outcome.change = 1'b1;
      if (!hit) begin
        outcome.allocate = 1'b1;
        outcome.next = unique_entry(tag, target, 2'd0);
      end else begin
        outcome.next = unique_entry(tag, target, entry.counter);
        outcome.snoop = (holders(entry) != '0);
        outcome.snoop_op = SNP_UNIQUE;
        outcome.targets = holders(entry);
      end
      return stash_after(outcome);
    end

    outcome.data_src = DATA_NONE;
    if (!hit) begin
      outcome.allocate = 1'b1;
      outcome.change = 1'b1;
      outcome.next = unique_entry(tag, target, 2'd0);
      outcome.stash_grant = ST_E;
      outcome.mon_kind = MON_CLEAR_LINE;
      outcome.mon_target = 1'b1;
      return stash_after(outcome);
    end

    if (req.opcode == REQ_STASH_ONCE_UNIQUE) begin
      outcome.change = 1'b1;
      outcome.next = unique_entry(tag, target, entry.counter);
      outcome.snoop = (holders(entry) != '0);
      outcome.snoop_op = SNP_UNIQUE;
      outcome.targets = holders(entry);
      outcome.check_write_memory = 1'b0;  // a snooped holder may send dirty data
      outcome.stash_grant = ST_E;
      outcome.mon_kind = MON_CLEAR_LINE;
      outcome.mon_target = 1'b1;
      return stash_after(outcome);
    end

    // StashOnceShared on a hit: grant S, no monitor change
    outcome.stash_grant = ST_S;
    if (entry.state == DIR_SC) return stash_after(outcome);
    outcome.change = 1'b1;
    outcome.next = add_sharer(set_state(entry, DIR_SC), entry.owner);
    outcome.snoop = 1'b1;
    outcome.snoop_op = SNP_SHARED;
    outcome.targets = agent_bit(entry.owner);
    if (covered(entry, req.src)) outcome.targets |= agent_bit(req.src);
    if (covered(entry, target)) outcome.targets |= agent_bit(target);
    outcome.check_write_memory = 1'b0;
    return stash_after(outcome);
  endfunction

  function automatic expect_t first_pass(entry_t entry, logic hit, req_info_t req, tag_t tag,
                                         fb_cfg_t cfg, logic armed = 1'b0, logic set_lost = 1'b0);
    /* verilator no_inline_task */
    if (is_stash(req)) return stash_first_pass(entry, hit, req, tag, cfg, set_lost);
    return base_first_pass(entry, hit, req, tag, cfg, armed);
  endfunction

  // Offer pass and answer pass of a stash. lost_body is an entry that this pass finds SA.
  function automatic expect_t stash_completion(entry_t entry, logic hit, req_info_t req, snp_summary_t summary,
                                               logic set_lost, logic lost_body, logic read_err);
    /* verilator no_inline_task */
    expect_t outcome = no_action();
    agent_t target = req.stash_tgt;
    logic target_unique = hit && entry.state == DIR_UX && entry.owner == target;
    outcome.check_rsp = 1'b0;
    outcome.check_strobed = 1'b1;
    if (!summary.stash_answered) begin
      logic partial = write_stash(req) && (req.opcode == REQ_WRITE_UNIQUE_PTL);
      if (lost_body || set_lost || (partial && read_err)) begin
        outcome.stash_drop = 1'b1;
        if (!lost_body && target_unique) begin
          outcome.change = 1'b1;
          outcome.next = empty_entry();
        end
        // A dropped write stash goes to memory as the plain write
        outcome.write_memory = write_stash(req) ? 1'b1 : summary.data_to_home;
        outcome.strobed = write_stash(req) && partial && read_err;
        return outcome;
      end
      // A StashOnceShared that missed left the target as owner and grants E
      outcome = stash_offer(outcome, req);
      if (write_stash(req)) outcome.stash_grant = ST_M;
      else if (req.opcode == REQ_STASH_ONCE_SHARED && !target_unique) outcome.stash_grant = ST_S;
      else outcome.stash_grant = ST_E;
      outcome.write_memory = write_stash(req) ? 1'b0 : summary.data_to_home;
      return outcome;
    end

    // Answer pass
    if (!summary.stash_accept && target_unique) begin
      outcome.change = 1'b1;
      outcome.next = empty_entry();
    end else if (summary.stash_accept && req.opcode == REQ_STASH_ONCE_SHARED && hit && entry.state == DIR_SC) begin
      outcome.change = 1'b1;
      outcome.next = add_sharer(entry, target);
    end
    return outcome;
  endfunction

  // Snoop answers of a stash's first pass: its snoops never forward, and a first pass without a
  // snoop has none
  function automatic snp_summary_t stash_summary(req_info_t req, entry_t entry, logic snooped);
    /* verilator no_inline_task */
    snp_summary_t summary = '0;
    if (!snooped) return summary;
    summary.count = 1;
    if ($urandom_range(1)) begin
      summary.data_to_home = 1'b1;
      summary.dirty = 1'b1;
    end
    if (req.opcode == REQ_STASH_ONCE_SHARED) summary.owner_kept = $urandom_range(1) ? ST_S : ST_I;
    return summary;
  endfunction

  // REMOTE LINES
  // Rows of the protocol notes, Forwarding to a remote socket's home node
  typedef enum int {
    SOCKET_I,
    SOCKET_S,
    SOCKET_UNIQUE,
    SOCKET_UNKNOWN
  } socket_e;

  function automatic socket_e socket_of(entry_t entry, logic hit);
    /* verilator no_inline_task */
    if (!hit || !entry.valid) return SOCKET_I;
    if (entry.state == DIR_SC) return SOCKET_S;
    if (entry.state == DIR_SA) return SOCKET_UNKNOWN;
    return SOCKET_UNIQUE;
  endfunction

  // The local rows see SCU as SC
  function automatic entry_t local_view(entry_t entry);
    /* verilator no_inline_task */
    if (entry.state == DIR_SCU) entry.state = DIR_SC;
    return entry;
  endfunction

  // Link request of the table "Local request / Socket I / S / unique", from the local row
  function automatic logic link_needed(expect_t local_row, entry_t entry, logic hit, req_info_t req,
                                       socket_e socket, logic answered, logic armed,
                                       output req_op_e link_op);
    /* verilator no_inline_task */
    logic home = local_row.data_src inside {DATA_MEMORY, DATA_HOME_AFTER_SNOOP};
    logic permission = 1'b0;
    link_op = REQ_READ_ONCE;
    if (is_stash(req)) return 1'b0;
    case (req.opcode)
      REQ_READ_SHARED, REQ_READ_EXCL: begin
        permission = (socket == SOCKET_I);
        link_op = REQ_READ_SHARED;
      end
      REQ_READ_UNIQUE, REQ_UPGRADE, REQ_STORE_EXCL: begin
        if (req.opcode == REQ_STORE_EXCL && !armed) return 1'b0;
        if (req.opcode != REQ_READ_UNIQUE && hit && named(entry, req.src)) begin
          permission = (socket == SOCKET_S);
          link_op = REQ_UPGRADE;
          home = 1'b0;
        end else begin
          permission = (socket != SOCKET_UNIQUE);
          link_op = REQ_READ_UNIQUE;
        end
      end
      REQ_READ_ONCE: home = 1'b1;
      default: return 1'b0;
    endcase
    if (permission) return 1'b1;
    link_op = REQ_READ_ONCE;
    return home && !answered;
  endfunction

  function automatic expect_t remote_first_pass(entry_t entry, logic hit, req_info_t req, tag_t tag,
                                                fb_cfg_t cfg, logic armed, logic set_lost,
                                                logic answered, line_state_e grant);
    /* verilator no_inline_task */
    expect_t outcome;
    socket_e socket = socket_of(entry, hit);
    logic granted = answered && grant != ST_I;
    logic unique_socket;
    logic held;
    logic no_holder;
    req_op_e link_op;
    if (granted) socket = (grant == ST_S) ? SOCKET_S : SOCKET_UNIQUE;
    unique_socket = (socket == SOCKET_UNIQUE);
    outcome = first_pass(local_view(entry), hit, req, tag, cfg, armed, set_lost);
    if (link_needed(outcome, entry, hit, req, socket, answered, armed, link_op)) begin
      outcome = no_action();
      outcome.check_rsp = 1'b0;
      outcome.check_comp_ack = 1'b0;
      outcome.link_req = 1'b1;
      outcome.link_op = link_op;
      return outcome;
    end

    // The link grant caps the local one: a ReadShared miss takes S from a shared socket
    if (req.opcode == REQ_READ_SHARED && !hit && socket == SOCKET_S && !is_stash(req)) begin
      outcome.grant = ST_S;
      outcome.next = add_sharer(set_state(empty_entry(), DIR_SC), req.src);
      outcome.next.tag = tag;
      outcome.mon_kind = MON_NONE;
    end
    if (granted && grant == ST_M && outcome.grant == ST_E) outcome.grant = ST_M;

    // A StoreExcl that fails after its link request keeps the socket's new state
    if (req.opcode == REQ_STORE_EXCL && !armed && granted && unique_socket && hit &&
        entry.state == DIR_SC) begin
      outcome.change = 1'b1;
      outcome.next = entry;
    end

    if (outcome.change && outcome.next.valid && outcome.next.state == DIR_SC && unique_socket)
      outcome.next.state = DIR_SCU;

    // Forwarded requests: the local part takes the line out of the socket
    if (!is_stash(req) || stash_dropped(entry, hit, req, cfg, set_lost)) begin
      if (req.opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_ATOMIC, REQ_CLEAN_INVALID,
                             REQ_CLEAN_SHARED}) begin
        outcome.link_forward = 1'b1;
        if (req.opcode != REQ_CLEAN_SHARED && req.opcode != REQ_CLEAN_INVALID) begin
          outcome.write_memory = outcome.snoop;
          outcome.check_write_memory = 1'b1;
          outcome.strobed = 1'b0;
          outcome.check_strobed = 1'b1;
        end
      end
    end

    held = granted || (hit && entry.valid);
    no_holder = hit ? (outcome.change && !outcome.next.valid) : !outcome.allocate;
    if (held && no_holder) begin
      outcome.socket_evict = 1'b1;
      outcome.mon_kind = MON_CLEAR_ALL;
    end
    return outcome;
  endfunction

  // Completion pass of a remote request: SC after a unique socket is SCU
  function automatic expect_t remote_completion(entry_t entry, req_op_e opcode, snp_summary_t summary);
    /* verilator no_inline_task */
    expect_t outcome = completion_pass(local_view(entry), opcode, summary);
    if (outcome.next.valid && outcome.next.state == DIR_SC && socket_of(entry, 1'b1) == SOCKET_UNIQUE)
      outcome.next.state = DIR_SCU;
    if (socket_of(entry, 1'b1) != SOCKET_I && !outcome.next.valid) begin
      outcome.socket_evict = 1'b1;
      outcome.mon_kind = MON_CLEAR_ALL;
    end
    return outcome;
  endfunction

  // LINK SNOOPS
  typedef enum int {
    LSNP_SHARED,
    LSNP_CLEAN,
    LSNP_UNIQUE,
    LSNP_STASH
  } lsnp_class_e;

  function automatic lsnp_class_e lsnp_class(snp_op_e opcode);
    /* verilator no_inline_task */
    case (opcode)
      SNP_SHARED, SNP_SHARED_FWD: return LSNP_SHARED;
      SNP_CLEAN_SHARED: return LSNP_CLEAN;
      SNP_STASH_SHARED, SNP_STASH_UNIQUE: return LSNP_STASH;
      default: return LSNP_UNIQUE;
    endcase
  endfunction

  function automatic expect_t lsnp_base();
    /* verilator no_inline_task */
    expect_t outcome = no_action();
    outcome.check_rsp = 1'b0;
    outcome.check_comp_ack = 1'b1;
    outcome.check_grant = 1'b1;
    return outcome;
  endfunction

  // First pass of a link snoop, table "Link snoops"
  function automatic expect_t lsnp_first_pass(entry_t entry, logic hit, req_info_t req, logic set_lost);
    /* verilator no_inline_task */
    expect_t outcome = lsnp_base();
    lsnp_class_e kind = lsnp_class(req.lsnp_op);
    socket_e socket = socket_of(entry, hit);
    if (!hit) begin
      if (set_lost && kind != LSNP_STASH) begin
        outcome.snoop = 1'b1;
        outcome.snoop_op = SNP_CLEAN_INVALID;
        outcome.targets = '1;
        outcome.comp_pass = 1'b1;
        return outcome;
      end
      outcome.lsnp_answer = 1'b1;
      outcome.lsnp_kept = ST_I;
      outcome.mon_kind = MON_CLEAR_ALL;
      return outcome;
    end
    if (kind == LSNP_UNIQUE) begin
      outcome.snoop = 1'b1;
      outcome.snoop_op = (req.lsnp_op == SNP_CLEAN_INVALID) ? SNP_CLEAN_INVALID : SNP_UNIQUE;
      outcome.targets = holders(entry);
      outcome.comp_pass = 1'b1;
      return outcome;
    end
    if (entry.state inside {DIR_SD, DIR_UX} && kind != LSNP_STASH) begin
      outcome.snoop = 1'b1;
      outcome.snoop_op = (kind == LSNP_SHARED) ? SNP_SHARED : SNP_CLEAN_SHARED;
      outcome.targets = agent_bit(entry.owner);
      outcome.comp_pass = 1'b1;
      return outcome;
    end
    outcome.lsnp_answer = 1'b1;
    if (kind == LSNP_SHARED || socket == SOCKET_S) outcome.lsnp_kept = ST_S;
    else outcome.lsnp_kept = ST_E;
    if (kind == LSNP_SHARED && entry.state == DIR_SCU) begin
      outcome.change = 1'b1;
      outcome.next = entry;
      outcome.next.state = DIR_SC;
    end
    return outcome;
  endfunction

  // Completion pass of a link snoop: the entry after the local snoop summary, with the socket state
  // of the last column
  function automatic expect_t lsnp_completion(entry_t entry, req_info_t req, snp_summary_t summary);
    /* verilator no_inline_task */
    expect_t outcome = lsnp_base();
    lsnp_class_e kind = lsnp_class(req.lsnp_op);
    outcome.lsnp_answer = 1'b1;
    outcome.change = 1'b1;
    if (kind == LSNP_UNIQUE || !entry.valid) begin
      outcome.next = empty_entry();
    end else if (kind == LSNP_CLEAN && summary.owner_kept == ST_E) begin
      outcome.change = 1'b0;
      outcome.next = entry;
    end else if (summary.owner_kept != ST_I) begin
      outcome.next = add_sharer(set_state(entry, DIR_SC), entry.owner);
    end else begin
      outcome.next = set_state(entry, sharers_empty(entry) ? DIR_I : DIR_SC);
    end
    if (outcome.next.valid && kind == LSNP_CLEAN) outcome.next.state = DIR_SCU;
    if (!outcome.next.valid) begin
      outcome.lsnp_kept = ST_I;
      outcome.mon_kind = MON_CLEAR_ALL;
    end else begin
      outcome.lsnp_kept = (kind == LSNP_CLEAN) ? ST_E : ST_S;
    end
    return outcome;
  endfunction

endpackage
