// LINK PORT OF THE TESTS
// Link snoops sent through the remote home model of the bench, their answers, and the write-back data that the
// slice sends after RSP_COMP_DBID
typedef struct {
  bit seen;
  bit with_data;  // DAT_SNP_RESP_DATA, else a response flit
  rsp_op_e rsp_op;
  line_state_e state;
  line_state_e fwd_state;
  line_data_t data;
  bit forwarded;  // DAT_COMP_DATA on LDAT out for the snoop's slot
  agent_t fwd_tgt;
  txn_t fwd_txn;
  agent_t asked_tgt;  // fwd_agent and fwd_txn_id of the LSNP flit
  txn_t asked_txn;
  line_state_e fwd_granted;
  line_data_t fwd_data;
  longint unsigned cycle;
} lsnp_answer_t;

class fb_lsnp_port;
  fb_env env;
  virtual fb_tb_if vif;
  fb_home_op snoops[$];
  longint unsigned done_at[$];
  line_t dbid_line[int];  // line of each slot that sent RSP_COMP_DBID on LRSP in
  bit [1:0] wb_flits[int];
  line_data_t wb_part[int];
  line_be_t wb_be_part[int];
  line_data_t wb_data[line_t];  // last DAT_EVICT_DATA message of the line on LDAT out
  line_be_t wb_be[line_t];
  agent_t fwd_seen_tgt[int];  // by snoop handle
  txn_t fwd_seen_txn[int];

  function new(fb_env env);
    this.env = env;
    this.vif = env.vif;
  endfunction

  task automatic watch();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        step();
      end
    join_none
  endtask

  function void step();
    int slot;
    if (vif.lrsp_in_valid && vif.lrsp_in_flit.opcode == RSP_COMP_DBID) begin
      slot = int'(vif.lrsp_in_flit.slot);
      if (env.remote.by_slot.exists(slot)) begin
        dbid_line[slot] = env.remote.by_slot[slot].line;
        wb_flits[slot] = '0;
      end
    end
    if (vif.ldat_out_valid) begin
      fb_dat_flit_t dat = vif.ldat_out_flit;
      slot = int'(dat.slot);
      if (dat.opcode == DAT_EVICT_DATA && dbid_line.exists(slot)) begin
        wb_part[slot][dat.flit_idx*DataW+:DataW] = dat.data;
        wb_be_part[slot][dat.flit_idx*BeW+:BeW] = dat.be;
        wb_flits[slot][dat.flit_idx] = 1'b1;
        if (wb_flits[slot] == 2'b11) begin
          wb_data[dbid_line[slot]] = wb_part[slot];
          wb_be[dbid_line[slot]] = wb_be_part[slot];
          dbid_line.delete(slot);
        end
      end
      if (dat.opcode == DAT_COMP_DATA) begin
        foreach (snoops[idx]) begin
          if (snoops[idx].slot == slot && snoops[idx].step == fb_home_op::STEP_SNOOP) begin
            fwd_seen_tgt[idx] = dat.tgt;
            fwd_seen_txn[idx] = dat.txn_id;
          end
        end
      end
    end
    foreach (snoops[idx]) begin
      if (done_at[idx] == 0 && env.remote.snoop_complete(snoops[idx])) done_at[idx] = now;
    end
  endfunction

  // The remote agent operation that stands behind a snoop opcode
  static function int agent_op(snp_op_e op);
    case (op)
      SNP_SHARED, SNP_SHARED_FWD: return fb_remote_home::RaReadShared;
      SNP_CLEAN_SHARED: return fb_remote_home::RaCleanShared;
      SNP_CLEAN_INVALID: return fb_remote_home::RaCleanInvalid;
      SNP_STASH_SHARED, SNP_STASH_UNIQUE: return fb_remote_home::RaStash;
      default: return fb_remote_home::RaReadUnique;
    endcase
  endfunction

  // One LSNP flit at once, outside the remote home's line order, so that a test can cross it with anything
  function int snoop(snp_op_e op, line_t line, int remote_op = -1);
    fb_home_op home_op = new();
    home_op.from_link = 1'b0;
    home_op.ra_op = remote_op < 0 ? agent_op(op) : remote_op;
    home_op.forced_snoop = int'(op);
    home_op.line = line;
    home_op.arrived = now;
    home_op.due = now;
    env.remote.ra_open++;
    env.remote.send_snoop(home_op, op);
    snoops.push_back(home_op);
    done_at.push_back(0);
    return snoops.size() - 1;
  endfunction

  // The answer of a link snoop, once complete with its forward
  function bit answer(int handle, output lsnp_answer_t found);
    fb_home_op op = snoops[handle];
    found.seen = 1'b0;
    found.rsp_op = RSP_SNP_RESP;
    found.state = ST_I;
    found.fwd_state = ST_I;
    found.fwd_granted = ST_I;
    if (done_at[handle] == 0) return 1'b0;
    found.seen = 1'b1;
    found.with_data = op.dat_flits == 2'b11;
    found.rsp_op = op.rsp.opcode;
    found.state = found.with_data ? op.dat_kept : op.rsp.state;
    found.fwd_state = found.with_data ? op.dat_fwd : op.rsp.fwd_state;
    found.data = op.dat_data;
    found.forwarded = op.fwd_flits == 2'b11;
    found.fwd_tgt = fwd_seen_tgt.exists(handle) ? fwd_seen_tgt[handle] : '0;
    found.fwd_txn = fwd_seen_txn.exists(handle) ? fwd_seen_txn[handle] : '0;
    found.asked_tgt = op.fwd_agent;
    found.asked_txn = op.fwd_txn;
    found.fwd_granted = op.fwd_state;
    found.fwd_data = op.fwd_data;
    found.cycle = done_at[handle];
    return 1'b1;
  endfunction

  function void hold(bit on);
    env.remote.hold_answers = on;
  endfunction

  // State of the grants to link ReadShared requests, S or E, while no remote agent holds the line
  function void read_grant(line_state_e granted);
    env.knobs.link_grant_e_pct = granted == ST_E ? 100 : 0;
  endfunction

  function bit writeback_data(line_t line, output line_data_t value, output line_be_t be);
    value = wb_data.exists(line) ? wb_data[line] : '0;
    be = wb_be.exists(line) ? wb_be[line] : '0;
    return wb_data.exists(line);
  endfunction

  function int mark();
    return env.remote.lreq_seen.size();
  endfunction

  function int requests_after(int first, line_t line, ref fb_req_flit_t found[$]);
    found.delete();
    for (int idx = first; idx < env.remote.lreq_seen.size(); idx++) begin
      if (paddr_line(env.remote.lreq_seen[idx].addr) == line) found.push_back(env.remote.lreq_seen[idx]);
    end
    return found.size();
  endfunction

  function int unsigned snoops_sent();
    return env.remote.lsnp_count.sum();
  endfunction
endclass

class fb_tests_lsnp extends fb_tests_map;
  // REGISTERS OF MAP VERSION 4
  localparam logic [ApbDataW-1:0] IdVersion4 = 32'h4642_0004;
  localparam logic [ApbAddrW-1:0] RegPerfLink = 12'h158;  // PERF22
  localparam int unsigned LinkCounters = 9;  // PERF22 to PERF30
  localparam int unsigned StRejectCauseReserve = 10;
  localparam int unsigned IrqCommitRejected = 2;
  localparam int unsigned LinkLocked = 0;
  localparam int unsigned LinkReady = 1;
  localparam int unsigned LinkRemoteReady = 2;

  localparam int unsigned ErrLinkMap = 12;
  localparam int unsigned ErrLinkUnexpected = 13;

  // Settings of the tests, valid in both builds
  localparam int unsigned LinkAgentId = 11;
  localparam int unsigned GatewayId = 9;
  localparam longint unsigned RemoteUnit = 64'h5C0;  // range 0, 16 MiB
  localparam longint unsigned RemoteUnits = 16;
  localparam longint unsigned LocalUnit = 64'h7A0;
  localparam int unsigned SnoopBound = 4000;  // cycles for a link snoop answer

  // Agents of the tests, valid in both builds
  int holder = 1;
  int sharer = 2;
  int prober = 3;
  int second_prober = 4;

  typedef enum int {
    EntryMiss,
    EntrySc,
    EntryScu,
    EntrySd,
    EntryUxClean,
    EntryUxDirty
  } entry_kind_e;

  typedef enum int {
    SocketI,
    SocketS,
    SocketUnique
  } socket_e;

  typedef enum int {
    LocalNone,
    LocalOwner,  // the owner pointer only
    LocalEvery  // every holder
  } local_targets_e;

  // One row of the link snoop table for one entry
  typedef struct {
    local_targets_e targets;
    snp_op_e local_op;
    bit with_data;
    rsp_op_e rsp_op;  // when no data
    line_state_e kept;
    bit check_fwd_state;
    line_state_e fwd_state;
    bit forward;
    line_state_e forward_state;
    socket_e socket_after;
    line_state_e holder_after;
    line_state_e sharer_after;
    bit logged;  // LINK_UNEXPECTED
  } lsnp_row_t;

  typedef struct {
    snp_op_e op;
    agent_t tgt;
    longint unsigned cycle;
  } local_snoop_t;

  fb_lsnp_port link;
  local_snoop_t local_snoops[line_t][$];

  function new(fb_env env);
    super.new(env);
    link = new(env);
  endfunction

  task automatic run_lsnp(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    if (name.len() > 3 && name.substr(name.len() - 3, name.len() - 1) == "_bp") name = name.substr(0, name.len() - 4);
    watch();
    watch_snoops();
    link.watch();
    case (name)
      "top_lsnp_cfg": cfg();
      "top_lsnp_table_miss": snoop_table(EntryMiss);
      "top_lsnp_table_sc": snoop_table(EntrySc);
      "top_lsnp_table_scu": snoop_table(EntryScu);
      "top_lsnp_table_sd": snoop_table(EntrySd);
      "top_lsnp_table_ux_clean": snoop_table(EntryUxClean);
      "top_lsnp_table_ux_dirty": snoop_table(EntryUxDirty);
      "top_lsnp_monitor": monitor();
      "top_lsnp_pass_upgrade": pass_upgrade();
      "top_lsnp_pass_evict": pass_evict();
      "top_lsnp_pass_wclean": pass_wclean();
      "top_lsnp_wait_local": wait_local();
      "top_lsnp_order": order();
      "top_lsnp_local_line": local_line();
      "top_lsnp_offline": offline();
      "top_lsnp_pass_victim": pass_victim();
      "top_lsnp_ecc": ecc();
      "top_lsnp_ecc_waiting": ecc_waiting();
      "top_lsnp_counters": counters();
      "top_lsnp_gateway_reserve": gateway_reserve();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // LOCAL SNOOPS BY LINE
  task automatic watch_snoops();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.snp_valid) begin
          local_snoops[vif.snp_flit.line].push_back('{op: vif.snp_flit.opcode, tgt: vif.snp_flit.tgt, cycle: now});
        end
      end
    join_none
  endtask

  function int unsigned local_count(line_t line);
    return local_snoops.exists(line) ? local_snoops[line].size() : 0;
  endfunction

  // ADDRESSES
  function line_t remote_line(int unsigned index);
    return unit_line(RemoteUnit + index / 4096, 64'(index % 4096) * 3 + 1);
  endfunction

  function line_t local_line_at(int unsigned index);
    return unit_line(LocalUnit, 64'(index) * 5 + 2);
  endfunction

  function logic [ApbDataW-1:0] link_word(bit enable, int unsigned agent_id, int unsigned gateway,
                                          int unsigned reserve);
    return 32'(enable) | (32'(agent_id) << 8) | (32'(gateway) << 16) | (32'(reserve) << 24);
  endfunction

  function logic [ApbDataW-1:0] reserve_word(int unsigned total);
    int unsigned share[4];
    for (int idx = 0; idx < 4; idx++) share[idx] = total / 4 + (idx < int'(total % 4) ? 1 : 0);
    return {8'(share[3]), 8'(share[2]), 8'(share[1]), 8'(share[0])};
  endfunction

  // COMMITS
  // The model takes the map only from an accepted commit
  task automatic commit_link(bit want_accepted, string what, output logic [ApbDataW-1:0] status);
    longint unsigned cycles;
    if (want_accepted) fbm_map_commit();
    reg_write(RegCommit, 32'h1);
    reg_read(RegStatus, status);
    if (status[StRejected] == want_accepted) begin
      tb_fail($sformatf("%s: commit %s (STATUS 0x%08h)", what, want_accepted ? "rejected" : "accepted", status));
    end
    if (want_accepted) begin
      env.cycles(4);
      fbm_map_settle();
      wait_commit(400, what, cycles);
    end
  endtask

  task automatic expect_reject(logic [ApbDataW-1:0] link_value, logic [ApbDataW-1:0] reserve, bit reject_link,
                               bit reject_reserve, string what);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] active;
    reg_read(RegActLink, active);
    reg_write(RegIrqStatus, 32'h7);
    reg_write(RegCfgLink, link_value);
    reg_write(RegCfgReserve, reserve);
    commit_link(1'b0, what, status);
    expect_true(status[StRejectLink] == reject_link,
                $sformatf("%s: STATUS.REJECT_LINK %0b, expected %0b (STATUS 0x%08h)", what, status[StRejectLink],
                          reject_link, status));
    expect_true(status[StRejectCauseReserve] == reject_reserve,
                $sformatf("%s: STATUS.REJECT_CAUSE[10] %0b, expected %0b (STATUS 0x%08h)", what,
                          status[StRejectCauseReserve], reject_reserve, status));
    expect_reg(RegActLink, '1, active, {what, ": ACT_LINK after the rejected commit"});
    expect_reg(RegLinkStatus, 32'h1 << LinkLocked, '0, {what, ": LINK_STATUS.LOCKED after the rejected commit"});
    expect_reg(RegIrqStatus, 32'h1 << IrqCommitRejected, 32'h1 << IrqCommitRejected,
               {what, ": IRQ_STATUS.COMMIT_REJECTED"});
  endtask

  task automatic reset_slice();
    #3;
    vif.rst_n = 1'b0;
    env.cycles(20);
    vif.rst_n = 1'b1;
    start();
  endtask

  // Enables the link with range 0 remote, then waits until the remote home has every link credit
  task automatic enable_link(int unsigned reserve = 4, bit need_credits = 1'b1);
    logic [ApbDataW-1:0] status;
    longint unsigned limit;
    set_range(0, RemoteUnit, RemoteUnits, 1'b1);
    reg_write(RegCfgLink, link_word(1'b1, LinkAgentId, GatewayId, reserve));
    env.remote.link_id = agent_t'(LinkAgentId);
    fbm_link_enable(1);
    commit_link(1'b1, "link enable", status);
    env.remote.enabled = 1'b1;
    limit = now + 2000;
    while (need_credits && (env.remote.snp_credits < int'(NumSlots) || env.remote.rsp_credits < int'(RspInCredits) ||
                            env.remote.dat_credits < int'(DatInCredits))) begin
      if (now > limit) begin
        tb_fail($sformatf("link credits not returned within 2,000 cycles of the commit: LSNP %0d, LRSP in %0d, LDAT in %0d",
                          env.remote.snp_credits, env.remote.rsp_credits, env.remote.dat_credits));
      end
      env.cycles(1);
    end
    while (!env.remote.ready) env.cycles(1);
    env.cycles(2);
    expect_reg(RegLinkStatus, '1, 32'h7, "LINK_STATUS with the link enabled and both ends ready");
  endtask

  // ERROR LOG
  task automatic expect_link_code(int unsigned code, int agent, line_t line, string what);
    logic [ApbDataW-1:0] value;
    reg_read(RegErrStatus, value);
    if (!value[0]) tb_fail($sformatf("%s: no error logged (ERR_STATUS 0x%08h)", what, value));
    if (value[7:4] != 4'(code)) tb_fail($sformatf("%s: code %0d logged, expected %0d", what, value[7:4], code));
    if (value[1]) tb_fail($sformatf("%s: logged as fatal", what));
    if (agent >= 0 && value[15:8] != 8'(agent)) begin
      tb_fail($sformatf("%s: logged for agent %0d, expected %0d", what, value[15:8], agent));
    end
    expect_reg(RegErrLine0, '1, line[31:0], {what, ": ERR_LINE0"});
    expect_reg(RegErrLine1, '1, {22'h0, line[41:32]}, {what, ": ERR_LINE1"});
    expect_reg(RegIrqStatus, 32'h1, 32'h1, {what, ": IRQ_STATUS.ERROR"});
  endtask

  // CONFIGURATION
  task automatic cfg();
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] locked_link;
    int unsigned bad_reserves[4] = '{0, 1, 17, 31};
    int unsigned reserves[3] = '{2, 4, 16};
    bit err;
    start();

    // Version 4, counters and status after reset
    expect_reg(RegId, '1, IdVersion4, "ID");
    expect_reg(RegCfgLink, '1, LinkReset, "CFG_LINK after reset");
    expect_reg(RegLinkStatus, 32'h1 << LinkLocked, '0, "LINK_STATUS.LOCKED after reset");
    expect_reg(RegLinkStatus, 32'h1 << LinkReady, 32'h1 << LinkReady, "LINK_STATUS.READY after initialization");
    while (!env.remote.ready) env.cycles(1);
    env.cycles(2);
    expect_reg(RegLinkStatus, 32'h1 << LinkRemoteReady, 32'h1 << LinkRemoteReady, "LINK_STATUS.REMOTE_READY");
    for (int n = 0; n < int'(LinkCounters); n++) begin
      logic [ApbAddrW-1:0] addr = RegPerfLink + ApbAddrW'(4 * n);
      env.apb.read(addr, value, err);
      expect_true(!err, $sformatf("read of PERF%0d answered PSLVERR", 22 + n));
      expect_true(value == 0, $sformatf("PERF%0d reads 0x%08h after reset", 22 + n, value));
      env.apb.write(addr, 32'h1234_5678, err);
      expect_true(!err, $sformatf("write to PERF%0d answered PSLVERR", 22 + n));
      expect_reg(addr, '1, '0, $sformatf("PERF%0d after a write", 22 + n));
    end

    // ENABLE reads back as written before any commit
    reg_write(RegCfgLink, link_word(1'b1, LinkAgentId, GatewayId, 4));
    expect_reg(RegCfgLink, '1, link_word(1'b1, LinkAgentId, GatewayId, 4), "CFG_LINK with ENABLE written");
    expect_reg(RegActLink, '1, LinkReset, "ACT_LINK before a commit");

    // GW_RESERVE out of range
    set_range(0, RemoteUnit, RemoteUnits, 1'b1);
    foreach (bad_reserves[idx]) begin
      expect_reject(link_word(1'b1, LinkAgentId, GatewayId, bad_reserves[idx]), '0, 1'b1, 1'b0,
                    $sformatf("link enable with GW_RESERVE %0d", bad_reserves[idx]));
    end

    // An enabled range of size 0, also beside a good one
    set_range(2, 64'h123, 0, 1'b1);
    expect_reject(link_word(1'b1, LinkAgentId, GatewayId, 4), '0, 1'b1, 1'b0, "link enable with an empty range 2");
    set_range(0, RemoteUnit, 0, 1'b1);
    set_range(2, 64'h123, 0, 1'b0);
    expect_reject(link_word(1'b1, LinkAgentId, GatewayId, 4), '0, 1'b1, 1'b0, "link enable with an empty range 0");
    set_range(0, RemoteUnit, RemoteUnits, 1'b1);

    // With the link disabled neither check applies and the class reservations count alone
    reg_write(RegCfgLink, link_word(1'b0, LinkAgentId, GatewayId, 0));
    reg_write(RegCfgReserve, reserve_word(TrkEntries));
    commit_link(1'b1, "disabled link, GW_RESERVE 0 and every entry reserved", status);
    expect_true(status[StRejectLink] == 1'b0, "STATUS.REJECT_LINK left set by an accepted commit");
    reg_write(RegCfgReserve, '0);
    commit_link(1'b1, "reservations cleared", status);

    // Reservation sum with the four link-snoop entries and the gateway reserve, one entry too many
    foreach (reserves[idx]) begin
      expect_reject(link_word(1'b1, LinkAgentId, GatewayId, reserves[idx]),
                    reserve_word(TrkEntries - LinkSnoopEntries - reserves[idx] + 1), 1'b0, 1'b1,
                    $sformatf("link enable with GW_RESERVE %0d and one entry too many", reserves[idx]));
    end

    // The link is still disabled, so a remote line is refused as before
    reg_write(RegCfgReserve, '0);
    expect_refused(prober, REQ_READ_SHARED, remote_line(1), "remote line after the rejected enables");
    clear_errors();

    // Exactly at the limit: accepted and locked
    locked_link = link_word(1'b1, LinkAgentId, GatewayId, 2);
    reg_write(RegCfgLink, locked_link);
    reg_write(RegCfgReserve, reserve_word(TrkEntries - LinkSnoopEntries - 2));
    commit_link(1'b1, "link enable at the reservation limit", status);
    expect_reg(RegActLink, '1, locked_link, "ACT_LINK after the link enable");
    expect_reg(RegLinkStatus, 32'h1 << LinkLocked, 32'h1 << LinkLocked, "LINK_STATUS.LOCKED after the link enable");

    // Locked settings answer PSLVERR and keep their value
    env.apb.write(RegCfgLink, link_word(1'b0, 3, 4, 8), err);
    expect_true(err, "write to CFG_LINK while locked completed without PSLVERR");
    write_strobed(RegCfgLink, 32'h0, 4'b0001, err);
    expect_true(err, "byte write to CFG_LINK while locked completed without PSLVERR");
    expect_reg(RegCfgLink, '1, locked_link, "CFG_LINK after writes while locked");
    for (int range = 0; range < int'(NumMapRanges); range++) begin
      env.apb.write(base_reg(range), 32'h0000_0ABC, err);
      expect_true(err, $sformatf("write to CFG_MAP_BASE%0d while locked completed without PSLVERR", range));
      env.apb.write(size_reg(range), 32'h8000_0001, err);
      expect_true(err, $sformatf("write to CFG_MAP_SIZE%0d while locked completed without PSLVERR", range));
    end
    expect_reg(base_reg(0), '1, 32'(RemoteUnit), "CFG_MAP_BASE0 after writes while locked");
    expect_reg(size_reg(0), '1, 32'h8000_0000 | 32'(RemoteUnits), "CFG_MAP_SIZE0 after writes while locked");
    expect_reg(base_reg(2), '1, 32'h123, "CFG_MAP_BASE2 after writes while locked");
    expect_reg(size_reg(2), '1, '0, "CFG_MAP_SIZE2 after writes while locked");
    expect_reg(base_reg(5), '1, '0, "CFG_MAP_BASE5 after writes while locked");

    // The sum still counts while the link is enabled, and other shadow registers are written as usual
    reg_write(RegCfgReserve, reserve_word(TrkEntries - LinkSnoopEntries - 2 + 1));
    reg_write(RegIrqStatus, 32'h7);
    commit_link(1'b0, "reservations one entry too many with the link enabled", status);
    expect_true(status[StRejectCauseReserve] && !status[StRejectLink],
                $sformatf("reservations too large with the link enabled: STATUS 0x%08h", status));
    expect_reg(RegLinkStatus, 32'h1 << LinkLocked, 32'h1 << LinkLocked, "LINK_STATUS.LOCKED after a rejected commit");
    reg_write(RegCfgReserve, '0);
    commit_link(1'b1, "reservations cleared with the link enabled", status);
    expect_reg(RegActLink, '1, locked_link, "ACT_LINK after a later commit");

    // Gateway and local lines
    clear_errors();
    expect_true(send(GatewayId, REQ_READ_SHARED, remote_line(3)), "the gateway could not send ReadShared");
    env.wait_agent(GatewayId);
    expect_true(env.agents[GatewayId].errors == 1, "gateway request for a remote line was not refused");
    expect_link_code(ErrLinkMap, GatewayId, remote_line(3), "gateway request for a remote line");
    expect_true(snoops_on(remote_line(3)) == 0, "gateway request for a remote line snooped an agent");
    cover_hits[CovLinkMapRequest]++;
    clear_errors();
    expect_served(GatewayId, local_line_at(1), "gateway request for a local line");
    expect_served(prober, local_line_at(2), "local line with the link enabled");

    // Reset unlocks and restores every setting
    reset_slice();
    expect_reg(RegLinkStatus, 32'h1 << LinkLocked, '0, "LINK_STATUS.LOCKED after reset");
    expect_reg(RegCfgLink, '1, LinkReset, "CFG_LINK after reset");
    expect_reg(RegActLink, '1, LinkReset, "ACT_LINK after reset");
    expect_reg(size_reg(0), '1, '0, "CFG_MAP_SIZE0 after reset");
    set_range(0, RemoteUnit, RemoteUnits, 1'b1);
    expect_reg(size_reg(0), '1, 32'h8000_0000 | 32'(RemoteUnits), "CFG_MAP_SIZE0 written after reset");

    // The largest reserve at its limit
    locked_link = link_word(1'b1, LinkAgentId, GatewayId, 16);
    reg_write(RegCfgLink, locked_link);
    reg_write(RegCfgReserve, reserve_word(TrkEntries - LinkSnoopEntries - 16));
    commit_link(1'b1, "link enable with GW_RESERVE 16 at the reservation limit", status);
    expect_reg(RegLinkStatus, 32'h1 << LinkLocked, 32'h1 << LinkLocked, "LINK_STATUS.LOCKED with GW_RESERVE 16");
    expect_reg(RegActLink, '1, locked_link, "ACT_LINK with GW_RESERVE 16");
    reg_write(RegCfgReserve, '0);
    commit_link(1'b1, "reservations cleared", status);
    env.flush_and_check();
  endtask

  // LINK SNOOP TABLE
  // The expected answer of one link snoop on one entry kind. The entry holds the holder agent, and the sharer
  // agent where the kind has two holders.
  function line_state_e holder_before(entry_kind_e kind);
    case (kind)
      EntrySc, EntryScu: return ST_S;
      EntrySd: return ST_O;
      EntryUxClean: return ST_E;
      EntryUxDirty: return ST_M;
      default: return ST_I;
    endcase
  endfunction

  function line_state_e sharer_before(entry_kind_e kind);
    return kind inside {EntrySc, EntryScu, EntrySd} ? ST_S : ST_I;
  endfunction

  function lsnp_row_t empty_row();
    lsnp_row_t row;
    row.targets = LocalNone;
    row.local_op = SNP_SHARED;
    row.with_data = 1'b0;
    row.rsp_op = RSP_SNP_RESP;
    row.kept = ST_I;
    row.check_fwd_state = 1'b0;
    row.fwd_state = ST_I;
    row.forward = 1'b0;
    row.forward_state = ST_I;
    row.socket_after = SocketI;
    row.holder_after = ST_I;
    row.sharer_after = ST_I;
    row.logged = 1'b0;
    return row;
  endfunction

  function lsnp_row_t row_of(snp_op_e op, entry_kind_e kind);
    lsnp_row_t row;
    bit unique_socket = kind inside {EntryScu, EntrySd, EntryUxClean, EntryUxDirty};
    bit dirty = kind inside {EntrySd, EntryUxDirty};
    bit owner = kind inside {EntrySd, EntryUxClean, EntryUxDirty};
    line_state_e held = holder_before(kind);
    row = empty_row();
    row.targets = LocalNone;
    row.local_op = op;
    row.rsp_op = RSP_SNP_RESP;
    row.kept = ST_I;
    row.holder_after = held;
    row.sharer_after = sharer_before(kind);
    row.socket_after = kind == EntryMiss ? SocketI : (unique_socket ? SocketUnique : SocketS);
    if (op inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE}) begin
      row.rsp_op = RSP_STASH_DECLINE;
      row.logged = 1'b1;
      return row;
    end
    if (kind == EntryMiss) return row;

    case (op)
      SNP_SHARED, SNP_SHARED_FWD: begin
        row.kept = ST_S;
        row.socket_after = SocketS;
        if (owner) begin
          row.targets = LocalOwner;
          row.local_op = SNP_SHARED;
          row.holder_after = ST_S;
        end
        row.with_data = dirty;
        if (dirty && op == SNP_SHARED_FWD) begin
          row.forward = 1'b1;
          row.forward_state = ST_S;
          row.check_fwd_state = 1'b1;
          row.fwd_state = ST_S;
        end
      end
      SNP_CLEAN_SHARED: begin
        row.kept = unique_socket ? ST_E : ST_S;
        if (owner) begin
          row.targets = LocalOwner;
          row.holder_after = held == ST_M ? ST_E : (held == ST_O ? ST_S : held);
        end
        row.with_data = dirty;
      end
      default: begin
        row.socket_after = SocketI;
        row.targets = LocalEvery;
        row.local_op = op inside {SNP_UNIQUE, SNP_CLEAN_INVALID} ? op : SNP_UNIQUE;
        row.holder_after = ST_I;
        row.sharer_after = ST_I;
        if (dirty) begin
          case (op)
            SNP_UNIQUE_FWD: begin
              row.forward = 1'b1;
              row.forward_state = ST_M;
              row.rsp_op = RSP_SNP_RESP_FWDED;
              row.check_fwd_state = 1'b1;
              row.fwd_state = ST_M;
            end
            SNP_UNIQUE_FWD_CLEAN: begin
              row.with_data = 1'b1;
              row.forward = 1'b1;
              row.forward_state = ST_E;
              row.check_fwd_state = 1'b1;
              row.fwd_state = ST_E;
            end
            default: row.with_data = 1'b1;
          endcase
        end
      end
    endcase
    return row;
  endfunction

  // Builds the entry of a remote line through link-first requests
  task automatic build_entry(entry_kind_e kind, line_t line);
    case (kind)
      EntrySc: begin
        link.read_grant(ST_S);
        request(holder, REQ_READ_SHARED, line);
        request(sharer, REQ_READ_SHARED, line);
      end
      EntryScu: begin
        link.read_grant(ST_E);
        do_request(holder, REQ_READ_EXCL, line);
        request(sharer, REQ_READ_SHARED, line);
      end
      EntrySd: begin
        request(holder, REQ_READ_UNIQUE, line);
        request(sharer, REQ_READ_SHARED, line);
      end
      EntryUxClean: begin
        link.read_grant(ST_E);
        request(holder, REQ_READ_SHARED, line);
      end
      EntryUxDirty: request(holder, REQ_READ_UNIQUE, line);
      default: ;
    endcase
    expect_state(holder, line, holder_before(kind));
    expect_state(sharer, line, sharer_before(kind));
  endtask

  task automatic wait_answer(int slot, string what, output lsnp_answer_t found);
    longint unsigned limit = now + SnoopBound;
    while (!link.answer(slot, found)) begin
      if (now > limit) tb_fail($sformatf("%s: no answer to link snoop %0d in %0d cycles", what, slot,
                                         SnoopBound));
      env.cycles(1);
    end
  endtask

  // Sends one link snoop and checks its answer and the local snoops against the row
  task automatic check_snoop(snp_op_e op, line_t line, lsnp_row_t row, line_data_t dirty_value, string what);
    lsnp_answer_t found;
    int slot;
    int unsigned mark = local_count(line);
    bit [NumAgents-1:0] want_targets = '0;
    bit [NumAgents-1:0] seen_targets = '0;
    bit [NumAgents-1:0] holders = '0;

    for (int agent = 0; agent < int'(knobs.agents); agent++) holders[agent] = env.agents[agent].holds(line);
    slot = link.snoop(op, line);
    wait_answer(slot, what, found);
    env.cycles(10);

    // Answer on LRSP out or LDAT out
    expect_true(found.with_data == row.with_data,
                $sformatf("%s: answered %s, expected %s", what, found.with_data ? "with data" : "without data",
                          row.with_data ? "DAT_SNP_RESP_DATA" : row.rsp_op.name()));
    if (!row.with_data) begin
      expect_true(found.rsp_op == row.rsp_op, $sformatf("%s: answered %s, expected %s", what, found.rsp_op.name(),
                                                        row.rsp_op.name()));
    end else begin
      expect_true(found.data == dirty_value, $sformatf("%s: snoop data differs from the local dirty line", what));
    end
    if (row.rsp_op != RSP_STASH_DECLINE) begin
      expect_true(found.state == row.kept, $sformatf("%s: kept state %s, expected %s", what, found.state.name(),
                                                     row.kept.name()));
    end
    if (row.check_fwd_state) begin
      expect_true(found.fwd_state == row.fwd_state, $sformatf("%s: fwd_state %s, expected %s", what,
                                                              found.fwd_state.name(), row.fwd_state.name()));
    end

    // Forward to the remote requester
    expect_true(found.forwarded == row.forward, $sformatf("%s: %s, expected %s", what,
                                                          found.forwarded ? "forwarded" : "no forward",
                                                          row.forward ? "a forward" : "none"));
    if (row.forward && found.forwarded) begin
      expect_true(found.fwd_tgt == found.asked_tgt && found.fwd_txn == found.asked_txn,
                  $sformatf("%s: forward to agent %0d txn %0d, the snoop named %0d txn %0d", what, found.fwd_tgt,
                            found.fwd_txn, found.asked_tgt, found.asked_txn));
      expect_true(found.fwd_granted == row.forward_state,
                  $sformatf("%s: forward grants %s, expected %s", what, found.fwd_granted.name(),
                            row.forward_state.name()));
      expect_true(found.fwd_data == dirty_value, $sformatf("%s: forwarded data differs from the dirty line", what));
    end

    // Local snoops
    for (int idx = int'(mark); idx < int'(local_count(line)); idx++) begin
      local_snoop_t seen = local_snoops[line][idx];
      expect_true(seen.op == row.local_op, $sformatf("%s: local %s to agent %0d, expected %s", what, seen.op.name(),
                                                     seen.tgt, row.local_op.name()));
      expect_true(!seen_targets[seen.tgt], $sformatf("%s: agent %0d snooped twice", what, seen.tgt));
      seen_targets[seen.tgt] = 1'b1;
    end
    case (row.targets)
      LocalOwner: want_targets[holder] = 1'b1;
      LocalEvery: want_targets = holders;
      default: ;
    endcase
    expect_true(seen_targets == want_targets, $sformatf("%s: local snoops to 0x%0h, expected 0x%0h", what, seen_targets,
                                                        want_targets));
    if (row.logged) expect_error(ErrLinkUnexpected, {what, ": stash offer on LSNP"});
  endtask

  // The socket state seen through the next link request of a new requester
  task automatic probe_socket(line_t line, socket_e want, string what);
    fb_req_flit_t found[$];
    int mark = link.mark();
    case (want)
      SocketI: begin
        for (int agent = 0; agent < int'(knobs.agents); agent++) begin
          expect_true(!env.agents[agent].holds(line), $sformatf("%s: agent %0d holds the line with socket I", what,
                                                               agent));
        end
        request(prober, REQ_READ_SHARED, line);
        void'(link.requests_after(mark, line, found));
        expect_true(found.size() != 0 && found[0].opcode == REQ_READ_SHARED,
                    $sformatf("%s: ReadShared with socket I sent %s on LREQ", what,
                              found.size() == 0 ? "nothing" : found[0].opcode.name()));
      end
      SocketS: begin
        request(second_prober, REQ_READ_UNIQUE, line);
        void'(link.requests_after(mark, line, found));
        expect_true(found.size() != 0 && found[0].opcode == REQ_READ_UNIQUE,
                    $sformatf("%s: ReadUnique with socket S sent %s on LREQ", what,
                              found.size() == 0 ? "nothing" : found[0].opcode.name()));
      end
      default: begin
        request(second_prober, REQ_READ_UNIQUE, line);
        void'(link.requests_after(mark, line, found));
        foreach (found[idx]) begin
          expect_true(found[idx].opcode == REQ_READ_ONCE,
                      $sformatf("%s: ReadUnique with a unique socket sent %s on LREQ", what, found[idx].opcode.name()));
        end
      end
    endcase
  endtask

  task automatic snoop_table(entry_kind_e kind);
    snp_op_e ops[9] = '{SNP_SHARED, SNP_SHARED_FWD, SNP_CLEAN_SHARED, SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_UNIQUE_FWD,
                        SNP_UNIQUE_FWD_CLEAN, SNP_STASH_SHARED, SNP_STASH_UNIQUE};
    start();
    enable_link();
    foreach (ops[idx]) begin
      line_t line = remote_line(64 * int'(kind) + idx);
      lsnp_row_t row = row_of(ops[idx], kind);
      string what = $sformatf("%s on %s", ops[idx].name(), kind.name());
      line_data_t dirty_value;
      clear_errors();
      build_entry(kind, line);
      dirty_value = env.agents[holder].holds(line) ? env.agents[holder].data[line] : '0;
      check_snoop(ops[idx], line, row, dirty_value, what);
      expect_state(holder, line, row.holder_after);
      expect_state(sharer, line, row.sharer_after);
      probe_socket(line, row.socket_after, what);
    end
    env.flush_and_check();
  endtask


  // LINK REQUESTS
  task automatic wait_request(int mark, line_t line, req_op_e op, string what);
    fb_req_flit_t found[$];
    longint unsigned limit = now + SnoopBound;
    forever begin
      void'(link.requests_after(mark, line, found));
      foreach (found[idx]) begin
        if (found[idx].opcode == op) return;
      end
      if (now > limit) tb_fail($sformatf("%s: no %s on LREQ in %0d cycles", what, op.name(), SnoopBound));
      env.cycles(1);
    end
  endtask

  function int unsigned requests_of(int mark, line_t line, req_op_e op);
    fb_req_flit_t found[$];
    int unsigned count = 0;
    void'(link.requests_after(mark, line, found));
    foreach (found[idx]) count += found[idx].opcode == op && found[idx].allow_retry;
    return count;
  endfunction

  // MONITORS CLEARED WITH THE SOCKET
  task automatic monitor();
    snp_op_e ops[2] = '{SNP_UNIQUE, SNP_CLEAN_INVALID};
    start();
    enable_link();
    foreach (ops[idx]) begin
      line_t line = remote_line(500 + idx);
      string what = $sformatf("monitor after a link %s", ops[idx].name());
      int mark;
      int unsigned fails;
      link.read_grant(ST_S);
      do_request(holder, REQ_READ_EXCL, line);
      request(sharer, REQ_READ_SHARED, line);
      check_snoop(ops[idx], line, row_of(ops[idx], EntrySc), '0, what);

      // The StoreExcl finds its monitor cleared, fails at once and asks the remote home nothing
      mark = link.mark();
      fails = env.agents[holder].excl_fail;
      do_request(holder, REQ_STORE_EXCL, line);
      expect_true(env.agents[holder].excl_fail == fails + 1, {what, ": StoreExcl did not fail"});
      expect_true(requests_after_count(mark, line) == 0, {what, ": the failed StoreExcl sent a link request"});
      cover_hits[CovLinkMonitorCleared]++;
    end
    env.flush_and_check();
  endtask

  function int requests_after_count(int mark, line_t line);
    fb_req_flit_t found[$];
    return link.requests_after(mark, line, found);
  endfunction

  // PASSING A LINK-FIRST UPGRADE
  task automatic pass_upgrade();
    line_t line = remote_line(700);
    lsnp_answer_t found;
    int slot;
    int mark;
    int unsigned local_before;
    start();
    enable_link();
    link.read_grant(ST_S);
    request(holder, REQ_READ_SHARED, line);
    request(sharer, REQ_READ_SHARED, line);

    // The Upgrade waits for its link answer and has decided nothing
    link.hold(1'b1);
    mark = link.mark();
    local_before = local_count(line);
    expect_true(env.agents[holder].upgrade(line), "the holder could not send Upgrade");
    wait_request(mark, line, REQ_UPGRADE, "Upgrade in socket S");
    env.cycles(50);
    expect_true(local_count(line) == local_before, "a link-first Upgrade snooped a local agent");
    expect_true(env.agents[holder].busy(), "the Upgrade finished without its link answer");
    cover_hits[CovLinkFirst]++;

    // The link snoop passes it
    slot = link.snoop(SNP_UNIQUE, line);
    wait_answer(slot, "SNP_UNIQUE passing a link-first Upgrade", found);
    expect_true(!found.with_data && found.rsp_op == RSP_SNP_RESP && found.state == ST_I,
                $sformatf("SNP_UNIQUE passing an Upgrade answered %s %s", found.with_data ? "data" : found.rsp_op.name(),
                          found.state.name()));
    expect_true(env.agents[holder].busy(), "the Upgrade finished before the remote home answered it");
    expect_state(holder, line, ST_I);
    expect_state(sharer, line, ST_I);
    cover_hits[CovLinkPassLinkFirst]++;

    // The remote home answers with data, and the requester is served as a ReadUnique with it
    link.hold(1'b0);
    env.wait_agent(holder);
    expect_with_data(holder, line, 1'b1, "Upgrade passed by a link SNP_UNIQUE");
    expect_true(env.agents[holder].last_grant_state[line] inside {ST_E, ST_M},
                $sformatf("Upgrade passed by a link SNP_UNIQUE granted %s", env.agents[holder].last_grant_state[line].name()));
    expect_true(env.agents[holder].errors == 0, "Upgrade passed by a link SNP_UNIQUE got an error");
    expect_state(holder, line, ST_M);
    probe_socket(line, SocketUnique, "after the passed Upgrade");
    env.flush_and_check();
  endtask

  // PASSING A SOCKET EVICTION
  task automatic pass_evict();
    snp_op_e ops[4] = '{SNP_SHARED, SNP_SHARED_FWD, SNP_UNIQUE, SNP_UNIQUE_FWD_CLEAN};
    start();
    enable_link();
    for (int dirty = 0; dirty < 2; dirty++) begin
      foreach (ops[idx]) begin
        line_t line = remote_line(800 + 8 * dirty + idx);
        string what = $sformatf("%s passing a socket %s", ops[idx].name(), dirty ? "EvictDirty" : "EvictClean");
        req_op_e eviction = dirty ? REQ_EVICT_DIRTY : REQ_EVICT_CLEAN;
        lsnp_row_t row = empty_row();
        line_data_t value;
        line_data_t sent;
        line_be_t be;
        int mark;

        if (dirty) request(holder, REQ_READ_UNIQUE, line);
        else begin
          link.read_grant(ST_E);
          request(holder, REQ_READ_SHARED, line);
        end
        value = env.agents[holder].data[line];

        // The only holder leaves, and the socket eviction waits at the remote home
        link.hold(1'b1);
        mark = link.mark();
        request(holder, eviction, line);
        wait_request(mark, line, eviction, what);

        // Answered from the slot as an eviction buffer, with no local snoop
        row.targets = LocalNone;
        row.local_op = ops[idx];
        row.rsp_op = RSP_SNP_RESP;
        row.kept = ST_I;
        if (dirty) begin
          row.with_data = 1'b1;
          if (ops[idx] != SNP_SHARED && ops[idx] != SNP_UNIQUE) begin
            row.forward = 1'b1;
            row.forward_state = ops[idx] == SNP_SHARED_FWD ? ST_S : ST_E;
            row.check_fwd_state = 1'b1;
            row.fwd_state = row.forward_state;
          end
        end
        check_snoop(ops[idx], line, row, value, what);
        cover_hits[dirty ? CovLinkPassEvictDirty : CovLinkPassEvictClean]++;

        // The eviction's data then carries every byte enable clear
        link.hold(1'b0);
        env.wait_quiet(40);
        if (link.writeback_data(line, sent, be)) begin
          expect_true(be == '0, $sformatf("%s: DAT_EVICT_DATA with byte enables 0x%0h after the line was given", what,
                                          be));
        end else begin
          $display("INFO: %s: the remote home answered the eviction without RSP_COMP_DBID", what);
        end
        probe_socket(line, SocketI, what);
      end
    end
    env.flush_and_check();
  endtask

  // PASSING A VICTIM'S SOCKET EVICTION
  // The remote line is the only UX entry of a full set, so the next miss there takes it as the victim. Its
  // back-invalidation collects the dirty line and then has only the socket eviction open.
  task automatic pass_victim();
    snp_op_e ops[2] = '{SNP_UNIQUE, SNP_SHARED_FWD};
    start();
    enable_link();
    foreach (ops[idx]) begin
      line_t line = remote_line(1500 + idx);
      line_t newcomer = make_line(3100 + 64 * idx + SfWays, line_set(line));
      string what = $sformatf("%s passing a victim's socket EvictDirty", ops[idx].name());
      lsnp_row_t row = empty_row();
      line_data_t value;
      line_data_t sent;
      line_be_t be;
      int mark;

      request(holder, REQ_READ_UNIQUE, line);
      value = env.agents[holder].data[line];
      for (int filler = 1; filler < int'(SfWays); filler++) begin
        request(4 + filler % 4, REQ_READ_SHARED, make_line(3100 + 64 * idx + filler, line_set(line)));
        request(10 + filler % 4, REQ_READ_SHARED, make_line(3100 + 64 * idx + filler, line_set(line)));
      end
      link.hold(1'b1);
      mark = link.mark();
      expect_true(env.agents[prober].read_shared(newcomer), {what, ": the newcomer could not send ReadShared"});
      wait_request(mark, line, REQ_EVICT_DIRTY, what);
      expect_state(holder, line, ST_I);

      row.kept = ST_I;
      row.with_data = 1'b1;
      if (ops[idx] == SNP_SHARED_FWD) begin
        row.forward = 1'b1;
        row.forward_state = ST_S;
        row.check_fwd_state = 1'b1;
        row.fwd_state = ST_S;
      end
      check_snoop(ops[idx], line, row, value, what);
      cover_hits[CovLinkPassEvictDirty]++;

      link.hold(1'b0);
      env.wait_agent(prober);
      env.wait_quiet(40);
      if (link.writeback_data(line, sent, be)) begin
        expect_true(be == '0, $sformatf("%s: DAT_EVICT_DATA with byte enables 0x%0h after the line was given", what,
                                        be));
      end
      probe_socket(line, SocketI, what);
    end
    env.flush_and_check();
  endtask

  // WRITECLEAN CROSSING LINK SNOOPS
  task automatic pass_wclean();
    snp_op_e ops[6] = '{SNP_SHARED, SNP_SHARED_FWD, SNP_CLEAN_SHARED, SNP_UNIQUE, SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN};
    start();
    enable_link();
    foreach (ops[idx]) begin
      line_t line = remote_line(900 + idx);
      string what = $sformatf("%s passing a link WriteClean", ops[idx].name());
      lsnp_row_t row;
      line_data_t value;
      line_data_t sent;
      line_be_t be;
      int mark;

      request(holder, REQ_READ_UNIQUE, line);
      value = env.agents[holder].data[line];
      link.hold(1'b1);
      mark = link.mark();
      expect_true(env.agents[holder].write_clean(line), {what, ": the holder could not send WriteClean"});
      env.wait_agent(holder);
      expect_state(holder, line, ST_E);
      wait_request(mark, line, REQ_WRITE_CLEAN, what);

      // The slot holds the written line, so the snoop answers with data as from a dirty owner
      row = row_of(ops[idx], EntryUxDirty);
      if (ops[idx] == SNP_CLEAN_SHARED) row.holder_after = ST_E;
      check_snoop(ops[idx], line, row, value, what);
      expect_state(holder, line, row.holder_after);
      cover_hits[CovLinkWriteCleanCrossed]++;

      link.hold(1'b0);
      env.wait_quiet(40);
      if (link.writeback_data(line, sent, be)) begin
        expect_true(be == '0, $sformatf("%s: WriteClean data with byte enables 0x%0h after the line was given", what,
                                        be));
      end else begin
        $display("INFO: %s: the remote home answered the WriteClean without RSP_COMP_DBID", what);
      end
      probe_socket(line, row.socket_after, what);
    end
    env.flush_and_check();
  endtask

  // WAITING BEHIND LOCAL WORK
  task automatic wait_local();
    line_t line = remote_line(1000);
    lsnp_answer_t found;
    int slot;
    longint unsigned sent_at;
    line_data_t value;
    int unsigned mark;
    start();
    enable_link();
    request(holder, REQ_READ_UNIQUE, line);
    value = env.agents[holder].data[line];

    // A local read whose owner answers late keeps its transaction open
    env.agents[holder].snoop_delay = 400;
    mark = local_count(line);
    expect_true(env.agents[prober].read_shared(line), "the prober could not send ReadShared");
    while (local_count(line) == mark) env.cycles(1);
    slot = link.snoop(SNP_UNIQUE, line);
    sent_at = now;
    wait_answer(slot, "SNP_UNIQUE behind a local read", found);
    env.agents[holder].snoop_delay = 0;
    expect_true(found.cycle > sent_at + 300, $sformatf("link snoop answered %0d cycles after it was sent, while the local owner had not answered",
                                                       found.cycle - sent_at));
    expect_true(!env.agents[prober].busy() && env.agents[prober].last_grant_cycle < found.cycle,
                "link snoop answered before the local read was granted");
    for (int idx = int'(mark) + 1; idx < int'(local_count(line)); idx++) begin
      expect_true(local_snoops[line][idx].cycle > sent_at + 300, "local snoop of the link snoop sent before the read ended");
    end
    expect_true(found.with_data && found.state == ST_I && found.data == value,
                "link SNP_UNIQUE behind a local read: expected the owner's data with kept I");
    expect_state(holder, line, ST_I);
    expect_state(prober, line, ST_I);
    cover_hits[CovLinkSnoopWaited]++;
    env.flush_and_check();
  endtask

  // TWO LINK SNOOPS OF ONE LINE
  task automatic order();
    line_t line = remote_line(1100);
    lsnp_answer_t first;
    lsnp_answer_t second;
    int first_slot;
    int second_slot;
    line_data_t value;
    int unsigned mark;
    start();
    enable_link();
    request(holder, REQ_READ_UNIQUE, line);
    value = env.agents[holder].data[line];
    mark = local_count(line);
    first_slot = link.snoop(SNP_SHARED, line);
    second_slot = link.snoop(SNP_UNIQUE, line);
    wait_answer(first_slot, "first of two link snoops", first);
    wait_answer(second_slot, "second of two link snoops", second);
    expect_true(first.cycle < second.cycle, "two link snoops of one line answered out of order");
    expect_true(first.with_data && first.state == ST_S && first.data == value,
                "first link snoop (SNP_SHARED on a dirty owner) not answered with data and kept S");
    expect_true(!second.with_data && second.rsp_op == RSP_SNP_RESP && second.state == ST_I,
                "second link snoop (SNP_UNIQUE on a clean sharer) not answered RSP_SNP_RESP I");
    expect_true(local_count(line) == mark + 2 && local_snoops[line][mark].op == SNP_SHARED &&
                local_snoops[line][mark + 1].op == SNP_UNIQUE, "local snoops of two link snoops not in their order");
    probe_socket(line, SocketI, "after two link snoops");
    env.flush_and_check();
  endtask

  // LINK SNOOP OF A LOCAL LINE
  task automatic local_line();
    line_t line = local_line_at(7);
    lsnp_answer_t found;
    int slot;
    int unsigned mark;
    start();
    enable_link();

    // The holder keeps the line clean, because the remote home model compares its memory with the line after
    // every snoop answer, and a remote agent operation that changes nothing stands behind the snoop
    request(holder, REQ_READ_SHARED, line);
    expect_state(holder, line, ST_E);
    clear_errors();
    mark = local_count(line);
    slot = link.snoop(SNP_UNIQUE, line, fb_remote_home::RaCleanShared);
    wait_answer(slot, "link snoop of a local line", found);
    expect_true(!found.with_data && found.rsp_op == RSP_SNP_RESP && found.state == ST_I && !found.forwarded,
                "link snoop of a local line not answered RSP_SNP_RESP I");
    expect_true(local_count(line) == mark, "link snoop of a local line snooped a local agent");
    expect_state(holder, line, ST_E);
    expect_link_code(ErrLinkMap, -1, line, "link snoop of a local line");
    cover_hits[CovLinkMapSnoop]++;
    clear_errors();
    env.flush_and_check();
  endtask

  // AGENT TAKEN OFFLINE HOLDING REMOTE LINES
  task automatic offline();
    line_t dirty_line = remote_line(1200);
    line_t clean_line = remote_line(1201);
    line_data_t value;
    line_data_t sent;
    line_be_t be;
    longint unsigned cycles;
    int mark;
    start();
    enable_link();
    request(holder, REQ_READ_UNIQUE, dirty_line);
    value = env.agents[holder].data[dirty_line];
    link.read_grant(ST_S);
    request(holder, REQ_READ_SHARED, clean_line);
    mark = link.mark();

    go_offline(holder);
    wait_commit(30000, "holder of remote lines offline", cycles);
    expect_true(env.agents[holder].state.num() == 0, "the offline agent still holds lines");
    expect_true(requests_of(mark, dirty_line, REQ_EVICT_DIRTY) == 1,
                "offline sweep of a dirty remote line sent no single socket EvictDirty");
    expect_true(requests_of(mark, clean_line, REQ_EVICT_CLEAN) == 1,
                "offline sweep of a clean remote line sent no single socket EvictClean");
    expect_true(link.writeback_data(dirty_line, sent, be), "no DAT_EVICT_DATA for the swept dirty line");
    expect_true(be == '1 && sent == value, "the socket EvictDirty of the sweep did not carry the agent's dirty line");
    probe_socket(dirty_line, SocketI, "after the offline sweep");
    probe_socket(clean_line, SocketI, "after the offline sweep");
    env.flush_and_check();
  endtask

  // UNCORRECTABLE BODY ON A REMOTE ENTRY
  task automatic ecc();
    line_t line = remote_line(1300);
    lsnp_answer_t found;
    int slot;
    line_data_t value;
    line_data_t sent;
    line_be_t be;
    int way;
    int mark;
    start();
    calibrate();
    enable_link();

    // A link snoop that hits SA waits for the broadcast, then passes its socket eviction
    request(holder, REQ_READ_UNIQUE, line);
    value = env.agents[holder].data[line];
    find_way(line, way);
    sf_flip(line, way, body_bits[0], body_bits[1]);
    clear_errors();
    link.hold(1'b1);
    mark = link.mark();
    slot = link.snoop(SNP_UNIQUE, line);
    wait_request(mark, line, REQ_EVICT_DIRTY, "socket eviction of an SA entry");
    wait_answer(slot, "link snoop of an SA entry", found);
    expect_true(found.with_data && found.state == ST_I && found.data == value,
                "link SNP_UNIQUE of an SA entry not answered with the collected dirty line");
    expect_state(holder, line, ST_I);
    expect_error(ErrEccBodyUncorr, "link snoop of a remote entry with two body bits flipped");
    link.hold(1'b0);
    env.wait_quiet(40);
    if (link.writeback_data(line, sent, be)) begin
      expect_true(be == '0, "the socket EvictDirty passed by the link snoop sent data with byte enables set");
    end

    env.flush_and_check();
  endtask

  // A transaction waits on the link while its entry loses its body
  task automatic ecc_waiting();
    line_t waiting = remote_line(1301);
    int way;
    int mark;
    start();
    calibrate();
    enable_link();
    link.read_grant(ST_S);
    request(holder, REQ_READ_SHARED, waiting);
    request(sharer, REQ_READ_SHARED, waiting);
    find_way(waiting, way);
    link.hold(1'b1);
    mark = link.mark();
    expect_true(env.agents[prober].read_unique(waiting), "the prober could not send ReadUnique");
    wait_request(mark, waiting, REQ_READ_UNIQUE, "ReadUnique in socket S");
    sf_flip(waiting, way, body_bits[0], body_bits[1]);
    clear_errors();
    link.hold(1'b0);
    env.wait_agent(prober);
    expect_true(env.agents[prober].errors == 0, "ReadUnique over an SA entry got an error");
    expect_state(prober, waiting, ST_M);
    expect_state(holder, waiting, ST_I);
    expect_state(sharer, waiting, ST_I);
    cover_hits[CovLinkEccWaiting]++;
    env.flush_and_check();
  endtask

  // LINK COUNTERS
  task automatic counters();
    line_t read_line = remote_line(1400);
    line_t shared_line = remote_line(1401);
    line_t dirty_line = remote_line(1402);
    line_t clean_line = remote_line(1403);
    line_t forward_line = remote_line(1404);
    line_t stash_line = remote_line(1405);
    logic [ApbDataW-1:0] value;
    int unsigned expected[LinkCounters];
    int unsigned resends = 0;
    int unsigned snoops_before;
    int first;
    int slot;
    lsnp_answer_t found;
    start();
    enable_link();
    for (int n = 0; n < int'(LinkCounters); n++) reg_write(RegPerfLink + ApbAddrW'(4 * n), '0);
    reg_write(RegPerf0 + 4 * 21, '0);
    first = link.mark();
    snoops_before = link.snoops_sent();

    request(prober, REQ_READ_SHARED, read_line);
    link.read_grant(ST_S);
    request(holder, REQ_READ_SHARED, shared_line);
    request(sharer, REQ_READ_SHARED, shared_line);
    request(holder, REQ_UPGRADE, shared_line);
    request(holder, REQ_READ_UNIQUE, dirty_line);
    request(holder, REQ_EVICT_DIRTY, dirty_line);
    link.read_grant(ST_E);
    request(sharer, REQ_READ_SHARED, clean_line);
    request(sharer, REQ_EVICT_CLEAN, clean_line);
    do_request(prober, REQ_CLEAN_INVALID, forward_line);
    slot = link.snoop(SNP_SHARED, remote_line(1406));
    wait_answer(slot, "link snoop for the counters", found);
    expect_true(env.agents[sharer].stash_once(stash_line, 1'b0, prober), "the sharer could not send StashOnceShared");
    env.wait_agent(sharer);
    env.wait_quiet(40);

    foreach (expected[n]) expected[n] = 0;
    for (int idx = first; idx < link.mark(); idx++) begin
      fb_req_flit_t sent = env.remote.lreq_seen[idx];
      if (!sent.allow_retry) begin
        resends++;
        continue;
      end
      case (sent.opcode)
        REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE: expected[0]++;
        REQ_UPGRADE: expected[1]++;
        REQ_WRITE_CLEAN, REQ_EVICT_DIRTY: expected[2]++;
        REQ_EVICT_CLEAN: expected[3]++;
        default: expected[4]++;
      endcase
    end
    expected[5] = resends;
    expected[6] = link.snoops_sent() - snoops_before;
    expected[8] = 1;
    for (int n = 0; n < int'(LinkCounters); n++) begin
      reg_read(RegPerfLink + ApbAddrW'(4 * n), value);
      if (22 + n == 29) begin
        expect_true(value >= 2 * expected[0], $sformatf("PERF29 %0d for %0d link reads", value, expected[0]));
      end else begin
        expect_true(value == expected[n], $sformatf("PERF%0d reads %0d, expected %0d", 22 + n, value, expected[n]));
      end
    end
    expect_true(expected[0] >= 4 && expected[1] == 1 && expected[2] == 1 && expected[3] == 1 && expected[4] == 1,
                $sformatf("link requests seen: %0d reads, %0d upgrades, %0d write-backs, %0d EvictClean, %0d forwarded",
                          expected[0], expected[1], expected[2], expected[3], expected[4]));
    expect_reg(RegPerf0 + 4 * 21, '1, 32'h1, "PERF21 after a StashOnce of a remote line");
    env.flush_and_check();
  endtask

  // GATEWAY RESERVE
  // Every entry outside the link-snoop entries and the gateway reserve is reserved for class 3, so requests of
  // class 0 can only use the gateway reserve. Of its two entries one takes write-backs only.
  task automatic gateway_reserve();
    line_t held = local_line_at(20);
    line_t first = local_line_at(21);
    line_t second = local_line_at(22);
    line_t other = local_line_at(23);
    logic [ApbDataW-1:0] status;
    fb_agent gateway = env.agents[GatewayId];
    fb_agent plain = env.agents[prober];
    int unsigned gateway_retries;
    start();
    gateway.random_qos = 1'b0;
    plain.random_qos = 1'b0;
    reg_write(RegCfgReserve, reserve_word(0));
    enable_link(2, 1'b0);
    request(GatewayId, REQ_READ_SHARED, held);

    reg_write(RegCfgReserve, {8'(TrkEntries - LinkSnoopEntries - 2), 24'h0});
    commit_link(1'b1, "class 3 takes every shared entry", status);
    knobs.mem_lat_min = 3000;
    knobs.mem_lat_max = 3000;
    env.idle_exempt = 6000;

    // One gateway read takes the general entry of the reserve, a plain request of its class gets none
    expect_true(gateway.read_shared(first), "the gateway could not send its first ReadShared");
    env.cycles(30);
    expect_true(plain.read_shared(other), "the plain agent could not send ReadShared");
    env.cycles(30);
    expect_true(plain.retries == 1, $sformatf("plain class 0 request retried %0d times, expected once", plain.retries));
    expect_true(gateway.retries == 0, "the gateway's first read was retried");

    // The second gateway read finds only the write-back entry, and the eviction takes it
    gateway_retries = gateway.retries;
    expect_true(gateway.read_shared(second), "the gateway could not send its second ReadShared");
    env.cycles(30);
    expect_true(gateway.retries == gateway_retries + 1, "the second gateway read was not retried");
    expect_true(gateway.evict(held), "the gateway could not evict");
    env.cycles(60);
    expect_true(!gateway.line_txn.exists(held), "the gateway's eviction was not served beside its read");
    expect_true(gateway.line_txn.exists(first), "the gateway's first read finished before memory answered");
    cover_hits[CovLinkGatewayReserve]++;

    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;
    reg_write(RegCfgReserve, '0);
    commit_link(1'b1, "class reservations cleared", status);
    env.wait_agent(GatewayId);
    env.wait_agent(prober);
    env.idle_exempt = 0;
    expect_true(gateway.errors == 0 && plain.errors == 0, "a request of the reserve test got an error");
    env.flush_and_check();
  endtask
endclass
