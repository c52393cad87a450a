class fb_tests_reserve extends fb_tests_share;
  localparam int unsigned GatewayReserve = 4;
  localparam int unsigned Raise = 8;  // class-0 reservation of the directed raises
  localparam int unsigned RaiseBound = 300;  // cycles after the last earlier transaction closed
  localparam int unsigned GatewayBound = 300;
  localparam int unsigned EvictBound = 300;
  localparam int unsigned AdmitBound = 40;  // REQ flit to RSP_COMP_DBID with the tracker idle
  localparam int unsigned RetryBound = 2000;  // RSP_RETRY_ACK to the resend in the random test
  localparam int unsigned CloseBound = 3000;
  localparam int unsigned FirstFiller = 12;  // agents below it send the late requests
  localparam int unsigned StreamInFlight = OpenEntries + 8;
  localparam int unsigned StreamTag = 32'h400;

  typedef struct {
    int agent;
    line_t line;
    int key;
    longint unsigned sent;
  } write_t;

  // What the watchers saw
  longint unsigned req_cycle[int];  // first REQ flit of each agent and txn
  longint unsigned closed_at[line_t];  // B of the last memory write of each line
  line_t aw_lines[int][$];

  // Gateway streams
  bit stream_run = 1'b0;
  bit stream_stopped = 1'b1;
  int unsigned stream_sent = 0;
  int unsigned stream_admitted = 0;
  write_t stream_open[$];

  // Held data released by age in the random test
  longint unsigned retry_bound = RetryBound;
  bit release_run = 1'b0;
  longint unsigned release_at[int];
  longint unsigned last_release = 0;

  // Flags shared with forked loops, kept here so that every simulator sees one copy
  bit evicting = 1'b0;
  bit filled = 1'b0;
  bit streaming = 1'b0;
  write_t class3_writes[$];

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_reserve(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    watch_responses();
    watch_requests();
    watch_writes();
    case (name)
      "top_reserve_raise_gateway_reserve": raise_gateway_reserve(1'b0);
      "top_reserve_raise_gateway_first": raise_gateway_reserve(1'b1);
      "top_reserve_raise_gateway_evicts": raise_gateway_evicts();
      "top_reserve_enable_idle": enable_idle();
      "top_reserve_enable_busy": enable_busy();
      "top_reserve_raise_two_classes": raise_two_classes();
      "top_reserve_raise_random": raise_random();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // WATCHERS
  task automatic watch_requests();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.req_valid && vif.req_flit.allow_retry) begin
          int key = int'(vif.req_flit.src) * 256 + int'(vif.req_flit.txn_id);
          if (!req_cycle.exists(key)) req_cycle[key] = now;
        end
      end
    join_none
  endtask

  // AXI keeps the order of B within one ID
  task automatic watch_writes();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.awvalid && vif.awready) aw_lines[int'(vif.awid)].push_back(paddr_line(vif.awaddr));
        if (vif.bvalid && vif.bready && aw_lines.exists(int'(vif.bid)) && aw_lines[int'(vif.bid)].size() != 0) begin
          closed_at[aw_lines[int'(vif.bid)].pop_front()] = now;
        end
      end
    join_none
  endtask

  // HELPERS
  function int txn_key(int agent, line_t line);
    return agent * 256 + int'(env.agents[agent].line_txn[line]);
  endfunction

  function void send_write(int agent, line_t line, int unsigned seed_value, ref write_t list[$]);
    if (!env.agents[agent].write_unique(line, 1'b1, pattern(seed_value), '1)) begin
      tb_fail($sformatf("agent %0d could not send WriteUniqueFull to line 0x%0h", agent, line));
      return;
    end
    list.push_back('{agent: agent, line: line, key: txn_key(agent, line), sent: now});
  endfunction

  function int admitted(write_t list[$]);
    int count = 0;
    foreach (list[idx]) if (dbid_cycle.exists(list[idx].key)) count++;
    return count;
  endfunction

  function int retried(write_t list[$]);
    int count = 0;
    foreach (list[idx]) if (retry_cycle.exists(list[idx].key)) count++;
    return count;
  endfunction

  function longint unsigned last_admitted(write_t list[$]);
    longint unsigned last = 0;
    foreach (list[idx]) if (dbid_cycle.exists(list[idx].key) && dbid_cycle[list[idx].key] > last) last = dbid_cycle[list[idx].key];
    return last;
  endfunction

  function longint unsigned first_admitted(write_t list[$]);
    longint unsigned first = '1;
    foreach (list[idx]) if (dbid_cycle.exists(list[idx].key) && dbid_cycle[list[idx].key] < first) first = dbid_cycle[list[idx].key];
    return first;
  endfunction

  // The last B of the lines, or 0 while one of them has not closed
  function longint unsigned all_closed(write_t list[$], longint unsigned since);
    longint unsigned last = 0;
    foreach (list[idx]) begin
      if (!closed_at.exists(list[idx].line) || closed_at[list[idx].line] < since) return 0;
      if (closed_at[list[idx].line] > last) last = closed_at[list[idx].line];
    end
    return last;
  endfunction

  // The data of one held write leaves, in the way release_writes sends it
  function void release_txn(int agent, txn_t txn);
    fb_agent source = env.agents[agent];
    foreach (source.held_writes[idx]) begin
      if (source.held_writes[idx] == txn) begin
        source.held_writes.delete(idx);
        break;
      end
    end
    model_check(fbm_write_data(agent, int'(txn), source.pending[txn].wdata, source.pending[txn].wbe));
    source.send_line_be(DAT_WRITE_DATA, '0, txn, source.held_write_slot[txn], ST_I, ST_I, source.pending[txn].wdata,
                        source.pending[txn].wbe, 1'b0);
    source.held_write_slot.delete(txn);
    source.writes++;
    source.close(txn);
  endfunction

  function bit release_oldest(int agent);
    if (env.agents[agent].held_writes.size() == 0) return 1'b0;
    release_txn(agent, env.agents[agent].held_writes[0]);
    return 1'b1;
  endfunction

  task automatic wait_held(int agent_count, int first, int want, longint unsigned bound, string what);
    longint unsigned limit = now + bound;
    int held;
    do begin
      held = 0;
      for (int agent = first; agent < first + agent_count; agent++) held += env.agents[agent].held_writes.size();
      if (held >= want) break;
      if (now > limit) tb_fail($sformatf("%s: %0d of %0d writes got RSP_COMP_DBID within %0d cycles", what, held, want, bound));
      env.cycles(1);
    end while (1);
  endtask

  function logic [ApbDataW-1:0] reserve_value(int unsigned class0, int unsigned class1, int unsigned class2,
                                              int unsigned class3);
    return {1'b0, 7'(class3), 1'b0, 7'(class2), 1'b0, 7'(class1), 1'b0, 7'(class0)};
  endfunction

  // Class-3 writes of agents FirstFiller up to the gateway, data held, take every entry open to requests
  task automatic fill_open_entries(ref write_t fillers[$]);
    int gateway = gateway_id;
    int count = gateway - int'(FirstFiller);
    for (int agent = int'(FirstFiller); agent < gateway; agent++) begin
      env.agents[agent].fixed_qos = 3;
      env.agents[agent].hold_write_data = 1'b1;
    end
    for (int idx = 0; idx < int'(OpenEntries); idx++) begin
      send_write(int'(FirstFiller) + idx % count, make_line(100 + idx, 800 + idx), idx + 1, fillers);
    end
    wait_held(count, int'(FirstFiller), int'(OpenEntries), 3000, "class-3 fill");
    $display("INFO: %0d class-3 writes of %0d agents hold every entry open to requests", OpenEntries, count);
  endtask

  // One held filler write every spacing cycles, round robin over the agents
  task automatic release_slowly(int unsigned spacing, int unsigned count);
    int released = 0;
    int agent = int'(FirstFiller);
    while (released < int'(count) && held_write_count() != 0) begin
      for (int tries = 0; tries < int'(NumAgents); tries++) begin
        agent = agent + 1 >= gateway_id ? int'(FirstFiller) : agent + 1;
        if (release_oldest(agent)) break;
      end
      released++;
      last_release = now;
      env.cycles(int'(spacing));
    end
  endtask

  // The gateway keeps up to StreamInFlight class-3 writes of new lines in flight, and resends on every grant
  task automatic run_stream();
    fb_agent gateway = env.agents[gateway_id];
    stream_run = 1'b1;
    stream_stopped = 1'b0;
    fork
      begin
        while (stream_run) begin
          if (gateway.pending.num() < int'(StreamInFlight)) begin
            line_t line = make_line(StreamTag + stream_sent, 400 + stream_sent % 64);
            if (gateway.write_unique(line, 1'b1, pattern(5000 + stream_sent), '1)) begin
              stream_open.push_back('{agent: gateway_id, line: line, key: txn_key(gateway_id, line), sent: now});
            end
            stream_sent++;
          end
          for (int idx = 0; idx < stream_open.size(); idx++) begin
            if (dbid_cycle.exists(stream_open[idx].key) && dbid_cycle[stream_open[idx].key] >= stream_open[idx].sent) begin
              stream_admitted++;
              stream_open.delete(idx);
              idx--;
            end
          end
          env.cycles(1);
        end
        stream_stopped = 1'b1;
      end
    join_none
  endtask

  task automatic stop_stream();
    stream_run = 1'b0;
    while (!stream_stopped) env.cycles(1);
  endtask

  // Link setup with the gateway next to the link agent id, as in the gateway raise tests
  task automatic gateway_setup();
    link_id = int'(NumAgents) - 1;
    gateway_id = int'(NumAgents) - 2;
    gw_reserve = GatewayReserve;
    link_setup();
  endtask

  // With waits set every entry that could back the raise is held, so the commit must stay in flight
  task automatic raise_class0(int unsigned value, string what, bit waits);
    logic [ApbDataW-1:0] reserve = reserve_value(value, 0, 0, 0);
    reg_write(RegCfgReserve, reserve);
    if (waits) begin
      clear_commit_done();
      raise_commit(what);
      expect_reg(RegActReserve, '1, reserve, {what, ": ACT_RESERVE"});
      expect_raise_waiting(what);
      expect_commit_busy(reserve, what);
    end else begin
      commit_raise(what);
      expect_reg(RegActReserve, '1, reserve, {what, ": ACT_RESERVE"});
    end
  endtask

  // Class-0 writes of agents 0 up to 7, three cycles apart
  task automatic send_late_writes(ref write_t late[$]);
    for (int idx = 0; idx < int'(LateWrites); idx++) begin
      env.agents[idx].fixed_qos = 0;
      send_write(idx, make_line(200 + idx, 900 + idx), 1000 + idx, late);
      env.cycles(3);
    end
  endtask

  // Late writes must be admitted by RaiseBound cycles after every earlier write has closed
  task automatic wait_late(write_t late[$], write_t earlier[$], longint unsigned since, string what,
                           output longint unsigned closed, output longint unsigned done);
    longint unsigned limit = now + CloseBound;
    closed = 0;
    done = 0;
    forever begin
      if (closed == 0) closed = all_closed(earlier, since);
      if (admitted(late) == late.size()) begin
        done = last_admitted(late);
        break;
      end
      if (closed != 0 && now > closed + RaiseBound) break;
      if (closed == 0 && now > limit) begin
        tb_fail($sformatf("%s: the writes admitted before the commit had not all closed %0d cycles later", what,
                          CloseBound));
      end
      env.cycles(1);
    end
  endtask

  // The n-th close among the lines since a cycle, or 0 while fewer have closed
  function longint unsigned nth_closed(write_t list[$], longint unsigned since, int n);
    longint unsigned times[$];
    foreach (list[idx]) begin
      if (closed_at.exists(list[idx].line) && closed_at[list[idx].line] >= since) times.push_back(closed_at[list[idx].line]);
    end
    if (times.size() < n) return 0;
    times.sort();
    return times[n-1];
  endfunction

  // RAISE WHILE THE GATEWAY WRITES
  // The gateway starts with nothing in the tracker and must still get its reserve while the raise waits. Then it
  // keeps StreamInFlight writes going while the fillers close one by one, and the class-0 writes must still get in
  // by RaiseBound cycles after the last filler closed. With first set, every entry that frees must go to the raise
  // before the gateway gets it, so the class-0 writes must be admitted within FirstBound cycles of the close of the
  // Raise-th filler.
  localparam int unsigned FirstBound = 100;

  task automatic raise_gateway_reserve(bit first);
    write_t fillers[$];
    write_t late[$];
    write_t own[$];
    write_t extra[$];
    line_t shared_line = make_line(70, 700);
    fb_agent gateway;
    longint unsigned commit_cycle;
    longint unsigned gateway_start;
    longint unsigned evict_sent;
    longint unsigned evict_done = 0;
    longint unsigned release_start;
    int unsigned stream_before;

    gateway_setup();
    gateway = env.agents[gateway_id];
    request(gateway_id, REQ_READ_SHARED, shared_line);
    request(0, REQ_READ_SHARED, shared_line);
    expect_state(gateway_id, shared_line, ST_S);

    fill_open_entries(fillers);
    raise_class0(Raise, "class-0 raise with every open entry held", 1'b1);
    commit_cycle = raise_commit_cycle;
    send_late_writes(late);

    // Gateway reserve while the raise waits
    gateway.fixed_qos = 3;
    gateway.hold_write_data = 1'b1;
    gateway_start = now;
    for (int idx = 0; idx < int'(GatewayReserve) - 1; idx++) send_write(gateway_id, make_line(300 + idx, 1000 + idx), 500 + idx, own);
    while (admitted(own) < own.size() && now - gateway_start <= GatewayBound) env.cycles(1);
    expect_true(admitted(own) == own.size(),
                $sformatf("%0d of %0d gateway writes got RSP_COMP_DBID within %0d cycles while the raise waits",
                          admitted(own), own.size(), GatewayBound));
    gateway.fixed_qos = 0;
    if (!gateway.evict(shared_line)) tb_fail("the gateway could not send EvictClean");
    evict_sent = now;
    while (now - gateway_start <= GatewayBound) begin
      if (!gateway.line_txn.exists(shared_line)) begin
        evict_done = now;
        break;
      end
      env.cycles(1);
    end
    expect_true(evict_done != 0, $sformatf("the gateway's EvictClean after its %0d writes was not answered within %0d cycles of its first write",
                                           own.size(), GatewayBound));
    $display("INFO: the gateway's %0d writes admitted by cycle %0d and its EvictClean answered %0d cycles after it was sent, %0d after the first write",
             own.size(), last_admitted(own) - gateway_start, evict_done - evict_sent, evict_done - gateway_start);

    // The write-back entry takes no general write
    gateway.fixed_qos = 3;
    send_write(gateway_id, make_line(310, 1010), 510, extra);
    env.cycles(60);
    expect_true(admitted(extra) == 0, "a fourth gateway write was admitted while the raise waits with every entry held");
    expect_true(retried(extra) == 1, "a fourth gateway write got no RSP_RETRY_ACK while every entry was held");
    expect_true(admitted(late) == 0, $sformatf("%0d class-0 writes were admitted before any entry freed", admitted(late)));
    expect_true(retried(late) == late.size(), $sformatf("%0d of %0d class-0 writes got RSP_RETRY_ACK", retried(late),
                                                       late.size()));
    expect_raise_waiting("class-0 raise with the gateway's reserve taken");

    // The gateway streams while the fillers close one by one
    gateway.release_writes();
    run_stream();
    env.cycles(20);
    stream_before = stream_admitted;
    release_start = now;
    fork
      release_slowly(4, OpenEntries);
    join_none
    if (first) expect_raise_first(late, fillers, release_start, stream_before);
    else expect_raise_late(late, fillers, release_start, commit_cycle, stream_before);
    wait_raise("class-0 raise once the class-0 writes were admitted", now + RaiseLag);

    stop_stream();
    foreach (env.agents[idx]) env.agents[idx].release_writes();
    env.wait_quiet();
    env.flush_and_check();
    env.report();
  endtask

  task automatic expect_raise_first(write_t late[$], write_t fillers[$], longint unsigned release_start,
                                    int unsigned stream_before);
    longint unsigned backed = 0;
    forever begin
      if (backed == 0) backed = nth_closed(fillers, release_start, Raise);
      if (admitted(late) == late.size()) break;
      if (backed != 0 && now > backed + FirstBound) break;
      if (backed == 0 && now > release_start + CloseBound) begin
        tb_fail($sformatf("fewer than %0d fillers closed within %0d cycles of the first release", Raise, CloseBound));
      end
      env.cycles(1);
    end
    $display("INFO: the %0dth filler closed %0d cycles after the first release, %0d gateway writes admitted since",
             Raise, backed - release_start, stream_admitted - stream_before);
    if (admitted(late) == late.size()) begin
      $display("INFO: class-0 writes admitted %0d to %0d cycles after the %0dth filler closed",
               longint'(first_admitted(late)) - longint'(backed), longint'(last_admitted(late)) - longint'(backed), Raise);
    end else begin
      tb_fail($sformatf("%0d of %0d class-0 writes were not admitted within %0d cycles after %0d fillers closed, while %0d gateway writes sent after the commit were admitted",
                        late.size() - admitted(late), late.size(), FirstBound, Raise, stream_admitted - stream_before));
    end
  endtask

  task automatic expect_raise_late(write_t late[$], write_t fillers[$], longint unsigned release_start,
                                   longint unsigned commit_cycle, int unsigned stream_before);
    longint unsigned closed;
    longint unsigned done;
    wait_late(late, fillers, release_start, "raise under the gateway stream", closed, done);
    if (closed != 0) begin
      $display("INFO: fillers released from cycle %0d to %0d, the last closed at %0d, %0d gateway writes admitted meanwhile",
               release_start, last_release, closed, stream_admitted - stream_before);
    end else begin
      $display("INFO: fillers released from cycle %0d on, not all closed yet, %0d gateway writes admitted meanwhile",
               release_start, stream_admitted - stream_before);
    end
    if (done != 0) begin
      $display("INFO: class-0 writes admitted %0d to %0d cycles after the first release, %0d after the commit",
               first_admitted(late) - release_start, done - release_start, done - commit_cycle);
    end else begin
      tb_fail($sformatf("%0d of %0d class-0 writes were not admitted within %0d cycles after the last write admitted before the raise closed, while the gateway sent writes (%0d admitted after the commit)",
                        late.size() - admitted(late), late.size(), RaiseBound, stream_admitted - stream_before));
    end
  endtask

  // RAISE WHILE THE GATEWAY EVICTS
  // The gateway holds every entry it can get with held writes, the raise is committed, and the gateway then sends
  // an EvictClean or WriteClean every EvictSpacing cycles while its data leaves one write every ReleaseSpacing
  // cycles.
  localparam int unsigned EvictSpacing = 16;
  localparam int unsigned ReleaseSpacing = 8;
  localparam int unsigned GatewayLines = 48;

  task automatic raise_gateway_evicts();
    write_t held[$];
    write_t late[$];
    line_t dirty_lines[$];
    line_t clean_lines[$];
    line_t evict_line[$];
    longint unsigned evict_sent[$];
    longint unsigned evict_done[$];
    fb_agent gateway;
    int gateway_held = int'(OpenEntries + GatewayReserve - 1);
    longint unsigned commit_cycle;
    longint unsigned closed;
    longint unsigned done;
    longint unsigned longest = 0;
    int unanswered = 0;

    gateway_setup();
    gateway = env.agents[gateway_id];
    for (int idx = 0; idx < int'(GatewayLines); idx++) begin
      line_t line = make_line(600 + idx, 300 + idx);
      if (!gateway.read_unique(line)) tb_fail($sformatf("the gateway could not send ReadUnique to line 0x%0h", line));
      dirty_lines.push_back(line);
    end
    env.wait_agent(gateway_id);
    foreach (dirty_lines[idx]) expect_state(gateway_id, dirty_lines[idx], ST_M);

    gateway.fixed_qos = 3;
    gateway.hold_write_data = 1'b1;
    for (int idx = 0; idx < gateway_held; idx++) send_write(gateway_id, make_line(100 + idx, 800 + idx), idx + 1, held);
    wait_held(1, gateway_id, gateway_held, 3000, "gateway writes");
    $display("INFO: %0d gateway writes hold every entry open to requests and the gateway's general entries", gateway_held);

    raise_class0(Raise, "class-0 raise with the gateway holding every entry", 1'b1);
    commit_cycle = raise_commit_cycle;
    send_late_writes(late);
    expect_raise_waiting("class-0 raise with the gateway holding every entry, class-0 writes sent");

    // Write-backs of the gateway
    evicting = 1'b1;
    fork
      begin
        int pick = 0;
        while (evicting) begin
          line_t line;
          bit sent = 1'b0;
          gateway.fixed_qos = pick % 4;
          if (pick % 2 == 0 && dirty_lines.size() != 0) begin
            line = dirty_lines.pop_front();
            sent = gateway.write_clean(line);
            if (sent) clean_lines.push_back(line);
          end else if (clean_lines.size() != 0 && !gateway.line_txn.exists(clean_lines[0])) begin
            line = clean_lines.pop_front();
            sent = gateway.evict(line);
          end
          if (sent) begin
            evict_line.push_back(line);
            evict_sent.push_back(now);
            evict_done.push_back(0);
          end
          pick++;
          for (int step = 0; step < int'(EvictSpacing); step++) begin
            foreach (evict_line[idx]) begin
              if (evict_done[idx] == 0 && !gateway.line_txn.exists(evict_line[idx])) evict_done[idx] = now;
            end
            env.cycles(1);
          end
        end
      end
      begin
        while (gateway.held_writes.size() != 0) begin
          void'(release_oldest(gateway_id));
          last_release = now;
          env.cycles(int'(ReleaseSpacing));
        end
      end
    join_none

    wait_late(late, held, commit_cycle, "raise under gateway write-backs", closed, done);
    if (done != 0) begin
      $display("INFO: class-0 writes admitted %0d to %0d cycles after the commit, %0d of %0d gateway writes still holding their data",
               first_admitted(late) - commit_cycle, done - commit_cycle, gateway.held_writes.size(), held.size());
    end else begin
      tb_fail($sformatf("%0d of %0d class-0 writes were not admitted within %0d cycles after the last gateway write admitted before the raise closed",
                        late.size() - admitted(late), late.size(), RaiseBound));
    end
    wait_raise("class-0 raise under gateway write-backs once the class-0 writes were admitted", now + RaiseLag);
    while (gateway.held_writes.size() != 0) env.cycles(1);
    env.cycles(int'(EvictBound));
    evicting = 1'b0;
    env.cycles(int'(EvictSpacing) + 1);
    for (int step = 0; step <= int'(EvictBound); step++) begin
      unanswered = 0;
      foreach (evict_line[idx]) begin
        if (evict_done[idx] == 0 && !gateway.line_txn.exists(evict_line[idx])) evict_done[idx] = now;
        if (evict_done[idx] == 0) unanswered++;
      end
      if (unanswered == 0) break;
      env.cycles(1);
    end
    unanswered = 0;

    foreach (evict_line[idx]) begin
      longint unsigned waited = evict_done[idx] == 0 ? now - evict_sent[idx] : evict_done[idx] - evict_sent[idx];
      if (evict_done[idx] == 0) unanswered++;
      if (waited > longest) longest = waited;
    end
    $display("INFO: %0d gateway write-backs sent, the longest waited %0d cycles, %0d unanswered", evict_line.size(),
             longest, unanswered);
    expect_true(evict_line.size() >= 20, $sformatf("only %0d gateway write-backs were sent", evict_line.size()));
    expect_true(unanswered == 0 && longest <= EvictBound,
                $sformatf("a gateway write-back waited %0d cycles (%0d unanswered), above the %0d-cycle bound", longest,
                          unanswered, EvictBound));

    env.wait_quiet();
    env.flush_and_check();
    env.report();
  endtask

  // RESERVATIONS OF AN IDLE TRACKER
  // The class reservations take every open entry, so no entry is shared. The requests wait at the REQ port during
  // the commit that enables the link and enter right after its APB write. Class 3 asks for FloodExtra entries more
  // than its reservation, and then classes 0 to 2 fill theirs. Class 3 must get exactly its reservation and the
  // other classes every entry of theirs, each within AdmitBound cycles of its REQ flit. The same is repeated after
  // a new split committed with the tracker idle.
  localparam int unsigned FloodExtra = 8;

  function void fill_class(int qos, int unsigned count, ref write_t sent[$]);
    int per_class = gateway_id / int'(NumClasses);
    for (int idx = 0; idx < int'(count); idx++) begin
      int agent = qos + int'(NumClasses) * (idx % per_class);
      int unsigned serial = 100 + stream_sent++;
      env.agents[agent].fixed_qos = qos;
      env.agents[agent].hold_write_data = 1'b1;
      send_write(agent, make_line(serial, 800 + serial % 128), serial, sent);
    end
  endfunction

  // A request that was not retried must get RSP_COMP_DBID within AdmitBound cycles of its REQ flit, and a retried one
  // its credit grant within AdmitBound cycles of the RSP_RETRY_ACK. The resend itself queues behind the REQ flits
  // still waiting in the testbench, so its admission is not timed.
  task automatic expect_admitted_soon(write_t sent[$], int want, string what);
    longint unsigned limit;
    int quick = 0;
    int retried_count = 0;
    longint unsigned longest = 0;
    longint unsigned grant_wait = 0;
    while (env.fabric.req_queue.size() != 0) env.cycles(1);
    limit = now + AdmitBound + 10;
    while (admitted(sent) < want && now < limit) env.cycles(1);
    env.cycles(10);
    foreach (sent[idx]) begin
      if (!req_cycle.exists(sent[idx].key)) begin
        tb_fail($sformatf("%s: no REQ flit seen for agent %0d line 0x%0h", what, sent[idx].agent, sent[idx].line));
      end
      if (env.agents[sent[idx].agent].retry_wait_max > grant_wait) grant_wait = env.agents[sent[idx].agent].retry_wait_max;
      if (retry_cycle.exists(sent[idx].key)) begin
        retried_count++;
        if (dbid_cycle.exists(sent[idx].key)) quick++;
      end else if (dbid_cycle.exists(sent[idx].key)) begin
        longint unsigned waited = dbid_cycle[sent[idx].key] - req_cycle[sent[idx].key];
        if (waited <= AdmitBound) quick++;
        if (waited > longest) longest = waited;
      end
    end
    $display("INFO: %s: %0d requests, %0d admitted, %0d retried, longest wait %0d cycles to RSP_COMP_DBID without a retry and %0d to a credit grant",
             what, sent.size(), admitted(sent), retried_count, longest, grant_wait);
    expect_true(quick == want && admitted(sent) == want && grant_wait <= AdmitBound,
                $sformatf("%s: %0d of %0d requests admitted, %0d of them within %0d cycles of their REQ flit or after a grant within %0d cycles of the retry, expected %0d (longest wait for a grant %0d cycles)",
                          what, admitted(sent), sent.size(), quick, AdmitBound, AdmitBound, want, grant_wait));
  endtask

  // The requests are queued while the REQ port is held, and the commit write lets them go
  task automatic commit_with_fill(int unsigned share[NumClasses], string what, ref write_t flood[$],
                                  ref write_t reserved[$]);
    logic [ApbDataW-1:0] status;
    clear_commit_done();
    foreach (env.agents[idx]) env.agents[idx].retry_wait_max = 0;
    env.fabric.hold_req = 1'b1;
    fill_class(3, share[3] + FloodExtra, flood);
    for (int qos = 0; qos < 3; qos++) fill_class(qos, share[qos], reserved);
    reg_write(RegCommit, 32'h1);
    raise_commit_cycle = now;
    env.fabric.hold_req = 1'b0;
    reg_read(RegStatus, status);
    if (status[StRejected]) tb_fail($sformatf("%s: commit rejected", what));
    check_status(status, what);
  endtask

  task automatic check_fill(int unsigned share[NumClasses], string what, write_t flood[$], write_t reserved[$]);
    expect_admitted_soon(flood, share[3], {what, ", class 3 past its reservation"});
    expect_admitted_soon(reserved, reserved.size(), {what, ", classes 0 to 2"});
  endtask

  task automatic enable_idle();
    int unsigned share[NumClasses];
    int unsigned second[NumClasses];
    write_t flood[$];
    write_t reserved[$];
    write_t outsider[$];
    write_t in_reserve[$];
    logic [ApbDataW-1:0] reserve;
    longint unsigned limit;
    int unsigned left = OpenEntries;

    link_id = int'(NumAgents) - 1;
    gateway_id = int'(NumAgents) - 2;
    gw_reserve = GatewayReserve;
    foreach (share[qos]) share[qos] = OpenEntries / NumClasses;
    second[0] = OpenEntries / 2;
    left -= second[0];
    second[1] = left / 3;
    second[2] = left / 3;
    second[3] = left - 2 * (left / 3);

    // Reservations with the link disabled
    start();
    reserve = reserve_value(share[0], share[1], share[2], share[3]);
    reg_write(RegCfgReserve, reserve);
    commit_raise("class reservations with the link disabled");
    expect_reg(RegActReserve, '1, reserve, "ACT_RESERVE before the link is enabled");
    env.cycles(50);

    // Link enable, then the requests at once
    set_range(0, RemoteBaseUnit, RemoteUnits, 1'b1);
    reg_write(RegCfgLink, link_value(1'b1));
    env.remote.link_id = agent_t'(link_id);
    fbm_link_enable(1);
    fbm_link_gateway(gateway_id);
    fbm_map_commit();
    commit_with_fill(share, "link enable with the tracker idle", flood, reserved);
    filled = 1'b0;
    fork
      begin
        check_fill(share, "right after the link enable", flood, reserved);
        filled = 1'b1;
      end
    join_none
    env.cycles(4);
    fbm_map_settle();
    wait_raise("link enable with the tracker idle", raise_commit_cycle + AdmitBound);
    expect_reg(RegActLink, 32'h1, 32'h1, "ACT_LINK.ENABLE after the commit that enables the link");
    expect_reg(RegActReserve, '1, reserve, "ACT_RESERVE after the commit that enables the link");
    env.remote.enabled = 1'b1;
    while (!filled) env.cycles(1);

    // Every open entry is held, so only the gateway gets in
    env.agents[0].fixed_qos = 0;
    env.agents[gateway_id].fixed_qos = 0;
    env.agents[gateway_id].hold_write_data = 1'b1;
    send_write(0, make_line(90, 1100), 4000, outsider);
    send_write(gateway_id, make_line(91, 1101), 4001, in_reserve);
    env.cycles(int'(AdmitBound) + 20);
    expect_true(admitted(in_reserve) == 1, "the gateway's write did not get its reserve with every class full");
    expect_true(admitted(outsider) == 0, "a class-0 write past its reservation was admitted with no shared entry");
    expect_true(retried(outsider) == 1, "a class-0 write past its reservation got no RSP_RETRY_ACK");
    expect_reg(RegActReserve, '1, reserve, "ACT_RESERVE with every class full");

    // A new split committed with the tracker idle
    foreach (env.agents[idx]) env.agents[idx].release_writes();
    env.wait_quiet();
    expect_true(admitted(outsider) == 1, "the class-0 write past its reservation was not admitted once entries freed");
    reserve = reserve_value(second[0], second[1], second[2], second[3]);
    reg_write(RegCfgReserve, reserve);
    flood.delete();
    reserved.delete();
    commit_with_fill(second, "a new split with the tracker idle and the link enabled", flood, reserved);
    filled = 1'b0;
    fork
      begin
        check_fill(second, "right after a new split", flood, reserved);
        filled = 1'b1;
      end
    join_none
    expect_reg(RegActReserve, '1, reserve, "ACT_RESERVE after the new split");
    wait_raise("a new split with the tracker idle", raise_commit_cycle + AdmitBound);
    while (!filled) env.cycles(1);

    foreach (env.agents[idx]) env.agents[idx].release_writes();
    limit = now + 2000;
    while (env.remote.snp_credits < int'(NumSlots) || env.remote.rsp_credits < int'(RspInCredits) ||
           env.remote.dat_credits < int'(DatInCredits)) begin
      if (now > limit) tb_fail("link credits not returned within 2,000 cycles");
      env.cycles(1);
    end
    env.wait_quiet();
    env.flush_and_check();
    env.report();
  endtask

  // LINK ENABLE WITH EVERY ENTRY HELD
  // Class 0 keeps Raise entries with the link disabled, and class-3 writes of other agents with held data take all
  // the rest. The commit that enables the link closes the reservation, class-0 writes sent after it are retried,
  // and once the fillers have closed one by one the class-0 writes must be admitted within RaiseBound cycles. The
  // gateway sends nothing.
  task automatic enable_busy();
    write_t fillers[$];
    write_t late[$];
    int gateway;
    int count;
    longint unsigned release_start;
    longint unsigned closed;
    longint unsigned done;

    link_id = int'(NumAgents) - 1;
    gateway_id = int'(NumAgents) - 2;
    gw_reserve = GatewayReserve;
    gateway = gateway_id;
    count = gateway - int'(FirstFiller);
    start();
    raise_class0(Raise, "class-0 reservation with the link disabled", 1'b0);

    for (int agent = int'(FirstFiller); agent < gateway; agent++) begin
      env.agents[agent].fixed_qos = 3;
      env.agents[agent].hold_write_data = 1'b1;
    end
    for (int idx = 0; idx < int'(TrkEntries - Raise); idx++) begin
      send_write(int'(FirstFiller) + idx % count, make_line(100 + idx, 800 + idx), idx + 1, fillers);
    end
    wait_held(count, int'(FirstFiller), int'(TrkEntries - Raise), 3000, "class-3 fill with the link disabled");
    $display("INFO: %0d class-3 writes hold every entry outside the class-0 reservation", fillers.size());

    link_setup(1'b1, 1'b1);
    expect_reg(RegActReserve, '1, reserve_value(Raise, 0, 0, 0), "ACT_RESERVE after the link enable");
    expect_commit_busy(reserve_value(Raise, 0, 0, 0), "link enable with every entry held");
    send_late_writes(late);
    env.cycles(100);
    expect_true(admitted(late) == 0, $sformatf("%0d class-0 writes were admitted after the link enable with every entry held",
                                               admitted(late)));
    expect_raise_waiting("link enable with every entry held, class-0 writes sent");

    release_start = now;
    fork
      release_slowly(4, fillers.size());
    join_none
    wait_late(late, fillers, release_start, "link enable with every entry held", closed, done);
    if (done != 0) begin
      $display("INFO: class-0 writes admitted %0d to %0d cycles after the first release, %0d fillers released by then",
               first_admitted(late) - release_start, done - release_start, fillers.size() - held_write_count());
    end else begin
      tb_fail($sformatf("%0d of %0d class-0 writes were not admitted within %0d cycles after the last write admitted before the link enable closed",
                        late.size() - admitted(late), late.size(), RaiseBound));
    end
    wait_raise("link enable once the class-0 writes were admitted", now + RaiseLag);

    foreach (env.agents[idx]) env.agents[idx].release_writes();
    env.wait_quiet();
    env.flush_and_check();
    env.report();
  endtask

  // TWO RAISES AND A CLASS-3 STREAM
  // Classes 0 and 2 are raised together with every open entry held, and agents 8 to 11 keep sending class-3 writes.
  // Freed entries must back class 0 first, then class 2, and only then a class-3 write sent after the commit.
  localparam int unsigned PairRaise = 4;
  localparam int unsigned PairSpacing = 24;

  task automatic raise_two_classes();
    write_t fillers[$];
    write_t low[$];
    write_t high[$];
    logic [ApbDataW-1:0] reserve = reserve_value(PairRaise, 0, PairRaise, 0);
    longint unsigned commit_cycle;
    longint unsigned release_start;
    longint unsigned limit;
    int unsigned sent = 0;

    gateway_setup();
    fill_open_entries(fillers);
    reg_write(RegCfgReserve, reserve);
    clear_commit_done();
    raise_commit("classes 0 and 2 raised with every open entry held");
    expect_reg(RegActReserve, '1, reserve, "ACT_RESERVE after the raise of classes 0 and 2");
    expect_raise_waiting("classes 0 and 2 raised with every open entry held");
    expect_commit_busy(reserve, "classes 0 and 2 raised with every open entry held");
    commit_cycle = raise_commit_cycle;

    for (int idx = 0; idx < int'(PairRaise); idx++) begin
      env.agents[idx].fixed_qos = 0;
      env.agents[4 + idx].fixed_qos = 2;
      send_write(idx, make_line(200 + idx, 900 + idx), 1000 + idx, low);
      send_write(4 + idx, make_line(210 + idx, 910 + idx), 1010 + idx, high);
    end
    for (int agent = 8; agent < 12; agent++) env.agents[agent].fixed_qos = 3;
    streaming = 1'b1;
    fork
      while (streaming) begin
        for (int agent = 8; agent < 12; agent++) begin
          if (env.agents[agent].pending.num() < 4) begin
            send_write(agent, make_line(StreamTag + sent, 500 + sent % 64), 6000 + sent, class3_writes);
            sent++;
          end
        end
        env.cycles(2);
      end
    join_none
    env.cycles(100);
    expect_true(admitted(low) + admitted(high) + admitted(class3_writes) == 0,
                "a write sent after the commit was admitted before any entry freed");
    expect_raise_waiting("classes 0 and 2 raised, writes sent");

    release_start = now;
    fork
      release_slowly(PairSpacing, 2 * PairRaise + 8);
    join_none
    limit = release_start + (2 * PairRaise + 8) * PairSpacing + RaiseBound;
    while ((admitted(low) < low.size() || admitted(high) < high.size()) && now < limit) env.cycles(1);
    $display("INFO: class 0 admitted %0d to %0d and class 2 %0d to %0d cycles after the first release",
             first_admitted(low) - release_start, last_admitted(low) - release_start,
             first_admitted(high) - release_start, last_admitted(high) - release_start);
    expect_true(admitted(low) == low.size() && admitted(high) == high.size(),
                $sformatf("%0d of %0d class-0 and %0d of %0d class-2 writes admitted within %0d cycles of the first of %0d releases %0d cycles apart",
                          admitted(low), low.size(), admitted(high), high.size(), limit - release_start,
                          2 * PairRaise + 8, PairSpacing));
    expect_true(last_admitted(low) < first_admitted(high), "a class-2 write was admitted before every class-0 write");
    wait_raise("classes 0 and 2 raised, once their writes were admitted", now + RaiseLag);
    limit += (2 * PairRaise + 8) * PairSpacing;
    while (admitted(class3_writes) == 0 && now < limit) env.cycles(1);
    expect_true(admitted(class3_writes) != 0, "no class-3 write sent after the commit was admitted once both raises were served");
    $display("INFO: the first class-3 write sent after the commit admitted %0d cycles after the first release",
             first_admitted(class3_writes) - release_start);
    expect_true(admitted(class3_writes) == 0 || first_admitted(class3_writes) > last_admitted(high),
                "a class-3 write sent after the commit was admitted before the raised classes were served");

    streaming = 1'b0;
    foreach (env.agents[idx]) env.agents[idx].release_writes();
    env.wait_quiet();
    env.flush_and_check();
    env.report();
  endtask

  // RANDOM RAISES
  // Every agent and the gateway run mixed traffic with about as many requests in flight as there are open entries,
  // and WriteUnique data is held 20 to 300 cycles. Every class keeps a base reservation throughout, because the
  // order between classes is free and a class with no entries of its own may wait behind the others without bound.
  // Class 1 is raised with the link disabled, the link is enabled under the traffic, and random classes are then
  // raised above their base and lowered again and again.
  localparam int unsigned HoldMin = 20;
  localparam int unsigned HoldMax = 300;
  localparam int unsigned RaiseRounds = 8;
  localparam int unsigned BaseReserve = 2;

  task automatic run_release();
    release_run = 1'b1;
    fork
      while (release_run) begin
        foreach (env.agents[agent]) begin
          txn_t due[$];
          foreach (env.agents[agent].held_writes[idx]) begin
            int key = agent * 256 + int'(env.agents[agent].held_writes[idx]);
            if (!release_at.exists(key)) release_at[key] = now + fb_rand::range(HoldMin, HoldMax);
            if (release_at[key] <= now) due.push_back(env.agents[agent].held_writes[idx]);
          end
          foreach (due[idx]) begin
            release_at.delete(agent * 256 + int'(due[idx]));
            release_txn(agent, due[idx]);
          end
        end
        env.cycles(1);
      end
    join_none
  endtask

  // No retried request may wait longer than retry_bound for its grant
  task automatic watch_retries();
    fork
      forever begin
        env.cycles(10);
        foreach (env.agents[agent]) begin
          foreach (env.agents[agent].retry_since[txn]) begin
            if (env.agents[agent].pending.exists(txn) && now - env.agents[agent].retry_since[txn] > retry_bound) begin
              tb_fail($sformatf("agent %0d txn %0d (%s, class %0d) retried at cycle %0d has had no credit grant for %0d cycles",
                                agent, txn, env.agents[agent].pending[txn].op.name(), env.agents[agent].pending[txn].qos,
                                env.agents[agent].retry_since[txn], retry_bound));
            end
          end
        end
      end
    join_none
  endtask

  task automatic enable_under_traffic();
    longint unsigned limit;
    set_range(0, RemoteBaseUnit, RemoteUnits, 1'b1);
    reg_write(RegCfgLink, link_value(1'b1));
    env.remote.link_id = agent_t'(link_id);
    fbm_link_enable(1);
    fbm_link_gateway(gateway_id);
    commit_map("link enable under traffic", 1'b1);
    expect_reg(RegActLink, 32'h1, 32'h1, "ACT_LINK.ENABLE after the commit that enables the link");
    env.remote.enabled = 1'b1;
    limit = now + 2000;
    while (env.remote.snp_credits < int'(NumSlots) || env.remote.rsp_credits < int'(RspInCredits) ||
           env.remote.dat_credits < int'(DatInCredits)) begin
      if (now > limit) tb_fail("link credits not returned within 2,000 cycles of the link enable");
      env.cycles(1);
    end
  endtask

  task automatic commit_reserve(int unsigned values[NumClasses], string what);
    commit_reservations(reserve_value(values[0], values[1], values[2], values[3]), what);
  endtask

  task automatic raise_random();
    line_t local_lines[$];
    line_t remote_lines[$];
    line_t mixed[$];
    int unsigned count = knobs.lines;
    int unsigned remote_count = (count * knobs.remote_pct + 99) / 100;
    int unsigned outstanding = 2;
    int unsigned base[NumClasses] = '{BaseReserve, BaseReserve, BaseReserve, BaseReserve};
    int unsigned values[NumClasses];
    int unsigned rounds = 0;
    int unsigned retries_before;
    longint unsigned wait_max = 0;

    // A longer bound from the command line measures the longest wait
    void'($value$plusargs("retry_bound=%d", retry_bound));
    link_id = int'(NumAgents) - 1;
    gateway_id = int'(NumAgents) - 2;
    gw_reserve = GatewayReserve;
    start();
    for (int idx = 0; idx < int'(count); idx++) local_lines.push_back(make_line(200 + idx, 500 + idx % 7));
    for (int idx = 0; idx < int'(remote_count); idx++) remote_lines.push_back(remote_line(300 + idx, 500 + idx % 7));
    foreach (env.agents[idx]) begin
      if (idx >= int'(knobs.agents)) continue;
      env.agents[idx].lines = local_lines;
      env.agents[idx].mode = fb_agent::MODE_MIXED;
      env.agents[idx].ops_left = knobs.ops / knobs.agents + 1;
      env.agents[idx].rate_permille = 300;
      env.agents[idx].max_outstanding = outstanding;
      env.agents[idx].hold_write_data = 1'b1;
    end
    env.agents[gateway_id].max_outstanding = OpenEntries / 4;
    env.agents[gateway_id].rate_permille = 1000;
    env.agents[gateway_id].ops_left = 4 * (knobs.ops / knobs.agents + 1);
    run_release();
    watch_retries();

    // Class 1 raised, then the link enabled under the traffic
    commit_reserve(base, "base reservations");
    env.cycles(200);
    values = base;
    values[1] += RaisedReserve / 2;
    commit_reserve(values, "class 1 raised with the link disabled");
    env.cycles(200);
    enable_under_traffic();
    expect_reg(RegActReserve, '1, reserve_value(values[0], values[1], values[2], values[3]),
               "ACT_RESERVE after the link enable");
    use_lines(remote_lines);
    mixed = local_lines;
    foreach (remote_lines[idx]) mixed.push_back(remote_lines[idx]);
    foreach (env.agents[idx]) if (idx != gateway_id && idx < int'(knobs.agents)) env.agents[idx].lines = mixed;
    env.cycles(fb_rand::range(150, 500));

    while (rounds < RaiseRounds || env.agents_busy() || grants_left()) begin
      int unsigned first = fb_rand::below(NumClasses);
      retries_before = total_retries();
      values = base;
      values[first] += fb_rand::range(4, RaisedReserve);
      if (fb_rand::percent(30)) values[(first + 1 + fb_rand::below(NumClasses - 1)) % NumClasses] += fb_rand::range(2, RaisedReserve / 2);
      commit_reserve(values, $sformatf("round %0d raise", rounds));
      env.cycles(fb_rand::range(150, 500));
      commit_reserve(base, $sformatf("round %0d lower", rounds));
      env.cycles(fb_rand::range(50, 250));
      $display("INFO: round %0d: reservations %0d/%0d/%0d/%0d, %0d retries, %0d requests in flight", rounds, values[0],
               values[1], values[2], values[3], total_retries() - retries_before, in_flight());
      rounds++;
      if (rounds > 4 * RaiseRounds) tb_fail($sformatf("traffic not done after %0d raise rounds", rounds));
    end

    env.flush_and_check();
    release_run = 1'b0;
    foreach (env.agents[idx]) begin
      if (env.agents[idx].retry_wait_max > wait_max) wait_max = env.agents[idx].retry_wait_max;
    end
    $display("INFO: %0d retries in all, the longest wait from RSP_RETRY_ACK to the resend %0d cycles (bound %0d)",
             total_retries(), wait_max, retry_bound);
    expect_true(wait_max <= retry_bound, $sformatf("a retried request waited %0d cycles for its grant", wait_max));
    env.report();
  endtask
endclass
