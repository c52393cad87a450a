typedef class fb_tests_stash_drain;

class fb_tests_stash_mix extends fb_tests_stash;
  localparam logic [ApbAddrW-1:0] RegActOnline1 = 12'h048;

  typedef enum int {
    EVENT_ENABLE,
    EVENT_OFFLINE,
    EVENT_WAY,
    EVENT_ECC_CORRECTED,
    EVENT_ECC_BODY,
    EVENT_ECC_TAG
  } event_e;

  typedef struct {
    int agent;
    int line_idx;
    int roll;
    int holder;
    int stash;  // stash kind of the step, or -1
  } mix_step_t;

  int io_agent = 16;
  int unsigned events_done[6];
  line_t traffic_lines[$];
  bit flipped[line_t];  // lines that took a bit flip, never chosen again
  int unsigned offline_starved = 0;
  bit stream_on = 1'b0;

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_stash_mix(string name);
    fb_tests_stash_drain drain;
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    case (name)
      "top_stash_mix_latency": mix_latency();
      "top_stash_mix_stream": mix_stream();
      "top_stash_mix_way_drain": begin
        drain = new(env);
        drain.way_drain_mix();
      end
      "top_stash_mix_mig_lock_handoff": mix_lock_handoff();
      "top_stash_mix_mig_read_mostly": mix_read_mostly();
      default: begin
        if (name.len() >= 20 && name.substr(0, 19) == "top_stash_mix_random") mix_random();
        else tb_fail($sformatf("no test named %s", name));
      end
    endcase
  endtask

  // STASH OF A RANDOM KIND
  static function bit random_stash(fb_agent agent, line_t line, int to);
    int unsigned pick = fb_rand::below(100);
    line_data_t value;
    line_be_t be = {fb_rand::next(), fb_rand::next()} | 64'h1;
    for (int idx = 0; idx < 8; idx++) value[idx*64+:64] = {16'(agent.id), 16'h3a5e, 32'(fb_rand::next())};
    if (pick < 40) return agent.write_stash(line, 1'b1, value, '1, to);
    if (pick < 60) return agent.write_stash(line, 1'b0, value, be, to);
    if (pick < 80) return agent.stash_once(line, 1'b0, to);
    return agent.stash_once(line, 1'b1, to);
  endfunction

  static function int other_agent(int agent, int unsigned agents);
    return (agent + 1 + int'(fb_rand::below(agents - 1))) % int'(agents);
  endfunction

  function int unsigned stashes_sent();
    int unsigned sum = 0;
    foreach (env.agents[idx]) sum += env.agents[idx].stash_sent;
    return sum;
  endfunction

  // PERF18 to PERF21 against the model, once every stash has completed
  task automatic check_stash_counters(string what);
    logic [ApbDataW-1:0] perf[4];
    int counts[5];
    void'(fbm_stash_settle());
    fbm_stash_counts(counts[0], counts[1], counts[2], counts[3], counts[4]);
    for (int idx = 0; idx < 4; idx++) reg_read(RegPerf0 + 4 * (PerfStashOffer + idx), perf[idx]);
    $display("INFO: %s: stashes offered %0d, accepted %0d, declined %0d, dropped %0d (model %0d, %0d, %0d, %0d, %0d grants)",
             what, perf[0], perf[1], perf[2], perf[3], counts[0], counts[1], counts[2], counts[3], counts[4]);
    expect_true(perf[0] == perf[1] + perf[2], {what, ": PERF18 is not PERF19 plus PERF20 once every stash completed"});
    for (int idx = 0; idx < 4; idx++) begin
      expect_true(perf[idx] == 32'(counts[idx]), $sformatf("%s: PERF%0d reads %0d, the model counted %0d", what,
                                                          PerfStashOffer + idx, perf[idx], counts[idx]));
    end
    expect_true(counts[4] == counts[1], $sformatf("%s: %0d stash grants for %0d accepts", what, counts[4], counts[1]));
  endtask

  // COMMITS AGAINST THE MODEL
  // REQ flits are held back until every REQ buffer of the slice is free, so that each request is admitted clearly
  // before or after the commit. A stash taken in the commit cycle or earlier may see either enable bit, while the
  // model judges every request by the cycle of its REQ flit.
  task automatic commit_between_requests(string what);
    longint unsigned limit = now + 20000;
    env.fabric.hold_req = 1'b1;
    while (env.fabric.req_credits < int'(ReqCredits)) begin
      if (now > limit) tb_fail($sformatf("%s: REQ buffers not free within 20,000 cycles", what));
      env.cycles(1);
    end
    env.cycles(4);
    commit_expect(1'b1, what);
    env.cycles(4);
  endtask

  task automatic write_online(int agent, bit online);
    logic [63:0] mask = '1;
    if (!online) mask[agent] = 1'b0;
    reg_write(RegCfgOnline0, mask[31:0]);
    if (IsLarge) reg_write(RegCfgOnline1, mask[63:32]);
  endtask

  // RECONFIGURATION AND ERRORS IN TRAFFIC
  task automatic event_enable();
    logic [63:0] mask = fb_rand::next() | fb_rand::next();
    logic [ApbDataW-1:0] want = IsLarge ? mask[31:0] : {16'h0, mask[15:0]};
    longint unsigned cycles;
    reg_write(RegCfgStash0, mask[31:0]);
    reg_write(RegCfgStash1, mask[63:32]);
    commit_between_requests("stash enable change");
    fbm_set_stash_enable(longint'(IsLarge ? mask : {48'h0, mask[15:0]}));
    env.fabric.hold_req = 1'b0;
    wait_commit(2000, "stash enable change", cycles);
    expect_reg(RegActStash0, '1, want, "ACT_STASH_ENABLE0 after the change");
    $display("INFO: cycle %0d: stash enables 0x%016h", now, IsLarge ? mask : {48'h0, mask[15:0]});
  endtask

  // An offline sweep must get past a set that the traffic keeps busy. After 10,000 cycles every agent's traffic
  // pauses until the operation is done, so that the run can end, and the test fails at its end on every such case.
  // The 10,000 cycles are the test's own limit, not one of the specification.
  task automatic wait_offline(int agent, string what, output longint unsigned cycles);
    logic [ApbDataW-1:0] status;
    longint unsigned begin_cycle = now;
    longint unsigned paused_at = 0;
    do begin
      reg_read(RegStatus, status);
      if (paused_at == 0 && now - begin_cycle > 10000) begin
        paused_at = now;
        foreach (env.agents[idx]) env.agents[idx].mode = fb_agent::MODE_IDLE;
      end
      if (now - begin_cycle > 60000) tb_fail($sformatf("%s: commit not done after 60,000 cycles (STATUS 0x%08h)", what, status));
    end while (!(status[StIdle] && !status[StBusy] && status[StDone]));
    cycles = now - begin_cycle;
    if (paused_at != 0) begin
      offline_starved++;
      $display("INFO: cycle %0d: %s not done after 10,000 cycles of traffic, done %0d cycles after the traffic paused",
               now, what, now - paused_at);
      for (int idx = 0; idx < int'(knobs.agents); idx++) begin
        if (idx != agent) env.agents[idx].mode = fb_agent::MODE_MIXED;
      end
    end
  endtask

  // The agent stops its own traffic at the commit, with its requests still in flight, and other agents go on
  // stashing to it
  task automatic event_offline();
    int agent = int'(fb_rand::below(knobs.agents));
    longint unsigned cycles;
    logic [ApbDataW-1:0] online;
    string what = $sformatf("agent %0d offline", agent);

    env.agents[agent].mode = fb_agent::MODE_IDLE;
    write_online(agent, 1'b0);
    commit_between_requests(what);
    fbm_set_online(agent, 0);
    env.fabric.hold_req = 1'b0;
    wait_offline(agent, what, cycles);
    fbm_offline_done(agent);
    $display("INFO: cycle %0d: %s done in %0d cycles", now, what, cycles);
    reg_read(agent < 32 ? RegActOnline0 : RegActOnline1, online);
    expect_true(!online[agent % 32], {what, ": the agent is still in ACT_AGENT_ONLINE"});
    expect_true(env.agents[agent].state.num() == 0 && env.agents[agent].evict_buf.num() == 0,
                $sformatf("%s: the agent still holds %0d lines", what, env.agents[agent].state.num()));

    env.cycles(300 + fb_rand::below(700));
    write_online(agent, 1'b1);
    commit_between_requests($sformatf("agent %0d online", agent));
    fbm_set_online(agent, 1);
    env.fabric.hold_req = 1'b0;
    wait_commit(2000, $sformatf("agent %0d online", agent), cycles);
    env.agents[agent].mode = fb_agent::MODE_MIXED;
  endtask

  task automatic event_way();
    int way = int'(fb_rand::below(SfWays));
    logic [ApbDataW-1:0] all = (32'h1 << SfWays) - 1;
    longint unsigned cycles;
    reg_write(RegCfgWayEnable, all & ~(32'h1 << way));
    commit_expect(1'b1, $sformatf("way %0d disable", way));
    wait_commit(40000, $sformatf("way %0d disable", way), cycles);
    $display("INFO: cycle %0d: way %0d drained in %0d cycles", now, way, cycles);
    expect_reg(RegWayDrained, 32'h1 << way, 32'h1 << way, "WAY_DRAINED after the disable");

    env.cycles(300 + fb_rand::below(700));
    reg_write(RegCfgWayEnable, all);
    commit_expect(1'b1, $sformatf("way %0d enable", way));
    wait_commit(40000, $sformatf("way %0d enable", way), cycles);
  endtask

  // A line that has not taken a flip before is chosen, so that two single flips never meet in one codeword that no
  // lookup read in between
  task automatic event_ecc(event_e kind);
    line_t candidates[$];
    line_t line;
    int way;
    int bit_a;
    int bit_b;
    for (int tries = 0; candidates.size() == 0; tries++) begin
      if (tries == 100) tb_fail($sformatf("%s: no traffic line had an SF entry in 100 tries", kind.name()));
      if (tries != 0) env.cycles(20);
      sf_snapshot();
      foreach (traffic_lines[idx]) begin
        if (!flipped.exists(traffic_lines[idx]) && image_way(traffic_lines[idx]) >= 0) candidates.push_back(traffic_lines[idx]);
      end
    end
    line = candidates[fb_rand::below(candidates.size())];
    way = image_way(line);
    flipped[line] = 1'b1;
    case (kind)
      EVENT_ECC_CORRECTED: begin
        if (fb_rand::percent(50)) sf_flip(line, way, tag_offset + int'(fb_rand::below(TagW)));
        else sf_flip(line, way, body_bits[fb_rand::below(body_bits.size())]);
      end
      EVENT_ECC_BODY: sf_flip(line, way, body_bits[0], body_bits[1]);
      default: begin
        bit_a = int'(fb_rand::below(TagW));
        bit_b = (bit_a + 1 + int'(fb_rand::below(TagW - 1))) % int'(TagW);
        sf_flip(line, way, tag_offset + bit_a, tag_offset + bit_b);
      end
    endcase
    $display("INFO: cycle %0d: %s on line 0x%0h in way %0d", now, kind.name(), line, way);
  endtask

  // A set that lost its tag refuses every later offline commit until reset, so the tag error comes last
  function void draw_events(ref event_e script[$]);
    event_e pool[$] = '{EVENT_ENABLE, EVENT_ENABLE, EVENT_ENABLE, EVENT_ENABLE, EVENT_OFFLINE, EVENT_OFFLINE, EVENT_WAY,
                        EVENT_WAY, EVENT_ECC_CORRECTED, EVENT_ECC_CORRECTED, EVENT_ECC_CORRECTED, EVENT_ECC_BODY,
                        EVENT_ECC_BODY};
    script.delete();
    while (pool.size() != 0) begin
      int pick = int'(fb_rand::below(pool.size()));
      script.push_back(pool[pick]);
      pool.delete(pick);
    end
    script.push_back(EVENT_ECC_TAG);
  endfunction

  // RANDOM TRAFFIC WITH STASHES, RECONFIGURATION AND ERRORS
  task automatic mix_random();
    event_e script[$];
    int unsigned req_start;
    int unsigned stash_start;
    real share;
    logic [ApbDataW-1:0] corrected;
    start();
    calibrate();
    clear_errors();
    clear_stash_counters();
    reg_write(RegEccCorrected, 0);
    if (knobs.stash_pct == 0) knobs.stash_pct = 45;

    start_random(knobs.ops);
    traffic_lines = env.agents[0].lines;
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      env.agents[agent].mode = fb_agent::MODE_MIXED;
      env.agents[agent].ops_left = 1000000;
    end
    req_start = env.fabric.req_sent;
    stash_start = stashes_sent();

    draw_events(script);
    foreach (script[idx]) begin
      env.cycles(200 + fb_rand::below(800));
      case (script[idx])
        EVENT_ENABLE: event_enable();
        EVENT_OFFLINE: event_offline();
        EVENT_WAY: event_way();
        default: event_ecc(script[idx]);
      endcase
      events_done[int'(script[idx])]++;
    end
    env.cycles(1000);

    foreach (env.agents[agent]) env.agents[agent].ops_left = 0;
    while (env.agents_busy()) env.cycles(10);
    share = 100.0 * real'(stashes_sent() - stash_start) / real'(env.fabric.req_sent - req_start);
    reg_read(RegEccCorrected, corrected);
    env.flush_and_check();
    env.report();

    $display("INFO: %0d requests, %0.1f%% of them stashes, in %0d cycles", env.fabric.req_sent - req_start, share, now);
    $display("INFO: events: %0d stash enable changes, %0d offline and online, %0d way disable and enable, %0d correctable, %0d uncorrectable body and %0d uncorrectable tag errors, ECC_CORRECTED %0d",
             events_done[int'(EVENT_ENABLE)], events_done[int'(EVENT_OFFLINE)], events_done[int'(EVENT_WAY)],
             events_done[int'(EVENT_ECC_CORRECTED)], events_done[int'(EVENT_ECC_BODY)], events_done[int'(EVENT_ECC_TAG)], corrected);
    if (offline_starved != 0) begin
      tb_fail($sformatf("%0d of %0d offline operations finished only after the traffic paused", offline_starved,
                        events_done[int'(EVENT_OFFLINE)]));
    end
    check_stash_counters("random stash traffic");
    begin
      int counts[5];
      fbm_stash_counts(counts[0], counts[1], counts[2], counts[3], counts[4]);
      expect_true(counts[1] != 0 && counts[2] != 0 && counts[3] != 0, "the run had no accept, no decline or no drop");
    end
  endtask

  // UNLOADED LATENCY
  // Cycles from the REQ flit to the first flit on the port that the request needs: SNP where a holder must be
  // snooped or the offer leaves without a memory read, AR where the line comes from memory. A speculative AR of a
  // hit is printed but not counted.
  task automatic first_out(string what, bit snoop_port, output longint unsigned cycles);
    longint unsigned limit = now + 3000;
    longint unsigned snp;
    longint unsigned ar;
    while ((snoop_port ? env.fabric.first_snp_cycle : env.mem.first_ar_cycle) == 0) begin
      if (now > limit) tb_fail($sformatf("%s: no %s flit within 3,000 cycles", what, snoop_port ? "SNP" : "AR"));
      env.cycles(1);
    end
    snp = env.fabric.first_snp_cycle;
    ar = env.mem.first_ar_cycle;
    cycles = (snoop_port ? snp : ar) - env.fabric.last_req_cycle;
    env.fabric.watch_snp = 1'b0;
    env.mem.watch_ar = 1'b0;
    $display("INFO: %s: %0d cycles to the first %s (SNP %s, AR %s)", what, cycles, snoop_port ? "SNP" : "AR",
             snp != 0 ? $sformatf("%0d", snp - env.fabric.last_req_cycle) : "none",
             ar != 0 ? $sformatf("%0d", ar - env.fabric.last_req_cycle) : "none");
  endtask

  task automatic watch_out();
    env.wait_quiet(50);
    env.fabric.first_snp_cycle = 0;
    env.fabric.watch_snp = 1'b1;
    env.mem.first_ar_cycle = 0;
    env.mem.watch_ar = 1'b1;
  endtask

  task automatic latency_plain(req_op_e op, int agent, line_t line, string what, bit snoop_port,
                               inout longint unsigned worst[2]);
    longint unsigned cycles;
    watch_out();
    if (op == REQ_READ_UNIQUE) void'(env.agents[agent].read_unique(line));
    else void'(env.agents[agent].read_shared(line));
    first_out(what, snoop_port, cycles);
    if (cycles > worst[snoop_port]) worst[snoop_port] = cycles;
    env.wait_agent(agent);
  endtask

  task automatic latency_stash(stash_kind_e kind, line_t line, string what, bit snoop_port,
                               inout longint unsigned worst[2]);
    longint unsigned cycles;
    watch_out();
    if (!send_stash(kind, requester, line, target, pattern(4000 + int'(kind)), partial_be(int'(kind)))) begin
      tb_fail({what, ": not sent"});
    end
    first_out(what, snoop_port, cycles);
    if (cycles > worst[snoop_port]) worst[snoop_port] = cycles;
    env.wait_quiet(20);
  endtask

  task automatic mix_latency();
    longint unsigned plain[2] = '{0, 0};  // AR, SNP
    longint unsigned stash[2] = '{0, 0};
    longint unsigned plain_worst;
    longint unsigned stash_worst;
    line_t line;
    start();
    answer_mode(target, 1'b1);

    line = make_line(9000, 900);
    latency_plain(REQ_READ_SHARED, 0, line, "ReadShared miss", 1'b0, plain);
    latency_plain(REQ_READ_SHARED, 5, line, "ReadShared of a line held E", 1'b1, plain);
    latency_plain(REQ_READ_UNIQUE, 6, make_line(9001, 901), "ReadUnique miss", 1'b0, plain);

    latency_stash(KIND_WRITE_FULL, make_line(9010, 910), "WriteUniqueFull stash miss", 1'b1, stash);
    latency_stash(KIND_WRITE_PTL, make_line(9011, 911), "WriteUniquePtl stash miss", 1'b0, stash);
    latency_stash(KIND_ONCE_UNIQUE, make_line(9012, 912), "StashOnceUnique miss", 1'b0, stash);
    latency_stash(KIND_ONCE_SHARED, make_line(9013, 913), "StashOnceShared miss", 1'b0, stash);
    line = make_line(9014, 914);
    make_dirty(holder_a, line);
    latency_stash(KIND_ONCE_SHARED, line, "StashOnceShared over a dirty owner", 1'b1, stash);
    line = make_line(9015, 915);
    make_dirty(holder_a, line);
    latency_stash(KIND_WRITE_FULL, line, "WriteUniqueFull stash over a dirty owner", 1'b1, stash);
    line = make_line(9016, 916);
    request(holder_a, REQ_READ_SHARED, line);
    request(holder_b, REQ_READ_SHARED, line);
    latency_stash(KIND_ONCE_UNIQUE, line, "StashOnceUnique over two sharers", 1'b1, stash);

    plain_worst = plain[0] > plain[1] ? plain[0] : plain[1];
    stash_worst = stash[0] > stash[1] ? stash[0] : stash[1];
    $display("FIGURE stash_mix_latency_plain_ar_cycles %0d", plain[0]);
    $display("FIGURE stash_mix_latency_plain_snp_cycles %0d", plain[1]);
    $display("FIGURE stash_mix_latency_stash_ar_cycles %0d", stash[0]);
    $display("FIGURE stash_mix_latency_stash_snp_cycles %0d", stash[1]);
    $display("FIGURE stash_mix_latency_plain_cycles %0d", plain_worst);
    $display("FIGURE stash_mix_latency_stash_cycles %0d", stash_worst);
    env.flush_and_check();
    check_stash_counters("latency cases");
    expect_true(plain_worst <= 8, $sformatf("unloaded latency of plain requests %0d cycles is above the 8-cycle target",
                                            plain_worst));
    expect_true(stash_worst <= 8, $sformatf("unloaded latency of stashes %0d cycles is above the 8-cycle target",
                                            stash_worst));
  endtask

  // STREAMING READ MISSES WITH STASHES
  // Each agent reads fresh lines and evicts them, and about one REQ flit in ten is a stash of a fresh line to
  // another agent, which accepts it. A line moved is a read grant or a stash grant.
  // A stash that the agent accepted takes room in its cache but is not one of its own requests
  function void stream_step(fb_agent agent);
    line_t line;
    bit sent;
    int unsigned own = 0;
    if (agent.state.num() + agent.pending.num() >= agent.capacity) begin
      line = agent.pick_stable_line();
      if (line != '1) void'(agent.evict(line));
      return;
    end
    foreach (agent.pending[txn]) own += !agent.pending[txn].stash_grant;
    if (own >= agent.max_outstanding) return;
    if (fb_rand::percent(19)) sent = random_stash(agent, agent.stream_next, other_agent(agent.id, knobs.agents));
    else sent = agent.read_shared(agent.stream_next);
    if (sent) agent.stream_next += agent.stream_stride;
  endfunction

  task automatic stream_driver();
    while (stream_on) begin
      env.cycles(1);
      #2;
      if (!stream_on) break;
      for (int agent = 0; agent < int'(knobs.agents); agent++) stream_step(env.agents[agent]);
    end
  endtask

  function void stream_counts(output int unsigned reads, output int unsigned stashes, output int unsigned sent);
    reads = 0;
    stashes = 0;
    sent = 0;
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      reads += env.agents[agent].grants;
      stashes += env.agents[agent].stash_grants;
      sent += env.agents[agent].stash_sent;
    end
  endfunction

  task automatic mix_stream();
    int unsigned warmup = 1500;
    int unsigned window = 6000;
    int unsigned reads[2];
    int unsigned stashes[2];
    int unsigned sent[2];
    int unsigned requests[2];
    real rate;
    real share;
    start();

    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      env.agents[agent].mode = fb_agent::MODE_IDLE;
      env.agents[agent].capacity = IsLarge ? 6 : 12;
      env.agents[agent].max_outstanding = IsLarge ? 2 : 8;
      env.agents[agent].random_qos = 1'b0;
      env.agents[agent].stream_next = line_t'((longint'(agent + 1) << 20) + longint'(agent * 32));
      env.agents[agent].stream_stride = 1;
      answer_mode(agent, 1'b1);
    end
    stream_on = 1'b1;
    fork
      stream_driver();
    join_none
    env.cycles(warmup);
    stream_counts(reads[0], stashes[0], sent[0]);
    requests[0] = env.fabric.req_sent;
    env.cycles(window);
    stream_counts(reads[1], stashes[1], sent[1]);
    requests[1] = env.fabric.req_sent;
    stream_on = 1'b0;
    env.cycles(2);

    rate = real'(reads[1] - reads[0] + stashes[1] - stashes[0]) / real'(window);
    share = 100.0 * real'(sent[1] - sent[0]) / real'(requests[1] - requests[0]);
    $display("INFO: %0d read grants and %0d stash grants in %0d cycles, %0d of %0d REQ flits were stashes",
             reads[1] - reads[0], stashes[1] - stashes[0], window, sent[1] - sent[0], requests[1] - requests[0]);
    $display("FIGURE stash_mix_stream_read_lines_per_cycle %0.3f", real'(reads[1] - reads[0]) / real'(window));
    $display("FIGURE stash_mix_stream_stash_pct %0.1f", share);
    $display("FIGURE stash_mix_stream_lines_per_cycle %0.3f", rate);
    env.flush_and_check();
    env.report();
    check_stash_counters("streaming stashes");
    if (IsLarge) begin
      expect_true(rate >= 0.45, $sformatf("streaming rate %0.3f lines per cycle is below the 0.45 target", rate));
    end else begin
      $display("INFO: the 0.45 target is stated for 64 agents, so the Small build only reports its rate");
    end
  endtask

  // MIGRATORY DETECTOR
  // Before every fifth handoff an I/O agent stashes the lock line to the next holder, which accepts. Both runs
  // see the same stashes.
  task automatic handoff_mix(line_t line, int unsigned warmup, int unsigned count, int kinds[$], output real per_handoff,
                             output real share);
    int unsigned start_count;
    int unsigned req_start;
    int unsigned stash_start;
    for (int idx = 0; idx < int'(warmup + count); idx++) begin
      if (idx == int'(warmup)) begin
        env.wait_quiet(20);
        start_count = total_messages();
        req_start = env.fabric.req_sent;
        stash_start = stashes_sent();
      end
      if (kinds[idx] >= 0) do_stash(stash_kind_e'(kinds[idx]), io_agent, line, idx % 8, pattern(4100 + idx), partial_be(idx));
      acquire(idx % 8, line);
    end
    env.wait_quiet(20);
    per_handoff = real'(total_messages() - start_count) / real'(count);
    share = 100.0 * real'(stashes_sent() - stash_start) / real'(env.fabric.req_sent - req_start);
  endtask

  task automatic mix_lock_handoff();
    int kinds[$];
    real off_rate;
    real on_rate;
    real off_share;
    real on_share;
    real cut;
    io_agent = 8;
    start();
    for (int agent = 0; agent < 8; agent++) answer_mode(agent, 1'b1);
    for (int idx = 0; idx < 80; idx++) kinds.push_back(idx % 5 == 2 ? int'(fb_rand::below(4)) : -1);

    set_control(1'b0, 2);
    commit_and_wait(100, "migratory mode off");
    handoff_mix(make_line(640, 230), 16, 64, kinds, off_rate, off_share);
    set_control(1'b1, 2);
    commit_and_wait(100, "migratory mode on");
    handoff_mix(make_line(641, 231), 16, 64, kinds, on_rate, on_share);

    cut = 100.0 * (off_rate - on_rate) / off_rate;
    $display("INFO: stashes were %0.1f%% of the requests with the detector off and %0.1f%% with it on", off_share,
             on_share);
    $display("INFO: coherence messages per handoff %0.2f with the detector off, %0.2f with it on", off_rate, on_rate);
    $display("FIGURE stash_mix_mig_handoff_cut_pct %0.1f", cut);
    env.flush_and_check();
    check_stash_counters("lock handoff");
    expect_true(cut >= 30.0, $sformatf("detector cuts messages per handoff by %0.1f%%, below the 30%% target", cut));
  endtask

  // The read-mostly steps of the plain test, and about one step in ten sends a stash of the step's line from the
  // I/O agent to the step's reader instead
  function void draw_mix_steps(int unsigned steps, ref mix_step_t script[$]);
    mix_step_t item;
    int holder = 0;
    script.delete();
    for (int step = 0; step < int'(steps); step++) begin
      int unsigned pick;
      if (step % 40 == 39) holder = (holder + 1 + int'(fb_rand::below(7))) % 8;
      item.agent = 8 + int'(fb_rand::below(8));
      item.line_idx = int'(fb_rand::below(12));
      item.roll = int'(fb_rand::below(100));
      item.holder = holder;
      pick = fb_rand::below(100);
      if (step % 40 == 39 || step % 5 == 0 || pick >= 9) item.stash = -1;
      else if (pick < 5) item.stash = int'(KIND_ONCE_SHARED);
      else if (pick < 7) item.stash = int'(KIND_WRITE_FULL);
      else item.stash = int'(KIND_ONCE_UNIQUE);
      script.push_back(item);
    end
  endfunction

  task automatic read_mostly_mix(int unsigned base, ref mix_step_t script[$], output int unsigned messages,
                                 output real share);
    int unsigned start_count = total_messages();
    int unsigned req_start = env.fabric.req_sent;
    int unsigned stash_start = stashes_sent();
    line_t lock = make_line(base, 220);
    line_t line;
    int agent;
    foreach (script[step]) begin
      agent = script[step].agent;
      line = make_line(base + 1 + script[step].line_idx, 221 + script[step].line_idx % 4);
      if (step % 40 == 39) begin
        acquire(script[step].holder, lock);
      end else if (step % 5 == 0) begin
        for (int waiter = 0; waiter < 8; waiter++) begin
          if (waiter != script[step].holder && !env.agents[waiter].holds(lock)) request(waiter, REQ_READ_SHARED, lock);
        end
      end else if (script[step].stash >= 0) begin
        do_stash(stash_kind_e'(script[step].stash), io_agent, line, agent, pattern(4200 + step), '1);
      end else if (env.agents[agent].holds(line)) begin
        if (script[step].roll < 4) acquire(agent, line);
        else if (script[step].roll < 24) begin
          request(agent, env.agents[agent].state_of(line) inside {ST_M, ST_O} ? REQ_EVICT_DIRTY : REQ_EVICT_CLEAN, line);
        end
      end else begin
        request(agent, REQ_READ_SHARED, line);
      end
    end
    env.wait_quiet(20);
    messages = total_messages() - start_count;
    share = 100.0 * real'(stashes_sent() - stash_start) / real'(env.fabric.req_sent - req_start);
    foreach (env.agents[idx]) env.agents[idx].flush_some();
    env.wait_quiet(20);
  endtask

  task automatic mix_read_mostly();
    int unsigned off_messages;
    int unsigned on_messages;
    real off_share;
    real on_share;
    real added;
    mix_step_t script[$];
    logic [ApbDataW-1:0] grants;
    logic [ApbDataW-1:0] decays;
    if (!IsLarge) tb_fail("top_stash_mix_mig_read_mostly is written for the Large build");
    io_agent = 16;
    start();
    for (int agent = 8; agent < 16; agent++) answer_mode(agent, 1'b1);

    draw_mix_steps(800, script);
    set_control(1'b0, 2);
    commit_and_wait(100, "migratory mode off");
    read_mostly_mix(740, script, off_messages, off_share);
    set_control(1'b1, 2);
    commit_and_wait(100, "migratory mode on");
    reg_write(RegPerf0 + 4 * PerfMigGrant, 0);
    reg_write(RegPerf0 + 4 * PerfMigDecay, 0);
    read_mostly_mix(760, script, on_messages, on_share);
    reg_read(RegPerf0 + 4 * PerfMigGrant, grants);
    reg_read(RegPerf0 + 4 * PerfMigDecay, decays);
    $display("INFO: %0d migratory grants and %0d decays with the detector on", grants, decays);

    added = 100.0 * (real'(on_messages) - real'(off_messages)) / real'(off_messages);
    $display("INFO: stashes were %0.1f%% of the requests with the detector off and %0.1f%% with it on", off_share,
             on_share);
    $display("INFO: read-mostly workload sent %0d messages with the detector off and %0d with it on", off_messages,
             on_messages);
    $display("FIGURE stash_mix_mig_read_mostly_added_pct %0.2f", added);
    env.flush_and_check();
    check_stash_counters("read-mostly workload");
    expect_true(added <= 2.0, $sformatf("detector adds %0.2f%% messages on the read-mostly workload, above 2%%", added));
  endtask
endclass

// WAY DRAIN UNDER LOAD WITH STASHES
// The drain test's own traffic runs as it is, and one REQ flit in ten is a stash of a pool line to another agent,
// in the undisturbed window and during the drain alike
class fb_tests_stash_drain extends fb_tests_drain;
  int unsigned stashes_issued = 0;
  int unsigned req_base = 0;
  int unsigned req_end = 0;

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic stash_load();
    while (!traffic_on) env.cycles(1);
    req_base = env.fabric.req_sent;
    while (traffic_on) begin
      env.cycles(1);
      #3;
      for (int tries = 0; tries < 4 && 10 * stashes_issued < env.fabric.req_sent - req_base; tries++) begin
        fb_agent agent = env.agents[fb_rand::below(knobs.agents)];
        line_t line = pool[fb_rand::below(pool.size())];
        if (agent.pending.num() > int'(depth) || agent.holds(line) || agent.line_txn.exists(line)) continue;
        if (fb_tests_stash_mix::random_stash(agent, line, fb_tests_stash_mix::other_agent(agent.id, knobs.agents))) begin
          stashes_issued++;
        end
      end
    end
    req_end = env.fabric.req_sent;
  endtask

  task automatic way_drain_mix();
    logic [ApbDataW-1:0] perf[4];
    int counts[5];
    fork
      stash_load();
    join_none
    way_drain_load();

    $display("INFO: %0d stashes among %0d REQ flits while the load ran (%0.1f%%)", stashes_issued, req_end - req_base,
             100.0 * real'(stashes_issued) / real'(req_end - req_base));
    void'(fbm_stash_settle());
    fbm_stash_counts(counts[0], counts[1], counts[2], counts[3], counts[4]);
    for (int idx = 0; idx < 4; idx++) reg_read(RegPerf0 + 4 * (18 + idx), perf[idx]);
    $display("INFO: stashes offered %0d, accepted %0d, declined %0d, dropped %0d (model %0d, %0d, %0d, %0d)", perf[0],
             perf[1], perf[2], perf[3], counts[0], counts[1], counts[2], counts[3]);
    for (int idx = 0; idx < 4; idx++) begin
      expect_true(perf[idx] == 32'(counts[idx]), $sformatf("PERF%0d reads %0d, the model counted %0d", 18 + idx,
                                                          perf[idx], counts[idx]));
    end
  endtask
endclass
