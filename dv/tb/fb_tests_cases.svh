class fb_tests_cases extends fb_tests_cfg;
  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "top_case_clean_invalid_requester": case_clean_invalid_requester();
      "top_case_offline_cleaninvalid_snoop": case_offline_cleaninvalid_snoop();
      "top_case_offline_evict": case_offline_evict();
      "top_case_offline_install": case_offline_install();
      "top_case_offline_victim_snoop": case_offline_victim_snoop();
      "top_case_pipe_bypass_distance4": case_pipe_bypass_distance4();
      "top_case_upgrade_after_invalidation": case_upgrade_after_invalidation();
      default: super.run(name);
    endcase
  endtask

  // Withhold SNP credits and use up the ones the slice holds, so that the next snoop waits at the port. The
  // blocking ReadUnique completes once the credits come back.
  task automatic block_snoops(int blocker, line_t line);
    int unsigned quiet_count = 0;
    int unsigned quiet_cycles = 0;
    for (int agent = 32; agent < 48; agent++) request(agent, REQ_READ_SHARED, line);
    env.fabric.hold_channel[fb_fabric::ChSnp] = 1'b1;
    env.idle_exempt = 20000;
    void'(env.agents[blocker].read_unique(line));
    env.cycles(20);
    while (env.fabric.snoops.sum() != quiet_count || quiet_cycles < 100) begin
      if (env.fabric.snoops.sum() != quiet_count) quiet_cycles = 0;
      else quiet_cycles++;
      quiet_count = env.fabric.snoops.sum();
      env.cycles(1);
    end
    expect_true(env.agents[blocker].busy(), "the blocking ReadUnique finished while SNP credits were withheld");
    if (env.fabric.out_held[fb_fabric::ChSnp] != 0) begin
      $display("INFO: the slice stopped sending snoops with %0d SNP credits left", env.fabric.out_held[fb_fabric::ChSnp]);
    end
  endtask

  task automatic release_snoops();
    env.fabric.hold_channel[fb_fabric::ChSnp] = 1'b0;
    env.idle_exempt = 0;
  endtask

  task automatic go_offline(int agent);
    reg_write(RegCfgOnline0, ~(32'h1 << agent));
    fbm_set_online(agent, 0);
    commit_expect(1'b1, $sformatf("agent %0d offline", agent));
  endtask

  task automatic expect_not_done(int unsigned cycles, string what);
    logic [ApbDataW-1:0] status;
    longint unsigned finish = now + cycles;
    while (now < finish) begin
      reg_read(RegStatus, status);
      if (status[StDone] || !status[StBusy]) tb_fail($sformatf("%s: STATUS 0x%08h shows the commit finished", what, status));
      env.cycles(50);
    end
  endtask

  task automatic case_clean_invalid_requester();
    line_t line = make_line(2200, 540);
    start();
    make_dirty(0, line);
    do_request(0, REQ_CLEAN_INVALID, line);
    expect_state(0, line, ST_I);
    request(1, REQ_READ_SHARED, line);
    expect_grant(1, line, ST_E, 1'b0);
    env.flush_and_check();
  endtask

  task automatic case_offline_cleaninvalid_snoop();
    line_t line = make_line(2210, 541);
    longint unsigned begin_cycle;
    logic [ApbDataW-1:0] status;
    start();
    make_dirty(0, line);
    block_snoops(48, make_line(2211, 542));
    void'(env.agents[1].clean_invalid(line));
    env.cycles(50);
    go_offline(0);
    expect_not_done(2000, "offline while a CleanInvalid snoop waits");
    release_snoops();

    // The CleanInvalid's RSP_COMP may still be on its way when STATUS turns done, so allow a few cycles
    begin_cycle = now;
    do begin
      reg_read(RegStatus, status);
      if (now - begin_cycle > 30000) tb_fail("offline operation not done after 30000 cycles");
    end while (!status[StDone]);
    env.cycles(20);
    expect_true(!env.agents[1].busy(), "offline operation finished before the CleanInvalid completed");
    expect_true(env.agents[0].state.num() == 0 && env.agents[0].evict_buf.num() == 0, "offline agent still holds lines");
    request(2, REQ_READ_SHARED, line);
    expect_grant(2, line, ST_E, 1'b0);
    env.flush_and_check();
  endtask

  task automatic case_offline_evict();
    line_t line = make_line(2220, 543);
    line_t other = make_line(2221, 544);
    longint unsigned cycles;
    int unsigned errors_before;
    start();
    make_dirty(0, line);
    go_offline(0);
    errors_before = env.agents[0].errors;
    void'(env.agents[0].evict(line));
    void'(env.agents[0].read_shared(other));
    env.wait_agent(0);
    expect_true(env.agents[0].errors == errors_before + 1, "offline agent's ReadShared was not refused");
    wait_commit(30000, "agent offline", cycles);
    request(1, REQ_READ_SHARED, line);
    expect_grant(1, line, ST_E, 1'b0);
    env.flush_and_check();
  endtask

  task automatic case_offline_install();
    line_t line = make_line(2230, 545);
    longint unsigned cycles;
    int unsigned errors_before;
    start();
    knobs.mem_lat_min = 600;
    knobs.mem_lat_max = 600;
    void'(env.agents[1].read_unique(line));
    env.cycles(4);
    void'(env.agents[0].read_unique(line));
    env.cycles(4);
    go_offline(0);
    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;
    env.wait_agent(0);
    expect_grant(0, line, ST_M, 1'b1);
    wait_commit(30000, "agent offline", cycles);
    expect_true(env.agents[0].state.num() == 0, "offline agent still holds the line it installed after the commit");
    errors_before = env.agents[0].errors;
    void'(env.agents[0].read_shared(make_line(2231, 546)));
    env.wait_agent(0);
    expect_true(env.agents[0].errors == errors_before + 1, "request of an offline agent was not refused");
    request(2, REQ_READ_SHARED, line);
    env.flush_and_check();
  endtask

  task automatic case_offline_victim_snoop();
    line_t lines[$];
    line_t line = make_line(2240, 547);
    line_t newcomer = make_line(2240 + SfWays, 547);
    longint unsigned cycles;
    start();

    // The line is the only UX entry of a full set, so the next miss there takes it as the victim
    make_dirty(0, line);
    for (int idx = 1; idx < int'(SfWays); idx++) begin
      request(2 + idx % 8, REQ_READ_SHARED, make_line(2240 + idx, 547));
      request(10 + idx % 8, REQ_READ_SHARED, make_line(2240 + idx, 547));
    end
    block_snoops(48, make_line(2300, 548));
    void'(env.agents[1].read_shared(newcomer));
    env.cycles(50);
    go_offline(0);
    expect_not_done(2000, "offline while a victim snoop of the agent waits");
    release_snoops();
    wait_commit(30000, "agent offline", cycles);
    expect_true(env.agents[0].state.num() == 0 && env.agents[0].evict_buf.num() == 0, "offline agent still holds lines");
    env.wait_agent(1);
    request(20, REQ_READ_SHARED, line);
    env.flush_and_check();
  endtask

  task automatic case_pipe_bypass_distance4();
    line_t first;
    line_t second;
    line_t other;
    int way_first;
    int way_second;
    start();
    calibrate();

    for (int round = 0; round < 6; round++) begin
      int spacing = 3 + round % 3;
      int unsigned set = 560 + 16 * round;

      // All ways but one are taken, so the second miss must choose a victim
      for (int idx = 0; idx < int'(SfWays) - 1; idx++) request(16 + idx % 16, REQ_READ_UNIQUE, make_line(2400 + idx, set));
      first = make_line(2500, set);
      second = make_line(2501, set);
      other = make_line(2502, set + 8);
      void'(env.agents[0].read_shared(first));
      env.cycles(2);
      void'(env.agents[2].read_shared(other));
      env.cycles(spacing - 2);
      void'(env.agents[1].read_shared(second));
      env.wait_agent(0);
      env.wait_agent(1);
      env.wait_agent(2);
      env.wait_quiet(20);
      find_way(first, way_first);
      find_way(second, way_second);
      expect_true(way_first != way_second, $sformatf("lines 0x%0h and 0x%0h share way %0d", first, second, way_first));
      env.flush_and_check();
    end
  endtask

  task automatic case_upgrade_after_invalidation();
    line_t line = make_line(2600, 549);
    start();
    for (int round = 0; round < 4; round++) begin
      line = make_line(2600 + round, 549 + round);
      request(0, REQ_READ_SHARED, line);
      request(1, REQ_READ_SHARED, line);
      void'(env.agents[1].issue(REQ_READ_UNIQUE, line));
      env.cycles(1 + round);
      void'(env.agents[0].upgrade(line));
      env.wait_agent(0);
      env.wait_agent(1);
      expect_with_data(0, line, 1'b1, "Upgrade after the copy was invalidated");
      expect_state(1, line, ST_I);
      expect_state(0, line, ST_M);
      request(0, REQ_EVICT_DIRTY, line);
    end
    env.flush_and_check();
  endtask
endclass
