typedef class fb_tests_drain;
typedef class fb_tests_move;
typedef class fb_tests_perf;
typedef class fb_tests_lost;
typedef class fb_tests_stash;
typedef class fb_tests_stash_mix;
typedef class fb_tests_stash_close;
typedef class fb_tests_offline_sa;
typedef class fb_tests_wclean;
typedef class fb_tests_map;
typedef class fb_tests_chain;
typedef class fb_tests_link;
typedef class fb_tests_lsnp;
typedef class fb_tests_rules;
typedef class fb_tests_share;
typedef class fb_tests_reserve;
typedef class fb_tests_admit;
typedef class fb_tests_status;
typedef class fb_tests_commit;

class fb_tests;
  fb_env env;
  fb_knobs knobs;
  virtual fb_tb_if vif;

  function new(fb_env env);
    this.env = env;
    this.knobs = env.knobs;
    this.vif = env.vif;
  endfunction

  static function line_t make_line(int unsigned tag, int unsigned set);
    return {tag_t'(tag), set_t'(set)};
  endfunction

  function void expect_true(bit condition, string what);
    if (!condition) tb_fail(what);
  endfunction

  function void expect_state(int agent, line_t line, line_state_e want);
    line_state_e seen = env.agents[agent].state_of(line);
    if (seen != want) tb_fail($sformatf("agent %0d line 0x%0h is %s, expected %s", agent, line, seen.name(), want.name()));
  endfunction

  function void expect_grant(int agent, line_t line, line_state_e want, bit forwarded);
    if (!env.agents[agent].last_grant_state.exists(line)) begin
      tb_fail($sformatf("agent %0d line 0x%0h got no grant", agent, line));
      return;
    end
    if (env.agents[agent].last_grant_state[line] != want || env.agents[agent].last_grant_forwarded[line] != forwarded) begin
      tb_fail($sformatf("agent %0d line 0x%0h granted %s %s, expected %s %s", agent, line,
                        env.agents[agent].last_grant_state[line].name(),
                        env.agents[agent].last_grant_forwarded[line] ? "forwarded" : "from home", want.name(),
                        forwarded ? "forwarded" : "from home"));
    end
  endfunction

  // Issue one request and wait for it to finish
  task automatic request(int agent, req_op_e op, line_t line);
    bit sent;
    case (op)
      REQ_READ_SHARED: sent = env.agents[agent].read_shared(line);
      REQ_READ_UNIQUE: sent = env.agents[agent].read_unique(line);
      REQ_UPGRADE: sent = env.agents[agent].upgrade(line);
      default: sent = env.agents[agent].evict(line);
    endcase
    if (!sent) tb_fail($sformatf("agent %0d could not issue %s to line 0x%0h", agent, op.name(), line));
    env.wait_agent(agent);
  endtask

  task automatic start();
    env.wait_credits();
    env.cycles(10);
  endtask

  // TEST SELECTION
  task automatic run(string name);
    case (name)
      "top_rs_basic": rs_basic();
      "top_rs_states": rs_states();
      "top_evict": evict();
      "top_evict_crossing": evict_crossing();
      "top_victim": victim(1'b0);
      "top_victim_wready_hold": victim(1'b1);
      "top_rs_random": random_traffic();
      "top_reset_midtraffic", "top_reset_midtraffic_zeros", "top_reset_midtraffic_ones": reset_midtraffic();
      "top_sweep_hold", "top_sweep_hold_end", "top_sweep_hold_release", "top_sweep_flag_drop",
          "top_offline_grant", "top_err_two_snoop", "top_err_two_mem",
          "top_offline_tag_lost": run_closure(name);
      "top_latency": latency();
      "top_stream": stream();
      "top_victim_admit_race", "top_read_once_targets", "top_evict_tag_lost_late", "top_offline_retried_evict",
          "top_backinv_table_full", "top_ecc_busy_retire",
          "top_victim_back_to_back", "top_tag_lost_follow":
        race_test(name);
      "top_perf_spec_replay", "top_perf_spec_replay_small", "top_perf_latency_spec_off",
          "top_perf_latency_spec_off_small":
        run_perf(name);
      "top_offline_reject_tag_lost", "top_offline_reject_tag_lost_small", "top_offline_tag_lost_in_flight",
          "top_offline_tag_lost_in_flight_small":
        run_lost(name);
      "top_way_drain_load": begin
        fb_tests_drain drain = new(env);
        drain.way_drain_load();
      end
      "top_way_drain_full": begin
        fb_tests_drain drain = new(env);
        drain.way_drain_full();
      end
      default: begin
        if (name.len() > 15 && name.substr(0, 14) == "top_offline_sa_") run_offline_sa(name);
        else if (name.len() > 9 && name.substr(0, 8) == "top_link_") run_link(name);
        else if (name.len() > 11 && name.substr(0, 10) == "top_wclean_") run_wclean(name);
        else if (name.len() > 8 && name.substr(0, 7) == "top_map_") run_map(name);
        else if (name.len() > 9 && name.substr(0, 8) == "top_lsnp_") run_lsnp(name);
        else if (name.len() > 9 && name.substr(0, 8) == "top_rule_") run_rules(name);
        else if (name.len() > 12 && name.substr(0, 11) == "top_reserve_") run_reserve(name);
        else if (name.len() > 10 && name.substr(0, 9) == "top_admit_") run_admit(name);
        else if (name.len() > 11 && name.substr(0, 10) == "top_status_") run_status(name);
        else if (name.len() > 11 && name.substr(0, 10) == "top_commit_") run_commit(name);
        else if (name.len() > 10 && name.substr(0, 9) == "top_share_") run_share(name);
        else if (name.len() > 14 && name.substr(0, 13) == "top_drain_move") run_move(name);
        else if (name.len() > 14 && name.substr(0, 13) == "top_stash_mix_") run_stash_mix(name);
        else if (name.len() > 16 && name.substr(0, 15) == "top_stash_close_") run_stash_close(name);
        else if (name.len() > 10 && name.substr(0, 9) == "top_stash_") run_stash(name);
        else if (name.len() > 10 && name.substr(0, 9) == "top_chain_") run_chain(name);
        else if (name.substr(0, 12) == "top_rs_random") random_traffic();
        else tb_fail($sformatf("no test named %s", name));
      end
    endcase
  endtask

  task automatic run_closure(string name);
    fb_tests_closure closure = new(env);
    closure.run_closure(name);
  endtask

  task automatic run_perf(string name);
    fb_tests_perf perf = new(env);
    perf.run_perf(name);
  endtask

  task automatic run_lost(string name);
    fb_tests_lost lost = new(env);
    lost.run_lost(name);
  endtask

  task automatic run_move(string name);
    fb_tests_move move = new(env);
    move.run_move(name);
  endtask

  task automatic run_stash(string name);
    fb_tests_stash stash = new(env);
    stash.run_stash(name);
  endtask

  task automatic run_stash_mix(string name);
    fb_tests_stash_mix mix = new(env);
    mix.run_stash_mix(name);
  endtask

  task automatic run_stash_close(string name);
    fb_tests_stash_close close = new(env);
    close.run_stash_close(name);
  endtask

  task automatic run_chain(string name);
    fb_tests_chain chain = new(env);
    chain.run_chain(name);
  endtask

  task automatic run_offline_sa(string name);
    fb_tests_offline_sa offline_sa = new(env);
    offline_sa.run_offline_sa(name);
  endtask

  task automatic run_wclean(string name);
    fb_tests_wclean wclean = new(env);
    wclean.run_wclean(name);
  endtask

  task automatic run_link(string name);
    fb_tests_link link = new(env);
    link.run_link(name);
  endtask

  task automatic run_map(string name);
    fb_tests_map map = new(env);
    map.run_map(name);
  endtask

  task automatic run_lsnp(string name);
    fb_tests_lsnp lsnp = new(env);
    lsnp.run_lsnp(name);
  endtask

  task automatic run_rules(string name);
    fb_tests_rules rules = new(env);
    rules.run_rules(name);
  endtask

  task automatic run_share(string name);
    fb_tests_share share = new(env);
    share.run_share(name);
  endtask

  task automatic run_reserve(string name);
    fb_tests_reserve reserve = new(env);
    reserve.run_reserve(name);
  endtask

  task automatic run_admit(string name);
    fb_tests_admit admit = new(env);
    admit.run_admit(name);
  endtask

  task automatic run_status(string name);
    fb_tests_status status = new(env);
    status.run_status(name);
  endtask

  task automatic run_commit(string name);
    fb_tests_commit commit = new(env);
    commit.run_commit(name);
  endtask

  virtual task automatic race_test(string name);
    tb_fail($sformatf("no test named %s", name));
  endtask

  // READ SHARED
  task automatic rs_basic();
    line_t line = make_line(5, 3);
    start();

    request(0, REQ_READ_SHARED, line);
    expect_grant(0, line, ST_E, 1'b0);
    expect_true(env.fabric.snoops.sum() == 0, "miss sent a snoop");

    request(1, REQ_READ_SHARED, line);
    expect_grant(1, line, ST_S, 1'b1);
    expect_state(0, line, ST_S);
    expect_true(env.fabric.snoops[SNP_SHARED_FWD] == 1, "second reader did not send one SnpSharedFwd");

    request(2, REQ_READ_SHARED, line);
    expect_grant(2, line, ST_S, 1'b0);
    expect_true(env.fabric.snoops.sum() == 1, "read of a clean shared line sent a snoop");

    env.flush_and_check();
  endtask

  task automatic rs_states();
    line_t line_i = make_line(9, 16);
    line_t line_sc = make_line(9, 17);
    line_t line_sd = make_line(9, 18);
    line_t line_ux_m = make_line(9, 19);
    line_t line_ux_e = make_line(9, 20);
    start();

    // I
    request(0, REQ_READ_SHARED, line_i);
    expect_grant(0, line_i, ST_E, 1'b0);

    // SC
    request(1, REQ_READ_SHARED, line_sc);
    request(2, REQ_READ_SHARED, line_sc);
    request(3, REQ_READ_SHARED, line_sc);
    expect_grant(3, line_sc, ST_S, 1'b0);
    expect_state(1, line_sc, ST_S);
    expect_state(2, line_sc, ST_S);

    // UX with a dirty owner
    request(4, REQ_READ_UNIQUE, line_ux_m);
    expect_state(4, line_ux_m, ST_M);
    request(5, REQ_READ_SHARED, line_ux_m);
    expect_grant(5, line_ux_m, ST_S, 1'b1);
    expect_state(4, line_ux_m, ST_O);

    // SD
    request(6, REQ_READ_UNIQUE, line_sd);
    request(7, REQ_READ_SHARED, line_sd);
    expect_state(6, line_sd, ST_O);
    request(8, REQ_READ_SHARED, line_sd);
    expect_grant(8, line_sd, ST_S, 1'b1);
    expect_state(6, line_sd, ST_O);
    expect_state(7, line_sd, ST_S);

    // UX with a clean owner
    request(9, REQ_READ_SHARED, line_ux_e);
    expect_grant(9, line_ux_e, ST_E, 1'b0);
    request(10, REQ_READ_SHARED, line_ux_e);
    expect_grant(10, line_ux_e, ST_S, 1'b1);
    expect_state(9, line_ux_e, ST_S);

    // SD again after the clean owner became a sharer
    request(11, REQ_READ_SHARED, line_ux_e);
    expect_grant(11, line_ux_e, ST_S, 1'b0);

    env.flush_and_check();
  endtask

  // EVICTIONS
  task automatic evict();
    line_t line_clean = make_line(21, 40);
    line_t line_dirty = make_line(21, 41);
    line_t line_owner = make_line(21, 42);
    line_t line_sharer = make_line(21, 43);
    start();

    request(0, REQ_READ_SHARED, line_clean);
    request(0, REQ_EVICT_CLEAN, line_clean);
    request(1, REQ_READ_SHARED, line_clean);
    expect_grant(1, line_clean, ST_E, 1'b0);

    request(2, REQ_READ_UNIQUE, line_dirty);
    request(2, REQ_EVICT_DIRTY, line_dirty);
    env.wait_quiet(50);
    request(3, REQ_READ_SHARED, line_dirty);
    expect_grant(3, line_dirty, ST_E, 1'b0);

    // Owner of an SD line leaves first, then a sharer
    request(4, REQ_READ_UNIQUE, line_owner);
    request(5, REQ_READ_SHARED, line_owner);
    expect_state(4, line_owner, ST_O);
    request(4, REQ_EVICT_DIRTY, line_owner);
    request(6, REQ_READ_SHARED, line_owner);
    expect_grant(6, line_owner, ST_S, 1'b0);
    request(5, REQ_EVICT_CLEAN, line_owner);
    request(6, REQ_EVICT_CLEAN, line_owner);
    request(7, REQ_READ_SHARED, line_owner);
    expect_grant(7, line_owner, ST_E, 1'b0);

    // Sharers of an SC line leave one by one
    request(8, REQ_READ_SHARED, line_sharer);
    request(9, REQ_READ_SHARED, line_sharer);
    request(8, REQ_EVICT_CLEAN, line_sharer);
    request(9, REQ_EVICT_CLEAN, line_sharer);
    request(10, REQ_READ_UNIQUE, line_sharer);
    expect_true(env.agents[10].state_of(line_sharer) == ST_M, "ReadUnique did not end in M");
    request(10, REQ_EVICT_DIRTY, line_sharer);

    env.flush_and_check();
  endtask

  // A snoop for another agent's request reaches the owner while its EvictDirty is pending
  task automatic evict_crossing();
    int crossings = 0;
    line_t line;
    start();

    for (int round = 0; round < 24; round++) begin
      int owner = round % 4;
      int reader = 4 + round % 4;
      int spacing = round % 8;
      bit unique_read = round >= 16;
      line = make_line(100 + round, 64 + round);

      request(owner, REQ_READ_UNIQUE, line);
      void'(env.agents[owner].store(line));
      if (unique_read) void'(env.agents[reader].read_unique(line));
      else void'(env.agents[reader].read_shared(line));
      env.cycles(spacing);
      if (!env.agents[owner].evict(line)) tb_fail("owner could not evict");
      env.wait_agent(owner);
      env.wait_agent(reader);
      if (env.agents[owner].buffer_snoops != 0) crossings++;
      env.agents[owner].buffer_snoops = 0;
      expect_state(reader, line, unique_read ? ST_M : ST_S);
      expect_state(owner, line, ST_I);
    end

    $display("INFO: %0d of 24 rounds crossed a snoop with the pending eviction", crossings);
    expect_true(crossings > 0, "no round produced a snoop crossing an eviction");
    env.flush_and_check();
  endtask

  // SF VICTIMS
  task automatic victim(bit hold_w);
    int unsigned count = SfWays + 8;
    int unsigned set = 7;
    int unsigned backinv_before;
    int reader = int'(knobs.agents) >= 24 ? 16 : 8;
    line_t line;
    start();
    for (int idx = 0; idx < 8; idx++) env.agents[idx].capacity = 8;

    if (hold_w) begin
      env.mem.hold_wready = 1'b1;
      env.idle_exempt = 4000;
    end

    for (int idx = 0; idx < int'(count); idx++) begin
      line = make_line(idx + 1, set);
      request(idx % 8, REQ_READ_UNIQUE, line);
    end
    backinv_before = env.fabric.snoops[SNP_CLEAN_INVALID];
    expect_true(backinv_before >= count - SfWays, $sformatf("%0d lines in one set caused only %0d back-invalidations",
                                                           count, backinv_before));

    // Dirty evictions and new reads reuse slots while W is held
    if (hold_w) begin
      for (int idx = 0; idx < 8; idx++) env.agents[idx].flush_some();
      for (int idx = 0; idx < 24; idx++) void'(env.agents[8 + idx % 8].read_shared(make_line(200 + idx, 300 + idx)));
      env.cycles(3000);
      env.mem.hold_wready = 1'b0;
      env.idle_exempt = 0;
    end
    env.wait_quiet(50);

    // Re-read every line from memory
    for (int idx = 0; idx < int'(count); idx++) begin
      line = make_line(idx + 1, set);
      if (env.agents[reader + idx % 8].read_shared(line)) env.wait_agent(reader + idx % 8);
    end

    env.flush_and_check();
  endtask

  // RANDOM TRAFFIC
  function void start_random(int unsigned ops_total);
    line_t lines[$];
    int unsigned sets = 3;
    void'($value$plusargs("sets=%d", sets));
    if (sets == 0) sets = 1;
    for (int idx = 0; idx < int'(knobs.lines); idx++) lines.push_back(make_line(1 + idx / sets, 512 + idx % sets));
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      env.agents[agent].lines = lines;
      env.agents[agent].mode = fb_agent::MODE_RANDOM;
      env.agents[agent].ops_left = ops_total / knobs.agents + 1;
      env.agents[agent].rate_permille = 50;
      env.agents[agent].max_outstanding = 2;
    end
  endfunction

  function bit random_done();
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      if (env.agents[agent].ops_left != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic random_traffic();
    start();
    start_random(knobs.ops);
    while (!random_done()) env.cycles(100);
    env.flush_and_check();
    env.report();
  endtask

  // RESET IN TRAFFIC
  task automatic reset_midtraffic();
    int unsigned in_bp_pct;
    logic [ApbDataW-1:0] rdata;
    bit err;
    int waits;
    line_t line = make_line(77, 77);
    start();
    start_random(knobs.ops);
    env.cycles(1500 + fb_rand::below(500));

    // Reset lands between edges
    #3;
    vif.rst_n = 1'b0;
    env.cycles(20);
    vif.rst_n = 1'b1;

    // APB in the first cycle after reset, behind the two-flop reset synchronizer
    env.cycles(1);
    env.apb.transfer(1'b0, '0, '0, rdata, err, waits);
    expect_true(waits == fb_apb::WaitStates,
                $sformatf("APB access right after reset took %0d wait states", waits));
    expect_true(!err && rdata == 32'h4642_0004,
                $sformatf("ID read right after reset returned 0x%08h, error %0b", rdata, err));

    // A request waits in the fabric for the first credit, with no random hold-back on REQ in
    in_bp_pct = knobs.in_bp_pct;
    knobs.in_bp_pct = 0;
    void'(env.agents[0].read_shared(line));
    while (env.fabric.first_credit_cycle == 0) env.cycles(1);
    expect_true(env.fabric.first_credit_cycle - env.reset_release >= 256,
                $sformatf("first REQ credit %0d cycles after reset, before SF initialization could finish",
                          env.fabric.first_credit_cycle - env.reset_release));
    env.cycles(2);
    expect_true(env.fabric.req_sent != 0 && env.fabric.last_req_cycle == env.fabric.first_credit_cycle + 1,
                "request was not sent in the first cycle after the credit");
    knobs.in_bp_pct = in_bp_pct;
    env.wait_agent(0);
    expect_grant(0, line, ST_E, 1'b0);

    start_random(knobs.ops);
    while (!random_done()) env.cycles(100);
    env.flush_and_check();
    env.report();
  endtask

  // LATENCY
  task automatic latency();
    line_t line = make_line(300, 900);
    longint unsigned ar_cycles;
    longint unsigned snp_cycles;
    longint unsigned worst;
    start();

    env.mem.first_ar_cycle = 0;
    env.mem.watch_ar = 1'b1;
    void'(env.agents[0].read_shared(line));
    while (env.mem.first_ar_cycle == 0) env.cycles(1);
    ar_cycles = env.mem.first_ar_cycle - env.fabric.last_req_cycle;
    env.mem.watch_ar = 1'b0;
    env.wait_agent(0);
    env.wait_quiet(50);

    env.fabric.first_snp_cycle = 0;
    env.fabric.watch_snp = 1'b1;
    void'(env.agents[1].read_shared(line));
    while (env.fabric.first_snp_cycle == 0) env.cycles(1);
    snp_cycles = env.fabric.first_snp_cycle - env.fabric.last_req_cycle;
    env.fabric.watch_snp = 1'b0;
    env.wait_agent(1);

    worst = ar_cycles > snp_cycles ? ar_cycles : snp_cycles;
    $display("FIGURE latency_ar_cycles %0d", ar_cycles);
    $display("FIGURE latency_snp_cycles %0d", snp_cycles);
    $display("FIGURE latency_cycles %0d", worst);
    expect_true(worst <= 8, $sformatf("unloaded latency %0d cycles is above the 8-cycle target", worst));
    env.flush_and_check();
  endtask

  // STREAMING READ MISSES
  task automatic stream();
    int unsigned warmup = 1500;
    int unsigned window = 6000;
    int unsigned grants_before = 0;
    int unsigned grants_after = 0;
    real rate;
    start();

    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      env.agents[agent].mode = fb_agent::MODE_STREAM;
      env.agents[agent].ops_left = 1000000;
      env.agents[agent].capacity = IsLarge ? 6 : 12;
      env.agents[agent].max_outstanding = IsLarge ? 2 : 8;
      env.agents[agent].random_qos = 1'b0;
      env.agents[agent].stream_next = line_t'((longint'(agent + 1) << 20) + longint'(agent * 32));
      env.agents[agent].stream_stride = 1;
    end
    env.cycles(warmup);
    foreach (env.agents[agent]) grants_before += env.agents[agent].grants;
    env.cycles(window);
    foreach (env.agents[agent]) grants_after += env.agents[agent].grants;
    rate = real'(grants_after - grants_before) / real'(window);
    $display("FIGURE stream_lines_per_cycle %0.3f", rate);

    foreach (env.agents[agent]) env.agents[agent].ops_left = 0;
    env.flush_and_check();
    env.report();
    if (IsLarge) begin
      expect_true(rate >= 0.45, $sformatf("streaming rate %0.3f lines per cycle is below the 0.45 target", rate));
    end else begin
      $display("INFO: the 0.45 target is stated for 64 agents, so the Small build only reports its rate");
    end
  endtask
endclass
