class fb_tests_perf extends fb_tests_cases;
  localparam int unsigned PerfFwdSnp = 5;
  localparam int unsigned PerfSpecRead = 6;
  localparam int unsigned PerfSpecCancel = 7;
  localparam int unsigned PerfAxiRead = 8;
  localparam int unsigned PerfBackinv = 10;
  localparam int unsigned PerfReplay = 13;
  localparam int unsigned PerfAtomic = 14;
  localparam int unsigned PerfCounters = 22;

  localparam logic [ApbDataW-1:0] ControlSpecOn = 32'h0000_0321;
  localparam logic [ApbDataW-1:0] ControlSpecOff = 32'h0000_0320;

  int unsigned ar_base;
  int unsigned forward_base;
  int unsigned clean_invalid_base;
  string mismatches[$];

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_perf(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    case (name)
      "top_perf_spec_replay": perf_spec_replay();
      "top_perf_latency_spec_off": latency_spec_off();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  function int unsigned forward_snoops();
    return env.fabric.snoops[SNP_SHARED_FWD] + env.fabric.snoops[SNP_UNIQUE_FWD] +
        env.fabric.snoops[SNP_UNIQUE_FWD_CLEAN];
  endfunction

  // Clear every counter once the slice is quiet, and take the testbench counts as the new base
  task automatic begin_phase();
    env.wait_quiet(50);
    for (int idx = 0; idx < int'(PerfCounters); idx++) reg_write(RegPerf0 + 4 * idx, '0);
    ar_base = env.mem.ar_count;
    forward_base = forward_snoops();
    clean_invalid_base = env.fabric.snoops[SNP_CLEAN_INVALID];
  endtask

  // A wrong count is kept and the run goes on, so that one log shows every counter of every phase
  task automatic check_counter(string phase, int unsigned index, int unsigned want);
    logic [ApbDataW-1:0] value;
    reg_read(RegPerf0 + 4 * index, value);
    $display("INFO: %s: PERF%0d reads %0d, expected %0d", phase, index, value, want);
    if (value != want) mismatches.push_back($sformatf("%s: PERF%0d reads %0d, expected %0d", phase, index, value, want));
  endtask

  // A busy replay is retried at most once per 8-cycle timer tick while no back-invalidation is released
  task automatic check_counter_range(string phase, int unsigned index, int unsigned low, int unsigned high);
    logic [ApbDataW-1:0] value;
    reg_read(RegPerf0 + 4 * index, value);
    $display("INFO: %s: PERF%0d reads %0d, expected %0d to %0d", phase, index, value, low, high);
    if ((value < low) || (value > high)) begin
      mismatches.push_back($sformatf("%s: PERF%0d reads %0d, expected %0d to %0d", phase, index, value, low, high));
    end
  endtask

  function void check_seen(string phase, string what, int unsigned seen, int unsigned want);
    $display("INFO: %s: %s %0d, expected %0d", phase, what, seen, want);
    if (seen != want) mismatches.push_back($sformatf("%s: %s %0d, expected %0d", phase, what, seen, want));
  endfunction

  task automatic set_speculation(bit enable);
    reg_write(RegCfgControl, enable ? ControlSpecOn : ControlSpecOff);
    commit_and_wait(200, enable ? "speculation on" : "speculation off");
  endtask

  // Each miss is sent alone, so the read register is free at its admission
  task automatic single_misses(string phase, int first_agent, int count, int unsigned tag, int unsigned set);
    int unsigned ar_seen;
    line_t line;
    begin_phase();
    for (int idx = 0; idx < count; idx++) begin
      line = make_line(tag, set + idx);
      request(first_agent + idx, REQ_READ_SHARED, line);
      expect_grant(first_agent + idx, line, ST_E, 1'b0);
    end
    env.wait_quiet(50);
    ar_seen = env.mem.ar_count - ar_base;
    check_seen(phase, "AR handshakes", ar_seen, count);
    check_counter(phase, PerfSpecRead, count);
    check_counter(phase, PerfSpecCancel, 0);
    check_counter(phase, PerfAxiRead, ar_seen);
    check_counter(phase, PerfReplay, 0);
  endtask

  // UNLOADED MISS WITH SPECULATION OFF
  // The miss reads memory only from its first pass, so the figure is reported and not held to the 8-cycle target,
  // which the slice meets in its reset configuration.
  task automatic latency_spec_off();
    line_t line = make_line(310, 910);
    longint unsigned ar_cycles;
    start();
    set_speculation(1'b0);
    env.wait_quiet(50);

    begin_phase();
    env.mem.first_ar_cycle = 0;
    env.mem.watch_ar = 1'b1;
    void'(env.agents[0].read_shared(line));
    while (env.mem.first_ar_cycle == 0) env.cycles(1);
    ar_cycles = env.mem.first_ar_cycle - env.fabric.last_req_cycle;
    env.mem.watch_ar = 1'b0;
    env.wait_agent(0);
    expect_grant(0, line, ST_E, 1'b0);
    env.wait_quiet(50);

    $display("FIGURE latency_spec_off_ar_cycles %0d", ar_cycles);
    expect_true(ar_cycles > 4, $sformatf("AR %0d cycles after the REQ flit with speculation off", ar_cycles));
    check_counter("speculation off", PerfSpecRead, 0);
    check_seen("speculation off", "AR handshakes", env.mem.ar_count - ar_base, 1);
    env.flush_and_check();
    if (mismatches.size() != 0) tb_fail($sformatf("%0d counts wrong, first: %s", mismatches.size(), mismatches[0]));
  endtask

  // SPECULATIVE READS, CANCELS AND REPLAYS
  task automatic perf_spec_replay();
    int forwards = 4;
    int atomics = 6;
    int owner_base = 8;
    int ways = int'(SfWays);
    int requester = 2 * ways < int'(knobs.agents) ? 2 * ways : int'(knobs.agents) - 1;
    int unsigned ar_seen;
    longint unsigned first_issue;
    longint unsigned miss_issue;
    longint unsigned miss_wait;
    line_t line;
    line_t lines[$];
    line_t extra = make_line(4390, 640);
    start();

    // Misses served by memory
    single_misses("misses", 0, 8, 4000, 600);

    // Reads forwarded by dirty owners
    for (int idx = 0; idx < 2 * forwards; idx++) make_dirty(owner_base + idx, make_line(4100 + idx, 620 + idx));
    begin_phase();
    for (int idx = 0; idx < 2 * forwards; idx++) begin
      line = make_line(4100 + idx, 620 + idx);
      if (idx < forwards) begin
        request(idx, REQ_READ_SHARED, line);
        expect_grant(idx, line, ST_S, 1'b1);
        expect_state(owner_base + idx, line, ST_O);
      end else begin
        request(idx, REQ_READ_UNIQUE, line);
        expect_grant(idx, line, ST_M, 1'b1);
        expect_state(owner_base + idx, line, ST_I);
      end
    end
    env.wait_quiet(50);
    ar_seen = env.mem.ar_count - ar_base;
    $display("INFO: forwards: %0d AR handshakes for %0d forwarded reads", ar_seen, 2 * forwards);
    check_seen("forwards", "forwarding snoops", forward_snoops() - forward_base, 2 * forwards);
    check_counter("forwards", PerfFwdSnp, 2 * forwards);
    check_counter("forwards", PerfSpecRead, 2 * forwards);
    check_counter("forwards", PerfSpecCancel, 2 * forwards);
    check_counter("forwards", PerfAxiRead, ar_seen);
    check_counter("forwards", PerfReplay, 0);

    // Replay on a set with every way busy. Each way is held by a ReadUnique whose owner answers late, the first
    // owner long before the others. SNP_UNIQUE_FWD needs no completion pass, which keeps other operations on the set
    // away from the reissue.
    set_speculation(1'b0);
    for (int way = 0; way < ways; way++) begin
      lines.push_back(make_line(4200 + way, 640));
      make_dirty(way, lines[way]);
    end
    begin_phase();
    for (int way = 0; way < ways; way++) env.agents[way].snoop_delay = way == 0 ? 600 : 2500;
    first_issue = now;
    foreach (lines[way]) begin
      if (!env.agents[ways + way].read_unique(lines[way])) tb_fail("replay: a ReadUnique could not issue");
      env.cycles(16);
    end
    env.cycles(100);
    if (!env.agents[requester].read_shared(extra)) tb_fail("replay: the miss could not issue");
    miss_issue = now;
    while (now < first_issue + 550) env.cycles(1);
    expect_true(env.agents[requester].busy(), "replay: the miss finished while every way of its set was busy");
    env.wait_agent(requester);
    miss_wait = now - miss_issue;
    expect_grant(requester, extra, ST_E, 1'b0);
    for (int way = 0; way < ways; way++) env.wait_agent(ways + way);
    for (int way = 0; way < ways; way++) env.agents[way].snoop_delay = 0;
    env.wait_quiet(50);
    ar_seen = env.mem.ar_count - ar_base;
    check_seen("replay", "AR handshakes", ar_seen, 1);
    check_seen("replay", "SnpCleanInvalid of the victim", env.fabric.snoops[SNP_CLEAN_INVALID] - clean_invalid_base, 1);
    check_counter_range("replay", PerfReplay, 2, int'(miss_wait / 8) + 2);
    check_counter("replay", PerfSpecRead, 0);
    check_counter("replay", PerfSpecCancel, 0);
    check_counter("replay", PerfAxiRead, ar_seen);
    check_counter("replay", PerfBackinv, 1);

    // Speculation on again
    set_speculation(1'b1);
    single_misses("speculation on again", 0, 4, 4010, 660);

    // Far atomics one at a time, on lines that no agent holds and on lines that another agent holds
    for (int idx = 1; idx < atomics; idx += 2) request(8 + idx, REQ_READ_SHARED, make_line(4400 + idx, 680 + idx));
    begin_phase();
    for (int idx = 0; idx < atomics; idx++)
      do_atomic(idx, make_line(4400 + idx, 680 + idx), ATOMIC_ADD, 1'b1, 8 * (idx % 4), 64'(idx + 1));
    env.wait_quiet(50);
    ar_seen = env.mem.ar_count - ar_base;
    check_counter("atomics", PerfAtomic, atomics);
    check_counter("atomics", PerfAxiRead, ar_seen);
    check_counter("atomics", PerfReplay, 0);

    env.flush_and_check();
    if (mismatches.size() != 0) tb_fail($sformatf("%0d counts wrong, first: %s", mismatches.size(), mismatches[0]));
  endtask
endclass
