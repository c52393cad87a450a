class fb_tests_chain extends fb_tests_race;
  typedef enum int {
    WAIT_BACKINV,
    WAIT_WAYS
  } head_wait_e;

  localparam int unsigned PerfReplay = 13;
  localparam int unsigned HoldCycles = 2500;  // late snoop answers that keep the head waiting
  localparam int unsigned EarlyLimit = 200;  // cycles from a REQ flit within which an early answer must come
  localparam int unsigned LongRead = 3000;
  localparam int unsigned Class0Room = 6;

  // AGENTS
  localparam int Sharer0 = 0;
  localparam int Sharer1 = 1;
  localparam int CleanEvictor = 2;
  localparam int DirtyEvictor = 3;
  localparam int LastOwner = 4;
  localparam int VictimMiss = 5;
  localparam int Head = 6;
  localparam int LaterReader = 7;
  localparam int LaterWriter = 8;
  localparam int FillMiss = 9;  // and 10
  localparam int BusyReader = 11;  // and 12, also the long readers 11 to 13
  localparam int SlowOwner = 14;  // and 15

  line_t contended;
  line_t set_lines[$];  // every other line of the contended line's set

  // Requests seen at the ports and not yet closed, by agent and transaction
  typedef struct {
    req_op_e op;
    line_t line;
    longint unsigned sent;
    bit retried;
  } port_req_t;
  port_req_t port_open[int];
  int unsigned answered_ahead = 0;

  // REQ flits kept back in the fabric, with their senders
  fb_req_flit_t kept_flits[$];
  int kept_agents[$];
  string kept_names[$];

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_chain(string name);
    foreach (env.agents[agent]) env.agents[agent].random_qos = 1'b0;
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") begin
      name = name.substr(0, name.len() - 7);
    end
    case (name)
      "top_chain_backinv_full": early_answers(WAIT_BACKINV, 1'b0);
      "top_chain_ways_busy": early_answers(WAIT_WAYS, 1'b0);
      "top_chain_entries_free": early_answers(WAIT_BACKINV, 1'b1);
      "top_chain_waits": chain_waits();
      "top_chain_tag_lost": chain_tag_lost();
      "top_chain_release_race": release_race();
      "top_chain_random": chain_random();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // HELPERS
  // Take back the REQ flit that the agent has just queued, so that it reaches the slice only when sent again
  function void keep_back(int agent, string what);
    if (env.fabric.req_queue.size() == 0 || int'(env.fabric.req_queue[$].src) != agent) begin
      tb_fail($sformatf("%s: agent %0d queued no REQ flit to keep back", what, agent));
      return;
    end
    kept_flits.push_back(env.fabric.req_queue.pop_back());
    kept_agents.push_back(agent);
    kept_names.push_back(what);
  endfunction

  task automatic send_kept(int index, output longint unsigned cycle);
    env.fabric.send_req(kept_flits[index]);
    req_sent(cycle);
  endtask

  // Quiet ports, while agents with kept flits still count as busy
  task automatic settle(int calm_needed = 50);
    int calm = 0;
    while (calm < calm_needed) begin
      env.cycles(1);
      #2;
      if (env.fabric.idle() && env.mem.idle() && now - env.fabric.last_activity > 1 &&
          now - env.mem.last_activity > 1) begin
        calm++;
      end else begin
        calm = 0;
      end
    end
  endtask

  task automatic read_replays(output int unsigned count);
    logic [ApbDataW-1:0] value;
    reg_read(RegPerf0 + 4 * PerfReplay, value);
    count = value;
  endtask

  function void expect_buffer_snooped(int agent, string what);
    expect_true(env.agents[agent].evict_buf.exists(contended) && env.agents[agent].evict_buf[contended].snooped,
                $sformatf("%s of agent %0d: no snoop took the line from the eviction buffer", what, agent));
  endfunction

  // Class 0 keeps only the entries that the reservations of classes 1 to 3 leave
  task automatic limit_class0();
    int unsigned share = (TrkEntries - Class0Room) / 3;
    reg_write(RegCfgReserve, {8'(share), 8'(share), 8'(share), 8'(0)});
    commit_and_wait(200, "class 0 limited");
  endtask

  // ReadOnce misses on a slow memory hold their entries and no SF way. Returns how many were retried.
  task automatic long_reads(int count, int unsigned tag, int unsigned set_base, output int unsigned retried);
    int unsigned count_before = 0;
    int unsigned count_after = 0;
    for (int agent = BusyReader; agent < BusyReader + 3; agent++) count_before += env.agents[agent].retries;
    knobs.mem_lat_min = LongRead;
    knobs.mem_lat_max = LongRead;
    for (int idx = 0; idx < count; idx++) begin
      line_t line = make_line(tag + idx, set_base + idx);
      if (!env.agents[BusyReader + idx % 3].read_once(line)) tb_fail("long read not issued");
    end
    env.cycles(150);
    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;
    for (int agent = BusyReader; agent < BusyReader + 3; agent++) count_after += env.agents[agent].retries;
    retried = count_after - count_before;
  endtask

  // STALE REQUESTS OF A LINE WITHOUT AN ENTRY
  // The other ways of the set hold clean shared lines, so the contended line is the only UX entry there. Its E copy
  // is evicted and a ReadUnique takes it from the eviction buffer, the new M copy is evicted and taken the same way,
  // the third owner sends WriteClean, and a miss of a new line then takes the contended line as its victim. The
  // three requests stay in the fabric, so the line ends with no entry, a full set and no holder, and an EvictClean,
  // an EvictDirty and a WriteClean, all stale, on their way.
  task automatic prepare_stale(int unsigned tag_base, int unsigned set, int more_evictors[$] = {});
    line_t newcomer = make_line(tag_base + SfWays, set);
    int evictors[$];
    contended = make_line(tag_base, set);
    set_lines.delete();
    kept_flits.delete();
    kept_agents.delete();
    kept_names.delete();

    for (int idx = 1; idx < int'(SfWays); idx++) begin
      line_t filler = make_line(tag_base + idx, set);
      request(Sharer0, REQ_READ_SHARED, filler);
      request(Sharer1, REQ_READ_SHARED, filler);
      set_lines.push_back(filler);
    end

    // Clean copy
    request(CleanEvictor, REQ_READ_SHARED, contended);
    expect_grant(CleanEvictor, contended, ST_E, 1'b0);
    if (!env.agents[CleanEvictor].evict(contended)) tb_fail("the E copy could not be evicted");
    keep_back(CleanEvictor, "EvictClean");
    request(DirtyEvictor, REQ_READ_UNIQUE, contended);
    expect_buffer_snooped(CleanEvictor, "EvictClean");
    settle();

    // Dirty copies
    evictors.push_back(DirtyEvictor);
    foreach (more_evictors[idx]) evictors.push_back(more_evictors[idx]);
    evictors.push_back(LastOwner);
    for (int idx = 0; idx + 1 < evictors.size(); idx++) begin
      expect_state(evictors[idx], contended, ST_M);
      if (!env.agents[evictors[idx]].evict(contended)) tb_fail("the M copy could not be evicted");
      keep_back(evictors[idx], "EvictDirty");
      request(evictors[idx + 1], REQ_READ_UNIQUE, contended);
      expect_buffer_snooped(evictors[idx], "EvictDirty");
      settle();
    end
    expect_state(LastOwner, contended, ST_M);

    // WriteClean of the last M copy, which the victim's snoop takes while the WriteClean is open
    if (!env.agents[LastOwner].write_clean(contended)) tb_fail("the M copy could not be written clean");
    keep_back(LastOwner, "WriteClean");

    // Victim, once the ReadUnique has completed and left the way idle
    snoop_mark();
    request(VictimMiss, REQ_READ_SHARED, newcomer);
    settle();
    expect_true(snoops_since(SNP_CLEAN_INVALID) == 1 && snoops_to_since(LastOwner) == 1,
                $sformatf("the miss of the newcomer sent %0d SnpCleanInvalid, %0d of them to the line's owner",
                          snoops_since(SNP_CLEAN_INVALID), snoops_to_since(LastOwner)));
    expect_state(LastOwner, contended, ST_I);
    set_lines.push_back(newcomer);
    sf_snapshot();
    expect_true(image_way(contended) < 0, "the contended line still has an entry after its back-invalidation");
    foreach (set_lines[idx]) begin
      expect_true(image_way(set_lines[idx]) >= 0, $sformatf("line 0x%0h of the full set has no entry", set_lines[idx]));
    end
  endtask

  // Sixteen victims whose owners answer late hold every back-invalidation entry. The Small build needs two sets,
  // both on one pipe.
  task automatic fill_backinv(int unsigned tag_base, int unsigned first_set);
    int count = int'(BiEntries);
    int unsigned seen;
    longint unsigned limit;
    for (int idx = 0; idx < count; idx++) begin
      request(SlowOwner + idx % 2, REQ_READ_SHARED, make_line(tag_base + idx % SfWays, first_set + 2 * (idx / SfWays)));
    end
    env.agents[SlowOwner].snoop_delay = HoldCycles;
    env.agents[SlowOwner + 1].snoop_delay = HoldCycles;

    snoop_mark();
    for (int idx = 0; idx < count; idx++) begin
      line_t line = make_line(tag_base + SfWays + idx, first_set + 2 * (idx / SfWays));
      if (!env.agents[FillMiss + idx % 2].read_shared(line)) tb_fail("a miss of the full sets could not issue");
    end
    limit = now + 1500;
    do begin
      env.cycles(1);
      seen = snoops_to_since(SlowOwner) + snoops_to_since(SlowOwner + 1);
    end while ((seen < BiEntries || env.agents[FillMiss].busy() || env.agents[FillMiss + 1].busy()) && now < limit);
    $display("INFO: %0d back-invalidation snoops to the late owners, misses %s", seen,
             env.agents[FillMiss].busy() || env.agents[FillMiss + 1].busy() ? "still waiting" : "done");
    expect_true(seen == BiEntries, $sformatf("%0d back-invalidations of late owners, expected %0d", seen, BiEntries));
    expect_true(!env.agents[FillMiss].busy() && !env.agents[FillMiss + 1].busy(),
                "the misses that took the victims did not complete while the victims were snooped");
  endtask

  // Every way of the set is held by a ReadUnique whose snoop answers come late
  task automatic hold_ways();
    env.agents[Sharer0].snoop_delay = HoldCycles;
    env.agents[Sharer1].snoop_delay = HoldCycles;
    env.agents[VictimMiss].snoop_delay = HoldCycles;
    foreach (set_lines[idx]) begin
      if (!env.agents[BusyReader + idx % 2].read_unique(set_lines[idx])) tb_fail("a ReadUnique could not issue");
    end
    env.cycles(100);
    expect_true(env.agents[BusyReader].busy() && env.agents[BusyReader + 1].busy(),
                "the ReadUniques of the full set finished before the late snoop answers");
  endtask

  // EARLY ANSWERS BEHIND A WAITING MISS
  // The head misses in the full set and replays, for want of a back-invalidation entry or because every way is
  // busy. Behind it come the EvictClean, a ReadShared, the EvictDirty, the WriteClean and a ReadUnique of the line,
  // so one request sits directly behind the head and two behind a later request. They follow the head by 40 cycles
  // in round 0, when it already replays, and at once in round 1, before its first pass. Round 2 is round 0 with a
  // ReadUnique head on a set of pipe 1, and its victims still fill from pipe 0. All three must get RSP_COMP
  // within EarlyLimit cycles of their REQ flit while the head still waits, and the later requests must then be
  // served after the head in their order. The spec asks for the answer at once and gives no figure, so the limit is
  // the test's.
  task automatic early_answers(head_wait_e mode, bit check_entries);
    int unsigned room = Class0Room;
    int unsigned retried;
    logic [ApbDataW-1:0] reserve_saved;
    start();
    calibrate();

    // Room of class 0 in a quiet slice
    if (check_entries) begin
      reg_read(RegActReserve, reserve_saved);
      limit_class0();
      long_reads(Class0Room + 1, 5700, 1600, retried);
      room = Class0Room + 1 - retried;
      $display("INFO: class 0 took %0d of %0d long reads at once", room, Class0Room + 1);
      expect_true(retried != 0, "class 0 took every long read, so its room cannot be measured");
      for (int agent = BusyReader; agent < BusyReader + 3; agent++) env.wait_agent(agent);
      reg_write(RegCfgReserve, reserve_saved);
      commit_and_wait(200, "reservations restored");
    end

    for (int round = 0; round < 3; round++) begin
      early_round(mode, round, check_entries, room);
      if (check_entries) begin
        reg_write(RegCfgReserve, reserve_saved);
        commit_and_wait(200, "reservations restored");
      end
    end
    env.flush_and_check();
  endtask

  task automatic early_round(head_wait_e mode, int round, bit check_entries, int unsigned room);
    string what = $sformatf("%s, round %0d", mode == WAIT_BACKINV ? "back-invalidation table full" : "every way busy",
                            round);
    int unsigned set = 1200 + 32 * round + (round == 2 ? 1 : 0);
    int unsigned retried;
    int unsigned replays_before;
    int unsigned replays_after;
    int unsigned dbids_before;
    int unsigned wclean_comps_before;
    bit sent_ok;
    longint unsigned head_sent;
    longint unsigned sent_cycle;
    longint unsigned answered[$];
    longint unsigned limit;

    prepare_stale(5000 + 200 * round, set);
    if (mode == WAIT_BACKINV) fill_backinv(5100 + 200 * round, 1208 + 32 * round);
    else hold_ways();
    if (check_entries) limit_class0();
    read_replays(replays_before);

    // Head
    if (round == 2) sent_ok = env.agents[Head].read_unique(contended);
    else sent_ok = env.agents[Head].read_shared(contended);
    if (!sent_ok) tb_fail("the head could not issue");
    req_sent(head_sent);
    if (round != 1) begin
      env.cycles(40);
      expect_true(env.agents[Head].busy(), $sformatf("%s: the head was served without waiting", what));
    end

    // Requests queued behind it
    send_kept(0, sent_cycle);
    answered.push_back(sent_cycle);
    if (!env.agents[LaterReader].read_shared(contended)) tb_fail("the later ReadShared could not issue");
    req_sent(sent_cycle);
    dbids_before = env.agents[DirtyEvictor].buffer_dbids;
    wclean_comps_before = env.agents[LastOwner].wclean_comps;
    send_kept(1, sent_cycle);
    answered.push_back(sent_cycle);
    send_kept(2, sent_cycle);
    answered.push_back(sent_cycle);
    if (!env.agents[LaterWriter].read_unique(contended)) tb_fail("the later ReadUnique could not issue");
    req_sent(sent_cycle);

    // Early answers
    foreach (kept_agents[idx]) begin
      int agent = kept_agents[idx];
      limit = answered[idx] + EarlyLimit;
      while (env.agents[agent].busy() && now < limit) env.cycles(1);
      if (env.agents[agent].busy()) begin
        tb_fail($sformatf("%s: the %s of agent %0d queued behind the waiting head got no answer within %0d cycles",
                          what, kept_names[idx], agent, EarlyLimit));
      end
      $display("INFO: %s: %s of agent %0d answered by %0d cycles after its REQ flit", what, kept_names[idx], agent,
               now - answered[idx]);
      expect_true(env.agents[Head].busy() && env.agents[LaterReader].busy() && env.agents[LaterWriter].busy(),
                  $sformatf("%s: the head or a later request finished before the early answer of the %s", what,
                            kept_names[idx]));
    end
    expect_true(env.agents[DirtyEvictor].buffer_dbids == dbids_before,
                $sformatf("%s: the stale EvictDirty got RSP_COMP_DBID instead of RSP_COMP", what));
    expect_true(env.agents[LastOwner].wclean_comps == wclean_comps_before + 1,
                $sformatf("%s: the stale WriteClean got RSP_COMP_DBID instead of RSP_COMP", what));

    // Freed entries take new requests. The head and the two later requests hold three entries of class 0.
    if (check_entries) begin
      long_reads(int'(room), 5800 + 100 * round, 1650 + 16 * round, retried);
      $display("INFO: %s: %0d of %0d long reads retried with the head and two later requests waiting", what, retried,
               room);
      expect_true(retried == 3, $sformatf("%s: %0d of %0d long reads retried, expected 3 (head and two later requests)",
                                          what, retried, room));
      expect_true(env.agents[Head].busy(), $sformatf("%s: the head finished before the long reads", what));
    end

    // Order of the head and the later requests
    env.wait_agent(Head);
    env.wait_agent(LaterReader);
    env.wait_agent(LaterWriter);
    read_replays(replays_after);
    $display("INFO: %s: head served %0d cycles after its REQ flit, PERF13 rose by %0d", what,
             env.agents[Head].last_grant_cycle - head_sent, replays_after - replays_before);
    expect_true(replays_after > replays_before, $sformatf("%s: PERF13 shows no replay of the head", what));
    expect_grant(Head, contended, ST_E, 1'b0);
    expect_grant(LaterReader, contended, ST_S, 1'b1);
    expect_true(env.agents[Head].last_grant_cycle < env.agents[LaterReader].last_grant_cycle &&
                    env.agents[LaterReader].last_grant_cycle < env.agents[LaterWriter].last_grant_cycle,
                $sformatf("%s: grants at cycles %0d (head), %0d (ReadShared) and %0d (ReadUnique) out of order",
                          what, env.agents[Head].last_grant_cycle, env.agents[LaterReader].last_grant_cycle,
                          env.agents[LaterWriter].last_grant_cycle));

    for (int agent = BusyReader; agent < BusyReader + 3; agent++) env.wait_agent(agent);
    for (int agent = 0; agent < int'(knobs.agents); agent++) env.agents[agent].snoop_delay = 0;
    env.wait_quiet(50);
  endtask

  // EARLY ANSWERS AROUND THE HEAD'S RELEASE
  // Six stale requests (the EvictClean, four EvictDirty and the WriteClean) and the two later requests reach the
  // slice three cycles apart, in a window that starts 15 cycles before the first late snoop answer is due and 3
  // cycles later in each of four rounds. No back-invalidation entry can free before that answer, so every stale
  // request sent before it must be answered early. Those sent later may be answered early or after the head's grant,
  // and the rounds together must see both.
  task automatic release_race();
    int more_evictors[$] = '{BusyReader, BusyReader + 1, BusyReader + 2};
    int unsigned early_count = 0;
    int unsigned late_count = 0;
    start();
    calibrate();

    for (int round = 0; round < 4; round++) begin
      string what = $sformatf("round %0d", round);
      int unsigned set = 1700 + 32 * round;
      int items[$];  // kept flit index, or -1 for the ReadShared and -2 for the ReadUnique
      int next = 0;
      longint unsigned due;
      longint unsigned start_cycle;
      longint unsigned sent_at[$];
      longint unsigned answered_at[$];
      longint unsigned limit;
      bit pending;

      prepare_stale(6000 + 200 * round, set, more_evictors);
      fill_backinv(6100 + 200 * round, set + 8);
      if (!env.agents[Head].read_shared(contended)) tb_fail("the head could not issue");
      env.cycles(40);
      expect_true(env.agents[Head].busy(), $sformatf("%s: the head was served without waiting", what));

      due = env.fabric.late_rsp.size() != 0 ? env.fabric.late_rsp[0].due : now;
      foreach (env.fabric.late_rsp[idx]) if (env.fabric.late_rsp[idx].due < due) due = env.fabric.late_rsp[idx].due;
      expect_true(due > now + 100, $sformatf("%s: the first late answer is due in %0d cycles", what, due - now));
      start_cycle = due - 15 + 3 * round;
      items = '{0, 1, -1, 2, 3, -2, 4, 5};
      foreach (items[idx]) begin
        sent_at.push_back(0);
        answered_at.push_back(0);
      end

      // Send on schedule and note each answer
      limit = due + 2 * HoldCycles;
      do begin
        env.cycles(1);
        if (next < items.size() && now >= start_cycle + 3 * next) begin
          if (items[next] >= 0) env.fabric.send_req(kept_flits[items[next]]);
          else if (items[next] == -1) void'(env.agents[LaterReader].read_shared(contended));
          else void'(env.agents[LaterWriter].read_unique(contended));
          sent_at[next] = now;
          next++;
        end
        pending = next < items.size();
        foreach (items[idx]) begin
          if (items[idx] < 0 || sent_at[idx] == 0 || answered_at[idx] != 0) continue;
          if (env.agents[kept_agents[items[idx]]].busy()) pending = 1'b1;
          else answered_at[idx] = now;
        end
      end while (pending && now < limit);
      expect_true(!pending, $sformatf("%s: stale requests still open %0d cycles after the first late answer", what,
                                      2 * HoldCycles));

      env.wait_agent(Head);
      env.wait_agent(LaterReader);
      env.wait_agent(LaterWriter);
      foreach (items[idx]) begin
        int kept = items[idx];
        bit early;
        if (kept < 0) continue;
        early = answered_at[idx] < env.agents[Head].last_grant_cycle;
        if (early) early_count++;
        else late_count++;
        $display("INFO: %s: %s of agent %0d sent %0d cycles from the first late answer, answered %0d cycles later, %s",
                 what, kept_names[kept], kept_agents[kept], longint'(sent_at[idx]) - longint'(due),
                 answered_at[idx] - sent_at[idx], early ? "before the head's grant" : "after the head's grant");
        if (sent_at[idx] < due) begin
          expect_true(early && answered_at[idx] - sent_at[idx] <= EarlyLimit,
                      $sformatf("%s: the %s of agent %0d sent before any entry could free was not answered early",
                                what, kept_names[kept], kept_agents[kept]));
        end
      end
      expect_grant(Head, contended, ST_E, 1'b0);
      expect_true(env.agents[Head].last_grant_cycle < env.agents[LaterReader].last_grant_cycle &&
                      env.agents[LaterReader].last_grant_cycle < env.agents[LaterWriter].last_grant_cycle,
                  $sformatf("%s: the head and the later requests were granted out of order", what));
      env.agents[SlowOwner].snoop_delay = 0;
      env.agents[SlowOwner + 1].snoop_delay = 0;
      env.wait_quiet(50);
    end

    $display("INFO: %0d stale requests answered before the head's grant, %0d after it", early_count, late_count);
    expect_true(early_count != 0 && late_count != 0, "the windows did not straddle the head's release");
    env.flush_and_check();
  endtask

  // CHAIN ORDER AT THE PORTS
  // An eviction or WriteClean answered RSP_COMP while an older admitted request of its line has not sent its CompAck
  // has left the chain ahead of that request, which only the early answer allows.
  function int port_key(agent_t agent, txn_t txn);
    return int'(agent) * 256 + int'(txn);
  endfunction

  function bit is_write_back(req_op_e op);
    return op inside {REQ_EVICT_CLEAN, REQ_EVICT_DIRTY, REQ_WRITE_CLEAN};
  endfunction

  function void note_request(fb_req_flit_t flit);
    int key = port_key(flit.src, flit.txn_id);
    if (!flit.allow_retry && port_open.exists(key)) begin
      port_open[key].retried = 1'b0;
      port_open[key].sent = now;
      return;
    end
    port_open[key] = '{op: flit.opcode, line: paddr_line(flit.addr), sent: now, retried: 1'b0};
  endfunction

  function void note_response(fb_rsp_flit_t rsp);
    int key = port_key(rsp.tgt, rsp.txn_id);
    if (rsp.opcode == RSP_CREDIT_GRANT || !port_open.exists(key)) return;
    if (rsp.opcode == RSP_RETRY_ACK) begin
      port_open[key].retried = 1'b1;
      return;
    end
    if (rsp.err) begin
      port_open.delete(key);
      return;
    end
    if (!is_write_back(port_open[key].op)) return;
    if (rsp.opcode == RSP_COMP) begin
      foreach (port_open[other]) begin
        if (other != key && port_open[other].line == port_open[key].line && !is_write_back(port_open[other].op) &&
            !port_open[other].retried && port_open[other].sent < port_open[key].sent) begin
          answered_ahead++;
          break;
        end
      end
    end
    port_open.delete(key);
  endfunction

  task automatic watch_chain_order();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.req_valid) note_request(vif.req_flit);
        if (vif.rsp_in_valid && vif.rsp_in_flit.opcode == RSP_COMP_ACK) begin
          port_open.delete(port_key(vif.rsp_in_flit.src, vif.rsp_in_flit.txn_id));
        end
        if (vif.rsp_out_valid) note_response(vif.rsp_out_flit);
      end
    join_none
  endtask

  // RANDOM TRAFFIC ON ONE SET
  // Random requests, evictions and WriteClean on more lines than one set has ways, with a quarter of the agents
  // answering snoops 100 to 400 cycles late, so that ways stay busy, victims crowd the back-invalidation table and
  // evictions cross their snoops. The model checks every answer, and the run must show evictions answered ahead of
  // an older request of their line.
  task automatic chain_random();
    start();
    watch_chain_order();
    start_random(knobs.ops);
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      env.agents[agent].snoop_delay = fb_rand::below(4) == 0 ? fb_rand::range(100, 400) : 0;
    end
    while (!random_done()) env.cycles(100);
    foreach (env.agents[agent]) env.agents[agent].snoop_delay = 0;
    env.flush_and_check();
    env.report();
    $display("INFO: %0d evictions and WriteCleans answered ahead of an older request of their line", answered_ahead);
    expect_true(answered_ahead != 0, "no eviction or WriteClean was answered ahead of an older request of its line");
  endtask

  // EVICTIONS THAT WAIT
  // Round 0: the head hits the owner's M copy and waits for its late answer, and the owner's EvictDirty crosses the
  // snoop. Round 1: the head misses, takes the free way and waits for a slow memory read, behind it the stale
  // EvictClean of a copy that a CleanInvalid took from the eviction buffer. Neither head replays, so each eviction
  // must wait until its head is served. Round 2 follows below.
  task automatic chain_waits();
    int unsigned replays_before;
    int unsigned replays_after;
    longint unsigned sent_cycle;
    start();

    for (int round = 0; round < 2; round++) begin
      string what = round == 0 ? "head that hit" : "miss that took its way";
      int owner = 2 + 2 * round;
      int requester = 3 + 2 * round;
      int unsigned dbids_before;
      contended = make_line(5400 + round, 1300 + round);
      kept_flits.delete();
      kept_agents.delete();
      kept_names.delete();

      if (round == 0) begin
        make_dirty(owner, contended);
        env.agents[owner].snoop_delay = 600;
        read_replays(replays_before);
        if (!env.agents[requester].read_unique(contended)) tb_fail("the head could not issue");
        if (!env.agents[owner].evict(contended)) tb_fail("the owner could not evict");
        req_sent(sent_cycle);
      end else begin
        request(owner, REQ_READ_SHARED, contended);
        if (!env.agents[owner].evict(contended)) tb_fail("the E copy could not be evicted");
        keep_back(owner, "EvictClean");
        do_request(6, REQ_CLEAN_INVALID, contended);
        expect_buffer_snooped(owner, "EvictClean");
        settle();
        read_replays(replays_before);
        knobs.mem_lat_min = 1500;
        knobs.mem_lat_max = 1500;
        if (!env.agents[requester].read_shared(contended)) tb_fail("the head could not issue");
        req_sent(sent_cycle);
        env.cycles(100);
        knobs.mem_lat_min = 100;
        knobs.mem_lat_max = 100;
        send_kept(0, sent_cycle);
      end
      dbids_before = env.agents[owner].buffer_dbids;

      // The eviction is still open when the head is served
      while (env.agents[requester].busy() && env.agents[owner].busy()) env.cycles(1);
      expect_true(env.agents[requester].busy() == 1'b0 && env.agents[owner].busy(),
                  $sformatf("%s: the eviction was answered %0d cycles after its REQ flit, before the head was served",
                            what, now - sent_cycle));
      env.wait_agent(owner);
      $display("INFO: %s: eviction answered %0d cycles after its REQ flit, %0d cycles after the head's grant", what,
               now - sent_cycle, now - env.agents[requester].last_grant_cycle);
      expect_true(env.agents[owner].buffer_dbids == dbids_before,
                  $sformatf("%s: the stale eviction got RSP_COMP_DBID", what));
      read_replays(replays_after);
      expect_true(replays_after == replays_before, $sformatf("%s: PERF13 rose by %0d, so the head replayed", what,
                                                             replays_after - replays_before));
      expect_grant(requester, contended, ST_E, round == 0);
      env.agents[owner].snoop_delay = 0;
      env.wait_quiet(50);
    end
    victim_line_wait();
    env.flush_and_check();
  endtask

  // Withhold SNP credits and spend the ones the slice holds on a ReadUnique of a line with up to 16 sharers
  task automatic hold_snoop_port(int blocker, line_t line);
    int sharers[$];
    int unsigned quiet_cycles = 0;
    int unsigned seen;
    for (int agent = int'(knobs.agents) - 1; agent >= 0 && sharers.size() < 16; agent--) begin
      if (agent != blocker) sharers.push_back(agent);
    end
    foreach (sharers[idx]) request(sharers[idx], REQ_READ_SHARED, line);
    env.wait_quiet(20);
    env.fabric.hold_channel[fb_fabric::ChSnp] = 1'b1;
    env.idle_exempt = 20000;
    if (!env.agents[blocker].read_unique(line)) tb_fail("the blocking ReadUnique could not issue");
    seen = env.fabric.snoops.sum();
    while (quiet_cycles < 100) begin
      env.cycles(1);
      if (env.fabric.snoops.sum() != seen) quiet_cycles = 0;
      else quiet_cycles++;
      seen = env.fabric.snoops.sum();
    end
    expect_true(env.fabric.out_held[fb_fabric::ChSnp] == 0,
                $sformatf("the slice still holds %0d SNP credits", env.fabric.out_held[fb_fabric::ChSnp]));
  endtask

  // Round 2: the head's own line is under back-invalidation. SNP credits are withheld, so the victim's
  // SnpCleanInvalid waits at the port while the owner's dirty line sits unsnooped in its eviction buffer. The head
  // replays for its line's back-invalidation, not for want of a way or an entry, so the owner's EvictDirty behind it
  // must wait, and an early RSP_COMP would drop the only dirty copy.
  task automatic victim_line_wait();
    string what = "line under back-invalidation";
    int owner = 7;
    int newcomer = 8;
    int requester = 9;
    int blocker = 10;
    int unsigned set = 1330;
    int unsigned snoops_before;
    longint unsigned sent_cycle;
    contended = make_line(5450, set);
    for (int idx = 1; idx < int'(SfWays); idx++) begin
      request(Sharer0, REQ_READ_SHARED, make_line(5450 + idx, set));
      request(Sharer1, REQ_READ_SHARED, make_line(5450 + idx, set));
    end
    make_dirty(owner, contended);
    env.wait_quiet(50);
    hold_snoop_port(blocker, make_line(5470, set + 1));

    snoop_mark();
    snoops_before = env.fabric.snoops.sum();
    if (!env.agents[newcomer].read_shared(make_line(5450 + SfWays, set))) tb_fail("the miss could not issue");
    if (!env.agents[requester].read_shared(contended)) tb_fail("the head could not issue");
    if (!env.agents[owner].evict(contended)) tb_fail("the owner could not evict");
    req_sent(sent_cycle);
    env.cycles(300);
    expect_true(env.fabric.snoops.sum() == snoops_before, "a snoop left while SNP credits were withheld");
    expect_true(env.agents[owner].busy() && env.agents[requester].busy(),
                $sformatf("%s: the EvictDirty or the head was answered while the victim snoop waited", what));

    env.fabric.hold_channel[fb_fabric::ChSnp] = 1'b0;
    env.idle_exempt = 0;
    env.wait_agent(owner);
    env.wait_agent(requester);
    env.wait_agent(blocker);
    $display("INFO: %s: EvictDirty answered %0d cycles after its REQ flit, head served %0d cycles after it", what,
             now - sent_cycle, env.agents[requester].last_grant_cycle - sent_cycle);
    expect_true(env.agents[owner].buffer_snoops != 0, {what, ": the victim snoop did not meet the eviction buffer"});
    expect_true(snoops_to_since(owner) == 1 && snoops_since(SNP_SHARED_FWD) == 0,
                $sformatf("%s: the owner got %0d snoops and %0d SnpSharedFwd left, so the head did not wait",
                          what, snoops_to_since(owner), snoops_since(SNP_SHARED_FWD)));
    expect_grant(requester, contended, ST_E, 1'b0);
    env.wait_quiet(50);
  endtask

  // EVICTDIRTY IN A TAG-LOST SET
  // Round 0: the dirty line loses its tag and a miss of another line marks the set. A ReadOnce of the lost line then
  // broadcasts, the owner answers 600 cycles late, and the owner's EvictDirty crosses the broadcast. The eviction
  // waits for the ReadOnce, misses and gets RSP_COMP_DBID, and its data goes out with clear byte enables because
  // the broadcast took the buffer. Round 1: the tag-lost set is full and every back-invalidation entry is held, so a
  // ReadShared of the lost line misses and replays like the head of the early answers. The owner's EvictDirty behind
  // it may hold the only dirty copy, so it must not be answered before the ReadShared is served.
  task automatic chain_tag_lost();
    start();
    calibrate();
    tag_lost_broadcast();
    tag_lost_replay();
    env.flush_and_check();
  endtask

  // Lose the tag of the owner's dirty line, and mark the set by a miss of another line
  task automatic lose_tag(int owner, int finder, line_t finder_line);
    int way;
    make_dirty(owner, contended);
    find_way(contended, way);
    sf_flip(contended, way, tag_offset + 3, tag_offset + 17);
    clear_errors();
    request(finder, REQ_READ_SHARED, finder_line);
    expect_error(ErrEccTagUncorr, "lost tag");
    env.wait_quiet(50);
  endtask

  task automatic tag_lost_broadcast();
    int owner = 2;
    int requester = 4;
    int unsigned dbids_before;
    longint unsigned sent_cycle;
    contended = make_line(5600, 1400);
    lose_tag(owner, 3, make_line(5601, 1400));

    env.agents[owner].snoop_delay = 600;
    snoop_mark();
    if (!env.agents[requester].read_once(contended)) tb_fail("the ReadOnce could not issue");
    if (!env.agents[owner].evict(contended)) tb_fail("the owner could not evict");
    req_sent(sent_cycle);
    dbids_before = env.agents[owner].buffer_dbids;

    while (env.agents[requester].busy() && env.agents[owner].busy()) env.cycles(1);
    expect_true(!env.agents[requester].busy() && env.agents[owner].busy(),
                $sformatf("the EvictDirty was answered %0d cycles after its REQ flit, before the broadcast ReadOnce",
                          now - sent_cycle));
    env.wait_agent(owner);
    $display("INFO: broadcast: EvictDirty answered %0d cycles after its REQ flit", now - sent_cycle);
    expect_true(snoops_since(SNP_CLEAN_INVALID) >= knobs.agents, "the ReadOnce of the lost line did not broadcast");
    expect_true(env.agents[owner].buffer_snoops != 0, "the broadcast did not meet the eviction buffer");
    expect_true(env.agents[owner].buffer_dbids == dbids_before + 1,
                "the EvictDirty behind the broadcast got RSP_COMP instead of RSP_COMP_DBID");
    env.agents[owner].snoop_delay = 0;
    env.wait_quiet(50);
  endtask

  task automatic tag_lost_replay();
    int owner = 2;
    int requester = Head;
    int unsigned set = 1420;
    int unsigned valid;
    int unsigned replays_before;
    int unsigned replays_after;
    longint unsigned sent_cycle;
    line_t finder_line = make_line(5700 + SfWays, set);
    contended = make_line(5700, set);
    for (int idx = 1; idx < int'(SfWays); idx++) begin
      request(Sharer0, REQ_READ_SHARED, make_line(5700 + idx, set));
      request(Sharer1, REQ_READ_SHARED, make_line(5700 + idx, set));
    end
    lose_tag(owner, 3, finder_line);

    // Misses of new lines until every way of the set is valid again
    for (int idx = 1; idx <= 3; idx++) begin
      sf_snapshot();
      valid = 0;
      for (int way = 0; way < int'(SfWays); way++) if (image_row(contended, way)[tag_offset-3+:3] !== 3'b000) valid++;
      if (valid == SfWays) break;
      request(3, REQ_READ_SHARED, make_line(5700 + SfWays + idx, set));
      env.wait_quiet(50);
    end
    expect_true(valid == SfWays, $sformatf("the tag-lost set kept %0d valid ways of %0d", valid, SfWays));
    expect_state(owner, contended, ST_M);

    fill_backinv(5800, set + 8);
    read_replays(replays_before);
    if (!env.agents[requester].read_shared(contended)) tb_fail("the ReadShared of the lost line could not issue");
    if (!env.agents[owner].evict(contended)) tb_fail("the owner could not evict");
    req_sent(sent_cycle);

    while (env.agents[requester].busy() && env.agents[owner].busy()) env.cycles(1);
    expect_true(!env.agents[requester].busy() && env.agents[owner].busy(),
                $sformatf("the EvictDirty was answered %0d cycles after its REQ flit, before the ReadShared ahead",
                          now - sent_cycle));
    env.wait_agent(owner);
    read_replays(replays_after);
    $display("INFO: replay: ReadShared served %0d, EvictDirty answered %0d cycles after the flit, PERF13 up %0d",
             env.agents[requester].last_grant_cycle - sent_cycle, now - sent_cycle, replays_after - replays_before);
    expect_true(replays_after > replays_before, "PERF13 shows no replay of the ReadShared in the tag-lost set");
    env.agents[SlowOwner].snoop_delay = 0;
    env.agents[SlowOwner + 1].snoop_delay = 0;
    env.wait_quiet(50);
  endtask
endclass
