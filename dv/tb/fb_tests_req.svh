class fb_tests_req extends fb_tests;
  // REGISTER MAP
  localparam logic [ApbAddrW-1:0] RegCfgWayEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] RegCfgOnline0 = 12'h014;
  localparam logic [ApbAddrW-1:0] RegCfgOnline1 = 12'h018;
  localparam logic [ApbAddrW-1:0] RegCfgControl = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegCfgReserve = 12'h020;
  localparam logic [ApbAddrW-1:0] RegCommit = 12'h030;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h034;
  localparam logic [ApbAddrW-1:0] RegActWayEnable = 12'h040;
  localparam logic [ApbAddrW-1:0] RegActOnline0 = 12'h044;
  localparam logic [ApbAddrW-1:0] RegActControl = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegActReserve = 12'h050;
  localparam logic [ApbAddrW-1:0] RegWayState = 12'h054;
  localparam logic [ApbAddrW-1:0] RegWayDrained = 12'h058;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h080;
  localparam logic [ApbAddrW-1:0] RegErrLine0 = 12'h084;
  localparam logic [ApbAddrW-1:0] RegErrLine1 = 12'h088;
  localparam logic [ApbAddrW-1:0] RegErrLocation = 12'h08C;
  localparam logic [ApbAddrW-1:0] RegEccCorrected = 12'h090;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h0A0;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h0A4;
  localparam logic [ApbAddrW-1:0] RegPerf0 = 12'h100;

  localparam int unsigned StIdle = 0;
  localparam int unsigned StBusy = 1;
  localparam int unsigned StDone = 2;
  localparam int unsigned StRejected = 3;
  localparam int unsigned StWayPending = 4;
  localparam int unsigned StAgentPending = 5;
  localparam int unsigned StMigratoryPending = 6;
  localparam int unsigned StReservePending = 7;
  localparam int unsigned StRejectBusy = 8;
  localparam int unsigned IrqCommitDone = 1;

  localparam longint unsigned CloseSlack = 300;  // cycles past the memory latency from the last earlier close to DONE
  localparam longint unsigned CloseLimit = 100000;

  localparam int unsigned PerfMigGrant = 11;
  localparam int unsigned PerfMigDecay = 12;
  localparam int unsigned PerfEccCorrected = 15;
  localparam int unsigned PerfDrainMoved = 16;
  localparam int unsigned PerfDrainBackinv = 17;

  localparam int unsigned ErrReqOffline = 1;
  localparam int unsigned ErrReqMalformed = 2;
  localparam int unsigned ErrCreditOverrun = 3;
  localparam int unsigned ErrEccCorrected = 5;
  localparam int unsigned ErrEccBodyUncorr = 6;
  localparam int unsigned ErrEccTagUncorr = 7;
  localparam int unsigned ErrAxiRead = 8;
  localparam int unsigned ErrAxiWrite = 9;

  function new(fb_env env);
    super.new(env);
  endfunction

  // APB ACCESS
  task automatic reg_read(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] value);
    bit err;
    env.apb.read(addr, value, err);
    if (err) tb_fail($sformatf("APB read of 0x%0h answered PSLVERR", addr));
  endtask

  task automatic reg_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] value);
    bit err;
    env.apb.write(addr, value, err);
    if (err) tb_fail($sformatf("APB write of 0x%0h to 0x%0h answered PSLVERR", value, addr));
  endtask

  task automatic expect_reg(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] mask, logic [ApbDataW-1:0] want,
                            string what);
    logic [ApbDataW-1:0] value;
    reg_read(addr, value);
    if ((value & mask) !== (want & mask)) begin
      tb_fail($sformatf("%s: register 0x%0h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, value, want,
                        mask));
    end
  endtask

  task automatic commit(output bit accepted);
    logic [ApbDataW-1:0] status;
    reg_write(RegCommit, 32'h1);
    reg_read(RegStatus, status);
    accepted = !status[StRejected];
  endtask

  task automatic commit_expect(bit want_accepted, string what);
    bit accepted;
    commit(accepted);
    if (accepted != want_accepted) tb_fail($sformatf("%s: commit %s", what, accepted ? "accepted" : "rejected"));
  endtask

  // IDLE is the inverse of BUSY, and a commit in flight shows what it waits for and not DONE
  function void check_status(logic [ApbDataW-1:0] status, string what);
    if (status[StIdle] == status[StBusy]) tb_fail($sformatf("%s: STATUS 0x%08h has IDLE %0b and BUSY %0b", what, status,
                                                            status[StIdle], status[StBusy]));
    if (status[StBusy] && status[StDone]) tb_fail($sformatf("%s: STATUS 0x%08h has DONE set while BUSY", what, status));
    if (status[StBusy] && !(status[StWayPending] || status[StAgentPending] || status[StMigratoryPending] ||
                            status[StReservePending])) begin
      tb_fail($sformatf("%s: STATUS 0x%08h is BUSY with no change pending", what, status));
    end
  endfunction

  // Poll STATUS until done
  task automatic wait_commit(longint unsigned limit, string what, output longint unsigned cycles);
    logic [ApbDataW-1:0] status;
    longint unsigned begin_cycle = now;
    do begin
      reg_read(RegStatus, status);
      check_status(status, what);
      if (now - begin_cycle > limit) begin
        tb_fail($sformatf("%s: commit not done after %0d cycles (STATUS 0x%08h)", what, limit, status));
      end
    end while (!(status[StIdle] && !status[StBusy] && status[StDone]));
    cycles = now - begin_cycle;
  endtask

  task automatic commit_and_wait(longint unsigned limit, string what);
    longint unsigned cycles;
    commit_expect(1'b1, what);
    wait_commit(limit, what, cycles);
  endtask

  // RAISED RESERVATIONS
  // A commit that raises a class reservation, or enables the link while one is set, stays in flight until free
  // entries back every raised reservation. It must be in force at the latest once the transactions admitted before
  // the commit have closed. The testbench sees them as the agent transactions open at the commit, and an entry can
  // stay taken for a memory write after its agent is done, so the bound adds the memory latency.
  typedef struct {
    int agent;
    txn_t txn;
    longint unsigned sent;
  } open_txn_t;

  open_txn_t raise_earlier[$];
  longint unsigned raise_commit_cycle = 0;

  function void note_open_transactions();
    raise_earlier.delete();
    foreach (env.agents[agent]) begin
      foreach (env.agents[agent].pending[txn]) raise_earlier.push_back('{agent, txn, env.agents[agent].pending[txn].sent});
    end
  endfunction

  function bit earlier_closed();
    foreach (raise_earlier[idx]) begin
      fb_agent source = env.agents[raise_earlier[idx].agent];
      if (source.pending.exists(raise_earlier[idx].txn) && source.pending[raise_earlier[idx].txn].sent == raise_earlier[idx].sent) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic clear_commit_done();
    reg_write(RegIrqStatus, 32'h1 << IrqCommitDone);
  endtask

  // The commit write of a raise. STATUS then shows the raise either in flight or already in force.
  task automatic raise_commit(string what);
    logic [ApbDataW-1:0] status;
    reg_write(RegCommit, 32'h1);
    raise_commit_cycle = now;
    note_open_transactions();
    reg_read(RegStatus, status);
    if (status[StRejected]) tb_fail($sformatf("%s: commit rejected (STATUS 0x%08h)", what, status));
    check_status(status, what);
    if (status[StBusy] && !status[StReservePending]) begin
      tb_fail($sformatf("%s: STATUS 0x%08h is BUSY after a raise without RESERVE_PENDING", what, status));
    end
  endtask

  // Until the raise is in force STATUS shows BUSY and RESERVE_PENDING and COMMIT_DONE stays clear. With no deadline
  // the raise must be in force by CloseSlack cycles past the memory latency after the earlier transactions closed.
  task automatic wait_raise(string what, longint unsigned deadline = 0);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] irq;
    longint unsigned closed = 0;
    forever begin
      reg_read(RegIrqStatus, irq);
      reg_read(RegStatus, status);
      check_status(status, what);
      if (!status[StBusy]) break;
      if (!status[StReservePending]) tb_fail($sformatf("%s: STATUS 0x%08h is BUSY without RESERVE_PENDING", what, status));
      if (irq[IrqCommitDone]) tb_fail($sformatf("%s: IRQ_STATUS.COMMIT_DONE set before STATUS 0x%08h", what, status));
      if (deadline == 0 && closed == 0 && earlier_closed()) closed = now;
      if (deadline == 0 && closed == 0 && now - raise_commit_cycle > CloseLimit) begin
        tb_fail($sformatf("%s: transactions open at the commit not closed %0d cycles later", what, CloseLimit));
      end
      if (deadline == 0 && closed != 0 && now > closed + knobs.mem_lat_max + CloseSlack) begin
        tb_fail($sformatf("%s: raise not in force %0d cycles after the transactions open at the commit closed (cycle %0d, STATUS 0x%08h)",
                          what, now - closed, closed, status));
      end
      if (deadline != 0 && now > deadline) begin
        tb_fail($sformatf("%s: raise not in force by cycle %0d (STATUS 0x%08h)", what, deadline, status));
      end
    end
    if (!status[StDone] || status[StReservePending]) tb_fail($sformatf("%s: STATUS 0x%08h after the raise", what, status));
    expect_reg(RegIrqStatus, 32'h1 << IrqCommitDone, 32'h1 << IrqCommitDone, {what, ": IRQ_STATUS.COMMIT_DONE"});
    $display("INFO: %s in force %0d cycles after the commit", what, now - raise_commit_cycle);
  endtask

  task automatic commit_raise(string what);
    clear_commit_done();
    raise_commit(what);
    wait_raise(what);
  endtask

  // The raise cannot be backed yet
  task automatic expect_raise_waiting(string what);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] mask = (32'h1 << StIdle) | (32'h1 << StBusy) | (32'h1 << StDone) | (32'h1 << StReservePending);
    logic [ApbDataW-1:0] want = (32'h1 << StBusy) | (32'h1 << StReservePending);
    expect_reg(RegIrqStatus, 32'h1 << IrqCommitDone, 32'h0, {what, ": IRQ_STATUS.COMMIT_DONE while the raise waits"});
    reg_read(RegStatus, status);
    if ((status & mask) != want) begin
      tb_fail($sformatf("%s: STATUS 0x%08h while the raise waits, expected BUSY and RESERVE_PENDING with IDLE and DONE clear",
                        what, status));
    end
  endtask

  // A commit of other reservations while the raise waits is rejected as busy and changes nothing
  task automatic expect_commit_busy(logic [ApbDataW-1:0] reserve, string what);
    logic [ApbDataW-1:0] status;
    reg_write(RegCfgReserve, '0);
    reg_write(RegCommit, 32'h1);
    reg_read(RegStatus, status);
    if (!status[StRejected] || status[11:8] != 4'b0001 || !status[StBusy] || !status[StReservePending] || status[StDone]) begin
      tb_fail($sformatf("%s: STATUS 0x%08h after a commit while the raise waits, expected REJECTED with cause busy only",
                        what, status));
    end
    expect_reg(RegActReserve, '1, reserve, {what, ": ACT_RESERVE after the commit rejected as busy"});
    reg_write(RegCfgReserve, reserve);
  endtask

  // A commit that only lowers reservations completes at once
  task automatic commit_lower(string what);
    logic [ApbDataW-1:0] status;
    reg_write(RegCommit, 32'h1);
    reg_read(RegStatus, status);
    if (status[StRejected] || status[StBusy] || !status[StIdle] || !status[StDone] || status[StReservePending]) begin
      tb_fail($sformatf("%s: STATUS 0x%08h right after a commit that only lowers reservations", what, status));
    end
  endtask

  // Commits new reservations, raised or lowered against the active copy
  task automatic commit_reservations(logic [ApbDataW-1:0] reserve, string what);
    logic [ApbDataW-1:0] active;
    bit raise = 1'b0;
    reg_read(RegActReserve, active);
    for (int qos = 0; qos < 4; qos++) if (reserve[8*qos+:7] > active[8*qos+:7]) raise = 1'b1;
    reg_write(RegCfgReserve, reserve);
    if (raise) commit_raise(what);
    else commit_lower(what);
    expect_reg(RegActReserve, 32'h7f7f_7f7f, reserve, {what, ": ACT_RESERVE"});
  endtask

  task automatic set_control(bit migratory, int unsigned threshold);
    logic [ApbDataW-1:0] value;
    value = 32'h0000_0301;
    value[1] = migratory;
    value[5:4] = 2'(threshold);
    reg_write(RegCfgControl, value);
  endtask

  task automatic clear_errors();
    reg_write(RegErrStatus, 32'h1);
    reg_write(RegIrqStatus, 32'h7);
  endtask

  task automatic expect_error(int unsigned code, string what, int agent = -1);
    logic [ApbDataW-1:0] value;
    reg_read(RegErrStatus, value);
    if (!value[0]) tb_fail($sformatf("%s: no error logged (ERR_STATUS 0x%08h)", what, value));
    if (value[7:4] != 4'(code)) tb_fail($sformatf("%s: error code %0d logged, expected %0d", what, value[7:4], code));
    if (agent >= 0 && value[15:8] != 8'(agent)) begin
      tb_fail($sformatf("%s: error logged for agent %0d, expected %0d", what, value[15:8], agent));
    end
  endtask

  task automatic expect_no_error(string what);
    expect_reg(RegErrStatus, 32'h1, 32'h0, {what, ": ERR_STATUS"});
  endtask

  // REQUESTS OF EVERY TYPE
  task automatic do_request(int agent, req_op_e op, line_t line);
    bit sent;
    case (op)
      REQ_READ_ONCE: sent = env.agents[agent].read_once(line);
      REQ_READ_EXCL: sent = env.agents[agent].read_excl(line);
      REQ_STORE_EXCL: sent = env.agents[agent].store_excl(line);
      REQ_CLEAN_SHARED: sent = env.agents[agent].clean_shared(line);
      REQ_CLEAN_INVALID: sent = env.agents[agent].clean_invalid(line);
      default: begin
        request(agent, op, line);
        return;
      end
    endcase
    if (!sent) tb_fail($sformatf("agent %0d could not issue %s to line 0x%0h", agent, op.name(), line));
    env.wait_agent(agent);
  endtask

  task automatic do_write(int agent, line_t line, bit full, line_data_t value, line_be_t be);
    if (!env.agents[agent].write_unique(line, full, value, be)) tb_fail($sformatf("agent %0d could not write", agent));
    env.wait_agent(agent);
  endtask

  task automatic do_atomic(int agent, line_t line, atomic_op_e op, bit dword, int offset, bit [63:0] operand,
                           bit [63:0] swap = '0);
    if (!env.agents[agent].atomic(line, op, dword, offset, operand, swap)) begin
      tb_fail($sformatf("agent %0d could not issue an atomic", agent));
    end
    env.wait_agent(agent);
  endtask

  task automatic make_dirty(int agent, line_t line);
    request(agent, REQ_READ_UNIQUE, line);
    expect_state(agent, line, ST_M);
  endtask

  function void expect_with_data(int agent, line_t line, bit want, string what);
    if (!env.agents[agent].last_grant_data.exists(line) || env.agents[agent].last_grant_data[line] != want) begin
      tb_fail($sformatf("%s: agent %0d line 0x%0h was granted %s, expected %s", what, agent, line,
                        want ? "without data" : "with data", want ? "DAT_COMP_DATA" : "RSP_COMP"));
    end
  endfunction

  function line_data_t pattern(int unsigned seed_value);
    line_data_t value;
    for (int idx = 0; idx < 16; idx++) value[idx*32+:32] = 32'h9e37_0000 ^ (seed_value * 32'h0101_0103) ^ (idx << 24);
    return value;
  endfunction

  function int unsigned total_messages();
    int unsigned sum = env.fabric.messages_out();
    foreach (env.agents[idx]) sum += env.agents[idx].messages;
    return sum;
  endfunction

  // TEST SELECTION
  task automatic run(string name);
    case (name)
      "top_ru_upgrade": ru_upgrade();
      "top_evict_coarse_late": evict_coarse_late();
      "top_read_once_clean": read_once_clean();
      "top_write_unique": write_unique();
      "top_excl": excl();
      "top_atomic": atomic_ops();
      "top_dirty_requester": dirty_requester();
      "top_mig_grant": mig_grant();
      "top_mig_lock_handoff": mig_lock_handoff();
      "top_mig_read_mostly": mig_read_mostly();
      default: begin
        if (name.substr(0, 12) == "top_all_rando") all_random();
        else super.run(name);
      end
    endcase
  endtask

  // READ UNIQUE AND UPGRADE
  task automatic ru_upgrade();
    line_t line_miss = make_line(31, 100);
    line_t line_sc = make_line(31, 101);
    line_t line_sharer = make_line(31, 102);
    line_t line_owner = make_line(31, 103);
    line_t line_race = make_line(31, 104);
    line_t line_coarse = make_line(31, 105);
    int winner;
    start();

    // Miss and dirty forward
    request(0, REQ_READ_UNIQUE, line_miss);
    expect_grant(0, line_miss, ST_E, 1'b0);
    request(1, REQ_READ_UNIQUE, line_miss);
    expect_grant(1, line_miss, ST_M, 1'b1);
    expect_state(0, line_miss, ST_I);

    // Clean sharers
    request(2, REQ_READ_SHARED, line_sc);
    request(3, REQ_READ_SHARED, line_sc);
    request(4, REQ_READ_SHARED, line_sc);
    request(5, REQ_READ_UNIQUE, line_sc);
    expect_grant(5, line_sc, ST_E, 1'b0);
    for (int agent = 2; agent <= 4; agent++) expect_state(agent, line_sc, ST_I);

    // Upgrade from a sharer
    request(6, REQ_READ_SHARED, line_sharer);
    request(7, REQ_READ_SHARED, line_sharer);
    request(7, REQ_UPGRADE, line_sharer);
    expect_with_data(7, line_sharer, 1'b0, "Upgrade from a sharer");
    expect_grant(7, line_sharer, ST_E, 1'b0);
    expect_state(6, line_sharer, ST_I);

    // Upgrade from the owner
    make_dirty(8, line_owner);
    request(9, REQ_READ_SHARED, line_owner);
    expect_state(8, line_owner, ST_O);
    request(8, REQ_UPGRADE, line_owner);
    expect_with_data(8, line_owner, 1'b0, "Upgrade from the owner");
    expect_grant(8, line_owner, ST_M, 1'b0);
    expect_state(9, line_owner, ST_I);

    // Two sharers upgrade at once, so the later one is no longer named and gets data
    request(10, REQ_READ_SHARED, line_race);
    request(11, REQ_READ_SHARED, line_race);
    void'(env.agents[10].upgrade(line_race));
    void'(env.agents[11].upgrade(line_race));
    env.wait_agent(10);
    env.wait_agent(11);
    winner = env.agents[10].state_of(line_race) == ST_M ? 10 : 11;
    expect_state(winner, line_race, ST_M);
    expect_state(winner == 10 ? 11 : 10, line_race, ST_I);
    expect_with_data(winner, line_race, 1'b1, "Upgrade that lost its copy to a racing Upgrade");

    // A sharer covered only by a coarse group bit must get data with the owner's dirty value
    if (IsLarge) begin
      make_dirty(12, line_coarse);
      for (int agent = 13; agent <= 17; agent++) request(agent, REQ_READ_SHARED, line_coarse);
      request(13, REQ_UPGRADE, line_coarse);
      expect_with_data(13, line_coarse, 1'b1, "Upgrade from an agent named only by a coarse group bit");
      for (int agent = 12; agent <= 17; agent++) begin
        if (agent != 13) expect_state(agent, line_coarse, ST_I);
      end
    end else begin
      $display("INFO: the Small build has a precise sharer vector, so the coarse-cover Upgrade case does not apply");
    end

    env.flush_and_check();
  endtask

  // An owner whose sharers went coarse evicts while another reader's snoop crosses the eviction. When the snoop
  // takes the data from the eviction buffer, the entry drops the owner but the group bit of a sharer in the same
  // group still covers it, and the late EvictDirty must be answered without asking for data.
  task automatic evict_coarse_late();
    int crossings = 0;
    line_t line;
    if (!IsLarge) begin
      $display("INFO: the Small build has a precise sharer vector, so the coarse-cover eviction case does not apply");
      return;
    end
    start();

    for (int round = 0; round < 16; round++) begin
      int owner = 4 * (round % 8);
      int neighbour = owner + 1;
      int reader = 52 + round % 4;
      int writer = 56 + round % 4;
      int last_reader = 60 + round % 4;
      int spacing = round % 8;
      bit write_ahead = round >= 8;
      line = make_line(700 + round, 400 + round);

      // Dirty owner with six sharers, one of them in the owner's group
      make_dirty(owner, line);
      request(neighbour, REQ_READ_SHARED, line);
      for (int idx = 0; idx < 5; idx++) request(32 + 4 * idx + round % 4, REQ_READ_SHARED, line);
      expect_state(owner, line, ST_O);

      // Crossing
      env.agents[owner].buffer_snoops = 0;
      env.agents[owner].buffer_dbids = 0;
      void'(env.agents[reader].read_shared(line));
      if (write_ahead) begin
        env.cycles(spacing / 2);
        void'(env.agents[writer].read_unique(line));
      end
      env.cycles(spacing);
      if (!env.agents[owner].evict(line)) tb_fail("owner could not evict");
      env.wait_agent(owner);
      env.wait_agent(reader);
      if (write_ahead) begin
        env.wait_agent(writer);
        void'(env.agents[writer].store(line));
        expect_state(writer, line, ST_M);
      end
      expect_state(owner, line, ST_I);
      if (env.agents[owner].buffer_snoops != 0) begin
        crossings++;
        expect_true(env.agents[owner].buffer_dbids == 0,
                    $sformatf("late EvictDirty of agent %0d line 0x%0h was asked for data after a snoop took it",
                              owner, line));
      end

      // The next reader sees the newest value
      request(last_reader, REQ_READ_SHARED, line);
    end

    $display("INFO: %0d of 16 rounds crossed a snoop with the pending eviction", crossings);
    expect_true(crossings > 0, "no round produced a snoop crossing an eviction");
    env.flush_and_check();
  endtask

  // READ ONCE, CLEAN SHARED, CLEAN INVALID
  task automatic read_once_clean();
    line_t line_miss = make_line(41, 110);
    line_t line_m = make_line(41, 111);
    line_t line_o = make_line(41, 112);
    line_t line_cs = make_line(41, 113);
    line_t line_ci = make_line(41, 114);
    start();

    // ReadOnce on a miss leaves no entry, so the next reader gets E
    do_request(0, REQ_READ_ONCE, line_miss);
    expect_grant(0, line_miss, ST_I, 1'b0);
    expect_state(0, line_miss, ST_I);
    request(1, REQ_READ_SHARED, line_miss);
    expect_grant(1, line_miss, ST_E, 1'b0);

    // ReadOnce over an owner
    make_dirty(2, line_m);
    do_request(3, REQ_READ_ONCE, line_m);
    expect_grant(3, line_m, ST_I, 1'b0);
    expect_state(2, line_m, ST_E);
    make_dirty(4, line_o);
    request(5, REQ_READ_SHARED, line_o);
    do_request(6, REQ_READ_ONCE, line_o);
    expect_state(4, line_o, ST_S);
    expect_state(5, line_o, ST_S);

    // CleanShared
    make_dirty(7, line_cs);
    do_request(8, REQ_CLEAN_SHARED, line_cs);
    expect_state(7, line_cs, ST_E);
    request(7, REQ_EVICT_CLEAN, line_cs);
    request(9, REQ_READ_SHARED, line_cs);
    expect_grant(9, line_cs, ST_E, 1'b0);

    // CleanInvalid
    make_dirty(10, line_ci);
    request(11, REQ_READ_SHARED, line_ci);
    do_request(12, REQ_CLEAN_INVALID, line_ci);
    expect_state(10, line_ci, ST_I);
    expect_state(11, line_ci, ST_I);
    request(13, REQ_READ_SHARED, line_ci);
    expect_grant(13, line_ci, ST_E, 1'b0);

    // Both on a miss
    do_request(14, REQ_CLEAN_SHARED, make_line(42, 115));
    do_request(14, REQ_CLEAN_INVALID, make_line(42, 116));

    // Chained ReadOnce and CleanShared
    for (int round = 0; round < 4; round++) begin
      line_t line = make_line(43 + round, 117 + round);
      void'(env.agents[15].read_shared(line));
      env.cycles(2);
      void'(env.agents[16].read_unique(line));
      env.cycles(2);
      if (round[0]) void'(env.agents[17].clean_shared(line));
      else void'(env.agents[17].read_once(line));
      env.wait_agent(15);
      env.wait_agent(16);
      env.wait_agent(17);
      expect_state(16, line, ST_E);
      request(18, REQ_READ_SHARED, line);
    end

    env.flush_and_check();
  endtask

  // WRITE UNIQUE
  task automatic write_unique();
    line_t line_miss = make_line(51, 120);
    line_t line_held = make_line(51, 121);
    line_t line_ptl = make_line(51, 122);
    line_t line_sc = make_line(51, 123);
    line_t line;
    line_be_t be;
    start();

    // Full lines
    do_write(0, line_miss, 1'b1, pattern(1), '1);
    request(1, REQ_READ_SHARED, line_miss);
    make_dirty(2, line_held);
    request(3, REQ_READ_SHARED, line_held);
    do_write(4, line_held, 1'b1, pattern(2), '1);
    expect_state(2, line_held, ST_I);
    expect_state(3, line_held, ST_I);
    request(5, REQ_READ_SHARED, line_held);

    // Partial line on a miss
    be = 64'h00ff_0f0f_f000_0001;
    do_write(6, line_ptl, 1'b0, pattern(3), be);
    request(7, REQ_READ_SHARED, line_ptl);

    // Partial line over clean sharers
    request(8, REQ_READ_SHARED, line_sc);
    request(9, REQ_READ_SHARED, line_sc);
    do_write(10, line_sc, 1'b0, pattern(4), ~be);
    request(11, REQ_READ_SHARED, line_sc);

    // Partial lines over a slow dirty owner
    for (int round = 0; round < 12; round++) begin
      int owner = (16 + round % 8) % int'(knobs.agents);
      int writer = (24 + round % 8) % int'(knobs.agents);
      line = make_line(60 + round, 130 + round);
      make_dirty(owner, line);
      env.agents[owner].snoop_delay = 50 + 40 * round;
      be = {fb_rand::next(), fb_rand::next()};
      do_write(writer, line, 1'b0, pattern(10 + round), be);
      env.agents[owner].snoop_delay = 0;
      expect_state(owner, line, ST_I);
      request(32 % int'(knobs.agents) + round % 8, REQ_READ_SHARED, line);
    end

    env.flush_and_check();
  endtask

  // EXCLUSIVES
  task automatic excl();
    line_t line;
    line_be_t be;
    start();

    // Success and a losing pair
    line = make_line(71, 140);
    do_request(0, REQ_READ_EXCL, line);
    expect_grant(0, line, ST_S, 1'b0);
    do_request(0, REQ_STORE_EXCL, line);
    expect_true(env.agents[0].excl_ok == 1, "StoreExcl after ReadExcl did not succeed");
    expect_state(0, line, ST_M);

    line = make_line(71, 141);
    do_request(1, REQ_READ_EXCL, line);
    do_request(2, REQ_READ_EXCL, line);
    do_request(1, REQ_STORE_EXCL, line);
    do_request(2, REQ_STORE_EXCL, line);
    expect_true(env.agents[1].excl_ok == 1 && env.agents[2].excl_fail == 1,
                "two StoreExcl on one line did not give one success and one failure");

    // Clearing requests of other agents
    for (int kind = 0; kind < 6; kind++) begin
      int holder = 3;
      int other = 4 + kind;
      int fails_before = env.agents[holder].excl_fail;
      line = make_line(72 + kind, 142 + kind);
      if (kind == 5) begin
        do_request(holder, REQ_READ_EXCL, line);
        request(holder, REQ_EVICT_CLEAN, line);
      end else if (kind == 4) begin
        do_request(holder, REQ_READ_EXCL, line);
        request(other, REQ_READ_SHARED, line);
      end else begin
        do_request(holder, REQ_READ_EXCL, line);
      end
      case (kind)
        0: do_write(other, line, 1'b1, pattern(20), '1);
        1: do_write(other, line, 1'b0, pattern(21), 64'hffff_0000_0000_ffff);
        2: do_atomic(other, line, ATOMIC_ADD, 1'b1, 8, 64'd5);
        3: request(other, REQ_READ_UNIQUE, line);
        4: request(other, REQ_UPGRADE, line);
        default: begin
          request(other, REQ_READ_SHARED, line);
          expect_grant(other, line, ST_E, 1'b0);
        end
      endcase
      do_request(holder, REQ_STORE_EXCL, line);
      expect_true(env.agents[holder].excl_fail == fails_before + 1,
                  $sformatf("StoreExcl succeeded after a clearing request of kind %0d by another agent", kind));
    end

    // CleanInvalid changes no monitor, so the store succeeds with data
    line = make_line(80, 150);
    do_request(12, REQ_READ_EXCL, line);
    do_request(13, REQ_CLEAN_INVALID, line);
    expect_state(12, line, ST_I);
    do_request(12, REQ_STORE_EXCL, line);
    expect_true(env.agents[12].excl_ok == 1, "StoreExcl failed after a CleanInvalid by another agent");
    expect_with_data(12, line, 1'b1, "StoreExcl of an agent that lost its copy");

    env.flush_and_check();
  endtask

  // FAR ATOMICS
  task automatic atomic_ops();
    line_t line;
    int size;
    int offset;
    int owner;
    int requester;
    bit [63:0] operand;
    bit [63:0] value;
    int half = int'(knobs.agents) / 2;
    start();

    for (int op = 0; op < 7; op++) begin
      for (int dword = 0; dword < 2; dword++) begin
        for (int variant = 0; variant < 4; variant++) begin
          size = dword ? 8 : 4;
          offset = (variant * 24 + op * 8) % 64;
          offset = offset - offset % (op == ATOMIC_CAS ? 2 * size : size);
          requester = (op * 8 + dword * 4 + variant) % half;
          owner = half + requester % 16;
          line = make_line(200 + op * 8 + dword * 4 + variant, 160 + op);

          // Where the old line is
          case (variant)
            1: make_dirty(owner, line);
            2: request(owner, REQ_READ_SHARED, line);
            3: make_dirty(requester, line);
            default: ;
          endcase

          // A swap first gives a known value, so compare-swap and min and max see both outcomes
          value = {16'h8000 >> variant, 16'h1234, 32'h8765_4321 ^ (32'(op) << 8)};
          do_atomic(requester, line, ATOMIC_SWAP, dword[0], offset, value);
          operand = variant[0] ? value : ~value;
          if (op == ATOMIC_CAS) do_atomic(requester, line, ATOMIC_CAS, dword[0], offset, operand, 64'h0bad_cafe_dead_beef);
          else do_atomic(requester, line, atomic_op_e'(op), dword[0], offset, operand);
          expect_state(requester, line, ST_I);
          expect_state(owner, line, ST_I);
          request((requester + 1) % half, REQ_READ_SHARED, line);
        end
      end
    end
    expect_true(env.agents[0].atomics + env.agents[1].atomics != 0, "no atomic result came back");

    // Misaligned operands
    clear_errors();
    line = make_line(300, 170);
    void'(env.agents[1].atomic(line, ATOMIC_ADD, 1'b1, 4, 64'd1));
    env.wait_agent(1);
    expect_true(env.agents[1].errors == 1, "misaligned 64-bit atomic was not refused");
    void'(env.agents[1].atomic(line, ATOMIC_CAS, 1'b0, 4, 64'd1, 64'd2));
    env.wait_agent(1);
    expect_true(env.agents[1].errors == 2, "compare-swap aligned only to its operand size was not refused");
    expect_error(ErrReqMalformed, "misaligned atomic", 1);

    env.flush_and_check();
  endtask

  // A requester that holds the line dirty must have its data used
  task automatic dirty_requester();
    line_t line;
    start();

    for (int round = 0; round < 8; round++) begin
      line = make_line(400 + round, 180 + round);
      make_dirty(round, line);
      case (round % 4)
        0: do_atomic(round, line, ATOMIC_ADD, round[1], 16, 64'h1_0000_0001);
        1: do_request(round, REQ_CLEAN_INVALID, line);
        2: begin
          do_request(round, REQ_READ_EXCL, line);
          expect_grant(round, line, ST_S, 1'b0);
        end
        default: begin
          request(round + 8, REQ_READ_SHARED, line);
          expect_state(round, line, ST_O);
          do_atomic(round, line, ATOMIC_UMAX, 1'b1, 0, 64'hffff_ffff_ffff_fff0);
        end
      endcase
      request(round + 16, REQ_READ_SHARED, line);
    end

    env.flush_and_check();
  endtask

  // MIGRATORY
  task automatic build_counter(int first, int second, line_t line);
    make_dirty(first, line);
    request(second, REQ_READ_SHARED, line);
    expect_state(first, line, ST_O);
    request(second, REQ_UPGRADE, line);
    expect_state(second, line, ST_M);
  endtask

  task automatic mig_grant();
    line_t line = make_line(500, 190);
    logic [ApbDataW-1:0] grants_before;
    logic [ApbDataW-1:0] decays_before;
    logic [ApbDataW-1:0] grants_after;
    logic [ApbDataW-1:0] decays_after;
    int crossings = 0;
    start();

    set_control(1'b1, 1);
    commit_and_wait(100, "migratory mode on");
    reg_read(RegPerf0 + 4 * PerfMigGrant, grants_before);
    reg_read(RegPerf0 + 4 * PerfMigDecay, decays_before);

    // Counter reaches threshold 1
    build_counter(0, 1, line);
    request(2, REQ_READ_SHARED, line);
    expect_grant(2, line, ST_E, 1'b1);
    expect_state(1, line, ST_I);
    expect_true(env.fabric.snoops[SNP_UNIQUE_FWD_CLEAN] == 1, "migratory grant did not use SnpUniqueFwdClean");

    // The grantee stays clean, so the next grant decays the counter and the one after is shared
    request(3, REQ_READ_SHARED, line);
    expect_grant(3, line, ST_E, 1'b1);
    request(4, REQ_READ_SHARED, line);
    expect_grant(4, line, ST_S, 1'b1);
    reg_read(RegPerf0 + 4 * PerfMigGrant, grants_after);
    reg_read(RegPerf0 + 4 * PerfMigDecay, decays_after);
    expect_true(grants_after - grants_before == 2, $sformatf("MIG_GRANT counted %0d grants, expected 2",
                                                             grants_after - grants_before));
    expect_true(decays_after - decays_before == 1, $sformatf("MIG_DECAY counted %0d decays, expected 1",
                                                             decays_after - decays_before));

    // Migratory grant racing the writeback
    for (int round = 0; round < 16; round++) begin
      int first = 8 + round % 8;
      int owner = 16 + round % 8;
      int reader = 24 + round % 8;
      line = make_line(510 + round, 200 + round);
      build_counter(first, owner, line);
      void'(env.agents[reader].read_shared(line));
      env.cycles(round % 8);
      if (!env.agents[owner].evict(line)) tb_fail("owner could not evict");
      env.wait_agent(owner);
      env.wait_agent(reader);
      if (env.agents[owner].buffer_snoops != 0) crossings++;
      env.agents[owner].buffer_snoops = 0;
      expect_state(reader, line, ST_E);
      expect_state(owner, line, ST_I);
    end
    $display("INFO: %0d of 16 rounds crossed the migratory snoop with the pending eviction", crossings);
    expect_true(crossings > 0, "no round crossed a migratory snoop with the owner's eviction");

    env.flush_and_check();
  endtask

  // Lock handoff
  task automatic acquire(int agent, line_t line);
    if (!env.agents[agent].holds(line)) request(agent, REQ_READ_SHARED, line);
    if (env.agents[agent].state_of(line) inside {ST_S, ST_O}) request(agent, REQ_UPGRADE, line);
    void'(env.agents[agent].store(line));
    void'(env.agents[agent].store(line));
    expect_state(agent, line, ST_M);
  endtask

  task automatic handoff_run(line_t line, int unsigned warmup, int unsigned count, output real per_handoff);
    int unsigned start_count;
    for (int idx = 0; idx < int'(warmup + count); idx++) begin
      if (idx == int'(warmup)) start_count = total_messages();
      acquire(idx % 8, line);
    end
    env.wait_quiet(20);
    per_handoff = real'(total_messages() - start_count) / real'(count);
  endtask

  task automatic mig_lock_handoff();
    real off_rate;
    real on_rate;
    real cut;
    start();

    set_control(1'b0, 2);
    commit_and_wait(100, "migratory mode off");
    handoff_run(make_line(600, 210), 16, 64, off_rate);
    set_control(1'b1, 2);
    commit_and_wait(100, "migratory mode on");
    handoff_run(make_line(601, 211), 16, 64, on_rate);

    cut = 100.0 * (off_rate - on_rate) / off_rate;
    $display("INFO: coherence messages per handoff %0.2f with the detector off, %0.2f with it on", off_rate, on_rate);
    $display("FIGURE mig_handoff_cut_pct %0.1f", cut);
    env.flush_and_check();
    expect_true(cut >= 30.0, $sformatf("detector cuts messages per handoff by %0.1f%%, below the 30%% target", cut));
  endtask

  // Read-mostly lines with rare writes, and a lock whose waiters spin on it. The step list is drawn before the run,
  // so both runs see the same steps whatever the timing.
  typedef struct {
    int agent;
    int line_idx;
    int roll;
    int holder;
  } step_t;

  function void draw_steps(int unsigned steps, ref step_t script[$]);
    step_t item;
    int holder = 0;
    script.delete();
    for (int step = 0; step < int'(steps); step++) begin
      if (step % 40 == 39) holder = (holder + 1 + int'(fb_rand::below(7))) % 8;
      item.agent = 8 + int'(fb_rand::below(8));
      item.line_idx = int'(fb_rand::below(12));
      item.roll = int'(fb_rand::below(100));
      item.holder = holder;
      script.push_back(item);
    end
  endfunction

  task automatic read_mostly_run(int unsigned base, ref step_t script[$], output int unsigned messages);
    int unsigned start_count = total_messages();
    line_t lock = make_line(base, 220);
    line_t line;
    int agent;
    foreach (script[step]) begin
      agent = script[step].agent;
      line = make_line(base + 1 + script[step].line_idx, 221 + script[step].line_idx % 4);
      if (step % 40 == 39) begin
        acquire(script[step].holder, lock);
      end else if (step % 5 == 0) begin
        // Waiters that lost their copy read the lock again
        for (int waiter = 0; waiter < 8; waiter++) begin
          if (waiter != script[step].holder && !env.agents[waiter].holds(lock)) request(waiter, REQ_READ_SHARED, lock);
        end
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
    foreach (env.agents[idx]) env.agents[idx].flush_some();
    env.wait_quiet(20);
  endtask

  task automatic mig_read_mostly();
    int unsigned off_messages;
    int unsigned on_messages;
    real added;
    step_t script[$];
    logic [ApbDataW-1:0] grants;
    logic [ApbDataW-1:0] decays;
    start();

    draw_steps(800, script);
    set_control(1'b0, 2);
    commit_and_wait(100, "migratory mode off");
    read_mostly_run(700, script, off_messages);
    set_control(1'b1, 2);
    commit_and_wait(100, "migratory mode on");
    reg_write(RegPerf0 + 4 * PerfMigGrant, 0);
    reg_write(RegPerf0 + 4 * PerfMigDecay, 0);
    read_mostly_run(720, script, on_messages);
    reg_read(RegPerf0 + 4 * PerfMigGrant, grants);
    reg_read(RegPerf0 + 4 * PerfMigDecay, decays);
    $display("INFO: %0d migratory grants and %0d decays with the detector on", grants, decays);

    added = 100.0 * (real'(on_messages) - real'(off_messages)) / real'(off_messages);
    $display("INFO: read-mostly workload sent %0d messages with the detector off and %0d with it on", off_messages,
             on_messages);
    $display("FIGURE mig_read_mostly_added_pct %0.2f", added);
    env.flush_and_check();
    expect_true(added <= 2.0, $sformatf("detector adds %0.1f%% messages on the read-mostly workload, above 2%%", added));
  endtask

  // RANDOM TRAFFIC OF EVERY REQUEST TYPE
  task automatic all_random();
    start();
    start_random(knobs.ops);
    for (int agent = 0; agent < int'(knobs.agents); agent++) env.agents[agent].mode = fb_agent::MODE_MIXED;
    while (!random_done()) env.cycles(100);
    env.flush_and_check();
    env.report();
  endtask
endclass
