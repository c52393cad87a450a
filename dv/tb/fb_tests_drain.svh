class fb_tests_drain extends fb_tests_cases;
  typedef enum int {
    KIND_CLEAN,
    KIND_DIRTY,
    KIND_SHARED_TWO,
    KIND_OWNED,
    KIND_SHARED_THREE,
    KIND_COARSE
  } kind_e;

  typedef struct {
    line_t line;
    req_op_e op;
  } job_t;

  typedef struct {
    longint unsigned cycles;
    longint unsigned grants;
    longint unsigned snp_backinv;
    longint unsigned snp_other;
    longint unsigned w_beats;
    longint unsigned ar;
    longint unsigned req;
    longint unsigned rsp_in;
    longint unsigned dat_in;
    longint unsigned rsp_backlog;
  } port_counts_t;

  // WAY CONTENTS
  int drain_way = 9;
  int unsigned set_count = 1280;  // sets with (set % 8) < 5
  line_t way_lines[$];
  kind_e way_kinds[$];
  job_t jobs[NumAgents][$];

  // LOAD
  int unsigned depth = 2;  // requests every agent keeps outstanding
  int unsigned pool_capacity = 6;  // pool lines an agent holds before it evicts one
  line_t pool[$];
  bit in_pool[line_t];
  bit traffic_on = 1'b0;
  port_counts_t counts;

  function new(fb_env env);
    super.new(env);
  endfunction

  // LINE PLACEMENT
  function int unsigned populated_set(int unsigned idx);
    return 8 * (idx / 5) + idx % 5;
  endfunction

  function kind_e kind_of(int unsigned idx);
    int unsigned pick = idx % 40;
    if (pick < 20) return KIND_CLEAN;
    if (pick < 28) return KIND_DIRTY;
    if (pick < 32) return KIND_SHARED_TWO;
    if (pick < 36) return KIND_OWNED;
    if (pick < 39) return KIND_SHARED_THREE;
    return KIND_COARSE;
  endfunction

  function int unsigned holders_of(kind_e kind);
    case (kind)
      KIND_SHARED_TWO, KIND_OWNED: return 2;
      KIND_SHARED_THREE: return 3;
      KIND_COARSE: return 6;
      default: return 1;
    endcase
  endfunction

  // Holders step by one coarse group, so six holders always overflow the pointers
  function int holder(int unsigned idx, int unsigned role);
    return int'((idx * 13 + role * GroupSize) % knobs.agents);
  endfunction

  // POPULATION
  task automatic run_jobs(int unsigned per_agent);
    bit busy;
    do begin
      busy = 1'b0;
      for (int agent = 0; agent < int'(knobs.agents); agent++) begin
        while (jobs[agent].size() != 0 && env.agents[agent].pending.num() < int'(per_agent)) begin
          job_t job;
          bit sent;
          job = jobs[agent].pop_front();
          if (job.op == REQ_READ_UNIQUE) sent = env.agents[agent].read_unique(job.line);
          else sent = env.agents[agent].read_shared(job.line);
          if (!sent) tb_fail($sformatf("agent %0d could not issue %s to line 0x%0h", agent, job.op.name(), job.line));
        end
        if (jobs[agent].size() != 0 || env.agents[agent].busy()) busy = 1'b1;
      end
      env.cycles(1);
    end while (busy);
  endtask

  // With spread_kinds every set class of the full-filter test gets each kind in turn
  task automatic populate(bit spread_kinds = 1'b0);
    for (int unsigned idx = 0; idx < set_count; idx++) begin
      way_lines.push_back(make_line(4000 + idx % 7, populated_set(idx)));
      way_kinds.push_back(spread_kinds ? kind_of(idx / 5 + 8 * (idx % 5)) : kind_of(idx));
    end
    for (int unsigned role = 0; role < 6; role++) begin
      foreach (way_lines[idx]) begin
        if (role < holders_of(way_kinds[idx])) begin
          job_t job;
          job.line = way_lines[idx];
          job.op = role == 0 && way_kinds[idx] inside {KIND_DIRTY, KIND_OWNED} ? REQ_READ_UNIQUE : REQ_READ_SHARED;
          jobs[holder(idx, role)].push_back(job);
        end
      end
      run_jobs(4);
    end
  endtask

  // SATURATING TRAFFIC
  function int unsigned pool_held(fb_agent agent);
    int unsigned held = 0;
    foreach (agent.state[line]) held += in_pool.exists(line);
    return held;
  endfunction

  function line_t pool_victim(fb_agent agent);
    line_t candidates[$];
    foreach (agent.state[line]) begin
      if (in_pool.exists(line) && !agent.line_txn.exists(line)) candidates.push_back(line);
    end
    if (candidates.size() == 0) return '1;
    return candidates[fb_rand::below(candidates.size())];
  endfunction

  function bit issue_pool(fb_agent agent);
    line_t line = pool[fb_rand::below(pool.size())];
    if (agent.line_txn.exists(line)) return 1'b0;
    if (!agent.holds(line)) begin
      if (pool_held(agent) >= pool_capacity) begin
        line = pool_victim(agent);
        return line != '1 && agent.evict(line);
      end
      return fb_rand::percent(60) ? agent.read_shared(line) : agent.read_unique(line);
    end
    if (agent.state[line] inside {ST_S, ST_O}) return fb_rand::percent(50) ? agent.upgrade(line) : agent.evict(line);
    if (fb_rand::percent(60)) begin
      void'(agent.store(line));
      return 1'b0;
    end
    return agent.evict(line);
  endfunction

  function void count_ports();
    counts.cycles++;
    if (vif.snp_valid) begin
      if (slot_is_backinv(vif.snp_flit.slot)) counts.snp_backinv++;
      else counts.snp_other++;
    end
    if (vif.wvalid && vif.wready) counts.w_beats++;
    if (vif.arvalid && vif.arready) counts.ar++;
    if (vif.req_valid) counts.req++;
    if (vif.rsp_in_valid) counts.rsp_in++;
    if (vif.dat_in_valid) counts.dat_in++;
    counts.rsp_backlog += env.fabric.rsp_queue.size();
  endfunction

  // Runs beside the test and tops every agent up to its depth after each cycle's outputs are sampled
  task automatic traffic();
    while (traffic_on) begin
      env.cycles(1);
      #2;
      count_ports();
      for (int agent = 0; agent < int'(knobs.agents); agent++) begin
        int tries = 0;
        while (env.agents[agent].pending.num() < int'(depth) && tries < 6) begin
          void'(issue_pool(env.agents[agent]));
          tries++;
        end
      end
    end
  endtask

  function port_counts_t snapshot();
    port_counts_t now_counts = counts;
    now_counts.grants = 0;
    for (int agent = 0; agent < int'(knobs.agents); agent++) now_counts.grants += env.agents[agent].grants;
    return now_counts;
  endfunction

  function void print_window(string name, port_counts_t first, port_counts_t last);
    real span = real'(last.cycles - first.cycles);
    $display("INFO: %s window of %0d cycles: grants %0.3f, REQ %0.3f, AR %0.3f, W beats %0.3f, SNP back-invalidation %0.3f, SNP other %0.3f, RSP in %0.3f, DAT in %0.3f per cycle, RSP in backlog %0.1f flits",
             name, last.cycles - first.cycles, real'(last.grants - first.grants) / span,
             real'(last.req - first.req) / span, real'(last.ar - first.ar) / span,
             real'(last.w_beats - first.w_beats) / span, real'(last.snp_backinv - first.snp_backinv) / span,
             real'(last.snp_other - first.snp_other) / span, real'(last.rsp_in - first.rsp_in) / span,
             real'(last.dat_in - first.dat_in) / span, real'(last.rsp_backlog - first.rsp_backlog) / span);
  endfunction

  // ENTRY CHECKS
  task automatic expect_in_way(line_t line, int way);
    logic [SfRowW-1:0] row;
    sf_read(line, way, row);
    if (row[tag_offset+:TagW] !== line_tag(line) || row[tag_offset-3+:3] === 3'b000) begin
      tb_fail($sformatf("line 0x%0h is not in way %0d, where the allocation rule placed it", line, way));
    end
  endtask

  function int index_of(kind_e kind, int unsigned nth);
    int unsigned seen = 0;
    foreach (way_kinds[idx]) begin
      if (way_kinds[idx] == kind) begin
        if (seen == nth) return idx;
        seen++;
      end
    end
    tb_fail($sformatf("fewer than %0d lines of kind %s", nth + 1, kind.name()));
    return 0;
  endfunction

  // WAY DRAIN UNDER LOAD
  task automatic way_drain_load();
    way_mask_t all_ways = '1;
    int unsigned warmup = 2000;
    int unsigned window = 4000;
    int unsigned sets_held = 0;
    int unsigned injected = 0;
    int unsigned upgrades = 0;
    port_counts_t base_first;
    port_counts_t base_last;
    port_counts_t drain_first;
    port_counts_t drain_last;
    logic [ApbDataW-1:0] control;
    longint unsigned begin_cycle;
    longint unsigned cycles;
    real base_rate;
    real drain_rate;
    real pct;
    int busy_owners[$];
    int unsigned sweep_share;
    int unsigned sa_seen = 0;

    if (!IsLarge) tb_fail("top_way_drain_load is written for the Large build");
    void'($value$plusargs("drain_depth=%d", depth));
    start();
    calibrate();
    clear_errors();

    // Only the drained way allocates while the lines are placed
    reg_write(RegCfgWayEnable, 32'h1 << drain_way);
    commit_and_wait(30000, "restrict allocation to one way");
    populate();
    reg_write(RegCfgWayEnable, 32'(all_ways));
    commit_and_wait(30000, "enable the other ways");
    expect_reg(RegWayState, 32'hffff_ffff, 32'hffff_ffff, "WAY_STATE after every way is enabled");
    foreach (way_lines[idx]) begin
      if (idx % 97 == 0) expect_in_way(way_lines[idx], drain_way);
    end

    // Pool lines sit in the populated sets, so they allocate only the other ways
    for (int unsigned idx = 0; idx < 512; idx++) begin
      line_t line = make_line(5000 + idx % 3, populated_set((idx * 7) % set_count));
      pool.push_back(line);
      in_pool[line] = 1'b1;
    end

    // Undisturbed rate
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    env.cycles(warmup);
    base_first = snapshot();
    env.cycles(window);
    base_last = snapshot();
    base_rate = real'(base_last.grants - base_first.grants) / real'(window);

    // Idle entries with an uncorrectable body error
    for (int nth = 0; nth < 4; nth++) begin
      int idx = index_of(KIND_CLEAN, 200 + nth);
      expect_in_way(way_lines[idx], drain_way);
      sf_flip(way_lines[idx], drain_way, body_bits[0], body_bits[1]);
    end

    // Busy entries with an uncorrectable body error, held by a slow snoop answer. The reader's grant shows that the
    // owner has taken the snoop, and the owner's delay is dropped then to spare its other snoops.
    for (int nth = 0; nth < 4; nth++) begin
      int idx = index_of(KIND_DIRTY, 100 + nth);
      int owner = holder(idx, 0);
      env.agents[owner].snoop_delay = 400;
      busy_owners.push_back(owner);
      if (env.agents[(owner + 32) % 64].read_shared(way_lines[idx])) injected++;
    end
    begin
      int waiting = 4;
      longint unsigned since = now;
      while (waiting != 0) begin
        env.cycles(1);
        if (now - since > 3000) tb_fail("the readers of the busy entries got no grant within 3,000 cycles");
        waiting = 0;
        foreach (busy_owners[nth]) begin
          line_t line = way_lines[index_of(KIND_DIRTY, 100 + nth)];
          if (env.agents[(busy_owners[nth] + 32) % 64].line_txn.exists(line)) waiting++;
          else env.agents[busy_owners[nth]].snoop_delay = 0;
        end
      end
    end
    for (int nth = 0; nth < 4; nth++) begin
      int idx = index_of(KIND_DIRTY, 100 + nth);
      expect_in_way(way_lines[idx], drain_way);
      sf_flip(way_lines[idx], drain_way, body_bits[0], body_bits[1]);
      if (env.agents[(holder(idx, 0) + 48) % 64].read_shared(make_line(6000 + nth, line_set(way_lines[idx])))) injected++;
    end
    begin
      bit seen[4] = '{1'b0, 1'b0, 1'b0, 1'b0};
      longint unsigned since = now;
      while (sa_seen < 4 && now - since < 350) begin
        env.cycles(1);
        foreach (seen[nth]) begin
          logic [SfRowW-1:0] row;
          if (seen[nth]) continue;
          sf_read(way_lines[index_of(KIND_DIRTY, 100 + nth)], drain_way, row);
          if (row[tag_offset-3+:3] === 3'(DIR_SA)) begin
            seen[nth] = 1'b1;
            sa_seen++;
          end
        end
      end
    end
    $display("INFO: %0d of 4 busy entries with a body error read SA before the commit", sa_seen);

    // Upgrades and reads in flight at the commit
    for (int nth = 0; nth < 16; nth++) begin
      int idx = index_of(KIND_SHARED_TWO, nth);
      if (env.agents[holder(idx, 1)].upgrade(way_lines[idx])) upgrades++;
      idx = index_of(KIND_OWNED, nth);
      if (env.agents[holder(idx, 0)].upgrade(way_lines[idx])) upgrades++;
    end
    for (int nth = 0; nth < 32; nth++) begin
      int idx = index_of(KIND_CLEAN, nth);
      if (env.agents[(holder(idx, 0) + 32) % 64].read_shared(way_lines[idx])) injected++;
    end
    for (int nth = 0; nth < 16; nth++) begin
      int idx = index_of(KIND_DIRTY, nth);
      if (env.agents[(holder(idx, 0) + 32) % 64].read_unique(way_lines[idx])) injected++;
    end
    injected += upgrades;

    // Sets of the way that hold an entry, by the reference model's holders
    foreach (way_lines[idx]) sets_held += fbm_holders(longint'(way_lines[idx])) != 0;
    $display("INFO: %0d of %0d sets hold an entry in way %0d at the commit, %0d Upgrades and %0d other requests in flight",
             sets_held, SfSets, drain_way, upgrades, injected - upgrades);

    // Drain
    reg_read(RegActControl, control);
    if ($value$plusargs("drain_sweep_share=%d", sweep_share)) begin
      control[11:8] = 4'(sweep_share);
      reg_write(RegCfgControl, control);
    end
    reg_write(RegCfgWayEnable, 32'(all_ways & ~(way_mask_t'(1) << drain_way)));
    drain_first = snapshot();
    begin_cycle = now;
    commit_expect(1'b1, "way disable");
    wait_commit(30000, "way disable", cycles);
    cycles = now - begin_cycle;
    drain_last = snapshot();
    drain_rate = real'(drain_last.grants - drain_first.grants - injected) / real'(cycles);
    pct = base_rate > 0.0 ? 100.0 * drain_rate / base_rate : 0.0;
    traffic_on = 1'b0;

    print_window("undisturbed", base_first, base_last);
    print_window("drain", drain_first, drain_last);
    $display("INFO: sweep share %0d, %0d requests of the test's own left out of the drain rate", control[11:8], injected);
    $display("FIGURE way_drain_sets %0d", sets_held);
    $display("FIGURE way_drain_cycles %0d", cycles);
    $display("FIGURE way_drain_throughput_pct %0.1f", pct);

    expect_reg(RegWayDrained, 32'h1 << drain_way, 32'h1 << drain_way, "WAY_DRAINED after the disable");
    expect_true(vif.way_drained[drain_way], "way_drained_o not set for the drained way");
    expect_error(ErrEccBodyUncorr, "body errors in the drained way");
    env.cycles(2);
    env.flush_and_check();
    env.report();
    expect_true(sets_held >= SfSets / 2, $sformatf("only %0d sets of the way held entries at the commit", sets_held));
    expect_true(sa_seen == 4, $sformatf("%0d of 4 busy entries with a body error were written SA", sa_seen));
    expect_true(cycles <= 6000, $sformatf("way drain took %0d cycles, above the 6,000-cycle target", cycles));
    expect_true(pct >= 70.0, $sformatf("traffic kept %0.1f%% of its undisturbed rate, below the 70%% target", pct));
  endtask
  // FULL FILTER
  // Classes by set % 8: 0 and 1 are full, 2 to 4 keep free ways beside their way-9 entry, 5 to 7 hold the pool
  function int unsigned others_in(int unsigned set);
    case (set % 8)
      0, 1: return SfWays - 1;
      2, 3, 4: return 7;
      default: return 3;
    endcase
  endfunction

  function bit in_full_set(line_t line);
    return line_set(line) % 8 < 2;
  endfunction

  function int unsigned pool_set(int unsigned idx);
    return 8 * (idx / 3) + 5 + idx % 3;
  endfunction

  function int index_in(kind_e kind, bit full, int unsigned nth);
    int unsigned seen = 0;
    foreach (way_kinds[idx]) begin
      if (way_kinds[idx] == kind && in_full_set(way_lines[idx]) == full) begin
        if (seen == nth) return idx;
        seen++;
      end
    end
    tb_fail($sformatf("fewer than %0d lines of kind %s in %s sets", nth + 1, kind.name(), full ? "full" : "free"));
    return 0;
  endfunction

  // One clean line per holder in every other way the class asks for
  task automatic fill_other_ways(output int unsigned placed);
    placed = 0;
    for (int unsigned set = 0; set < SfSets; set++) begin
      for (int unsigned nth = 0; nth < others_in(set); nth++) begin
        job_t job;
        job.line = make_line(7000 + nth, set);
        job.op = REQ_READ_SHARED;
        jobs[(set * 5 + nth * 7) % knobs.agents].push_back(job);
        placed++;
      end
    end
    run_jobs(4);
  endtask

  function bit row_valid(logic [SfRowW-1:0] row);
    return row[tag_offset-3+:3] !== 3'b000;
  endfunction

  task automatic way_drain_full();
    way_mask_t all_ways = '1;
    int unsigned warmup = 2000;
    int unsigned window = 4000;
    int unsigned placed;
    int unsigned injected = 0;
    int unsigned upgrades = 0;
    int unsigned occupied = 0;
    int unsigned held_full = 0;
    int unsigned held_free = 0;
    int unsigned bad_layout = 0;
    int unsigned errors_free = 0;
    int unsigned errors_full = 0;
    int unsigned errors_kept = 0;
    int unsigned expected_moved;
    int unsigned expected_backinv;
    int unsigned kept = 0;
    int unsigned invalidated = 0;
    int unsigned misplaced = 0;
    int unsigned checked = 0;
    port_counts_t base_first;
    port_counts_t base_last;
    port_counts_t drain_first;
    port_counts_t drain_last;
    logic [ApbDataW-1:0] control;
    logic [ApbDataW-1:0] moved;
    logic [ApbDataW-1:0] backinv;
    longint unsigned begin_cycle;
    longint unsigned cycles;
    real base_rate;
    real drain_rate;
    real pct;
    int error_idx[$];
    bit touched[int];
    int holders_before[int];

    if (!IsLarge) tb_fail("top_way_drain_full is written for the Large build");
    start();
    calibrate();
    clear_errors();

    // Way 9 first, alone allocatable, then the other ways by class
    reg_write(RegCfgWayEnable, 32'h1 << drain_way);
    commit_and_wait(30000, "restrict allocation to one way");
    populate(1'b1);
    reg_write(RegCfgWayEnable, 32'(all_ways));
    commit_and_wait(30000, "enable the other ways");
    expect_reg(RegWayState, 32'hffff_ffff, 32'hffff_ffff, "WAY_STATE after every way is enabled");
    fill_other_ways(placed);
    $display("INFO: %0d lines placed in way %0d and %0d in the other ways", way_lines.size(), drain_way, placed);
    foreach (way_lines[idx]) begin
      if (idx % 97 == 0) expect_in_way(way_lines[idx], drain_way);
    end

    for (int unsigned idx = 0; idx < 512; idx++) begin
      line_t line = make_line(5000 + idx % 3, pool_set((idx * 7) % 768));
      pool.push_back(line);
      in_pool[line] = 1'b1;
    end

    // Undisturbed rate
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    env.cycles(warmup);
    base_first = snapshot();
    env.cycles(window);
    base_last = snapshot();
    base_rate = real'(base_last.grants - base_first.grants) / real'(window);

    // Idle entries with an uncorrectable body error, four in full sets and four in sets with free ways
    for (int nth = 0; nth < 8; nth++) begin
      int idx = index_in(KIND_CLEAN, nth < 4, 150 + nth % 4);
      expect_in_way(way_lines[idx], drain_way);
      sf_flip(way_lines[idx], drain_way, body_bits[0], body_bits[1]);
      error_idx.push_back(idx);
      touched[idx] = 1'b1;
    end

    // Upgrades and reads in flight at the commit, as in top_way_drain_load
    for (int nth = 0; nth < 16; nth++) begin
      int idx = index_of(KIND_SHARED_TWO, nth);
      if (env.agents[holder(idx, 1)].upgrade(way_lines[idx])) upgrades++;
      touched[idx] = 1'b1;
      idx = index_of(KIND_OWNED, nth);
      if (env.agents[holder(idx, 0)].upgrade(way_lines[idx])) upgrades++;
      touched[idx] = 1'b1;
    end
    for (int nth = 0; nth < 32; nth++) begin
      int idx = index_of(KIND_CLEAN, nth);
      if (touched.exists(idx)) tb_fail("a line with a body error is also read before the commit");
      if (env.agents[(holder(idx, 0) + 32) % 64].read_shared(way_lines[idx])) injected++;
      touched[idx] = 1'b1;
    end
    for (int nth = 0; nth < 16; nth++) begin
      int idx = index_of(KIND_DIRTY, nth);
      if (env.agents[(holder(idx, 0) + 32) % 64].read_unique(way_lines[idx])) injected++;
      touched[idx] = 1'b1;
    end
    injected += upgrades;

    // The SF rows as they stand at the commit. A snapshot takes no simulation time, and one poke per row would run
    // 32,768 scheduler iterations in this time step, above the cap of some simulators.
    sf_snapshot();
    for (int unsigned set = 0; set < SfSets; set++) begin
      int unsigned valid = 0;
      bit drained_valid;
      for (int way = 0; way < int'(SfWays); way++) begin
        logic [SfRowW-1:0] row = image_row(make_line(0, set), way);
        valid += row_valid(row);
        if (way == drain_way) drained_valid = row_valid(row);
      end
      occupied += valid;
      if (set % 8 < 2 && valid != SfWays) bad_layout++;
      if (set % 8 >= 2 && valid == SfWays) bad_layout++;
      if (drained_valid && valid == SfWays) held_full++;
      else if (drained_valid) held_free++;
    end
    foreach (error_idx[nth]) begin
      if (!row_valid(image_row(way_lines[error_idx[nth]], drain_way))) continue;
      if (in_full_set(way_lines[error_idx[nth]])) errors_full++;
      else errors_free++;
    end
    foreach (way_lines[idx]) holders_before[idx] = fbm_holders(longint'(way_lines[idx]));
    // Entries with a body error leave as SA broadcasts of the drain, which PERF17 counts
    expected_moved = held_free - errors_free;
    expected_backinv = held_full + errors_free;
    $display("INFO: %0d of %0d SF entries valid at the commit (%0.1f%%), way %0d holds %0d in full sets and %0d in sets with a free way, %0d and %0d of them with a body error",
             occupied, SfWays * SfSets, 100.0 * real'(occupied) / real'(SfWays * SfSets), drain_way, held_full,
             held_free, errors_full, errors_free);
    $display("INFO: %0d Upgrades and %0d other requests in flight at the commit", upgrades, injected - upgrades);
    expect_true(bad_layout == 0, $sformatf("%0d sets do not have the occupancy the fill asked for", bad_layout));

    // Drain
    reg_read(RegActControl, control);
    reg_write(RegPerf0 + 4 * PerfDrainMoved, 0);
    reg_write(RegPerf0 + 4 * PerfDrainBackinv, 0);
    reg_write(RegCfgWayEnable, 32'(all_ways & ~(way_mask_t'(1) << drain_way)));
    drain_first = snapshot();
    begin_cycle = now;
    commit_expect(1'b1, "way disable");
    wait_commit(30000, "way disable", cycles);
    cycles = now - begin_cycle;
    drain_last = snapshot();
    drain_rate = real'(drain_last.grants - drain_first.grants - injected) / real'(cycles);
    pct = base_rate > 0.0 ? 100.0 * drain_rate / base_rate : 0.0;
    traffic_on = 1'b0;
    reg_read(RegPerf0 + 4 * PerfDrainMoved, moved);
    reg_read(RegPerf0 + 4 * PerfDrainBackinv, backinv);

    // Lines the test did not touch: a moved one keeps its holders and sits in another way, a back-invalidated one
    // is held by no agent
    env.cycles(50);
    sf_snapshot();
    foreach (way_lines[idx]) begin
      int way;
      if (touched.exists(idx) || holders_before[idx] == 0) continue;
      checked++;
      if (in_full_set(way_lines[idx])) begin
        if (fbm_holders(longint'(way_lines[idx])) == 0) invalidated++;
      end else begin
        if (fbm_holders(longint'(way_lines[idx])) == holders_before[idx]) kept++;
        way = image_way(way_lines[idx]);
        if (way < 0) tb_fail($sformatf("line 0x%0h not found in any way of its SF set", way_lines[idx]));
        if (way == drain_way) misplaced++;
      end
    end

    // An entry with a body error leaves as an SA broadcast, so no agent keeps the line and no live way holds it
    foreach (error_idx[nth]) begin
      line_t line = way_lines[error_idx[nth]];
      int unsigned copies = image_copies(line, drain_way);
      if (copies != 0 || fbm_holders(longint'(line)) != 0) begin
        errors_kept++;
        $display("INFO: line 0x%0h had a body error in way %0d and is still in %0d live ways with %0d holders", line,
                 drain_way, copies, fbm_holders(longint'(line)));
      end
    end

    print_window("undisturbed", base_first, base_last);
    print_window("drain", drain_first, drain_last);
    $display("INFO: sweep share %0d, %0d requests of the test's own left out of the drain rate", control[11:8], injected);
    $display("INFO: of %0d untouched lines, %0d in sets with a free way kept their holders, %0d in full sets lost them",
             checked, kept, invalidated);
    $display("FIGURE way_drain_full_entries %0d", held_full + held_free);
    $display("FIGURE way_drain_full_cycles %0d", cycles);
    $display("FIGURE way_drain_full_throughput_pct %0.1f", pct);
    $display("FIGURE way_drain_full_moved %0d", moved);
    $display("FIGURE way_drain_full_backinv %0d", backinv);

    expect_reg(RegWayDrained, 32'h1 << drain_way, 32'h1 << drain_way, "WAY_DRAINED after the disable");
    expect_true(vif.way_drained[drain_way], "way_drained_o not set for the drained way");
    expect_error(ErrEccBodyUncorr, "body errors in the drained way");
    env.cycles(2);
    env.flush_and_check();
    env.report();
    expect_true(occupied >= SfWays * SfSets * 45 / 100, $sformatf("only %0d SF entries valid at the commit", occupied));
    expect_true(errors_kept == 0, $sformatf("%0d of 8 lines with a body error were kept instead of broadcast",
                                            errors_kept));
    expect_true(moved + backinv == held_full + held_free,
                $sformatf("PERF16 %0d + PERF17 %0d differ from the %0d valid entries of way %0d at the commit",
                          moved, backinv, held_full + held_free, drain_way));
    expect_true(moved == expected_moved && backinv == expected_backinv,
                $sformatf("PERF16 %0d and PERF17 %0d, expected %0d moved and %0d back-invalidated", moved, backinv,
                          expected_moved, expected_backinv));
    expect_true(misplaced == 0, $sformatf("%0d lines of sets with a free way are still in way %0d after the drain",
                                          misplaced, drain_way));
    expect_true(kept + invalidated == checked,
                $sformatf("%0d of %0d untouched lines: a moved line lost holders or a back-invalidated one kept them",
                          checked - kept - invalidated, checked));
    expect_true(cycles <= 6000, $sformatf("way drain took %0d cycles, above the 6,000-cycle target", cycles));
    expect_true(pct >= 70.0, $sformatf("traffic kept %0.1f%% of its undisturbed rate, below the 70%% target", pct));
  endtask
endclass
