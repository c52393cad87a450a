class fb_tests_stash extends fb_tests_race;
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCfgStash0 = 12'h024;
  localparam logic [ApbAddrW-1:0] RegCfgStash1 = 12'h028;
  localparam logic [ApbAddrW-1:0] RegActStash0 = 12'h060;
  localparam logic [ApbAddrW-1:0] RegActStash1 = 12'h064;
  localparam logic [ApbDataW-1:0] IdValue = 32'h4642_0004;

  localparam int unsigned PerfStashOffer = 18;
  localparam int unsigned PerfStashAccept = 19;
  localparam int unsigned PerfStashDecline = 20;
  localparam int unsigned PerfStashDrop = 21;

  typedef enum int {
    KIND_WRITE_FULL,
    KIND_WRITE_PTL,
    KIND_ONCE_SHARED,
    KIND_ONCE_UNIQUE
  } stash_kind_e;

  typedef enum int {
    ENTRY_MISS,
    ENTRY_SC,
    ENTRY_SD,
    ENTRY_UX_CLEAN,
    ENTRY_UX_DIRTY,
    ENTRY_SC_TARGET,  // the target is one of the sharers
    ENTRY_UX_TARGET,  // the target owns the line dirty
    ENTRY_COARSE  // five sharers in five groups, the target covered but not named
  } entry_e;

  // Agents of the directed cases, valid in both builds
  int requester = 1;
  int target = 2;
  int reader = 3;
  int holder_a = 4;
  int holder_b = 5;
  int neighbour = 6;
  int coarse_holders[5] = '{8, 12, 16, 20, 24};
  int coarse_target = 9;

  // Counts at the last mark
  int model_mark[5];
  int unsigned offers_mark;
  int unsigned writes_mark;
  int unsigned reads_mark;

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_stash(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    case (name)
      "top_stash_regs": stash_regs();
      "top_stash_write_full_states": states(KIND_WRITE_FULL);
      "top_stash_write_ptl_states": states(KIND_WRITE_PTL);
      "top_stash_once_shared_states": states(KIND_ONCE_SHARED);
      "top_stash_once_unique_states": states(KIND_ONCE_UNIQUE);
      "top_stash_drop_requester": drop_requester();
      "top_stash_drop_offline": drop_offline();
      "top_stash_drop_going_offline": drop_going_offline();
      "top_stash_drop_disabled": drop_disabled();
      "top_stash_drop_sa": drop_sa();
      "top_stash_drop_tag_lost": drop_tag_lost();
      "top_stash_drop_named": drop_named();
      "top_stash_malformed": malformed();
      "top_stash_once_shared_miss": once_shared_miss();
      "top_stash_target_offline": target_offline();
      "top_stash_ptl_slow_read": ptl_slow_read();
      "top_stash_ptl_read_error": ptl_read_error();
      "top_stash_coarse_decline": coarse_decline();
      "top_stash_way_disable": way_disable_mid_stash();
      "top_stash_enable_change": enable_change();
      "top_stash_ecc_busy": ecc_busy();
      "top_stash_reset": reset_mid_stash();
      "top_stash_stream": stream_measure();
      default: begin
        if (name.len() >= 16 && name.substr(0, 15) == "top_stash_random") stash_random();
        else tb_fail($sformatf("no test named %s", name));
      end
    endcase
  endtask

  // BOOKKEEPING
  task automatic clear_stash_counters();
    for (int unsigned idx = PerfStashOffer; idx <= PerfStashDrop; idx++) reg_write(RegPerf0 + 4 * idx, 0);
  endtask

  // Marks the counts from which the next checks count. The slice must be quiet, so that nothing of an earlier
  // stash lands after the mark.
  task automatic stash_mark();
    env.wait_quiet(20);
    void'(fbm_stash_settle());
    fbm_stash_counts(model_mark[0], model_mark[1], model_mark[2], model_mark[3], model_mark[4]);
    clear_stash_counters();
    snoop_mark();
    offers_mark = env.fabric.stash_offers_out;
    writes_mark = env.mem.writes_done;
    reads_mark = env.mem.ar_count;
  endtask

  // Offers, accepts, declines and drops since the mark, in the performance counters and in the model
  task automatic expect_stash_counts(string what, int offers, int accepts, int declines, int drops);
    int now_counts[5];
    int want[4];
    logic [ApbDataW-1:0] value;
    env.wait_quiet(20);
    void'(fbm_stash_settle());
    fbm_stash_counts(now_counts[0], now_counts[1], now_counts[2], now_counts[3], now_counts[4]);
    want = '{offers, accepts, declines, drops};
    for (int idx = 0; idx < 4; idx++) begin
      reg_read(RegPerf0 + 4 * (PerfStashOffer + idx), value);
      if (value != 32'(want[idx])) begin
        tb_fail($sformatf("%s: PERF%0d reads %0d, expected %0d", what, PerfStashOffer + idx, value, want[idx]));
      end
      if (now_counts[idx] - model_mark[idx] != want[idx]) begin
        tb_fail($sformatf("%s: the reference model counted %0d %s, expected %0d", what, now_counts[idx] - model_mark[idx],
                          idx == 0 ? "offers" : idx == 1 ? "accepts" : idx == 2 ? "declines" : "drops", want[idx]));
      end
    end
    if (now_counts[4] - model_mark[4] != accepts) begin
      tb_fail($sformatf("%s: %0d stash grants for %0d accepts", what, now_counts[4] - model_mark[4], accepts));
    end
    if (env.fabric.stash_offers_out - offers_mark != offers) begin
      tb_fail($sformatf("%s: %0d offers on SNP out, expected %0d", what, env.fabric.stash_offers_out - offers_mark, offers));
    end
  endtask

  function int unsigned writes_since();
    return env.mem.writes_done - writes_mark;
  endfunction

  function int unsigned snoops_total_since();
    int unsigned total = 0;
    foreach (opcode_mark[op]) total += env.fabric.snoops[op] - opcode_mark[op];
    return total;
  endfunction

  function void expect_writes(string what, int unsigned want);
    if (writes_since() != want) tb_fail($sformatf("%s: %0d memory writes, expected %0d", what, writes_since(), want));
  endfunction

  function bit unique_grant(stash_kind_e kind);
    return kind != KIND_ONCE_SHARED;
  endfunction

  function bit is_write(stash_kind_e kind);
    return kind inside {KIND_WRITE_FULL, KIND_WRITE_PTL};
  endfunction

  function line_be_t partial_be(int unsigned round);
    case (round % 4)
      0: return 64'h00ff_0f0f_f000_0001;
      1: return 64'h0000_0000_ffff_fff0;
      2: return 64'h8000_0000_0000_0000;
      default: return {fb_rand::next(), fb_rand::next()} | 64'h1;
    endcase
  endfunction

  function bit send_stash(stash_kind_e kind, int from, line_t line, int to, line_data_t value = '0,
                          line_be_t be = '1);
    case (kind)
      KIND_WRITE_FULL: return env.agents[from].write_stash(line, 1'b1, value, '1, to);
      KIND_WRITE_PTL: return env.agents[from].write_stash(line, 1'b0, value, be, to);
      KIND_ONCE_SHARED: return env.agents[from].stash_once(line, 1'b0, to);
      default: return env.agents[from].stash_once(line, 1'b1, to);
    endcase
  endfunction

  task automatic do_stash(stash_kind_e kind, int from, line_t line, int to, line_data_t value = '0, line_be_t be = '1);
    if (!send_stash(kind, from, line, to, value, be)) begin
      tb_fail($sformatf("agent %0d could not send %s to line 0x%0h", from, kind.name(), line));
    end
    env.wait_quiet(20);
  endtask

  function void answer_mode(int agent, bit accept);
    env.agents[agent].stash_always_accept = accept;
    env.agents[agent].stash_always_decline = !accept;
  endfunction

  function void answer_free(int agent);
    env.agents[agent].stash_always_accept = 1'b0;
    env.agents[agent].stash_always_decline = 1'b0;
  endfunction

  function int unsigned offers_to(int agent, line_t line);
    return env.agents[agent].offers_of.exists(line) ? env.agents[agent].offers_of[line] : 0;
  endfunction

  function void expect_offer(string what, int agent, line_t line, int unsigned count, snp_op_e opcode);
    if (offers_to(agent, line) != count) begin
      tb_fail($sformatf("%s: agent %0d got %0d offers of line 0x%0h, expected %0d", what, agent, offers_to(agent, line),
                        line, count));
    end
    if (count != 0 && env.agents[agent].last_offer_op[line] != opcode) begin
      tb_fail($sformatf("%s: offer opcode %s, expected %s", what, env.agents[agent].last_offer_op[line].name(),
                        opcode.name()));
    end
  endfunction

  task automatic wait_offer(int agent, line_t line, string what);
    longint unsigned limit = now + 5000;
    while (offers_to(agent, line) == 0) begin
      if (now > limit) tb_fail($sformatf("%s: agent %0d got no offer of line 0x%0h within 5000 cycles", what, agent, line));
      env.cycles(1);
    end
  endtask

  function void expect_stash_grant(string what, int agent, line_t line, line_state_e want);
    if (!env.agents[agent].last_stash_state.exists(line) || env.agents[agent].last_stash_state[line] != want) begin
      tb_fail($sformatf("%s: agent %0d line 0x%0h stash grant %s, expected %s", what, agent, line,
                        env.agents[agent].last_stash_state.exists(line) ?
                        env.agents[agent].last_stash_state[line].name() : "none", want.name()));
    end
    expect_state(agent, line, want);
  endfunction

  function void expect_no_stash_grant(string what, int agent, line_t line);
    if (env.agents[agent].last_stash_state.exists(line)) begin
      tb_fail($sformatf("%s: agent %0d line 0x%0h got a stash grant", what, agent, line));
    end
  endfunction

  // The agents of the test that hold the line now
  function void holders_of(line_t line, ref int holders[$]);
    holders.delete();
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      if (env.agents[agent].holds(line)) holders.push_back(agent);
    end
  endfunction

  function bit any_dirty(line_t line);
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      if (env.agents[agent].state_of(line) inside {ST_M, ST_O}) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic set_stash_enable(logic [63:0] mask);
    reg_write(RegCfgStash0, mask[31:0]);
    reg_write(RegCfgStash1, mask[63:32]);
    commit_and_wait(200, "stash enable");
    fbm_set_stash_enable(longint'(IsLarge ? mask : {48'h0, mask[15:0]}));
  endtask

  task automatic bring_online(int agent);
    reg_write(RegCfgOnline0, '1);
    if (IsLarge) reg_write(RegCfgOnline1, '1);
    commit_and_wait(200, $sformatf("agent %0d online", agent));
    fbm_set_online(agent, 1);
  endtask

  // Every coarse holder reads the line, so the fifth sharer overflows the pointers
  task automatic make_entry(entry_e entry, line_t line);
    case (entry)
      ENTRY_SC: begin
        request(holder_a, REQ_READ_SHARED, line);
        request(holder_b, REQ_READ_SHARED, line);
      end
      ENTRY_SD: begin
        make_dirty(holder_a, line);
        request(holder_b, REQ_READ_SHARED, line);
        expect_state(holder_a, line, ST_O);
      end
      ENTRY_UX_CLEAN: request(holder_a, REQ_READ_SHARED, line);
      ENTRY_UX_DIRTY: make_dirty(holder_a, line);
      ENTRY_SC_TARGET: begin
        request(holder_a, REQ_READ_SHARED, line);
        request(target, REQ_READ_SHARED, line);
      end
      ENTRY_UX_TARGET: make_dirty(target, line);
      ENTRY_COARSE: foreach (coarse_holders[idx]) request(coarse_holders[idx], REQ_READ_SHARED, line);
      default: ;
    endcase
  endtask

  // REGISTERS
  task automatic stash_regs();
    logic [ApbDataW-1:0] all0 = IsLarge ? 32'hffff_ffff : 32'h0000_ffff;
    logic [ApbDataW-1:0] all1 = IsLarge ? 32'hffff_ffff : 32'h0;
    bit err;
    logic [ApbDataW-1:0] value;
    start();

    expect_reg(RegId, '1, IdValue, "ID");
    expect_reg(RegCfgStash0, '1, all0, "CFG_STASH_ENABLE0 after reset");
    expect_reg(RegCfgStash1, '1, all1, "CFG_STASH_ENABLE1 after reset");
    expect_reg(RegActStash0, '1, all0, "ACT_STASH_ENABLE0 after reset");
    expect_reg(RegActStash1, '1, all1, "ACT_STASH_ENABLE1 after reset");
    for (int unsigned idx = PerfStashOffer; idx <= PerfStashDrop; idx++) begin
      expect_reg(RegPerf0 + 4 * idx, '1, '0, $sformatf("PERF%0d after reset", idx));
    end

    // Shadow first, active only at the commit
    reg_write(RegCfgStash0, 32'h5a5a_a5a5);
    reg_write(RegCfgStash1, 32'h0f0f_f0f0);
    expect_reg(RegCfgStash0, '1, 32'h5a5a_a5a5 & all0, "CFG_STASH_ENABLE0 after a write");
    expect_reg(RegCfgStash1, '1, 32'h0f0f_f0f0 & all1, "CFG_STASH_ENABLE1 after a write");
    expect_reg(RegActStash0, '1, all0, "ACT_STASH_ENABLE0 before the commit");
    commit_and_wait(200, "stash enable commit");
    expect_reg(RegActStash0, '1, 32'h5a5a_a5a5 & all0, "ACT_STASH_ENABLE0 after the commit");
    expect_reg(RegActStash1, '1, 32'h0f0f_f0f0 & all1, "ACT_STASH_ENABLE1 after the commit");

    // Read-only copies. In the Small build the register notes let ACT_STASH_ENABLE1 ignore writes without an error,
    // so only the Large build checks the error there.
    env.apb.write(RegActStash0, 32'h0, err);
    expect_true(err, "write to ACT_STASH_ENABLE0 did not answer PSLVERR");
    env.apb.write(RegActStash1, 32'h0, err);
    if (IsLarge) expect_true(err, "write to ACT_STASH_ENABLE1 did not answer PSLVERR");
    expect_reg(RegActStash1, '1, 32'h0f0f_f0f0 & all1, "ACT_STASH_ENABLE1 after a write");

    // Every agent enabled again, also one that is offline
    reg_write(RegCfgStash0, '1);
    reg_write(RegCfgStash1, '1);
    reg_write(RegCfgOnline0, ~32'h8);
    commit_expect(1'b1, "stash enables with agent 3 going offline");
    fbm_set_online(3, 0);
    begin
      longint unsigned cycles;
      wait_commit(30000, "agent 3 offline", cycles);
    end
    expect_reg(RegActStash0, '1, all0, "ACT_STASH_ENABLE0 with agent 3 offline");
    bring_online(3);

    // Counters clear on a write
    do_stash(KIND_ONCE_SHARED, requester, make_line(5000, 900), requester);
    reg_read(RegPerf0 + 4 * PerfStashDrop, value);
    expect_true(value == 1, $sformatf("PERF21 reads %0d after one dropped stash", value));
    reg_write(RegPerf0 + 4 * PerfStashDrop, 32'h55);
    expect_reg(RegPerf0 + 4 * PerfStashDrop, '1, '0, "PERF21 after a write");
    env.flush_and_check();
  endtask

  // ENTRY STATES
  // Each stash kind meets every entry state, once accepted and once declined, then an entry that turns SA while
  // the stash waits in its chain, and a tag-lost set
  task automatic states(stash_kind_e kind);
    entry_e entries[$] = '{ENTRY_MISS, ENTRY_SC, ENTRY_SD, ENTRY_UX_CLEAN, ENTRY_UX_DIRTY};
    int round = 0;
    start();
    calibrate();
    clear_errors();
    if (is_write(kind)) begin
      entries.push_back(ENTRY_SC_TARGET);
      entries.push_back(ENTRY_UX_TARGET);
    end
    if (IsLarge) entries.push_back(ENTRY_COARSE);

    foreach (entries[idx]) begin
      for (int accept = 1; accept >= 0; accept--) begin
        one_state(kind, entries[idx], accept[0], round);
        round++;
      end
    end
    for (int accept = 1; accept >= 0; accept--) begin
      sa_chain(kind, accept[0], round);
      round++;
    end
    tag_lost_drop(kind, round, 0);
    env.flush_and_check();
  endtask

  task automatic one_state(stash_kind_e kind, entry_e entry, bit accept, int round);
    line_t line = make_line(6000 + round + 100 * int'(kind), 40 + round + 32 * int'(kind));
    int to = entry == ENTRY_COARSE ? coarse_target : target;
    int holders[$];
    int snooped[$];
    int owner = -1;
    int unsigned dirty_data;
    line_state_e want_grant;
    bit entry_is_hit = entry != ENTRY_MISS;
    string what = $sformatf("%s on %s, %s", kind.name(), entry.name(), accept ? "accepted" : "declined");
    line_data_t value = pattern(1000 + round);
    line_be_t be = partial_be(round);

    make_entry(entry, line);
    holders_of(line, holders);
    foreach (holders[idx]) begin
      if (env.agents[holders[idx]].state_of(line) inside {ST_M, ST_O, ST_E}) owner = holders[idx];
    end
    answer_mode(to, accept);
    stash_mark();
    do_stash(kind, requester, line, to, value, be);

    // Snoops of the first pass, then the offer
    if (unique_grant(kind)) begin
      if (entry == ENTRY_COARSE) begin
        foreach (coarse_holders[idx]) begin
          for (int member = 0; member < 4; member++) snooped.push_back(coarse_holders[idx] / 4 * 4 + member);
        end
      end else begin
        snooped = holders;
      end
      expect_true(snoops_since(SNP_UNIQUE) == snooped.size(),
                  $sformatf("%s: %0d SnpUnique, expected %0d", what, snoops_since(SNP_UNIQUE), snooped.size()));
      dirty_data = any_dirty_before(entry);
    end else begin
      if (entry inside {ENTRY_SD, ENTRY_UX_CLEAN, ENTRY_UX_DIRTY}) snooped.push_back(owner);
      expect_true(snoops_since(SNP_SHARED) == snooped.size(),
                  $sformatf("%s: %0d SnpShared, expected %0d", what, snoops_since(SNP_SHARED), snooped.size()));
      dirty_data = entry inside {ENTRY_SD, ENTRY_UX_DIRTY};
    end
    expect_true(snoops_total_since() == snooped.size() + 1,
                $sformatf("%s: %0d snoops, expected %0d and the offer", what, snoops_total_since(), snooped.size()));
    foreach (snooped[idx]) begin
      int unsigned want = snooped[idx] == to ? 2 : 1;
      expect_true(snoops_to_since(snooped[idx]) == want,
                  $sformatf("%s: agent %0d got %0d snoops, expected %0d", what, snooped[idx],
                            snoops_to_since(snooped[idx]), want));
    end
    expect_offer(what, to, line, 1, kind == KIND_ONCE_SHARED ? SNP_STASH_SHARED : SNP_STASH_UNIQUE);
    expect_stash_counts(what, 1, accept, !accept, 0);

    // Grant and the holders left
    if (is_write(kind)) want_grant = ST_M;
    else if (kind == KIND_ONCE_UNIQUE || !entry_is_hit) want_grant = ST_E;
    else want_grant = ST_S;
    if (accept) expect_stash_grant(what, to, line, want_grant);
    else expect_no_stash_grant(what, to, line);
    foreach (holders[idx]) begin
      if (holders[idx] == to && accept) continue;
      expect_state(holders[idx], line, unique_grant(kind) ? ST_I : ST_S);
    end

    // Dirty snoop data is written for an accepted write stash, whose own line is not. A declined one is written as
    // the plain write, one merged line over any snoop data.
    if (is_write(kind) && !accept) expect_writes(what, 1);
    else expect_writes(what, dirty_data);
    if (kind == KIND_WRITE_FULL) expect_true(env.mem.ar_count == reads_mark, {what, ": a WriteUniqueFull stash read memory"});

    // The entry left behind decides how the next reader is served
    request(reader, REQ_READ_SHARED, line);
    if (kind != KIND_ONCE_SHARED || !entry_is_hit) begin
      if (accept) expect_grant(reader, line, ST_S, 1'b1);
      else expect_grant(reader, line, ST_E, 1'b0);
    end else begin
      expect_grant(reader, line, ST_S, 1'b0);
    end
    answer_free(to);
  endtask

  // Dirty snoop data that the unique snoops of the first pass bring in
  function int unsigned any_dirty_before(entry_e entry);
    return entry inside {ENTRY_SD, ENTRY_UX_DIRTY, ENTRY_UX_TARGET};
  endfunction

  // The entry turns SA while an earlier read holds it, so the stash waits for the broadcast and then misses
  task automatic sa_chain(stash_kind_e kind, bit accept, int round);
    line_t line = make_line(6500 + round + 100 * int'(kind), 1100 + round + 32 * int'(kind));
    line_t other = make_line(6600 + round + 100 * int'(kind), 1100 + round + 32 * int'(kind));
    string what = $sformatf("%s behind an entry turned SA, %s", kind.name(), accept ? "accepted" : "declined");
    int way;

    make_dirty(holder_a, line);
    find_way(line, way);
    answer_mode(target, accept);
    clear_errors();
    stash_mark();
    env.agents[holder_a].snoop_delay = 600;
    void'(env.agents[holder_b].read_shared(line));
    env.cycles(100);
    sf_flip(line, way, body_bits[0], body_bits[1]);
    if (!send_stash(kind, requester, line, target, pattern(1200 + round), partial_be(round))) tb_fail({what, ": not sent"});
    env.cycles(10);
    request(neighbour, REQ_READ_SHARED, other);
    env.wait_agent(holder_b);
    env.agents[holder_a].snoop_delay = 0;
    env.wait_quiet(50);

    expect_error(ErrEccBodyUncorr, what);
    expect_true(snoops_since(SNP_CLEAN_INVALID) >= knobs.agents,
                $sformatf("%s: %0d SnpCleanInvalid, expected a broadcast", what, snoops_since(SNP_CLEAN_INVALID)));
    expect_offer(what, target, line, 1, kind == KIND_ONCE_SHARED ? SNP_STASH_SHARED : SNP_STASH_UNIQUE);
    expect_stash_counts(what, 1, accept, !accept, 0);
    if (accept) expect_stash_grant(what, target, line, is_write(kind) ? ST_M : ST_E);
    expect_state(holder_a, line, ST_I);
    expect_state(holder_b, line, ST_I);
    request(reader, REQ_READ_SHARED, line);
    expect_grant(reader, line, accept ? ST_S : ST_E, accept);
    answer_free(target);
    clear_errors();
  endtask

  // A stash in a tag-lost set is dropped. The set is lost before the stash (mode 0) or by the stash's own read
  // (mode 1). A write stash is then served as the plain write, broadcast included, and a StashOnce gets RSP_COMP
  // with no snoop.
  task automatic tag_lost_drop(stash_kind_e kind, int round, int mode);
    line_t line = make_line(6800 + round + 100 * int'(kind), 1300 + round + 32 * int'(kind) + 8 * mode);
    line_t other = make_line(6900 + round + 100 * int'(kind), 1300 + round + 32 * int'(kind) + 8 * mode);
    string what = $sformatf("%s in a tag-lost set (%s)", kind.name(), mode == 0 ? "older mark" : "own read");
    int way;

    clear_errors();
    if (mode == 0) begin
      make_dirty(holder_a, line);
      find_way(line, way);
      sf_flip(line, way, tag_offset + 4, tag_offset + 9);
      request(neighbour, REQ_READ_SHARED, other);
    end else begin
      make_dirty(holder_a, other);
      find_way(other, way);
      sf_flip(other, way, tag_offset + 3, tag_offset + 12);
    end
    answer_mode(target, 1'b1);
    stash_mark();
    do_stash(kind, requester, line, target, pattern(1300 + round), partial_be(round));

    expect_error(ErrEccTagUncorr, what);
    expect_offer(what, target, line, 0, SNP_STASH_UNIQUE);
    expect_stash_counts(what, 0, 0, 0, 1);
    if (is_write(kind)) begin
      expect_true(snoops_since(SNP_CLEAN_INVALID) >= knobs.agents,
                  $sformatf("%s: %0d SnpCleanInvalid, expected the broadcast of the plain write", what,
                            snoops_since(SNP_CLEAN_INVALID)));
      if (mode == 0) expect_state(holder_a, line, ST_I);
    end else begin
      expect_true(snoops_total_since() == 0, $sformatf("%s: a dropped StashOnce sent %0d snoops", what,
                                                       snoops_total_since()));
      if (mode == 0) expect_state(holder_a, line, ST_M);
    end
    request(reader, REQ_READ_SHARED, line);
    expect_grant(reader, line, ST_E, 1'b0);
    answer_free(target);
    clear_errors();
  endtask

  // DROPS
  // The target is the requester, on a miss and over a dirty owner. A StashOnce then changes nothing, not even a
  // monitor, and a write stash is the plain write.
  task automatic drop_requester();
    start();
    for (int kind_idx = 0; kind_idx < 4; kind_idx++) begin
      stash_kind_e kind = stash_kind_e'(kind_idx);
      for (int hit = 0; hit < 2; hit++) begin
        line_t line = make_line(7000 + 2 * kind_idx + hit, 200 + 2 * kind_idx + hit);
        string what = $sformatf("%s to its own requester, %s", kind.name(), hit ? "over a dirty owner" : "on a miss");
        int fails_before = env.agents[neighbour].excl_fail;

        // An armed monitor of an agent that no longer holds the line
        do_request(neighbour, REQ_READ_EXCL, line);
        request(neighbour, REQ_EVICT_CLEAN, line);
        if (hit) make_dirty(holder_a, line);
        stash_mark();
        do_stash(kind, requester, line, requester, pattern(1400 + kind_idx), partial_be(kind_idx));
        expect_stash_counts(what, 0, 0, 0, 1);
        expect_no_stash_grant(what, requester, line);
        if (is_write(kind)) begin
          expect_true(snoops_since(SNP_UNIQUE) == hit, {what, ": the plain write did not snoop the owner"});
          if (hit) expect_state(holder_a, line, ST_I);
        end else begin
          expect_true(snoops_total_since() == 0, $sformatf("%s: %0d snoops", what, snoops_total_since()));
          if (hit) expect_state(holder_a, line, ST_M);
          expect_writes(what, 0);
        end
        do_request(neighbour, REQ_STORE_EXCL, line);
        if (is_write(kind) || hit) begin
          expect_true(env.agents[neighbour].excl_fail == fails_before + 1, {what, ": StoreExcl succeeded"});
        end else begin
          expect_true(env.agents[neighbour].excl_fail == fails_before, {what, ": a dropped StashOnce cleared a monitor"});
        end
        if (env.agents[neighbour].holds(line)) request(neighbour, REQ_EVICT_DIRTY, line);
      end
    end
    env.flush_and_check();
  endtask

  // The target's offline operation has completed
  task automatic drop_offline();
    longint unsigned cycles;
    start();
    answer_mode(target, 1'b1);
    go_offline(target);
    wait_commit(30000, "target offline", cycles);
    stash_mark();
    for (int kind_idx = 0; kind_idx < 4; kind_idx++) begin
      line_t line = make_line(7100 + kind_idx, 220 + kind_idx);
      do_stash(stash_kind_e'(kind_idx), requester, line, target, pattern(1500 + kind_idx), partial_be(kind_idx));
      expect_no_stash_grant("stash to an offline target", target, line);
    end
    expect_stash_counts("stashes to an offline target", 0, 0, 0, 4);
    expect_true(env.fabric.snp_to[target] == target_mark[target], "an offline target was snooped");

    // Back online, the target is offered the line again
    bring_online(target);
    stash_mark();
    do_stash(KIND_WRITE_FULL, requester, make_line(7110, 230), target, pattern(1510));
    expect_stash_counts("stash after the target came back", 1, 1, 0, 0);
    env.flush_and_check();
  endtask

  // The target's offline operation is still running, held by its slow answer to the sweep's snoop
  task automatic drop_going_offline();
    line_t held = make_line(7200, 240);
    logic [ApbDataW-1:0] status;
    longint unsigned cycles;
    start();
    make_dirty(target, held);
    env.agents[target].snoop_delay = 4000;
    answer_mode(target, 1'b1);
    stash_mark();
    go_offline(target);
    env.cycles(100);
    for (int kind_idx = 0; kind_idx < 4; kind_idx++) begin
      line_t line = make_line(7210 + kind_idx, 250 + kind_idx);
      if (!send_stash(stash_kind_e'(kind_idx), requester, line, target, pattern(1600 + kind_idx), partial_be(kind_idx))) begin
        tb_fail("stash not sent");
      end
    end
    env.wait_agent(requester);
    env.cycles(100);
    reg_read(RegStatus, status);
    expect_true(status[StBusy] && status[StAgentPending],
                $sformatf("STATUS 0x%08h: the offline operation ended before the stashes were served", status));
    wait_commit(30000, "target offline", cycles);
    env.agents[target].snoop_delay = 0;
    expect_stash_counts("stashes to a target being taken offline", 0, 0, 0, 4);
    expect_state(target, held, ST_I);
    bring_online(target);
    env.flush_and_check();
  endtask

  // The target's stash enable bit is clear
  task automatic drop_disabled();
    logic [63:0] mask = '1;
    start();
    answer_mode(target, 1'b1);
    answer_mode(reader, 1'b1);
    mask[target] = 1'b0;
    set_stash_enable(mask);
    expect_reg(RegActStash0, '1, IsLarge ? ~(32'h1 << target) : 32'h0000_ffff & ~(32'h1 << target),
               "ACT_STASH_ENABLE0 with the target disabled");
    stash_mark();
    for (int kind_idx = 0; kind_idx < 4; kind_idx++) begin
      do_stash(stash_kind_e'(kind_idx), requester, make_line(7300 + kind_idx, 260 + kind_idx), target,
               pattern(1700 + kind_idx), partial_be(kind_idx));
    end
    expect_stash_counts("stashes to a disabled target", 0, 0, 0, 4);
    stash_mark();
    do_stash(KIND_WRITE_FULL, requester, make_line(7310, 270), reader, pattern(1710));
    expect_stash_counts("stash to an enabled agent beside a disabled one", 1, 1, 0, 0);

    set_stash_enable('1);
    stash_mark();
    do_stash(KIND_ONCE_UNIQUE, requester, make_line(7320, 271), target);
    expect_stash_counts("stash after the target was enabled again", 1, 1, 0, 0);
    env.flush_and_check();
  endtask

  // The stash's own entry turns SA while its first-pass snoop is out, so the offer pass drops it
  task automatic drop_sa();
    start();
    calibrate();
    answer_mode(target, 1'b1);
    for (int kind_idx = 0; kind_idx < 4; kind_idx++) begin
      stash_kind_e kind = stash_kind_e'(kind_idx);
      line_t line = make_line(7400 + kind_idx, 280 + 2 * kind_idx);
      line_t other = make_line(7410 + kind_idx, 280 + 2 * kind_idx);
      string what = $sformatf("%s on an entry turned SA", kind.name());
      int way;

      make_dirty(holder_a, line);
      find_way(line, way);
      clear_errors();
      stash_mark();
      env.agents[holder_a].snoop_delay = 600;
      if (!send_stash(kind, requester, line, target, pattern(1800 + kind_idx), partial_be(kind_idx))) tb_fail(what);
      env.cycles(100);
      sf_flip(line, way, body_bits[0], body_bits[1]);
      request(neighbour, REQ_READ_SHARED, other);
      env.wait_quiet(50);
      env.agents[holder_a].snoop_delay = 0;

      expect_error(ErrEccBodyUncorr, what);
      expect_stash_counts(what, 0, 0, 0, 1);
      expect_no_stash_grant(what, target, line);
      expect_true(snoops_since(SNP_CLEAN_INVALID) >= knobs.agents, {what, ": no broadcast after the stash"});
      expect_state(holder_a, line, ST_I);
      request(reader, REQ_READ_SHARED, line);
      expect_grant(reader, line, ST_E, 1'b0);
    end
    env.flush_and_check();
  endtask

  // Older mark and own read for every kind, then the offer pass of a stash whose own way loses its tag
  task automatic drop_tag_lost();
    start();
    calibrate();
    for (int kind_idx = 0; kind_idx < 4; kind_idx++) begin
      tag_lost_drop(stash_kind_e'(kind_idx), 20 + kind_idx, 0);
      tag_lost_drop(stash_kind_e'(kind_idx), 20 + kind_idx, 1);
    end
    for (int kind_idx = 0; kind_idx < 4; kind_idx++) begin
      stash_kind_e kind = stash_kind_e'(kind_idx);
      line_t line = make_line(7500 + kind_idx, 1700 + 2 * kind_idx);
      line_t other = make_line(7510 + kind_idx, 1700 + 2 * kind_idx);
      string what = $sformatf("%s whose way loses its tag before the offer pass", kind.name());
      int way;

      make_dirty(holder_a, line);
      find_way(line, way);
      answer_mode(target, 1'b1);
      clear_errors();
      stash_mark();
      env.agents[holder_a].snoop_delay = 600;
      if (!send_stash(kind, requester, line, target, pattern(1900 + kind_idx), partial_be(kind_idx))) tb_fail(what);
      env.cycles(100);
      sf_flip(line, way, tag_offset + 5, tag_offset + 14);
      request(neighbour, REQ_READ_SHARED, other);
      env.wait_quiet(50);
      env.agents[holder_a].snoop_delay = 0;

      expect_error(ErrEccTagUncorr, what);
      expect_stash_counts(what, 0, 0, 0, 1);
      expect_no_stash_grant(what, target, line);
      request(reader, REQ_READ_SHARED, line);
      expect_grant(reader, line, ST_E, 1'b0);
      clear_errors();
    end
    env.flush_and_check();
  endtask

  // A StashOnce whose entry names the target precisely
  task automatic drop_named();
    entry_e named[4] = '{ENTRY_SC_TARGET, ENTRY_UX_TARGET, ENTRY_SD, ENTRY_SD};
    start();
    answer_mode(target, 1'b1);
    for (int unique_kind = 0; unique_kind < 2; unique_kind++) begin
      foreach (named[idx]) begin
        stash_kind_e kind = unique_kind ? KIND_ONCE_UNIQUE : KIND_ONCE_SHARED;
        line_t line = make_line(7600 + 4 * unique_kind + idx, 300 + 4 * unique_kind + idx);
        string what = $sformatf("%s naming a target that the entry names (case %0d)", kind.name(), idx);
        line_state_e held_before;
        int holders[$];

        // In the SD cases the target is the owner, then a sharer
        if (named[idx] == ENTRY_SD && idx == 2) begin
          make_dirty(target, line);
          request(holder_b, REQ_READ_SHARED, line);
        end else if (named[idx] == ENTRY_SD) begin
          make_dirty(holder_a, line);
          request(target, REQ_READ_SHARED, line);
        end else begin
          make_entry(named[idx], line);
        end
        held_before = env.agents[target].state_of(line);
        holders_of(line, holders);
        stash_mark();
        do_stash(kind, requester, line, target);
        expect_stash_counts(what, 0, 0, 0, 1);
        expect_true(snoops_total_since() == 0, $sformatf("%s: %0d snoops", what, snoops_total_since()));
        expect_state(target, line, held_before);
        expect_writes(what, 0);
      end
    end
    env.flush_and_check();
  endtask

  // MALFORMED STASH FIELDS
  task automatic malformed();
    req_op_e others[5] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_CLEAN_INVALID, REQ_CLEAN_SHARED};
    int unsigned errors;
    line_t line;
    start();
    clear_errors();

    // The stash flag on an opcode that cannot carry it
    foreach (others[idx]) begin
      line = make_line(7700 + idx, 320 + idx);
      errors = env.agents[requester].errors;
      if (!env.agents[requester].issue(others[idx], line, 0, ATOMIC_ADD, 1'b0, 1'b1, target)) tb_fail("not sent");
      env.wait_agent(requester);
      expect_true(env.agents[requester].errors == errors + 1, $sformatf("%s with stash set was not refused",
                                                                         others[idx].name()));
      expect_error(ErrReqMalformed, $sformatf("%s with stash set", others[idx].name()), requester);
      clear_errors();
    end

    // A StashOnce without the flag
    for (int idx = 0; idx < 2; idx++) begin
      line = make_line(7710 + idx, 330 + idx);
      errors = env.agents[requester].errors;
      if (!env.agents[requester].issue(idx ? REQ_STASH_ONCE_UNIQUE : REQ_STASH_ONCE_SHARED, line, 0, ATOMIC_ADD, 1'b0,
                                       1'b0, target)) tb_fail("not sent");
      env.wait_agent(requester);
      expect_true(env.agents[requester].errors == errors + 1, "StashOnce with stash clear was not refused");
      expect_error(ErrReqMalformed, "StashOnce with stash clear", requester);
      clear_errors();
    end

    // A target outside the build, also from an agent that is offline
    if (!IsLarge) begin
      for (int kind_idx = 0; kind_idx < 4; kind_idx++) begin
        line = make_line(7720 + kind_idx, 340 + kind_idx);
        errors = env.agents[requester].errors;
        if (!send_stash(stash_kind_e'(kind_idx), requester, line, 16 + 15 * kind_idx, pattern(2000), '1)) tb_fail("not sent");
        env.wait_agent(requester);
        expect_true(env.agents[requester].errors == errors + 1,
                    $sformatf("%s to agent %0d was not refused", stash_kind_e'(kind_idx), 16 + 15 * kind_idx));
        expect_error(ErrReqMalformed, "stash target outside the build", requester);
        clear_errors();
      end
      go_offline(neighbour);
      errors = env.agents[neighbour].errors;
      void'(send_stash(KIND_ONCE_UNIQUE, neighbour, make_line(7730, 350), 40));
      env.wait_agent(neighbour);
      expect_true(env.agents[neighbour].errors == errors + 1, "malformed stash of an offline agent was not refused");
      expect_error(ErrReqMalformed, "malformed stash of an offline agent", neighbour);
      begin
        longint unsigned cycles;
        wait_commit(30000, "agent offline", cycles);
      end
      bring_online(neighbour);
      clear_errors();
    end else begin
      $display("INFO: every 6-bit stash target is an agent of the Large build, so only the Small build can send one outside");
    end

    // The target is ignored when the flag is clear
    answer_mode(target, 1'b1);
    stash_mark();
    line = make_line(7740, 360);
    if (!env.agents[requester].issue(REQ_WRITE_UNIQUE_FULL, line, 0, ATOMIC_ADD, 1'b0, 1'b0, 63)) tb_fail("not sent");
    env.agents[requester].pending[env.agents[requester].line_txn[line]].wdata = pattern(2010);
    env.agents[requester].pending[env.agents[requester].line_txn[line]].wbe = '1;
    env.wait_quiet(20);
    expect_stash_counts("plain write with a target and stash clear", 0, 0, 0, 0);
    expect_no_error("plain write with a target and stash clear");
    request(reader, REQ_READ_SHARED, line);
    env.flush_and_check();
  endtask

  // REVIEW CASES
  // A StashOnceShared miss grants E and is recorded as a ReadShared miss would be: the target may write silently,
  // a later reader and the target's EvictDirty must find its dirty data, and another agent's monitor is gone.
  task automatic once_shared_miss();
    int other = holder_b;
    start();
    answer_mode(target, 1'b1);
    for (int round = 0; round < 3; round++) begin
      line_t line = make_line(7800 + round, 380 + round);
      string what = $sformatf("StashOnce%s miss, round %0d", round == 2 ? "Unique" : "Shared", round);
      int fails_before = env.agents[other].excl_fail;

      do_request(other, REQ_READ_EXCL, line);
      request(other, REQ_EVICT_CLEAN, line);
      stash_mark();
      do_stash(round == 2 ? KIND_ONCE_UNIQUE : KIND_ONCE_SHARED, requester, line, target);
      expect_stash_counts(what, 1, 1, 0, 0);
      expect_stash_grant(what, target, line, ST_E);
      expect_true(env.agents[target].store(line), {what, ": the target could not write"});
      expect_writes(what, 0);

      do_request(other, REQ_STORE_EXCL, line);
      expect_true(env.agents[other].excl_fail == fails_before + 1, {what, ": StoreExcl succeeded after the stash"});
      if (round == 1) begin
        // The target evicts its silent write at once, and the home must ask for the data
        stash_mark();
        request(target, REQ_EVICT_DIRTY, line);
        env.wait_quiet(20);
        expect_writes({what, ": EvictDirty of the silent write"}, 1);
      end else begin
        request(other, REQ_READ_SHARED, line);
        expect_grant(other, line, ST_S, 1'b1);
        expect_state(target, line, ST_O);
        request(target, REQ_EVICT_DIRTY, line);
      end
      request(reader, REQ_READ_SHARED, line);
    end
    env.flush_and_check();
  endtask

  // The target goes offline between the stash's admission and its first pass (rounds 0 and 1), and after it
  // (round 2)
  task automatic target_offline();
    longint unsigned cycles;
    start();
    answer_mode(target, 1'b1);

    // Round 0: the chain head is a ReadOnce miss on slow memory, which holds no way, so the sweep passes the set
    // and the offline operation completes while the stash still waits
    begin
      line_t line = make_line(7900, 400);
      knobs.mem_lat_min = 8000;
      knobs.mem_lat_max = 8000;
      env.idle_exempt = 10000;
      stash_mark();
      void'(env.agents[reader].read_once(line));
      env.cycles(30);
      knobs.mem_lat_min = 100;
      knobs.mem_lat_max = 100;
      if (!send_stash(KIND_WRITE_FULL, requester, line, target, pattern(2100))) tb_fail("stash not sent");
      env.cycles(30);
      go_offline(target);
      wait_commit(30000, "target offline behind a slow ReadOnce", cycles);
      expect_true(env.agents[reader].busy(), "the ReadOnce finished before the offline operation, so round 0 proves nothing");
      env.wait_quiet(20);
      env.idle_exempt = 0;
      expect_stash_counts("write stash whose target went offline before its first pass", 0, 0, 0, 1);
      expect_no_stash_grant("round 0", target, line);
      expect_true(env.agents[target].state.num() == 0, "offline target holds lines");
      bring_online(target);
      request(holder_a, REQ_READ_SHARED, line);
      expect_grant(holder_a, line, ST_E, 1'b0);
    end

    // Round 1: the chain head is a ReadUnique whose CompAck comes late, so its way is busy at the sweep
    begin
      line_t line = make_line(7901, 401);
      stash_mark();
      env.agents[holder_b].comp_ack_delay = 3000;
      void'(env.agents[holder_b].read_unique(line));
      env.cycles(200);
      if (!send_stash(KIND_WRITE_FULL, requester, line, target, pattern(2101))) tb_fail("stash not sent");
      env.cycles(30);
      go_offline(target);
      wait_commit(30000, "target offline behind a late CompAck", cycles);
      env.agents[holder_b].comp_ack_delay = 0;
      env.wait_quiet(20);
      expect_stash_counts("write stash behind a late CompAck while its target went offline", 0, 0, 0, 1);
      expect_no_stash_grant("round 1", target, line);
      expect_state(holder_b, line, ST_I);
      expect_true(env.agents[target].state.num() == 0, "offline target holds lines");
      bring_online(target);
      request(holder_a, REQ_READ_SHARED, line);
      expect_grant(holder_a, line, ST_E, 1'b0);
    end

    // Round 2: the offer is out when the commit comes, the target accepts late and the sweep then takes its copy
    begin
      line_t line = make_line(7902, 402);
      stash_mark();
      env.agents[target].stash_answer_delay = 1500;
      if (!send_stash(KIND_WRITE_FULL, requester, line, target, pattern(2102))) tb_fail("stash not sent");
      wait_offer(target, line, "round 2");
      go_offline(target);
      expect_not_done(1000, "offline while the target's accept is still out");
      wait_commit(30000, "target offline after the first pass", cycles);
      env.agents[target].stash_answer_delay = 0;
      env.wait_quiet(20);
      expect_stash_counts("write stash offered before its target went offline", 1, 1, 0, 0);
      expect_true(env.agents[target].last_stash_state.exists(line) && env.agents[target].last_stash_state[line] == ST_M,
                  "the target was not granted M");
      expect_true(env.agents[target].state.num() == 0, "the offline sweep left the target with the line");
      bring_online(target);
      request(holder_a, REQ_READ_SHARED, line);
      expect_grant(holder_a, line, ST_E, 1'b0);
    end
    env.flush_and_check();
  endtask

  // A WriteUniquePtl stash gathers the old line before its CompDBID and its offer, so the target gets the merged
  // line, on a miss from slow memory and over a dirty owner
  task automatic ptl_slow_read();
    start();
    for (int round = 0; round < 8; round++) begin
      line_t line = make_line(8000 + round, 420 + round);
      bit accept = round != 3 && round != 7;
      bit hit = round >= 4;
      int unsigned writes_before;
      longint unsigned sent_cycle;
      longint unsigned dbid_cycle = 0;
      string what = $sformatf("partial write stash round %0d (%s, %s)", round, hit ? "dirty owner" : "miss",
                              accept ? "accepted" : "declined");

      if (hit) make_dirty(holder_a, line);
      answer_mode(target, accept);
      stash_mark();
      writes_before = env.agents[requester].writes;
      sent_cycle = now;
      if (!send_stash(KIND_WRITE_PTL, requester, line, target, pattern(2200 + round), partial_be(round))) tb_fail(what);
      while (env.agents[requester].writes == writes_before) env.cycles(1);
      dbid_cycle = now;
      env.wait_quiet(20);
      if (!hit) begin
        expect_true(dbid_cycle - sent_cycle >= knobs.mem_lat_min,
                    $sformatf("%s: CompDBID %0d cycles after the request, before the old line could come from memory",
                              what, dbid_cycle - sent_cycle));
        expect_true(env.agents[target].last_offer_cycle - sent_cycle >= knobs.mem_lat_min,
                    $sformatf("%s: offer %0d cycles after the request, before the old line was in", what,
                              env.agents[target].last_offer_cycle - sent_cycle));
      end
      expect_stash_counts(what, 1, accept, !accept, 0);
      if (accept) expect_stash_grant(what, target, line, ST_M);
      expect_writes(what, accept ? hit : 1);
      request(reader, REQ_READ_SHARED, line);
    end
    env.flush_and_check();
  endtask

  // A read error on the old line drops a partial write stash, and the write goes to memory with its strobes. Snoop
  // data that replaces the failed read keeps the stash. A StashOnce passes the error to its target.
  task automatic ptl_read_error();
    start();
    answer_mode(target, 1'b1);
    clear_errors();

    begin
      line_t line = make_line(8100, 440);
      stash_mark();
      env.mem.rd_err_next = 1;
      do_stash(KIND_WRITE_PTL, requester, line, target, pattern(2300), partial_be(0));
      expect_stash_counts("partial write stash over a read error", 0, 0, 0, 1);
      expect_no_stash_grant("partial write stash over a read error", target, line);
      expect_writes("partial write stash over a read error", 1);
      expect_error(ErrAxiRead, "read error on the old line");
      request(reader, REQ_READ_SHARED, line);
      expect_grant(reader, line, ST_E, 1'b0);
      clear_errors();
    end

    begin
      line_t line = make_line(8101, 441);
      make_dirty(holder_a, line);
      stash_mark();
      env.mem.rd_err_next = 1;
      do_stash(KIND_WRITE_PTL, requester, line, target, pattern(2301), partial_be(1));
      env.mem.rd_err_next = 0;
      expect_stash_counts("partial write stash whose failed read snoop data replaced", 1, 1, 0, 0);
      expect_stash_grant("partial write stash over snoop data", target, line, ST_M);
      request(reader, REQ_READ_SHARED, line);
      clear_errors();
    end

    begin
      line_t line = make_line(8102, 442);
      stash_mark();
      env.mem.rd_err_next = 1;
      do_stash(KIND_ONCE_UNIQUE, requester, line, target);
      expect_stash_counts("StashOnceUnique over a read error", 1, 1, 0, 0);
      expect_stash_grant("StashOnceUnique over a read error", target, line, ST_E);
      expect_true(env.agents[target].last_stash_err[line], "the read error did not reach the target's data");
      request(target, REQ_EVICT_CLEAN, line);
      clear_errors();
    end
    env.flush_and_check();
  endtask

  // A coarse entry covers agents 8 to 11 and agent 8 holds S. A StashOnceShared to agent 8 is offered and
  // declined, and a later write must still snoop agents 9 to 11.
  task automatic coarse_decline();
    int sharers[5] = '{8, 9, 10, 11, 16};
    int writer = 30;
    if (!IsLarge) begin
      $display("INFO: the Small build has a precise sharer vector, so the coarse decline case does not apply");
      return;
    end
    start();
    for (int round = 0; round < 2; round++) begin
      line_t line = make_line(8200 + round, 460 + round);
      string what = $sformatf("coarse decline round %0d", round);
      foreach (sharers[idx]) request(sharers[idx], REQ_READ_SHARED, line);
      answer_free(8);
      stash_mark();
      do_stash(KIND_ONCE_SHARED, requester, line, 8);
      expect_offer(what, 8, line, 1, SNP_STASH_SHARED);
      expect_true(env.agents[8].stash_forced_declines != 0, {what, ": agent 8 holds the line and did not decline"});
      expect_stash_counts(what, 1, 0, 1, 0);
      expect_state(8, line, ST_S);

      snoop_mark();
      if (round == 0) do_write(writer, line, 1'b1, pattern(2400), '1);
      else request(writer, REQ_READ_UNIQUE, line);
      for (int agent = 8; agent < 12; agent++) begin
        expect_true(snoops_to_since(agent) == 1, $sformatf("%s: agent %0d got %0d snoops from the write", what, agent,
                                                           snoops_to_since(agent)));
        expect_state(agent, line, ST_I);
      end
      request(reader, REQ_READ_SHARED, line);
    end
    env.flush_and_check();
  endtask

  // RECONFIGURATION AND ERRORS IN MID-STASH
  // The way of an open stash is disabled. The drain waits for the stash, then moves an accepted entry or finds a
  // declined one written I.
  task automatic way_disable_mid_stash();
    longint unsigned cycles;
    start();
    calibrate();
    for (int round = 0; round < 2; round++) begin
      line_t line = make_line(8300 + round, 480 + round);
      bit accept = round == 0;
      string what = $sformatf("way disable in mid-stash, %s", accept ? "accepted" : "declined");
      int way;
      int copies;
      logic [ApbDataW-1:0] moved;

      answer_mode(target, accept);
      env.agents[target].stash_answer_delay = 2000;
      stash_mark();
      if (!send_stash(KIND_WRITE_FULL, requester, line, target, pattern(2500 + round))) tb_fail(what);
      wait_offer(target, line, what);
      find_way(line, way);
      reg_write(RegCfgWayEnable, ~(32'h1 << way) & ((32'h1 << SfWays) - 1));
      commit_expect(1'b1, what);
      expect_not_done(1200, {what, ": drain done while the stash held the way"});
      wait_commit(30000, what, cycles);
      env.agents[target].stash_answer_delay = 0;
      env.wait_quiet(20);
      expect_stash_counts(what, 1, accept, !accept, 0);
      reg_read(RegPerf0 + 4 * PerfDrainMoved, moved);
      if (accept) begin
        expect_true(moved != 0, {what, ": PERF16 counted no move"});
        expect_stash_grant(what, target, line, ST_M);
        count_copies(line, way, copies);
        expect_true(copies == 1, $sformatf("%s: the entry of the accepted stash sits in %0d other ways", what, copies));
        request(reader, REQ_READ_SHARED, line);
        expect_grant(reader, line, ST_S, 1'b1);
      end else begin
        request(reader, REQ_READ_SHARED, line);
        expect_grant(reader, line, ST_E, 1'b0);
      end
      reg_write(RegCfgWayEnable, (32'h1 << SfWays) - 1);
      commit_and_wait(30000, "way enable");
    end
    env.flush_and_check();
  endtask

  // A stash keeps the enable bit of its admission
  task automatic enable_change();
    logic [63:0] mask = '1;
    start();
    answer_mode(target, 1'b1);
    env.idle_exempt = 6000;
    mask[target] = 1'b0;
    for (int round = 0; round < 2; round++) begin
      line_t line = make_line(8400 + round, 500 + round);
      bit enabled_at_admission = round == 0;
      string what = $sformatf("stash admitted %s, bit changed while it waits", enabled_at_admission ? "enabled" :
                              "disabled");
      stash_mark();
      knobs.mem_lat_min = 3000;
      knobs.mem_lat_max = 3000;
      void'(env.agents[reader].read_once(line));
      env.cycles(30);
      knobs.mem_lat_min = 100;
      knobs.mem_lat_max = 100;
      if (!send_stash(KIND_ONCE_SHARED, requester, line, target)) tb_fail(what);
      env.cycles(30);
      set_stash_enable(enabled_at_admission ? mask : '1);
      expect_true(env.agents[reader].busy(), {what, ": the ReadOnce finished before the commit"});
      expect_stash_counts(what, enabled_at_admission, enabled_at_admission, 0, !enabled_at_admission);

      // A stash admitted after the commit uses the new bit
      stash_mark();
      do_stash(KIND_ONCE_UNIQUE, requester, make_line(8410 + round, 510 + round), target);
      expect_stash_counts({what, ", then one after the commit"}, !enabled_at_admission, !enabled_at_admission, 0,
                          enabled_at_admission);
    end
    env.idle_exempt = 0;
    env.flush_and_check();
  endtask

  // An uncorrectable error on the entry after the offer has left: the accept is still granted, the memory write
  // is still skipped, and the broadcast or the tag-lost rules collect the target's copy
  task automatic ecc_busy();
    start();
    calibrate();
    answer_mode(target, 1'b1);
    for (int round = 0; round < 3; round++) begin
      line_t line = make_line(8500 + round, 520 + 2 * round);
      line_t other = make_line(8510 + round, 520 + 2 * round);
      stash_kind_e kind = round == 1 ? KIND_ONCE_SHARED : KIND_WRITE_FULL;
      bit tag = round == 2;
      string what = $sformatf("%s offered before a %s error on its entry", kind.name(), tag ? "tag" : "body");
      int way;

      if (kind == KIND_ONCE_SHARED) make_entry(ENTRY_SC, line);
      clear_errors();
      env.agents[target].stash_answer_delay = 600;
      stash_mark();
      if (!send_stash(kind, requester, line, target, pattern(2600 + round))) tb_fail(what);
      wait_offer(target, line, what);
      find_way(line, way);
      if (tag) sf_flip(line, way, tag_offset + 6, tag_offset + 17);
      else sf_flip(line, way, body_bits[0], body_bits[1]);
      request(neighbour, REQ_READ_SHARED, other);
      env.wait_quiet(50);
      env.agents[target].stash_answer_delay = 0;

      expect_error(tag ? ErrEccTagUncorr : ErrEccBodyUncorr, what);
      expect_stash_counts(what, 1, 1, 0, 0);
      if (tag) begin
        expect_stash_grant(what, target, line, ST_M);
        expect_writes(what, 0);
      end else begin
        // The broadcast after the stash takes the target's copy, and its M data reaches memory once
        expect_true(env.agents[target].last_stash_state.exists(line), {what, ": no stash grant"});
        expect_true(snoops_since(SNP_CLEAN_INVALID) >= knobs.agents, {what, ": no broadcast after the stash"});
        expect_state(target, line, ST_I);
        expect_writes(what, kind == KIND_WRITE_FULL);
      end
      request(reader, REQ_READ_SHARED, line);
      expect_grant(reader, line, ST_E, 1'b0);
      clear_errors();
    end
    env.flush_and_check();
  endtask

  // Reset with an offer unanswered and an accepted grant still coming, under random stash traffic
  task automatic reset_mid_stash();
    logic [ApbDataW-1:0] rdata;
    bit err;
    int waits;
    start();
    knobs.stash_pct = 30;
    start_random(knobs.ops);
    env.cycles(800);
    env.agents[target].stash_answer_delay = 3000;
    answer_mode(target, 1'b1);
    void'(send_stash(KIND_WRITE_FULL, 40 % knobs.agents, make_line(8600, 540), target, pattern(2700)));
    knobs.mem_lat_min = 2000;
    knobs.mem_lat_max = 2000;
    answer_mode(holder_a, 1'b1);
    void'(send_stash(KIND_ONCE_UNIQUE, 41 % knobs.agents, make_line(8601, 541), holder_a));
    wait_offer(target, make_line(8600, 540), "write stash before the reset");
    env.cycles(100);

    #3;
    vif.rst_n = 1'b0;
    env.cycles(20);
    vif.rst_n = 1'b1;
    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;
    env.agents[target].stash_answer_delay = 0;
    answer_free(target);
    answer_free(holder_a);

    env.cycles(1);
    env.apb.transfer(1'b0, RegId, '0, rdata, err, waits);
    expect_true(!err && rdata == IdValue, $sformatf("ID read right after reset returned 0x%08h, error %0b", rdata, err));
    start();
    expect_reg(RegActStash0, '1, IsLarge ? 32'hffff_ffff : 32'h0000_ffff, "ACT_STASH_ENABLE0 after reset");

    // A stash after reset is offered and served
    answer_mode(target, 1'b1);
    stash_mark();
    do_stash(KIND_WRITE_FULL, requester, make_line(8602, 542), target, pattern(2701));
    expect_stash_counts("write stash after reset", 1, 1, 0, 0);
    answer_free(target);
    start_random(knobs.ops);
    while (!random_done()) env.cycles(100);
    knobs.stash_pct = 0;
    env.flush_and_check();
    env.report();
  endtask

  // RANDOM TRAFFIC WITH STASHES
  task automatic stash_random();
    logic [ApbDataW-1:0] perf[4];
    int counts[5];
    start();
    if (knobs.stash_pct == 0) knobs.stash_pct = 20;
    clear_stash_counters();
    start_random(knobs.ops);
    for (int agent = 0; agent < int'(knobs.agents); agent++) env.agents[agent].mode = fb_agent::MODE_MIXED;
    while (!random_done()) env.cycles(100);
    env.flush_and_check();
    env.report();

    fbm_stash_counts(counts[0], counts[1], counts[2], counts[3], counts[4]);
    for (int idx = 0; idx < 4; idx++) reg_read(RegPerf0 + 4 * (PerfStashOffer + idx), perf[idx]);
    $display("INFO: stashes offered %0d, accepted %0d, declined %0d, dropped %0d (model %0d, %0d, %0d, %0d)", perf[0],
             perf[1], perf[2], perf[3], counts[0], counts[1], counts[2], counts[3]);
    expect_true(perf[0] == perf[1] + perf[2], "PERF18 is not PERF19 plus PERF20 once every stash completed");
    for (int idx = 0; idx < 4; idx++) begin
      expect_true(perf[idx] == 32'(counts[idx]), $sformatf("PERF%0d reads %0d, the model counted %0d",
                                                          PerfStashOffer + idx, perf[idx], counts[idx]));
    end
    expect_true(counts[1] != 0 && counts[2] != 0 && counts[3] != 0, "the run had no accept, no decline or no drop");
  endtask

  // STASH STREAM
  // One I/O agent streams write stashes over fresh lines to eight targets, and each target reads its line a while
  // after the write completed. Then the same with StashOnceShared misses. Figures only, no target.
  typedef struct {
    int agent;
    line_t line;
    longint unsigned due;
    bit waiting;  // read counted, the line not yet evicted
  } consume_t;

  task automatic stream_measure();
    int writer = 0;
    int targets[8] = '{1, 2, 3, 4, 5, 6, 7, 8};
    start();
    foreach (targets[idx]) answer_mode(targets[idx], 1'b1);
    env.agents[writer].random_qos = 1'b0;
    stream_phase(writer, targets, 1'b1, 400, "write stash");
    stream_phase(writer, targets, 1'b0, 200, "StashOnceShared");
    env.flush_and_check();
  endtask

  task automatic stream_phase(int writer, int targets[8], bit write, int unsigned count, string what);
    consume_t consume[$];
    longint unsigned req_at[line_t];
    line_t slot_line[NumSlots];
    int slot_agent[NumSlots];
    longint unsigned occupancy = 0;
    int unsigned measured = 0;
    int unsigned sent = 0;
    int unsigned done = 0;
    int unsigned hits = 0;
    int unsigned reads = 0;
    int unsigned depth = 16;
    longint unsigned first_cycle;
    longint unsigned last_cycle = 0;
    line_t base = line_t'(64'h40_0000 + (write ? 0 : 64'h10_0000));

    foreach (slot_agent[slot]) slot_agent[slot] = -1;
    stash_mark();
    first_cycle = now;
    while (done < count || consume.size() != 0) begin
      env.cycles(1);
      #2;

      // Ports: REQ flit, offer, CompAck of a stash grant
      if (vif.req_valid && vif.req_flit.stash) req_at[paddr_line(vif.req_flit.addr)] = now;
      if (vif.snp_valid && vif.snp_flit.opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE}) begin
        slot_line[vif.snp_flit.slot] = vif.snp_flit.line;
        slot_agent[vif.snp_flit.slot] = vif.snp_flit.tgt;
      end
      if (vif.rsp_in_valid && vif.rsp_in_flit.opcode == RSP_COMP_ACK && int'(vif.rsp_in_flit.slot) < int'(NumSlots) &&
          slot_agent[vif.rsp_in_flit.slot] == int'(vif.rsp_in_flit.src) &&
          req_at.exists(slot_line[vif.rsp_in_flit.slot])) begin
        occupancy += now - req_at[slot_line[vif.rsp_in_flit.slot]];
        measured++;
        req_at.delete(slot_line[vif.rsp_in_flit.slot]);
        slot_agent[vif.rsp_in_flit.slot] = -1;
      end

      // New stashes while the writer has room
      if (sent < count && env.agents[writer].pending.num() < depth) begin
        line_t line = base + line_t'(sent);
        int to = targets[sent % 8];
        bit ok = write ? env.agents[writer].write_stash(line, 1'b1, pattern(3000 + sent), '1, to) :
                         env.agents[writer].stash_once(line, 1'b0, to);
        if (ok) begin
          consume.push_back('{agent: to, line: line, due: 0, waiting: 1'b0});
          sent++;
        end
      end

      // A line is ready for its reader once the writer's part is over, and the reader comes 200 cycles later. The
      // read hits when the stash grant is already in the reader's cache.
      foreach (consume[idx]) begin
        if (consume[idx].due == 0 && !env.agents[writer].line_txn.exists(consume[idx].line)) begin
          consume[idx].due = now + 200;
          done++;
          last_cycle = now;
        end
      end
      for (int idx = 0; idx < consume.size(); idx++) begin
        fb_agent agent = env.agents[consume[idx].agent];
        line_t line = consume[idx].line;
        if (consume[idx].due == 0 || consume[idx].due > now) continue;
        if (!consume[idx].waiting) begin
          reads++;
          consume[idx].waiting = 1'b1;
          if (agent.holds(line) && !agent.line_txn.exists(line)) hits++;
          else if (!agent.line_txn.exists(line) && !agent.read_shared(line)) tb_fail({what, " stream: read not issued"});
        end
        if (agent.holds(line) && !agent.line_txn.exists(line)) begin
          void'(agent.evict(line));
          consume.delete(idx);
          idx--;
        end
      end
    end
    env.wait_quiet(20);

    $display("INFO: %s stream: %0d stashes in %0d cycles, %0d of %0d first reads hit, %0d grants measured", what, count,
             last_cycle - first_cycle, hits, reads, measured);
    $display("FIGURE stash_stream_%s_lines_per_cycle %0.3f", write ? "write" : "once",
             real'(count) / real'(last_cycle - first_cycle));
    $display("FIGURE stash_stream_%s_first_read_hit_pct %0.1f", write ? "write" : "once",
             reads != 0 ? 100.0 * real'(hits) / real'(reads) : 0.0);
    $display("FIGURE stash_stream_%s_occupancy_cycles %0.1f", write ? "write" : "once",
             measured != 0 ? real'(occupancy) / real'(measured) : 0.0);
    expect_true(measured != 0, {what, " stream: no accepted stash was measured"});
    expect_stash_counts({what, " stream"}, count, count, 0, 0);
  endtask
endclass
