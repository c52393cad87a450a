class fb_tests_race extends fb_tests_cases;
  int unsigned opcode_mark[16];
  int unsigned target_mark[NumAgents];
  longint unsigned req_cycle[line_t];  // last REQ flit of the line at the port
  longint unsigned first_snoop[line_t];  // first SNP flit of the line at the port

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic race_test(string name);
    case (name)
      "top_victim_admit_race": victim_admit_race();
      "top_read_once_targets": read_once_targets();
      "top_evict_tag_lost_late": evict_tag_lost_late();
      "top_offline_retried_evict": offline_retried_evict();
      "top_backinv_table_full": backinv_table_full();
      "top_ecc_busy_retire": ecc_busy_retire();
      "top_victim_back_to_back": victim_back_to_back();
      "top_tag_lost_follow": tag_lost_follow();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // SNOOP BOOKKEEPING
  function void snoop_mark();
    foreach (opcode_mark[op]) opcode_mark[op] = env.fabric.snoops[op];
    foreach (target_mark[agent]) target_mark[agent] = env.fabric.snp_to[agent];
  endfunction

  function int unsigned snoops_since(snp_op_e opcode);
    return env.fabric.snoops[opcode] - opcode_mark[opcode];
  endfunction

  function int unsigned snoops_to_since(int agent);
    return env.fabric.snp_to[agent] - target_mark[agent];
  endfunction

  // Every snoop since the mark has this opcode and went to exactly these agents, once each
  function void expect_snoops(string what, snp_op_e opcode, int targets[$]);
    int unsigned total = 0;
    foreach (opcode_mark[op]) total += env.fabric.snoops[op] - opcode_mark[op];
    if (total != targets.size() || snoops_since(opcode) != targets.size()) begin
      tb_fail($sformatf("%s: %0d snoops sent, expected %0d of %s", what, total, targets.size(), opcode.name()));
    end
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      int unsigned want = 0;
      foreach (targets[idx]) if (targets[idx] == agent) want = 1;
      if (snoops_to_since(agent) != want) begin
        tb_fail($sformatf("%s: agent %0d got %0d snoops, expected %0d", what, agent, snoops_to_since(agent), want));
      end
    end
  endfunction

  // Each line of one set sits in at most one way whose entry is not I
  task automatic expect_single_copies(string what, line_t lines[$]);
    logic [SfRowW-1:0] rows[SfWays];
    for (int way = 0; way < int'(SfWays); way++) sf_read(lines[0], way, rows[way]);
    foreach (lines[idx]) begin
      int copies = 0;
      for (int way = 0; way < int'(SfWays); way++) begin
        if (rows[way][tag_offset+:TagW] === line_tag(lines[idx]) && rows[way][tag_offset-3+:3] !== 3'b000) copies++;
      end
      expect_true(copies <= 1, $sformatf("%s: line 0x%0h sits in %0d ways", what, lines[idx], copies));
    end
  endtask

  // Returns the cycle in which the last queued REQ flit left the fabric
  task automatic req_sent(output longint unsigned cycle);
    while (env.fabric.req_queue.size() != 0) env.cycles(1);
    #3;  // past the fabric drive of this cycle
    cycle = env.fabric.last_req_cycle;
  endtask

  function bit race_issue(int agent, req_op_e op, line_t line);
    case (op)
      REQ_READ_SHARED: return env.agents[agent].read_shared(line);
      REQ_READ_UNIQUE: return env.agents[agent].read_unique(line);
      default: return env.agents[agent].evict(line);
    endcase
  endfunction

  // VICTIM CHOICE MEETING AN ADMISSION
  // The set holds 15 clean shared lines and one dirty unique line, so the UX preference of the victim rule makes
  // the unique line the victim of the next miss. A request for that line follows the miss at one offset per round.
  task automatic victim_admit_race();
    req_op_e kinds[3] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_EVICT_DIRTY};
    int unsigned round = 0;
    int unsigned victim_rounds = 0;
    int unsigned hit_rounds = 0;
    bit offsets_seen[int];
    start();
    calibrate();

    // The victim is chosen about six cycles after the miss, and the holder's eviction has no line to evict
    // once the back-invalidation snoop has reached it, a few cycles later
    foreach (kinds[kind]) begin
      for (int step = -3; step <= (kinds[kind] == REQ_EVICT_DIRTY ? 9 : 11); step++) begin
        int offset;
        bit victimized;
        race_round(round, kinds[kind], step, offset, victimized);
        offsets_seen[offset] = 1'b1;
        if (victimized) victim_rounds++;
        else hit_rounds++;
        round++;
      end
    end

    $display("INFO: %0d rounds, the racing line was the victim in %0d and was served first in %0d", round,
             victim_rounds, hit_rounds);
    for (int offset = 3; offset <= 10; offset++) begin
      expect_true(offsets_seen.exists(offset), $sformatf("no round had the racing request %0d cycles after the miss",
                                                         offset));
    end
    expect_true(victim_rounds != 0 && hit_rounds != 0, "the offsets did not straddle the victim choice");
    env.flush_and_check();
  endtask

  task automatic race_round(int unsigned round, req_op_e kind, int step, output int offset, output bit victimized);
    int unsigned set = 600 + 2 * round;
    int holder = 20;
    int reader = 21;
    int racer = kind == REQ_EVICT_DIRTY ? holder : 22;
    int auditor = 23;
    line_t line_race = make_line(3000 + round, set);
    line_t line_miss = make_line(3100 + round, set);
    line_t lines[$];
    longint unsigned miss_cycle;
    longint unsigned race_cycle;
    int unsigned dbids_before;
    bit evict_skipped = 1'b0;
    string what;

    // Fill the set
    for (int idx = 0; idx < int'(SfWays) - 1; idx++) begin
      lines.push_back(make_line(3200 + round * SfWays + idx, set));
      if (!env.agents[idx].read_excl(lines[idx])) tb_fail($sformatf("round %0d: agent %0d could not read", round, idx));
    end
    for (int idx = 0; idx < int'(SfWays) - 1; idx++) env.wait_agent(idx);
    make_dirty(holder, line_race);
    env.wait_quiet(20);
    lines.push_back(line_race);
    lines.push_back(line_miss);

    // Race
    snoop_mark();
    dbids_before = env.agents[holder].buffer_dbids;
    if (step >= 0) begin
      void'(env.agents[reader].read_shared(line_miss));
      req_sent(miss_cycle);
      env.cycles(step);
      #3;
      // A late eviction finds the line already taken by the back-invalidation
      if (race_issue(racer, kind, line_race)) begin
        req_sent(race_cycle);
      end else if (kind == REQ_EVICT_DIRTY && !env.agents[holder].holds(line_race)) begin
        race_cycle = miss_cycle + step + 1;
        evict_skipped = 1'b1;
      end else begin
        tb_fail($sformatf("round %0d: racing request not issued", round));
      end
    end else begin
      if (!race_issue(racer, kind, line_race)) tb_fail($sformatf("round %0d: racing request not issued", round));
      req_sent(race_cycle);
      env.cycles(-step - 1);
      #3;
      void'(env.agents[reader].read_shared(line_miss));
      req_sent(miss_cycle);
    end
    offset = int'(longint'(race_cycle) - longint'(miss_cycle));
    what = $sformatf("round %0d, %s %0d cycles after the miss", round, kind.name(), offset);
    env.wait_agent(reader);
    env.wait_agent(racer);
    env.wait_quiet(20);

    // Outcome at the ports
    expect_true(snoops_to_since(racer) == (kind == REQ_EVICT_DIRTY ? snoops_to_since(holder) : 0),
                {what, ": the racing requester was snooped"});
    expect_grant(reader, line_miss, ST_E, 1'b0);
    case (kind)
      REQ_READ_SHARED: begin
        if (env.agents[racer].last_grant_forwarded[line_race]) begin
          expect_grant(racer, line_race, ST_S, 1'b1);
          expect_state(holder, line_race, ST_O);
          victimized = 1'b0;
        end else begin
          expect_grant(racer, line_race, ST_E, 1'b0);
          expect_state(holder, line_race, ST_I);
          victimized = 1'b1;
        end
      end
      REQ_READ_UNIQUE: begin
        expect_state(holder, line_race, ST_I);
        if (env.agents[racer].last_grant_forwarded[line_race]) begin
          expect_grant(racer, line_race, ST_M, 1'b1);
          victimized = 1'b0;
        end else begin
          expect_grant(racer, line_race, ST_E, 1'b0);
          victimized = 1'b1;
        end
      end
      default: begin
        expect_true(env.agents[holder].buffer_dbids == dbids_before,
                    {what, ": the eviction was asked for its data after a snoop emptied the buffer"});
        victimized = evict_skipped || env.agents[holder].buffer_snoops != 0;
        env.agents[holder].buffer_snoops = 0;
      end
    endcase
    expect_true(snoops_to_since(holder) <= 1, $sformatf("%s: the holder got %0d snoops", what, snoops_to_since(holder)));
    if (kind == REQ_EVICT_DIRTY) begin
      expect_true(snoops_since(SNP_CLEAN_INVALID) <= 1,
                  $sformatf("%s: %0d back-invalidation snoops", what, snoops_since(SNP_CLEAN_INVALID)));
    end else begin
      // A request served after the victim choice misses and takes a victim of its own
      expect_true(snoops_since(SNP_CLEAN_INVALID) == (victimized ? 2 : 1),
                  $sformatf("%s: %0d back-invalidation snoops", what, snoops_since(SNP_CLEAN_INVALID)));
    end

    expect_single_copies(what, lines);

    // A holder that lost its entry would make these unique grants break the single-writer check of the model
    foreach (lines[idx]) begin
      if (!env.agents[auditor].read_unique(lines[idx])) tb_fail($sformatf("%s: auditor could not read", what));
    end
    env.wait_agent(auditor);
    env.agents[auditor].flush_some();
    env.wait_quiet(20);
    $display("INFO: %s, %s", what, evict_skipped ? "line taken before the eviction" :
             (victimized ? "victim first" : "request first"));
  endtask

  // COMPLETION PASS OF READONCE AND CLEANSHARED
  // The snoop targets of later requests show what the completion pass wrote into the entry.
  task automatic read_once_targets();
    req_op_e kinds[2] = '{REQ_READ_ONCE, REQ_CLEAN_SHARED};
    int none[$];
    line_t line;
    start();

    // Owner in O with a sharer, answered S
    foreach (kinds[kind]) begin
      line = make_line(3400 + kind, 130 + kind);
      make_dirty(0, line);
      request(1, REQ_READ_SHARED, line);
      expect_state(0, line, ST_O);

      snoop_mark();
      do_request(2, kinds[kind], line);
      expect_snoops({kinds[kind].name(), " over SD"}, SNP_CLEAN_SHARED, '{0});
      expect_state(0, line, ST_S);
      if (kinds[kind] == REQ_READ_ONCE) expect_grant(2, line, ST_I, 1'b0);

      snoop_mark();
      request(3, REQ_READ_SHARED, line);
      expect_snoops({"ReadShared after ", kinds[kind].name(), " left SC"}, SNP_SHARED, none);
      expect_grant(3, line, ST_S, 1'b0);

      snoop_mark();
      request(4, REQ_READ_UNIQUE, line);
      expect_snoops({"ReadUnique after ", kinds[kind].name(), " left SC"}, SNP_UNIQUE, '{0, 1, 3});
      expect_grant(4, line, ST_E, 1'b0);
    end

    // Owner in M answered E, the entry stays UX
    line = make_line(3402, 132);
    make_dirty(0, line);
    snoop_mark();
    do_request(2, REQ_CLEAN_SHARED, line);
    expect_snoops("CleanShared over UX", SNP_CLEAN_SHARED, '{0});
    expect_state(0, line, ST_E);
    snoop_mark();
    request(3, REQ_READ_SHARED, line);
    expect_snoops("ReadShared after the owner kept E", SNP_SHARED_FWD, '{0});
    expect_grant(3, line, ST_S, 1'b1);
    snoop_mark();
    request(4, REQ_READ_UNIQUE, line);
    expect_snoops("ReadUnique after the forward", SNP_UNIQUE, '{0, 3});

    // CleanShared from the owner itself
    line = make_line(3403, 133);
    make_dirty(5, line);
    snoop_mark();
    do_request(5, REQ_CLEAN_SHARED, line);
    expect_snoops("CleanShared from the owner", SNP_CLEAN_SHARED, '{5});
    expect_state(5, line, ST_E);
    snoop_mark();
    request(6, REQ_READ_SHARED, line);
    expect_snoops("ReadShared after the owner cleaned its line", SNP_SHARED_FWD, '{5});
    expect_grant(6, line, ST_S, 1'b1);

    env.flush_and_check();
  endtask

  // LATE EVICTDIRTY IN A TAG-LOST SET
  // Each round loses the tag of a dirty line and sends a WriteUniqueFull and the owner's EvictDirty some cycles
  // apart. When the write's broadcast empties the eviction buffer first, the eviction still misses and is answered
  // RSP_COMP_DBID, and its data must not reach memory.
  task automatic evict_tag_lost_late();
    int owner = 8;
    int writer = 9;
    int reader = 10;
    int unsigned late_rounds = 0;
    int unsigned lost_rounds = 0;
    start();
    calibrate();

    for (int round = 0; round < 20; round++) begin
      line_t line = make_line(3500 + round, 530);
      int way;
      int unsigned dbids_before;
      make_dirty(owner, line);
      void'(env.agents[owner].store(line));
      find_way(line, way);
      sf_flip(line, way, tag_offset + round % 13, tag_offset + 15 + round % 11);
      dbids_before = env.agents[owner].buffer_dbids;

      if (!env.agents[writer].write_unique(line, 1'b1, pattern(200 + round), '1)) tb_fail("writer could not write");
      env.cycles(round);
      if (env.agents[owner].evict(line)) begin
        env.wait_agent(owner);
        if (env.agents[owner].buffer_dbids != dbids_before) late_rounds++;
      end else begin
        lost_rounds++;
      end
      env.wait_agent(writer);
      env.agents[owner].buffer_snoops = 0;

      request(reader, REQ_READ_SHARED, line);
      expect_grant(reader, line, ST_E, 1'b0);
      request(reader, REQ_EVICT_CLEAN, line);
    end

    $display("INFO: %0d of 20 rounds sent the eviction data after the broadcast, %0d lost the line to it first",
             late_rounds, lost_rounds);
    expect_true(late_rounds != 0, "no EvictDirty missed in the tag-lost set after the write's broadcast");
    env.flush_and_check();
  endtask

  // RETRIED EVICTION OF AN AGENT GOING OFFLINE
  // Class 0 is left six entries and the agent's EvictDirty is retried before the agent is taken offline. In round 0
  // the entries are held by ReadShared requests whose owner answers 300 cycles late, so they free while the offline
  // operation runs and the resend must be accepted. In round 1 they are held by ReadOnce misses on an 8,000-cycle
  // memory read. Those hold no SF way, so the sweep can finish first and the resend must then be refused with err.
  task automatic offline_retried_evict();
    int target = 0;
    int owner = 30;
    int fillers = 6;
    logic [ApbDataW-1:0] reserve;
    longint unsigned cycles;
    start();

    reserve = {8'((TrkEntries - fillers) / 3), 8'((TrkEntries - fillers) / 3), 8'((TrkEntries - fillers) / 3), 8'(0)};
    reg_write(RegCfgReserve, reserve);
    commit_and_wait(200, "class reservations");
    foreach (env.agents[agent]) env.agents[agent].random_qos = 1'b0;

    for (int round = 0; round < 2; round++) begin
      line_t line = make_line(3600 + round, 150 + round);
      int unsigned retries_before;
      int unsigned errors_before;
      longint unsigned limit;
      string what = $sformatf("round %0d", round);

      // Six class 0 entries held
      make_dirty(target, line);
      env.idle_exempt = 10000;
      if (round == 0) begin
        for (int idx = 0; idx < fillers; idx++) make_dirty(owner, make_line(3610 + idx, 160 + idx));
        env.agents[owner].snoop_delay = 300;
        for (int idx = 0; idx < fillers; idx++) begin
          if (!env.agents[10 + idx].read_shared(make_line(3610 + idx, 160 + idx))) tb_fail("filler not issued");
        end
      end else begin
        knobs.mem_lat_min = 8000;
        knobs.mem_lat_max = 8000;
        for (int idx = 0; idx < fillers; idx++) begin
          if (!env.agents[10 + idx].read_once(make_line(3620 + idx, 160 + idx))) tb_fail("filler not issued");
        end
      end
      env.cycles(40);
      knobs.mem_lat_min = 100;
      knobs.mem_lat_max = 100;

      // Retried eviction, then the offline commit
      retries_before = env.agents[target].retries;
      if (!env.agents[target].evict(line)) tb_fail("eviction not issued");
      limit = now + 200;
      while (env.agents[target].retries == retries_before && now < limit) env.cycles(1);
      expect_true(env.agents[target].retries != retries_before, {what, ": the eviction was not retried"});
      errors_before = env.agents[target].errors;
      go_offline(target);
      wait_commit(30000, "agent offline", cycles);
      $display("INFO: %s, offline operation done in %0d cycles, eviction %s", what, cycles,
               env.agents[target].busy() ? "still waiting for a grant" : "done");

      // The retried request ends either way
      limit = now + 12000;
      while (env.agents[target].busy() && now < limit) env.cycles(10);
      expect_true(!env.agents[target].busy(), {what, ": the retried EvictDirty of the offline agent never ended"});
      if (round == 0) expect_true(env.agents[target].errors == errors_before, {what, ": the eviction was refused"});
      else expect_true(env.agents[target].errors == errors_before + 1, {what, ": the late resend was not refused"});
      for (int idx = 0; idx < fillers; idx++) env.wait_agent(10 + idx);
      env.agents[owner].snoop_delay = 0;
      env.idle_exempt = 0;
      env.wait_quiet(50);

      // Back online, and the class has all six entries again
      reg_write(RegCfgOnline0, '1);
      commit_and_wait(100, "agent online");
      fbm_set_online(target, 1);
      knobs.mem_lat_min = 400;
      knobs.mem_lat_max = 400;
      retries_before = 0;
      for (int idx = 0; idx < fillers; idx++) begin
        retries_before += env.agents[20 + idx].retries;
        if (!env.agents[20 + idx].read_shared(make_line(3630 + round * 8 + idx, 170 + idx))) tb_fail("reader not issued");
      end
      for (int idx = 0; idx < fillers; idx++) env.wait_agent(20 + idx);
      for (int idx = 0; idx < fillers; idx++) retries_before -= env.agents[20 + idx].retries;
      expect_true(retries_before == 0, {what, ": class 0 could not take six requests after the offline operation"});
      knobs.mem_lat_min = 100;
      knobs.mem_lat_max = 100;
      request(target, REQ_READ_SHARED, make_line(3640 + round, 180));
      expect_grant(target, make_line(3640 + round, 180), ST_E, 1'b0);
    end
    env.flush_and_check();
  endtask

  // FULL BACK-INVALIDATION TABLE
  // AXI W is held, so a dirty victim keeps its back-invalidation entry. Misses on two full sets of dirty lines
  // need more victims than the table has entries, and the last entries are taken by victims chosen in
  // consecutive cycles, of both pipes in round 0 and of one pipe in round 1.
  task automatic backinv_table_full();
    int unsigned misses = 24;
    int auditor = 60;
    start();

    for (int round = 0; round < 2; round++) begin
      int unsigned sets[2];
      line_t lines[$];
      int unsigned backinv_before;
      int unsigned waiting = 0;
      string what = $sformatf("round %0d", round);
      sets[0] = 700 + 8 * round;
      sets[1] = round == 0 ? sets[0] + 1 : sets[0] + 2;

      // Two full sets of dirty lines, one owner per line
      for (int idx = 0; idx < 2 * int'(SfWays); idx++) begin
        lines.push_back(make_line(3700 + round * 64 + idx, sets[idx / int'(SfWays)]));
        if (!env.agents[idx].read_unique(lines[idx])) tb_fail({what, ": owner could not read"});
      end
      for (int idx = 0; idx < 2 * int'(SfWays); idx++) env.wait_agent(idx);
      env.wait_quiet(20);

      // Misses alternate between the two sets while W is held
      env.mem.hold_wready = 1'b1;
      env.idle_exempt = 4000;
      backinv_before = env.fabric.snoops[SNP_CLEAN_INVALID];
      for (int idx = 0; idx < int'(misses); idx++) begin
        line_t line = make_line(3900 + round * 64 + idx, sets[idx % 2]);
        lines.push_back(line);
        if (!env.agents[32 + idx].read_shared(line)) tb_fail({what, ": reader could not issue"});
      end
      env.cycles(2000);
      for (int idx = 0; idx < int'(misses); idx++) if (env.agents[32 + idx].busy()) waiting++;
      $display("INFO: %s, %0d back-invalidation snoops and %0d misses waiting with W held", what,
               env.fabric.snoops[SNP_CLEAN_INVALID] - backinv_before, waiting);
      expect_true(env.fabric.snoops[SNP_CLEAN_INVALID] - backinv_before >= BiEntries,
                  {what, ": the back-invalidation table never filled"});
      expect_true(waiting != 0, {what, ": no miss waited for a back-invalidation entry"});
      env.mem.hold_wready = 1'b0;
      env.idle_exempt = 0;

      for (int idx = 0; idx < int'(misses); idx++) begin
        env.wait_agent(32 + idx);
        expect_grant(32 + idx, lines[2 * SfWays + idx], ST_E, 1'b0);
      end
      env.wait_quiet(20);
      expect_true(env.fabric.snoops[SNP_CLEAN_INVALID] - backinv_before == misses,
                  $sformatf("%s: %0d back-invalidation snoops for %0d misses", what,
                            env.fabric.snoops[SNP_CLEAN_INVALID] - backinv_before, misses));

      // A holder that lost its entry would make these unique grants break the single-writer check of the model
      foreach (lines[idx]) if (!env.agents[auditor].read_unique(lines[idx])) tb_fail({what, ": auditor could not read"});
      env.wait_agent(auditor);
      env.agents[auditor].flush_some();
      env.wait_quiet(20);
    end
    env.flush_and_check();
  endtask

  // UNCORRECTABLE BODY ERROR ON A BUSY ENTRY
  // The owner answers late, so the entry is busy when a lookup of another line of the set finds two flipped body
  // bits. Only requests that leave the entry valid are used, because an entry written I has no body to lose. The transaction must finish once with what its first pass decided, and the broadcast that follows must
  // leave the line to the next request as a miss.
  task automatic ecc_busy_retire();
    req_op_e kinds[5] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_CLEAN_SHARED, REQ_READ_EXCL};
    int owner = 2;
    int requester = 3;
    int next = 4;
    int neighbour = 5;
    start();
    calibrate();

    foreach (kinds[kind]) begin
      line_t line = make_line(4000 + kind, 620 + 2 * kind);
      line_t other = make_line(4010 + kind, 620 + 2 * kind);
      string what = $sformatf("%s on a busy entry", kinds[kind].name());
      int way;
      int unsigned grants_before;
      bit sent;

      make_dirty(owner, line);
      clear_errors();
      grants_before = env.agents[requester].grants;
      env.agents[owner].snoop_delay = 400;
      case (kinds[kind])
        REQ_READ_SHARED: sent = env.agents[requester].read_shared(line);
        REQ_READ_UNIQUE: sent = env.agents[requester].read_unique(line);
        REQ_READ_ONCE: sent = env.agents[requester].read_once(line);
        REQ_CLEAN_SHARED: sent = env.agents[requester].clean_shared(line);
        default: sent = env.agents[requester].read_excl(line);
      endcase
      if (!sent) tb_fail({what, ": request not issued"});
      env.cycles(100);
      find_way(line, way);
      sf_flip(line, way, body_bits[0], body_bits[1]);
      if (!env.agents[neighbour].read_shared(other)) tb_fail({what, ": neighbour not issued"});
      if (!env.agents[next].read_shared(line)) tb_fail({what, ": next reader not issued"});
      env.wait_agent(requester);
      env.wait_agent(neighbour);
      env.wait_agent(next);
      env.agents[owner].snoop_delay = 0;
      env.wait_quiet(50);

      expect_error(ErrEccBodyUncorr, what);
      if (kinds[kind] inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_EXCL}) begin
        expect_true(env.agents[requester].grants == grants_before + 1, {what, ": the requester was not granted once"});
      end
      expect_grant(next, line, ST_E, 1'b0);
      expect_state(owner, line, ST_I);
      expect_state(requester, line, ST_I);
      request(next, REQ_EVICT_CLEAN, line);
      env.agents[neighbour].flush_some();
      env.wait_quiet(20);
    end
    env.flush_and_check();
  endtask

  // TWO MISSES ON A SET WITH ONE FREE WAY
  // The first miss takes the free way, so the second, 1 to 6 cycles behind, must take a victim.
  task automatic victim_back_to_back();
    int auditor = 23;
    start();
    calibrate();

    for (int step = 0; step < 6; step++) begin
      int unsigned set = 800 + 2 * step;
      line_t lines[$];
      line_t first = make_line(4200 + step, set);
      line_t second = make_line(4210 + step, set);
      longint unsigned first_cycle;
      longint unsigned second_cycle;
      string what;

      for (int idx = 0; idx < int'(SfWays) - 1; idx++) begin
        lines.push_back(make_line(4300 + step * SfWays + idx, set));
        if (!env.agents[idx].read_excl(lines[idx])) tb_fail("sharer could not read");
      end
      for (int idx = 0; idx < int'(SfWays) - 1; idx++) env.wait_agent(idx);
      env.wait_quiet(20);
      lines.push_back(first);
      lines.push_back(second);

      snoop_mark();
      void'(env.agents[21].read_shared(first));
      req_sent(first_cycle);
      env.cycles(step);
      #3;
      void'(env.agents[22].read_shared(second));
      req_sent(second_cycle);
      what = $sformatf("second miss %0d cycles behind", second_cycle - first_cycle);
      env.wait_agent(21);
      env.wait_agent(22);
      env.wait_quiet(20);

      expect_grant(21, first, ST_E, 1'b0);
      expect_grant(22, second, ST_E, 1'b0);
      expect_true(snoops_since(SNP_CLEAN_INVALID) == 1,
                  $sformatf("%s: %0d back-invalidation snoops", what, snoops_since(SNP_CLEAN_INVALID)));
      expect_single_copies(what, lines);
      foreach (lines[idx]) if (!env.agents[auditor].read_unique(lines[idx])) tb_fail({what, ": auditor could not read"});
      env.wait_agent(auditor);
      env.agents[auditor].flush_some();
      env.wait_quiet(20);
      $display("INFO: %s passed", what);
    end
    env.flush_and_check();
  endtask

  // REQUEST BEHIND A TAG-LOST MARK
  // Two dirty lines of one set lose their tags. A ReadShared of a third line finds both errors and marks the set,
  // and a request for one of the lost lines reaches the REQ port 1 to 5 cycles behind it. The follower must still
  // treat the set as tag-lost, and a later read of the other lost line must find the mark kept.
  task automatic watch_ports();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.req_valid) req_cycle[paddr_line(vif.req_flit.addr)] = now;
        if (vif.snp_valid && !first_snoop.exists(vif.snp_flit.line)) first_snoop[vif.snp_flit.line] = now;
      end
    join_none
  endtask

  // Only SnpCleanInvalid since the mark, count broadcasts to every agent
  function void expect_broadcasts(string what, int unsigned count);
    int unsigned total = 0;
    foreach (opcode_mark[op]) total += env.fabric.snoops[op] - opcode_mark[op];
    if (total != count * knobs.agents || snoops_since(SNP_CLEAN_INVALID) != total) begin
      tb_fail($sformatf("%s: %0d snoops, %0d of them SnpCleanInvalid, expected %0d broadcasts to %0d agents", what,
                        total, snoops_since(SNP_CLEAN_INVALID), count, knobs.agents));
    end
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      if (snoops_to_since(agent) != count) begin
        tb_fail($sformatf("%s: agent %0d got %0d snoops, expected %0d", what, agent, snoops_to_since(agent), count));
      end
    end
  endfunction

  task automatic tag_lost_follow();
    req_op_e kinds[3] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_EVICT_DIRTY};
    int unsigned round = 0;
    int unsigned marker_led = 0;
    start();
    calibrate();
    watch_ports();

    foreach (kinds[kind]) begin
      for (int spacing = 1; spacing <= 5; spacing++) begin
        bit led;
        follow_round(round, kinds[kind], spacing, led);
        if (led) marker_led++;
        round++;
      end
    end

    $display("INFO: %0d rounds, the marking read broadcast first in %0d of the 10 rounds with a read behind it", round,
             marker_led);
    expect_true(marker_led != 0, "the marking read never broadcast ahead of the read behind it");
    env.flush_and_check();
  endtask

  task automatic follow_round(int unsigned round, req_op_e kind, int spacing, output bit marker_led);
    int unsigned set = 1100 + round;
    int holder = 1;
    int probe_holder = 2;
    int marker = 3;
    int follower = kind == REQ_EVICT_DIRTY ? holder : 4;
    int reader = 5;
    line_t lost = make_line(5000 + round, set);
    line_t probe = make_line(5100 + round, set);
    line_t fresh = make_line(5200 + round, set);
    int way_lost;
    int way_probe;
    int unsigned writes_before;
    int unsigned dbids_before;
    longint unsigned marker_cycle;
    longint unsigned follower_cycle;
    logic [ApbDataW-1:0] status;
    string what;

    // Two dirty lines lose their tags
    make_dirty(holder, lost);
    make_dirty(probe_holder, probe);
    env.wait_quiet(20);
    find_way(lost, way_lost);
    find_way(probe, way_probe);
    sf_flip(lost, way_lost, tag_offset + round % 13, tag_offset + 14 + round % 11);
    sf_flip(probe, way_probe, tag_offset + 1 + round % 7, tag_offset + 20 + round % 9);
    clear_errors();

    // Marking read and follower
    snoop_mark();
    req_cycle.delete();
    first_snoop.delete();
    writes_before = env.mem.writes_done;
    dbids_before = env.agents[holder].buffer_dbids;
    if (!env.agents[marker].read_shared(fresh)) tb_fail($sformatf("round %0d: marking read not issued", round));
    // A flit queued after the fabric drive of a cycle leaves in the next cycle
    if (spacing > 1) begin
      req_sent(marker_cycle);
      while (now + 1 < marker_cycle + longint'(spacing)) begin
        env.cycles(1);
        #3;
      end
    end
    if (!race_issue(follower, kind, lost)) tb_fail($sformatf("round %0d: follower not issued", round));
    req_sent(follower_cycle);
    expect_true(req_cycle.exists(fresh) && req_cycle.exists(lost), $sformatf("round %0d: REQ flits not seen", round));
    what = $sformatf("round %0d, %s %0d cycles behind the marking read", round, kind.name(),
                     req_cycle[lost] - req_cycle[fresh]);
    expect_true(req_cycle[lost] == req_cycle[fresh] + longint'(spacing), $sformatf("%s, wanted %0d", what, spacing));
    env.wait_agent(marker);
    env.wait_agent(follower);
    env.wait_quiet(20);

    // One lookup found both errors, the lowest way logged
    reg_read(RegErrStatus, status);
    expect_true(status[0] && status[1] && status[7:4] == 4'(ErrEccTagUncorr) && status[31:16] == 16'd1,
                $sformatf("%s: ERR_STATUS 0x%08h, expected a fatal tag error and one more counted", what, status));
    expect_reg(RegErrLocation, 32'h000f_07ff,
               {12'h0, 4'(way_lost < way_probe ? way_lost : way_probe), 5'h0, line_set(lost)},
               {what, ": ERR_LOCATION"});

    // The follower was served as in a tag-lost set
    expect_grant(marker, fresh, ST_E, 1'b0);
    expect_state(holder, lost, ST_I);
    expect_true(env.mem.writes_done - writes_before == 1,
                $sformatf("%s: %0d memory writes, expected the dirty line once", what,
                          env.mem.writes_done - writes_before));
    if (kind == REQ_EVICT_DIRTY) begin
      expect_broadcasts(what, 1);
      expect_true(env.agents[holder].buffer_dbids == dbids_before,
                  {what, ": the eviction buffer was snooped before the data was asked for"});
      request(reader, REQ_READ_SHARED, lost);
      expect_grant(reader, lost, ST_E, 1'b0);
      marker_led = 1'b0;
    end else begin
      expect_broadcasts(what, 2);
      expect_grant(follower, lost, ST_E, 1'b0);
      marker_led = first_snoop.exists(fresh) && first_snoop.exists(lost) && first_snoop[fresh] < first_snoop[lost];
    end

    // The mark outlived the follower
    snoop_mark();
    writes_before = env.mem.writes_done;
    request(reader, REQ_READ_SHARED, probe);
    env.wait_quiet(20);
    expect_grant(reader, probe, ST_E, 1'b0);
    expect_state(probe_holder, probe, ST_I);
    expect_broadcasts({what, ", later read of the other lost line"}, 1);
    expect_true(env.mem.writes_done - writes_before == 1,
                $sformatf("%s: later read of the other lost line made %0d memory writes, expected 1", what,
                          env.mem.writes_done - writes_before));
    $display("INFO: %s passed, %s", what, kind == REQ_EVICT_DIRTY ? "eviction taken with its data" :
             (marker_led ? "marking broadcast first" : "follower broadcast first"));
  endtask
endclass
