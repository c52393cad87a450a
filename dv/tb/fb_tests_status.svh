class fb_tests_status extends fb_tests_reserve;
  localparam int unsigned IrqCommitDone = 1;
  localparam int unsigned IrqCommitRejected = 2;
  localparam logic [ApbDataW-1:0] StateMask = 32'h0000_0087;  // IDLE, BUSY, DONE, RESERVE_PENDING
  localparam logic [ApbDataW-1:0] StateWaiting = 32'h0000_0082;
  localparam logic [ApbDataW-1:0] StateFinished = 32'h0000_0005;
  localparam logic [ApbDataW-1:0] RejectMask = 32'h0000_0F8F;
  localparam logic [ApbDataW-1:0] RejectedBusy = 32'h0000_018A;  // waiting, REJECTED, REJECT_CAUSE busy
  localparam int unsigned Lowered = 2;
  localparam int FirstHeld = 8;  // agents below it send the class-0 writes
  localparam int unsigned FillGap = 2;
  localparam int unsigned ReleaseGap = 12;
  localparam int unsigned SettleCycles = 60;  // from the last class-0 REQ to the STATUS read
  localparam int unsigned IdleBound = 50;  // commit write to IDLE and DONE with the tracker idle
  localparam int unsigned StatusBound = 50;  // last data flit of the Raise-th released write to IDLE and DONE

  int release_agent = 0;
  longint unsigned data_sent[int];  // last write data flit of each agent and txn

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_status(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    watch_responses();
    watch_requests();
    watch_writes();
    watch_data();
    case (name)
      "top_status_raise_waits": raise_waits();
      "top_status_lower_at_once": lower_at_once();
      "top_status_link_enable": link_enable();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // WATCHERS
  task automatic watch_data();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.dat_in_valid && vif.dat_in_flit.opcode == DAT_WRITE_DATA && vif.dat_in_flit.flit_idx == 1'(FlitsPerLine - 1)) begin
          data_sent[int'(vif.dat_in_flit.src) * 256 + int'(vif.dat_in_flit.txn_id)] = now;
        end
      end
    join_none
  endtask

  // HELPERS
  // A WriteUniqueFull has its completion with RSP_COMP_DBID, so its entry can free once its data is in
  function longint unsigned nth_freed(write_t list[$], longint unsigned since, int n);
    longint unsigned times[$];
    foreach (list[idx]) begin
      if (data_sent.exists(list[idx].key) && data_sent[list[idx].key] >= since) times.push_back(data_sent[list[idx].key]);
    end
    if (times.size() < n) return 0;
    times.sort();
    return times[n-1];
  endfunction

  function bit is_waiting(logic [ApbDataW-1:0] status);
    return (status & StateMask) == StateWaiting;
  endfunction

  function bit is_finished(logic [ApbDataW-1:0] status);
    return (status & StateMask) == StateFinished;
  endfunction

  function int held_between(int first, int last);
    int count = 0;
    for (int agent = first; agent < last; agent++) count += env.agents[agent].held_writes.size();
    return count;
  endfunction

  // Held WriteUniqueFull writes of one class, spread over the agents first to last - 1
  task automatic fill_held(int first, int last, int qos, int unsigned count, int unsigned tag, int unsigned set,
                           ref write_t sent[$]);
    int agents = last - first;
    for (int agent = first; agent < last; agent++) begin
      env.agents[agent].fixed_qos = qos;
      env.agents[agent].hold_write_data = 1'b1;
    end
    for (int idx = 0; idx < int'(count); idx++) begin
      send_write(first + idx % agents, make_line(tag + idx, set + idx), tag + idx, sent);
      env.cycles(int'(FillGap));
    end
    wait_held(agents, first, int'(count), 3000, $sformatf("class-%0d fill", qos));
  endtask

  function bit release_next(int first, int last);
    for (int tries = 0; tries < last - first; tries++) begin
      release_agent = release_agent + 1 >= last || release_agent < first ? first : release_agent + 1;
      if (release_oldest(release_agent)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // IRQ_STATUS is read ahead of STATUS, so a finish between the two reads shows in STATUS only
  task automatic read_state(output logic [ApbDataW-1:0] irq, output logic [ApbDataW-1:0] status);
    reg_read(RegIrqStatus, irq);
    reg_read(RegStatus, status);
  endtask

  task automatic expect_waiting(string what);
    logic [ApbDataW-1:0] irq;
    logic [ApbDataW-1:0] status;
    read_state(irq, status);
    $display("INFO: %s: STATUS 0x%08h, IRQ_STATUS 0x%08h", what, status, irq);
    if (!is_waiting(status)) begin
      tb_fail($sformatf("%s: STATUS 0x%08h, expected BUSY and RESERVE_PENDING with IDLE and DONE clear", what, status));
    end
    if (irq[IrqCommitDone]) tb_fail($sformatf("%s: IRQ_STATUS 0x%08h has COMMIT_DONE set", what, irq));
  endtask

  // The commit must be rejected as busy and leave the active reservations and the commit in flight as they were
  task automatic expect_busy_reject(logic [ApbDataW-1:0] reserve, string what);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] irq;
    reg_write(RegCommit, 32'h1);
    reg_read(RegStatus, status);
    $display("INFO: %s: STATUS 0x%08h after the second commit", what, status);
    if ((status & RejectMask) != RejectedBusy) begin
      tb_fail($sformatf("%s: STATUS 0x%08h after a commit while the first is in flight, expected 0x%08h under mask 0x%08h (rejected as busy, still BUSY and RESERVE_PENDING)",
                        what, status, RejectedBusy, RejectMask));
    end
    expect_reg(RegActReserve, '1, reserve, {what, ": ACT_RESERVE after the rejected commit"});
    reg_read(RegIrqStatus, irq);
    if (!irq[IrqCommitRejected] || irq[IrqCommitDone]) begin
      tb_fail($sformatf("%s: IRQ_STATUS 0x%08h after the rejected commit, expected COMMIT_REJECTED set and COMMIT_DONE clear",
                        what, irq));
    end
    reg_write(RegIrqStatus, 32'h1 << IrqCommitRejected);
  endtask

  // Raises on an idle tracker may report late by a few cycles, so STATUS is polled up to IdleBound
  task automatic commit_idle(logic [ApbDataW-1:0] reserve, string what);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] irq;
    longint unsigned committed;
    reg_write(RegCfgReserve, reserve);
    reg_write(RegIrqStatus, 32'h7);
    committed = now;
    commit_expect(1'b1, what);
    do begin
      read_state(irq, status);
      if (!is_finished(status) && now > committed + IdleBound) begin
        tb_fail($sformatf("%s: STATUS 0x%08h %0d cycles after the commit on an idle tracker, expected IDLE and DONE within %0d",
                          what, status, now - committed, IdleBound));
      end
    end while (!is_finished(status));
    expect_reg(RegIrqStatus, 32'h1 << IrqCommitDone, 32'h1 << IrqCommitDone, {what, ": IRQ_STATUS.COMMIT_DONE"});
    expect_reg(RegActReserve, '1, reserve, {what, ": ACT_RESERVE"});
  endtask

  // One held write every ReleaseGap cycles, with IRQ_STATUS and STATUS read after each. Until Raise writes have been
  // released at most Raise - 1 entries can be free, so the commit must still be in flight. It must have finished
  // StatusBound cycles after the last data flit of the Raise-th released write, and must stay finished.
  task automatic release_and_watch(write_t fillers[$], int first, int last, string what);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] irq;
    longint unsigned release_start = now;
    longint unsigned backed = 0;
    longint unsigned done_at = 0;
    longint unsigned limit = now + CloseBound;
    int released = 0;
    int released_at_done = 0;

    release_agent = first;
    while (done_at == 0 || held_between(first, last) != 0) begin
      longint unsigned step = now;
      if (release_next(first, last)) released++;
      read_state(irq, status);
      if (backed == 0) backed = nth_freed(fillers, release_start, Raise);

      if (done_at != 0) begin
        if (!is_finished(status)) begin
          tb_fail($sformatf("%s: STATUS 0x%08h with %0d writes released, after it showed the commit finished at cycle %0d",
                            what, status, released, done_at));
        end
      end else if (is_finished(status)) begin
        if (released < int'(Raise)) begin
          tb_fail($sformatf("%s: STATUS 0x%08h shows the commit finished with %0d of %0d held writes released, fewer than the %0d entries the raise needs",
                            what, status, released, fillers.size(), Raise));
        end
        done_at = now;
        released_at_done = released;
        expect_reg(RegIrqStatus, 32'h1 << IrqCommitDone, 32'h1 << IrqCommitDone,
                   {what, ": IRQ_STATUS.COMMIT_DONE once STATUS shows the commit finished"});
      end else begin
        if (!is_waiting(status)) begin
          tb_fail($sformatf("%s: STATUS 0x%08h with %0d writes released, expected BUSY and RESERVE_PENDING with IDLE and DONE clear",
                            what, status, released));
        end
        if (irq[IrqCommitDone]) begin
          tb_fail($sformatf("%s: IRQ_STATUS 0x%08h has COMMIT_DONE set while STATUS 0x%08h shows the commit in flight",
                            what, irq, status));
        end
        if (backed != 0 && now > backed + StatusBound) begin
          tb_fail($sformatf("%s: STATUS 0x%08h %0d cycles after the data of the %0dth released write, expected IDLE and DONE within %0d",
                            what, status, now - backed, Raise, StatusBound));
        end
        if (now > limit) tb_fail($sformatf("%s: the data of fewer than %0d released writes left within %0d cycles", what, Raise, CloseBound));
      end
      while (now < step + ReleaseGap) env.cycles(1);
    end

    $display("INFO: %s: the data of the %0dth released write left %0d cycles after the first release, STATUS showed the commit finished %0d cycles after that, with %0d writes released",
             what, Raise, backed - release_start, longint'(done_at) - longint'(backed), released_at_done);
  endtask

  // RAISE WITH EVERY ENTRY HELD
  task automatic raise_waits();
    write_t fillers[$];
    write_t late[$];
    logic [ApbDataW-1:0] reserve = reserve_value(Raise, 0, 0, 0);
    string what = "class-0 raise with every entry held";

    start();
    fill_held(FirstHeld, int'(NumAgents), 3, TrkEntries, 100, 800, fillers);
    $display("INFO: %0d class-3 writes of agents %0d to %0d hold every tracker entry", fillers.size(), FirstHeld,
             NumAgents - 1);

    reg_write(RegCfgReserve, reserve);
    reg_write(RegIrqStatus, 32'h7);
    commit_expect(1'b1, what);
    $display("INFO: raise committed at cycle %0d", now);
    send_late_writes(late);
    env.cycles(int'(SettleCycles));
    expect_true(admitted(late) == 0, $sformatf("%0d class-0 writes were admitted before any entry freed", admitted(late)));
    expect_waiting({what, ", before any entry freed"});
    expect_busy_reject(reserve, what);

    release_and_watch(fillers, FirstHeld, int'(NumAgents), what);
    expect_true(admitted(late) == late.size(), $sformatf("%0d of %0d class-0 writes admitted once every held write was released",
                                                         admitted(late), late.size()));

    foreach (env.agents[idx]) env.agents[idx].release_writes();
    env.wait_quiet();
    env.flush_and_check();
    env.report();
  endtask

  // LOWER WITH EVERY ENTRY HELD
  task automatic lower_at_once();
    write_t fillers[$];
    write_t own[$];
    logic [ApbDataW-1:0] raised = reserve_value(Raise, 0, 0, 0);
    logic [ApbDataW-1:0] lowered = reserve_value(Lowered, 0, 0, 0);
    logic [ApbDataW-1:0] status;
    string what = "class-0 reservation lowered with every entry held";

    start();
    commit_idle(raised, "class-0 raise on an idle tracker");

    // Class 3 takes every shared entry and class 0 its reservation
    fill_held(FirstHeld, int'(NumAgents), 3, TrkEntries - Raise, 100, 800, fillers);
    fill_held(0, FirstHeld, 0, Raise, 300, 950, own);
    $display("INFO: %0d class-3 and %0d class-0 writes hold every tracker entry", fillers.size(), own.size());
    expect_reg(RegStatus, StateMask, StateFinished, "STATUS with every entry held before the lower");

    reg_write(RegCfgReserve, lowered);
    reg_write(RegIrqStatus, 32'h7);
    reg_write(RegCommit, 32'h1);
    reg_read(RegStatus, status);
    $display("INFO: %s: STATUS 0x%08h right after the commit", what, status);
    if (status[StRejected]) tb_fail($sformatf("%s: commit rejected (STATUS 0x%08h)", what, status));
    if (!is_finished(status)) begin
      tb_fail($sformatf("%s: STATUS 0x%08h at the first read after the commit, expected IDLE and DONE with BUSY and RESERVE_PENDING clear",
                        what, status));
    end
    expect_reg(RegIrqStatus, 32'h1 << IrqCommitDone, 32'h1 << IrqCommitDone, {what, ": IRQ_STATUS.COMMIT_DONE"});
    expect_reg(RegActReserve, '1, lowered, {what, ": ACT_RESERVE"});

    commit_idle(lowered, "a further commit right after the lower");

    foreach (env.agents[idx]) env.agents[idx].release_writes();
    env.wait_quiet();
    env.flush_and_check();
    env.report();
  endtask

  // LINK ENABLE WITH EVERY SHARED ENTRY HELD
  // Class 0 keeps Raise free entries with the link disabled. The link enable closes the reservation, and the
  // link-snoop entries and the gateway reserve come first, so class 0 is backed again only after Raise more entries
  // have freed.
  task automatic link_enable();
    write_t fillers[$];
    logic [ApbDataW-1:0] reserve = reserve_value(Raise, 0, 0, 0);
    longint unsigned limit;
    string what = "link enable with every shared entry held";

    link_id = int'(NumAgents) - 1;
    gateway_id = int'(NumAgents) - 2;
    gw_reserve = GatewayReserve;
    start();
    commit_idle(reserve, "class-0 raise on an idle tracker with the link disabled");
    fill_held(int'(FirstFiller), gateway_id, 3, TrkEntries - Raise, 100, 800, fillers);
    $display("INFO: %0d class-3 writes hold every entry outside the class-0 reservation", fillers.size());

    set_range(0, RemoteBaseUnit, RemoteUnits, 1'b1);
    reg_write(RegCfgLink, link_value(1'b1));
    env.remote.link_id = agent_t'(link_id);
    fbm_link_enable(1);
    fbm_link_gateway(gateway_id);
    reg_write(RegIrqStatus, 32'h7);
    fbm_map_commit();
    commit_expect(1'b1, what);
    env.cycles(4);
    fbm_map_settle();
    expect_reg(RegActLink, 32'h1, 32'h1, {what, ": ACT_LINK.ENABLE"});
    expect_reg(RegActReserve, '1, reserve, {what, ": ACT_RESERVE"});
    env.remote.enabled = 1'b1;
    limit = now + 2000;
    while (env.remote.snp_credits < int'(NumSlots) || env.remote.rsp_credits < int'(RspInCredits) ||
           env.remote.dat_credits < int'(DatInCredits)) begin
      if (now > limit) tb_fail("link credits not returned within 2,000 cycles of the link enable");
      env.cycles(1);
    end
    expect_waiting({what, ", before any entry freed"});
    expect_busy_reject(reserve, what);

    release_and_watch(fillers, int'(FirstFiller), gateway_id, what);

    foreach (env.agents[idx]) env.agents[idx].release_writes();
    env.wait_quiet();
    env.flush_and_check();
    env.report();
  endtask
endclass
