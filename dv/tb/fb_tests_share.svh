class fb_tests_share extends fb_tests_link;
  localparam int unsigned RaisedReserve = TrkEntries * 30 / 100;  // 28 Large, 14 Small
  localparam int unsigned OpenEntries = TrkEntries - LinkSnoopEntries - 4;  // with GW_RESERVE 4
  localparam int unsigned LateWrites = 8;
  localparam longint unsigned RaiseLag = 20;  // cycles from the admission that needs the whole raise to DONE

  // GATEWAY BUSY SETTINGS
  localparam int unsigned LateReserve = 8;
  localparam int LateFirstAgent = 4;  // class-0 writers 4 to 11
  localparam int unsigned GatewayWrites = 112;
  localparam int unsigned GatewayDataGap = 12;  // cycles between two released writes
  localparam int unsigned GatewayWaiting = 16;
  localparam longint unsigned LateBound = 300;
  localparam longint unsigned LateGiveUp = 3000;
  localparam longint unsigned CloseLimit = 5000;

  // PIPE LOAD SETTINGS
  localparam int unsigned LoadSets = 8;
  localparam int unsigned LoadInFlight = 40;
  localparam int unsigned LoadWarmup = 3000;
  localparam int unsigned OfflineWarmup = 1000;
  localparam int unsigned SnoopDelayMin = 150;
  localparam int unsigned SnoopDelayMax = 250;
  localparam longint unsigned MissBoundMax = 5000;
  localparam longint unsigned OfflineBound = 15000;
  localparam int unsigned OfflineLines = 6;
  localparam int Prober = 15;  // valid in both builds
  localparam int OfflineAgent = 14;

  typedef struct {
    int agent;
    line_t line;
    longint unsigned sent;
  } miss_t;

  // Responses seen on RSP out, by agent and txn_id
  longint unsigned retry_cycle[int];
  longint unsigned dbid_cycle[int];
  longint unsigned back_invalidate_cycle[line_t];  // last SNP_CLEAN_INVALID of each line
  longint unsigned credit_grant_cycle[int];  // first RSP_CREDIT_GRANT, by agent and class
  int unsigned dbid_count[NumAgents];

  // Gateway writes
  bit gateway_run = 1'b0;
  bit gateway_stopped = 1'b0;
  int unsigned gateway_next = 0;

  // Pipe load
  miss_t load_open[$];
  bit load_run = 1'b0;
  bit load_stopped = 1'b0;
  int load_agents[$];
  int unsigned load_sets[$];
  int unsigned load_tag = 0;
  int unsigned load_next = 0;
  int unsigned load_done = 0;
  longint unsigned load_latency_sum = 0;
  longint unsigned load_latency_max = 0;

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_share(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    watch_responses();
    case (name)
      "top_share_reserve_raise": reserve_raise();
      "top_share_gateway_raise": gateway_raise(1'b0);
      "top_share_gateway_raise_own": gateway_raise(1'b1);
      "top_share_raise_gateway_busy": gateway_busy(1'b0);
      "top_share_enable_gateway_busy": gateway_busy(1'b1);
      "top_share_pipe1_miss": pipe_miss(1);
      "top_share_pipe0_miss": pipe_miss(0);
      "top_share_pipe1_offline": pipe_offline(1);
      "top_share_pipe0_offline": pipe_offline(0);
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  task automatic watch_responses();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.rsp_out_valid) begin
          int key = int'(vif.rsp_out_flit.tgt) * 256 + int'(vif.rsp_out_flit.txn_id);
          int class_key = int'(vif.rsp_out_flit.tgt) * int'(NumClasses) + int'(vif.rsp_out_flit.qos);
          if (vif.rsp_out_flit.opcode == RSP_RETRY_ACK && !retry_cycle.exists(key)) retry_cycle[key] = now;
          if (vif.rsp_out_flit.opcode == RSP_COMP_DBID && !dbid_cycle.exists(key)) dbid_cycle[key] = now;
          if (vif.rsp_out_flit.opcode == RSP_COMP_DBID) dbid_count[vif.rsp_out_flit.tgt]++;
          if (vif.rsp_out_flit.opcode == RSP_CREDIT_GRANT && !credit_grant_cycle.exists(class_key)) begin
            credit_grant_cycle[class_key] = now;
          end
        end
        if (vif.snp_valid && vif.snp_flit.opcode == SNP_CLEAN_INVALID) back_invalidate_cycle[vif.snp_flit.line] = now;
      end
    join_none
  endtask

  function int held_write_count();
    int count = 0;
    foreach (env.agents[idx]) count += env.agents[idx].held_writes.size();
    return count;
  endfunction

  function int unsigned total_retries();
    int unsigned count = 0;
    foreach (env.agents[idx]) count += env.agents[idx].retries;
    return count;
  endfunction

  // Requests sent and not yet finished, retried ones included
  function int in_flight();
    int count = 0;
    foreach (env.agents[idx]) count += env.agents[idx].pending.num();
    return count - env.fabric.req_queue.size();
  endfunction

  // RESERVATION RAISED UNDER FULL TRAFFIC
  // Every agent keeps four requests of random classes in flight and memory answers slowly, so the tracker stays full
  // while class 0 is given
  // 30 percent of it, then nothing, again and again.
  task automatic reserve_raise();
    line_t lines[$];
    int unsigned retries_before;
    logic [ApbDataW-1:0] reserve;
    start();
    knobs.mem_lat_min = 400;
    knobs.mem_lat_max = 600;
    for (int idx = 0; idx < 256; idx++) lines.push_back(make_line(40 + idx / 32, 600 + idx % 32));
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      env.agents[agent].lines = lines;
      env.agents[agent].mode = fb_agent::MODE_RANDOM;
      env.agents[agent].ops_left = 1000000;
      env.agents[agent].rate_permille = 1000;
      env.agents[agent].max_outstanding = 4;
      env.agents[agent].capacity = 8;
    end

    for (int step = 0; step < 60 && in_flight() < int'(TrkEntries); step++) env.cycles(10);
    expect_true(in_flight() >= int'(TrkEntries), $sformatf("only %0d requests in flight after 600 cycles", in_flight()));
    env.cycles(300);
    for (int round = 0; round < 4; round++) begin
      retries_before = total_retries();
      reserve = ApbDataW'(RaisedReserve);
      commit_reservations(reserve, $sformatf("round %0d: class 0 reservation %0d", round, RaisedReserve));
      $display("INFO: round %0d: class 0 reservation %0d in force by cycle %0d", round, RaisedReserve, now);
      env.cycles(300);
      commit_reservations('0, $sformatf("round %0d: class 0 reservation cleared", round));
      env.cycles(300);
      $display("INFO: round %0d: %0d retries, %0d requests in flight", round, total_retries() - retries_before,
               in_flight());
    end

    foreach (env.agents[agent]) env.agents[agent].ops_left = 0;
    env.flush_and_check();
    env.report();
  endtask

  // CLASS RESERVATION RAISED WHILE EVERY OPEN ENTRY IS HELD, LINK ENABLED
  // Class-3 writes whose data is held back take every entry open to requests. A class-0 reservation committed then
  // finds no free entry, so class-0 writes must be retried and must not take the gateway reserve, and the gateway's
  // EvictClean must still find the write-back entry.
  task automatic gateway_raise(bit own);
    int gateway = int'(NumAgents) - 2;
    int writers = int'(NumAgents) - 2;  // agents 0 up to the gateway
    line_t shared_line = make_line(70, 700);
    line_t late_lines[$];
    int late_keys[$];
    int dbids = 0;
    int retried = 0;
    int unanswered = 0;
    longint unsigned limit;
    longint unsigned evict_sent;
    longint unsigned evict_done = 0;
    line_data_t value;
    logic [ApbDataW-1:0] reserve;

    link_id = int'(NumAgents) - 1;
    gateway_id = gateway;
    gw_reserve = 4;
    link_setup();

    // The gateway holds a local line in S
    request(gateway, REQ_READ_SHARED, shared_line);
    request(0, REQ_READ_SHARED, shared_line);
    expect_state(gateway, shared_line, ST_S);

    // Class-3 writes of the other agents take every entry open to requests
    for (int idx = 0; idx < writers; idx++) begin
      env.agents[idx].fixed_qos = 3;
      env.agents[idx].hold_write_data = 1'b1;
    end
    for (int idx = 0; idx < int'(OpenEntries); idx++) begin
      value = pattern(idx + 1);
      if (!env.agents[idx % writers].write_unique(make_line(100 + idx, 800 + idx), 1'b1, value, '1)) begin
        tb_fail($sformatf("agent %0d could not send WriteUniqueFull %0d", idx % writers, idx));
      end
    end
    limit = now + 3000;
    while (held_write_count() < int'(OpenEntries)) begin
      if (now > limit) begin
        tb_fail($sformatf("%0d of %0d class-3 WriteUniqueFull got RSP_COMP_DBID within 3,000 cycles", held_write_count(),
                          OpenEntries));
      end
      env.cycles(1);
    end
    $display("INFO: %0d class-3 writes hold every entry open to requests", OpenEntries);

    // The gateway's own writes hold the three general entries of its reserve
    if (own) begin
      env.agents[gateway].fixed_qos = 3;
      env.agents[gateway].hold_write_data = 1'b1;
      for (int idx = 0; idx < 3; idx++) begin
        if (!env.agents[gateway].write_unique(make_line(300 + idx, 1000 + idx), 1'b1, pattern(500 + idx), '1)) begin
          tb_fail("the gateway could not send its WriteUniqueFull");
        end
      end
      limit = now + 500;
      while (env.agents[gateway].held_writes.size() < 3) begin
        if (now > limit) begin
          tb_fail($sformatf("%0d of 3 gateway writes got RSP_COMP_DBID within 500 cycles",
                            env.agents[gateway].held_writes.size()));
        end
        env.cycles(1);
      end
      $display("INFO: the gateway's three writes hold the general entries of its reserve");
    end

    // No entry can back the raise until the writes close
    reserve = ApbDataW'(8);
    reg_write(RegCfgReserve, reserve);
    clear_commit_done();
    raise_commit("class 0 reservation of 8 with every open entry held");
    expect_reg(RegActReserve, '1, reserve, "ACT_RESERVE after the raise");
    expect_raise_waiting("class 0 reservation of 8 with every open entry held");
    expect_commit_busy(reserve, "class 0 reservation of 8 with every open entry held");

    // Eight class-0 writes, three cycles apart
    retry_cycle.delete();
    dbid_cycle.delete();
    for (int idx = 0; idx < int'(LateWrites); idx++) begin
      line_t line = make_line(200 + idx, 900 + idx);
      env.agents[idx].fixed_qos = 0;
      if (!env.agents[idx].write_unique(line, 1'b1, pattern(1000 + idx), '1)) begin
        tb_fail($sformatf("agent %0d could not send its class-0 WriteUniqueFull", idx));
      end
      late_lines.push_back(line);
      late_keys.push_back(idx * 256 + int'(env.agents[idx].line_txn[line]));
      env.cycles(3);
    end
    env.cycles(300);

    // The gateway's EvictClean
    env.agents[gateway].fixed_qos = 0;
    if (!env.agents[gateway].evict(shared_line)) tb_fail("the gateway could not send EvictClean");
    evict_sent = now;
    while (now - evict_sent < 500) begin
      if (!env.agents[gateway].line_txn.exists(shared_line)) begin
        evict_done = now;
        break;
      end
      env.cycles(1);
    end

    foreach (late_keys[idx]) begin
      if (dbid_cycle.exists(late_keys[idx])) dbids++;
      else if (retry_cycle.exists(late_keys[idx])) retried++;
      else unanswered++;
    end
    $display("INFO: class-0 writes with every open entry held: %0d RSP_COMP_DBID, %0d RSP_RETRY_ACK, %0d neither",
             dbids, retried, unanswered);
    if (evict_done != 0) $display("INFO: the gateway's EvictClean was answered after %0d cycles", evict_done - evict_sent);
    else $display("INFO: the gateway's EvictClean was not answered within 500 cycles");
    expect_true(dbids == 0, $sformatf("%0d class-0 writes got RSP_COMP_DBID while every entry open to requests was held",
                                      dbids));
    expect_true(unanswered == 0, $sformatf("%0d class-0 writes got neither RSP_RETRY_ACK nor an entry", unanswered));
    expect_true(evict_done != 0 && evict_done - evict_sent <= 300,
                "the gateway's EvictClean was not answered within 300 cycles");
    expect_raise_waiting("class 0 reservation of 8 after the gateway's EvictClean");

    // Released data lets every transaction finish, and the retried writes get their grants
    foreach (env.agents[idx]) env.agents[idx].release_writes();
    env.wait_quiet();
    wait_raise("class 0 reservation of 8 once every write closed", now + RaiseLag);
    foreach (late_lines[idx]) begin
      expect_true(!env.agents[idx].line_txn.exists(late_lines[idx]),
                  $sformatf("class-0 write of agent %0d did not finish after the data was released", idx));
    end
    env.flush_and_check();
    env.report();
  endtask

  // CLASS RESERVATION RAISED WHILE THE GATEWAY KEEPS ITS ENTRIES BUSY
  // The gateway's class-3 writes hold back their data and take every entry open to them. A class-0 reservation of 8
  // is then committed, or it was committed first and the link is enabled now. From then on the gateway frees one
  // entry every 12 cycles and keeps 16 writes waiting for room, so the class-0 writes of agents 4 to 11 meet a steady
  // stream of gateway requests.
  function line_t gateway_line(int unsigned idx);
    return make_line(100 + idx, 800 + idx);
  endfunction

  // Writes that have not got RSP_COMP_DBID, retried ones included
  function int unsigned writes_waiting(int agent);
    return env.agents[agent].pending.num() - env.agents[agent].held_writes.size();
  endfunction

  function int unsigned writes_retried(int agent);
    fb_agent writer = env.agents[agent];
    int unsigned count = 0;
    foreach (writer.pending[txn]) if (writer.pending[txn].retried) count++;
    return count;
  endfunction

  function bit lines_closed(int agent, ref line_t lines[$]);
    foreach (lines[idx]) if (env.agents[agent].line_txn.exists(lines[idx])) return 1'b0;
    return 1'b1;
  endfunction

  function string cycle_text(bit seen, longint unsigned cycle, longint unsigned close);
    if (!seen) return "none";
    if (close == 0) return $sformatf("cycle %0d", cycle);
    return $sformatf("cycle %0d (%0d from the close)", cycle, longint'(cycle) - longint'(close));
  endfunction

  function void send_gateway_write(int gateway);
    if (!env.agents[gateway].write_unique(gateway_line(gateway_next), 1'b1, pattern(3000 + gateway_next), '1)) begin
      tb_fail($sformatf("the gateway could not send WriteUniqueFull %0d", gateway_next));
    end
    gateway_next++;
  endfunction

  task automatic run_gateway(int gateway);
    fork
      begin
        int unsigned tick = 0;
        while (gateway_run) begin
          env.cycles(1);
          tick++;
          if (tick % GatewayDataGap == 0) void'(env.agents[gateway].release_oldest_write());
          if (gateway_run && writes_waiting(gateway) < GatewayWaiting) send_gateway_write(gateway);
        end
        gateway_stopped = 1'b1;
      end
    join_none
  endtask

  task automatic gateway_busy(bit late_enable);
    int gateway = int'(NumAgents) - 2;
    fb_agent writer = env.agents[gateway];
    int unsigned admitted_want = late_enable ? TrkEntries - LateReserve : TrkEntries - LinkSnoopEntries - 1;
    string change = late_enable ? "the enable" : "the commit";
    logic [ApbDataW-1:0] reserve = ApbDataW'(LateReserve);
    line_t before_lines[$];
    line_t late_lines[$];
    int late_agents[$];
    int late_keys[$];
    int unsigned gateway_dbids;
    int unsigned on_time = 0;
    int unsigned granted = 0;
    int unsigned admitted = 0;
    int unsigned retried = 0;
    longint unsigned changed;
    longint unsigned closed = 0;
    longint unsigned limit;

    link_id = int'(NumAgents) - 1;
    gateway_id = gateway;
    gw_reserve = 4;
    if (late_enable) begin
      start();
      reg_write(RegCfgReserve, reserve);
      commit_raise("class 0 reservation of 8 with the link disabled");
      expect_reg(RegActReserve, '1, reserve, "ACT_RESERVE after the raise");
    end else begin
      link_setup();
    end

    // Class-3 writes of the gateway take every entry open to them
    writer.fixed_qos = 3;
    writer.hold_write_data = 1'b1;
    for (int idx = 0; idx < int'(GatewayWrites); idx++) begin
      send_gateway_write(gateway);
      env.cycles(2);
    end
    limit = now + 3000;
    while (writer.held_writes.size() + writes_retried(gateway) < GatewayWrites) begin
      if (now > limit) begin
        tb_fail($sformatf("%0d of %0d gateway writes answered within 3,000 cycles",
                          writer.held_writes.size() + writes_retried(gateway), GatewayWrites));
      end
      env.cycles(1);
    end
    env.cycles(20);
    expect_true(writer.held_writes.size() == admitted_want,
                $sformatf("%0d gateway writes got RSP_COMP_DBID, expected %0d", writer.held_writes.size(),
                          admitted_want));
    $display("INFO: %0d gateway writes hold their entries and %0d wait in retry by cycle %0d",
             writer.held_writes.size(), writes_retried(gateway), now);
    foreach (writer.held_writes[idx]) begin
      before_lines.push_back(writer.pending[writer.held_writes[idx]].line);
    end

    gateway_dbids = dbid_count[gateway];
    changed = now;

    // The gateway frees nothing yet, so the raise waits
    if (late_enable) begin
      link_setup(1'b1, 1'b1);
    end else begin
      reg_write(RegCfgReserve, reserve);
      clear_commit_done();
      raise_commit("class 0 reservation of 8 with the gateway's entries taken");
      expect_reg(RegActReserve, '1, reserve, "ACT_RESERVE after the raise");
      expect_raise_waiting("class 0 reservation of 8 with the gateway's entries taken");
    end
    expect_commit_busy(reserve, {change, " with the gateway's entries taken"});
    $display("INFO: %s committed from cycle %0d to cycle %0d", late_enable ? "link enable" : "class 0 reservation of 8",
             changed, now);

    // Class-0 writes, three cycles apart
    env.cycles(3);
    retry_cycle.delete();
    dbid_cycle.delete();
    credit_grant_cycle.delete();
    for (int idx = 0; idx < int'(LateWrites); idx++) begin
      int agent = LateFirstAgent + idx;
      line_t line = make_line(40 + idx, 900 + idx);
      env.agents[agent].fixed_qos = 0;
      if (!env.agents[agent].write_unique(line, 1'b1, pattern(1000 + idx), '1)) begin
        tb_fail($sformatf("agent %0d could not send its class-0 WriteUniqueFull", agent));
      end
      late_agents.push_back(agent);
      late_lines.push_back(line);
      late_keys.push_back(agent * 256 + int'(env.agents[agent].line_txn[line]));
      env.cycles(3);
    end
    limit = now + 100;
    foreach (late_keys[idx]) begin
      while (!retry_cycle.exists(late_keys[idx]) && !dbid_cycle.exists(late_keys[idx]) && now < limit) env.cycles(1);
      if (retry_cycle.exists(late_keys[idx])) retried++;
    end
    expect_true(retried == LateWrites, $sformatf("%0d of %0d class-0 writes got RSP_RETRY_ACK", retried, LateWrites));

    gateway_run = 1'b1;
    run_gateway(gateway);

    // Until the class-0 writes and a later gateway write are admitted, or the bound after the close
    forever begin
      bit late_done = 1'b1;
      env.cycles(1);
      if (closed == 0 && lines_closed(gateway, before_lines)) begin
        closed = now;
        $display("INFO: the last write admitted before %s closed at cycle %0d", change, closed);
      end
      foreach (late_keys[idx]) if (!dbid_cycle.exists(late_keys[idx])) late_done = 1'b0;
      if (closed != 0 && late_done && dbid_count[gateway] > gateway_dbids) break;
      if (closed != 0 && now - closed >= LateGiveUp) break;
      if (closed == 0 && now - changed > CloseLimit) begin
        tb_fail($sformatf("gateway writes admitted before %s not closed within %0d cycles", change, CloseLimit));
      end
    end

    foreach (late_keys[idx]) begin
      int grant_key = late_agents[idx] * int'(NumClasses);
      bit grant_seen = credit_grant_cycle.exists(grant_key);
      bit dbid_seen = dbid_cycle.exists(late_keys[idx]);
      longint unsigned grant_at = grant_seen ? credit_grant_cycle[grant_key] : 0;
      longint unsigned dbid_at = dbid_seen ? dbid_cycle[late_keys[idx]] : 0;
      if (grant_seen) granted++;
      if (dbid_seen) admitted++;
      if (grant_seen && dbid_seen && grant_at <= closed + LateBound && dbid_at <= closed + LateBound) on_time++;
      $display("INFO: class-0 write of agent %0d: RSP_RETRY_ACK %s, RSP_CREDIT_GRANT %s, RSP_COMP_DBID %s",
               late_agents[idx], cycle_text(1'b1, retry_cycle[late_keys[idx]], closed),
               cycle_text(grant_seen, grant_at, closed), cycle_text(dbid_seen, dbid_at, closed));
    end
    $display("INFO: %0d gateway writes admitted after %s by cycle %0d", dbid_count[gateway] - gateway_dbids, change,
             now);
    if (on_time != LateWrites) begin
      tb_fail($sformatf("%0d of %0d class-0 writes got RSP_CREDIT_GRANT and RSP_COMP_DBID within %0d cycles of cycle %0d, when the last write admitted before %s closed (%0d granted, %0d admitted by cycle %0d)",
                        on_time, LateWrites, LateBound, closed, change, granted, admitted, now));
    end
    expect_true(dbid_count[gateway] > gateway_dbids,
                $sformatf("no gateway write admitted after %s got RSP_COMP_DBID by cycle %0d", change, now));
    wait_raise({"class 0 reservation of 8 after ", change}, now + RaiseLag);

    // Released data lets every transaction finish
    gateway_run = 1'b0;
    while (!gateway_stopped) env.cycles(1);
    foreach (env.agents[idx]) env.agents[idx].release_writes();
    env.wait_quiet();
    foreach (late_lines[idx]) begin
      expect_true(!env.agents[late_agents[idx]].line_txn.exists(late_lines[idx]),
                  $sformatf("class-0 write of agent %0d did not finish", late_agents[idx]));
    end
    env.flush_and_check();
    env.report();
  endtask

  // PIPE LOAD
  // Full sets of one pipe parity are missed by up to 40 reads at a time, and every victim's holder answers its
  // back-invalidation after 150 to 250 cycles, so the back-invalidation entries stay busy.
  function int unsigned load_set(int loaded, int unsigned idx);
    return 16 + 2 * idx + int'(loaded);
  endfunction

  // Each round reads one new line into every set of the list, so the sets fill up without a victim
  task automatic fill_sets(int unsigned sets[$], int agents[$]);
    int unsigned backinv_before = env.fabric.snoops[SNP_CLEAN_INVALID];
    int pick = 0;
    for (int way = 0; way < int'(SfWays); way++) begin
      foreach (sets[idx]) begin
        int agent = agents[pick % agents.size()];
        pick++;
        if (!env.agents[agent].read_shared(make_line(1 + way, sets[idx]))) tb_fail("fill read could not be sent");
      end
      foreach (agents[idx]) env.wait_agent(agents[idx]);
    end
    foreach (sets[idx]) begin
      for (int way = 0; way < int'(SfWays); way++) begin
        int holders = 0;
        foreach (agents[agent]) if (env.agents[agents[agent]].state_of(make_line(1 + way, sets[idx])) == ST_E) holders++;
        expect_true(holders == 1, $sformatf("fill line %0d of set %0d is held E by %0d agents", way, sets[idx], holders));
      end
    end
    expect_true(env.fabric.snoops[SNP_CLEAN_INVALID] == backinv_before, "filling the sets took a victim");
  endtask

  function void slow_snoop_answers();
    foreach (env.agents[idx]) begin
      env.agents[idx].snoop_delay = SnoopDelayMin;
      env.agents[idx].snoop_delay_max = SnoopDelayMax;
    end
  endfunction

  task automatic run_load();
    fork
      begin
        while (load_run) begin
          env.cycles(1);
          for (int idx = 0; idx < load_open.size(); idx++) begin
            if (!env.agents[load_open[idx].agent].line_txn.exists(load_open[idx].line)) begin
              longint unsigned latency = now - load_open[idx].sent;
              load_done++;
              load_latency_sum += latency;
              if (latency > load_latency_max) load_latency_max = latency;
              load_open.delete(idx);
              idx--;
            end
          end
          for (int count = 0; count < 2 && load_open.size() < int'(LoadInFlight); count++) begin
            int agent = load_agents[load_next % load_agents.size()];
            line_t line = make_line(1000 + load_tag, load_sets[load_tag % load_sets.size()]);
            load_next++;
            if (env.agents[agent].read_shared(line)) begin
              load_open.push_back('{agent: agent, line: line, sent: now});
              load_tag++;
            end
          end
        end
        load_stopped = 1'b1;
      end
    join_none
  endtask

  task automatic stop_load();
    load_run = 1'b0;
    while (!load_stopped) env.cycles(1);
  endtask

  function longint unsigned load_mean();
    return load_done == 0 ? 0 : load_latency_sum / load_done;
  endfunction

  function void setup_load(int loaded, int skip_a, int skip_b);
    load_sets.delete();
    load_agents.delete();
    for (int idx = 0; idx < int'(LoadSets); idx++) load_sets.push_back(load_set(loaded, idx));
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      if (agent != skip_a && agent != skip_b) load_agents.push_back(agent);
    end
  endfunction

  // One miss in a full set of the other pipe, sent while the load runs, must be served in a time of the order of
  // the loaded pipe's own misses
  task automatic pipe_miss(int probed);
    int loaded = 1 - probed;
    int unsigned probe_set = 40 + probed;
    int unsigned sets[$];
    line_t line = make_line(2000, probe_set);
    longint unsigned sent;
    longint unsigned served = 0;
    longint unsigned bound = MissBoundMax;
    longint unsigned fixed_bound = 0;
    longint unsigned victim_at = 0;
    longint unsigned stopped;
    longint unsigned backinv_before;
    // A fixed bound from the command line measures how long the miss waits
    void'($value$plusargs("miss_bound=%d", fixed_bound));
    start();
    setup_load(loaded, Prober, OfflineAgent);
    sets = load_sets;
    sets.push_back(probe_set);
    fill_sets(sets, load_agents);
    slow_snoop_answers();
    load_run = 1'b1;
    run_load();
    env.cycles(LoadWarmup);

    backinv_before = env.fabric.snoops[SNP_CLEAN_INVALID];
    if (!env.agents[Prober].read_shared(line)) tb_fail("the probe miss could not be sent");
    sent = now;
    forever begin
      if (!env.agents[Prober].line_txn.exists(line)) begin
        served = now;
        break;
      end
      if (load_mean() != 0 && 4 * load_mean() + 1000 < MissBoundMax) bound = 4 * load_mean() + 1000;
      if (fixed_bound != 0) bound = fixed_bound;
      if (now - sent > bound) break;
      env.cycles(1);
    end
    $display("INFO: pipe %0d load: %0d misses done, mean latency %0d cycles, longest %0d, %0d back-invalidations in the probe window",
             loaded, load_done, load_mean(), load_latency_max, env.fabric.snoops[SNP_CLEAN_INVALID] - backinv_before);
    stop_load();
    stopped = now;
    for (int way = 0; way < int'(SfWays); way++) begin
      line_t held = make_line(1 + way, probe_set);
      if (back_invalidate_cycle.exists(held) && back_invalidate_cycle[held] >= sent) victim_at = back_invalidate_cycle[held];
    end
    if (victim_at != 0) $display("INFO: victim snoop of the pipe %0d miss %0d cycles after it was sent", probed, victim_at - sent);
    else $display("INFO: no victim snoop of the pipe %0d miss by the end of the load", probed);
    if (served != 0) begin
      $display("INFO: pipe %0d miss served after %0d cycles, bound %0d", probed, served - sent, bound);
    end else begin
      while (env.agents[Prober].line_txn.exists(line) && now - stopped < 50000) env.cycles(1);
      if (env.agents[Prober].line_txn.exists(line)) begin
        $display("INFO: pipe %0d miss not served %0d cycles after the load stopped", probed, now - stopped);
      end else begin
        $display("INFO: pipe %0d miss served %0d cycles after the load stopped, %0d after it was sent", probed,
                 now - stopped, now - sent);
      end
      tb_fail($sformatf("pipe %0d miss not served within %0d cycles (4 x mean pipe %0d miss latency %0d + 1,000, at most %0d) under the pipe %0d load",
                        probed, bound, loaded, load_mean(), MissBoundMax, loaded));
    end
    expect_grant(Prober, line, ST_E, 1'b0);
    expect_true(victim_at != 0, "the miss in a full set was served without a victim snoop");
    env.flush_and_check();
    env.report();
  endtask

  // An agent holding lines in sets of the other pipe is taken offline while the load runs
  task automatic pipe_offline(int probed);
    int loaded = 1 - probed;
    line_t lines[$];
    longint unsigned sent;
    longint unsigned done_at = 0;
    longint unsigned stopped;
    longint unsigned bound = OfflineBound;
    logic [ApbDataW-1:0] status;
    // A longer bound from the command line measures how long the offline operation takes
    void'($value$plusargs("offline_bound=%d", bound));
    start();
    setup_load(loaded, Prober, OfflineAgent);
    fill_sets(load_sets, load_agents);
    for (int idx = 0; idx < int'(OfflineLines); idx++) begin
      lines.push_back(make_line(3000 + idx, 100 + 2 * idx + probed));
      request(OfflineAgent, REQ_READ_SHARED, lines[idx]);
      expect_state(OfflineAgent, lines[idx], ST_E);
    end
    slow_snoop_answers();
    load_run = 1'b1;
    run_load();
    env.cycles(OfflineWarmup);

    reg_write(RegCfgOnline0, ~(32'h1 << OfflineAgent));
    fbm_set_online(OfflineAgent, 0);
    commit_expect(1'b1, "agent offline under the load");
    sent = now;
    forever begin
      reg_read(RegStatus, status);
      if (status[StIdle] && !status[StBusy] && status[StDone]) begin
        done_at = now;
        break;
      end
      if (now - sent > bound) break;
    end
    $display("INFO: pipe %0d load: %0d misses done, mean latency %0d cycles, longest %0d", loaded, load_done, load_mean(),
             load_latency_max);
    stop_load();
    stopped = now;
    if (done_at != 0) begin
      $display("INFO: offline of an agent with %0d lines in pipe %0d sets done after %0d cycles under the load",
               OfflineLines, probed, done_at - sent);
    end else begin
      do begin
        reg_read(RegStatus, status);
      end while (!(status[StIdle] && !status[StBusy] && status[StDone]) && now - stopped < 100000);
      $display("INFO: offline of an agent with %0d lines in pipe %0d sets %s %0d cycles after the load stopped, %0d after the commit",
               OfflineLines, probed, status[StDone] ? "done" : "not done", now - stopped, now - sent);
      tb_fail($sformatf("agent offline not done within %0d cycles of the commit under the pipe %0d load", bound, loaded));
    end
    expect_true(env.agents[OfflineAgent].state.num() == 0,
                $sformatf("offline agent still holds %0d lines", env.agents[OfflineAgent].state.num()));
    reg_write(RegCfgOnline0, '1);
    commit_and_wait(200, "agent online");
    fbm_set_online(OfflineAgent, 1);
    env.flush_and_check();
    env.report();
  endtask
endclass
