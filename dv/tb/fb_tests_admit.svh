class fb_tests_admit extends fb_tests_reserve;
  localparam int unsigned SharedEntries = OpenEntries - Raise;  // 80 Large, 32 Small
  localparam int unsigned FloodRetried = 2;  // class-3 writes past the shared entries
  localparam int unsigned GatewayBurst = 6;
  localparam int unsigned ClassWrites = Raise + 1;
  localparam int FirstFlooder = 8;  // agents below it send the class-0 writes
  localparam int unsigned SettleBound = 200;  // REQ flit to its RSP_COMP_DBID or RSP_RETRY_ACK
  localparam int unsigned GrantBound = 100;  // RSP_RETRY_ACK of the last class-0 write to the Raise-th admission
  localparam int unsigned GatewayStep = 40;  // cycles between two released gateway writes
  localparam int unsigned StepBound = 2000;  // past the release steps, for every gateway write to be admitted

  bit stepping = 1'b0;
  int unsigned gateway_released = 0;

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_admit(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    watch_responses();
    watch_requests();
    watch_writes();
    case (name)
      "top_admit_gateway_class": gateway_class(1'b0);
      "top_admit_gateway_class_both": gateway_class(1'b1);
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // HELPERS
  function int answered_count(write_t list[$]);
    int count = 0;
    foreach (list[idx]) if (dbid_cycle.exists(list[idx].key) || retry_cycle.exists(list[idx].key)) count++;
    return count;
  endfunction

  function longint unsigned last_retry(write_t list[$]);
    longint unsigned last = 0;
    foreach (list[idx]) if (retry_cycle.exists(list[idx].key) && retry_cycle[list[idx].key] > last) last = retry_cycle[list[idx].key];
    return last;
  endfunction

  // Entries held by admitted writes whose data is still held
  function int held_by(int first, int count);
    int held = 0;
    for (int agent = first; agent < first + count; agent++) held += env.agents[agent].held_writes.size();
    return held;
  endfunction

  function int class_grants(int first, int count, int qos);
    int grants = 0;
    for (int agent = first; agent < first + count; agent++) begin
      if (credit_grant_cycle.exists(agent * int'(NumClasses) + qos)) grants++;
    end
    return grants;
  endfunction

  task automatic wait_answered(write_t list[$], string what);
    longint unsigned limit = now + SettleBound;
    while (answered_count(list) < list.size()) begin
      if (now > limit) begin
        tb_fail($sformatf("%s: %0d of %0d writes got neither RSP_COMP_DBID nor RSP_RETRY_ACK within %0d cycles",
                          what, list.size() - answered_count(list), list.size(), SettleBound));
      end
      env.cycles(1);
    end
    env.cycles(10);
  endtask

  task automatic wait_all_admitted(write_t list[$], string what);
    longint unsigned limit = now + CloseBound;
    while (admitted(list) < list.size()) begin
      if (now > limit) begin
        tb_fail($sformatf("%s: %0d of %0d writes not admitted within %0d cycles of the release of every held write",
                          what, list.size() - admitted(list), list.size(), CloseBound));
      end
      env.cycles(1);
    end
  endtask

  // Class-3 writes of agents FirstFlooder up to the gateway, two cycles apart, data held
  task automatic flood_shared(ref write_t flood[$]);
    int count = gateway_id - FirstFlooder;
    for (int agent = FirstFlooder; agent < gateway_id; agent++) begin
      env.agents[agent].fixed_qos = 3;
      env.agents[agent].hold_write_data = 1'b1;
    end
    for (int idx = 0; idx < int'(SharedEntries + FloodRetried); idx++) begin
      send_write(FirstFlooder + idx % count, make_line(100 + idx, 800 + idx), idx + 1, flood);
      env.cycles(2);
    end
    wait_answered(flood, "class-3 flood");
    $display("INFO: class-3 flood of %0d agents: %0d writes admitted, %0d retried", count, admitted(flood),
             flood.size() - admitted(flood));
    expect_true(admitted(flood) == int'(SharedEntries) && retried(flood) == int'(FloodRetried),
                $sformatf("class-3 flood: %0d of %0d writes admitted and %0d retried, expected %0d admitted, one per shared entry",
                          admitted(flood), flood.size(), retried(flood), SharedEntries));
  endtask

  // Class-0 writes of agents 0 up to FirstFlooder, three cycles apart, data held
  task automatic send_class_writes(ref write_t late[$]);
    for (int agent = 0; agent < FirstFlooder; agent++) begin
      env.agents[agent].fixed_qos = 0;
      env.agents[agent].hold_write_data = 1'b1;
    end
    for (int idx = 0; idx < int'(ClassWrites); idx++) begin
      send_write(idx % FirstFlooder, make_line(230 + idx, 930 + idx), 1000 + idx, late);
      env.cycles(3);
    end
  endtask

  // CLASS RESERVATION WITH THE GATEWAY RETRIED IN THE SAME CLASS
  // Class 0 keeps Raise entries, class-3 writes with held data take every shared entry, and the gateway's class-0
  // writes fill its reserve and are retried past it. The class-0 writes of agents 0 to 7 must then get the Raise
  // entries of their class, whether directly or by a credit grant, while the retried gateway writes wait for
  // entries of the gateway's own. With both set, the gateway's data then leaves one write at a time while both
  // wait, and each gateway grant must come from an entry that the gateway freed.
  task automatic gateway_class(bit both);
    write_t flood[$];
    write_t own[$];
    write_t late[$];
    line_t kept = make_line(72, 720);
    fb_agent gateway;
    int own_reserve = int'(GatewayReserve) - 1;
    longint unsigned evict_sent;
    longint unsigned evict_done = 0;

    // Class-0 reservation, then the link
    link_id = int'(NumAgents) - 1;
    gateway_id = int'(NumAgents) - 2;
    gw_reserve = GatewayReserve;
    start();
    raise_class0(Raise, "class-0 reservation with the link disabled", 1'b0);
    link_setup();
    expect_reg(RegActReserve, '1, reserve_value(Raise, 0, 0, 0), "ACT_RESERVE after the link enable");
    gateway = env.agents[gateway_id];

    request(gateway_id, REQ_READ_SHARED, kept);
    expect_state(gateway_id, kept, ST_E);

    flood_shared(flood);

    // Gateway writes past its reserve
    gateway.fixed_qos = 0;
    gateway.hold_write_data = 1'b1;
    for (int idx = 0; idx < int'(GatewayBurst); idx++) begin
      send_write(gateway_id, make_line(330 + idx, 1030 + idx), 700 + idx, own);
      env.cycles(3);
    end
    wait_answered(own, "gateway writes");
    expect_true(admitted(own) == own_reserve && retried(own) == own.size() - own_reserve,
                $sformatf("gateway writes: %0d of %0d admitted and %0d retried, expected %0d admitted, GW_RESERVE less the write-back entry",
                          admitted(own), own.size(), retried(own), own_reserve));

    // The write-back entry
    if (!gateway.evict(kept)) tb_fail("the gateway could not send EvictClean");
    evict_sent = now;
    while (now - evict_sent <= EvictBound) begin
      if (!gateway.line_txn.exists(kept)) begin
        evict_done = now;
        break;
      end
      env.cycles(1);
    end
    expect_true(evict_done != 0, $sformatf("the gateway's EvictClean was not answered within %0d cycles", EvictBound));

    send_class_writes(late);
    expect_class_reserve(late, own);

    // Gateway data one write at a time
    if (both) begin
      gateway_released = 0;
      stepping = 1'b1;
      fork
        release_gateway_stepwise(own.size());
      join_none
      expect_gateway_own(late, own);
    end

    // Every held write leaves
    foreach (env.agents[idx]) env.agents[idx].release_writes();
    wait_all_admitted(flood, "class-3 flood");
    wait_all_admitted(own, "gateway writes");
    wait_all_admitted(late, "class-0 writes");
    env.wait_quiet();
    env.flush_and_check();
    env.report();
  endtask

  // Raise class-0 writes admitted by GrantBound cycles after the last one was answered, and no gateway write more
  task automatic expect_class_reserve(write_t late[$], write_t own[$]);
    int own_reserve = int'(GatewayReserve) - 1;
    longint unsigned answered_at;
    longint unsigned limit;
    int left_out = 0;

    wait_answered(late, "class-0 writes");
    answered_at = last_retry(late);
    if (answered_at == 0) answered_at = now;
    limit = answered_at + GrantBound;
    while (admitted(late) < int'(Raise) && now < limit) env.cycles(1);
    env.cycles(20);
    $display("INFO: class-0 writes: %0d of %0d admitted, %0d retried, %0d agents granted, last RSP_RETRY_ACK at cycle %0d",
             admitted(late), late.size(), retried(late), class_grants(0, FirstFlooder, 0), last_retry(late));
    expect_true(admitted(late) == int'(Raise),
                $sformatf("%0d of %0d class-0 writes of agents 0 to %0d admitted within %0d cycles of the last RSP_RETRY_ACK (cycle %0d), %0d retried and %0d of those agents granted, expected %0d, the class-0 reservation, while the gateway has %0d class-0 writes retried",
                          admitted(late), late.size(), FirstFlooder - 1, GrantBound, last_retry(late), retried(late),
                          class_grants(0, FirstFlooder, 0), Raise, own.size() - admitted(own)));
    foreach (late[idx]) if (!dbid_cycle.exists(late[idx].key) && retry_cycle.exists(late[idx].key)) left_out++;
    expect_true(left_out == late.size() - int'(Raise), "the class-0 write past the reservation got no RSP_RETRY_ACK");
    expect_true(admitted(own) == own_reserve,
                $sformatf("%0d gateway writes admitted with every shared entry held, above its %0d", admitted(own),
                          own_reserve));
  endtask

  // One held gateway write every GatewayStep cycles, each as soon as one is held
  task automatic release_gateway_stepwise(int total);
    longint unsigned limit = now + StepBound + total * GatewayStep;
    while (stepping && int'(gateway_released) < total) begin
      if (release_oldest(gateway_id)) begin
        gateway_released++;
        env.cycles(int'(GatewayStep));
      end else begin
        if (now > limit) break;
        env.cycles(1);
      end
    end
    stepping = 1'b0;
  endtask

  // While the gateway's data leaves, the class-0 agents keep their Raise entries, the write past the reservation
  // waits for the class-3 data, and the gateway gets no more entries than it freed
  task automatic expect_gateway_own(write_t late[$], write_t own[$]);
    int own_reserve = int'(GatewayReserve) - 1;
    int total = own.size();
    longint unsigned start_cycle = now;
    longint unsigned limit = now + StepBound + total * GatewayStep;

    while (admitted(own) < total || held_by(gateway_id, 1) != 0) begin
      if (held_by(0, FirstFlooder) != int'(Raise)) begin
        tb_fail($sformatf("class-0 writes of agents 0 to %0d hold %0d entries after %0d gateway writes were released, expected %0d, the class-0 reservation",
                          FirstFlooder - 1, held_by(0, FirstFlooder), gateway_released, Raise));
      end
      if (admitted(late) != int'(Raise)) begin
        tb_fail($sformatf("%0d class-0 writes admitted after %0d gateway writes were released, with every shared entry held by class 3, expected %0d",
                          admitted(late), gateway_released, Raise));
      end
      if (admitted(own) > own_reserve + int'(gateway_released)) begin
        tb_fail($sformatf("the gateway has %0d writes admitted after %0d of its held writes were released, above the %0d entries it had",
                          admitted(own), gateway_released, own_reserve));
      end
      if (now > limit) begin
        tb_fail($sformatf("%0d of %0d gateway writes admitted and %0d released within %0d cycles of the first release",
                          admitted(own), total, gateway_released, limit - start_cycle));
      end
      env.cycles(1);
    end
    stepping = 1'b0;
    $display("INFO: gateway writes released one at a time from cycle %0d, its retried writes admitted by cycle %0d, class-0 agents holding %0d entries throughout",
             start_cycle, last_admitted(own), Raise);
  endtask
endclass
