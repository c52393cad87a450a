// COVER POINTS
typedef enum int {
  CovSnoopDirtyEviction,
  CovSnoopCleanEviction,
  CovMigratoryRacesWriteback,
  CovVictimUnderTransaction,
  CovDrainUpgradeLine,
  CovOfflineMonitorArmed,
  CovUncorrectableBusyEntry,
  CovVictimBackinv,
  CovBroadcast,
  CovMulticastOverFour,
  CovDrainBroadcast,
  CovDrainDirtyData,
  CovSharedForward,
  CovUniqueForward,
  CovMigratoryGrant,
  CovUpgradeWithData,
  CovRetry,
  CovCreditGrant,
  CovRequestRefused,
  CovExclFail,
  CovAxiReadError,
  CovAxiWriteError,
  CovWayDrained,
  CovEnableWaitsPower,
  CovResetInTraffic,
  CovStashAccept,
  CovStashDecline,
  CovStashDropRequester,
  CovStashDropTargetOffline,
  CovStashDropTargetGoingOffline,
  CovStashDropDisabled,
  CovStashDropSa,
  CovStashDropTagLost,
  CovStashDropNamed,
  CovStashMeetsVictim,
  CovEvictionEarly,
  CovWriteCleanUnique,
  CovWriteCleanShared,
  CovWriteCleanStale,
  CovWriteCleanTagLost,
  CovLinkDisabled,
  CovLinkFirst,
  CovLinkPassLinkFirst,
  CovLinkPassEvictClean,
  CovLinkPassEvictDirty,
  CovLinkWriteCleanCrossed,
  CovLinkSnoopWaited,
  CovLinkSnoopKeptI,
  CovLinkSnoopKeptS,
  CovLinkSnoopKeptE,
  CovLinkSnoopData,
  CovLinkSnoopForward,
  CovLinkSnoopStash,
  CovLinkMonitorCleared,
  CovLinkMapRequest,
  CovLinkMapSnoop,
  CovLinkEccWaiting,
  CovLinkGatewayReserve,
  CovCount
} cover_point_e;

int unsigned cover_hits[CovCount];

// Reads the pins after each cycle's outputs reach the agents, and counts the scenarios behind the cover properties
class fb_cover_watch;
  localparam logic [ApbAddrW-1:0] AddrWayEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrOnline0 = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrOnline1 = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrReserve = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrStash0 = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrStash1 = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrCommit = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrLink = 12'h0C0;
  localparam logic [ApbAddrW-1:0] AddrMapBase = 12'h200;  // CFG_MAP_BASEn at +8n, CFG_MAP_SIZEn at +8n+4
  localparam longint unsigned RoundGap = 500;  // cycles after which a slot's snoops start a new round
  localparam int unsigned DropQuiet = 20;  // quiet cycles before a stash never offered counts as dropped
  localparam longint unsigned VictimWindow = 12;  // cycles from a stash's REQ flit to a victim snoop of its line

  fb_env env;
  virtual fb_tb_if vif;

  // REQUESTS SEEN ON REQ
  req_op_e op_of[int];
  line_t line_of[int];
  longint unsigned req_at[int];  // cycle of the last REQ flit, a resent request included
  line_t write_clean_line[int];
  bit monitor_armed[NumAgents];

  // CONFIGURATION SEEN ON APB
  logic [63:0] shadow_online = '1;
  logic [63:0] active_online = '1;
  way_mask_t shadow_ways = '1;
  way_mask_t active_ways = '1;
  logic [ApbDataW-1:0] shadow_reserve = '0;
  logic [ApbDataW-1:0] active_reserve = '0;
  bit shadow_link = 1'b0;
  bit active_link = 1'b0;
  bit commit_busy = 1'b0;  // a commit in flight, until a STATUS read shows BUSY clear
  bit sweep_busy = 1'b0;  // a way or agent change of that commit
  bit drain_busy = 1'b0;
  bit upgrade_lines[line_t];
  way_mask_t drained_before = '0;
  logic [ApbDataW-1:0] shadow_map[2*NumMapRanges];  // base and size words, in register order
  logic [ApbDataW-1:0] active_map[2*NumMapRanges];

  // REQUESTS FOR REMOTE LINES
  bit remote_at_req[int];  // the line was remote and the agent online at the REQ flit

  // SNOOP ROUNDS PER SLOT
  bit round_open[NumSlots];
  line_t round_line[NumSlots];
  bit [NumAgents-1:0] round_targets[NumSlots];
  longint unsigned round_last[NumSlots];
  bit round_under_transaction[NumSlots];
  bit round_in_drain[NumSlots];
  bit round_after_error[NumSlots];

  // STASHES SEEN ON REQ, NOT YET OFFERED
  // A stash that is never offered is a drop. Its reason is taken from what the watcher saw: the target and the
  // configuration at the REQ flit, a broadcast of its line from a back-invalidation slot (SA), and a broadcast from
  // a tracker slot or a backdoor write in its set (tag-lost).
  typedef enum int {
    ReasonNone,
    ReasonRequester,
    ReasonOffline,
    ReasonGoingOffline,
    ReasonDisabled,
    ReasonTagLost,
    ReasonNamed
  } drop_reason_e;

  typedef struct {
    agent_t src;
    txn_t txn;
    line_t line;
    int tgt;
    drop_reason_e reason;
    longint unsigned admitted;
    int slot;  // from the requester's RSP_COMP or RSP_COMP_DBID, -1 before it
  } stash_seen_t;

  stash_seen_t stashes_open[$];
  logic [63:0] shadow_stash = '1;
  logic [63:0] active_stash = '1;
  bit going_offline[NumAgents];
  bit tag_lost_sets[set_t];
  bit poked_sets[set_t];
  longint unsigned line_broadcast[line_t];  // last broadcast of the line from a back-invalidation slot
  longint unsigned victim_met[line_t];  // REQ cycle of the last stash counted as meeting a victim of its line

  longint unsigned error_lines[line_t];  // lines in flight when their set was written by the backdoor
  line_t snoop_line[int];  // snoops not yet answered, by slot and agent
  int unsigned snoops_open[line_t];
  int unsigned buffer_snoops[NumAgents];
  bit was_busy = 1'b0;
  int unsigned quiet_cycles = 0;

  function new(fb_env env);
    this.env = env;
    this.vif = env.vif;
  endfunction

  function void hit(cover_point_e point);
    cover_hits[point]++;
  endfunction

  function int key(int agent, int txn);
    return agent * 256 + txn;
  endfunction

  function void clear();
    op_of.delete();
    line_of.delete();
    req_at.delete();
    write_clean_line.delete();
    upgrade_lines.delete();
    error_lines.delete();
    snoop_line.delete();
    snoops_open.delete();
    foreach (monitor_armed[idx]) monitor_armed[idx] = 1'b0;
    foreach (round_open[idx]) round_open[idx] = 1'b0;
    foreach (buffer_snoops[idx]) buffer_snoops[idx] = 0;
    foreach (going_offline[idx]) going_offline[idx] = 1'b0;
    stashes_open.delete();
    tag_lost_sets.delete();
    poked_sets.delete();
    line_broadcast.delete();
    victim_met.delete();
    shadow_stash = '1;
    active_stash = '1;
    shadow_online = '1;
    active_online = '1;
    shadow_ways = '1;
    active_ways = '1;
    shadow_reserve = '0;
    active_reserve = '0;
    shadow_link = 1'b0;
    active_link = 1'b0;
    commit_busy = 1'b0;
    sweep_busy = 1'b0;
    drain_busy = 1'b0;
    drained_before = '0;
    remote_at_req.delete();
    foreach (shadow_map[idx]) begin
      shadow_map[idx] = '0;
      active_map[idx] = '0;
    end
  endfunction

  function bit line_remote(line_t line);
    longint unsigned address = longint'(line) >> (MapUnitW - LineOffW);
    for (int n = 0; n < NumMapRanges; n++) begin
      longint unsigned base = longint'(active_map[2*n][MapAddrW-1:0]);
      longint unsigned size = longint'(active_map[2*n+1][MapAddrW-1:0]);
      if (active_map[2*n+1][31] && address >= base && address < base + size) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit line_under_transaction(line_t line);
    for (int agent = 0; agent < int'(env.knobs.agents); agent++) begin
      if (env.agents[agent].line_txn.exists(line) &&
          !(env.agents[agent].pending[env.agents[agent].line_txn[line]].op inside {REQ_EVICT_CLEAN, REQ_EVICT_DIRTY})) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An agent's grant can come before the owner's snoop answer, so a transaction is in flight until both are in
  function bit line_in_flight(line_t line);
    return line_under_transaction(line) || (snoops_open.exists(line) && snoops_open[line] != 0);
  endfunction

  function void snoop_answered(slot_t slot, agent_t agent);
    int index = key(agent, int'(slot));
    if (!snoop_line.exists(index)) return;
    if (snoops_open.exists(snoop_line[index]) && snoops_open[snoop_line[index]] != 0) snoops_open[snoop_line[index]]--;
    snoop_line.delete(index);
  endfunction

  function int unsigned snoopable();
    int unsigned count = 0;
    for (int agent = 0; agent < int'(env.knobs.agents); agent++) count += active_online[agent];
    return count;
  endfunction

  // BACKDOOR WRITES
  function void backdoor_write(set_t set);
    poked_sets[set] = 1'b1;
    for (int agent = 0; agent < int'(env.knobs.agents); agent++) begin
      foreach (env.agents[agent].line_txn[line]) begin
        if (line_set(line) == set && line_under_transaction(line)) error_lines[line] = now;
      end
    end
    foreach (snoops_open[line]) begin
      if (line_set(line) == set && snoops_open[line] != 0) error_lines[line] = now;
    end
  endfunction

  // EACH CYCLE
  function void step();
    if (!vif.rst_n) begin
      if (was_busy) hit(CovResetInTraffic);
      was_busy = 1'b0;
      quiet_cycles = 0;
      clear();
      return;
    end
    was_busy = env.agents_busy();
    watch_apb();
    watch_req();
    watch_snp();
    watch_rsp();
    watch_dat();
    watch_axi();
    watch_ways();
    watch_link_answers();
    for (int slot = 0; slot < int'(NumSlots); slot++) begin
      if (round_open[slot] && now - round_last[slot] > RoundGap) close_round(slot);
    end
    // The broadcast after a stash that an SA entry dropped starts a few cycles after the ports fall quiet
    quiet_cycles = env.quiet() ? quiet_cycles + 1 : 0;
    if (stashes_open.size() != 0 && quiet_cycles >= DropQuiet) begin
      while (stashes_open.size() != 0) stash_dropped(stashes_open.pop_front());
    end
  endfunction

  // CONFIGURATION
  // A write answered with PSLVERR, such as one to CFG_LINK or the map while the link is locked, changes nothing
  function void watch_apb();
    if (!(vif.psel && vif.penable && vif.pready)) return;
    if (!vif.pwrite) begin
      if (vif.paddr == AddrStatus && !vif.prdata[1]) begin
        commit_busy = 1'b0;
        sweep_busy = 1'b0;
        drain_busy = 1'b0;
        upgrade_lines.delete();
        foreach (going_offline[idx]) going_offline[idx] = 1'b0;
      end
      return;
    end
    if (vif.pslverr) return;
    case (vif.paddr)
      AddrWayEnable: shadow_ways = way_mask_t'(vif.pwdata);
      AddrOnline0: shadow_online[31:0] = vif.pwdata;
      AddrOnline1: shadow_online[63:32] = vif.pwdata;
      AddrReserve: shadow_reserve = vif.pwdata;
      AddrStash0: shadow_stash[31:0] = vif.pwdata;
      AddrStash1: shadow_stash[63:32] = vif.pwdata;
      AddrLink: shadow_link = vif.pwdata[0];
      AddrCommit: if (vif.pwdata[0] && !commit_busy && shadow_ways != '0) commit();
      default: begin
        if (vif.paddr >= AddrMapBase && vif.paddr < AddrMapBase + 8 * NumMapRanges && vif.paddr[1:0] == 2'b00) begin
          shadow_map[(vif.paddr - AddrMapBase) / 4] = vif.pwdata;
        end
      end
    endcase
  endfunction

  // A way or agent-offline change stays in flight for its sweep. A raised class reservation, or a link enable with
  // any class reservation set, stays in flight until free entries back it. Other commits complete at once.
  function void commit();
    way_mask_t disabled = active_ways & ~shadow_ways;
    way_mask_t enabled = shadow_ways & ~active_ways;
    logic [63:0] leaving = active_online & ~shadow_online;
    bit raise = shadow_link && !active_link && shadow_reserve[30:0] != '0;
    for (int qos = 0; qos < 4; qos++) if (shadow_reserve[8*qos+:7] > active_reserve[8*qos+:7]) raise = 1'b1;
    if (disabled != '0) begin
      drain_busy = 1'b1;
      for (int agent = 0; agent < int'(env.knobs.agents); agent++) begin
        foreach (env.agents[agent].pending[txn]) begin
          if (env.agents[agent].pending[txn].op == REQ_UPGRADE) upgrade_lines[env.agents[agent].pending[txn].line] = 1'b1;
        end
      end
    end
    if ((enabled & ~vif.way_power_good) != '0) hit(CovEnableWaitsPower);
    for (int agent = 0; agent < int'(env.knobs.agents); agent++) begin
      if (leaving[agent] && monitor_armed[agent]) hit(CovOfflineMonitorArmed);
      if (leaving[agent]) going_offline[agent] = 1'b1;
    end
    sweep_busy = disabled != '0 || enabled != '0 || leaving != '0;
    commit_busy = sweep_busy || raise;
    active_ways = shadow_ways;
    active_online = shadow_online;
    active_stash = shadow_stash;
    active_map = shadow_map;
    active_reserve = shadow_reserve;
    active_link = shadow_link;
  endfunction

  // REQUESTS
  function void watch_req();
    fb_req_flit_t req = vif.req_flit;
    if (!vif.req_valid) return;
    op_of[key(req.src, req.txn_id)] = req.opcode;
    line_of[key(req.src, req.txn_id)] = paddr_line(req.addr);
    req_at[key(req.src, req.txn_id)] = now;
    if (req.opcode == REQ_WRITE_CLEAN) write_clean_line[key(req.src, req.txn_id)] = paddr_line(req.addr);
    else write_clean_line.delete(key(req.src, req.txn_id));
    remote_at_req[key(req.src, req.txn_id)] = active_online[req.src] && line_remote(paddr_line(req.addr));
    if (req.opcode == REQ_STORE_EXCL) monitor_armed[req.src] = 1'b0;
    if (req.stash && req.opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_STASH_ONCE_SHARED,
                                        REQ_STASH_ONCE_UNIQUE} && int'(req.stash_tgt) < int'(NumAgents)) begin
      stash_admitted(req);
    end
  endfunction

  // STASHES
  function void stash_admitted(fb_req_flit_t req);
    stash_seen_t entry;
    line_t line = paddr_line(req.addr);
    int tgt = int'(req.stash_tgt);
    for (int idx = 0; idx < stashes_open.size(); idx++) begin
      if (stashes_open[idx].src == req.src && stashes_open[idx].txn == req.txn_id) begin
        stashes_open.delete(idx);
        idx--;
      end
    end
    entry.src = req.src;
    entry.txn = req.txn_id;
    entry.line = line;
    entry.tgt = tgt;
    entry.admitted = now;
    entry.slot = -1;
    if (tgt == int'(req.src)) entry.reason = ReasonRequester;
    else if (!active_online[tgt]) entry.reason = going_offline[tgt] ? ReasonGoingOffline : ReasonOffline;
    else if (!active_stash[tgt]) entry.reason = ReasonDisabled;
    else if (tag_lost_sets.exists(line_set(line))) entry.reason = ReasonTagLost;
    else if (req.opcode inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE} && tgt < int'(env.knobs.agents) &&
             env.agents[tgt].holds(line)) begin
      entry.reason = ReasonNamed;
    end else entry.reason = ReasonNone;
    stashes_open.push_back(entry);
  endfunction

  function void stash_refused(agent_t src, txn_t txn);
    for (int idx = 0; idx < stashes_open.size(); idx++) begin
      if (stashes_open[idx].src == src && stashes_open[idx].txn == txn) begin
        stashes_open.delete(idx);
        return;
      end
    end
  endfunction

  // The requester's response names the slot that the stash's offer will carry
  function void stash_slot(agent_t src, txn_t txn, slot_t slot);
    foreach (stashes_open[idx]) begin
      // The agent may reuse the txn_id once the response is in, so only the first response counts
      if (stashes_open[idx].src == src && stashes_open[idx].txn == txn && stashes_open[idx].slot < 0) begin
        stashes_open[idx].slot = int'(slot);
      end
    end
  endfunction

  // An offer ends the stash of its line and target that named its slot, or else the oldest one that has named no
  // slot yet, and every older stash of the line was dropped. The reference model checks the attribution.
  function void stash_offered(fb_snp_flit_t snp);
    int found = -1;
    foreach (stashes_open[idx]) begin
      if (found < 0 && stashes_open[idx].line == snp.line && stashes_open[idx].tgt == int'(snp.tgt) &&
          stashes_open[idx].slot == int'(snp.slot)) begin
        found = idx;
      end
    end
    foreach (stashes_open[idx]) begin
      if (found < 0 && stashes_open[idx].line == snp.line && stashes_open[idx].tgt == int'(snp.tgt) &&
          stashes_open[idx].slot < 0) begin
        found = idx;
      end
    end
    if (found < 0) return;
    for (int idx = 0; idx < found; idx++) begin
      if (stashes_open[idx].line == snp.line) begin
        stash_dropped(stashes_open[idx]);
        stashes_open.delete(idx);
        idx--;
        found--;
      end
    end
    stashes_open.delete(found);
  endfunction

  // A victim snoop of a line whose stash came in a few cycles before, so that the stash's lookup may have been in
  // the pipe when the victim was chosen
  function void stash_meets_victim(line_t line);
    foreach (stashes_open[idx]) begin
      if (stashes_open[idx].line != line || now - stashes_open[idx].admitted > VictimWindow) continue;
      if (victim_met.exists(line) && victim_met[line] == stashes_open[idx].admitted) continue;
      victim_met[line] = stashes_open[idx].admitted;
      hit(CovStashMeetsVictim);
    end
  endfunction

  function void stash_dropped(stash_seen_t entry);
    drop_reason_e reason = entry.reason;
    if (reason == ReasonNone && line_broadcast.exists(entry.line) && line_broadcast[entry.line] >= entry.admitted) begin
      hit(CovStashDropSa);
      return;
    end
    if (reason == ReasonNone && (tag_lost_sets.exists(line_set(entry.line)) || poked_sets.exists(line_set(entry.line)))) begin
      reason = ReasonTagLost;
    end

    // A target taken offline after the REQ flit and before the first pass
    if (reason == ReasonNone && !active_online[entry.tgt]) begin
      reason = going_offline[entry.tgt] ? ReasonGoingOffline : ReasonOffline;
    end
    case (reason)
      ReasonRequester: hit(CovStashDropRequester);
      ReasonOffline: hit(CovStashDropTargetOffline);
      ReasonGoingOffline: hit(CovStashDropTargetGoingOffline);
      ReasonDisabled: hit(CovStashDropDisabled);
      ReasonTagLost: hit(CovStashDropTagLost);
      ReasonNamed: hit(CovStashDropNamed);
      default: ;
    endcase
  endfunction

  // SNOOPS
  function void watch_snp();
    fb_snp_flit_t snp = vif.snp_flit;
    fb_agent agent;
    bit dirty;
    if (!vif.snp_valid) return;
    agent = env.agents[snp.tgt];

    // Answered from the eviction buffer this cycle
    if (agent.buffer_snoops != buffer_snoops[snp.tgt]) begin
      buffer_snoops[snp.tgt] = agent.buffer_snoops;
      dirty = agent.evict_buf.exists(snp.line) && agent.evict_buf[snp.line].dirty;
      hit(dirty ? CovSnoopDirtyEviction : CovSnoopCleanEviction);
      if (dirty && snp.opcode == SNP_UNIQUE_FWD_CLEAN) hit(CovMigratoryRacesWriteback);
    end

    case (snp.opcode)
      SNP_SHARED_FWD: hit(CovSharedForward);
      SNP_UNIQUE_FWD: hit(CovUniqueForward);
      SNP_UNIQUE_FWD_CLEAN: hit(CovMigratoryGrant);
      SNP_STASH_SHARED, SNP_STASH_UNIQUE: begin
        stash_offered(snp);
        return;
      end
      default: ;
    endcase
    if (slot_is_backinv(snp.slot) && !sweep_busy) stash_meets_victim(snp.line);
    if (drain_busy && slot_is_backinv(snp.slot) && upgrade_lines.exists(snp.line)) begin
      hit(CovDrainUpgradeLine);
      upgrade_lines.delete(snp.line);
    end

    // Rounds of one slot on one line, each agent once
    if (!round_open[snp.slot] || round_line[snp.slot] != snp.line || round_targets[snp.slot][snp.tgt]) begin
      close_round(snp.slot);
      round_open[snp.slot] = 1'b1;
      round_line[snp.slot] = snp.line;
      round_targets[snp.slot] = '0;
      round_under_transaction[snp.slot] = slot_is_backinv(snp.slot) && !sweep_busy && line_under_transaction(snp.line);
      round_in_drain[snp.slot] = drain_busy;
      round_after_error[snp.slot] = error_lines.exists(snp.line);
    end
    round_targets[snp.slot][snp.tgt] = 1'b1;
    round_last[snp.slot] = now;
    if ($countones(round_targets[snp.slot]) >= snoopable() && snoopable() > 4) begin
      if (slot_is_backinv(snp.slot)) line_broadcast[snp.line] = now;
      else tag_lost_sets[line_set(snp.line)] = 1'b1;
    end

    if (!snoop_line.exists(key(snp.tgt, int'(snp.slot)))) begin
      snoop_line[key(snp.tgt, int'(snp.slot))] = snp.line;
      snoops_open[snp.line] = snoops_open.exists(snp.line) ? snoops_open[snp.line] + 1 : 1;
    end
  endfunction

  function void close_round(int slot);
    int unsigned targets;
    if (!round_open[slot]) return;
    round_open[slot] = 1'b0;
    targets = $countones(round_targets[slot]);
    if (targets >= snoopable() && targets > 4) begin
      hit(CovBroadcast);
      if (round_in_drain[slot]) hit(CovDrainBroadcast);
      if (round_after_error[slot]) begin
        hit(CovUncorrectableBusyEntry);
        error_lines.delete(round_line[slot]);
      end
      return;
    end
    if (targets > 4) hit(CovMulticastOverFour);
    if (slot_is_backinv(slot_t'(slot)) && !round_in_drain[slot] && !sweep_busy) begin
      hit(CovVictimBackinv);
      if (round_under_transaction[slot]) hit(CovVictimUnderTransaction);
    end
  endfunction

  // RESPONSES AND DATA
  function void watch_rsp();
    fb_rsp_flit_t rsp = vif.rsp_out_flit;
    if (!vif.rsp_out_valid) return;
    if (rsp.err) hit(CovRequestRefused);
    if (rsp.err && remote_at_req.exists(key(rsp.tgt, rsp.txn_id)) && remote_at_req[key(rsp.tgt, rsp.txn_id)]) begin
      hit(CovLinkDisabled);
    end
    if (rsp.err) stash_refused(rsp.tgt, rsp.txn_id);
    else if (rsp.opcode inside {RSP_COMP, RSP_COMP_DBID}) stash_slot(rsp.tgt, rsp.txn_id, rsp.slot);
    if (!rsp.err && rsp.opcode == RSP_COMP) eviction_answered(rsp.tgt, rsp.txn_id);
    if (rsp.opcode inside {RSP_COMP, RSP_COMP_DBID} && write_clean_line.exists(key(rsp.tgt, rsp.txn_id))) begin
      if (rsp.err) write_clean_line.delete(key(rsp.tgt, rsp.txn_id));
      else write_clean_answered(rsp);
    end
    case (rsp.opcode)
      RSP_RETRY_ACK: hit(CovRetry);
      RSP_CREDIT_GRANT: hit(CovCreditGrant);
      RSP_EXCL_FAIL: hit(CovExclFail);
      default: ;
    endcase
  endfunction

  // A line's requests are served in REQ order, so an eviction answered while an older request of
  // another agent on its line is still open was answered early, behind a miss that waits
  function void eviction_answered(agent_t src, txn_t txn);
    int own = key(src, txn);
    if (!op_of.exists(own) || !(op_of[own] inside {REQ_EVICT_CLEAN, REQ_EVICT_DIRTY, REQ_WRITE_CLEAN})) return;
    for (int agent = 0; agent < int'(env.knobs.agents); agent++) begin
      if (agent == int'(src)) continue;
      foreach (env.agents[agent].pending[other]) begin
        int older = key(agent, other);
        if (env.agents[agent].pending[other].line != line_of[own] || env.agents[agent].pending[other].retried) continue;
        if (env.agents[agent].pending[other].op inside {REQ_EVICT_CLEAN, REQ_EVICT_DIRTY, REQ_WRITE_CLEAN}) continue;
        if (req_at.exists(older) && req_at[older] < req_at[own]) begin
          hit(CovEvictionEarly);
          return;
        end
      end
    end
  endfunction

  // The writer keeps its line until the answer is in, and may have taken RSP_COMP_DBID already this cycle, so M
  // or E stands for a UX entry and O or S for SD
  function void write_clean_answered(fb_rsp_flit_t rsp);
    line_t line = write_clean_line[key(rsp.tgt, rsp.txn_id)];
    line_state_e held = env.agents[rsp.tgt].state_of(line);
    write_clean_line.delete(key(rsp.tgt, rsp.txn_id));
    if (rsp.opcode == RSP_COMP) hit(CovWriteCleanStale);
    else if (tag_lost_sets.exists(line_set(line)) || poked_sets.exists(line_set(line))) hit(CovWriteCleanTagLost);
    else if (held inside {ST_M, ST_E}) hit(CovWriteCleanUnique);
    else if (held inside {ST_O, ST_S}) hit(CovWriteCleanShared);
  endfunction

  function void watch_dat();
    fb_dat_flit_t dat;
    if (vif.dat_out_valid) begin
      dat = vif.dat_out_flit;
      if (dat.opcode == DAT_COMP_DATA && dat.flit_idx && op_of.exists(key(dat.tgt, dat.txn_id))) begin
        if (op_of[key(dat.tgt, dat.txn_id)] == REQ_UPGRADE) hit(CovUpgradeWithData);
        if (op_of[key(dat.tgt, dat.txn_id)] == REQ_READ_EXCL) monitor_armed[dat.tgt] = 1'b1;
      end
    end
    if (vif.rsp_in_valid && vif.rsp_in_flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) begin
      snoop_answered(vif.rsp_in_flit.slot, vif.rsp_in_flit.src);
    end
    if (vif.rsp_in_valid && vif.rsp_in_flit.opcode == RSP_STASH_ACCEPT) hit(CovStashAccept);
    if (vif.rsp_in_valid && vif.rsp_in_flit.opcode == RSP_STASH_DECLINE) hit(CovStashDecline);
    if (vif.dat_in_valid) begin
      dat = vif.dat_in_flit;
      if (dat.opcode == DAT_SNP_RESP_DATA) snoop_answered(dat.slot, dat.src);
      if (drain_busy && dat.opcode == DAT_SNP_RESP_DATA && slot_is_backinv(dat.slot) && !dat.flit_idx) begin
        hit(CovDrainDirtyData);
      end
    end
  endfunction

  function void watch_axi();
    if (vif.rvalid && vif.rready && vif.rlast && vif.rresp != 2'b00) hit(CovAxiReadError);
    if (vif.bvalid && vif.bready && vif.bresp != 2'b00) hit(CovAxiWriteError);
  endfunction

  function void watch_ways();
    if ((vif.way_drained & ~drained_before) != '0) hit(CovWayDrained);
    drained_before = vif.way_drained;
  endfunction

  // Answers of link snoops on LRSP out and LDAT out, by the outcome columns of the link snoop table
  function void watch_link_answers();
    if (vif.lrsp_out_valid) begin
      case (vif.lrsp_out_flit.opcode)
        RSP_SNP_RESP: begin
          case (vif.lrsp_out_flit.state)
            ST_I: hit(CovLinkSnoopKeptI);
            ST_S: hit(CovLinkSnoopKeptS);
            ST_E: hit(CovLinkSnoopKeptE);
            default: ;
          endcase
        end
        RSP_SNP_RESP_FWDED: hit(CovLinkSnoopForward);
        RSP_STASH_DECLINE: hit(CovLinkSnoopStash);
        default: ;
      endcase
    end
    if (vif.ldat_out_valid && vif.ldat_out_flit.flit_idx) begin
      if (vif.ldat_out_flit.opcode == DAT_SNP_RESP_DATA) hit(CovLinkSnoopData);
      if (vif.ldat_out_flit.opcode == DAT_COMP_DATA) hit(CovLinkSnoopForward);
    end
  endfunction
endclass

fb_cover_watch cover_watch = null;
