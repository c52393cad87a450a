module tb_sf_pipe;
  import fb_pkg::*;
  import sf_pipe_tb_pkg::*;

  localparam int unsigned PipeIndex = 1;
  localparam int unsigned Latency = 4;  // P0 issue to P4 result
  localparam int unsigned BusyWindow = 6;  // cycles a released way may still look busy to the pipe
  localparam int unsigned MaxErrors = 20;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk_i = ~clk_i;

  // DUT PORTS
  fb_cfg_t cfg_i = cfg_default();
  way_mask_t way_live_i = '1;
  way_mask_t way_alloc_i = '1;
  logic init_done_o;
  logic hi_valid_i = 1'b0;
  pipe_op_t hi_op_i = '0;
  logic hi_ready_o;
  logic sweep_valid_i = 1'b0;
  pipe_op_t sweep_op_i = '0;
  logic sweep_ready_o;
  logic lo_valid_i = 1'b0;
  pipe_op_t lo_op_i = '0;
  logic lo_ready_o;
  logic admit_valid_i = 1'b0;  // no admitted request in this bench
  req_info_t admit_req_i = '0;
  logic admit_free_i = 1'b0;
  slot_t admit_slot_i = '0;
  logic admit_taken_o;
  logic admit_clear_i = 1'b0;
  logic result_valid_o;
  pipe_result_t result_o;
  set_t busy_query_set_o;
  way_mask_t busy_ways_i;
  logic victim_query_valid_o;
  line_t victim_query_line_o;
  logic p5_victim_valid_o;
  line_t p5_victim_line_o;
  logic sweep_flag_valid_o;
  way_mask_t sweep_flag_ways_o;
  logic sweep_passed_valid_o;
  set_t sweep_passed_set_o;
  logic snoop_job_valid_o;
  snoop_job_t snoop_job_o;
  logic [BiW:0] bi_free_count_i = BiEntries;
  logic peer_bi_valid_i = 1'b0;
  logic bi_req_valid_o;
  backinv_req_t bi_req_o;
  logic [BiEntries-1:0] bi_line_valid_i = '0;
  line_t [BiEntries-1:0] bi_line_i = '0;
  logic sweep_result_valid_o;
  set_t sweep_result_set_o;
  way_mask_t sweep_result_done_ways_o;
  logic sweep_result_complete_o;
  logic mon_query_valid_o;
  agent_t mon_query_agent_o;
  line_t mon_query_line_o;
  logic mon_armed_i = 1'b0;
  logic mon_update_valid_o;
  mon_update_t mon_update_o;
  logic peer_mon_update_valid_i = 1'b0;
  mon_update_t peer_mon_update_i = '0;
  err_event_t err_o;
  perf_vec_t perf_o;
  logic [WayW:0] ecc_corrected_o;

  // Tracker busy mask, one cycle behind the results as from a registered tracker, for the set
  // asked in the cycle before
  way_mask_t busy_by_set[SfSets] = '{default: '0};
  set_t busy_query_set_q = '0;

  always @(posedge clk_i) busy_query_set_q <= busy_query_set_o;

  assign busy_ways_i = busy_by_set[busy_query_set_q];

  fb_sf_pipe #(
    .PipeIndex(PipeIndex)
  ) u_dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg_i),
    .way_live_i(way_live_i),
    .way_alloc_i(way_alloc_i),
    .init_done_o(init_done_o),
    .hi_valid_i(hi_valid_i),
    .hi_op_i(hi_op_i),
    .hi_ready_o(hi_ready_o),
    .sweep_valid_i(sweep_valid_i),
    .sweep_op_i(sweep_op_i),
    .sweep_ready_o(sweep_ready_o),
    .lo_valid_i(lo_valid_i),
    .lo_op_i(lo_op_i),
    .lo_ready_o(lo_ready_o),
    .admit_valid_i(admit_valid_i),
    .admit_req_i(admit_req_i),
    .admit_free_i(admit_free_i),
    .admit_slot_i(admit_slot_i),
    .admit_taken_o(admit_taken_o),
    .admit_clear_i(admit_clear_i),
    .result_valid_o(result_valid_o),
    .result_o(result_o),
    .busy_query_set_o(busy_query_set_o),
    .busy_ways_i(busy_ways_i),
    .victim_query_valid_o(victim_query_valid_o),
    .victim_query_line_o(victim_query_line_o),
    .p5_victim_valid_o(p5_victim_valid_o),
    .p5_victim_line_o(p5_victim_line_o),
    .sweep_flag_valid_o(sweep_flag_valid_o),
    .sweep_flag_ways_o(sweep_flag_ways_o),
    .sweep_passed_valid_o(sweep_passed_valid_o),
    .sweep_passed_set_o(sweep_passed_set_o),
    .snoop_job_valid_o(snoop_job_valid_o),
    .snoop_job_o(snoop_job_o),
    .bi_free_count_i(bi_free_count_i),
    .peer_bi_valid_i(peer_bi_valid_i),
    .bi_req_valid_o(bi_req_valid_o),
    .bi_req_o(bi_req_o),
    .bi_line_valid_i(bi_line_valid_i),
    .bi_line_i(bi_line_i),
    .sweep_result_valid_o(sweep_result_valid_o),
    .sweep_result_set_o(sweep_result_set_o),
    .sweep_result_done_ways_o(sweep_result_done_ways_o),
    .sweep_result_complete_o(sweep_result_complete_o),
    .mon_query_valid_o(mon_query_valid_o),
    .mon_query_agent_o(mon_query_agent_o),
    .mon_query_line_o(mon_query_line_o),
    .mon_armed_i(mon_armed_i),
    .mon_update_valid_o(mon_update_valid_o),
    .mon_update_o(mon_update_o),
    .peer_mon_update_valid_i(peer_mon_update_valid_i),
    .peer_mon_update_i(peer_mon_update_i),
    .err_o(err_o),
    .perf_o(perf_o),
    .ecc_corrected_o(ecc_corrected_o)
  );

  // TRANSACTIONS
  typedef enum int {
    TXN_WAIT,  // behind its line's chain or a back-invalidation
    TXN_QUEUED,  // in an issue queue
    TXN_FLIGHT,  // in the pipe
    TXN_REPLAY,
    TXN_COMP_WAIT,
    TXN_HOLD,  // first pass done, way held until completion
    TXN_DONE
  } txn_phase_e;

  class txn_c;
    int unsigned id;
    slot_t slot;
    req_info_t req;
    txn_phase_e phase;
    pipe_kind_e kind;
    longint unsigned due;
    longint unsigned created;
    logic holds_way;
    way_t way;
    logic victimized;  // an older op took its line as a victim while it was in the pipe
    logic armed;  // monitor state that its P4 decision must see
    snp_summary_t summary;
  endclass

  class flight_c;
    txn_c txn;
    pipe_kind_e kind;
    longint unsigned accepted;
  endclass

  // TESTBENCH STATE
  string test_name;
  string report_name;  // name in the pass line, for a test run in another build
  int unsigned seed;
  logic verbose;
  int unsigned errors = 0;
  longint unsigned max_cycles;
  int unsigned txn_count = 0;
  int unsigned max_active;
  int unsigned issue_percent;
  int unsigned done_delay_max;
  logic all_requests = 1'b0;  // add the read-once, clean, write and exclusive requests

  entry_t dir[SfSets][SfWays];
  way_mask_t held[SfSets];
  longint unsigned released_at[SfSets][SfWays];
  way_mask_t busy_next[SfSets];
  logic busy_dirty[SfSets];

  txn_c chains[line_t][$];
  txn_c active[$];
  txn_c hi_queue[$];
  txn_c lo_queue[$];
  flight_c flight[$];
  txn_c hi_shown;
  txn_c lo_shown;
  txn_c hi_waiting[$];  // accepted, held in the arbiter until P0
  txn_c lo_waiting[$];
  logic slot_used[TrkEntries];

  int unsigned bi_used = 0;
  int unsigned bi_lines[line_t];
  line_t bi_release_line[$];
  longint unsigned bi_release_at[$];
  logic bi_squeeze = 1'b0;

  // Back-invalidation request that the op now in P4 sends from P5 in the next cycle
  logic expect_bi = 1'b0;
  backinv_req_t expect_bi_req;
  agent_mask_t expect_bi_holders;
  int unsigned peer_bi_sent = 0;
  int unsigned peer_bi_percent = 0;  // how often the other pipe sends a request it may send
  logic peer_bi_legal = 1'b0;  // the other pipe saw a free entry and no request in the last cycle

  // Exclusive monitors, kept as fb_atomic keeps them from the pipe's updates
  logic monitor_valid[NumAgents];
  line_t monitor_line[NumAgents];
  logic s_mon_query_valid;
  agent_t s_mon_query_agent;
  line_t s_mon_query_line;

  // Error injection bookkeeping
  int unsigned probe_of[BanksPerPipe][SfWays];
  logic probe_known[BanksPerPipe][SfWays];
  int unsigned ecc_expected[set_t][way_t];
  int unsigned ecc_seen[set_t][way_t];
  logic allow_ecc_reports = 1'b0;

  // Coverage of the scenarios that the directed tests rely on
  int unsigned seen_victims = 0;
  int unsigned seen_replays[replay_e];
  int unsigned seen_coarse = 0;
  int unsigned seen_forward = 0;
  int unsigned seen_mig_grant = 0;
  int unsigned seen_same_set[int unsigned];
  int unsigned seen_monitor_bypass = 0;  // answer changed by an update while the StoreExcl was at P3

  // Sampled at the clock edge, before the DUT updates
  logic s_hi_accept;
  logic s_lo_accept;
  logic s_hi_issue;
  logic s_sweep_issue;
  logic s_lo_issue;
  logic s_result_valid;
  pipe_result_t s_result;
  logic s_snoop_valid;
  snoop_job_t s_snoop;
  logic s_bi_valid;
  backinv_req_t s_bi;
  int unsigned s_bi_free;
  logic s_peer_bi_valid;
  int unsigned last_bi_free;  // the samples of the cycle before
  int unsigned older_bi_free;  // and of the one before that
  int unsigned last_bi_sent;  // requests of both pipes
  logic last_peer_bi_valid;
  logic last_bi_valid;
  logic s_victim_valid;
  line_t s_victim_line;
  logic s_p5_valid;
  line_t s_p5_line;
  logic s_mon_update_valid;
  mon_update_t s_mon_update;
  logic s_peer_mon_valid;
  mon_update_t s_peer_mon;
  err_event_t s_err;
  int unsigned s_ecc_corrected;
  logic s_sweep_outputs;
  logic s_sweep_accept;
  logic s_sweep_result_valid;
  set_t s_sweep_result_set;
  logic s_sweep_result_complete;
  way_mask_t s_sweep_result_done;
  perf_vec_t s_perf;
  way_mask_t s_move_to_p4;  // free way that the sweep op in P4 moves into
  way_mask_t s_move_to_p5;

  // Way initialization and way drain sweeps, played in place of the sweep engine
  set_t sweep_sets[$];
  way_mask_t sweep_sets_done[$];
  set_t sweep_pending[$];
  way_mask_t sweep_pending_done[$];
  way_mask_t sweep_init = '0;
  way_mask_t sweep_drain = '0;
  longint unsigned sweep_entered_at = 0;  // last sweep op into P0
  longint unsigned sweep_offered_at = 0;  // cycle before the watched move's set was offered

  // Way drain bookkeeping
  longint unsigned touched_at[SfSets][SfWays];  // last P4 of an op that wrote or hit the way
  int unsigned body_lost[set_t][way_t];  // uncorrectable body injected and not yet read
  int unsigned seen_moves = 0;
  int unsigned seen_drain_bi = 0;
  int unsigned seen_body_drain = 0;
  int unsigned seen_move_distance[int unsigned];
  logic watch_valid = 1'b0;  // moved line whose lookup distance to the move is recorded
  line_t watch_line;
  logic sweep_shown = 1'b0;
  logic s_init_done;
  set_t s_busy_query_set;
  int unsigned stall_streak = 0;
  set_t last_accept_set[$];

  // HELPERS
  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %s: too many errors", report_name);
      $fatal(1, "stopping after %0d errors", errors);
    end
  endfunction

  // A field that disagrees on every op of one kind is counted once, so that other faults still show
  int unsigned repeats[string];

  function automatic void fail_kind(string kind, string message);
    if (repeats.exists(kind)) begin
      repeats[kind]++;
      return;
    end
    repeats[kind] = 1;
    fail(message);
  endfunction

  function automatic set_t make_set(int unsigned row, int unsigned bank);
    set_t set;
    set = set_t'((row << (BankW + 1)) | (bank << 1) | PipeIndex);
    return set;
  endfunction

  function automatic line_t make_line(tag_t tag, set_t set);
    return {tag, set};
  endfunction

  function automatic int unsigned bank_of(set_t set);
    return int'(set[BankW:1]);
  endfunction

  function automatic int unsigned row_of(set_t set);
    return int'(set[SetW-1:BankW+1]);
  endfunction

  function automatic int find_way(line_t line);
    set_t set = line_set(line);
    for (int way = 0; way < SfWays; way++) begin
      if (way_live_i[way] && dir[set][way].valid && dir[set][way].tag == line_tag(line)) return way;
    end
    return -1;
  endfunction

  function automatic entry_t entry_of(line_t line);
    int way = find_way(line);
    return (way < 0) ? empty_entry() : dir[line_set(line)][way];
  endfunction

  function automatic logic line_busy(line_t line);
    return chains.exists(line) || bi_lines.exists(line);
  endfunction

  function automatic int free_slot();
    for (int slot = 0; slot < TrkEntries; slot++) begin
      if (!slot_used[slot]) return slot;
    end
    return -1;
  endfunction

  function automatic agent_t random_agent();
    return agent_t'($urandom_range(NumAgents - 1));
  endfunction

  // -1 when every agent is covered, as under a full coarse vector
  function automatic int agent_not_covered(entry_t entry);
    for (int attempt = 0; attempt < 64; attempt++) begin
      agent_t agent = random_agent();
      if (!covered(entry, agent)) return int'(agent);
    end
    return -1;
  endfunction

  function automatic agent_t agent_not_named(entry_t entry);
    agent_t agent = random_agent();
    for (int attempt = 0; attempt < 64 && named(entry, agent); attempt++) agent = random_agent();
    return agent;
  endfunction

  function automatic string mask_text(agent_mask_t mask);
    return $sformatf("%h", mask);
  endfunction

  // TRACKER: NEW TRANSACTIONS
  function automatic txn_c new_txn(req_op_e opcode, line_t line, agent_t agent);
    txn_c txn = new();
    int   slot = free_slot();
    if (slot < 0) begin
      fail("testbench ran out of tracker slots");
      return null;
    end
    slot_used[slot] = 1'b1;
    txn.id = txn_count++;
    txn.slot = slot_t'(slot);
    txn.req = '0;
    txn.req.opcode = opcode;
    txn.req.src = agent;
    txn.req.txn_id = txn_t'($urandom);
    txn.req.line = line;
    txn.req.qos = class_t'($urandom);
    txn.kind = PIPE_LOOKUP;
    txn.phase = TXN_WAIT;
    txn.created = cycle;
    txn.due = cycle;
    txn.holds_way = 1'b0;
    txn.victimized = 1'b0;
    txn.armed = 1'b0;
    txn.summary = '0;
    chains[line].push_back(txn);
    active.push_back(txn);
    return txn;
  endfunction

  function automatic pipe_op_t op_of(txn_c txn);
    pipe_op_t op = '0;
    op.kind = txn.kind;
    op.slot = txn.slot;
    op.req  = txn.req;
    op.way  = txn.way;
    op.snp  = txn.summary;
    return op;
  endfunction

  // Requests from the agents' point of view: reads from agents the entry does not name
  function automatic txn_c random_request(line_t line);
    entry_t entry = entry_of(line);
    int unsigned pick = $urandom_range(99);
    agent_t agent;
    req_op_e opcode;
    if (!entry.valid) begin
      agent = random_agent();
      if (pick < 45) opcode = REQ_READ_SHARED;
      else if (pick < 65) opcode = REQ_READ_UNIQUE;
      else if (pick < 75) opcode = REQ_UPGRADE;
      else if (pick < 85) opcode = REQ_EVICT_CLEAN;
      else opcode = REQ_EVICT_DIRTY;
    end else if (pick < 45 && agent_not_covered(entry) >= 0) begin
      opcode = (pick < 30) ? REQ_READ_SHARED : REQ_READ_UNIQUE;
      agent  = agent_t'(agent_not_covered(entry));
    end else if (pick < 60) begin
      opcode = REQ_UPGRADE;
      agent  = pick_holder(entry, 75);
    end else if (pick < 80) begin
      opcode = REQ_EVICT_CLEAN;
      agent  = pick_holder(entry, 75);
    end else begin
      opcode = REQ_EVICT_DIRTY;
      agent = (entry.state inside {DIR_SD, DIR_UX} && $urandom_range(99) < 75) ? entry.owner :
          agent_not_named(entry);
    end
    if (all_requests && $urandom_range(99) < 40) begin
      int reader = agent_not_covered(entry);
      pick = $urandom_range(99);
      if (pick < 12) begin
        agent_t armed_agents[$];
        foreach (monitor_valid[candidate]) begin
          if (monitor_armed(agent_t'(candidate), line)) armed_agents.push_back(agent_t'(candidate));
        end
        opcode = REQ_STORE_EXCL;
        agent  = (armed_agents.size() != 0 && $urandom_range(99) < 70) ?
            armed_agents[$urandom_range(armed_agents.size() - 1)] : pick_holder(entry, 50);
      end else if (reader < 0) begin
        opcode = REQ_CLEAN_INVALID;
      end else if (pick < 25) begin
        opcode = REQ_READ_EXCL;
        agent  = (entry.valid && entry.state inside {DIR_SD, DIR_UX} && pick < 8) ? entry.owner
                                                                                 : agent_t'(reader);
      end else begin
        agent = agent_t'(reader);
        if (pick < 45) opcode = REQ_READ_ONCE;
        else if (pick < 60) opcode = REQ_CLEAN_SHARED;
        else if (pick < 75) opcode = REQ_CLEAN_INVALID;
        else if (pick < 85) opcode = REQ_WRITE_UNIQUE_FULL;
        else if (pick < 93) opcode = REQ_WRITE_UNIQUE_PTL;
        else opcode = REQ_ATOMIC;
      end
    end
    return new_txn(opcode, line, agent);
  endfunction

  function automatic agent_t pick_holder(entry_t entry, int unsigned percent);
    agent_t choices[$];
    for (int agent = 0; agent < NumAgents; agent++) begin
      if (named(entry, agent_t'(agent))) choices.push_back(agent_t'(agent));
    end
    if (choices.size() == 0 || $urandom_range(99) >= percent) return agent_not_named(entry);
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // TRACKER: BUSY MASK
  function automatic void hold_way(txn_c txn, way_t way);
    set_t set = line_set(txn.req.line);
    if (held[set][way])
      fail(
          $sformatf(
          "set %0h way %0d taken by slot %0d while another transaction holds it", set, way, txn.slot
          ));
    txn.holds_way = 1'b1;
    txn.way = way;
    held[set][way] = 1'b1;
    busy_next[set][way] = 1'b1;
    busy_dirty[set] = 1'b1;
  endfunction

  function automatic void release_way(txn_c txn);
    set_t set = line_set(txn.req.line);
    if (!txn.holds_way) return;
    held[set][txn.way] = 1'b0;
    released_at[set][txn.way] = cycle;
    busy_next[set][txn.way] = 1'b0;
    busy_dirty[set] = 1'b1;
    txn.holds_way = 1'b0;
  endfunction

  function automatic logic maybe_busy(set_t set, int way);
    return held[set][way] || (released_at[set][way] != 0 && cycle - released_at[set][way] <= BusyWindow);
  endfunction

  // TRACKER: COMPLETION
  function automatic void finish_txn(txn_c txn);
    line_t line = txn.req.line;
    release_way(txn);
    txn.phase = TXN_DONE;
    slot_used[txn.slot] = 1'b0;
    if (chains.exists(line)) begin
      if (chains[line].size() == 0 || chains[line][0] != txn)
        fail("transaction finished out of chain order");
      else void'(chains[line].pop_front());
      if (chains[line].size() == 0) chains.delete(line);
    end
    foreach (active[index]) begin
      if (active[index] == txn) begin
        active.delete(index);
        break;
      end
    end
  endfunction

  // A victim line goes to back-invalidation, and a later transaction on it waits
  function automatic void start_backinv(line_t line);
    if (bi_lines.exists(line)) fail($sformatf("line %h victimized twice", line));
    bi_lines[line] = 1;
    bi_release_line.push_back(line);
    bi_release_at.push_back(cycle + 8 + $urandom_range(60));
    foreach (flight[index]) begin
      if (flight[index].txn.req.line == line && flight[index].kind == PIPE_LOOKUP) begin
        flight[index].txn.victimized = 1'b1;
      end
    end
    foreach (hi_waiting[index]) begin
      if (hi_waiting[index].req.line == line && hi_waiting[index].kind == PIPE_LOOKUP) begin
        hi_waiting[index].victimized = 1'b1;
      end
    end
    foreach (lo_waiting[index]) begin
      if (lo_waiting[index].req.line == line && lo_waiting[index].kind == PIPE_LOOKUP) begin
        lo_waiting[index].victimized = 1'b1;
      end
    end
    if (chains.exists(line)) begin
      txn_c head = chains[line][0];
      if (head.phase inside {TXN_HOLD, TXN_COMP_WAIT}) begin
        fail($sformatf("line %h victimized while slot %0d holds it", line, head.slot));
      end
      if (head.phase == TXN_QUEUED) begin
        foreach (lo_queue[index]) begin
          if (lo_queue[index] == head) begin
            lo_queue.delete(index);
            break;
          end
        end
        foreach (hi_queue[index]) begin
          if (hi_queue[index] == head) begin
            hi_queue.delete(index);
            break;
          end
        end
        if (lo_shown == head) lo_shown = null;
        if (hi_shown == head) hi_shown = null;
        head.phase = TXN_WAIT;
      end
    end
  endfunction

  // A lookup that an older op did not victimize one to four cycles ahead replays only while its
  // line has a back-invalidation entry at its P2. One held in the arbiter until the release, or
  // issued in the cycle of the release or the one before, finds none there and goes on; the
  // tracker takes such a result as stale.
  function automatic void forget_victim(line_t line);
    foreach (flight[index]) begin
      if (flight[index].txn.req.line == line && flight[index].accepted + 1 >= cycle)
        flight[index].txn.victimized = 1'b0;
    end
    foreach (hi_waiting[index]) begin
      if (hi_waiting[index].req.line == line) hi_waiting[index].victimized = 1'b0;
    end
    foreach (lo_waiting[index]) begin
      if (lo_waiting[index].req.line == line) lo_waiting[index].victimized = 1'b0;
    end
  endfunction

  // CHECKS ON ONE RESULT
  function automatic void check_victim_choice(txn_c txn, way_t way, logic valid_victim);
    set_t set = line_set(txn.req.line);
    logic any_invalid = 1'b0;
    logic any_unique = 1'b0;
    for (int candidate = 0; candidate < SfWays; candidate++) begin
      if (way_alloc_i[candidate] && !maybe_busy(set, candidate)) begin
        if (!dir[set][candidate].valid) any_invalid = 1'b1;
        else if (dir[set][candidate].state == DIR_UX) any_unique = 1'b1;
      end
    end
    if (!way_alloc_i[way])
      fail($sformatf("slot %0d allocated way %0d, which is not enabled", txn.slot, way));
    if (held[set][way]) begin
      fail($sformatf(
           "slot %0d in set %0h took way %0d that an older transaction holds",
           txn.slot,
           set,
           way
           ));
    end
    if (valid_victim && any_invalid) begin
      fail($sformatf("slot %0d victimized way %0d while an invalid way was free", txn.slot, way));
    end
    if (valid_victim && any_unique && dir[set][way].state != DIR_UX) begin
      fail($sformatf("slot %0d victimized a shared way %0d while a UX way was free", txn.slot, way
           ));
    end
  endfunction

  function automatic void check_replay(txn_c txn);
    set_t set = line_set(txn.req.line);
    logic any_free = 1'b0;
    logic any_invalid = 1'b0;
    for (int way = 0; way < SfWays; way++) begin
      if (way_alloc_i[way] && !maybe_busy(set, way)) begin
        any_free = 1'b1;
        if (!dir[set][way].valid) any_invalid = 1'b1;
      end
    end
    if (s_snoop_valid || s_mon_update_valid) begin
      fail($sformatf("replayed slot %0d also sent a snoop or monitor update", txn.slot));
    end
    if (txn.kind != PIPE_LOOKUP)
      fail($sformatf("completion pass of slot %0d was replayed", txn.slot));
    if (txn.victimized) return;
    case (s_result.replay)
      REPLAY_HIT_VICTIMIZED:
      fail($sformatf(
           "slot %0d replayed as victimized, but no older op took line %h", txn.slot, txn.req.line
           ));
      REPLAY_ALL_BUSY:
      if (any_free) fail($sformatf("slot %0d replayed as all busy with a free way", txn.slot));
      REPLAY_NO_BI: begin
        // The count is read at P3. Own requests leaving P5 in that cycle and this one, the
        // other pipe's in that cycle and, if the count before let it, one assumed in this one
        // take entries, and pipe 1 leaves one for pipe 0.
        if (last_bi_free >= PipeIndex + 1 + (last_bi_valid ? 1 : 0) + (s_bi_valid ? 1 : 0) +
                            (last_peer_bi_valid ? 1 : 0) + (older_bi_free >= 2 - PipeIndex ? 1 : 0))
          fail($sformatf("slot %0d replayed for lack of a back-invalidation entry", txn.slot));
        if (any_invalid)
          fail($sformatf("slot %0d replayed for a victim while an invalid way was free", txn.slot));
      end
      default: fail($sformatf("slot %0d wait_backinv without a victimized line", txn.slot));
    endcase
    // Only a lookup that allocates can wait for a way or a back-invalidation entry
    if (!first_pass(empty_entry(), 1'b0, txn.req, line_tag(txn.req.line), cfg_i, txn.armed).allocate ||
        find_way(txn.req.line) >= 0) begin
      fail($sformatf("slot %0d %s on line %h needs no way but was replayed (%s)", txn.slot,
                     txn.req.opcode.name(), txn.req.line, s_result.replay.name()));
    end
  endfunction

  function automatic void check_fields(txn_c txn, expect_t outcome);
    agent_mask_t requester = agent_bit(txn.req.src);
    string who = $sformatf(
        "slot %0d %s from %0d line %h", txn.slot, txn.req.opcode.name(), txn.req.src, txn.req.line
    );
    if (s_result.snoop_sent != outcome.snoop)
      fail_kind($sformatf("check 1 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                "%s: snoop_sent %0b", who, s_result.snoop_sent));
    if (s_snoop_valid != outcome.snoop) begin
      fail_kind($sformatf("check 2 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                "%s: snoop job %0b, expected %0b", who, s_snoop_valid, outcome.snoop));
    end else if (outcome.snoop) begin
      agent_mask_t seen = job_targets(s_snoop);
      agent_mask_t wanted = outcome.targets;
      if (s_snoop.opcode != outcome.snoop_op) begin
        fail_kind($sformatf("check 3 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                  "%s: snoop %s, expected %s", who, s_snoop.opcode.name(), outcome.snoop_op.name()
                  ));
      end
      if (seen != wanted) begin
        fail_kind($sformatf("check 4 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                  "%s: snoop targets %s, expected %s", who, mask_text(seen), mask_text(wanted)));
      end
      if (s_snoop.slot != txn.slot || s_snoop.line != txn.req.line)
        fail_kind($sformatf("check 5 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                  "%s: snoop slot or line", who));
      if (outcome.forward && (s_snoop.fwd_agent != txn.req.src || s_snoop.fwd_txn_id != txn.req.txn_id)) begin
        fail_kind($sformatf("check 6 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                  "%s: forward to %0d txn %0d", who, s_snoop.fwd_agent, s_snoop.fwd_txn_id));
      end
      if (outcome.forward) seen_forward++;
    end
    if (txn.kind == PIPE_LOOKUP && outcome.check_data && s_result.data_src != outcome.data_src) begin
      fail_kind(
          $sformatf("check 7 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
          "%s: data from %s, expected %s", who, s_result.data_src.name(), outcome.data_src.name()));
    end
    if (outcome.check_rsp && s_result.rsp_op != outcome.rsp_op) begin
      fail_kind($sformatf("check 8 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                "%s: response %s, expected %s", who, s_result.rsp_op.name(), outcome.rsp_op.name()
                ));
    end
    if (outcome.check_grant && s_result.grant != outcome.grant) begin
      fail_kind($sformatf("check 9 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                "%s: grant %s, expected %s", who, s_result.grant.name(), outcome.grant.name()));
    end
    if (outcome.check_comp_ack && s_result.need_comp_ack != outcome.comp_ack) begin
      fail_kind($sformatf("check 10 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                "%s: need_comp_ack %0b", who, s_result.need_comp_ack));
    end
    if (txn.kind == PIPE_LOOKUP && s_result.need_comp_pass != outcome.comp_pass) begin
      fail_kind($sformatf("check 11 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                "%s: need_comp_pass %0b", who, s_result.need_comp_pass));
    end
    if (outcome.check_write_memory && s_result.write_memory != outcome.write_memory) begin
      fail_kind($sformatf("check 12 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                "%s: write_memory %0b", who, s_result.write_memory));
    end
    if (txn.kind == PIPE_LOOKUP && outcome.data_src inside {DATA_MEMORY, DATA_FORWARD} &&
        s_result.cancel_spec != outcome.forward) begin
      fail_kind("cancel_spec", $sformatf("%s: cancel_spec %0b", who, s_result.cancel_spec));
    end
    if (txn.kind == PIPE_LOOKUP && s_result.snoop_requester != (outcome.snoop && outcome.targets[txn.req.src])) begin
      fail_kind("snoop_requester", $sformatf("%s: snoop_requester %0b", who, s_result.snoop_requester));
    end
    if (s_result.tag_lost_set) fail_kind("tag_lost", $sformatf("%s: tag-lost set reported", who));
    if (s_result.rsp_err)
      fail_kind($sformatf("check 14 %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                "%s: error response", who));
    if (outcome.mon_kind != MON_NONE) begin
      if (!s_mon_update_valid || s_mon_update.kind != outcome.mon_kind || s_mon_update.line != txn.req.line
          || s_mon_update.agent != txn.req.src) begin
        fail_kind($sformatf("monitor %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                  "%s: no %s for the requester on the line", who, outcome.mon_kind.name()));
      end
    end else if (s_mon_update_valid) begin
      fail_kind($sformatf("monitor none %s %s", txn.req.opcode.name(), txn.kind.name()), $sformatf(
                "%s: monitor update %s not expected", who, s_mon_update.kind.name()));
    end
  endfunction

  function automatic void check_result(flight_c item);
    txn_c txn = item.txn;
    line_t line = txn.req.line;
    set_t set = line_set(line);
    int way = find_way(line);
    logic hit = (way >= 0);
    expect_t outcome;

    if (verbose) begin
      $display("%0d: result slot %0d hit %0b way %0d prior %s replay %s data %s snoop %0b bi %0b",
               cycle, s_result.slot, s_result.hit, s_result.way, s_result.prior_state.name(),
               s_result.replay.name(), s_result.data_src.name(), s_snoop_valid, s_bi_valid);
    end
    if (s_result.slot != txn.slot || s_result.kind != item.kind) begin
      fail($sformatf(
           "result slot %0d kind %s, expected slot %0d kind %s",
           s_result.slot,
           s_result.kind.name(),
           txn.slot,
           item.kind.name()
           ));
      return;
    end
    if (cycle != item.accepted + Latency) begin
      fail($sformatf("slot %0d result %0d cycles after issue", txn.slot, cycle - item.accepted));
    end

    if (s_result.replay != REPLAY_NONE || s_result.wait_backinv) begin
      seen_replays[s_result.replay]++;
      check_replay(txn);
      txn.phase = TXN_REPLAY;
      txn.victimized = 1'b0;
      txn.due = cycle + 2 + $urandom_range(12);
      return;
    end
    if (txn.victimized)
      fail($sformatf("slot %0d went on although an older op victimized line %h", txn.slot, line));

    if (item.kind == PIPE_COMPLETE) begin
      if (!hit || way != txn.way) begin
        fail($sformatf("completion pass of slot %0d lost its entry", txn.slot));
        return;
      end
      outcome = completion_pass(dir[set][way], txn.req.opcode, txn.summary);
    end else begin
      outcome =
          first_pass(hit ? dir[set][way] : empty_entry(), hit, txn.req, line_tag(line), cfg_i, txn.armed);
    end

    // An allocating miss may report hit with prior state I, because the way field is then valid
    if (s_result.hit != hit && !(outcome.allocate && s_result.prior_state == DIR_I)) begin
      fail($sformatf(
           "slot %0d %s line %h: hit %0b, model %0b",
           txn.slot,
           txn.req.opcode.name(),
           line,
           s_result.hit,
           hit
           ));
    end
    if (hit && s_result.way != way_t'(way))
      fail($sformatf("slot %0d hit way %0d, model way %0d", txn.slot, s_result.way, way));
    if (!hit && s_result.prior_state != DIR_I)
      fail($sformatf("slot %0d missed with prior state %s", txn.slot, s_result.prior_state.name()));
    if (hit && s_result.prior_state != dir[set][way].state) begin
      fail($sformatf(
           "slot %0d prior state %s, model %s",
           txn.slot,
           s_result.prior_state.name(),
           dir[set][way].state.name()
           ));
    end
    check_fields(txn, outcome);

    // Allocation and victim
    if (outcome.allocate) begin
      way_t   chosen = s_result.way;
      entry_t victim = dir[set][chosen];
      logic   valid_victim = victim.valid && way_live_i[chosen];
      check_victim_choice(txn, chosen, valid_victim);
      if (valid_victim) begin
        line_t victim_line = make_line(victim.tag, set);
        seen_victims++;
        expect_bi = 1'b1;
        expect_bi_req = '0;
        expect_bi_req.line = victim_line;
        expect_bi_req.reason = BI_VICTIM;
        expect_bi_req.state = victim.state;
        expect_bi_req.owner = victim.owner;
        expect_bi_holders = holders(victim);
      end
      dir[set][chosen] = outcome.next;
      touched_at[set][chosen] = cycle;
      hold_way(txn, chosen);
    end else begin
      if (hit) begin
        touched_at[set][way] = cycle;
        if (outcome.change) dir[set][way] = outcome.next;
        if (item.kind == PIPE_LOOKUP) hold_way(txn, way_t'(way));
      end
    end
    if (outcome.next.coarse && outcome.change) seen_coarse++;
    if (outcome.next.mig_grant && outcome.change && item.kind == PIPE_LOOKUP) seen_mig_grant++;

    // Next step of the transaction
    if (outcome.comp_pass) begin
      txn.phase = TXN_COMP_WAIT;
      txn.due = cycle + 3 + $urandom_range(30);
      txn.summary = random_summary(txn.req.opcode, dir[set][txn.way]);
    end else begin
      txn.phase = TXN_HOLD;
      txn.due   = cycle + 1 + $urandom_range(done_delay_max);
    end
  endfunction

  function automatic snp_summary_t random_summary(req_op_e opcode, entry_t entry);
    snp_summary_t summary = '0;
    summary.count = 1;
    if (opcode inside {REQ_READ_ONCE, REQ_CLEAN_SHARED}) begin
      // A clean owner keeps E or S, a dirty one keeps S after sending its data, any may be gone
      case ($urandom_range(2))
        0: summary.owner_kept = (entry.state == DIR_UX && $urandom_range(1)) ? ST_E : ST_S;
        1: begin
          summary.owner_kept = ST_S;
          summary.data_to_home = 1'b1;
          summary.dirty = 1'b1;
        end
        default: summary.owner_kept = ST_I;
      endcase
      return summary;
    end
    case ($urandom_range(3))
      0: begin
        summary.forwarded = 1'b1;
        summary.owner_kept = ST_S;
      end
      1: begin
        summary.forwarded = 1'b1;
        summary.owner_kept = ST_O;
        summary.dirty = 1'b1;
      end
      2: begin
        summary.forwarded = 1'b1;
        summary.owner_kept = ST_I;
        summary.data_to_home = 1'b1;
        summary.dirty = 1'b1;
      end
      default: begin
        summary.owner_kept = ST_I;
      end
    endcase
    return summary;
  endfunction

  // PER-CYCLE WORK
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    s_hi_accept = hi_valid_i && hi_ready_o;
    s_lo_accept = lo_valid_i && lo_ready_o;
    s_hi_issue = u_dut.u_arb.grant[0];
    s_sweep_issue = u_dut.u_arb.grant[1];
    s_lo_issue = u_dut.u_arb.grant[2];
    s_result_valid = result_valid_o;
    s_result = result_o;
    s_snoop_valid = snoop_job_valid_o;
    s_snoop = snoop_job_o;
    s_bi_valid = bi_req_valid_o;
    s_bi = bi_req_o;
    s_bi_free = bi_free_count_i;
    s_peer_bi_valid = peer_bi_valid_i;
    s_victim_valid = victim_query_valid_o;
    s_victim_line = victim_query_line_o;
    s_p5_valid = p5_victim_valid_o;
    s_p5_line = p5_victim_line_o;
    s_mon_update_valid = mon_update_valid_o;
    s_mon_update = mon_update_o;
    s_peer_mon_valid = peer_mon_update_valid_i;
    s_peer_mon = peer_mon_update_i;
    s_mon_query_valid = mon_query_valid_o;
    s_mon_query_agent = mon_query_agent_o;
    s_mon_query_line = mon_query_line_o;
    s_err = err_o;
    s_ecc_corrected = ecc_corrected_o;
    s_sweep_outputs = sweep_flag_valid_o;
    s_sweep_accept = sweep_valid_i && sweep_ready_o;
    s_sweep_result_valid = sweep_result_valid_o;
    s_sweep_result_set = sweep_result_set_o;
    s_sweep_result_complete = sweep_result_complete_o;
    s_sweep_result_done = sweep_result_done_ways_o;
    s_perf = perf_o;
    s_move_to_p5 = s_move_to_p4;
    s_move_to_p4 = u_dut.sweep_op ? u_dut.sweep_move_to : '0;
    s_init_done = init_done_o;
    s_busy_query_set = busy_query_set_o;
  end

  // One copy of the cycle work, so that the sequences below only wait for it
  event stepped;
  logic running = 1'b0;

  always @(negedge clk_i) begin
    if (running) begin
      cycle_work();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  function automatic void cycle_work();
    sf_probe_pkg::cycle = cycle;

    // Busy mask as the tracker registered it
    foreach (busy_dirty[set]) begin
      if (busy_dirty[set]) begin
        busy_by_set[set] = busy_next[set];
        busy_dirty[set]  = 1'b0;
      end
    end

    if (!s_init_done && (s_hi_accept || s_lo_accept))
      fail("op accepted before initialization finished");
    if (s_sweep_outputs && sweep_drain == '0)
      fail("busy way flagged by the initialization of a way that is not live");
    sweep_step();

    // Accept, then issue at P0 from the arbiter's hold register or straight from the port
    if ((hi_valid_i || lo_valid_i || hi_waiting.size() != 0 || lo_waiting.size() != 0) &&
        !s_hi_issue && !s_lo_issue && s_init_done) stall_streak++;
    else stall_streak = 0;
    if (s_hi_accept) begin
      accept(hi_shown, hi_queue);
      hi_waiting.push_back(hi_shown);
      hi_shown = null;
    end
    if (s_lo_accept) begin
      accept(lo_shown, lo_queue);
      lo_waiting.push_back(lo_shown);
      lo_shown = null;
    end
    if (s_hi_issue) begin
      if (hi_waiting.size() == 0) fail("high-priority op issued that was not accepted");
      else issue(hi_waiting.pop_front());
    end
    if (s_lo_issue) begin
      if (lo_waiting.size() == 0) fail("lookup issued that was not accepted");
      else issue(lo_waiting.pop_front());
    end
    if (hi_waiting.size() > 1 || lo_waiting.size() > 1) fail("more than one op held per port");
    if (stall_streak > 6) fail($sformatf("pipe issued nothing for %0d cycles", stall_streak));

    // The busy mask is asked for the set of the op in P1
    foreach (flight[index]) begin
      if (flight[index].accepted + 1 == cycle && s_busy_query_set != line_set(flight[index].txn.req.line)) begin
        fail_kind("busy query", $sformatf("busy mask asked for set %0h while slot %0d in P1 has set %0h",
                                          s_busy_query_set, flight[index].txn.slot,
                                          line_set(flight[index].txn.req.line)));
      end
    end

    // P5 back-invalidation, then the P4 outputs
    check_backinv();
    if (s_result_valid) begin
      if (flight.size() == 0) fail("result without an op in the pipe");
      else begin
        flight_c item = flight.pop_front();
        check_result(item);
      end
    end else if (flight.size() != 0 && cycle > flight[0].accepted + Latency) begin
      fail($sformatf("no result for slot %0d", flight[0].txn.slot));
      void'(flight.pop_front());
    end else if (s_snoop_valid || s_mon_update_valid) begin
      fail("snoop job or monitor update without a result");
    end
    check_errors();
    monitor_step();

    // Back-invalidation entries free after their own delay
    for (int index = bi_release_at.size() - 1; index >= 0; index--) begin
      if (bi_release_at[index] <= cycle) begin
        forget_victim(bi_release_line[index]);
        bi_lines.delete(bi_release_line[index]);
        bi_release_line.delete(index);
        bi_release_at.delete(index);
        bi_used--;
      end
    end

    advance_txns();
    older_bi_free = last_bi_free;
    last_bi_free = s_bi_free;
    last_peer_bi_valid = s_peer_bi_valid;
    last_bi_valid = s_bi_valid;
    drive();
  endfunction

  function automatic void accept(txn_c txn, ref txn_c queue[$]);
    if (txn == null) begin
      fail("accepted an op that was not shown");
      return;
    end
    foreach (queue[index]) begin
      if (queue[index] == txn) begin
        queue.delete(index);
        break;
      end
    end
    txn.phase = TXN_FLIGHT;
  endfunction

  function automatic void issue(txn_c txn);
    flight_c item = new();
    if (txn == null) return;
    item.txn = txn;
    item.kind = txn.kind;
    item.accepted = cycle;
    if (verbose) begin
      $display("%0d: issue slot %0d %s %s from %0d line %h", cycle, txn.slot, txn.kind.name(),
               txn.req.opcode.name(), txn.req.src, txn.req.line);
    end
    flight.push_back(item);
    // A lookup that goes ahead of the move gives no distance
    if (watch_valid && txn.req.line == watch_line) begin
      if (sweep_entered_at > sweep_offered_at && cycle > sweep_entered_at)
        seen_move_distance[cycle - sweep_entered_at]++;
      watch_valid = 1'b0;
    end
    foreach (last_accept_set[distance]) begin
      if (last_accept_set[distance] == line_set(txn.req.line)) seen_same_set[distance+1]++;
    end
    last_accept_set.push_front(line_set(txn.req.line));
    if (last_accept_set.size() > 4) void'(last_accept_set.pop_back());
  endfunction

  // The P4 victim leaves P5 as the request, the victim query and the registered victim line
  // together. Pipe 0, the other one, takes the first free entry when both send in one cycle.
  function automatic void check_backinv();
    int unsigned needed = (s_bi_valid ? 1 : 0) + (s_peer_bi_valid ? 1 : 0);
    int unsigned free_before = BiEntries - bi_used;
    if (s_bi_valid != expect_bi) begin
      fail($sformatf("back-invalidation request %0b at P5, expected %0b", s_bi_valid, expect_bi));
    end else if (expect_bi) begin
      if (s_bi.line != expect_bi_req.line || s_bi.reason != expect_bi_req.reason ||
          s_bi.state != expect_bi_req.state) begin
        fail($sformatf("victim %h %s %s, expected %h %s", s_bi.line, s_bi.reason.name(),
                       s_bi.state.name(), expect_bi_req.line, expect_bi_req.state.name()));
      end
      if (expect_bi_req.state inside {DIR_SD, DIR_UX} && s_bi.owner != expect_bi_req.owner)
        fail("victim owner");
      if ((decode_sharers(s_bi.sharers) |
           (expect_bi_req.state inside {DIR_SD, DIR_UX} ? agent_bit(s_bi.owner) : '0)) !=
          expect_bi_holders) begin
        fail($sformatf("victim holders %s, expected %s", mask_text(decode_sharers(s_bi.sharers)),
                       mask_text(expect_bi_holders)));
      end
    end
    if (s_victim_valid != s_bi_valid || (s_bi_valid && s_victim_line != s_bi.line))
      fail("victim query to the tracker does not follow the back-invalidation request");
    if (s_p5_valid != s_bi_valid || (s_bi_valid && s_p5_line != s_bi.line))
      fail("registered P5 victim does not follow the back-invalidation request");
    if (BiEntries - bi_used < needed) begin
      fail($sformatf("%0d back-invalidation requests with %0d entries free", needed,
                     BiEntries - bi_used));
    end
    if (s_peer_bi_valid) begin
      line_t line = make_line(tag_t'(32'h5000 + peer_bi_sent++), set_t'(PipeIndex ? 0 : 1));
      bi_used++;
      bi_lines[line] = 1;
      bi_release_line.push_back(line);
      bi_release_at.push_back(cycle + 4 + $urandom_range(40));
    end
    if (s_bi_valid) begin
      bi_used++;
      start_backinv(s_bi.line);
    end
    // The other pipe decides on the count of the cycle before, as the pipe does, and is taken as
    // counting every request of both pipes in that cycle and this one
    peer_bi_legal = free_before >= 1 + needed && last_bi_free >= 2 + last_bi_sent + needed;
    last_bi_sent = needed;
    expect_bi = 1'b0;
  endfunction

  function automatic void check_errors();
    if (!s_err.valid) begin
      if (s_ecc_corrected != 0) fail($sformatf("%0d corrected ways without an error event", s_ecc_corrected));
      return;
    end
    if (s_err.code == ERR_ECC_BODY_UNCORR && body_lost.exists(s_err.set) &&
        body_lost[s_err.set].exists(s_err.way)) begin
      body_lost[s_err.set].delete(s_err.way);
      if (body_lost[s_err.set].size() == 0) body_lost.delete(s_err.set);
      return;
    end
    if (!allow_ecc_reports || s_err.code != ERR_ECC_CORRECTED || s_err.fatal) begin
      fail($sformatf("error event %s set %0h way %0d", s_err.code.name(), s_err.set, s_err.way));
    end else if (!ecc_expected.exists(
            s_err.set
        ) || !ecc_expected[s_err.set].exists(
            s_err.way
        )) begin
      fail($sformatf(
           "corrected error reported at set %0h way %0d where none is pending", s_err.set, s_err.way
           ));
    end else if (ecc_seen.exists(s_err.set) && ecc_seen[s_err.set].exists(s_err.way)) begin
      fail($sformatf(
           "error at set %0h way %0d reported twice, so it was not corrected in place",
           s_err.set,
           s_err.way
           ));
    end else begin
      // One lookup corrects every pending flip of its set, reports the lowest way and counts the
      // others as further events
      int unsigned pending = 0;
      foreach (ecc_expected[set, way]) begin
        if (set == s_err.set && !(ecc_seen.exists(set) && ecc_seen[set].exists(way))) pending++;
      end
      foreach (ecc_expected[set, way]) begin
        if (set == s_err.set && !(ecc_seen.exists(set) && ecc_seen[set].exists(way)) &&
            way < s_err.way) begin
          fail($sformatf("corrected error reported at way %0d of set %0h, not at lowest way %0d",
                         s_err.way, s_err.set, way));
        end
      end
      if (s_err.extra != ErrExtraW'(pending - 1) || s_ecc_corrected != pending) begin
        fail($sformatf("set %0h: %0d further events and %0d corrected ways, expected %0d and %0d",
                       s_err.set, s_err.extra, s_ecc_corrected, pending - 1, pending));
      end
      foreach (ecc_expected[set, way]) begin
        if (set == s_err.set) ecc_seen[set][way] = 1;
      end
    end
  endfunction

  function automatic void advance_txns();
    foreach (active[index]) begin
      txn_c txn = active[index];
      if (cycle - txn.created > 20000)
        fail($sformatf("slot %0d line %h made no progress", txn.slot, txn.req.line));
    end
    for (int index = 0; index < active.size(); index++) begin
      txn_c txn = active[index];
      case (txn.phase)
        TXN_WAIT: begin
          if (chains[txn.req.line][0] == txn && !bi_lines.exists(
                  txn.req.line
              ) && txn.due <= cycle) begin
            txn.phase = TXN_QUEUED;
            lo_queue.push_back(txn);
          end
        end
        TXN_REPLAY: begin
          if (!bi_lines.exists(txn.req.line) && txn.due <= cycle) begin
            txn.phase = TXN_QUEUED;
            hi_queue.push_back(txn);
          end
        end
        TXN_COMP_WAIT: begin
          if (txn.due <= cycle) begin
            txn.kind  = PIPE_COMPLETE;
            txn.phase = TXN_QUEUED;
            hi_queue.push_back(txn);
          end
        end
        TXN_HOLD: begin
          if (txn.due <= cycle) begin
            finish_txn(txn);
            index--;
          end
        end
        default: ;
      endcase
    end
  endfunction

  // One set at a time goes through the sweep port; a set that is not complete is sent again
  function automatic void sweep_step();
    if (s_sweep_accept) begin
      sweep_pending.push_back(sweep_sets.pop_front());
      sweep_pending_done.push_back(sweep_sets_done.pop_front());
      sweep_shown = 1'b0;
    end
    if (s_sweep_issue) sweep_entered_at = cycle;
    if (!s_sweep_result_valid && (s_perf[PERF_DRAIN_MOVED] || s_perf[PERF_DRAIN_BACKINV]))
      fail("drain event without a sweep result");
    if (s_sweep_result_valid) begin
      if (sweep_pending.size() == 0 || sweep_pending[0] != s_sweep_result_set) begin
        fail($sformatf("sweep result for set %0h not expected", s_sweep_result_set));
      end else begin
        set_t set = sweep_pending.pop_front();
        way_mask_t done_before = sweep_pending_done.pop_front();
        drain_result(set, done_before);
        if (!s_sweep_result_complete) begin
          sweep_sets.push_back(set);
          sweep_sets_done.push_back(s_sweep_result_done);
        end
      end
    end
    sweep_shown = sweep_shown || sweep_sets.size() != 0;
    sweep_valid_i = sweep_shown;
    sweep_op_i = '0;
    if (sweep_shown) begin
      sweep_op_i.kind = PIPE_SWEEP;
      sweep_op_i.req.line = make_line('0, sweep_sets[0]);
      sweep_op_i.sweep.init_ways = sweep_init;
      sweep_op_i.sweep.drain_ways = sweep_drain;
      sweep_op_i.sweep_done_ways = sweep_sets_done[0];
    end
  endfunction

  // A free way may be passed over only while the tracker may still hold it or an op close ahead
  // touched it
  function automatic logic way_free(set_t set, int way);
    return way_alloc_i[way] && !sweep_drain[way] && !dir[set][way].valid && !maybe_busy(set, way) &&
        !(touched_at[set][way] != 0 && cycle - touched_at[set][way] <= 6);
  endfunction

  // The sweep result leaves P5 with the back-invalidation and the registered counters of the same
  // op, and ahead of the P4 result of the op behind it
  function automatic void drain_result(set_t set, way_mask_t done_before);
    way_mask_t newly = s_sweep_result_done & ~done_before & sweep_drain;
    int source = -1;
    logic moved = s_perf[PERF_DRAIN_MOVED];
    logic drained = s_perf[PERF_DRAIN_BACKINV];
    if (done_before & ~s_sweep_result_done & ~s_move_to_p5)
      fail($sformatf("set %0h lost done ways", set));
    for (int way = 0; way < SfWays; way++) begin
      if (newly[way] && dir[set][way].valid) begin
        if (source >= 0) fail($sformatf("set %0h drained ways %0d and %0d in one visit", set, source, way));
        source = way;
      end
    end
    if (moved && drained) fail("one visit both moved and back-invalidated");
    if ((moved || drained) != (source >= 0)) begin
      fail($sformatf("set %0h: moved %0b, back-invalidated %0b, drained way %0d", set, moved,
                     drained, source));
      return;
    end
    if (s_move_to_p5 != '0 && !moved) fail("move target without a move");
    if (moved) begin
      int target = -1;
      for (int way = 0; way < SfWays; way++) begin
        if (s_move_to_p5[way]) target = way;
      end
      if (!$onehot(s_move_to_p5)) begin
        fail($sformatf("move target mask %h", s_move_to_p5));
        return;
      end
      if (!way_alloc_i[target] || sweep_drain[target] || dir[set][target].valid || held[set][target])
        fail($sformatf("set %0h moved way %0d into way %0d, which is not free", set, source, target));
      for (int way = 0; way < target; way++) begin
        if (way_free(set, way))
          fail($sformatf("set %0h moved into way %0d past free way %0d", set, target, way));
      end
      if (body_lost.exists(set) && body_lost[set].exists(way_t'(source)))
        fail($sformatf("set %0h way %0d moved with an uncorrectable body", set, source));
      if (verbose) $display("%0d: set %0h way %0d moved to way %0d", cycle, set, source, target);
      dir[set][target] = dir[set][source];
      dir[set][source] = empty_entry();
      touched_at[set][target] = cycle - 1;
      touched_at[set][source] = cycle - 1;
      seen_moves++;
    end
    if (drained) begin
      entry_t entry = dir[set][source];
      logic lost = body_lost.exists(set) && body_lost[set].exists(way_t'(source));
      if (!lost) begin
        for (int way = 0; way < SfWays; way++) begin
          if (way_free(set, way))
            fail($sformatf("set %0h way %0d back-invalidated with way %0d free", set, source, way));
        end
      end
      if (expect_bi) fail("two back-invalidations expected from one P5");
      expect_bi = 1'b1;
      expect_bi_req = '0;
      expect_bi_req.line = make_line(entry.tag, set);
      expect_bi_req.reason = BI_DRAIN;
      expect_bi_req.state = lost ? DIR_SA : entry.state;
      expect_bi_req.owner = entry.owner;
      expect_bi_holders = lost ? '0 : holders(entry);
      dir[set][source] = empty_entry();
      touched_at[set][source] = cycle - 1;
      seen_drain_bi++;
      if (lost) seen_body_drain++;
    end
  endfunction

  // Updates at P4 take effect for the next answer, the other pipe's first because it is pipe 0.
  // A query at P2 is answered in the next cycle, and the answer used at P4 also covers the
  // updates made while the op was at P3.
  function automatic void monitor_update(mon_update_t update);
    for (int agent = 0; agent < NumAgents; agent++) begin
      case (update.kind)
        MON_ARM:
        if (agent == update.agent) begin
          monitor_valid[agent] = 1'b1;
          monitor_line[agent]  = update.line;
        end
        MON_CLEAR_LINE:
        if (agent != update.agent && monitor_line[agent] == update.line) begin
          monitor_valid[agent] = 1'b0;
        end
        MON_CLEAR_AGENT: if (agent == update.agent) monitor_valid[agent] = 1'b0;
        default: ;
      endcase
    end
  endfunction

  function automatic void monitor_step();
    if (s_peer_mon_valid) monitor_update(s_peer_mon);
    if (s_mon_update_valid) monitor_update(s_mon_update);
    foreach (flight[index]) begin
      txn_c txn = flight[index].txn;
      if (flight[index].kind != PIPE_LOOKUP || txn.req.opcode != REQ_STORE_EXCL) continue;
      if (flight[index].accepted + 2 == cycle) begin
        if (!s_mon_query_valid || s_mon_query_agent != txn.req.src || s_mon_query_line != txn.req.line) begin
          fail($sformatf("slot %0d StoreExcl did not query its monitor at P2", txn.slot));
        end
        txn.armed = monitor_armed(txn.req.src, txn.req.line);
      end
      if (flight[index].accepted + 3 == cycle) begin
        if (txn.armed != monitor_armed(txn.req.src, txn.req.line)) seen_monitor_bypass++;
        txn.armed = monitor_armed(txn.req.src, txn.req.line);
      end
    end
  endfunction

  // The other pipe moves a monitor to one of its own lines now and then, often that of a
  // StoreExcl that is about to enter P3
  function automatic void drive_peer_monitor();
    set_t set = set_t'($urandom_range(SfSets - 1));
    agent_t agent = random_agent();
    logic aimed = 1'b0;
    foreach (flight[index]) begin
      if (flight[index].accepted + 2 == cycle && flight[index].kind == PIPE_LOOKUP &&
          flight[index].txn.req.opcode == REQ_STORE_EXCL && $urandom_range(99) < 40) begin
        agent = flight[index].txn.req.src;
        aimed = 1'b1;
      end
    end
    peer_mon_update_valid_i = all_requests && (aimed || $urandom_range(99) < 3);
    peer_mon_update_i = '0;
    if (peer_mon_update_valid_i) begin
      set[0] = ~PipeIndex[0];
      peer_mon_update_i.kind = ($urandom_range(3) == 0) ? MON_CLEAR_AGENT : MON_ARM;
      peer_mon_update_i.agent = agent;
      peer_mon_update_i.line = make_line(tag_t'($urandom_range(15)), set);
    end
  endfunction

  function automatic logic monitor_armed(agent_t agent, line_t line);
    return monitor_valid[agent] && monitor_line[agent] == line;
  endfunction

  // An op stays on its port until taken
  function automatic void drive();
    if (hi_shown == null && hi_queue.size() != 0) hi_shown = hi_queue[0];
    if (lo_shown == null && lo_queue.size() != 0) lo_shown = lo_queue[0];
    hi_valid_i = (hi_shown != null);
    hi_op_i = hi_valid_i ? op_of(hi_shown) : '0;
    lo_valid_i = (lo_shown != null);
    lo_op_i = lo_valid_i ? op_of(lo_shown) : '0;
    bi_free_count_i = (BiW + 1)'(BiEntries - bi_used);
    if (bi_squeeze && bi_free_count_i > 1) bi_free_count_i = (BiW + 1)'($urandom_range(1));
    peer_bi_valid_i = peer_bi_legal && ($urandom_range(99) < peer_bi_percent);
    bi_line_valid_i = '0;
    foreach (bi_release_line[index]) begin
      bi_line_valid_i[index] = 1'b1;
      bi_line_i[index] = bi_release_line[index];
    end
    mon_armed_i = s_mon_query_valid ? monitor_armed(s_mon_query_agent, s_mon_query_line) : 1'($urandom);
    drive_peer_monitor();
  endfunction

  // SEQUENCES
  task automatic run_cycles(int unsigned count);
    repeat (count) step();
  endtask

  // The other pipe stops sending, so that its entries free as well
  task automatic drain();
    int unsigned saved = peer_bi_percent;
    peer_bi_percent = 0;
    while (active.size() != 0 || bi_used != 0) begin
      step();
      if (cycle > max_cycles) break;
    end
    if (cycle <= max_cycles) run_cycles(BusyWindow + 2);
    peer_bi_percent = saved;
  endtask

  task automatic wait_phase(txn_c txn, txn_phase_e phase);
    while (txn != null && txn.phase != phase && txn.phase != TXN_DONE && cycle <= max_cycles)
      step();
  endtask

  task automatic serial(req_op_e opcode, line_t line, agent_t agent);
    txn_c txn = new_txn(opcode, line, agent);
    wait_phase(txn, TXN_DONE);
  endtask

  // Owner answers: 0 kept S, 1 kept O, 2 from its eviction buffer, 3 in I without forwarding
  task automatic forwarded_read(line_t line, agent_t agent, int unsigned answer);
    txn_c txn = new_txn(REQ_READ_SHARED, line, agent);
    wait_phase(txn, TXN_COMP_WAIT);
    if (txn == null || txn.phase != TXN_COMP_WAIT) return;
    txn.summary = '0;
    txn.summary.count = 1;
    txn.summary.forwarded = (answer != 3);
    txn.summary.owner_kept = (answer == 0) ? ST_S : (answer == 1) ? ST_O : ST_I;
    txn.summary.data_to_home = (answer == 2);
    txn.summary.dirty = (answer == 1 || answer == 2);
    wait_phase(txn, TXN_DONE);
  endtask

  function automatic line_t test_line(int unsigned index, set_t set);
    return make_line(tag_t'(32'h100 + index), set);
  endfunction

  task automatic random_traffic(set_t sets[$], int unsigned lines_per_set, int unsigned ops);
    int unsigned issued = 0;
    while (issued < ops && cycle <= max_cycles) begin
      if (active.size() < max_active && $urandom_range(99) < issue_percent) begin
        set_t  set = sets[$urandom_range(sets.size()-1)];
        line_t line = test_line($urandom_range(lines_per_set - 1), set);
        if (!line_busy(line) && free_slot() >= 0) begin
          void'(random_request(line));
          issued++;
        end
      end
      if (test_name != "sf_pipe_dead_way" && $urandom_range(999) < 5) bi_squeeze = !bi_squeeze;
      step();
    end
    bi_squeeze = 1'b0;
  endtask

  // Every valid entry is read once more by a ReadUnique, whose snoop names its holders
  task automatic audit();
    for (int set = 0; set < SfSets; set++) begin
      for (int way = 0; way < SfWays; way++) begin
        if (dir[set][way].valid && way_live_i[way]) begin
          line_t line = make_line(dir[set][way].tag, set_t'(set));
          int agent = agent_not_covered(dir[set][way]);
          agent_t reader = (agent < 0) ? agent_not_named(dir[set][way]) : agent_t'(agent);
          while (free_slot() < 0 && cycle <= max_cycles) step();
          void'(new_txn(REQ_READ_UNIQUE, line, reader));
        end
      end
    end
    drain();
  endtask

  // MACRO MAP
  // With one way allocatable, a miss writes that way alone, which ties each probe to a bank and way.
  task automatic map_macros(way_mask_t ways);
    way_mask_t saved = way_alloc_i;
    if (sf_probe_pkg::count != BanksPerPipe * SfWays) begin
      fail($sformatf(
           "found %0d snoop-filter macros, expected one per bank and way (%0d)",
           sf_probe_pkg::count,
           BanksPerPipe * SfWays
           ));
      return;
    end
    for (int bank = 0; bank < BanksPerPipe; bank++) begin
      set_t set = make_set(200, bank);
      for (int way = 0; way < SfWays; way++) begin
        line_t line = make_line(tag_t'(32'h7000 + way), set);
        int unsigned written[$];
        if (!ways[way]) continue;
        way_alloc_i = '0;
        way_alloc_i[way] = 1'b1;
        sf_probe_pkg::writes.delete();
        serial(REQ_READ_SHARED, line, agent_t'(1));
        foreach (sf_probe_pkg::writes[index]) begin
          if (sf_probe_pkg::writes[index].row == row_of(set))
            written.push_back(sf_probe_pkg::writes[index].id);
        end
        written = written.unique();
        if (written.size() != 1) begin
          fail($sformatf(
               "allocation in bank %0d way %0d wrote %0d macros", bank, way, written.size()));
        end else begin
          probe_of[bank][way] = written[0];
          probe_known[bank][way] = 1'b1;
        end
        way_alloc_i = saved;
        serial(REQ_EVICT_CLEAN, line, agent_t'(1));
      end
    end
    way_alloc_i = saved;
    drain();
  endtask

  task automatic inject_flip(set_t set, way_t way);
    logic [127:0] value;
    int unsigned bank = bank_of(set);
    if (!probe_known[bank][way]) return;
    // The entry's two codewords fill the low bits of the row, so one flip there is one correctable error
    value = '0;
    value[$urandom_range(DirTagCodeW+DirBodyCodeW-1)] = 1'b1;
    sf_probe_pkg::access (sf_probe_pkg::PROBE_FLIP, probe_of[bank][way], row_of(set), value);
    ecc_expected[set][way] = 1;
  endtask

  // TESTS
  task automatic test_basic();
    set_t set = make_set(3, 1);
    line_t line = test_line(0, set);
    agent_t agents[8];
    foreach (agents[index]) agents[index] = agent_t'((index * 5 + 2) % NumAgents);

    // Miss, forwarded read with each owner answer, shared reads up to the coarse vector
    for (int answer = 0; answer < 4; answer++) begin
      serial(REQ_READ_SHARED, line, agents[0]);
      forwarded_read(line, agents[1], answer);
      for (int index = 2; index < 8; index++) serial(REQ_READ_SHARED, line, agents[index]);
      serial(REQ_UPGRADE, line, agents[2]);
      serial(REQ_EVICT_DIRTY, line, agents[3]);
      serial(REQ_EVICT_DIRTY, line, agents[2]);
      serial(REQ_EVICT_CLEAN, line, agents[4]);
    end

    // Upgrade from a sharer that only a coarse group covers is served as ReadUnique
    serial(REQ_READ_SHARED, line, agents[0]);
    for (int index = 1; index < 7; index++) serial(REQ_READ_SHARED, line, agents[index]);
    serial(REQ_UPGRADE, line, agent_t'(agents[2] ^ 1));
    serial(REQ_EVICT_CLEAN, line, agents[5]);

    // Fill the set past its ways to force victims
    for (int index = 1; index <= SfWays + 4; index++)
      serial(REQ_READ_SHARED, test_line(index, set), agents[0]);
    for (int index = 1; index <= SfWays + 4; index++)
      serial(REQ_READ_UNIQUE, test_line(index, set), agents[1]);

    // Migratory grant after a dirty read and an upgrade by the reader
    cfg_i.migratory_enable = 1'b1;
    cfg_i.migratory_threshold = 2'd1;
    begin
      line_t hot = test_line(40, make_set(4, 2));
      serial(REQ_READ_SHARED, hot, agents[0]);
      forwarded_read(hot, agents[1], 1);
      serial(REQ_UPGRADE, hot, agents[1]);
      serial(REQ_READ_SHARED, hot, agents[2]);
    end
    cfg_i.migratory_enable = 1'b0;
    drain();

    if (seen_victims == 0) fail("no victim was taken");
    if (IsLarge && seen_coarse == 0) fail("the sharer field never became coarse");
    if (seen_forward == 0) fail("no forwarding snoop was sent");
    if (seen_mig_grant == 0) fail("no migratory grant was seen");
  endtask

  // Back-to-back ops on one set: the younger must never victimize the older op's way
  task automatic test_set_conflict();
    for (int round = 0; round < 24; round++) begin
      set_t set = make_set(10 + round, round % BanksPerPipe);
      int unsigned gap = 1 + round % 4;
      int unique_index = SfWays - 1 - (round % SfWays);
      txn_c older;
      txn_c younger;

      // Every way valid, one of them UX and the rest SC
      for (int index = 0; index < SfWays; index++) begin
        line_t line = test_line(index, set);
        serial(REQ_READ_SHARED, line, agent_t'(1));
        if (index != unique_index) serial(REQ_READ_SHARED, line, agent_t'(2));
      end
      drain();

      // Older op holds the UX way, or allocates, in the cycle before the younger miss
      if (round % 2 == 0)
        older = new_txn(REQ_EVICT_CLEAN, test_line(unique_index, set), agent_t'(9));
      else older = new_txn(REQ_READ_SHARED, test_line(100 + round, set), agent_t'(3));
      older.due = cycle;
      run_cycles(gap);
      younger = new_txn(REQ_READ_SHARED, test_line(200 + round, set), agent_t'(4));
      drain();
    end
    if (seen_same_set.size() == 0) fail("no back-to-back same-set issue was seen");

    // One invalid way and two misses one or two cycles apart: the younger must not take the way
    // that the older one allocates
    for (int round = 0; round < 16; round++) begin
      set_t set = make_set(40 + round, round % BanksPerPipe);
      int unsigned gap = 1 + round % 2;
      int free_index = round % SfWays;
      txn_c older;
      for (int index = 0; index < SfWays; index++) begin
        serial(REQ_READ_SHARED, test_line(index, set), agent_t'(1));
      end
      serial(REQ_EVICT_CLEAN, test_line(free_index, set), agent_t'(1));
      drain();
      older = new_txn(REQ_READ_SHARED, test_line(300 + round, set), agent_t'(3));
      older.due = cycle;
      run_cycles(gap);
      void'(new_txn(REQ_READ_SHARED, test_line(400 + round, set), agent_t'(4)));
      drain();
    end
  endtask

  // Victims in back-to-back cycles against a nearly full back-invalidation table, with the
  // other pipe sending in some rounds
  task automatic test_bi_full();
    set_t sets[2];
    for (int round = 0; round < 24; round++) begin
      int unsigned spare = 2 + round % 3;
      sets[0] = make_set(70 + round, round % BanksPerPipe);
      sets[1] = make_set(70 + round, (round + 1 + round / 8) % BanksPerPipe);
      foreach (sets[index]) begin
        for (int line = 0; line < SfWays; line++) begin
          serial(REQ_READ_SHARED, test_line(100 * round + 20 * index + line, sets[index]), agent_t'(1));
        end
      end
      drain();
      while (BiEntries - bi_used > spare) begin
        line_t line = make_line(tag_t'(32'h6000 + peer_bi_sent++), set_t'(PipeIndex ? 0 : 1));
        bi_used++;
        bi_lines[line] = 1;
        bi_release_line.push_back(line);
        bi_release_at.push_back(cycle + 30 + $urandom_range(30));
      end
      peer_bi_percent = (round % 2 == 0) ? 0 : 40;
      foreach (sets[index]) begin
        txn_c txn = new_txn(REQ_READ_UNIQUE, test_line(100 * round + 20 * index + 18, sets[index]),
                            agent_t'(2));
      end
      drain();
    end
    peer_bi_percent = 5;
    if (!seen_replays.exists(REPLAY_NO_BI)) fail("no replay for a full back-invalidation table");

    // A lookup that reaches the pipe while its line is under back-invalidation, as one admitted
    // in the cycle of the victim choice can, must replay
    for (int round = 0; round < 8; round++) begin
      set_t set = make_set(100 + round, round % BanksPerPipe);
      line_t line = test_line(round, set);
      txn_c txn;
      if (round % 2 == 1) serial(REQ_READ_SHARED, line, agent_t'(5));
      drain();
      bi_used++;
      bi_lines[line] = 1;
      bi_release_line.push_back(line);
      bi_release_at.push_back(cycle + 40);
      txn = new_txn(REQ_READ_SHARED, line, agent_t'(6));
      txn.phase = TXN_QUEUED;
      txn.victimized = 1'b1;
      lo_queue.push_back(txn);
      drain();
    end
    if (!seen_replays.exists(REPLAY_HIT_VICTIMIZED))
      fail("no replay for a lookup of a line under back-invalidation");
  endtask

  task automatic test_random();
    set_t sets[$];
    sets.push_back(make_set(20, 0));
    sets.push_back(make_set(20, 1));
    sets.push_back(make_set(21, 0));
    max_active = TrkEntries * 3 / 4;
    done_delay_max = 160;
    random_traffic(sets, 2 * SfWays, 4000);
    drain();
    audit();
    for (int distance = 1; distance <= 4; distance++) begin
      if (!seen_same_set.exists(distance))
        fail($sformatf("no same-set issue at distance %0d", distance));
    end
    if (seen_victims == 0) fail("no victim was taken");
    if (!seen_replays.exists(REPLAY_ALL_BUSY)) fail("no all-busy replay");
  endtask

  // A StoreExcl one cycle behind a ReadExcl of the same agent on another line of the pipe, so the
  // monitor moves while the StoreExcl is at P3
  task automatic monitor_moves();
    for (int round = 0; round < 8; round++) begin
      line_t line = test_line(0, make_set(52 + round, round % BanksPerPipe));
      line_t other = test_line(1, make_set(60 + round, (round + 1) % BanksPerPipe));
      agent_t agent = agent_t'(round + 3);
      serial(REQ_READ_EXCL, line, agent);
      drain();
      void'(new_txn(REQ_READ_EXCL, other, agent));
      void'(new_txn(REQ_STORE_EXCL, line, agent));
      drain();
    end
  endtask

  // Every request type the decision table serves without exclusive monitors armed
  task automatic test_requests();
    set_t sets[$];
    sets.push_back(make_set(50, 1));
    sets.push_back(make_set(50, 2));
    sets.push_back(make_set(51, 1));
    monitor_moves();
    if (seen_monitor_bypass == 0) fail("no StoreExcl saw its monitor move at P3");
    all_requests = 1'b1;
    random_traffic(sets, SfWays + SfWays / 2, 4000);
    drain();
    audit();
    $display("%0d StoreExcl answers changed by an update made at their P3", seen_monitor_bypass);
  endtask

  // A disabled way that holds garbage and copies of live entries must raise nothing and never hit
  task automatic test_dead_way();
    int unsigned dead = SfWays - 3;
    set_t sets[$];
    sets.push_back(make_set(30, 0));
    sets.push_back(make_set(30, 3));
    sets.push_back(make_set(31, 3));
    map_macros('1);
    way_live_i[dead]  = 1'b0;
    way_alloc_i[dead] = 1'b0;
    random_traffic(sets, SfWays, 600);
    drain();
    fill_dead_way(dead);
    random_traffic(sets, SfWays, 1500);
    drain();
    audit();
    fill_dead_way(dead);
    audit();

    // Enable the way under traffic, and keep it dead until every set has been initialized
    sweep_init = '0;
    sweep_init[dead] = 1'b1;
    for (int row = 0; row < SetsPerBank; row++) begin
      for (int bank = 0; bank < BanksPerPipe; bank++) begin
        sweep_sets.push_back(make_set(row, bank));
        sweep_sets_done.push_back('0);
      end
    end
    while ((sweep_sets.size() != 0 || sweep_pending.size() != 0) && cycle <= max_cycles) begin
      random_traffic(sets, SfWays, 20);
    end
    drain();
    way_live_i[dead] = 1'b1;
    way_alloc_i[dead] = 1'b1;
    random_traffic(sets, SfWays + 2, 1500);
    drain();
    audit();
    if (seen_victims == 0) fail("no victim was taken");
  endtask

  task automatic fill_dead_way(int unsigned dead);
    for (int bank = 0; bank < BanksPerPipe; bank++) begin
      if (!probe_known[bank][dead]) continue;
      for (int row = 0; row < SetsPerBank; row++) begin
        logic [127:0] value = {$urandom, $urandom, $urandom, $urandom};
        set_t set = make_set(row, bank);
        for (int way = 0; way < SfWays; way++) begin
          if (way != dead && dir[set][way].valid && probe_known[bank][way]) begin
            sf_probe_pkg::access (sf_probe_pkg::PROBE_READ, probe_of[bank][way], row, value);
          end
        end
        sf_probe_pkg::access (sf_probe_pkg::PROBE_WRITE, probe_of[bank][dead], row, value);
      end
    end
  endtask

  // One flipped bit in each of one or several ways of a set
  task automatic test_ecc();
    set_t sets[$];
    sets.push_back(make_set(40, 0));
    sets.push_back(make_set(40, 2));
    sets.push_back(make_set(41, 3));
    map_macros('1);
    allow_ecc_reports = 1'b1;
    for (int round = 0; round < 8; round++) begin
      random_traffic(sets, SfWays + 4, 300);
      drain();
      // From the fifth round on, several ways of a set carry one flip each
      foreach (sets[index]) begin
        int unsigned flips = (round < 4) ? 1 : 2 + round % 3;
        int unsigned first = $urandom_range(SfWays - 1);
        for (int flip = 0; flip < flips; flip++) begin
          inject_flip(sets[index], way_t'((first + 3 * flip) % SfWays));
        end
      end
      foreach (sets[index]) serial(REQ_EVICT_CLEAN, test_line(999, sets[index]), agent_t'(0));
      drain();
      foreach (ecc_expected[set, way]) begin
        if (!ecc_seen.exists(set) || !ecc_seen[set].exists(way)) begin
          fail($sformatf("no corrected error reported for set %0h way %0d", set, way));
        end
      end
      ecc_expected.delete();
      ecc_seen.delete();
    end
    audit();
  endtask

  // WAY DRAIN
  task automatic sweep_sets_wait(set_t sets[$]);
    foreach (sets[index]) begin
      sweep_sets.push_back(sets[index]);
      sweep_sets_done.push_back('0);
    end
  endtask

  function automatic logic sweep_idle();
    return sweep_sets.size() == 0 && sweep_pending.size() == 0;
  endfunction

  // Two flipped bits in the body codeword of a way, which the next read finds uncorrectable
  task automatic inject_body_loss(set_t set, way_t way);
    logic [127:0] value = '0;
    int unsigned first = $urandom_range(DirBodyCodeW - 2);
    int unsigned bank = bank_of(set);
    if (!probe_known[bank][way]) begin
      fail($sformatf("no macro known for bank %0d way %0d", bank, way));
      return;
    end
    value[DirTagCodeW+first] = 1'b1;
    value[DirTagCodeW+first+1+$urandom_range(DirBodyCodeW-2-first)] = 1'b1;
    sf_probe_pkg::access (sf_probe_pkg::PROBE_FLIP, probe_of[bank][way], row_of(set), value);
    body_lost[set][way] = 1;
  endtask

  // One set drained per round: a move with a lookup of the moved line or a miss behind it, a
  // full set that falls back to back-invalidation, and a lost body in the draining way
  task automatic test_drain();
    set_t sets[$];
    map_macros('1);
    for (int round = 0; round < 28; round++) begin
      set_t set = make_set(80 + round, round % BanksPerPipe);
      int unsigned kind = (round < 14) ? 0 : (round < 18) ? 1 : (round < 23) ? 2 : 3;
      int unsigned gap = round % 7;
      int unsigned drained = (round * 5 + 2) % SfWays;
      line_t moved_line;
      txn_c txn;
      set_t one[$];

      for (int index = 0; index < SfWays; index++) begin
        serial(REQ_READ_SHARED, test_line(index, set), agent_t'(1));
        if (index % 3 == 1) serial(REQ_READ_SHARED, test_line(index, set), agent_t'(7));
        if (index % 3 == 2) serial(REQ_READ_UNIQUE, test_line(index, set), agent_t'(5));
      end
      drain();

      // Free one or two ways for a move, never the draining one
      if (kind <= 1 || kind == 3) begin
        int unsigned frees = 1 + round % 2;
        for (int free = 0; free < frees; free++) begin
          int unsigned way = (drained + 3 + 4 * free + round) % SfWays;
          if (way == drained) way = (way + 1) % SfWays;
          if (dir[set][way].valid) begin
            entry_t entry = dir[set][way];
            line_t line = make_line(entry.tag, set);
            for (int agent = 0; agent < NumAgents; agent++) begin
              if (named(entry, agent_t'(agent)))
                serial(entry.state inside {DIR_SD, DIR_UX} ? REQ_EVICT_DIRTY : REQ_EVICT_CLEAN,
                       line, agent_t'(agent));
              if (!dir[set][way].valid) break;
            end
          end
        end
        drain();
      end
      if (!dir[set][drained].valid) begin
        fail($sformatf("round %0d: set %0h way %0d holds nothing to drain", round, set, drained));
        continue;
      end
      if (kind == 3) inject_body_loss(set, way_t'(drained));

      moved_line = make_line(dir[set][drained].tag, set);
      way_alloc_i[drained] = 1'b0;
      sweep_drain = '0;
      sweep_drain[drained] = 1'b1;
      one.delete();
      one.push_back(set);
      run_cycles(3);
      sweep_offered_at = cycle;
      sweep_sets_wait(one);

      // A lookup offered with the sweep op loses P0 to it and follows one cycle behind. One made
      // after the sweep op's issue reaches P0 two cycles later at the earliest.
      if (gap != 0 || kind != 0) begin
        while (sweep_entered_at <= sweep_offered_at && cycle <= max_cycles) step();
        if (gap > 1) run_cycles(gap - 1);
      end
      if (kind == 0) begin
        int agent = agent_not_covered(entry_of(moved_line));
        watch_valid = 1'b1;
        watch_line = moved_line;
        txn = new_txn(REQ_READ_SHARED, moved_line,
                      (agent < 0) ? agent_t'(9) : agent_t'(agent));
        txn.due = cycle;
      end else if (kind == 1) begin
        txn = new_txn(REQ_READ_SHARED, test_line(200 + round, set), agent_t'(3));
        txn.due = cycle;
      end
      while (!sweep_idle() && cycle <= max_cycles) step();
      drain();
      watch_valid = 1'b0;
      if (dir[set][drained].valid) fail($sformatf("set %0h way %0d not drained", set, drained));
      way_alloc_i = '1;
      sweep_drain = '0;
    end
    audit();

    // Drains under random traffic, with the back-invalidation table squeezed now and then
    sets.push_back(make_set(90, 0));
    sets.push_back(make_set(90, 1));
    sets.push_back(make_set(91, 2));
    max_active = TrkEntries / 2;
    for (int pass = 0; pass < 6; pass++) begin
      int unsigned drained = (pass * 7 + 1) % SfWays;
      random_traffic(sets, SfWays + 4, 400);
      drain();
      way_alloc_i[drained] = 1'b0;
      run_cycles(3);
      sweep_drain = '0;
      sweep_drain[drained] = 1'b1;
      sweep_sets_wait(sets);
      while (!sweep_idle() && cycle <= max_cycles) random_traffic(sets, SfWays + 4, 4);
      drain();
      foreach (sets[index]) begin
        if (dir[sets[index]][drained].valid)
          fail($sformatf("set %0h way %0d not drained", sets[index], drained));
      end
      way_alloc_i = '1;
      sweep_drain = '0;
    end
    audit();

    $display("way drain: %0d moved, %0d back-invalidated (%0d with a lost body)", seen_moves,
             seen_drain_bi, seen_body_drain);
    foreach (seen_move_distance[distance])
      $display("lookups of a moved line %0d cycles behind the move: %0d", distance,
               seen_move_distance[distance]);
    if (seen_moves == 0) fail("no entry was moved");
    if (seen_drain_bi == 0) fail("no drain fell back to back-invalidation");
    if (seen_body_drain == 0) fail("no entry with a lost body was back-invalidated");
    if (body_lost.size() != 0) fail("an injected body loss was never reported");
    for (int distance = 1; distance <= 4; distance++) begin
      if (!seen_move_distance.exists(distance))
        fail($sformatf("no lookup of a moved line %0d cycles behind the move", distance));
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sf_pipe_basic";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    max_active = 40;
    issue_percent = 60;
    done_delay_max = 40;
    peer_bi_percent = 5;

    cfg_i = cfg_default();
    way_live_i = '1;
    way_alloc_i = '1;
    hi_valid_i = 1'b0;
    hi_op_i = '0;
    lo_valid_i = 1'b0;
    lo_op_i = '0;
    sweep_valid_i = 1'b0;
    sweep_op_i = '0;
    bi_free_count_i = BiEntries;
    mon_armed_i = 1'b0;
    foreach (busy_by_set[set]) begin
      busy_by_set[set] = '0;
      busy_next[set] = '0;
      busy_dirty[set] = 1'b0;
      held[set] = '0;
      for (int way = 0; way < SfWays; way++) begin
        dir[set][way] = empty_entry();
        released_at[set][way] = 0;
        touched_at[set][way] = 0;
      end
    end
    foreach (slot_used[slot]) slot_used[slot] = 1'b0;
    foreach (monitor_valid[agent]) begin
      monitor_valid[agent] = 1'b0;
      monitor_line[agent]  = '0;
    end
    foreach (probe_known[bank, way]) probe_known[bank][way] = 1'b0;

    // Reset, then initialization with a lookup waiting at the port
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    lo_valid_i = 1'b1;
    while (!init_done_o) begin
      @(negedge clk_i);
      if (lo_ready_o && !init_done_o) fail("lookup port ready during initialization");
      if (cycle > 2000) begin
        $display("TEST FAILED: %s: initialization never finished", report_name);
        $fatal(1, "watchdog");
      end
    end
    lo_valid_i = 1'b0;
    $display("initialization done after %0d cycles", cycle);
    running = 1'b1;

    case (test_name)
      "sf_pipe_basic": test_basic();
      "sf_pipe_set_conflict": test_set_conflict();
      "sf_pipe_random": test_random();
      "sf_pipe_dead_way": test_dead_way();
      "sf_pipe_ecc": test_ecc();
      "sf_pipe_requests": test_requests();
      "sf_pipe_bi_full": test_bi_full();
      "sf_pipe_drain": test_drain();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (cycle > max_cycles) fail($sformatf("cycle watchdog at %0d cycles", max_cycles));
    if (active.size() != 0) fail($sformatf("%0d transactions left at the end", active.size()));
    $display(
        "%0d transactions, %0d victims, %0d forwards, replays: all busy %0d, no entry %0d, victimized %0d",
        txn_count, seen_victims, seen_forward, count_of(REPLAY_ALL_BUSY), count_of(REPLAY_NO_BI),
        count_of(REPLAY_HIT_VICTIMIZED));
    foreach (repeats[kind]) begin
      if (repeats[kind] > 1) $display("%s: %0d times in all", kind, repeats[kind]);
    end
    if (errors == 0) $display("TEST PASSED: %s", report_name);
    else $display("TEST FAILED: %s: %0d errors", report_name, errors);
    $finish;
  end

  function automatic int unsigned count_of(replay_e kind);
    return seen_replays.exists(kind) ? seen_replays[kind] : 0;
  endfunction

  // Cycle watchdog
  always @(posedge clk_i) begin
    if (cycle > max_cycles + 1000) begin
      $display("TEST FAILED: %s: cycle watchdog", report_name);
      $fatal(1, "cycle watchdog at %0d cycles", cycle);
    end
  end

endmodule
