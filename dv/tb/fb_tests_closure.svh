class fb_tests_closure extends fb_tests_cases;
  // STATUS.OFFLINE_TAG_LOST, STATUS.REJECT_TAG_LOST and the OFFLINE_TAG_LOST error code
  localparam int unsigned StOfflineTagLost = 12;
  localparam int unsigned StRejectTagLost = 13;
  localparam int unsigned ErrOfflineTagLost = 10;

  localparam longint unsigned WayDisableBound = 6000;  // cycles from the commit to STATUS done

  int unsigned acquisitions[NumAgents];
  int unsigned seen_grants[NumAgents];
  int unsigned contended_cycles = 0;
  int unsigned outstanding_cycles = 0;  // cycles in which every contended line had a request outstanding
  line_t steer_extra[$];  // further lines that steer places, read by agents 48 to 59

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_closure(string name);
    case (name)
      "top_sweep_hold": sweep_hold();
      "top_sweep_hold_end": sweep_hold_end();
      "top_sweep_hold_release": sweep_hold_release();
      "top_sweep_flag_drop": sweep_flag_drop();
      "top_offline_grant": offline_grant();
      "top_err_two_snoop": err_two_snoop();
      "top_err_two_mem": err_two_mem();
      "top_offline_tag_lost": offline_tag_lost();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  function logic [ApbDataW-1:0] all_ways();
    return (32'h1 << SfWays) - 1;
  endfunction

  function int unsigned acquired();
    int unsigned sum = 0;
    foreach (acquisitions[agent]) sum += acquisitions[agent];
    return sum;
  endfunction

  // LOCK HANDOFF CONTENTION
  // Every agent of the group spins on the line: ReadShared while it holds nothing, Upgrade from S or O, and one
  // store for each unique grant.
  function void handoff_step(int first, int count, line_t line);
    for (int agent = first; agent < first + count; agent++) begin
      fb_agent cache = env.agents[agent];
      if (cache.busy() || !fb_rand::percent(30)) continue;
      case (cache.state_of(line))
        ST_I: void'(cache.read_shared(line));
        ST_S, ST_O: void'(cache.upgrade(line));
        default: begin
          if (cache.grants != seen_grants[agent]) begin
            seen_grants[agent] = cache.grants;
            void'(cache.store(line));
            acquisitions[agent]++;
          end
        end
      endcase
    end
  endfunction

  // Group idx of eight agents contends for lines[idx]
  task automatic contend(line_t lines[$], int count);
    bit outstanding;
    repeat (count) begin
      outstanding = 1'b1;
      foreach (lines[idx]) begin
        handoff_step(8 * idx, 8, lines[idx]);
        outstanding &= group_busy(8 * idx);
      end
      contended_cycles++;
      if (outstanding) outstanding_cycles++;
      env.cycles(1);
    end
  endtask

  function bit group_busy(int first);
    for (int agent = first; agent < first + 8; agent++) begin
      if (env.agents[agent].busy()) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Contend while STATUS is polled, until the commit is done or the limit has passed
  task automatic contend_until_done(line_t lines[$], longint unsigned begin_cycle, longint unsigned limit,
                                    output longint unsigned cycles, output bit done);
    logic [ApbDataW-1:0] status;
    done = 1'b0;
    while (!done && now - begin_cycle <= limit) begin
      contend(lines, 40);
      reg_read(RegStatus, status);
      done = status[StIdle] && !status[StBusy] && status[StDone];
    end
    cycles = now - begin_cycle;
  endtask

  task automatic stop_contention(line_t lines[$]);
    foreach (lines[idx]) begin
      for (int agent = 8 * idx; agent < 8 * idx + 8; agent++) env.wait_agent(agent);
    end
  endtask

  task automatic stop_background();
    for (int agent = 48; agent < 60; agent++) env.agents[agent].ops_left = 0;
    for (int agent = 48; agent < 60; agent++) env.wait_agent(agent);
  endtask

  function void sync_grants();
    foreach (seen_grants[agent]) seen_grants[agent] = env.agents[agent].grants;
  endfunction

  // With a single allocatable way a miss can only allocate there, so each line lands in that way. Agent
  // 8 * (first_group + idx) reads lines[idx].
  task automatic steer(int way, line_t lines[$], int first_group = 0);
    reg_write(RegCfgWayEnable, 32'h1 << way);
    commit_and_wait(30000, $sformatf("every way but %0d disabled", way));
    foreach (lines[idx]) request(8 * (first_group + idx), REQ_READ_SHARED, lines[idx]);
    foreach (steer_extra[idx]) begin
      if (!env.agents[48 + idx % 12].read_shared(steer_extra[idx])) tb_fail("steering: a further line could not issue");
    end
    foreach (steer_extra[idx]) env.wait_agent(48 + idx % 12);
    reg_write(RegCfgWayEnable, all_ways());
    commit_and_wait(30000, "every way enabled again");
    expect_reg(RegWayState, '1, (all_ways() << 16) | all_ways(), "WAY_STATE after the ways were enabled again");

    // The SF macro rows confirm the placement
    foreach (lines[idx]) begin
      int found;
      find_way(lines[idx], found);
      expect_true(found == way, $sformatf("line 0x%0h was allocated in way %0d, expected way %0d", lines[idx], found, way));
    end
  endtask

  task automatic disable_way(int way);
    logic [ApbDataW-1:0] status;
    reg_write(RegCfgWayEnable, all_ways() & ~(32'h1 << way));
    reg_write(RegCommit, 32'h1);
    reg_read(RegStatus, status);
    expect_true(!status[StRejected] && !status[StDone], $sformatf("way %0d disable: STATUS 0x%08h after the commit", way,
                                                                 status));
  endtask

  // Plain reads after the steering put the lines outside the steered way, where a second steering would drain the
  // first way into its own. Agent 8 * (first_group + idx) reads lines[idx].
  task automatic place_others(int way, line_t lines[$], int first_group);
    int found;
    foreach (lines[idx]) begin
      request(8 * (first_group + idx), REQ_READ_SHARED, lines[idx]);
      find_way(lines[idx], found);
      expect_true(found != way, $sformatf("line 0x%0h was allocated in way %0d, which is to be drained", lines[idx], way));
    end
  endtask

  // SWEEP OVER A BUSY WAY
  task automatic sweep_hold();
    int way = 5;
    line_t lines[$];
    longint unsigned begin_cycle;
    longint unsigned cycles;
    logic [ApbDataW-1:0] moved;
    logic [ApbDataW-1:0] backinv;
    int found;
    int unsigned handoffs_before;
    bit done;
    start();
    calibrate();
    clear_errors();

    lines.push_back(make_line(3000, 650));
    steer(way, lines);

    sync_grants();
    contend(lines, 2000);
    expect_true(acquired() != 0, "no agent took the line before the disable");
    handoffs_before = acquired();

    reg_write(RegPerf0 + 4 * PerfDrainMoved, 0);
    reg_write(RegPerf0 + 4 * PerfDrainBackinv, 0);
    contended_cycles = 0;
    outstanding_cycles = 0;
    begin_cycle = now;
    disable_way(way);
    contend_until_done(lines, begin_cycle, WayDisableBound, cycles, done);
    $display("INFO: way %0d drained %0d cycles after the commit, %0d handoffs meanwhile", way, cycles,
             acquired() - handoffs_before);
    $display("INFO: a request of the line was outstanding in %0d of %0d contended cycles of the drain",
             outstanding_cycles, contended_cycles);
    expect_true(done, $sformatf("way disable not done %0d cycles after the commit, bound %0d", cycles, WayDisableBound));
    contend(lines, 200);
    stop_contention(lines);

    // The set has free ways, so the entry moves and no holder is snooped for the drain
    reg_read(RegPerf0 + 4 * PerfDrainMoved, moved);
    reg_read(RegPerf0 + 4 * PerfDrainBackinv, backinv);
    $display("INFO: PERF16 %0d, PERF17 %0d", moved, backinv);
    expect_true(moved == 1 && backinv == 0,
                $sformatf("PERF16 %0d and PERF17 %0d, expected the contended entry moved once", moved, backinv));
    find_way(lines[0], found);
    expect_true(found != way, $sformatf("the contended line is still in way %0d after the drain", way));
    expect_true(acquired() > handoffs_before, "no handoff completed while the way drained");
    expect_reg(RegWayDrained, 32'h1 << way, 32'h1 << way, "WAY_DRAINED after the disable");
    expect_reg(RegWayState, (32'h1 << way) | (32'h1 << (16 + way)), 32'h0, "WAY_STATE after the disable");
    expect_no_error("sweep over a busy way");
    env.flush_and_check();
  endtask

  // The sweep must hold a request only while it will pass the set again. Two lines sit in the drained way in the
  // last set of each pipe, two more in another way of the same sets, so the sweep ends right after it finds them
  // busy, and two in another way of sets in the middle, which the sweep passes and leaves. Three rounds vary the
  // way, the sweep share and the snoop answer delay. In the fourth, the way also holds a line in each of the 48
  // sets before, whose holders answer late, so the drain runs short of back-invalidation entries as it reaches the
  // contended sets. Last come two offline sweeps over the same kind of sets: one of an agent that holds none of the
  // contended lines, and one of a sharer of them that answers snoops late.
  task automatic sweep_hold_end();
    int ways[4];
    int shares[4] = '{1, 3, 15, 3};
    line_t drained[$];
    line_t others[$];
    line_t lines[$];
    longint unsigned begin_cycle;
    longint unsigned cycles;
    bit done;
    if (IsLarge) ways = '{2, 9, 15, 6};
    else ways = '{2, 5, 7, 4};
    start();
    calibrate();
    clear_errors();

    for (int round = 0; round < 4; round++) begin
      drained = '{make_line(3100 + round, SfSets - 2), make_line(3100 + round, SfSets - 1)};
      others = '{make_line(3110 + round, SfSets - 2), make_line(3110 + round, SfSets - 1),
                 make_line(3120 + round, SfSets / 2), make_line(3120 + round, SfSets / 2 + 1)};
      lines = {drained, others};
      reg_write(RegCfgControl, 32'h0000_0021 | (32'(shares[round]) << 8));
      steer_extra.delete();
      if (round == 3) begin
        for (int idx = 0; idx < 48; idx++) steer_extra.push_back(make_line(3140, SfSets - 50 + idx));
      end
      steer(ways[round], drained);
      steer_extra.delete();
      place_others(ways[round], others, 2);
      for (int agent = 0; agent < 8 * lines.size(); agent++) env.agents[agent].snoop_delay = 8 * round;

      // Random traffic in the last 64 sets keeps more ways busy, valid or not, when the sweep reaches them
      if (round < 3) start_background(48, 59, 256, 100, SfSets - 64);
      else for (int agent = 48; agent < 60; agent++) env.agents[agent].snoop_delay = 400;

      sync_grants();
      contend(lines, 1000);
      contended_cycles = 0;
      outstanding_cycles = 0;
      begin_cycle = now;
      disable_way(ways[round]);
      contend_until_done(lines, begin_cycle, 8000, cycles, done);
      $display("INFO: round %0d: requests of every line outstanding in %0d of %0d contended cycles", round,
               outstanding_cycles, contended_cycles);
      stop_contention(lines);
      stop_background();
      if (!done) wait_commit(30000, $sformatf("round %0d way disable", round), cycles);
      cycles = now - begin_cycle;
      $display("INFO: round %0d, way %0d, sweep share %0d: drained %0d cycles after the commit", round, ways[round],
               shares[round], cycles);
      expect_reg(RegWayDrained, 32'h1 << ways[round], 32'h1 << ways[round], $sformatf("round %0d WAY_DRAINED", round));
      for (int agent = 0; agent < 60; agent++) env.agents[agent].snoop_delay = 0;
    end

    // An offline sweep passes busy ways whose entries do not cover the agent
    lines = '{make_line(3130, SfSets - 2), make_line(3130, SfSets - 1), make_line(3131, SfSets / 2),
              make_line(3131, SfSets / 2 + 1)};
    make_dirty(60, make_line(3132, SfSets - 2));
    start_background(48, 59, 256, 100, SfSets - 64);
    sync_grants();
    contend(lines, 1000);
    contended_cycles = 0;
    outstanding_cycles = 0;
    begin_cycle = now;
    reg_write(RegCfgOnline1, ~(32'h1 << (60 - 32)));
    fbm_set_online(60, 0);
    commit_expect(1'b1, "agent 60 offline");
    contend_until_done(lines, begin_cycle, 8000, cycles, done);
    $display("INFO: offline sweep: requests of every line outstanding in %0d of %0d contended cycles",
             outstanding_cycles, contended_cycles);
    stop_contention(lines);
    stop_background();
    if (!done) wait_commit(30000, "agent 60 offline", cycles);
    $display("INFO: offline sweep done %0d cycles after the commit", now - begin_cycle);
    expect_true(env.agents[60].state.num() == 0, "offline agent still holds lines");
    reg_write(RegCfgOnline1, '1);
    commit_and_wait(200, "agent 60 online");
    fbm_set_online(60, 1);

    // An offline sweep of a sharer that answers late, so the contended transactions still snoop it when the sweep
    // passes, after their first passes have removed it from the entries
    lines = '{make_line(3133, SfSets - 2), make_line(3133, SfSets - 1), make_line(3134, SfSets / 2),
              make_line(3134, SfSets / 2 + 1)};
    foreach (lines[idx]) request(61, REQ_READ_SHARED, lines[idx]);
    env.agents[61].snoop_delay = 300;
    sync_grants();
    contend(lines, 100);
    contended_cycles = 0;
    outstanding_cycles = 0;
    begin_cycle = now;
    reg_write(RegCfgOnline1, ~(32'h1 << (61 - 32)));
    fbm_set_online(61, 0);
    commit_expect(1'b1, "agent 61 offline");
    contend_until_done(lines, begin_cycle, 8000, cycles, done);
    $display("INFO: offline sweep of a late sharer: requests of every line outstanding in %0d of %0d contended cycles",
             outstanding_cycles, contended_cycles);
    stop_contention(lines);
    if (!done) wait_commit(30000, "agent 61 offline", cycles);
    $display("INFO: offline sweep of a late sharer done %0d cycles after the commit", now - begin_cycle);
    expect_true(env.agents[61].state.num() == 0, "offline agent still holds lines");
    env.agents[61].snoop_delay = 0;
    reg_write(RegCfgOnline1, '1);
    commit_and_wait(200, "agent 61 online");
    fbm_set_online(61, 1);

    reg_write(RegCfgControl, 32'h0000_0321);
    commit_and_wait(200, "sweep share back to 3");
    expect_no_error("sweeps ending beside busy ways");
    env.flush_and_check();
  endtask

  // HOLDS RELEASED BY THE END OR THE DEPARTURE OF A SWEEP

  // One drain round: the contended lines sit in the drained way, and every other set of the way is empty. The
  // lines are checked to have moved, because their sets keep free ways.
  task automatic release_round(int way, int round, int share, int delay, line_t drained[$], line_t others[$]);
    line_t lines[$];
    longint unsigned begin_cycle;
    longint unsigned cycles;
    logic [ApbDataW-1:0] moved;
    logic [ApbDataW-1:0] backinv;
    int unsigned handoffs_before;
    int unsigned grants_before;
    int unsigned valid_in_way;
    int found;
    bit done;

    lines = {drained, others};
    reg_write(RegCfgControl, 32'h0000_0021 | (32'(share) << 8));
    steer(way, drained);
    place_others(way, others, drained.size());
    for (int agent = 0; agent < 8 * lines.size(); agent++) env.agents[agent].snoop_delay = delay + agent % 5;

    sync_grants();
    contend(lines, 200 + 53 * round);
    handoffs_before = acquired();
    grants_before = grants_of(0, 8 * lines.size() - 1);

    // Entries of earlier rounds may still name agents that evicted their lines, so the way is counted at the commit
    valid_in_way = 0;
    for (int unsigned set = 0; set < SfSets; set++) begin
      logic [SfRowW-1:0] row;
      sf_read(make_line(0, set), way, row);
      valid_in_way += row[tag_offset-3+:3] !== 3'b000;
    end
    reg_write(RegPerf0 + 4 * PerfDrainMoved, 0);
    reg_write(RegPerf0 + 4 * PerfDrainBackinv, 0);
    contended_cycles = 0;
    outstanding_cycles = 0;
    begin_cycle = now;
    disable_way(way);
    contend_until_done(lines, begin_cycle, 8000, cycles, done);
    contend(lines, 100);
    stop_contention(lines);
    if (!done) wait_commit(30000, $sformatf("round %0d way disable", round), cycles);
    cycles = now - begin_cycle;
    reg_read(RegPerf0 + 4 * PerfDrainMoved, moved);
    reg_read(RegPerf0 + 4 * PerfDrainBackinv, backinv);
    $display("INFO: round %0d, way %0d, share %0d, snoop delay %0d: drained in %0d cycles, %0d grants and %0d handoffs from the commit until the lines were idle, %0d valid entries in the way, PERF16 %0d, PERF17 %0d, every line outstanding in %0d of %0d cycles",
             round, way, share, delay, cycles, grants_of(0, 8 * lines.size() - 1) - grants_before,
             acquired() - handoffs_before, valid_in_way, moved, backinv, outstanding_cycles, contended_cycles);
    expect_true(done, $sformatf("round %0d: way disable not done %0d cycles after the commit, bound %0d", round, cycles,
                                WayDisableBound));
    expect_true(valid_in_way >= drained.size(), $sformatf("round %0d: only %0d valid entries in way %0d at the commit",
                                                         round, valid_in_way, way));
    expect_true(moved == valid_in_way && backinv == 0,
                $sformatf("round %0d: PERF16 %0d and PERF17 %0d, expected %0d entries moved", round, moved, backinv,
                          valid_in_way));
    foreach (lines[idx]) begin
      int unsigned copies;
      count_copies(lines[idx], way, copies);
      expect_true(copies <= 1, $sformatf("round %0d: line 0x%0h sits in %0d live ways", round, lines[idx], copies));
    end
    foreach (drained[idx]) begin
      find_way(drained[idx], found);
      expect_true(found != way, $sformatf("round %0d: line 0x%0h still in way %0d", round, drained[idx], way));
    end
    expect_reg(RegWayDrained, 32'h1 << way, 32'h1 << way, $sformatf("round %0d WAY_DRAINED", round));
    for (int agent = 0; agent < 8 * lines.size(); agent++) env.agents[agent].snoop_delay = 0;
    env.flush_and_check();
  endtask

  // Rounds 0 to 5 end the walk at the contended sets, the last set of each pipe, so the sweep ends beside a way it
  // found busy. Rounds 6 to 9 put them in the middle of the walk, which the sweep leaves for the sets after. Two
  // offline sweeps follow over a late sharer, whose removal by the contended transactions leaves their ways busy
  // with no work for the sweep, once in the last sets and once in the middle.
  task automatic sweep_hold_release();
    int shares[10] = '{1, 3, 3, 2, 15, 7, 1, 3, 15, 2};
    int delays[10] = '{0, 0, 25, 60, 8, 150, 0, 30, 5, 90};
    int ways[10];
    line_t drained[$];
    line_t others[$];
    line_t lines[$];
    longint unsigned begin_cycle;
    longint unsigned cycles;
    bit done;
    start();
    calibrate();
    clear_errors();
    foreach (ways[round]) ways[round] = 1 + (2 + 5 * round) % (SfWays - 1);

    for (int round = 0; round < 10; round++) begin
      int unsigned set = round < 6 ? SfSets - 2 : SfSets / 2 + 2 * (round - 6);
      drained = '{make_line(3200 + round, set), make_line(3200 + round, set + 1)};
      others.delete();
      if (round >= 6) others = '{make_line(3220 + round, SfSets - 2), make_line(3220 + round, SfSets - 1)};
      release_round(ways[round], round, shares[round], delays[round], drained, others);
    end

    for (int round = 0; round < 2; round++) begin
      int unsigned set = round == 0 ? SfSets - 2 : SfSets / 2;
      int late = 60 + round;
      lines = '{make_line(3240 + round, set), make_line(3240 + round, set + 1)};
      foreach (lines[idx]) request(late, REQ_READ_SHARED, lines[idx]);
      env.agents[late].snoop_delay = 120;
      sync_grants();
      contend(lines, 150);
      contended_cycles = 0;
      outstanding_cycles = 0;
      begin_cycle = now;
      if (late >= 32) reg_write(RegCfgOnline1, ~(32'h1 << (late - 32)));
      fbm_set_online(late, 0);
      commit_expect(1'b1, $sformatf("agent %0d offline", late));
      contend_until_done(lines, begin_cycle, 8000, cycles, done);
      stop_contention(lines);
      if (!done) wait_commit(30000, $sformatf("agent %0d offline", late), cycles);
      $display("INFO: offline sweep of late sharer %0d in sets %0d and %0d done %0d cycles after the commit, every line outstanding in %0d of %0d cycles",
               late, set, set + 1, now - begin_cycle, outstanding_cycles, contended_cycles);
      expect_true(env.agents[late].state.num() == 0, "offline agent still holds lines");
      env.agents[late].snoop_delay = 0;
      reg_write(RegCfgOnline1, '1);
      commit_and_wait(200, $sformatf("agent %0d online", late));
      fbm_set_online(late, 1);
    end

    reg_write(RegCfgControl, 32'h0000_0321);
    commit_and_wait(200, "sweep share back to 3");
    expect_no_error("sweeps ending or leaving beside busy ways");
    env.flush_and_check();
  endtask

  // FLAG DROPPED WHILE THE TRANSACTION IS STILL OPEN
  // A ReadOnce snoops the owner of a UX entry in the drained way, and the owner's EvictClean is already in its
  // buffer, so the late answer is I and the completion pass writes the entry I. The read then waits for memory, and
  // the next sweep operation on the set finds the way empty while the ReadOnce still holds it. Round 0 uses the first
  // set of the walk, round 1 the last set of pipe 1, with the snoop answer later than the walk.
  task automatic flag_drop_round(int round, int unsigned set, int unsigned delay, int unsigned latency);
    int owner = 2 * round;
    int reader = 2 * round + 1;
    line_t line = make_line(3300 + round, set);
    longint unsigned begin_cycle;
    longint unsigned cycles;
    int unsigned buffer_before;
    int unsigned snoops_before;
    int unsigned copies;
    int way;
    int guard;

    request(owner, REQ_READ_SHARED, line);
    expect_state(owner, line, ST_E);
    find_way(line, way);
    env.agents[owner].snoop_delay = delay;
    knobs.mem_lat_min = latency;
    knobs.mem_lat_max = latency;
    buffer_before = env.agents[owner].buffer_snoops;
    snoops_before = env.agents[owner].snoops_seen;

    // The eviction must be buffered before the snoop arrives and admitted behind the read
    if (!env.agents[reader].read_once(line)) tb_fail($sformatf("round %0d: ReadOnce not issued", round));
    env.cycles(1);
    if (!env.agents[owner].evict(line)) tb_fail($sformatf("round %0d: EvictClean not issued", round));
    guard = 0;
    while (env.agents[owner].snoops_seen == snoops_before) begin
      env.cycles(1);
      if (++guard > 500) tb_fail($sformatf("round %0d: the owner was not snooped", round));
    end

    begin_cycle = now;
    disable_way(way);
    wait_commit(30000, $sformatf("round %0d way disable", round), cycles);
    $display("INFO: round %0d, set %0d, way %0d: drained %0d cycles after the commit, ReadOnce %s", round, set, way,
             now - begin_cycle, env.agents[reader].busy() ? "still open" : "done");
    env.wait_agent(reader);
    env.wait_agent(owner);
    $display("INFO: round %0d: ReadOnce done %0d cycles after the commit", round, now - begin_cycle);
    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;
    env.agents[owner].snoop_delay = 0;

    expect_true(env.agents[owner].buffer_snoops == buffer_before + 1,
                $sformatf("round %0d: the snoop did not meet the owner's EvictClean", round));
    expect_state(owner, line, ST_I);
    expect_state(reader, line, ST_I);
    count_copies(line, -1, copies);
    expect_true(copies == 0, $sformatf("round %0d: line 0x%0h still in %0d ways after the completion pass", round,
                                       line, copies));
    expect_reg(RegWayDrained, 32'h1 << way, 32'h1 << way, $sformatf("round %0d WAY_DRAINED", round));

    reg_write(RegCfgWayEnable, all_ways());
    commit_and_wait(30000, $sformatf("round %0d: every way enabled again", round));
    env.flush_and_check();
  endtask

  task automatic sweep_flag_drop();
    start();
    calibrate();
    clear_errors();
    flag_drop_round(0, 0, 300, 2000);
    flag_drop_round(1, SfSets - 1, 6000, 9000);
    expect_no_error("sweep flag dropped under an open transaction");
    env.flush_and_check();
  endtask

  // CREDIT GRANTS OF AGENTS TAKEN OFFLINE
  task automatic issue_filler(int agent, line_t line, int unsigned latency);
    knobs.mem_lat_min = latency;
    knobs.mem_lat_max = latency;
    if (!env.agents[agent].read_once(line)) tb_fail($sformatf("filler agent %0d could not issue", agent));
    env.cycles(10);
    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;
  endtask

  task automatic poll_done(output bit done);
    logic [ApbDataW-1:0] status;
    reg_read(RegStatus, status);
    done = status[StIdle] && !status[StBusy] && status[StDone];
  endtask

  // Class 0 gets six entries and the other classes share the rest, so six slow reads fill class 0. The fillers are
  // ReadOnce misses, which hold no SF way, so no offline sweep waits for them. Five agents (three reads, two
  // evictions) are retried, four get grants, and all five go offline. During the operation every grant but one
  // read's is used at once: evictions are served and reads refused. The kept grant must be reclaimed at completion.
  // Then six new fillers fill the class, and a sixth agent is retried and taken offline, so its grant can only come
  // at completion and reserves no entry. Last, six requests of class 0 must be admitted at once, and a seventh
  // retried and granted.
  task automatic offline_grant();
    int unsigned fillers = 6;
    int group[5] = '{20, 21, 22, 23, 24};
    bit is_evict[5] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
    int late = 25;
    int keeper = -1;
    int waiting = -1;
    int granted[$];
    int unsigned errors_before[NumAgents];
    logic [ApbDataW-1:0] reserve;
    logic [ApbDataW-1:0] offline_mask = '0;
    longint unsigned begin_cycle;
    int unsigned retries_before = 0;
    int unsigned retries_after = 0;
    int guard;
    bit done;
    start();

    reserve = {8'((TrkEntries - fillers) / 3), 8'((TrkEntries - fillers) / 3), 8'((TrkEntries - fillers) / 3),
               8'(fillers)};
    reg_write(RegCfgReserve, reserve);
    commit_and_wait(200, "class reservations");
    foreach (env.agents[agent]) env.agents[agent].random_qos = 1'b0;
    foreach (group[idx]) begin
      if (is_evict[idx]) make_dirty(group[idx], make_line(3210 + idx, 670 + idx));
    end

    // Four fillers end 300 cycles apart and two stay through the first offline operation
    for (int idx = 0; idx < int'(fillers); idx++) begin
      issue_filler(10 + idx, make_line(3200 + idx, 660 + idx), idx < 4 ? 500 + 300 * idx : 5000);
    end

    foreach (group[idx]) begin
      env.agents[group[idx]].hold_grants = 1'b1;
      if (is_evict[idx]) void'(env.agents[group[idx]].evict(make_line(3210 + idx, 670 + idx)));
      else void'(env.agents[group[idx]].read_shared(make_line(3210 + idx, 670 + idx)));
      env.cycles(4);
    end
    env.cycles(40);
    foreach (group[idx]) begin
      expect_true(env.agents[group[idx]].retries == 1,
                  $sformatf("agent %0d was not retried with six reads of class 0 in flight", group[idx]));
      offline_mask[group[idx]] = 1'b1;
    end

    guard = 0;
    while (granted.size() < 4) begin
      env.cycles(1);
      if (++guard > 3000) tb_fail("four credit grants did not come after four fillers ended");
      granted.delete();
      foreach (group[idx]) begin
        if (env.agents[group[idx]].grants_held[0] != 0) granted.push_back(group[idx]);
      end
    end
    foreach (group[idx]) begin
      if (env.agents[group[idx]].grants_held[0] == 0) waiting = group[idx];
      if (keeper < 0 && !is_evict[idx] && env.agents[group[idx]].grants_held[0] != 0) keeper = group[idx];
    end
    $display("INFO: grants held by agents %0d %0d %0d %0d, agent %0d waits, agent %0d keeps its grant", granted[0],
             granted[1], granted[2], granted[3], waiting, keeper);

    // First offline operation
    clear_errors();
    foreach (env.agents[agent]) errors_before[agent] = env.agents[agent].errors;
    reg_write(RegCfgOnline0, ~offline_mask);
    foreach (group[idx]) fbm_set_online(group[idx], 0);
    commit_expect(1'b1, "offline of five retried agents");
    begin_cycle = now;
    done = 1'b0;
    while (!done) begin
      repeat (40) begin
        foreach (group[idx]) begin
          if (group[idx] != keeper && env.agents[group[idx]].grants_held[0] != 0) env.agents[group[idx]].use_grant(0);
        end
        env.cycles(1);
      end
      poll_done(done);
      if (now - begin_cycle > 30000) tb_fail("first offline operation not done after 30000 cycles");
    end
    foreach (group[idx]) fbm_offline_done(group[idx]);
    $display("INFO: first offline operation done in %0d cycles", now - begin_cycle);

    // A grant that comes at completion reserves no entry and is used at once
    guard = 0;
    while (env.agents[waiting].busy()) begin
      if (env.agents[waiting].grants_held[0] != 0) env.agents[waiting].use_grant(0);
      env.cycles(1);
      if (++guard > 200) tb_fail($sformatf("agent %0d still waits for a grant 200 cycles after its offline operation",
                                           waiting));
    end

    foreach (group[idx]) begin
      int agent = group[idx];
      if (agent == keeper) begin
        expect_true(env.agents[agent].busy() && env.agents[agent].grants_held[0] == 1,
                    "the agent that kept its grant lost it without a resend");
        expect_true(env.agents[agent].errors == errors_before[agent], "the agent that kept its grant was answered");
      end else if (is_evict[idx] && agent != waiting) begin
        expect_true(env.agents[agent].errors == errors_before[agent],
                    $sformatf("agent %0d resent its eviction during the offline operation and was refused", agent));
      end else if (!is_evict[idx]) begin
        expect_true(env.agents[agent].errors == errors_before[agent] + 1,
                    $sformatf("agent %0d resent a read while offline and was not refused", agent));
      end
      if (agent != keeper) expect_true(!env.agents[agent].busy(), $sformatf("agent %0d still has a request", agent));
    end
    expect_error(ErrReqOffline, "resend of an offline agent");

    // Second offline operation, with class 0 full throughout. Unused grants are reclaimed within NumAgents +
    // TrkEntries + 2 cycles of the completion.
    for (int idx = 0; idx < int'(fillers); idx++) env.wait_agent(10 + idx);
    env.cycles(NumAgents + TrkEntries + 2);
    for (int idx = 0; idx < int'(fillers); idx++) issue_filler(30 + idx, make_line(3220 + idx, 680 + idx), 6000);
    env.cycles(20);
    for (int idx = 0; idx < int'(fillers); idx++) retries_after += env.agents[30 + idx].retries;
    expect_true(retries_after == 0, $sformatf("%0d of %0d new requests of class 0 were retried after the first offline operation, so the grant kept by agent %0d was not reclaimed",
                                              retries_after, fillers, keeper));
    retries_after = 0;
    errors_before[late] = env.agents[late].errors;
    if (!env.agents[late].read_shared(make_line(3230, 690))) tb_fail("agent 25 could not issue");
    env.cycles(40);
    expect_true(env.agents[late].retries == 1, "agent 25 was not retried with class 0 full");
    offline_mask[late] = 1'b1;
    clear_errors();
    reg_write(RegCfgOnline0, ~offline_mask);
    fbm_set_online(late, 0);
    commit_and_wait(30000, "offline of agent 25");
    fbm_offline_done(late);
    guard = 0;
    while (env.agents[late].busy()) begin
      env.cycles(1);
      if (++guard > 200) tb_fail("agent 25 got no grant within 200 cycles of its offline operation");
    end
    expect_true(env.agents[late].errors == errors_before[late] + 1, "agent 25 resent after its offline operation and was not refused");
    expect_error(ErrReqOffline, "resend after the offline operation", late);
    for (int idx = 0; idx < int'(fillers); idx++) begin
      expect_true(env.agents[30 + idx].busy(),
                  "a filler ended before the second offline operation completed, so class 0 was not full throughout");
    end

    // The reclaimed grant is used anyway and refused
    clear_errors();
    env.agents[keeper].use_grant(0);
    env.wait_agent(keeper);
    expect_true(env.agents[keeper].errors == errors_before[keeper] + 1, "resend on a reclaimed grant was not refused");
    expect_error(ErrReqOffline, "resend on a reclaimed grant", keeper);
    foreach (group[idx]) env.agents[group[idx]].hold_grants = 1'b0;

    // The class holds its whole reservation again
    for (int idx = 0; idx < int'(fillers); idx++) env.wait_agent(30 + idx);
    env.wait_quiet(50);
    knobs.mem_lat_min = 600;
    knobs.mem_lat_max = 600;
    for (int idx = 0; idx < int'(fillers); idx++) begin
      retries_before += env.agents[40 + idx].retries;
      if (!env.agents[40 + idx].read_shared(make_line(3240 + idx, 700 + idx))) tb_fail("fill agent could not issue");
    end
    env.cycles(80);
    for (int idx = 0; idx < int'(fillers); idx++) retries_after += env.agents[40 + idx].retries;
    expect_true(retries_after == retries_before,
                $sformatf("%0d of %0d requests of class 0 were retried after the offline operations, so its entries were not all reclaimed",
                          retries_after - retries_before, fillers));
    if (!env.agents[46].read_shared(make_line(3250, 710))) tb_fail("agent 46 could not issue");
    env.cycles(40);
    expect_true(env.agents[46].retries == 1, "a seventh request of class 0 was not retried, so the fill did not reach its reservation");
    for (int idx = 0; idx <= int'(fillers); idx++) env.wait_agent(40 + idx);
    expect_true(env.agents[46].credit_grants == 1, "the seventh request of class 0 was served without a credit grant");
    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;
    env.flush_and_check();
  endtask

  // TWO ERROR EVENTS IN ONE CYCLE
  // One event is logged and the other must be in the overflow count
  task automatic expect_two_events(int unsigned code_a, int agent_a, int unsigned code_b, int agent_b, string what,
                                   output int unsigned code);
    logic [ApbDataW-1:0] value;
    reg_read(RegErrStatus, value);
    code = value[7:4];
    if (!value[0]) tb_fail($sformatf("%s: no error logged (ERR_STATUS 0x%08h)", what, value));
    if (!((value[7:4] == 4'(code_a) && (agent_a < 0 || value[15:8] == 8'(agent_a))) ||
          (value[7:4] == 4'(code_b) && (agent_b < 0 || value[15:8] == 8'(agent_b))))) begin
      tb_fail($sformatf("%s: logged code %0d agent %0d, expected code %0d agent %0d or code %0d agent %0d", what,
                        value[7:4], value[15:8], code_a, agent_a, code_b, agent_b));
    end
    if (value[31:16] != 16'd1) begin
      tb_fail($sformatf("%s: overflow count %0d after two events, expected 1 (ERR_STATUS 0x%08h)", what, value[31:16],
                        value));
    end
  endtask

  // The later flit follows the earlier by offset cycles, RSP first for a positive offset. Pushes land after the
  // current cycle's drive, so the spacing at the port is exact.
  task automatic overrun_pair(fb_rsp_flit_t rsp, fb_dat_flit_t dat, int offset);
    #3;
    if (offset <= 0) env.fabric.overrun_dat.push_back(dat);
    else env.fabric.overrun_rsp.push_back(rsp);
    if (offset != 0) begin
      env.cycles(offset < 0 ? -offset : offset);
      #3;
    end
    if (offset <= 0) env.fabric.overrun_rsp.push_back(rsp);
    else env.fabric.overrun_dat.push_back(dat);
  endtask

  task automatic err_two_snoop();
    int offsets[5] = '{-2, -1, 0, 1, 2};
    int rsp_delay;
    int dat_delay;
    fb_rsp_flit_t rsp;
    fb_dat_flit_t dat;
    int unsigned code;
    line_t line = make_line(3250, 695);

    // No input credit is out during SF initialization, so both flits are overruns
    overrun_test = 1'b1;
    env.fabric.overrun_together = 1'b1;
    env.cycles(40);
    foreach (offsets[trial]) begin
      rsp = '0;
      rsp.opcode = RSP_SNP_RESP;
      rsp.src = agent_t'(20 + trial);
      rsp.slot = slot_t'(3);
      dat = '0;
      dat.opcode = DAT_SNP_RESP_DATA;
      dat.src = agent_t'(30 + trial);
      dat.slot = slot_t'(4);
      dat.be = '1;
      overrun_pair(rsp, dat, offsets[trial]);
      env.cycles(8);
      expect_two_events(ErrCreditOverrun, 20 + trial, ErrCreditOverrun, 30 + trial,
                        $sformatf("RSP and DAT overruns %0d cycles apart", offsets[trial]), code);
      clear_errors();
    end
    expect_true(env.fabric.first_credit_cycle == 0, "SF initialization ended before the overrun pairs were checked");
    env.fabric.overrun_together = 1'b0;
    start();
    overrun_test = 1'b0;
    clear_errors();

    // Credited snoop response and one snoop data flit to slots with no snoop outstanding. DAT in is checked flit by
    // flit, so the lone flit is one event. The offset is from the RSP flit to the DAT flit.
    foreach (offsets[trial]) begin
      rsp_delay = offsets[trial] < 0 ? 5 - offsets[trial] : 5;
      dat_delay = offsets[trial] > 0 ? 5 + offsets[trial] : 5;
      rsp = '0;
      rsp.opcode = RSP_SNP_RESP;
      rsp.src = agent_t'(40 + trial);
      rsp.slot = slot_t'(7);
      dat = '0;
      dat.opcode = DAT_SNP_RESP_DATA;
      dat.src = agent_t'(50 + trial);
      dat.slot = slot_t'(9);
      dat.be = '1;
      env.fabric.send_rsp_late(rsp, now + longint'(rsp_delay));
      env.fabric.send_dat_late(dat, now + longint'(dat_delay));
      env.cycles(20);
      expect_two_events(ErrUnexpectedMsg, 40 + trial, ErrUnexpectedMsg, 50 + trial,
                        $sformatf("unexpected RSP and DAT flits %0d cycles apart", offsets[trial]), code);
      clear_errors();
    end

    request(2, REQ_READ_SHARED, line);
    expect_grant(2, line, ST_E, 1'b0);
    request(3, REQ_READ_SHARED, line);
    expect_no_error("traffic after the error pairs");
    env.flush_and_check();
  endtask

  // An RRESP error and a BRESP error are released together, with the B response from one cycle before the first R
  // beat to two cycles after it
  task automatic err_two_mem();
    int offsets[4] = '{-1, 0, 1, 2};
    line_t line_read;
    line_t line_write;
    line_t logged;
    logic [ApbDataW-1:0] low;
    int unsigned code;
    int guard;
    start();
    reg_write(RegIrqEnable, 32'h1);

    foreach (offsets[trial]) begin
      line_read = make_line(3300 + trial, 700 + trial);
      line_write = make_line(3310 + trial, 710 + trial);
      make_dirty(1, line_write);
      clear_errors();

      env.mem.r_not_before = '1;
      env.mem.b_not_before = '1;
      env.mem.rd_err_next = 1;
      env.mem.wr_err_next = 1;
      if (!env.agents[0].read_shared(line_read)) tb_fail("reader could not issue");
      if (!env.agents[1].evict(line_write)) tb_fail("writer could not evict");
      guard = 0;
      while (!(env.mem.reads.size() == 1 && env.mem.writes.size() == 1 && env.mem.reads[0].due <= now &&
               env.mem.writes[0].due <= now)) begin
        env.cycles(1);
        if (++guard > 3000) tb_fail("the read and the write did not both reach the memory model");
      end
      env.mem.r_not_before = now + 2;
      env.mem.b_not_before = now + longint'(2 + offsets[trial]);
      env.wait_agent(0);
      env.wait_agent(1);
      env.wait_quiet(20);
      env.mem.r_not_before = 0;
      env.mem.b_not_before = 0;

      expect_true(env.agents[0].last_grant_err[line_read], "memory read error not flagged on the data");
      expect_two_events(ErrAxiRead, -1, ErrAxiWrite, -1,
                        $sformatf("RRESP and BRESP errors, B %0d cycles after the first R beat", offsets[trial]), code);
      logged = code == ErrAxiRead ? line_read : line_write;
      reg_read(RegErrLine0, low);
      expect_true(low == logged[31:0], $sformatf("ERR_LINE0 0x%08h, expected 0x%08h for error code %0d", low,
                                                 logged[31:0], code));
      expect_reg(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS ERROR after a BRESP error");
      request(1, REQ_READ_SHARED, line_write);
    end
    clear_errors();
    env.flush_and_check();
  endtask

  // OFFLINE AFTER A TAG LOSS
  task automatic offline_tag_lost();
    int first = 20;
    int second = 21;
    line_t line_first = make_line(3400, 720);
    line_t line_second = make_line(3401, 721);
    line_t line_tag = make_line(3402, 722);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] value;
    longint unsigned cycles;
    int way;
    start();
    calibrate();
    reg_write(RegIrqEnable, 32'h1);

    // No tag lost yet
    make_dirty(first, line_first);
    clear_errors();
    go_offline(first);
    wait_commit(30000, "offline with no tag lost", cycles);
    reg_read(RegStatus, status);
    expect_true(!status[StOfflineTagLost], $sformatf("STATUS 0x%08h flags an offline agent with no tag lost", status));
    expect_no_error("offline operation with no tag lost");
    expect_reg(RegIrqStatus, 32'h1, 32'h0, "IRQ_STATUS after an offline operation with no tag lost");
    expect_true(env.agents[first].state.num() == 0, "offline agent still holds lines");
    reg_write(RegCfgOnline0, '1);
    commit_and_wait(200, "agent online");
    fbm_set_online(first, 1);

    // Tag lost while two agents go offline: one event each, lowest id first
    make_dirty(second, make_line(3403, 723));
    make_dirty(second + 1, make_line(3404, 724));
    make_dirty(8, line_tag);
    find_way(line_tag, way);
    clear_errors();
    reg_write(RegCfgOnline0, ~(32'h3 << second));
    fbm_set_online(second, 0);
    fbm_set_online(second + 1, 0);
    commit_expect(1'b1, "offline of two agents before the tag loss");
    sf_flip(line_tag, way, tag_offset + 4, tag_offset + 9);
    request(10, REQ_READ_SHARED, line_tag);
    expect_error(ErrEccTagUncorr, "two tag bits during an offline operation");
    clear_errors();
    reg_read(RegStatus, status);
    expect_true(status[StBusy], $sformatf("STATUS 0x%08h: the offline operation finished before the tag loss was seen",
                                          status));
    wait_commit(30000, "offline of two agents with a tag lost in flight", cycles);
    reg_read(RegErrStatus, value);
    expect_true(value[0] && value[1] && value[7:4] == 4'(ErrOfflineTagLost) && value[15:8] == 8'(second) &&
                value[31:16] == 16'd1,
                $sformatf("ERR_STATUS 0x%08h, expected a fatal event with code %0d, agent %0d and one more in the overflow count",
                          value, ErrOfflineTagLost, second));
    expect_reg(RegStatus, 32'h1 << StOfflineTagLost, 32'h1 << StOfflineTagLost,
               "STATUS after two agents went offline with a tag lost in flight");
    expect_reg(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS ERROR after an offline operation with a tag lost");
    env.cycles(2);
    expect_true(vif.irq, "irq_o low after an offline operation with a tag lost");
    expect_true(env.agents[second].state.num() == 0 && env.agents[second + 1].state.num() == 0,
                "offline agent still holds lines outside the tag-lost set");

    // Bringing agents online is still accepted
    reg_write(RegCfgOnline0, '1);
    commit_and_wait(200, "agents online after a tag loss");
    fbm_set_online(second, 1);
    fbm_set_online(second + 1, 1);

    // Offline after the loss is rejected and changes nothing
    make_dirty(second, line_second);
    clear_errors();
    reg_write(RegCfgOnline0, ~(32'h1 << second));
    commit_expect(1'b0, "offline after a tag loss");
    reg_read(RegStatus, status);
    expect_true(status[StRejected] && status[StRejectTagLost] && status[11:8] == 4'h0 && !status[StOfflineTagLost],
                $sformatf("STATUS 0x%08h after an offline commit that follows a tag loss", status));
    expect_reg(RegActOnline0, 32'h1 << second, 32'h1 << second, "ACT_AGENT_ONLINE0 after the rejected offline commit");
    expect_reg(RegIrqStatus, 32'h7, 32'h4, "IRQ_STATUS after the rejected offline commit");
    expect_no_error("rejected offline commit");
    request(second, REQ_READ_SHARED, line_first);
    expect_no_error("request of an agent whose offline commit was rejected");
    reg_write(RegCfgOnline0, '1);
    commit_and_wait(200, "commit without an offline change after a tag loss");
    expect_reg(RegStatus, 32'h1 << StRejectTagLost, 32'h0, "STATUS.REJECT_TAG_LOST after an accepted commit");
    env.flush_and_check();
  endtask
endclass
