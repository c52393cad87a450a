class fb_two_tests;
  fb_two_sys sys;
  fb_knobs knobs;
  int unsigned active = 8;  // traffic agents of each socket

  function new(fb_two_sys sys);
    this.sys = sys;
    this.knobs = sys.knobs;
    void'($value$plusargs("active=%d", active));
    if (active > NumAgents - 2) active = NumAgents - 2;
    if (active < 2) active = 2;
  endfunction

  function void expect_true(bit condition, string what);
    if (!condition) tb_fail(what);
  endfunction

  static function string slice_name(int slice);
    return slice == 0 ? "A" : "B";
  endfunction

  function fb_agent agent(int slice, int id);
    return sys.env[slice].agents[id];
  endfunction

  // Calls that reach the line model at once name their slice first
  function bit evict(int slice, int id, line_t line);
    two_select(slice);
    return agent(slice, id).evict(line);
  endfunction

  task automatic request(int slice, int id, req_op_e op, line_t line);
    bit sent;
    case (op)
      REQ_READ_SHARED: sent = agent(slice, id).read_shared(line);
      REQ_READ_UNIQUE: sent = agent(slice, id).read_unique(line);
      REQ_READ_EXCL: sent = agent(slice, id).read_excl(line);
      REQ_STORE_EXCL: sent = agent(slice, id).store_excl(line);
      REQ_UPGRADE: sent = agent(slice, id).upgrade(line);
      REQ_READ_ONCE: sent = agent(slice, id).read_once(line);
      default: sent = evict(slice, id, line);
    endcase
    if (!sent) tb_fail($sformatf("agent %s%0d could not issue %s to line 0x%0h", slice_name(slice), id, op.name(), line));
    sys.wait_agent(slice, id);
  endtask

  task automatic start();
    sys.wait_credits();
    sys.configure_both();
    sys.cycles(10);
  endtask

  // TEST SELECTION
  // A test line names its body with +case= where several lines share one
  task automatic run(string name);
    string base = name;
    void'($value$plusargs("case=%s", base));
    case (base)
      "two_random": random_traffic(1'b0);
      "two_mixed": random_traffic(1'b1);
      "two_mixed_home_writes": random_traffic(1'b1, 1'b1);
      "two_local": local_traffic();
      "two_link_fill": link_fill();
      "two_joint_reset": joint_reset();
      "two_upgrade_pass": upgrade_pass();
      "two_monitor_evict": monitor_evict();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // RANDOM TRAFFIC
  // Both sockets share one set of lines, half of them homed at each slice, in a few sets so that victims occur
  function void start_random(int unsigned ops_total, bit mixed, bit local_only = 1'b0, bit home_writes = 1'b0);
    line_t lines[$];
    int unsigned sets = 3;
    void'($value$plusargs("sets=%d", sets));
    if (sets == 0) sets = 1;
    for (int idx = 0; idx < int'(knobs.lines); idx++) begin
      lines.push_back(fb_two_sys::line_of(idx % 2, 1 + (idx / 2) / sets, 512 + (idx / 2) % sets));
    end
    for (int slice = 0; slice < 2; slice++) begin
      for (int id = 0; id < int'(active); id++) begin
        fb_agent traffic = agent(slice, id);
        sys.env[slice].two_agents[id].forwarded_home_only = home_writes;
        traffic.lines = lines;
        if (local_only) traffic.lines = lines.find(line) with (fb_two_sys::home_of(line) == slice);
        traffic.mode = mixed ? fb_agent::MODE_MIXED : fb_agent::MODE_RANDOM;
        traffic.ops_left = ops_total / (2 * active) + 1;
        traffic.rate_permille = 50;
        traffic.max_outstanding = 2;
      end
    end
  endfunction

  function bit random_done();
    for (int slice = 0; slice < 2; slice++) begin
      for (int id = 0; id < int'(active); id++) begin
        if (agent(slice, id).ops_left != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The link must have carried requests and snoops both ways
  function void expect_link_used();
    for (int slice = 0; slice < 2; slice++) begin
      expect_true(sys.bridge[slice].lreq_of.sum() != 0, $sformatf("no link request from slice %s", slice_name(slice)));
      expect_true(sys.env[slice].tfabric.gateway_snoops != 0,
                  $sformatf("slice %s sent no snoop to its gateway", slice_name(slice)));
    end
    expect_true(two_count(4) != 0, "no grant of a remote line");
  endfunction

  task automatic random_traffic(bit mixed, bit home_writes = 1'b0);
    start();
    start_random(knobs.ops, mixed, 1'b0, home_writes);
    while (!random_done()) sys.cycles(100);
    sys.flush_and_check();
    sys.report();
    expect_link_used();
  endtask

  // Each socket works on its own lines only, with the link enabled and open. The lines must behave as in a
  // single slice, nothing may cross the link, and every link credit must be back at the end.
  task automatic local_traffic();
    start();
    start_random(knobs.ops, 1'b1, 1'b1);
    while (!random_done()) sys.cycles(100);
    sys.flush_and_check();
    sys.report();
    for (int slice = 0; slice < 2; slice++) begin
      expect_true(sys.ready_cycle[slice] != 0, $sformatf("link_ready_o of slice %s never rose", slice_name(slice)));
      expect_true(sys.bridge[slice].lreq_of.sum() == 0 && sys.env[slice].tfabric.gateway_snoops == 0,
                  $sformatf("slice %s used the link for local lines", slice_name(slice)));
    end
  endtask

  // FW-3: BOTH TRACKERS FULL OF REMOTE REQUESTS, SNOOPS FLOODED TO BOTH GATEWAYS
  // First every agent reads lines homed at the other slice, so that each socket holds lines of the other. Then
  // every agent at once asks for those lines of its own slice unique, which snoops the other socket through its
  // gateway, and for lines homed at the other slice that nobody holds, which fills its tracker with remote
  // requests. The cycle watchdog ends a run that stops.
  task automatic link_fill();
    int unsigned per_agent = 3;
    int unsigned agents_used = NumAgents - 2;
    int unsigned retries_before[2];
    void'($value$plusargs("per_agent=%d", per_agent));
    start();

    for (int slice = 0; slice < 2; slice++) begin
      for (int id = 0; id < int'(agents_used); id++) begin
        for (int idx = 0; idx < int'(per_agent); idx++) begin
          void'(agent(slice, id).read_shared(shared_line(1 - slice, id, idx)));
        end
      end
    end
    sys.wait_quiet(50);
    for (int slice = 0; slice < 2; slice++) retries_before[slice] = sum_retries(slice);

    for (int slice = 0; slice < 2; slice++) begin
      for (int id = 0; id < int'(agents_used); id++) begin
        for (int idx = 0; idx < int'(per_agent); idx++) begin
          void'(agent(slice, id).read_unique(shared_line(slice, id, idx)));
          void'(agent(slice, id).read_unique(fresh_line(1 - slice, id, idx)));
        end
      end
    end
    sys.wait_quiet(50);
    sys.report();
    for (int slice = 0; slice < 2; slice++) begin
      $display("INFO: slice %s: %0d retries of local agents while flooded, %0d gateway snoops", slice_name(slice),
               sum_retries(slice) - retries_before[slice], sys.env[slice].tfabric.gateway_snoops);
      expect_true(sum_retries(slice) > retries_before[slice],
                  $sformatf("slice %s never retried a request, so its tracker was not filled", slice_name(slice)));
    end
    sys.flush_and_check();
    expect_link_used();
  endtask

  // Lines of a home read by the agents of the other socket, a different set for each agent and index
  function line_t shared_line(int home, int id, int idx);
    return fb_two_sys::line_of(home, 1, 64 + id * 8 + idx);
  endfunction

  function line_t fresh_line(int home, int id, int idx);
    return fb_two_sys::line_of(home, 2, 1024 + id * 8 + idx);
  endfunction

  function int unsigned sum_retries(int slice);
    int unsigned total = 0;
    foreach (sys.env[slice].agents[id]) total += sys.env[slice].agents[id].retries;
    return total;
  endfunction

  // FW-5: JOINT RESET IN MID-TRAFFIC
  // Both slices go into reset in one cycle. Slice A leaves it first, and in its first cycle out of reset an agent
  // of A asks for a line homed at B. Slice B leaves reset reset_skew cycles later, so the request must wait for
  // both ready signals and then complete.
  task automatic joint_reset();
    int unsigned skew = 300;
    line_t remote_a;
    line_t remote_b;
    longint unsigned both_ready;
    void'($value$plusargs("reset_skew=%d", skew));
    start();
    start_random(knobs.ops, 1'b0);
    sys.cycles(1500 + fb_rand::below(500));

    #3;
    sys.vif[0].rst_n = 1'b0;
    sys.vif[1].rst_n = 1'b0;
    sys.cycles(20);
    sys.vif[0].rst_n = 1'b1;
    if (skew == 0) sys.vif[1].rst_n = 1'b1;

    // First cycle after reset
    sys.cycles(1);
    remote_a = fb_two_sys::line_of(1, 7, 1999);
    remote_b = fb_two_sys::line_of(0, 7, 1998);
    expect_true(agent(0, 0).read_unique(remote_a), "agent A0 could not issue its request after reset");
    if (skew == 0) expect_true(agent(1, 0).read_unique(remote_b), "agent B0 could not issue its request after reset");
    fork
      sys.configure(0);
      begin
        if (skew != 0) begin
          sys.cycles(skew);
          #3;
          sys.vif[1].rst_n = 1'b1;
          sys.cycles(1);
          expect_true(agent(1, 0).read_unique(remote_b), "agent B0 could not issue its request after reset");
        end
        sys.configure(1);
      end
    join
    sys.wait_agent(0, 0);
    sys.wait_agent(1, 0);
    both_ready = sys.ready_cycle[0] > sys.ready_cycle[1] ? sys.ready_cycle[0] : sys.ready_cycle[1];
    $display("INFO: link_ready_o A at %0d, B at %0d; first LREQ of A at %0d, of B at %0d; first link input credit of A at %0d, of B at %0d",
             sys.ready_cycle[0], sys.ready_cycle[1], sys.bridge[0].first_lreq_cycle, sys.bridge[1].first_lreq_cycle,
             sys.bridge[0].first_input_credit_cycle, sys.bridge[1].first_input_credit_cycle);
    expect_true(sys.ready_cycle[0] != 0 && sys.ready_cycle[1] != 0, "link_ready_o did not rise after reset");
    for (int slice = 0; slice < 2; slice++) begin
      expect_true(sys.bridge[slice].first_input_credit_cycle >= both_ready,
                  $sformatf("slice %s returned a link credit before both slices were ready", slice_name(slice)));
    end
    expect_true(agent(0, 0).last_grant_state.exists(remote_a) && agent(0, 0).last_grant_data[remote_a],
                "agent A0 got no data for its remote request after reset");
    expect_true(agent(1, 0).last_grant_state.exists(remote_b) && agent(1, 0).last_grant_data[remote_b],
                "agent B0 got no data for its remote request after reset");

    start_random(knobs.ops, 1'b0);
    while (!random_done()) sys.cycles(100);
    sys.flush_and_check();
    sys.report();
    expect_link_used();
  endtask

  // FW-1: A LINK SNOOP MEETS A LINK-FIRST UPGRADE
  // Line X is homed at B, held S by b1, and socket A holds it S in a1 and a2. b2's ReadUnique at B snoops the
  // gateway while a1's Upgrade waits for the link at A, over a sweep of offsets between the two. Where the link
  // snoop passes the Upgrade, a1 must get the line with data and b2's store must survive. The line model checks
  // both, and an RSP_COMP to an a1 without a copy fails at once.
  task automatic upgrade_pass();
    int unsigned iterations = 40;
    int unsigned passed = 0;
    int unsigned upgraded = 0;
    int unsigned late = 0;
    line_t line;
    void'($value$plusargs("iterations=%d", iterations));
    start();
    for (int iter = 0; iter < int'(iterations); iter++) begin
      int offset = iter - 30;  // cycles b2 goes ahead of a1, negative when a1 goes first
      line = fb_two_sys::line_of(1, 3 + iter / 256, 256 + iter % 256);
      request(1, 1, REQ_READ_SHARED, line);
      request(0, 1, REQ_READ_SHARED, line);
      request(0, 2, REQ_READ_SHARED, line);
      expect_true(agent(0, 1).state_of(line) == ST_S && agent(0, 2).state_of(line) == ST_S,
                  $sformatf("line 0x%0h: a1 and a2 do not both hold S before the crossing", line));
      // A snoop that reached a1 before its Upgrade left takes the case out of the sweep
      if (offset >= 0) begin
        void'(agent(1, 2).read_unique(line));
        sys.cycles(offset);
        if (!agent(0, 1).upgrade(line)) begin
          late++;
          sys.wait_agent(1, 2);
          sys.flush_and_check();
          continue;
        end
      end else begin
        expect_true(agent(0, 1).upgrade(line), "a1 could not send its Upgrade");
        sys.cycles(-offset);
        void'(agent(1, 2).read_unique(line));
      end
      sys.wait_agent(0, 1);
      sys.wait_agent(1, 2);
      if (agent(0, 1).last_grant_data[line]) passed++;
      else upgraded++;
      sys.flush_and_check();
    end
    $display("INFO: %0d Upgrades served with link data after a passing snoop, %0d served as Upgrades, %0d not sent because the snoop came first",
             passed, upgraded, late);
    sys.report();
    expect_true(passed != 0, "no link snoop passed the Upgrade, so the crossing of FW-1 was not reached");
  endtask

  // FW-4: MONITOR CLEARED WHEN THE SOCKET LEAVES THE LINE
  task automatic monitor_evict();
    line_t lock;
    int unsigned fails;
    int unsigned oks;
    start();

    // Control: a pair on a remote line with nothing between succeeds
    lock = fb_two_sys::line_of(1, 5, 300);
    request(0, 1, REQ_READ_EXCL, lock);
    oks = agent(0, 1).excl_ok;
    request(0, 1, REQ_STORE_EXCL, lock);
    expect_true(agent(0, 1).excl_ok == oks + 1, "StoreExcl after ReadExcl of a remote line failed with nothing between");

    // The socket evicts the line and b1 takes it at B without a snoop of socket A
    lock = fb_two_sys::line_of(1, 5, 301);
    request(0, 1, REQ_READ_EXCL, lock);
    request(0, 1, REQ_EVICT_CLEAN, lock);
    request(1, 1, REQ_READ_UNIQUE, lock);
    fails = agent(0, 1).excl_fail;
    request(0, 1, REQ_STORE_EXCL, lock);
    expect_true(agent(0, 1).excl_fail == fails + 1,
                "StoreExcl succeeded after the socket evicted the line and b1 wrote it at the remote home");

    // The socket evicts the line and nobody writes it, and the monitor is still cleared with the socket state
    lock = fb_two_sys::line_of(1, 5, 302);
    request(0, 1, REQ_READ_EXCL, lock);
    request(0, 1, REQ_EVICT_CLEAN, lock);
    fails = agent(0, 1).excl_fail;
    request(0, 1, REQ_STORE_EXCL, lock);
    expect_true(agent(0, 1).excl_fail == fails + 1, "StoreExcl succeeded after the socket evicted the line");

    // A link snoop takes the line out of socket A
    lock = fb_two_sys::line_of(1, 5, 303);
    request(0, 1, REQ_READ_EXCL, lock);
    request(1, 1, REQ_READ_UNIQUE, lock);
    fails = agent(0, 1).excl_fail;
    request(0, 1, REQ_STORE_EXCL, lock);
    expect_true(agent(0, 1).excl_fail == fails + 1, "StoreExcl succeeded after a link snoop took the line from socket A");

    // The same pairs on a line homed at A with B's agent as the other writer
    lock = fb_two_sys::line_of(0, 5, 304);
    request(1, 1, REQ_READ_EXCL, lock);
    request(1, 1, REQ_EVICT_CLEAN, lock);
    request(0, 1, REQ_READ_UNIQUE, lock);
    fails = agent(1, 1).excl_fail;
    request(1, 1, REQ_STORE_EXCL, lock);
    expect_true(agent(1, 1).excl_fail == fails + 1,
                "StoreExcl of B succeeded after socket B evicted the line and a1 wrote it at A");

    sys.flush_and_check();
    sys.report();
  endtask
endclass
