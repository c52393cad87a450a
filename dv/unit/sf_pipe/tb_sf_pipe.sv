module tb_sf_pipe;
  import fb_pkg::*;
  import sf_pipe_tb_pkg::*;

  localparam int unsigned PipeIndex = 1;
  localparam int unsigned MaxErrors = 20;

  // Stage offsets from P0
  localparam int StagePA = 1;
  localparam int StageP1 = 2;
  localparam int StageP2 = 3;
  localparam int StageP3 = 4;
  localparam int StageP4 = 5;
  localparam int StageP5 = 6;
  localparam int StageP6 = 7;
  localparam int StageP7 = 8;

  localparam int ExcludeDistance = 4;  // older ops on the set whose ways the victim masks leave out
  localparam int MaxDistance = StageP5 + 1;  // one past the cycle in which a P5 write holds a read
  localparam int HoldLimit = 20000;  // cycles from acceptance to P4, as for the progress of a transaction
  localparam int Kept = 2000;  // cycles of history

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
  logic admit_valid_i = 1'b0;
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
  logic peer_bi_may_i = 1'b0;
  logic peer_bi_next_i = 1'b0;
  logic bi_turn_i = 1'b1;
  logic bi_turn_wait_i = 1'b0;
  logic bi_may_o;
  logic bi_next_o;
  logic bi_wait_o;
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
    .peer_bi_may_i(peer_bi_may_i),
    .peer_bi_next_i(peer_bi_next_i),
    .bi_turn_i(bi_turn_i),
    .bi_turn_wait_i(bi_turn_wait_i),
    .bi_may_o(bi_may_o),
    .bi_next_o(bi_next_o),
    .bi_wait_o(bi_wait_o),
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
    TXN_ADMIT,  // at the head of the ingress, not yet admitted
    TXN_ADMITTED,  // admitted clear, waiting for the pipe's taken flag
    TXN_WAIT,  // behind its line's chain or a back-invalidation
    TXN_QUEUED,  // in an issue queue
    TXN_FLIGHT,  // accepted by the pipe
    TXN_REPLAY,
    TXN_COMP_WAIT,
    TXN_HOLD,  // first pass done, way held until completion
    TXN_DONE
  } txn_phase_e;

  typedef enum int {
    PORT_HI,
    PORT_SWEEP,
    PORT_LO,
    PORT_ADMIT
  } port_e;

  // What one pass showed at P4 and P5
  typedef struct {
    longint p0;
    port_e port;
    int unsigned stalls;  // cycles held because P5 loaded the bank
    pipe_result_t result;
    logic snoop_valid;
    snoop_job_t snoop;
    logic mon_valid;
    mon_update_t mon;
    logic bi_valid;
    backinv_req_t bi;
  } pass_note_t;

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
    logic armed;  // monitor state that its P4 decision must see
    snp_summary_t summary;
    logic via_admit;
    longint admitted_at = -1;
    logic dropped = 1'b0;  // taken at admission and dropped in PA at least once
    int hold_for = -1;  // cycles from the first pass to completion, random when negative
    int answer = -1;  // stash target's answer: 1 accept, 0 decline, random when negative
    logic read_err = 1'b0;  // partial write stash: old line read from memory with an error
    logic answered = 1'b0;  // the link answer of a link-first pass is in
    line_state_e link_grant = ST_I;
    int grant_pick = -1;  // link grant or link snoop answer chosen by a directed test
    logic passing = 1'b0;  // link snoop that passes a transaction waiting for its link answer
    pass_note_t notes[$];

    function new(int unsigned id, slot_t slot, req_op_e opcode, line_t line, agent_t agent,
                 longint unsigned now, logic via_admit);
      this.id = id;
      this.slot = slot;
      req = '0;
      req.opcode = opcode;
      req.src = agent;
      req.txn_id = txn_t'($urandom);
      req.line = line;
      req.qos = class_t'($urandom);
      req.remote = line_remote(line);
      kind = PIPE_LOOKUP;
      created = now;
      due = now;
      holds_way = 1'b0;
      armed = 1'b0;
      summary = '0;
      this.via_admit = via_admit;
      phase = via_admit ? TXN_ADMIT : TXN_WAIT;
    endfunction
  endclass

  // One op through the pipe
  class pass_c;
    txn_c txn;  // none for a sweep op or a request of the other pipe
    pipe_kind_e kind;
    port_e port;
    set_t set;
    longint accepted;
    longint p0 = -1;
    logic dropped = 1'b0;
    way_mask_t done_before;  // sweep op
    int unsigned lookup_wins = 0;  // sweep op: lookups that went ahead while it waited
    int unsigned stalls = 0;
    longint mon_at = -1;  // P2 monitor query of a StoreExcl
  endclass

  // Ways an op on a set hit, allocated or victimized at P4. A replayed op's ways may or may not be
  // left out by the younger ops, so they are kept apart.
  typedef struct {
    set_t set;
    longint p4;
    way_mask_t ways;
    logic certain;
  } touch_t;

  typedef struct {
    line_t line;
    longint p4;
  } victim_note_t;

  // The admitted source as the pipe saw it in one cycle
  typedef struct {
    logic valid;
    logic free;
    logic ours;
    int unsigned bank;
    line_t line;
    logic open;
    txn_c txn;
    logic clear;
  } offer_t;

  // Flags and the passed set of a sweep op, as the tracker sees them in one cycle
  typedef struct {
    logic flag;
    way_mask_t ways;
    logic passed;
    set_t set;
  } sweep_flag_t;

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
  int unsigned admit_percent = 0;  // new requests that come through admission
  int unsigned admit_free_percent = 100;
  int unsigned foreign_percent = 0;  // idle admission cycles that offer a request of the other pipe
  int unsigned chain_percent = 0;  // random requests allowed on a line that is already busy

  entry_t dir[SfSets][SfWays];
  way_mask_t held[SfSets];
  way_mask_t busy_next[SfSets];
  logic busy_dirty[SfSets];
  logic tag_lost[set_t];

  txn_c chains[line_t][$];
  txn_c active[$];
  txn_c hi_queue[$];
  txn_c lo_queue[$];
  txn_c admit_queue[$];
  txn_c hi_shown;
  txn_c lo_shown;
  txn_c admit_shown;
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
  txn_c expect_bi_txn;
  int unsigned peer_bi_sent = 0;
  logic peer_bi_send = 1'b0;  // the other pipe's request of the next cycle
  int unsigned peer_bi_percent = 0;  // how often the other pipe sends a request it may send
  logic peer_bi_legal = 1'b0;  // the other pipe's P4 operation has an entry under its rule

  // Exclusive monitors, kept as fb_atomic keeps them from the pipe's updates
  logic monitor_valid[NumAgents];
  line_t monitor_line[NumAgents];

  // Ops in the pipe and the history that the P4 checks look back on
  pass_c waiting[$];  // accepted on hi, sweep or lo, P0 not yet known
  pass_c admitted_flight[$];  // taken at admission and clear, result pending
  pass_c occupant[longint];  // op at P0, by cycle
  int unsigned bank_loaded[longint];  // bank whose pin registers P5 loaded, by cycle
  way_mask_t busy_hist[longint];
  set_t query_hist[longint];
  line_t bi_hist[longint][$];
  offer_t offers[longint];
  txn_c offered_txn[longint];
  bit read_rows[longint][int unsigned];
  bit write_rows[longint][int unsigned];
  int unsigned write_ids[longint][$];
  touch_t touches[$];
  victim_note_t victim_notes[$];
  longint open_period = -1;
  longint finalized = -1;
  logic next_clear = 1'b0;
  int probe_bank[int unsigned];  // bank of each macro, learned from writes
  longint sweep_p0_of[set_t];
  longint first_sweep_p0_of[set_t];
  way_mask_t first_sweep_done_of[set_t];
  way_mask_t first_sweep_busy_of[set_t];
  way_mask_t first_sweep_flags_of[set_t];
  int unsigned seen_flag_offset[int];  // cycle of the passed report, P5 0 or P4 -1

  // Error injection bookkeeping
  int unsigned probe_of[BanksPerPipe][SfWays];
  logic probe_known[BanksPerPipe][SfWays];
  int unsigned ecc_expected[set_t][way_t];
  int unsigned ecc_seen[set_t][way_t];
  logic allow_ecc_reports = 1'b0;
  int unsigned body_lost[set_t][way_t];  // uncorrectable body injected and not yet read
  int unsigned tag_loss_pending[set_t];  // way of an uncorrectable tag not yet read
  int unsigned tag_error_expected[set_t][way_t];
  int unsigned tag_error_seen[set_t][way_t];
  int unsigned error_events = 0;  // totals since reset
  int unsigned corrected_ways = 0;
  int unsigned corrected_perf = 0;

  // Coverage of the scenarios that the directed tests rely on
  int unsigned seen_victims = 0;
  int unsigned seen_replays[replay_e];
  int unsigned seen_coarse = 0;
  int unsigned seen_forward = 0;
  int unsigned seen_mig_grant = 0;
  int unsigned seen_same_set[int unsigned];
  int unsigned seen_monitor_bypass = 0;  // answer changed by an update while the StoreExcl was at P3
  int unsigned seen_stall_hold = 0;
  int unsigned seen_behind_port = 0;  // cycles an issue-port op waited behind the one before it
  int unsigned seen_admit_taken = 0;
  int unsigned seen_admit_lost[port_e];
  int unsigned seen_admit_stall = 0;
  int unsigned seen_admit_unissued = 0;
  int unsigned seen_admit_dropped = 0;
  int unsigned seen_foreign = 0;
  int unsigned seen_tag_lost_broadcast = 0;
  int unsigned seen_stash[string];  // stash outcomes by kind
  logic stash_requests = 1'b0;  // random requests include write stashes and StashOnce
  logic [2:0] stash_perf_next = '0;  // offer, drop and remote drop counts due from the register next cycle
  int unsigned seen_remote[string];  // outcomes of remote lines by kind

  // Sampled at the clock edge, before the DUT updates
  logic s_hi_accept;
  logic s_lo_accept;
  logic s_result_valid;
  pipe_result_t s_result;
  logic s_snoop_valid;
  snoop_job_t s_snoop;
  logic s_bi_valid;
  backinv_req_t s_bi;
  int unsigned s_bi_free;
  logic s_peer_bi_valid;
  logic s_peer_bi_may;
  logic s_peer_bi_next;
  logic s_bi_turn;
  logic s_bi_turn_wait;
  logic s_bi_may;
  logic s_bi_next;
  logic s_bi_wait;
  int unsigned last_bi_free;  // the samples of the cycle before
  logic last_peer_bi_valid;
  logic last_peer_bi_may;
  logic last_bi_yield;  // leave one entry to the other pipe
  logic last_bi_may;
  logic last_no_bi;  // a lookup replayed for want of an entry
  logic last_bi_valid;
  logic s_victim_valid;
  line_t s_victim_line;
  logic s_p5_valid;
  line_t s_p5_line;
  logic s_mon_update_valid;
  mon_update_t s_mon_update;
  logic s_peer_mon_valid;
  mon_update_t s_peer_mon;
  logic s_mon_query_valid;
  agent_t s_mon_query_agent;
  line_t s_mon_query_line;
  err_event_t s_err;
  int unsigned s_ecc_corrected;
  logic s_sweep_outputs;
  sweep_flag_t s_sweep_flag;
  sweep_flag_t last_sweep_flag;  // the sample of the cycle before
  logic s_sweep_accept;
  logic s_sweep_result_valid;
  set_t s_sweep_result_set;
  logic s_sweep_result_complete;
  way_mask_t s_sweep_result_done;
  perf_vec_t s_perf;
  logic s_init_done;
  set_t s_busy_query_set;
  way_mask_t s_busy_ways;
  logic s_admit_valid;
  req_info_t s_admit_req;
  logic s_admit_free;
  slot_t s_admit_slot;
  logic s_admit_taken;

  // Way initialization and way drain sweeps, played in place of the sweep engine
  set_t sweep_sets[$];
  way_mask_t sweep_sets_done[$];
  way_mask_t sweep_init = '0;
  way_mask_t sweep_drain = '0;
  logic sweep_shown = 1'b0;
  int unsigned sweeps_in_flight = 0;

  // Way drain bookkeeping
  int unsigned seen_remote_drain = 0;
  int unsigned seen_moves = 0;
  int unsigned seen_drain_bi = 0;
  int unsigned seen_body_drain = 0;
  int unsigned seen_move_distance[int unsigned];
  logic watch_valid = 1'b0;  // moved line whose lookup distance to the move is recorded
  line_t watch_line;
  longint watch_p0 = -1;

  // Remote lines carry tag bit 28, which the address map of sf_pipe_remote covers
  localparam int unsigned RemoteTagBit = 28;

  function automatic logic line_remote(line_t line);
    return line_tag(line)[RemoteTagBit];
  endfunction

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

  function automatic int lowest(way_mask_t mask);
    for (int way = 0; way < SfWays; way++) begin
      if (mask[way]) return way;
    end
    return -1;
  endfunction

  function automatic way_mask_t way_bit(int way);
    way_mask_t mask = '0;
    mask[way] = 1'b1;
    return mask;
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

  function automatic way_mask_t valid_ways(set_t set);
    way_mask_t mask = '0;
    for (int way = 0; way < SfWays; way++) mask[way] = dir[set][way].valid;
    return mask;
  endfunction

  function automatic way_mask_t unique_ways(set_t set);
    way_mask_t mask = '0;
    for (int way = 0; way < SfWays; way++) mask[way] = dir[set][way].valid && dir[set][way].state == DIR_UX;
    return mask;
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

  function automatic string describe(pass_c pass);
    if (pass == null) return "nothing";
    if (pass.kind == PIPE_SWEEP) return $sformatf("sweep op on set %0h", pass.set);
    if (pass.txn == null) return $sformatf("admitted request of the other pipe on set %0h", pass.set);
    return $sformatf("slot %0d %s %s from %s on set %0h", pass.txn.slot, pass.kind.name(),
                     pass.txn.req.opcode.name(), pass.port.name(), pass.set);
  endfunction

  // TRACKER: NEW TRANSACTIONS
  function automatic txn_c new_txn(req_op_e opcode, line_t line, agent_t agent, logic via_admit = 1'b0);
    txn_c txn;
    int   slot = free_slot();
    if (slot < 0) begin
      fail("testbench ran out of tracker slots");
      return null;
    end
    slot_used[slot] = 1'b1;
    txn = new(txn_count++, slot_t'(slot), opcode, line, agent, cycle,
              via_admit || ($urandom_range(99) < admit_percent));
    if (txn.via_admit) admit_queue.push_back(txn);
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
    op.stash_read_err = txn.read_err;
    op.link_answered = txn.answered;
    op.link_grant = txn.link_grant;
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
    if (all_requests && $urandom_range(99) < 6) begin
      opcode = REQ_WRITE_CLEAN;
      agent = (entry.state inside {DIR_SD, DIR_UX} && $urandom_range(99) < 70) ? entry.owner :
          pick_holder(entry, 50);
    end
    if (stash_requests && $urandom_range(99) < 30) return random_stash(line);
    return new_txn(opcode, line, agent);
  endfunction

  // An agent that only a coarse group bit covers, or -1
  function automatic int agent_covered_only(entry_t entry);
    for (int agent = 0; agent < NumAgents; agent++) begin
      if (covered(entry, agent_t'(agent)) && !named(entry, agent_t'(agent))) return agent;
    end
    return -1;
  endfunction

  // Stash targets: the requester, holders named or only covered, and agents the entry misses
  function automatic txn_c random_stash(line_t line);
    entry_t entry = entry_of(line);
    int unsigned pick = $urandom_range(99);
    req_op_e opcode = (pick < 20) ? REQ_WRITE_UNIQUE_FULL : (pick < 40) ? REQ_WRITE_UNIQUE_PTL :
        (pick < 70) ? REQ_STASH_ONCE_SHARED : REQ_STASH_ONCE_UNIQUE;
    agent_t agent = random_agent();
    agent_t target = random_agent();
    txn_c txn;
    pick = $urandom_range(99);
    if (pick < 8) target = agent;
    else if (pick < 35 && entry.valid) target = pick_holder(entry, 100);
    else if (pick < 50 && agent_covered_only(entry) >= 0) target = agent_t'(agent_covered_only(entry));
    else if (target == agent) target = agent_t'(agent + 1);
    txn = new_txn(opcode, line, agent);
    if (txn == null) return null;
    txn.req.stash = 1'b1;
    txn.req.stash_tgt = target;
    txn.req.stash_enabled = ($urandom_range(99) >= 8);
    return txn;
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
    busy_next[set][txn.way] = 1'b0;
    busy_dirty[set] = 1'b1;
    txn.holds_way = 1'b0;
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

  // A victim line goes to back-invalidation, and the tracker withdraws a lookup of it that the pipe
  // has not yet taken
  function automatic void start_backinv(line_t line);
    if (bi_lines.exists(line)) fail($sformatf("line %h victimized twice", line));
    bi_lines[line] = 1;
    bi_release_line.push_back(line);
    bi_release_at.push_back(cycle + 8 + $urandom_range(60));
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

  // HISTORY
  function automatic void note_touch(set_t set, longint p4, way_mask_t ways, logic certain);
    touch_t touch;
    if (ways == '0) return;
    touch.set = set;
    touch.p4 = p4;
    touch.ways = ways;
    touch.certain = certain;
    touches.push_back(touch);
  endfunction

  // Ways that older ops on the set one to four cycles ahead hit, allocated or victimized
  function automatic void exclusions(set_t set, longint p4, output way_mask_t strict, output way_mask_t maybe);
    strict = '0;
    maybe = '0;
    foreach (touches[index]) begin
      if (touches[index].set == set && touches[index].p4 < p4 && touches[index].p4 >= p4 - ExcludeDistance) begin
        if (touches[index].certain) strict |= touches[index].ways;
        else maybe |= touches[index].ways;
      end
    end
    maybe &= ~strict;
  endfunction

  function automatic logic victim_near(line_t line, longint p4);
    foreach (victim_notes[index]) begin
      if (victim_notes[index].line == line && victim_notes[index].p4 < p4 &&
          victim_notes[index].p4 >= p4 - ExcludeDistance)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic bi_listed(line_t line, longint period);
    line_t lines[$];
    if (!bi_hist.exists(period)) return 1'b0;
    lines = bi_hist[period];
    foreach (lines[index]) begin
      if (lines[index] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic way_mask_t busy_at(longint period);
    return busy_hist.exists(period) ? busy_hist[period] : '0;
  endfunction

  // The first op on a set after an uncorrectable tag error finds it, invalidates the way and marks
  // the set tag-lost
  function automatic int take_tag_loss(set_t set);
    int way;
    if (!tag_loss_pending.exists(set)) return -1;
    way = int'(tag_loss_pending[set]);
    tag_loss_pending.delete(set);
    dir[set][way] = empty_entry();
    tag_lost[set] = 1'b1;
    if (verbose) $display("%0d: set %0h way %0d tag lost", cycle, set, way);
    return way;
  endfunction

  // CHECKS ON ONE RESULT
  // A victim comes from the candidates: live, allocatable, not busy and not excluded. Invalid
  // candidates go first, then UX ones. Ways that only a replayed op touched may count either way.
  function automatic void check_victim_choice(txn_c txn, way_t way, way_mask_t fewest, way_mask_t most,
                                              way_mask_t busy, way_mask_t strict);
    set_t set = line_set(txn.req.line);
    way_mask_t valid = valid_ways(set);
    if (!most[way]) begin
      fail($sformatf(
           "slot %0d in set %0h took way %0d, which is %s",
           txn.slot,
           set,
           way,
           !way_alloc_i[way] ? "not enabled" : busy[way] ? "in the busy mask" :
               strict[way] ? "taken by an older op on the set one to four cycles ahead" : "not live"
           ));
      return;
    end
    if (held[set][way]) begin
      fail($sformatf(
           "slot %0d in set %0h took way %0d that an older transaction holds",
           txn.slot,
           set,
           way
           ));
    end
    if (valid[way] && (fewest & ~valid) != '0) begin
      fail($sformatf("slot %0d victimized way %0d while invalid way %0d was free", txn.slot, way,
                     lowest(fewest & ~valid)));
    end else if (valid[way] && dir[set][way].state != DIR_UX && (fewest & unique_ways(set)) != '0) begin
      fail($sformatf("slot %0d victimized a shared way %0d while UX way %0d was free", txn.slot, way,
                     lowest(fewest & unique_ways(set))));
    end
  endfunction

  function automatic void check_replay(pass_c pass, logic victimized, logic allocate, way_mask_t fewest,
                                       way_mask_t most);
    txn_c txn = pass.txn;
    set_t set = line_set(txn.req.line);
    if (s_snoop_valid || s_mon_update_valid) begin
      fail($sformatf("replayed slot %0d also sent a snoop or monitor update", txn.slot));
    end
    if (s_result.stash_offer || s_result.stash_after_snoops || s_result.stash_drop)
      fail($sformatf("replayed slot %0d gave a stash verdict", txn.slot));
    if (pass.kind != PIPE_LOOKUP) fail($sformatf("completion pass of slot %0d was replayed", txn.slot));
    if (victimized) return;
    if (s_result.wait_backinv && s_result.replay == REPLAY_NONE) begin
      fail($sformatf("slot %0d wait_backinv without a victimized line", txn.slot));
      return;
    end
    case (s_result.replay)
      REPLAY_HIT_VICTIMIZED:
      fail($sformatf(
           "slot %0d replayed as victimized, but no older op took line %h", txn.slot, txn.req.line
           ));
      REPLAY_ALL_BUSY:
      if (fewest != '0)
        fail($sformatf("slot %0d replayed as all busy with free way %0d", txn.slot, lowest(fewest)));
      REPLAY_NO_BI: begin
        // The count is read at P3. Own requests leaving P5 in that cycle and this one, the
        // other pipe's in that cycle and the one its P4 operation of that cycle may send take
        // entries, and without the turn the pipe leaves one to the other pipe.
        if (last_bi_free >= 1 + (last_bi_valid ? 1 : 0) + (s_bi_valid ? 1 : 0) +
                            (last_peer_bi_valid ? 1 : 0) + (last_peer_bi_may ? 1 : 0) +
                            (last_bi_yield ? 1 : 0))
          fail($sformatf("slot %0d replayed for lack of a back-invalidation entry", txn.slot));
        if ((fewest & ~valid_ways(set)) != '0)
          fail($sformatf("slot %0d replayed for a victim while an invalid way was free", txn.slot));
      end
      default: ;
    endcase
    if (!allocate) begin
      fail($sformatf("slot %0d %s on line %h needs no way but was replayed (%s)", txn.slot,
                     txn.req.opcode.name(), txn.req.line, s_result.replay.name()));
    end
  endfunction

  function automatic void check_fields(txn_c txn, pipe_kind_e kind, expect_t outcome);
    string who = $sformatf(
        "slot %0d %s from %0d line %h", txn.slot, txn.req.opcode.name(), txn.req.src, txn.req.line
    );
    string key = $sformatf("%s %s%s", txn.req.opcode.name(), kind.name(),
                           tag_lost.exists(line_set(txn.req.line)) ? " tag-lost" : "");
    if (s_result.snoop_sent != outcome.snoop)
      fail_kind({"check 1 ", key}, $sformatf("%s: snoop_sent %0b", who, s_result.snoop_sent));
    if (s_snoop_valid != outcome.snoop) begin
      fail_kind({"check 2 ", key}, $sformatf("%s: snoop job %0b, expected %0b", who, s_snoop_valid,
                                            outcome.snoop));
    end else if (outcome.snoop) begin
      agent_mask_t seen = job_targets(s_snoop);
      agent_mask_t wanted = outcome.targets;
      if (s_snoop.opcode != outcome.snoop_op) begin
        fail_kind({"check 3 ", key}, $sformatf("%s: snoop %s, expected %s", who, s_snoop.opcode.name(),
                                              outcome.snoop_op.name()));
      end
      if (seen != wanted) begin
        fail_kind({"check 4 ", key}, $sformatf("%s: snoop targets %s, expected %s", who, mask_text(seen),
                                              mask_text(wanted)));
      end
      if (s_snoop.slot != txn.slot || s_snoop.line != txn.req.line)
        fail_kind({"check 5 ", key}, $sformatf("%s: snoop slot or line", who));
      if (outcome.forward && (s_snoop.fwd_agent != txn.req.src || s_snoop.fwd_txn_id != txn.req.txn_id)) begin
        fail_kind({"check 6 ", key}, $sformatf("%s: forward to %0d txn %0d", who, s_snoop.fwd_agent,
                                              s_snoop.fwd_txn_id));
      end
      if (outcome.forward) seen_forward++;
      if (outcome.snoop_op == SNP_CLEAN_INVALID && tag_lost.exists(line_set(txn.req.line)))
        seen_tag_lost_broadcast++;
    end
    if (kind == PIPE_LOOKUP && outcome.check_data && s_result.data_src != outcome.data_src) begin
      fail_kind({"check 7 ", key}, $sformatf("%s: data from %s, expected %s", who, s_result.data_src.name(),
                                            outcome.data_src.name()));
    end
    if (outcome.check_rsp && s_result.rsp_op != outcome.rsp_op) begin
      fail_kind({"check 8 ", key}, $sformatf("%s: response %s, expected %s", who, s_result.rsp_op.name(),
                                            outcome.rsp_op.name()));
    end
    if (outcome.check_grant && s_result.grant != outcome.grant) begin
      fail_kind({"check 9 ", key}, $sformatf("%s: grant %s, expected %s", who, s_result.grant.name(),
                                            outcome.grant.name()));
    end
    if (outcome.check_comp_ack && s_result.need_comp_ack != outcome.comp_ack) begin
      fail_kind({"check 10 ", key}, $sformatf("%s: need_comp_ack %0b", who, s_result.need_comp_ack));
    end
    if (kind == PIPE_LOOKUP && s_result.need_comp_pass != outcome.comp_pass) begin
      fail_kind({"check 11 ", key}, $sformatf("%s: need_comp_pass %0b", who, s_result.need_comp_pass));
    end
    if (outcome.check_write_memory && s_result.write_memory != outcome.write_memory) begin
      fail_kind({"check 12 ", key}, $sformatf("%s: write_memory %0b", who, s_result.write_memory));
    end
    if (kind == PIPE_LOOKUP && outcome.data_src inside {DATA_MEMORY, DATA_FORWARD} &&
        s_result.cancel_spec != outcome.forward) begin
      fail_kind("cancel_spec", $sformatf("%s: cancel_spec %0b", who, s_result.cancel_spec));
    end
    if (kind == PIPE_LOOKUP &&
        s_result.snoop_requester != (outcome.snoop && outcome.targets[txn.req.src] && !txn.req.link_snoop)) begin
      fail_kind("snoop_requester", $sformatf("%s: snoop_requester %0b", who, s_result.snoop_requester));
    end
    if (s_result.tag_lost_set && !tag_lost.exists(line_set(txn.req.line)))
      fail_kind("tag_lost", $sformatf("%s: tag-lost set reported", who));
    if (s_result.rsp_err) fail_kind({"check 14 ", key}, $sformatf("%s: error response", who));
    if (s_result.link_req != outcome.link_req || (outcome.link_req && s_result.link_op != outcome.link_op)) begin
      fail_kind({"link first ", key}, $sformatf("%s: link_req %0b %s, expected %0b %s", who, s_result.link_req,
                s_result.link_op.name(), outcome.link_req, outcome.link_op.name()));
    end
    if (s_result.socket_evict != outcome.socket_evict)
      fail_kind({"socket evict ", key}, $sformatf("%s: socket_evict %0b, expected %0b", who, s_result.socket_evict,
                                                 outcome.socket_evict));
    if (s_result.link_forward != outcome.link_forward)
      fail_kind({"link forward ", key}, $sformatf("%s: link_forward %0b, expected %0b", who, s_result.link_forward,
                                                 outcome.link_forward));
    if (s_result.lsnp_answer != outcome.lsnp_answer ||
        (outcome.lsnp_answer && s_result.lsnp_kept != outcome.lsnp_kept)) begin
      fail_kind({"link snoop answer ", key}, $sformatf("%s %s: lsnp_answer %0b kept %s, expected %0b %s", who,
                txn.req.lsnp_op.name(), s_result.lsnp_answer, s_result.lsnp_kept.name(), outcome.lsnp_answer,
                outcome.lsnp_kept.name()));
    end
    if (s_result.stash_offer != outcome.stash_offer || s_result.stash_after_snoops != outcome.stash_after ||
        s_result.stash_drop != outcome.stash_drop) begin
      fail_kind({"stash verdict ", key}, $sformatf("%s to %0d: offer %0b after snoops %0b drop %0b, expected %0b %0b %0b",
                who, txn.req.stash_tgt, s_result.stash_offer, s_result.stash_after_snoops, s_result.stash_drop,
                outcome.stash_offer, outcome.stash_after, outcome.stash_drop));
    end
    if ((outcome.stash_offer || outcome.stash_after) && s_result.stash_grant != outcome.stash_grant) begin
      fail_kind({"stash grant ", key}, $sformatf("%s: stash grant %s, expected %s", who, s_result.stash_grant.name(),
                                                outcome.stash_grant.name()));
    end
    if (outcome.stash_offer && s_snoop_valid && (s_snoop.fwd_agent != '0 || s_snoop.fwd_txn_id != '0))
      fail_kind({"stash offer fields ", key}, $sformatf("%s: offer with forward fields set", who));
    if (outcome.check_cancel && s_result.cancel_spec != outcome.cancel)
      fail_kind({"cancel_spec ", key}, $sformatf("%s: cancel_spec %0b", who, s_result.cancel_spec));
    if (outcome.check_strobed && s_result.strobed_write != outcome.strobed)
      fail_kind({"strobed_write ", key}, $sformatf("%s: strobed_write %0b", who, s_result.strobed_write));
    if (outcome.mon_kind != MON_NONE) begin
      agent_t named_agent = outcome.mon_target ? txn.req.stash_tgt : txn.req.src;
      if (!s_mon_update_valid || s_mon_update.kind != outcome.mon_kind || s_mon_update.line != txn.req.line
          || (outcome.mon_kind != MON_CLEAR_ALL && s_mon_update.agent != named_agent)) begin
        fail_kind({"monitor ", key}, $sformatf("%s: no %s for agent %0d on the line", who,
                                              outcome.mon_kind.name(), named_agent));
      end
    end else if (s_mon_update_valid) begin
      fail_kind({"monitor none ", key}, $sformatf("%s: monitor update %s not expected", who,
                                                 s_mon_update.kind.name()));
    end
  endfunction

  // COMPLETION ANSWER
  // The tracker takes its answer from the first pass, so only sf_pipe_comp_answer checks this one
  logic check_comp_answer = 1'b0;
  int unsigned seen_comp_answer[string];

  function automatic void check_answer(txn_c txn);
    req_op_e opcode = txn.req.opcode;
    data_src_e wanted = DATA_NONE;
    if (opcode inside {REQ_READ_SHARED, REQ_READ_EXCL, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_STORE_EXCL})
      wanted = txn.summary.forwarded ? DATA_FORWARD : DATA_HOME_AFTER_SNOOP;
    else if (opcode == REQ_READ_ONCE) wanted = DATA_HOME_AFTER_SNOOP;
    seen_comp_answer[{opcode.name(), " ", wanted.name()}]++;
    if (s_result.data_src != wanted) begin
      fail_kind("completion answer", $sformatf("slot %0d %s line %h, %s: completion pass data from %s, expected %s",
                txn.slot, opcode.name(), txn.req.line, txn.summary.forwarded ? "forwarded" : "not forwarded",
                s_result.data_src.name(), wanted.name()));
    end
  endfunction

  // Each op's view at P4 is the directory after every older op, in order
  function automatic void check_result(pass_c pass);
    txn_c txn = pass.txn;
    line_t line = txn.req.line;
    set_t set = line_set(line);
    longint p4 = pass.p0 + StageP4;
    int lost_way = take_tag_loss(set);
    int way = find_way(line);
    logic hit = (way >= 0);
    logic replayed = (s_result.replay != REPLAY_NONE) || s_result.wait_backinv;
    logic victimized = (pass.kind == PIPE_LOOKUP) &&
        (victim_near(line, p4) || bi_listed(line, pass.p0 + StageP2));
    way_mask_t busy = busy_at(pass.p0 + StageP2);
    way_mask_t strict;
    way_mask_t maybe;
    way_mask_t most;
    way_mask_t fewest;
    expect_t outcome;
    pass_note_t note;
    logic lost_body = 1'b0;

    note.p0 = pass.p0;
    note.port = pass.port;
    note.stalls = pass.stalls;
    note.result = s_result;
    note.snoop_valid = s_snoop_valid;
    note.snoop = s_snoop;
    note.mon_valid = s_mon_update_valid;
    note.mon = s_mon_update;
    note.bi_valid = 1'b0;
    note.bi = '0;
    txn.notes.push_back(note);

    if (verbose) begin
      $display("%0d: P4 of %s (P0 %0d): hit %0b way %0d prior %s replay %s data %s snoop %0b", cycle,
               describe(pass), pass.p0, s_result.hit, s_result.way, s_result.prior_state.name(),
               s_result.replay.name(), s_result.data_src.name(), s_snoop_valid);
    end
    if (pass.kind == PIPE_LOOKUP && txn.req.opcode == REQ_STORE_EXCL && pass.mon_at != pass.p0 + StageP2)
      fail($sformatf("slot %0d StoreExcl did not query its monitor at P2", txn.slot));

    exclusions(set, p4, strict, maybe);
    if (lost_way >= 0) maybe[lost_way] = !strict[lost_way];
    most = way_live_i & way_alloc_i & ~busy & ~strict;
    // The way invalidated for its lost tag is neither hit, allocated nor victimized, but the
    // younger ops may leave it out as if it were
    if (lost_way >= 0) note_touch(set, p4, way_bit(lost_way), 1'b0);
    fewest = most & ~maybe;

    // A lookup that is the first to read an uncorrectable body in its hit way finds SA. It sends
    // the entry to a broadcast back-invalidation and looks up again once that has freed.
    if (pass.kind == PIPE_LOOKUP && hit && body_lost.exists(set) && body_lost[set].exists(way_t'(way))) begin
      if (s_result.replay != REPLAY_NONE || !s_result.wait_backinv)
        fail($sformatf("slot %0d hit an SA entry: replay %s wait_backinv %0b", txn.slot, s_result.replay.name(),
                       s_result.wait_backinv));
      if (s_snoop_valid || (s_mon_update_valid && !txn.req.remote) || s_result.stash_offer ||
          s_result.stash_after_snoops || s_result.stash_drop || s_result.link_req)
        fail($sformatf("slot %0d hit an SA entry and acted on it", txn.slot));
      // The broadcast ends a remote line's socket copy, so its monitors are cleared
      if (txn.req.remote && !txn.req.link_snoop &&
          (!s_mon_update_valid || s_mon_update.kind != MON_CLEAR_ALL || s_mon_update.line != line))
        fail($sformatf("slot %0d hit the SA entry of a remote line without clearing its monitors", txn.slot));
      if (expect_bi) fail("two back-invalidations expected from one P5");
      expect_bi = 1'b1;
      expect_bi_txn = txn;
      expect_bi_req = '0;
      expect_bi_req.line = line;
      expect_bi_req.reason = BI_UNCORR;
      expect_bi_req.state = DIR_SA;
      expect_bi_holders = '0;
      dir[set][way] = empty_entry();
      note_touch(set, p4, way_bit(way), 1'b1);
      if (is_stash(txn.req)) seen_stash["SA first pass"]++;
      txn.phase = TXN_REPLAY;
      txn.due = cycle + 2 + $urandom_range(12);
      return;
    end

    if (pass.kind == PIPE_COMPLETE) begin
      lost_body = body_lost.exists(set) && body_lost[set].exists(way_t'(way));
      if (!hit || way !== txn.way) begin
        fail($sformatf("completion pass of slot %0d lost its entry", txn.slot));
        return;
      end
      if (txn.req.link_snoop) begin
        outcome = lsnp_completion(dir[set][way], txn.req, txn.summary);
      end else if (is_stash(txn.req)) begin
        outcome = stash_completion(dir[set][way], hit, txn.req, txn.summary, tag_lost.exists(set), lost_body,
                                   txn.read_err);
      end else if (txn.req.remote) begin
        outcome = remote_completion(dir[set][way], txn.req.opcode, txn.summary);
      end else begin
        outcome = completion_pass(dir[set][way], txn.req.opcode, txn.summary);
      end
    end else if (txn.req.link_snoop) begin
      outcome = lsnp_first_pass(hit ? dir[set][way] : empty_entry(), hit, txn.req, tag_lost.exists(set));
    end else if (txn.req.remote) begin
      outcome = remote_first_pass(hit ? dir[set][way] : empty_entry(), hit, txn.req, line_tag(line), cfg_i,
                                  txn.armed, tag_lost.exists(set), txn.answered, txn.link_grant);
      if (!hit && tag_lost.exists(set) && !outcome.link_req) outcome = tag_lost_miss(outcome, txn.req);
    end else begin
      outcome = first_pass(hit ? dir[set][way] : empty_entry(), hit, txn.req, line_tag(line), cfg_i, txn.armed,
                           tag_lost.exists(set));
      if (!hit && tag_lost.exists(set)) outcome = tag_lost_miss(outcome, txn.req);
    end

    if (replayed) begin
      seen_replays[s_result.replay]++;
      check_replay(pass, victimized, outcome.allocate && !hit, fewest, most);
      note_touch(set, p4, (s_result.hit ? way_bit(s_result.way) : '0) | (hit ? way_bit(way) : '0), 1'b0);
      txn.phase = TXN_REPLAY;
      txn.due = cycle + 2 + $urandom_range(12);
      return;
    end
    if (victimized)
      fail($sformatf("slot %0d went on although an older op victimized line %h", txn.slot, line));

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
    if (hit && s_result.prior_state != (lost_body ? DIR_SA : dir[set][way].state)) begin
      fail($sformatf(
           "slot %0d prior state %s, model %s",
           txn.slot,
           s_result.prior_state.name(),
           dir[set][way].state.name()
           ));
    end
    check_fields(txn, pass.kind, outcome);
    if (check_comp_answer && pass.kind == PIPE_COMPLETE && !is_stash(txn.req)) check_answer(txn);
    if (lost_body) dir[set][way] = empty_entry();  // SA from now on, and its set is not used again
    stash_perf_next = {outcome.stash_drop_remote, outcome.stash_drop, outcome.stash_offer};
    if (txn.req.remote) note_remote(txn, pass.kind, outcome, hit);
    if (is_stash(txn.req)) note_stash(txn, pass.kind, outcome, hit);

    // A transaction that waited for a link answer holds the way it hit until this pass
    if (pass.kind == PIPE_LOOKUP && txn.holds_way) release_way(txn);

    // Allocation and victim
    if (outcome.allocate) begin
      way_t   chosen = s_result.way;
      entry_t victim = dir[set][chosen];
      logic   valid_victim = victim.valid && way_live_i[chosen];
      check_victim_choice(txn, chosen, fewest, most, busy, strict);
      if (valid_victim) begin
        line_t victim_line = make_line(victim.tag, set);
        victim_note_t victim_note;
        seen_victims++;
        expect_bi = 1'b1;
        expect_bi_txn = txn;
        expect_bi_req = '0;
        expect_bi_req.line = victim_line;
        expect_bi_req.reason = BI_VICTIM;
        expect_bi_req.state = victim.state;
        expect_bi_req.owner = victim.owner;
        expect_bi_holders = holders(victim);
        victim_note.line = victim_line;
        victim_note.p4 = p4;
        victim_notes.push_back(victim_note);
      end
      dir[set][chosen] = outcome.next;
      note_touch(set, p4, way_bit(chosen), 1'b1);
      hold_way(txn, chosen);
    end else if (hit) begin
      note_touch(set, p4, way_bit(way), 1'b1);
      if (outcome.change) dir[set][way] = outcome.next;
      // A passing link snoop works in the way that the passed transaction holds, so it only
      // records that way for its completion pass
      if (pass.kind == PIPE_LOOKUP) begin
        if (txn.passing) txn.way = way_t'(way);
        else hold_way(txn, way_t'(way));
      end
    end
    if (outcome.next.coarse && outcome.change) seen_coarse++;
    if (outcome.next.mig_grant && outcome.change && pass.kind == PIPE_LOOKUP) seen_mig_grant++;

    // Next step of the transaction. A stash makes its offer pass once the snoops are in, and an
    // answer pass where the protocol notes ask for one, and now and then where they do not. A
    // link-first pass looks up again once the link answer is in.
    if (outcome.link_req) begin
      txn.answered = 1'b1;
      txn.link_grant = link_answer(outcome.link_op, txn.grant_pick);
      txn.phase = TXN_REPLAY;
      txn.due = cycle + 3 + $urandom_range(30);
    end else if (txn.req.link_snoop && outcome.comp_pass) begin
      txn.phase = TXN_COMP_WAIT;
      txn.due = cycle + 3 + $urandom_range(30);
      txn.summary = lsnp_summary(txn.req, hit ? dir[set][way] : empty_entry(), txn.grant_pick);
    end else if (is_stash(txn.req) && outcome.stash_after) begin
      txn.phase = TXN_COMP_WAIT;
      txn.due = cycle + 3 + $urandom_range(30);
      txn.summary = stash_summary(txn.req, dir[set][txn.way], outcome.snoop);
    end else if (is_stash(txn.req) && outcome.stash_offer) begin
      entry_t left = dir[set][txn.way];
      logic accept = (txn.answer >= 0) ? txn.answer[0] : $urandom_range(1);
      logic target_unique = left.valid && left.state == DIR_UX && left.owner == txn.req.stash_tgt;
      logic shared_hit = txn.req.opcode == REQ_STASH_ONCE_SHARED && left.valid && left.state == DIR_SC;
      txn.summary = '0;
      txn.summary.stash_answered = 1'b1;
      txn.summary.stash_accept = accept;
      if ((!accept && target_unique) || (accept && shared_hit) || $urandom_range(99) < 25) begin
        txn.phase = TXN_COMP_WAIT;
        txn.due = cycle + 3 + $urandom_range(30);
      end else begin
        txn.phase = TXN_HOLD;
        txn.due = cycle + 1 + $urandom_range(done_delay_max);
      end
    end else if (outcome.comp_pass) begin
      txn.phase = TXN_COMP_WAIT;
      txn.due = cycle + 3 + $urandom_range(30);
      txn.summary = random_summary(txn.req.opcode, dir[set][txn.way]);
    end else begin
      txn.phase = TXN_HOLD;
      txn.due   = cycle + 1 + ((txn.hold_for >= 0) ? txn.hold_for : $urandom_range(done_delay_max));
    end
  endfunction

  // Strings are set one branch at a time, because a conditional of string literals is padded to
  // its widest arm in the Verilator build
  function automatic void note_stash(txn_c txn, pipe_kind_e kind, expect_t outcome, logic hit);
    string what;
    string where;
    string how;
    if (kind == PIPE_LOOKUP) what = "first pass";
    else if (txn.summary.stash_answered) what = "answer pass";
    else what = "offer pass";
    if (hit) where = "hit";
    else where = "miss";
    if (outcome.stash_drop) how = "drop";
    else if (outcome.stash_offer) how = "offer";
    else if (outcome.stash_after) how = "after snoops";
    else if (outcome.change && outcome.next.valid) how = "entry changed";
    else if (outcome.change) how = "entry freed";
    else how = "nothing";
    seen_stash[{txn.req.opcode.name(), " ", what, " ", where, " ", how}]++;
  endfunction

  // Link grants of the table "Link answer / Socket state / Local request and first pass"
  function automatic line_state_e link_answer(req_op_e link_op, int pick);
    logic higher = (pick >= 0) ? pick[0] : 1'($urandom_range(1));
    case (link_op)
      REQ_READ_SHARED: return higher ? ST_E : ST_S;
      REQ_READ_UNIQUE: return higher ? ST_M : ST_E;
      REQ_UPGRADE: return ST_E;
      default: return ST_I;
    endcase
  endfunction

  // Local snoop answers of a link snoop: the owner keeps E only from UX under SNP_CLEAN_SHARED
  function automatic snp_summary_t lsnp_summary(req_info_t req, entry_t entry, int pick);
    snp_summary_t summary = '0;
    summary.count = 1;
    if (lsnp_class(req.lsnp_op) == LSNP_UNIQUE) return summary;
    case ((pick >= 0) ? pick % 3 : $urandom_range(2))
      0: summary.owner_kept = (lsnp_class(req.lsnp_op) == LSNP_CLEAN && entry.state == DIR_UX) ? ST_E : ST_S;
      1: begin
        summary.owner_kept = ST_S;
        summary.data_to_home = 1'b1;
        summary.dirty = 1'b1;
      end
      default: summary.owner_kept = ST_I;
    endcase
    return summary;
  endfunction

  // Strings are set one branch at a time, as in note_stash
  function automatic void note_remote(txn_c txn, pipe_kind_e kind, expect_t outcome, logic hit);
    entry_t entry = entry_of(txn.req.line);
    string what;
    string where;
    string how;
    if (txn.req.link_snoop) what = txn.req.lsnp_op.name();
    else what = txn.req.opcode.name();
    if (kind == PIPE_COMPLETE) what = {what, " completion"};
    else if (txn.answered) what = {what, " answered ", txn.link_grant.name()};
    else what = {what, " first"};
    if (hit) where = entry.state.name();
    else where = "miss";
    if (outcome.link_req) how = {"link ", outcome.link_op.name()};
    else if (outcome.lsnp_answer) how = {"answer ", outcome.lsnp_kept.name()};
    else if (outcome.snoop) how = "local snoop";
    else how = "served";
    if (outcome.socket_evict) how = {how, " evict"};
    if (outcome.link_forward) how = {how, " forward"};
    if (outcome.stash_drop) how = {how, " stash drop"};
    if (outcome.change && outcome.next.valid) how = {how, " to ", outcome.next.state.name()};
    seen_remote[{what, " ", where, ": ", how}]++;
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

  // SAMPLING
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni && init_done_o === 1'b1 && open_period < 0) open_period = longint'(cycle);
    s_hi_accept = hi_valid_i && hi_ready_o;
    s_lo_accept = lo_valid_i && lo_ready_o;
    s_result_valid = result_valid_o;
    s_result = result_o;
    s_snoop_valid = snoop_job_valid_o;
    s_snoop = snoop_job_o;
    s_bi_valid = bi_req_valid_o;
    s_bi = bi_req_o;
    s_bi_free = bi_free_count_i;
    s_peer_bi_valid = peer_bi_valid_i;
    s_peer_bi_may = peer_bi_may_i;
    s_peer_bi_next = peer_bi_next_i;
    s_bi_turn = bi_turn_i;
    s_bi_turn_wait = bi_turn_wait_i;
    s_bi_may = bi_may_o;
    s_bi_next = bi_next_o;
    s_bi_wait = bi_wait_o;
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
    s_sweep_flag.flag = sweep_flag_valid_o;
    s_sweep_flag.ways = sweep_flag_ways_o;
    s_sweep_flag.passed = sweep_passed_valid_o;
    s_sweep_flag.set = sweep_passed_set_o;
    s_sweep_accept = sweep_valid_i && sweep_ready_o;
    s_sweep_result_valid = sweep_result_valid_o;
    s_sweep_result_set = sweep_result_set_o;
    s_sweep_result_complete = sweep_result_complete_o;
    s_sweep_result_done = sweep_result_done_ways_o;
    s_perf = perf_o;
    s_init_done = init_done_o;
    s_busy_query_set = busy_query_set_o;
    s_busy_ways = busy_ways_i;
    s_admit_valid = admit_valid_i;
    s_admit_req = admit_req_i;
    s_admit_free = admit_free_i;
    s_admit_slot = admit_slot_i;
    s_admit_taken = admit_taken_o;
  end

  // Macro accesses are noted with the cycle at whose end the macro samples them
  always @(negedge clk_i) sf_probe_pkg::cycle = cycle;

  // One copy of the cycle work, so that the sequences below only wait for it
  event stepped;
  logic running = 1'b0;

  // The samples of the cycle before are kept from reset on, so that the first checked cycle
  // compares against what the pipe did during initialization
  always @(negedge clk_i) begin
    if (running) begin
      cycle_work();
      ->stepped;
    end else begin
      keep_samples();
    end
  end

  task automatic step();
    @(stepped);
  endtask

  // PER-CYCLE WORK
  // The samples describe the cycle before this one, called period here. Inputs set at the end
  // apply to this cycle.
  function automatic void cycle_work();
    longint period = longint'(cycle) - 1;

    traffic_step();

    // Busy mask as the tracker registered it
    foreach (busy_dirty[set]) begin
      if (busy_dirty[set]) begin
        busy_by_set[set] = busy_next[set];
        busy_dirty[set]  = 1'b0;
      end
    end

    busy_hist[period] = s_busy_ways;
    query_hist[period] = s_busy_query_set;
    if (!s_init_done && (s_hi_accept || s_lo_accept || s_sweep_accept))
      fail("op accepted before initialization finished");
    if (s_sweep_outputs && sweep_drain == '0)
      fail("busy way flagged by the initialization of a way that is not live");

    take_accepts(period);
    admission_step(period);
    sweep_step(period);
    check_backinv();

    // Stash counters leave a register one cycle after P4
    if (s_perf[PERF_STASH_OFFER] != stash_perf_next[0] || s_perf[PERF_STASH_DROP] != stash_perf_next[1] ||
        s_perf[PERF_STASH_DROP_REMOTE] != stash_perf_next[2])
      fail($sformatf("stash counters offer %0b drop %0b remote drop %0b, expected %0b %0b %0b",
                     s_perf[PERF_STASH_OFFER], s_perf[PERF_STASH_DROP], s_perf[PERF_STASH_DROP_REMOTE],
                     stash_perf_next[0], stash_perf_next[1], stash_perf_next[2]));
    stash_perf_next = '0;

    // P4 outputs
    if (s_result_valid) begin
      pass_c pass = match_result(period);
      if (pass != null) check_result(pass);
    end else if (s_snoop_valid || s_mon_update_valid) begin
      fail("snoop job or monitor update without a result");
    end
    if (s_err.valid) error_events++;
    corrected_ways += s_ecc_corrected;
    if (s_perf[PERF_ECC_CORRECTED]) corrected_perf++;
    check_errors();
    monitor_step(period);
    note_accesses(period);
    while (finalized < period - StageP5 - 1) begin
      finalized++;
      if (open_period >= 0 && finalized >= open_period) finalize(finalized);
    end
    watchdog(period);
    forget(period - Kept);

    // Back-invalidation entries free after their own delay
    for (int index = bi_release_at.size() - 1; index >= 0; index--) begin
      if (bi_release_at[index] <= cycle) begin
        bi_lines.delete(bi_release_line[index]);
        bi_release_line.delete(index);
        bi_release_at.delete(index);
        bi_used--;
      end
    end

    advance_txns();
    keep_samples();
    drive();
  endfunction

  function automatic void keep_samples();
    last_sweep_flag = s_sweep_flag;
    last_bi_free = s_bi_free;
    last_peer_bi_valid = s_peer_bi_valid;
    last_peer_bi_may = s_peer_bi_may;
    last_bi_yield = !s_bi_turn && (s_bi_turn_wait || s_peer_bi_next);
    last_bi_may = s_bi_may;
    last_no_bi = s_result_valid && s_result.replay == REPLAY_NO_BI;
    last_bi_valid = s_bi_valid;
  endfunction

  function automatic void forget(longint period);
    if (occupant.exists(period)) occupant.delete(period);
    if (bank_loaded.exists(period)) bank_loaded.delete(period);
    if (busy_hist.exists(period)) busy_hist.delete(period);
    if (query_hist.exists(period)) query_hist.delete(period);
    if (bi_hist.exists(period)) bi_hist.delete(period);
    if (offers.exists(period)) offers.delete(period);
    if (offered_txn.exists(period)) offered_txn.delete(period);
    if (read_rows.exists(period)) read_rows.delete(period);
    if (write_rows.exists(period)) write_rows.delete(period);
    if (write_ids.exists(period)) write_ids.delete(period);
    while (touches.size() != 0 && touches[0].p4 < period) void'(touches.pop_front());
    while (victim_notes.size() != 0 && victim_notes[0].p4 < period) void'(victim_notes.pop_front());
  endfunction

  function automatic void watchdog(longint period);
    foreach (waiting[index]) begin
      if (period - waiting[index].accepted > HoldLimit) begin
        fail($sformatf("%s accepted in cycle %0d reached no P4 in %0d cycles", describe(waiting[index]),
                       waiting[index].accepted, HoldLimit));
        waiting.delete(index);
        break;
      end
    end
    foreach (admitted_flight[index]) begin
      if (period - admitted_flight[index].p0 > StageP4) begin
        fail($sformatf("%s taken at admission in cycle %0d gave no result at P4", describe(admitted_flight[index]),
                       admitted_flight[index].p0));
        admitted_flight.delete(index);
        break;
      end
    end
  endfunction

  // ISSUE PORTS
  function automatic pass_c new_pass(txn_c txn, port_e port, longint accepted);
    pass_c pass = new();
    pass.txn = txn;
    pass.kind = txn.kind;
    pass.port = port;
    pass.set = line_set(txn.req.line);
    pass.accepted = accepted;
    return pass;
  endfunction

  function automatic void take_accepts(longint period);
    if (s_hi_accept) begin
      if (hi_shown == null) fail("accepted an op that was not shown");
      else begin
        dequeue(hi_shown, hi_queue);
        waiting.push_back(new_pass(hi_shown, PORT_HI, period));
        hi_shown = null;
      end
    end
    if (s_lo_accept) begin
      if (lo_shown == null) fail("accepted an op that was not shown");
      else begin
        dequeue(lo_shown, lo_queue);
        waiting.push_back(new_pass(lo_shown, PORT_LO, period));
        lo_shown = null;
      end
    end
  endfunction

  function automatic void dequeue(txn_c txn, ref txn_c queue[$]);
    foreach (queue[index]) begin
      if (queue[index] == txn) begin
        queue.delete(index);
        break;
      end
    end
    txn.phase = TXN_FLIGHT;
  endfunction

  // P0 is known only once the op shows up at P4, or from the taken flag for an admitted lookup
  function automatic void set_occupant(longint p0, pass_c pass);
    pass.p0 = p0;
    if (occupant.exists(p0)) begin
      fail($sformatf("%s and %s both at P0 in cycle %0d", describe(occupant[p0]), describe(pass), p0));
      return;
    end
    if (p0 <= finalized) fail($sformatf("%s found at P0 in cycle %0d after that cycle was checked", describe(pass), p0));
    occupant[p0] = pass;
    if (pass.dropped) return;
    for (int distance = 1; distance <= StageP7 - 1; distance++) begin
      if (occupant.exists(p0 - distance) && !occupant[p0 - distance].dropped &&
          occupant[p0 - distance].set == pass.set)
        seen_same_set[distance]++;
    end
  endfunction

  // Each cycle an accepted op waits must have a cause: P5 loads its bank, or an op of a source
  // that goes ahead of it took P0. The sweep goes ahead of lookups within its share only. An op of
  // the issue ports is captured at the border in the cycle it is accepted and waits that cycle,
  // and it waits behind the op accepted before it on its port until that one has taken P0.
  longint port_last_p0[port_e];

  function automatic void check_held(pass_c pass);
    logic captured = pass.port inside {PORT_HI, PORT_LO};
    for (longint period = pass.accepted; period < pass.p0; period++) begin
      pass_c winner = occupant.exists(period) ? occupant[period] : null;
      logic ahead = 1'b0;
      if (captured && period == pass.accepted) continue;
      if (captured && port_last_p0.exists(pass.port) && port_last_p0[pass.port] >= period) begin
        seen_behind_port++;
        continue;
      end
      if (bank_loaded.exists(period) && bank_loaded[period] == bank_of(pass.set)) begin
        pass.stalls++;
        seen_stall_hold++;
        continue;
      end
      if (winner != null) begin
        case (pass.port)
          PORT_LO: ahead = winner.port inside {PORT_HI, PORT_SWEEP};
          PORT_SWEEP: begin
            ahead = 1'b1;
            if (winner.port inside {PORT_LO, PORT_ADMIT}) pass.lookup_wins++;
          end
          default: ahead = 1'b0;
        endcase
      end
      if (!ahead) begin
        fail($sformatf("%s waited in cycle %0d, when P0 took %s and P5 loaded %s", describe(pass), period,
                       describe(winner), bank_loaded.exists(period) ?
                       $sformatf("bank %0d", bank_loaded[period]) : "no bank"));
      end
    end
    if (captured) port_last_p0[pass.port] = pass.p0;
    if (pass.port == PORT_SWEEP && cfg_i.sweep_share != 0 && pass.lookup_wins > cfg_i.sweep_share) begin
      fail($sformatf("%s let %0d lookups go ahead, more than its share of one in %0d", describe(pass),
                     pass.lookup_wins, cfg_i.sweep_share));
    end
  endfunction

  function automatic pass_c match_result(longint period);
    longint p0 = period - StageP4;
    pass_c found = null;
    foreach (admitted_flight[index]) begin
      if (admitted_flight[index].txn.slot == s_result.slot && admitted_flight[index].kind == s_result.kind) begin
        found = admitted_flight[index];
        admitted_flight.delete(index);
        break;
      end
    end
    if (found != null) begin
      if (found.p0 != p0) begin
        fail($sformatf("%s taken at admission in cycle %0d reached P4 in cycle %0d", describe(found),
                       found.p0, period));
      end
      check_busy_query(found);
      return found;
    end
    foreach (waiting[index]) begin
      if (waiting[index].port == PORT_SWEEP || waiting[index].txn.slot != s_result.slot ||
          waiting[index].kind != s_result.kind)
        continue;
      found = waiting[index];
      waiting.delete(index);
      break;
    end
    if (found == null) begin
      fail($sformatf("result for slot %0d kind %s with no such op accepted", s_result.slot, s_result.kind.name()));
      return null;
    end
    foreach (waiting[index]) begin
      if (waiting[index].port == found.port && waiting[index].accepted < found.accepted)
        fail($sformatf("%s reached P4 ahead of %s, accepted before it on the same port", describe(found),
                       describe(waiting[index])));
    end
    if (found.accepted >= p0) begin
      fail($sformatf("%s reached P4 %0d cycles after it was accepted, with no cycle for its capture",
                     describe(found), period - found.accepted));
      found.accepted = p0 - 1;
    end
    set_occupant(p0, found);
    check_held(found);
    check_busy_query(found);
    return found;
  endfunction

  function automatic void check_busy_query(pass_c pass);
    longint period = pass.p0 + StageP1;
    if (query_hist.exists(period) && query_hist[period] != pass.set) begin
      fail_kind("busy query", $sformatf("busy mask asked for set %0h while %s was in P1", query_hist[period],
                                        describe(pass)));
    end
  endfunction

  // ADMITTED SOURCE
  // The tracker admits the request in the cycle of the offer when it has a free entry, tells the
  // pipe in the next cycle whether it matched nothing, and gives a clear request that the pipe did
  // not take to its issue port from the cycle after.
  function automatic void admission_step(longint period);
    offer_t offer;
    txn_c txn = offered_txn.exists(period) ? offered_txn[period] : null;
    offer.valid = s_admit_valid;
    offer.free = s_admit_free;
    offer.ours = line_pipe(s_admit_req.line) == PipeIndex[0];
    offer.bank = bank_of(line_set(s_admit_req.line));
    offer.line = s_admit_req.line;
    offer.open = s_init_done;
    offer.txn = null;
    offer.clear = 1'b0;
    next_clear = 1'b0;
    if (s_admit_valid && s_admit_free && txn != null) begin
      line_t line = txn.req.line;
      dequeue(txn, admit_queue);
      if (admit_shown == txn) admit_shown = null;
      if (s_admit_req != txn.req || s_admit_slot != txn.slot) fail("admitted request differs from the one offered");
      offer.txn = txn;
      offer.clear = chains[line][0] == txn && !bi_lines.exists(line);
      txn.admitted_at = period;
      txn.phase = offer.clear ? TXN_ADMITTED : TXN_WAIT;
      next_clear = offer.clear;
    end
    offers[period] = offer;

    if (offers.exists(period - 1)) begin
      offer_t previous = offers[period - 1];
      if (s_admit_taken) begin
        pass_c pass = new();
        if (!(previous.valid && previous.free)) begin
          fail($sformatf("admit_taken_o in cycle %0d without an admitted request in the cycle before", period));
          return;
        end
        pass.txn = previous.txn;
        pass.kind = PIPE_LOOKUP;
        pass.port = PORT_ADMIT;
        pass.set = line_set(previous.line);
        pass.accepted = period - 1;
        pass.dropped = (previous.txn == null) || !previous.clear;
        set_occupant(period - 1, pass);
        if (previous.txn == null) return;
        if (pass.dropped) begin
          previous.txn.dropped = 1'b1;
          seen_admit_dropped++;
        end else begin
          admitted_flight.push_back(pass);
          previous.txn.phase = TXN_FLIGHT;
          seen_admit_taken++;
        end
      end else if (previous.txn != null && previous.clear) begin
        seen_admit_unissued++;
        if (bi_lines.exists(previous.txn.req.line)) begin
          previous.txn.phase = TXN_WAIT;
        end else begin
          previous.txn.phase = TXN_QUEUED;
          lo_queue.push_back(previous.txn);
        end
      end
    end
  endfunction

  // MACRO ACCESSES
  // The op in P6 is the only writer, and it writes the row of its own set
  function automatic void note_accesses(longint period);
    while (sf_probe_pkg::accesses.size() != 0 && longint'(sf_probe_pkg::accesses[0].cycle) <= period) begin
      sf_probe_pkg::access_note_t note = sf_probe_pkg::accesses.pop_front();
      longint when = longint'(note.cycle);
      if (open_period < 0 || when < open_period) continue;
      if (note.write) begin
        write_rows[when][note.row] = 1'b1;
        write_ids[when].push_back(note.id);
      end else begin
        read_rows[when][note.row] = 1'b1;
      end
    end
    if (write_rows.exists(period)) begin
      pass_c writer = occupant.exists(period - StageP6) ? occupant[period - StageP6] : null;
      if (writer == null || writer.dropped) begin
        fail($sformatf("SF macros written at the end of cycle %0d with %s in P6", period, describe(writer)));
      end else if (write_rows[period].num() != 1 || !write_rows[period].exists(row_of(writer.set))) begin
        fail($sformatf("%s in P6 wrote %0d rows, not only row %0d", describe(writer), write_rows[period].num(),
                       row_of(writer.set)));
      end else begin
        int unsigned ids[$] = write_ids[period];
        bank_loaded[period - 1] = bank_of(writer.set);
        foreach (ids[index]) probe_bank[ids[index]] = bank_of(writer.set);
      end
    end
  endfunction

  // Everything about the P0 of one cycle is known six cycles later
  function automatic void finalize(longint period);
    pass_c here = occupant.exists(period) ? occupant[period] : null;
    offer_t offer;
    logic candidate;
    if (here != null) begin
      if (!read_rows.exists(period + StagePA) || !read_rows[period + StagePA].exists(row_of(here.set)) ||
          read_rows[period + StagePA].num() != 1) begin
        fail($sformatf("%s at P0 in cycle %0d: the macros did not read row %0d alone in the next cycle",
                       describe(here), period, row_of(here.set)));
      end
      if (bank_loaded.exists(period) && bank_loaded[period] == bank_of(here.set))
        fail($sformatf("%s chose a read at P0 in cycle %0d of bank %0d, which P5 loaded", describe(here),
                       period, bank_of(here.set)));
    end else if (read_rows.exists(period + StagePA)) begin
      fail($sformatf("SF macros read at the end of cycle %0d with no op in PA", period + StagePA));
    end

    if (!offers.exists(period)) return;
    offer = offers[period];
    if (!(offer.valid && offer.free)) begin
      if (here != null && here.port == PORT_ADMIT) fail($sformatf("admitted lookup taken in cycle %0d without an admission", period));
      return;
    end
    if (!offer.ours) seen_foreign++;
    candidate = offer.ours && offer.open && !(bank_loaded.exists(period) && bank_loaded[period] == offer.bank);
    if (offer.ours && offer.open && !candidate) seen_admit_stall++;
    if (here != null && here.port == PORT_ADMIT && !candidate) begin
      fail($sformatf("admitted lookup on set %0h taken in cycle %0d, where it was no candidate (%s)",
                     line_set(offer.line), period, !offer.ours ? "other pipe" : !offer.open ? "pipe not open" :
                     "its bank loaded by P5"));
    end
    if (candidate && here == null)
      fail($sformatf("admitted lookup on set %0h not taken in cycle %0d with P0 free", line_set(offer.line), period));
    if (candidate && here != null && here.port != PORT_ADMIT) seen_admit_lost[here.port]++;
  endfunction

  // BACK-INVALIDATION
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
      if (expect_bi_txn != null && expect_bi_txn.notes.size() != 0) begin
        expect_bi_txn.notes[$].bi_valid = 1'b1;
        expect_bi_txn.notes[$].bi = s_bi;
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
    if (s_bi_valid && !last_bi_may) fail("back-invalidation request that was not announced a cycle before");
    if (last_no_bi && !s_bi_wait) fail("lookup replayed for want of an entry, but the pipe does not wait");
    if (s_bi_wait && s_bi_valid) fail("the pipe waits for an entry in the cycle it sends a request");

    // The other pipe's P4 operation of the next cycle decides on the count of this one, by the
    // rule of the pipe with the roles swapped. Its request of the next cycle is already known.
    peer_bi_legal = s_peer_bi_next &&
                    s_bi_free >= 1 + (s_peer_bi_valid ? 1 : 0) + (peer_bi_send ? 1 : 0) +
                                 (s_bi_valid ? 1 : 0) + (s_bi_may ? 1 : 0) +
                                 (s_bi_turn && (s_bi_turn_wait || s_bi_next) ? 1 : 0);
    expect_bi = 1'b0;
    expect_bi_txn = null;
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
    if (s_err.code == ERR_ECC_TAG_UNCORR) begin
      if (tag_error_seen.exists(s_err.set) && tag_error_seen[s_err.set].exists(s_err.way)) begin
        fail($sformatf("uncorrectable tag of set %0h way %0d reported again, so a later op still read it",
                       s_err.set, s_err.way));
      end else if (!tag_error_expected.exists(s_err.set) || !tag_error_expected[s_err.set].exists(s_err.way)) begin
        fail($sformatf("uncorrectable tag reported at set %0h way %0d where none was injected", s_err.set,
                       s_err.way));
      end else begin
        if (!s_err.fatal || !s_err.irq)
          fail($sformatf("uncorrectable tag of set %0h reported with fatal %0b irq %0b", s_err.set,
                         s_err.fatal, s_err.irq));
        tag_error_expected[s_err.set].delete(s_err.way);
        if (tag_error_expected[s_err.set].size() == 0) tag_error_expected.delete(s_err.set);
        tag_error_seen[s_err.set][s_err.way] = 1;
      end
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

  // SWEEP
  // One set at a time goes through the sweep port, and a set that is not complete is sent again.
  // The result leaves P5.
  function automatic void sweep_step(longint period);
    if (s_sweep_accept) begin
      pass_c pass = new();
      pass.txn = null;
      pass.kind = PIPE_SWEEP;
      pass.port = PORT_SWEEP;
      pass.set = sweep_sets.pop_front();
      pass.done_before = sweep_sets_done.pop_front();
      pass.accepted = period;
      waiting.push_back(pass);
      sweeps_in_flight++;
      sweep_shown = 1'b0;
    end
    if (!s_sweep_result_valid && (s_perf[PERF_DRAIN_MOVED] || s_perf[PERF_DRAIN_BACKINV]))
      fail("drain event without a sweep result");
    if (s_sweep_result_valid) begin
      pass_c pass = null;
      foreach (waiting[index]) begin
        if (waiting[index].port == PORT_SWEEP) begin
          pass = waiting[index];
          waiting.delete(index);
          break;
        end
      end
      if (pass == null || pass.set != s_sweep_result_set) begin
        fail($sformatf("sweep result for set %0h not expected", s_sweep_result_set));
      end else begin
        longint p0 = period - StageP5;
        sweeps_in_flight--;
        if (pass.accepted > p0) begin
          fail($sformatf("%s reached P5 %0d cycles after it was accepted", describe(pass), period - pass.accepted));
          pass.accepted = p0;
        end
        set_occupant(p0, pass);
        check_held(pass);
        check_busy_query(pass);
        sweep_p0_of[pass.set] = p0;
        if (!first_sweep_p0_of.exists(pass.set)) begin
          first_sweep_p0_of[pass.set] = p0;
          first_sweep_done_of[pass.set] = s_sweep_result_done;
          first_sweep_busy_of[pass.set] = busy_at(p0 + StageP2);
        end
        drain_result(pass);
        if (!s_sweep_result_complete) begin
          sweep_sets.push_back(pass.set);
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

  // The draining way and the free way are held to the rule of the victim candidates. The entry
  // moves into the lowest free way, and with no free way it is back-invalidated. Only a valid
  // draining way has work, so an invalid one is done at once, even while it is busy.
  function automatic void drain_result(pass_c pass);
    set_t set = pass.set;
    longint p4 = pass.p0 + StageP4;
    way_mask_t done_before = pass.done_before;
    way_mask_t newly = s_sweep_result_done & ~done_before & sweep_drain;
    way_mask_t busy = busy_at(pass.p0 + StageP2);
    way_mask_t strict;
    way_mask_t maybe;
    way_mask_t free_most;
    way_mask_t free_fewest;
    int lost_way = take_tag_loss(set);
    int source = -1;
    logic moved = s_perf[PERF_DRAIN_MOVED];
    logic drained = s_perf[PERF_DRAIN_BACKINV];
    way_mask_t entries;
    way_mask_t held_back;
    way_mask_t idle;
    way_mask_t flagged = '0;
    sweep_flag_t report;
    int report_offset;

    exclusions(set, p4, strict, maybe);
    free_most = way_live_i & way_alloc_i & ~sweep_drain & ~valid_ways(set) & ~busy & ~strict;
    if (lost_way >= 0) free_most[lost_way] = 1'b0;
    free_fewest = free_most & ~maybe;

    // Pending and done draining ways
    entries = sweep_drain & way_live_i & valid_ways(set);
    held_back = entries & (busy | strict);
    idle = sweep_drain & way_live_i & ~valid_ways(set);
    if (newly & held_back)
      fail_kind("draining way passed", $sformatf("set %0h: sweep op from P0 in cycle %0d passed valid draining ways %h, busy %h, taken by an older op %h",
                     set, pass.p0, newly & held_back, busy, strict));
    if (idle & ~s_sweep_result_done)
      fail_kind("invalid draining way pending", $sformatf("set %0h: sweep op from P0 in cycle %0d left invalid draining ways %h pending, busy %h, taken by an older op %h",
                     set, pass.p0, idle & ~s_sweep_result_done, busy, strict));

    // Flags go with the passed report of the set, in the P4 or the P5 cycle
    report_offset = (s_sweep_flag.passed && s_sweep_flag.set == set) ? 0 :
        (last_sweep_flag.passed && last_sweep_flag.set == set) ? -1 : 1;
    if (report_offset > 0) begin
      fail_kind("sweep passed", $sformatf("set %0h: sweep op from P0 in cycle %0d reported no passed set at P4 or P5",
                set, pass.p0));
    end else begin
      report = (report_offset == 0) ? s_sweep_flag : last_sweep_flag;
      seen_flag_offset[report_offset]++;
      flagged = report.flag ? report.ways : '0;
      if ((flagged & ~(entries & maybe)) != held_back)
        fail_kind("sweep flag", $sformatf("set %0h: sweep op from P0 in cycle %0d flagged ways %h, expected %h (valid draining %h, busy %h, taken by an older op %h)",
                  set, pass.p0, flagged, held_back, entries, busy, strict));
    end
    if (!first_sweep_flags_of.exists(set)) first_sweep_flags_of[set] = flagged;
    if (done_before & ~s_sweep_result_done & ~free_most)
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
    // The back-invalidation unit sends the socket eviction of a remote line, and the request
    // carries its state, SCU included
    if (drained && line_remote(make_line(dir[set][source].tag, set))) seen_remote_drain++;
    if (moved) begin
      int target = lowest(free_most);
      if (target < 0) begin
        fail($sformatf("set %0h moved way %0d with no free way", set, source));
        return;
      end
      if (body_lost.exists(set) && body_lost[set].exists(way_t'(source)))
        fail($sformatf("set %0h way %0d moved with an uncorrectable body", set, source));
      if (verbose) $display("%0d: set %0h way %0d moved to way %0d", cycle, set, source, target);
      dir[set][target] = dir[set][source];
      dir[set][source] = empty_entry();
      note_touch(set, p4, way_bit(target), 1'b1);
      if (watch_valid && make_line(dir[set][target].tag, set) == watch_line) watch_p0 = pass.p0;
      seen_moves++;
    end
    if (drained) begin
      entry_t entry = dir[set][source];
      logic lost = body_lost.exists(set) && body_lost[set].exists(way_t'(source));
      victim_note_t victim_note;
      if (!lost && free_fewest != '0)
        fail($sformatf("set %0h way %0d back-invalidated with way %0d free", set, source, lowest(free_fewest)));
      if (expect_bi) fail("two back-invalidations expected from one P5");
      expect_bi = 1'b1;
      expect_bi_txn = null;
      expect_bi_req = '0;
      expect_bi_req.line = make_line(entry.tag, set);
      expect_bi_req.reason = BI_DRAIN;
      expect_bi_req.state = lost ? DIR_SA : entry.state;
      expect_bi_req.owner = entry.owner;
      expect_bi_holders = lost ? '0 : holders(entry);
      victim_note.line = expect_bi_req.line;
      victim_note.p4 = p4;
      victim_notes.push_back(victim_note);
      dir[set][source] = empty_entry();
      seen_drain_bi++;
      if (lost) seen_body_drain++;
    end

    // Complete once no draining entry is left after the visit's own writes
    if (sweep_init == '0 && s_sweep_result_complete != ((sweep_drain & way_live_i & valid_ways(set)) == '0))
      fail_kind("sweep complete", $sformatf("set %0h: sweep op from P0 in cycle %0d reported complete %0b with draining entries %h",
                set, pass.p0, s_sweep_result_complete, sweep_drain & way_live_i & valid_ways(set)));
  endfunction

  // MONITORS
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
        MON_CLEAR_ALL: if (monitor_line[agent] == update.line) monitor_valid[agent] = 1'b0;
        default: ;
      endcase
    end
  endfunction

  function automatic void monitor_step(longint period);
    pass_c asking = null;
    if (s_peer_mon_valid) monitor_update(s_peer_mon);
    if (s_mon_update_valid) monitor_update(s_mon_update);
    foreach (waiting[index]) begin
      pass_c pass = waiting[index];
      if (pass.port == PORT_SWEEP || pass.kind != PIPE_LOOKUP || pass.txn.req.opcode != REQ_STORE_EXCL) continue;
      if (pass.mon_at == period - 1) begin
        if (pass.txn.armed != monitor_armed(pass.txn.req.src, pass.txn.req.line)) seen_monitor_bypass++;
        pass.txn.armed = monitor_armed(pass.txn.req.src, pass.txn.req.line);
      end
      if (s_mon_query_valid && pass.mon_at < 0 && pass.txn.req.src == s_mon_query_agent &&
          pass.txn.req.line == s_mon_query_line)
        asking = pass;
    end
    foreach (admitted_flight[index]) begin
      pass_c pass = admitted_flight[index];
      if (pass.txn.req.opcode != REQ_STORE_EXCL) continue;
      if (pass.mon_at == period - 1) begin
        if (pass.txn.armed != monitor_armed(pass.txn.req.src, pass.txn.req.line)) seen_monitor_bypass++;
        pass.txn.armed = monitor_armed(pass.txn.req.src, pass.txn.req.line);
      end
      if (s_mon_query_valid && pass.mon_at < 0 && pass.txn.req.src == s_mon_query_agent &&
          pass.txn.req.line == s_mon_query_line)
        asking = pass;
    end
    if (s_mon_query_valid) begin
      if (asking == null) begin
        fail($sformatf("monitor query for agent %0d line %h with no such StoreExcl in the pipe",
                       s_mon_query_agent, s_mon_query_line));
      end else begin
        asking.mon_at = period;
        asking.txn.armed = monitor_armed(asking.txn.req.src, asking.txn.req.line);
      end
    end
  endfunction

  // The other pipe moves a monitor to one of its own lines now and then, often that of a
  // StoreExcl that is about to enter P3
  function automatic void drive_peer_monitor();
    set_t set = set_t'($urandom_range(SfSets - 1));
    agent_t agent = random_agent();
    logic aimed = 1'b0;
    if (s_mon_query_valid && $urandom_range(99) < 40) begin
      agent = s_mon_query_agent;
      aimed = 1'b1;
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

  // INPUTS
  // An op stays on its port until taken. The ingress offers its head until the tracker admits it,
  // and offers now and then a request of the other pipe when it has none of ours.
  function automatic void drive();
    longint period = longint'(cycle);
    if (hi_shown == null && hi_queue.size() != 0) hi_shown = hi_queue[0];
    if (lo_shown == null && lo_queue.size() != 0) lo_shown = lo_queue[0];
    hi_valid_i = (hi_shown != null);
    hi_op_i = hi_valid_i ? op_of(hi_shown) : '0;
    lo_valid_i = (lo_shown != null);
    lo_op_i = lo_valid_i ? op_of(lo_shown) : '0;

    if (admit_shown == null && admit_queue.size() != 0) admit_shown = admit_queue[0];
    admit_free_i = $urandom_range(99) < admit_free_percent;
    admit_clear_i = next_clear;
    if (admit_shown != null) begin
      admit_valid_i = 1'b1;
      admit_req_i = admit_shown.req;
      admit_slot_i = admit_shown.slot;
      offered_txn[period] = admit_shown;
    end else if (foreign_percent != 0 && $urandom_range(99) < foreign_percent) begin
      set_t set = set_t'($urandom_range(SfSets - 1));
      set[0] = ~PipeIndex[0];
      admit_valid_i = 1'b1;
      admit_req_i = '0;
      admit_req_i.opcode = REQ_READ_SHARED;
      admit_req_i.src = random_agent();
      admit_req_i.line = make_line(tag_t'($urandom), set);
      admit_slot_i = slot_t'($urandom_range(TrkEntries - 1));
    end else begin
      admit_valid_i = 1'b0;
      admit_req_i = '0;
      admit_slot_i = '0;
    end

    bi_free_count_i = (BiW + 1)'(BiEntries - bi_used);
    if (bi_squeeze && bi_free_count_i > 1) bi_free_count_i = (BiW + 1)'($urandom_range(1));
    peer_bi_valid_i = peer_bi_send;
    peer_bi_may_i = peer_bi_legal;
    peer_bi_send = peer_bi_legal && ($urandom_range(99) < peer_bi_percent);
    peer_bi_next_i = (peer_bi_percent != 0) && ($urandom_range(99) < 50);
    if (peer_bi_percent == 0) begin
      bi_turn_i = 1'b1;
      bi_turn_wait_i = 1'b0;
    end else begin
      if ($urandom_range(99) < 2) bi_turn_i = !bi_turn_i;
      if ($urandom_range(99) < 4) bi_turn_wait_i = !bi_turn_wait_i;
    end
    bi_line_valid_i = '0;
    foreach (bi_release_line[index]) begin
      bi_line_valid_i[index] = 1'b1;
      bi_line_i[index] = bi_release_line[index];
      bi_hist[period].push_back(bi_release_line[index]);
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
    while (active.size() != 0 || bi_used != 0 || waiting.size() != 0 || sweep_sets.size() != 0) begin
      step();
      if (cycle > max_cycles) break;
    end
    if (cycle <= max_cycles) run_cycles(StageP7 + 2);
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

  function automatic line_t remote_line(int unsigned index, set_t set);
    return make_line(tag_t'((32'h1 << RemoteTagBit) | (32'h100 + index)), set);
  endfunction

  // LINK SNOOPS
  int unsigned remote_percent = 0;  // random requests on the remote twin of a line
  int unsigned lsnp_percent = 0;  // random operations on a remote line that are link snoops

  // A link snoop carries the remote requester in src and no opcode
  function automatic txn_c new_lsnp(line_t line, snp_op_e opcode);
    txn_c txn = new_txn(REQ_READ_SHARED, line, random_agent());
    if (txn == null) return null;
    txn.req.link_snoop = 1'b1;
    txn.req.lsnp_op = opcode;
    txn.req.remote = 1'b1;
    return txn;
  endfunction

  function automatic snp_op_e random_lsnp_op();
    snp_op_e choices[7] = '{SNP_SHARED, SNP_SHARED_FWD, SNP_CLEAN_SHARED, SNP_UNIQUE, SNP_CLEAN_INVALID,
                            SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN};
    return choices[$urandom_range(6)];
  endfunction

  // Random requests are made at the start of the cycle work, so that the request generator has
  // one call site. Each call site of a routine is a copy in the Verilator build.
  set_t traffic_sets[$];
  int unsigned traffic_lines;
  int unsigned traffic_left = 0;

  task automatic random_traffic(set_t sets[$], int unsigned lines_per_set, int unsigned ops);
    traffic_sets = sets;
    traffic_lines = lines_per_set;
    traffic_left = ops;
    while (traffic_left != 0 && cycle <= max_cycles) step();
    traffic_left = 0;
    bi_squeeze = 1'b0;
  endtask

  function automatic void traffic_step();
    if (traffic_left == 0) return;
    if (active.size() < max_active && $urandom_range(99) < issue_percent) begin
      set_t  set = traffic_sets[$urandom_range(traffic_sets.size()-1)];
      line_t line = test_line($urandom_range(traffic_lines - 1), set);
      if ($urandom_range(99) < remote_percent) line = remote_line($urandom_range(traffic_lines - 1), set);
      if ((!line_busy(line) || $urandom_range(99) < chain_percent) && free_slot() >= 0) begin
        if (line_remote(line) && $urandom_range(99) < lsnp_percent) void'(new_lsnp(line, random_lsnp_op()));
        else void'(random_request(line));
        traffic_left--;
      end
    end
    if (test_name != "sf_pipe_dead_way" && $urandom_range(999) < 5) bi_squeeze = !bi_squeeze;
  endfunction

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
        run_cycles(StageP7);
        sf_probe_pkg::writes.delete();
        serial(REQ_READ_SHARED, line, agent_t'(1));
        run_cycles(StageP7);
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

  // Two flipped bits in the tag codeword of a way, which the next op on the set finds uncorrectable
  task automatic inject_tag_loss(set_t set, way_t way);
    logic [127:0] value = '0;
    int unsigned first = $urandom_range(DirTagCodeW - 2);
    int unsigned bank = bank_of(set);
    if (!probe_known[bank][way]) begin
      fail($sformatf("no macro known for bank %0d way %0d", bank, way));
      return;
    end
    value[first] = 1'b1;
    value[first+1+$urandom_range(DirTagCodeW-2-first)] = 1'b1;
    sf_probe_pkg::access (sf_probe_pkg::PROBE_FLIP, probe_of[bank][way], row_of(set), value);
    tag_loss_pending[set] = way;
    tag_error_expected[set][way] = 1;
  endtask

  // Row of every way and of the PLRU macro of a set, through the probes
  task automatic snapshot(set_t set, output logic [127:0] rows[$]);
    int unsigned bank = bank_of(set);
    rows.delete();
    for (int way = 0; way < SfWays; way++) begin
      logic [127:0] value = '0;
      if (probe_known[bank][way])
        sf_probe_pkg::access (sf_probe_pkg::PROBE_READ, probe_of[bank][way], row_of(set), value);
      rows.push_back(value);
    end
    foreach (probe_bank[id]) begin
      if (id >= sf_probe_pkg::PlruIdBase && probe_bank[id] == bank) begin
        logic [127:0] value = '0;
        sf_probe_pkg::access (sf_probe_pkg::PROBE_READ, id, row_of(set), value);
        rows.push_back(value);
      end
    end
    if (rows.size() != SfWays + 1) fail($sformatf("no PLRU macro known for bank %0d", bank));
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
    if (!seen_same_set.exists(1)) fail("no back-to-back same-set issue was seen");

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
      int unsigned spare = 1 + round % 3;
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

  // Completion passes of forwarded reads with every owner answer, then of every request type
  task automatic test_comp_answer();
    set_t sets[$];
    string needed[$];
    check_comp_answer = 1'b1;
    for (int answer = 0; answer < 4; answer++) begin
      line_t line = test_line(answer, make_set(58, 0));
      serial(REQ_READ_SHARED, line, agent_t'(1));
      forwarded_read(line, agent_t'(3), answer);
    end

    sets.push_back(make_set(58, 1));
    sets.push_back(make_set(58, 2));
    sets.push_back(make_set(59, 1));
    all_requests = 1'b1;
    random_traffic(sets, SfWays + SfWays / 2, 4000);
    drain();
    audit();
    foreach (seen_comp_answer[kind]) $display("completion answer: %s: %0d", kind, seen_comp_answer[kind]);
    needed = '{"REQ_READ_SHARED DATA_FORWARD", "REQ_READ_SHARED DATA_HOME_AFTER_SNOOP",
               "REQ_READ_EXCL DATA_FORWARD", "REQ_READ_EXCL DATA_HOME_AFTER_SNOOP",
               "REQ_READ_ONCE DATA_HOME_AFTER_SNOOP", "REQ_CLEAN_SHARED DATA_NONE"};
    foreach (needed[index]) begin
      if (!seen_comp_answer.exists(needed[index])) fail($sformatf("completion answer not reached: %s", needed[index]));
    end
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
    while (!sweep_idle() && cycle <= max_cycles) begin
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
    return sweep_sets.size() == 0 && sweeps_in_flight == 0;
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
      sweep_sets_wait(one);

      // The lookup is offered gap cycles after the sweep op, or with it
      run_cycles(gap);
      if (kind == 0) begin
        int agent = agent_not_covered(entry_of(moved_line));
        watch_valid = 1'b1;
        watch_line = moved_line;
        watch_p0 = -1;
        txn = new_txn(REQ_READ_SHARED, moved_line,
                      (agent < 0) ? agent_t'(9) : agent_t'(agent));
        txn.due = cycle;
      end else if (kind == 1) begin
        txn = new_txn(REQ_READ_SHARED, test_line(200 + round, set), agent_t'(3));
        txn.due = cycle;
      end
      while (!sweep_idle() && cycle <= max_cycles) step();
      drain();
      if (kind == 0 && txn.notes.size() != 0 && watch_p0 >= 0 && txn.notes[0].p0 > watch_p0)
        seen_move_distance[txn.notes[0].p0 - watch_p0]++;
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

  // SAME-SET DISTANCES
  // Set contents for the distance tests: every way SC with agent 1 as its only sharer, then a
  // line made UX, a second one made UX and a line evicted, where asked for
  task automatic prepare_set(set_t set, int unique_index, agent_t unique_agent, int second_index,
                             int invalid_index);
    for (int index = 0; index < SfWays; index++) serial(REQ_READ_EXCL, test_line(index, set), agent_t'(1));
    for (int step_index = 0; step_index < 3; step_index++) begin
      int index = (step_index == 0) ? unique_index : (step_index == 1) ? second_index : invalid_index;
      if (index < 0) continue;
      serial((step_index == 2) ? REQ_EVICT_CLEAN : REQ_READ_UNIQUE, test_line(index, set),
             (step_index == 0) ? unique_agent : (step_index == 1) ? agent_t'(6) : agent_t'(1));
    end
    drain();
  endtask

  int unsigned seen_distance[int unsigned];

  // The younger op reaches P0 as many cycles behind as it was offered, one more when it was
  // offered in the cycle in which the older op's P5 loaded its bank
  function automatic void check_distance(string what, longint older_p0, txn_c younger, int unsigned distance);
    longint want = distance;
    longint seen;
    if (younger.notes.size() == 0) begin
      fail($sformatf("%s at distance %0d: the younger op gave no result", what, distance));
      return;
    end
    seen = younger.notes[0].p0 - older_p0;
    if (distance == StageP5 && bank_loaded.exists(older_p0 + StageP5) &&
        bank_loaded[older_p0 + StageP5] == bank_of(line_set(younger.req.line)))
      want = distance + 1;
    if (seen != want) begin
      fail($sformatf("%s: younger op offered %0d cycles behind reached P0 %0d cycles behind, expected %0d",
                     what, distance, seen, want));
    end else begin
      seen_distance[int'(seen)]++;
    end
    if (younger.notes[0].stalls != want - distance)
      fail($sformatf("%s at distance %0d: younger op held %0d cycles for a bank write", what, distance,
                     younger.notes[0].stalls));
  endfunction

  function automatic int first_way(txn_c txn);
    if (txn.notes.size() == 0) return -1;
    return int'(txn.notes[0].result.way);
  endfunction

  function automatic void expect_way(string what, txn_c younger, int way, logic same);
    if (younger.notes.size() == 0 || younger.notes[0].result.replay != REPLAY_NONE) begin
      fail($sformatf("%s: the younger miss did not allocate on its first pass", what));
    end else if ((first_way(younger) == way) != same) begin
      fail($sformatf("%s: the younger miss took way %0d, %s way %0d", what, first_way(younger),
                     same ? "expected" : "which should be left out, not", way));
    end
  endfunction

  // What one distance round leaves for test_distance to check
  typedef enum int {
    WAY_NONE,
    WAY_FAR,  // the younger miss takes the way when it is more than four cycles behind, else not
    WAY_NEVER,
    WAY_ALWAYS
  } way_rule_e;

  longint round_older_p0;
  txn_c round_younger;
  int round_way;
  way_rule_e round_rule;

  // A miss behind a miss that allocates. Variant 0: the older victimizes the only UX way and
  // completes at once, 1: the same but holds its way, 2: the older takes the only invalid way,
  // 3: the younger is a lookup of the older one's victim line.
  task automatic distance_victim(set_t set, int unsigned distance, int unsigned variant);
    txn_c older;
    done_delay_max = (variant == 1) ? 120 : 0;
    older = new_txn(REQ_READ_SHARED, test_line(100, set), agent_t'(3));
    run_cycles(distance);
    if (variant == 3) round_younger = new_txn(REQ_READ_SHARED, test_line(5, set), agent_t'(9));
    else round_younger = new_txn(REQ_READ_SHARED, test_line(101, set), agent_t'(4));
    drain();
    if (older.notes.size() == 0) return;
    round_older_p0 = older.notes[0].p0;
    round_way = first_way(older);
    round_rule = (variant == 3) ? WAY_NONE : (variant == 1) ? WAY_NEVER : WAY_FAR;
    if (variant == 3 && (round_younger.notes.size() == 0 || round_younger.notes[0].result.replay == REPLAY_NONE))
      fail($sformatf("victim distance %0d: the lookup of the victim line was not replayed", distance));
  endtask

  // A miss behind a hit that changes the entry. Variant 0: an Upgrade turns the way UX, 1: an
  // EvictClean leaves it invalid, 2: the Upgrade holds its way.
  task automatic distance_hit(set_t set, int unsigned distance, int unsigned variant);
    txn_c older;
    round_way = find_way(test_line(5, set));
    done_delay_max = (variant == 2) ? 120 : 0;
    older = new_txn((variant == 1) ? REQ_EVICT_CLEAN : REQ_UPGRADE, test_line(5, set), agent_t'(1));
    run_cycles(distance);
    round_younger = new_txn(REQ_READ_SHARED, test_line(101, set), agent_t'(4));
    drain();
    if (older.notes.size() == 0) return;
    round_older_p0 = older.notes[0].p0;
    round_rule = (variant == 2) ? WAY_NEVER : WAY_FAR;
  endtask

  // A miss behind a completion pass. A ReadOnce hits a UX entry, and its completion pass finds the
  // owner gone (variant 0, the entry goes I) or kept S (variant 1, SC while another way is UX).
  task automatic distance_complete(set_t set, int unsigned distance, int unsigned variant);
    txn_c reader;
    int way = find_way(test_line(5, set));
    int other = find_way(test_line(6, set));
    reader = new_txn(REQ_READ_ONCE, test_line(5, set), agent_t'(7));
    wait_phase(reader, TXN_COMP_WAIT);
    if (reader.phase != TXN_COMP_WAIT) begin
      fail($sformatf("completion distance %0d: the ReadOnce asked for no completion pass", distance));
      drain();
      return;
    end
    reader.due = cycle + 100000;
    reader.summary = '0;
    reader.summary.count = 1;
    reader.summary.owner_kept = (variant == 0) ? ST_I : ST_S;
    run_cycles(StageP7 + 4);
    done_delay_max = 0;
    reader.due = cycle;
    run_cycles(distance);
    round_younger = new_txn(REQ_READ_SHARED, test_line(101, set), agent_t'(4));
    drain();
    if (reader.notes.size() < 2) begin
      fail($sformatf("completion distance %0d: no completion pass result", distance));
      return;
    end
    round_older_p0 = reader.notes[1].p0;
    round_way = (variant == 0) ? way : other;
    round_rule = (variant == 0) ? WAY_FAR : WAY_ALWAYS;
  endtask

  // A lookup behind a sweep op that moves a UX entry out of a draining way into the only free way.
  // Variant 0: the lookup is for the moved line, 1: a miss on another line.
  task automatic distance_move(set_t set, int unsigned distance, int unsigned variant);
    set_t one[$];
    int source = find_way(test_line(5, set));
    int target = lowest(~valid_ways(set));
    way_alloc_i[source] = 1'b0;
    sweep_drain = way_bit(source);
    run_cycles(3);
    one.push_back(set);
    sweep_sets_wait(one);
    // The lookup comes on the issue port, whose ops reach P0 a cycle after they are accepted
    run_cycles(distance - 1);
    if (variant == 0) round_younger = new_txn(REQ_READ_SHARED, test_line(5, set), agent_t'(6));
    else round_younger = new_txn(REQ_READ_SHARED, test_line(101, set), agent_t'(4));
    while (!sweep_idle() && cycle <= max_cycles) step();
    drain();
    if (!sweep_p0_of.exists(set)) begin
      fail($sformatf("move distance %0d: no sweep result", distance));
      round_younger = null;
      return;
    end
    round_older_p0 = sweep_p0_of[set];
    round_way = target;
    round_rule = (variant == 0) ? WAY_NONE : WAY_FAR;
    if (variant == 0 && (round_younger.notes.size() == 0 || !round_younger.notes[0].result.hit ||
                         first_way(round_younger) != target))
      fail($sformatf("move distance %0d: the lookup of the moved line did not hit way %0d", distance, target));
  endtask

  // A miss that writes its bank at P5, and a miss on the same row (variant 0), another row of the
  // same bank (1) or the same row of another bank (2). Only a read in the cycle of the P5 write of
  // its own bank waits, one cycle.
  task automatic distance_bank(set_t set, int unsigned distance, int unsigned variant);
    set_t other = (variant == 0) ? set :
        (variant == 1) ? make_set((row_of(set) + 1) % SetsPerBank, bank_of(set)) :
        make_set(row_of(set), (bank_of(set) + 1) % BanksPerPipe);
    txn_c older;
    done_delay_max = 0;
    older = new_txn(REQ_READ_SHARED, test_line(100, set), agent_t'(3));
    run_cycles(distance);
    round_younger = new_txn(REQ_READ_SHARED, test_line(101, other), agent_t'(4));
    drain();
    if (older.notes.size() == 0) return;
    round_older_p0 = older.notes[0].p0;
    round_way = first_way(older);
    round_rule = (variant == 0) ? WAY_FAR : WAY_NONE;
  endtask

  int unsigned seen_sweep_rule[logic [1:0]];  // first visits by valid and pending

  // A sweep op that drains a way behind a lookup that hits the draining entry: a ReadShared that
  // forwards and keeps it valid (variant 0), the owner's EvictDirty that leaves it invalid (1), a
  // ReadUnique that makes another agent the owner (2), the EvictDirty again with its transaction
  // holding the way for long (3), and the ReadUnique holding it for long (4). A valid way stays
  // pending and flagged while the lookup is one to four cycles ahead or the way is busy. An
  // invalid way is done at once, busy or not.
  task automatic distance_sweep(set_t set, int unsigned distance, int unsigned variant);
    string what = $sformatf("sweep variant %0d distance %0d", variant, distance);
    txn_c older;
    set_t one[$];
    int source = find_way(test_line(5, set));
    longint seen;
    longint want = distance;
    logic valid_after = !(variant inside {1, 3});
    logic busy;
    logic pending;
    way_alloc_i[source] = 1'b0;
    sweep_drain = way_bit(source);
    run_cycles(3);
    done_delay_max = 0;
    case (variant)
      0: older = new_txn(REQ_READ_SHARED, test_line(5, set), agent_t'(6));
      1, 3: older = new_txn(REQ_EVICT_DIRTY, test_line(5, set), agent_t'(5));
      default: older = new_txn(REQ_READ_UNIQUE, test_line(5, set), agent_t'(7));
    endcase
    if (variant >= 3) older.hold_for = 100;
    // The lookup comes on the issue port and reaches P0 a cycle after it is accepted
    run_cycles(distance + 1);
    one.push_back(set);
    sweep_sets_wait(one);
    while (!sweep_idle() && cycle <= max_cycles) step();
    drain();
    if (older.notes.size() == 0 || !first_sweep_p0_of.exists(set)) begin
      fail($sformatf("%s: no result", what));
      return;
    end
    seen = first_sweep_p0_of[set] - older.notes[0].p0;
    if (distance == StageP5 && bank_loaded.exists(older.notes[0].p0 + StageP5) &&
        bank_loaded[older.notes[0].p0 + StageP5] == bank_of(set))
      want = distance + 1;
    if (seen != want) begin
      fail($sformatf("%s: sweep op offered %0d cycles behind reached P0 %0d cycles behind, expected %0d", what,
                     distance, seen, want));
    end else begin
      seen_distance[int'(seen)]++;
    end

    // First visit against the rule for the way's state after the lookup
    busy = first_sweep_busy_of[set][source];
    if (variant >= 3 && seen > ExcludeDistance && !busy)
      fail($sformatf("%s: draining way %0d was not busy at the first visit", what, source));
    pending = valid_after && (seen <= ExcludeDistance || busy);
    if (first_sweep_done_of[set][source] == pending) begin
      fail($sformatf("%s: the first visit %s draining way %0d, which is %s, %s and hit %0d cycles ahead", what,
                     pending ? "passed" : "left pending", source, valid_after ? "valid" : "invalid",
                     busy ? "busy" : "not busy", seen));
    end
    if (first_sweep_flags_of[set][source] != pending)
      fail($sformatf("%s: the first visit flagged draining way %0d %0b, expected %0b", what, source,
                     first_sweep_flags_of[set][source], pending));
    if (valid_after && find_way(test_line(5, set)) == source)
      fail($sformatf("%s: the drain left line %h in way %0d", what, test_line(5, set), source));
    seen_sweep_rule[{valid_after, pending}]++;
  endtask

  task automatic test_distance(string scenario);
    int unsigned variants = (scenario == "victim") ? 4 : (scenario == "hit") ? 3 :
        (scenario == "bank") ? 3 : (scenario == "sweep") ? 5 : 2;
    int unsigned round = 0;
    for (int unsigned distance = 1; distance <= MaxDistance; distance++) begin
      for (int unsigned variant = 0; variant < variants; variant++) begin
        set_t set = make_set(2 * round + 1, round % BanksPerPipe);
        string what = $sformatf("%s variant %0d distance %0d", scenario, variant, distance);
        int unique_index = 5;
        agent_t unique_agent = agent_t'(5);
        int second_index = -1;
        int invalid_index = -1;
        // The tracker withdraws a lookup of a victim line from its issue port once the victim has
        // left P5, so the lookup is never offered that late
        if (scenario == "victim" && variant == 3 && distance == MaxDistance) continue;
        case (scenario)
          "victim", "bank": begin
            unique_agent = agent_t'(2);
            if (variant == 2 && scenario == "victim") begin
              unique_index = -1;
              invalid_index = 5;
            end
          end
          "hit": unique_index = -1;
          "complete": if (variant == 1) second_index = 6;
          default: invalid_index = 6;
        endcase
        prepare_set(set, unique_index, unique_agent, second_index, invalid_index);
        round_younger = null;
        round_rule = WAY_NONE;
        case (scenario)
          "victim": distance_victim(set, distance, variant);
          "hit": distance_hit(set, distance, variant);
          "complete": distance_complete(set, distance, variant);
          "move": distance_move(set, distance, variant);
          "sweep": distance_sweep(set, distance, variant);
          default: distance_bank(set, distance, variant);
        endcase
        done_delay_max = 40;
        way_alloc_i = '1;
        sweep_drain = '0;
        if (round_younger != null) begin
          check_distance(what, round_older_p0, round_younger, distance);
          if (round_rule != WAY_NONE && round_younger.notes.size() != 0)
            expect_way(what, round_younger, round_way, round_rule == WAY_ALWAYS ||
                       (round_rule == WAY_FAR && round_younger.notes[0].p0 - round_older_p0 > ExcludeDistance));
        end
        round++;
      end
    end
    foreach (seen_distance[distance])
      $display("younger ops %0d cycles behind the older one: %0d", distance, seen_distance[distance]);
    if (scenario == "sweep") begin
      $display("first visits: valid pending %0d, valid done %0d, invalid done %0d", count_rule(2'b11),
               count_rule(2'b10), count_rule(2'b00));
      foreach (seen_flag_offset[offset]) $display("passed reports at P%0d: %0d", 5 + offset, seen_flag_offset[offset]);
      if (count_rule(2'b11) == 0 || count_rule(2'b10) == 0 || count_rule(2'b00) == 0)
        fail("a first-visit outcome of the drain rule was never reached");
    end
    for (int distance = 1; distance <= MaxDistance; distance++) begin
      if (distance != StageP5 && !seen_distance.exists(distance))
        fail($sformatf("no younger op reached P0 %0d cycles behind the older one", distance));
    end
    if (seen_stall_hold == 0) fail("no op waited for a P5 write of its bank");
  endtask

  // TAG-LOST SETS
  // An op marks the set tag-lost, and an op on the set follows 1 to 7 cycles behind. Marking op 0
  // hits a shared entry, 1 is a ReadOnce miss. Follower 0 is a ReadShared of the lost line, 1 the
  // owner's EvictDirty of it, 2 a ReadOnce miss, 3 a ReadShared miss in a set whose only invalid
  // way is the one invalidated for its tag. Two later misses must still find the mark.
  task automatic test_tag_lost_distance();
    int unsigned round = 0;
    map_macros('1);
    for (int unsigned distance = 1; distance <= MaxDistance; distance++) begin
      for (int unsigned marker = 0; marker < 2; marker++) begin
        for (int unsigned follower = 0; follower < 4; follower++) begin
          set_t set = make_set(2 * round + 1, round % BanksPerPipe);
          string what = $sformatf("tag-lost marker %0d follower %0d distance %0d", marker, follower, distance);
          txn_c older;
          txn_c younger;
          txn_c later;
          int lost_way;
          prepare_set(set, 5, agent_t'(5), -1, (follower != 3) ? 6 : -1);
          lost_way = find_way(test_line(5, set));
          inject_tag_loss(set, way_t'(lost_way));
          if (marker == 0) older = new_txn(REQ_READ_SHARED, test_line(3, set), agent_t'(2));
          else older = new_txn(REQ_READ_ONCE, test_line(200, set), agent_t'(7));
          run_cycles(distance);
          case (follower)
            0: younger = new_txn(REQ_READ_SHARED, test_line(5, set), agent_t'(6));
            1: younger = new_txn(REQ_EVICT_DIRTY, test_line(5, set), agent_t'(5));
            2: younger = new_txn(REQ_READ_ONCE, test_line(201, set), agent_t'(8));
            default: younger = new_txn(REQ_READ_SHARED, test_line(204, set), agent_t'(9));
          endcase
          drain();
          if (older.notes.size() == 0) continue;
          check_distance(what, older.notes[0].p0, younger, distance);
          if (younger.notes.size() != 0) begin
            pass_note_t note = younger.notes[0];
            if (follower == 3 && younger.notes[0].p0 - older.notes[0].p0 > ExcludeDistance &&
                first_way(younger) != lost_way)
              fail($sformatf("%s: the miss took way %0d, not way %0d invalidated for its tag", what,
                             first_way(younger), lost_way));
            if (follower == 1 && note.result.rsp_op != RSP_COMP_DBID)
              fail($sformatf("%s: the EvictDirty that missed was answered %s", what, note.result.rsp_op.name()));
            if (follower != 1 && !(note.snoop_valid && note.snoop.broadcast && note.snoop.opcode == SNP_CLEAN_INVALID))
              fail($sformatf("%s: the follower's miss did not broadcast", what));
          end

          // The mark is in the row for ops that read it from the macro
          later = new_txn(REQ_READ_SHARED, test_line(202, set), agent_t'(4));
          wait_phase(later, TXN_DONE);
          later = new_txn(REQ_READ_ONCE, test_line(203, set), agent_t'(3));
          wait_phase(later, TXN_DONE);
          drain();
          if (later.notes.size() == 0 || !(later.notes[0].snoop_valid && later.notes[0].snoop.broadcast))
            fail($sformatf("%s: a later miss in the set did not broadcast, so the mark was lost", what));
          if (tag_error_expected.exists(set)) fail($sformatf("%s: the uncorrectable tag was not reported", what));
          round++;
        end
      end
    end
    foreach (seen_distance[distance])
      $display("followers %0d cycles behind the marking op: %0d", distance, seen_distance[distance]);
    $display("%0d broadcasts for misses in tag-lost sets", seen_tag_lost_broadcast);
  endtask

  // PIN REGISTER SHARING
  localparam int GroupFirst = 4;  // ways 4 to 7 share their address and write enable registers

  // Every way SC for agent 1, then three ways of the group UX, each for its own agent
  task automatic prepare_group(set_t set);
    for (int index = 0; index < SfWays; index++) serial(REQ_READ_EXCL, test_line(index, set), agent_t'(1));
    for (int way = GroupFirst; way < GroupFirst + 3; way++) serial(REQ_READ_UNIQUE, test_line(way, set), agent_t'(way - 2));
    drain();
    for (int way = GroupFirst; way < GroupFirst + 4; way++) begin
      if (find_way(test_line(way, set)) != way) fail($sformatf("set %0h: line %0d is not in way %0d", set, way, way));
    end
  endtask

  function automatic void compare_rows(string what, set_t set, logic [127:0] earlier[$], logic [127:0] later[$],
                                       way_mask_t changed);
    for (int way = 0; way < SfWays; way++) begin
      if ((earlier[way] != later[way]) != changed[way]) begin
        fail($sformatf("%s: set %0h way %0d %s", what, set, way,
                       changed[way] ? "kept its row, but its entry was written" : "changed, but no op on the set changed it"));
      end
    end
  endfunction

  // A P5 write of ways 4 to 6 of S2 (bank 2), a miss that can only take way 5 and finds one flip in
  // way 4 and one in way 6, followed 1 to 6 cycles later by a write of one way of S1 (bank 1): an
  // Upgrade of the SC entry in way 7 (variant 0), or the write-back of a flip in way 6 by an
  // EvictClean that misses (1)
  task automatic test_pin_share();
    int unsigned round = 0;
    map_macros('1);
    allow_ecc_reports = 1'b1;
    for (int unsigned variant = 0; variant < 2; variant++) begin
      for (int unsigned distance = 1; distance <= StageP5; distance++) begin
        set_t first_set = make_set(10 + round, 2);
        set_t second_set = make_set(10 + round, 1);
        string what = $sformatf("pin share variant %0d distance %0d", variant, distance);
        logic [127:0] first_before[$];
        logic [127:0] second_before[$];
        logic [127:0] first_after[$];
        logic [127:0] second_after[$];
        txn_c first;
        txn_c second;
        prepare_group(first_set);
        prepare_group(second_set);
        snapshot(first_set, first_before);
        snapshot(second_set, second_before);

        inject_flip(first_set, way_t'(GroupFirst));
        inject_flip(first_set, way_t'(GroupFirst + 2));
        if (variant == 1) inject_flip(second_set, way_t'(GroupFirst + 2));
        way_alloc_i = way_bit(GroupFirst + 1);
        first = new_txn(REQ_READ_SHARED, test_line(100, first_set), agent_t'(3));
        run_cycles(distance);
        if (variant == 0) second = new_txn(REQ_UPGRADE, test_line(GroupFirst + 3, second_set), agent_t'(1));
        else second = new_txn(REQ_EVICT_CLEAN, test_line(300, second_set), agent_t'(1));
        drain();
        way_alloc_i = '1;

        if (first.notes.size() == 0 || first.notes[0].result.replay != REPLAY_NONE || first_way(first) != GroupFirst + 1) begin
          fail($sformatf("%s: the miss in set %0h did not take way %0d on its first pass", what, first_set, GroupFirst + 1));
        end else begin
          check_distance(what, first.notes[0].p0, second, distance);
        end
        foreach (ecc_expected[set, way]) begin
          if (!ecc_seen.exists(set) || !ecc_seen[set].exists(way))
            fail($sformatf("%s: no corrected error reported for set %0h way %0d", what, set, way));
        end
        ecc_expected.delete();
        ecc_seen.delete();

        // Corrected ways are written back as they were, so only the changed entries differ
        snapshot(first_set, first_after);
        snapshot(second_set, second_after);
        compare_rows(what, first_set, first_before, first_after, way_bit(GroupFirst + 1));
        compare_rows(what, second_set, second_before, second_after, (variant == 0) ? way_bit(GroupFirst + 3) : '0);
        round++;
      end
    end
    audit();
  endtask

  // ERROR FLAGS UNDER THE BYPASS
  // O, a ReadOnce miss, finds an error in way w of set S. M, one cycle behind, misses and can only
  // take w. Y, a ReadOnce miss three to five cycles behind O, reads S before O's write reaches the
  // macro, so its own read still holds the bad codeword. Variant 0 has an uncorrectable tag in w,
  // variant 1 one flipped bit.
  task automatic test_bypass_flags();
    int unsigned round = 0;
    map_macros('1);
    allow_ecc_reports = 1'b1;
    for (int unsigned variant = 0; variant < 2; variant++) begin
      for (int unsigned gap = 3; gap <= 5; gap++) begin
        set_t set = make_set(30 + 2 * round, round % BanksPerPipe);
        string what = $sformatf("bypass flags variant %0d gap %0d", variant, gap);
        int way;
        int unsigned bank = bank_of(set);
        int unsigned events_before;
        int unsigned ways_before;
        int unsigned perf_before;
        txn_c older;
        txn_c miss;
        txn_c younger;
        prepare_set(set, 5, agent_t'(5), -1, -1);
        way = find_way(test_line(2, set));
        if (variant == 0) inject_tag_loss(set, way_t'(way));
        else inject_flip(set, way_t'(way));
        events_before = error_events;
        ways_before = corrected_ways;
        perf_before = corrected_perf;

        way_alloc_i = way_bit(way);
        older = new_txn(REQ_READ_ONCE, test_line(200, set), agent_t'(7));
        run_cycles(1);
        miss = new_txn(REQ_READ_SHARED, test_line(201, set), agent_t'(8));
        run_cycles(gap - 1);
        younger = new_txn(REQ_READ_ONCE, test_line(202, set), agent_t'(9));
        drain();
        way_alloc_i = '1;

        if (older.notes.size() == 0) begin
          fail($sformatf("%s: no result for O", what));
          continue;
        end
        check_distance({what, " M"}, older.notes[0].p0, miss, 1);
        check_distance({what, " Y"}, older.notes[0].p0, younger, gap);
        // A way that O invalidates for its lost tag is changed by O, so M one cycle behind may not
        // allocate it and replays. A corrected write-back changes nothing, and M takes the way at once.
        if (variant == 0) begin
          if (miss.notes.size() == 0 || miss.notes[0].result.replay != REPLAY_ALL_BUSY)
            fail($sformatf("%s: M did not replay on way %0d, which O changed", what, way));
        end else if (miss.notes.size() == 0 || miss.notes[0].result.replay != REPLAY_NONE ||
                     first_way(miss) != way) begin
          fail($sformatf("%s: M did not take way %0d on its first pass", what, way));
        end
        if (younger.notes.size() != 0) begin
          longint written = younger.notes[0].p0 + StageP6;
          if (write_ids.exists(written)) begin
            foreach (write_ids[written][index]) begin
              if (write_ids[written][index] == probe_of[bank][way])
                fail($sformatf("%s: Y wrote way %0d, which it does not change", what, way));
            end
          end
        end

        // One report and one count for the error, from O
        if (error_events - events_before != 1)
          fail($sformatf("%s: %0d error events, expected 1", what, error_events - events_before));
        if (variant == 1 && (corrected_ways - ways_before != 1 || corrected_perf - perf_before != 1)) begin
          fail($sformatf("%s: %0d corrected ways in %0d PERF15 events, expected 1 in 1", what,
                         corrected_ways - ways_before, corrected_perf - perf_before));
        end
        if (variant == 1 && !(ecc_seen.exists(set) && ecc_seen[set].exists(way)))
          fail($sformatf("%s: the corrected error was not reported", what));
        ecc_expected.delete();
        ecc_seen.delete();

        // M's line is still in w, and its completion pass finds it there
        forwarded_read(test_line(201, set), agent_t'(10), 0);
        drain();
        if (find_way(test_line(201, set)) != way) fail($sformatf("%s: M's line left way %0d", what, way));
        round++;
      end
    end
    audit();
  endtask

  // ADMITTED REQUESTS
  task automatic admit_wait(txn_c txn);
    wait_phase(txn, TXN_DONE);
  endtask

  // Taken in its admission cycle when the pipe has nothing else
  task automatic admit_idle();
    for (int round = 0; round < 16; round++) begin
      set_t set = make_set(2 + round, round % BanksPerPipe);
      txn_c txn;
      if (round % 2 == 1) serial(REQ_READ_SHARED, test_line(0, set), agent_t'(1));
      drain();
      txn = new_txn((round % 4 < 2) ? REQ_READ_SHARED : REQ_READ_UNIQUE, test_line(0, set), agent_t'(2), 1'b1);
      admit_wait(txn);
      drain();
      if (txn.notes.size() == 0 || txn.notes[0].port != PORT_ADMIT || txn.notes[0].p0 != txn.admitted_at)
        fail($sformatf("round %0d: an admitted lookup with the pipe idle was not taken in its admission cycle", round));
    end
  endtask

  // Offered when a lookup of the issue port or a completion pass is a candidate, one cycle after
  // its port handed it over, or in the same cycle as a sweep op. A clear request that was not taken
  // issues from the issue port later.
  task automatic admit_against_sources();
    way_mask_t saved_alloc = way_alloc_i;
    for (int round = 0; round < 18; round++) begin
      set_t set = make_set(20 + round, round % BanksPerPipe);
      set_t other = make_set(20 + round, (round + 1) % BanksPerPipe);
      int unsigned source = round % 3;
      txn_c rival = null;
      txn_c txn;
      set_t one[$];
      if (source == 1) begin
        serial(REQ_READ_SHARED, test_line(1, other), agent_t'(1));
        rival = new_txn(REQ_READ_SHARED, test_line(1, other), agent_t'(2));
        wait_phase(rival, TXN_COMP_WAIT);
        rival.due = cycle + 100000;
        drain_pipe();
      end
      drain_pipe();
      case (source)
        0: rival = new_txn(REQ_READ_SHARED, test_line(1, other), agent_t'(3));
        1: rival.due = cycle;
        default: begin
          way_alloc_i[SfWays-1] = 1'b0;
          sweep_drain = way_bit(SfWays - 1);
          one.push_back(other);
          sweep_sets_wait(one);
        end
      endcase
      // An issue-port op is a candidate from the cycle after it is accepted
      if (source != 2) run_cycles(1);
      txn = new_txn(REQ_READ_SHARED, test_line(0, set), agent_t'(4), 1'b1);
      admit_wait(txn);
      while (!sweep_idle() && cycle <= max_cycles) step();
      drain();
      way_alloc_i = saved_alloc;
      sweep_drain = '0;
      if (txn.notes.size() == 0) fail($sformatf("round %0d: admitted request never looked up", round));
    end
    if (!seen_admit_lost.exists(PORT_LO)) fail("no admitted lookup lost P0 to the issue port");
    if (!seen_admit_lost.exists(PORT_HI)) fail("no admitted lookup lost P0 to a completion pass");
    if (!seen_admit_lost.exists(PORT_SWEEP)) fail("no admitted lookup lost P0 to a sweep op");
    if (seen_admit_unissued == 0) fail("no clear admitted request went back to the issue port");
  endtask

  // Waits for the pipe to empty while transactions still hold their ways
  task automatic drain_pipe();
    while ((waiting.size() != 0 || admitted_flight.size() != 0 || hi_queue.size() != 0 || lo_queue.size() != 0 ||
            hi_shown != null || lo_shown != null) && cycle <= max_cycles)
      step();
    run_cycles(StageP7 + 2);
  endtask

  // Offered in the cycle in which P5 loads its bank, the admitted lookup is no candidate; on another
  // bank it is taken
  task automatic admit_bank_stall();
    for (int round = 0; round < 8; round++) begin
      set_t set = make_set(40 + round, round % BanksPerPipe);
      set_t same_bank = make_set(41 + round, round % BanksPerPipe);
      set_t other_bank = make_set(40 + round, (round + 2) % BanksPerPipe);
      set_t target = (round % 2 == 0) ? same_bank : other_bank;
      txn_c older;
      txn_c txn;
      drain();
      older = new_txn(REQ_READ_SHARED, test_line(0, set), agent_t'(1));
      // The older op reaches P0 a cycle after the issue port hands it over
      run_cycles(StageP5 + 1);
      txn = new_txn(REQ_READ_SHARED, test_line(0, target), agent_t'(2), 1'b1);
      admit_wait(txn);
      drain();
      if (older.notes.size() == 0 || txn.notes.size() == 0) continue;
      if (txn.admitted_at != older.notes[0].p0 + StageP5) begin
        fail($sformatf("round %0d: admission in cycle %0d, not in the older op's P5 cycle %0d", round,
                       txn.admitted_at, older.notes[0].p0 + StageP5));
      end else if ((round % 2 == 0) == (txn.notes[0].port == PORT_ADMIT)) begin
        fail($sformatf("round %0d: admitted lookup on %s bank %s in the cycle of the P5 write", round,
                       (round % 2 == 0) ? "the written" : "another", (round % 2 == 0) ? "was taken" : "was not taken"));
      end
    end
    if (seen_admit_stall == 0) fail("no admitted lookup met a P5 write of its bank");
  endtask

  // Requests of the other pipe are never taken, and nothing is taken while the tracker is full
  task automatic admit_other_pipe();
    txn_c txn;
    drain();
    foreign_percent = 100;
    run_cycles(40);
    foreign_percent = 0;
    admit_free_percent = 0;
    txn = new_txn(REQ_READ_SHARED, test_line(0, make_set(60, 1)), agent_t'(3), 1'b1);
    run_cycles(20);
    if (txn.admitted_at >= 0 || txn.notes.size() != 0) fail("request admitted while the tracker showed no free entry");
    admit_free_percent = 100;
    admit_wait(txn);
    drain();
    if (seen_foreign == 0) fail("no request of the other pipe was offered");
  endtask

  // A request that matched a chain or a back-invalidation is taken while the pipe is idle and
  // dropped in PA: no result, write, snoop or PLRU change. A miss one to five cycles behind it
  // finds the way the dropped lookup would have taken still free.
  task automatic admit_not_clear();
    for (int round = 0; round < 12; round++) begin
      set_t set = make_set(70 + round, round % BanksPerPipe);
      line_t line = test_line(50, set);
      int unsigned gap = 1 + round % 5;
      logic [127:0] rows_before[$];
      logic [127:0] rows_after[$];
      txn_c older = null;
      txn_c txn;
      txn_c follower = null;
      int free_way;
      prepare_set(set, -1, agent_t'(0), -1, 3);
      free_way = lowest(~valid_ways(set));
      if (round % 2 == 0) begin
        older = new_txn(REQ_READ_ONCE, line, agent_t'(2));
        wait_phase(older, TXN_HOLD);
        older.due = cycle + 200;
      end else begin
        bi_used++;
        bi_lines[line] = 1;
        bi_release_line.push_back(line);
        bi_release_at.push_back(cycle + 200);
      end
      drain_pipe();
      snapshot(set, rows_before);
      txn = new_txn(REQ_READ_SHARED, line, agent_t'(4), 1'b1);
      if (round >= 4) begin
        run_cycles(gap);
        follower = new_txn(REQ_READ_SHARED, test_line(60, set), agent_t'(5));
      end else begin
        run_cycles(StageP7 + 4);
        snapshot(set, rows_after);
        foreach (rows_before[index]) begin
          if (rows_after[index] !== rows_before[index]) fail($sformatf("round %0d: the dropped lookup changed macro %0d of set %0h",
                                                           round, index, set));
        end
      end
      drain();
      if (!txn.dropped) fail($sformatf("round %0d: the request that was not clear was not taken and dropped", round));
      if (txn.notes.size() == 0 || txn.notes[0].p0 <= txn.admitted_at)
        fail($sformatf("round %0d: the request that was not clear looked up in its admission cycle", round));
      if (follower != null) expect_way($sformatf("dropped lookup gap %0d", gap), follower, free_way, 1'b1);
    end
    if (seen_admit_dropped == 0) fail("no admitted lookup was dropped in PA");
  endtask

  // The same lookup on two sets with the same history, once from the issue port and once as an
  // admitted request, must give the same result, snoop, monitor update and victim
  task automatic admit_twins();
    for (int round = 0; round < 12; round++) begin
      set_t sets[2];
      txn_c txns[2];
      int unsigned kind = round % 6;
      sets[0] = make_set(100 + round, round % BanksPerPipe);
      sets[1] = make_set(120 + round, round % BanksPerPipe);
      foreach (sets[index]) begin
        prepare_set(sets[index], -1, agent_t'(0), -1, -1);
        serial(REQ_READ_SHARED, test_line(20, sets[index]), agent_t'(6));
        prepare_unique_twins(sets[index], kind == 5);
      end
      foreach (sets[index]) begin
        case (kind)
          0: txns[index] = new_txn(REQ_READ_SHARED, test_line(30, sets[index]), agent_t'(3), index == 1);
          1: txns[index] = new_txn(REQ_READ_SHARED, test_line(2, sets[index]), agent_t'(3), index == 1);
          2: txns[index] = new_txn(REQ_READ_UNIQUE, test_line(0, sets[index]), agent_t'(3), index == 1);
          3: txns[index] = new_txn(REQ_EVICT_DIRTY, test_line(2, sets[index]), agent_t'(5), index == 1);
          4: txns[index] = new_txn(REQ_UPGRADE, test_line(1, sets[index]), agent_t'(1), index == 1);
          default: txns[index] = new_txn(REQ_READ_UNIQUE, test_line(31, sets[index]), agent_t'(3), index == 1);
        endcase
        txns[index].req.txn_id = txn_t'(round);
        txns[index].req.qos = class_t'(round);
        txns[index].summary = '0;
        admit_wait(txns[index]);
        drain();
      end
      compare_twins(round, txns[0], txns[1]);
    end
  endtask

  task automatic prepare_unique_twins(set_t set, logic evict);
    serial(REQ_READ_UNIQUE, test_line(2, set), agent_t'(5));
    if (evict) serial(REQ_EVICT_CLEAN, test_line(4, set), agent_t'(1));
    drain();
  endtask

  function automatic void compare_twins(int round, txn_c lookup, txn_c admitted);
    pass_note_t first;
    pass_note_t second;
    pipe_result_t left;
    pipe_result_t right;
    snoop_job_t left_snoop;
    snoop_job_t right_snoop;
    if (lookup.notes.size() == 0 || admitted.notes.size() == 0) begin
      fail($sformatf("twin round %0d: a lookup gave no result", round));
      return;
    end
    first = lookup.notes[0];
    second = admitted.notes[0];
    if (second.port != PORT_ADMIT) fail($sformatf("twin round %0d: the admitted twin was not taken at admission", round));
    left = first.result;
    right = second.result;
    left.slot = '0;
    right.slot = '0;
    left_snoop = first.snoop;
    right_snoop = second.snoop;
    left_snoop.slot = '0;
    right_snoop.slot = '0;
    left_snoop.line = '0;
    right_snoop.line = '0;
    if (left != right) fail($sformatf("twin round %0d: result %h from the issue port, %h as admitted", round, left, right));
    if (first.snoop_valid != second.snoop_valid || (first.snoop_valid && left_snoop != right_snoop))
      fail($sformatf("twin round %0d: snoop jobs differ", round));
    if (first.mon_valid != second.mon_valid || (first.mon_valid && first.mon.kind != second.mon.kind))
      fail($sformatf("twin round %0d: monitor updates differ", round));
    if (first.bi_valid != second.bi_valid ||
        (first.bi_valid && line_tag(first.bi.line) != line_tag(second.bi.line)))
      fail($sformatf("twin round %0d: victims differ", round));
  endfunction

  // Random traffic through admission, with chained requests, a tracker that is full now and then
  // and requests of the other pipe
  task automatic admit_random();
    set_t sets[$];
    sets.push_back(make_set(150, 0));
    sets.push_back(make_set(150, 1));
    sets.push_back(make_set(151, 3));
    admit_percent = 70;
    admit_free_percent = 85;
    foreign_percent = 10;
    chain_percent = 15;
    all_requests = 1'b1;
    max_active = TrkEntries / 2;
    random_traffic(sets, SfWays + 4, 3000);
    drain();

    // Drains under the same traffic, so that all four sources compete for P0
    for (int pass = 0; pass < 4; pass++) begin
      int unsigned drained = (pass * 5 + 2) % SfWays;
      way_alloc_i[drained] = 1'b0;
      run_cycles(3);
      sweep_drain = way_bit(drained);
      sweep_sets_wait(sets);
      while (!sweep_idle() && cycle <= max_cycles) random_traffic(sets, SfWays + 4, 4);
      drain();
      foreach (sets[index]) begin
        if (dir[sets[index]][drained].valid)
          fail($sformatf("set %0h way %0d not drained", sets[index], drained));
      end
      way_alloc_i = '1;
      sweep_drain = '0;
      random_traffic(sets, SfWays + 4, 300);
      drain();
    end
    audit();
    admit_percent = 0;
    admit_free_percent = 100;
    foreign_percent = 0;
    chain_percent = 0;
    all_requests = 1'b0;
  endtask

  task automatic test_admit();
    map_macros('1);
    admit_idle();
    admit_against_sources();
    admit_bank_stall();
    admit_other_pipe();
    admit_not_clear();
    admit_twins();
    admit_random();
    $display("admitted lookups: %0d taken, %0d dropped in PA, %0d back to the issue port, %0d in a P5 write cycle",
             seen_admit_taken, seen_admit_dropped, seen_admit_unissued, seen_admit_stall);
    foreach (seen_admit_lost[port]) $display("admitted lookups behind %s: %0d", port.name(), seen_admit_lost[port]);
    if (seen_admit_taken == 0) fail("no admitted lookup was taken");
  endtask

  // CACHE STASHING
  function automatic txn_c new_stash(req_op_e opcode, line_t line, agent_t agent, agent_t target,
                                     int answer = -1, logic enabled = 1'b1);
    txn_c txn = new_txn(opcode, line, agent);
    if (txn == null) return null;
    txn.req.stash = 1'b1;
    txn.req.stash_tgt = target;
    txn.req.stash_enabled = enabled;
    txn.answer = answer;
    return txn;
  endfunction

  // Holds the offer pass back until the first pass has written its set, so that a fault put in
  // now is read first by the offer pass
  task automatic wait_offer_pass(txn_c txn);
    wait_phase(txn, TXN_COMP_WAIT);
    if (txn == null || txn.phase != TXN_COMP_WAIT) return;
    txn.due = cycle + 2 * StageP7;
    run_cycles(StageP7);
  endtask

  task automatic stash(req_op_e opcode, line_t line, agent_t agent, agent_t target, int answer = -1,
                       logic enabled = 1'b1);
    txn_c txn = new_stash(opcode, line, agent, target, answer, enabled);
    wait_phase(txn, TXN_DONE);
  endtask

  // Entry states for a fresh line: 0 miss, 1 SC {A, B}, 2 SD owner A with B, 3 UX A, 4 SC with six
  // sharers (coarse in the Large build), 5 SC {A} from a ReadExcl, 6 SD owner A with five sharers
  // (coarse in the Large build)
  localparam agent_t StashA = 1;
  localparam agent_t StashB = 3;

  task automatic stash_prepare(line_t line, int unsigned kind);
    agent_t more[4] = '{agent_t'(5), agent_t'(6), agent_t'(13), agent_t'(14)};
    case (kind)
      1: begin
        serial(REQ_READ_SHARED, line, StashA);
        forwarded_read(line, StashB, 0);
      end
      2: begin
        serial(REQ_READ_SHARED, line, StashA);
        forwarded_read(line, StashB, 1);
      end
      3: serial(REQ_READ_SHARED, line, StashA);
      4: begin
        serial(REQ_READ_SHARED, line, StashA);
        forwarded_read(line, StashB, 0);
        foreach (more[index]) serial(REQ_READ_SHARED, line, more[index]);
      end
      5: serial(REQ_READ_EXCL, line, StashA);
      6: begin
        serial(REQ_READ_SHARED, line, StashA);
        forwarded_read(line, StashB, 1);
        foreach (more[index]) forwarded_read(line, more[index], 1);
      end
      default: ;
    endcase
  endtask

  // Every stash type on every entry state, with targets outside the entry, only covered by a
  // group bit, named, and equal to the requester, each answered both ways
  task automatic stash_rows();
    req_op_e types[4] = '{REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_STASH_ONCE_SHARED,
                          REQ_STASH_ONCE_UNIQUE};
    int unsigned index = 0;
    foreach (types[type_index]) begin
      for (int unsigned kind = 0; kind < 7; kind++) begin
        set_t set = make_set(80 + kind, type_index);
        for (int unsigned target_kind = 0; target_kind < 4; target_kind++) begin
          for (int unsigned requester_kind = 0; requester_kind < 2; requester_kind++) begin
            line_t line = test_line(index++, set);
            agent_t requester = requester_kind ? StashB : agent_t'(11);
            agent_t target;
            entry_t entry;
            stash_prepare(line, kind);
            drain();
            entry = entry_of(line);
            case (target_kind)
              0: target = agent_t'(9);
              1: target = (agent_covered_only(entry) >= 0) ? agent_t'(agent_covered_only(entry)) : agent_t'(8);
              2: target = (kind == 0) ? agent_t'(12) : entry.state inside {DIR_SD, DIR_UX} ? entry.owner : StashA;
              default: target = requester;
            endcase
            if (target == requester && target_kind != 3) target = agent_t'(10);
            stash(types[type_index], line, requester, target, int'((index + target_kind) % 2));
          end
        end
      end
    end
  endtask

  // Drops by the target's enable bit and online state
  task automatic stash_config_drops();
    req_op_e types[4] = '{REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_STASH_ONCE_SHARED,
                          REQ_STASH_ONCE_UNIQUE};
    set_t set = make_set(66, 1);
    foreach (types[type_index]) begin
      for (int unsigned kind = 0; kind < 4; kind += 3) begin
        line_t line = test_line(100 + 4 * type_index + kind, set);
        stash_prepare(line, kind);
        drain();
        stash(types[type_index], line, agent_t'(11), agent_t'(9), 1, 1'b0);
        cfg_i.agent_online[9] = 1'b0;
        stash(types[type_index], line, agent_t'(11), agent_t'(9), 1);
        drain();
        cfg_i.agent_online[9] = 1'b1;
      end
    end
  endtask

  // A tag-lost set drops every stash at its first pass, and at the offer pass of one whose first
  // pass came before the tag loss
  task automatic stash_tag_lost();
    req_op_e types[4] = '{REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_STASH_ONCE_SHARED,
                          REQ_STASH_ONCE_UNIQUE};
    foreach (types[type_index]) begin
      set_t set = make_set(67, type_index);
      line_t held = test_line(0, set);
      line_t lost = test_line(1, set);
      line_t line = test_line(2, set);
      txn_c txn;
      stash_prepare(held, 2);
      serial(REQ_READ_SHARED, lost, StashA);
      drain();
      txn = new_stash(types[type_index], held, agent_t'(11), agent_t'(9), 1);
      wait_offer_pass(txn);
      inject_tag_loss(set, way_t'(find_way(lost)));
      wait_phase(txn, TXN_DONE);
      drain();
      stash_prepare(line, 3);
      drain();
      stash(types[type_index], line, agent_t'(11), agent_t'(9), 1);
      stash(types[type_index], test_line(3, set), agent_t'(11), agent_t'(9), 1);
      drain();
    end
  endtask

  // An SA hit sends the lookup to the back-invalidation and the stash decides on the miss that
  // follows. An entry that turns SA before the offer pass drops the stash there.
  task automatic stash_lost_body();
    req_op_e types[4] = '{REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_STASH_ONCE_SHARED,
                          REQ_STASH_ONCE_UNIQUE};
    foreach (types[type_index]) begin
      set_t set = make_set(68, type_index);
      line_t line = test_line(0, set);
      txn_c txn;
      stash_prepare(line, 3);
      drain();
      inject_body_loss(set, way_t'(find_way(line)));
      stash(types[type_index], line, agent_t'(11), agent_t'(9), 0);
      drain();

      // Its own set, left alone afterwards because the SA way stays there
      set = make_set(69 + type_index, type_index);
      line = test_line(0, set);
      stash_prepare(line, 2);
      drain();
      txn = new_stash(types[type_index], line, agent_t'(11), agent_t'(9), 1);
      wait_offer_pass(txn);
      inject_body_loss(set, way_t'(txn.way));
      wait_phase(txn, TXN_DONE);
      drain();
    end
  endtask

  // A partial write stash whose old line came from memory with an error drops at the offer pass
  task automatic stash_read_error();
    set_t set = make_set(73, 2);
    for (int unsigned kind = 0; kind < 4; kind += 3) begin
      line_t line = test_line(kind, set);
      txn_c txn;
      stash_prepare(line, kind);
      drain();
      txn = new_stash(REQ_WRITE_UNIQUE_PTL, line, agent_t'(11), agent_t'(9), 1);
      wait_phase(txn, TXN_COMP_WAIT);
      txn.read_err = 1'b1;
      wait_phase(txn, TXN_DONE);
      drain();
    end
  endtask

  // A write stash clears every monitor on the line, a StashOnceUnique every one but the target's
  task automatic stash_monitors();
    set_t set = make_set(74, 3);
    line_t line = test_line(0, set);
    agent_t requester = agent_t'(11);
    agent_t target = agent_t'(9);
    serial(REQ_READ_EXCL, line, requester);
    serial(REQ_READ_EXCL, line, target);
    serial(REQ_EVICT_CLEAN, line, target);
    drain();
    stash(REQ_WRITE_UNIQUE_FULL, line, requester, target, 0);
    if (monitor_armed(requester, line) || monitor_armed(target, line))
      fail("a write stash left a monitor armed on its line");
    serial(REQ_STORE_EXCL, line, requester);

    line = test_line(1, set);
    serial(REQ_READ_EXCL, line, requester);
    serial(REQ_READ_EXCL, line, target);
    serial(REQ_EVICT_CLEAN, line, target);
    drain();
    stash(REQ_STASH_ONCE_UNIQUE, line, requester, target, 1);
    if (monitor_armed(requester, line) || !monitor_armed(target, line))
      fail("a StashOnceUnique did not keep the target's monitor alone armed");
    serial(REQ_STORE_EXCL, line, target);
    drain();
  endtask

  // A stash that writes UX for the target over a hit keeps the counter and clears mig_grant, so a
  // later unique request needs no completion pass and a later read still gets the migratory grant
  task automatic stash_migratory();
    req_op_e types[2] = '{REQ_WRITE_UNIQUE_FULL, REQ_STASH_ONCE_UNIQUE};
    int unsigned grants = seen_mig_grant;
    cfg_i.migratory_enable = 1'b1;
    cfg_i.migratory_threshold = 2'd1;
    foreach (types[type_index]) begin
      line_t line = test_line(0, make_set(75, type_index));
      serial(REQ_READ_SHARED, line, StashA);
      forwarded_read(line, StashB, 1);
      serial(REQ_UPGRADE, line, StashB);
      serial(REQ_READ_SHARED, line, agent_t'(5));
      stash(types[type_index], line, agent_t'(11), agent_t'(9), 1);
      serial(REQ_READ_UNIQUE, line, agent_t'(6));
      serial(REQ_READ_SHARED, line, agent_t'(7));
      // The bench models no completion pass of a grantee snooped for another agent
      serial(REQ_EVICT_CLEAN, line, agent_t'(7));
    end
    drain();
    cfg_i.migratory_enable = 1'b0;
    if (seen_mig_grant < grants + 4) fail($sformatf("%0d migratory grants around stashes, expected 4",
                                                    seen_mig_grant - grants));
  endtask

  task automatic report_stash();
    foreach (seen_stash[kind]) $display("stash: %s: %0d", kind, seen_stash[kind]);
  endtask

  task automatic test_stash();
    string needed[$];
    map_macros('1);
    allow_ecc_reports = 1'b0;
    stash_rows();
    stash_config_drops();
    stash_tag_lost();
    stash_lost_body();
    stash_read_error();
    stash_monitors();
    stash_migratory();
    drain();
    report_stash();
    needed = '{"REQ_WRITE_UNIQUE_FULL first pass miss after snoops", "REQ_WRITE_UNIQUE_PTL first pass miss after snoops",
               "REQ_WRITE_UNIQUE_FULL first pass hit after snoops", "REQ_STASH_ONCE_SHARED first pass miss after snoops",
               "REQ_STASH_ONCE_UNIQUE first pass miss after snoops", "REQ_STASH_ONCE_SHARED first pass hit after snoops",
               "REQ_WRITE_UNIQUE_FULL offer pass hit offer", "REQ_STASH_ONCE_SHARED offer pass hit offer",
               "REQ_STASH_ONCE_UNIQUE first pass hit after snoops", "REQ_STASH_ONCE_UNIQUE first pass hit drop",
               "REQ_WRITE_UNIQUE_FULL first pass hit drop", "REQ_STASH_ONCE_SHARED first pass miss drop",
               "REQ_STASH_ONCE_UNIQUE offer pass hit offer", "REQ_WRITE_UNIQUE_PTL offer pass hit drop",
               "REQ_STASH_ONCE_SHARED offer pass hit drop", "REQ_STASH_ONCE_UNIQUE answer pass hit entry freed",
               "REQ_STASH_ONCE_SHARED answer pass hit entry changed", "REQ_WRITE_UNIQUE_FULL answer pass hit nothing",
               "SA first pass"};
    foreach (needed[index]) begin
      if (!seen_stash.exists(needed[index])) fail($sformatf("stash case not reached: %s", needed[index]));
    end
    audit();
  endtask

  task automatic test_stash_random();
    set_t sets[$];
    sets.push_back(make_set(56, 0));
    sets.push_back(make_set(56, 3));
    sets.push_back(make_set(57, 1));
    all_requests = 1'b1;
    stash_requests = 1'b1;
    chain_percent = 20;
    // Migratory mode on, so that the migratory fields a stash leaves are used
    cfg_i.migratory_enable = 1'b1;
    cfg_i.migratory_threshold = 2'd1;
    random_traffic(sets, SfWays + SfWays / 2, 4000);
    drain();
    audit();
    report_stash();
    if (seen_stash.num() < 20) fail($sformatf("only %0d stash outcomes reached", seen_stash.num()));
  endtask

  // WRITECLEAN
  int unsigned seen_write_clean[string];

  // One WriteClean at a time, with its answer checked here as well as by the model
  task automatic write_clean(line_t line, agent_t agent, logic take, string what);
    txn_c txn = new_txn(REQ_WRITE_CLEAN, line, agent);
    pass_note_t note;
    wait_phase(txn, TXN_DONE);
    if (txn == null || txn.notes.size() == 0) begin
      fail($sformatf("WriteClean %s gave no result", what));
      return;
    end
    note = txn.notes[txn.notes.size() - 1];
    if (note.result.rsp_op != (take ? RSP_COMP_DBID : RSP_COMP))
      fail($sformatf("WriteClean %s answered %s", what, note.result.rsp_op.name()));
    if (note.result.data_src != (take ? DATA_FROM_REQUESTER : DATA_NONE))
      fail($sformatf("WriteClean %s data from %s", what, note.result.data_src.name()));
    if (note.result.write_memory != take || (take && !note.result.strobed_write))
      fail($sformatf("WriteClean %s: write_memory %0b strobed %0b", what, note.result.write_memory,
                     note.result.strobed_write));
    if (note.snoop_valid || note.mon_valid || note.result.need_comp_ack || note.result.need_comp_pass)
      fail($sformatf("WriteClean %s snooped, changed a monitor or waits for more", what));
    seen_write_clean[what]++;
  endtask

  task automatic test_write_clean();
    set_t set = make_set(70, 1);
    line_t line;
    agent_t owner = agent_t'(3);
    agent_t reader = agent_t'(9);
    map_macros('1);

    // UX with the requester as owner stays UX, and a later read still forwards from it
    line = test_line(0, set);
    serial(REQ_READ_UNIQUE, line, owner);
    write_clean(line, owner, 1'b1, "UX owner");
    write_clean(line, reader, 1'b0, "UX other owner");
    serial(REQ_READ_SHARED, line, reader);

    // SD with the requester as owner becomes SC with the owner among the sharers
    line = test_line(1, set);
    serial(REQ_READ_SHARED, line, owner);
    forwarded_read(line, reader, 1);
    write_clean(line, reader, 1'b0, "SD sharer");
    write_clean(line, owner, 1'b1, "SD owner");
    write_clean(line, owner, 1'b0, "SC sharer");
    serial(REQ_READ_UNIQUE, line, agent_t'(12));

    // The owner joins four sharer pointers, so the Large field turns coarse
    line = test_line(2, set);
    serial(REQ_READ_SHARED, line, owner);
    for (int index = 0; index < NumPointers; index++)
      forwarded_read(line, agent_t'(8 + index), 1);
    write_clean(line, owner, 1'b1, "SD owner, pointers full");
    if (IsLarge) begin
      entry_t entry = entry_of(line);
      int covered_agent = agent_covered_only(entry);
      if (!entry.coarse) fail("the owner's WriteClean did not turn the sharer field coarse");
      if (covered_agent < 0) fail("no agent is covered only by a group bit");
      else write_clean(line, agent_t'(covered_agent), 1'b0, "coarse cover");
    end
    serial(REQ_READ_UNIQUE, line, agent_t'(1));

    // A snoop of a later request took the line from the writer first
    line = test_line(3, set);
    serial(REQ_READ_UNIQUE, line, owner);
    serial(REQ_READ_UNIQUE, line, reader);
    write_clean(line, owner, 1'b0, "stale after a snoop");
    write_clean(test_line(4, set), owner, 1'b0, "miss");
    drain();

    // A miss in a tag-lost set takes the data and leaves no entry, first when the WriteClean
    // itself finds the error and then on the mark
    begin
      set_t lost_set = make_set(71, 2);
      line_t lost = test_line(0, lost_set);
      serial(REQ_READ_UNIQUE, lost, owner);
      drain();
      inject_tag_loss(lost_set, way_t'(find_way(lost)));
      write_clean(lost, owner, 1'b1, "tag-lost miss, error found");
      write_clean(test_line(1, lost_set), reader, 1'b1, "tag-lost miss, marked set");
      if (find_way(test_line(1, lost_set)) >= 0) fail("a WriteClean in a tag-lost set took a way");
      drain();
    end

    audit();
    foreach (seen_write_clean[what]) $display("WriteClean %s: %0d", what, seen_write_clean[what]);
  endtask

  // REMOTE LINES
  localparam agent_t Gateway = agent_t'(NumAgents - 1);

  // The map covers every line with the remote tag bit, and the link is enabled
  function automatic void link_setup();
    cfg_i.link.enable = 1'b1;
    cfg_i.link.gateway_id = Gateway;
    cfg_i.map[2].enable = 1'b1;
    cfg_i.map[2].base = map_addr_t'(1) << (RemoteTagBit - (LineW - MapAddrW - SetW));
    cfg_i.map[2].size = cfg_i.map[2].base;
    cfg_i.map[2].limit = map_limit_t'(cfg_i.map[2].base) + map_limit_t'(cfg_i.map[2].size);
  endfunction

  // One request with the link grant chosen: 0 the lower state, 1 the higher
  task automatic remote_serial(req_op_e opcode, line_t line, agent_t agent, int pick = -1);
    txn_c txn = new_txn(opcode, line, agent);
    if (txn != null) txn.grant_pick = pick;
    wait_phase(txn, TXN_DONE);
  endtask

  task automatic link_snoop(line_t line, snp_op_e opcode, int pick = -1);
    txn_c txn = new_lsnp(line, opcode);
    if (txn != null) txn.grant_pick = pick;
    wait_phase(txn, TXN_DONE);
  endtask

  // A link snoop passes a request that waits for its link answer and changes the entry under it.
  // The request's pass after the answer then runs on the entry as the snoop left it.
  task automatic link_snoop_passes(req_op_e opcode, line_t line, agent_t agent, snp_op_e snoop, int pick,
                                   logic drop_monitor = 1'b0);
    txn_c txn = new_txn(opcode, line, agent);
    txn_c passer;
    if (txn == null) return;
    txn.grant_pick = pick;
    while (!(txn.answered && txn.phase == TXN_REPLAY) && txn.phase != TXN_DONE && cycle <= max_cycles) step();
    if (txn.phase == TXN_DONE) begin
      fail($sformatf("%s on line %h sent no link request to pass", opcode.name(), line));
      return;
    end
    txn.due = cycle + 1000000;
    passer = new_lsnp(line, snoop);
    if (passer == null) return;
    passer.passing = 1'b1;
    passer.grant_pick = 2;
    void'(chains[line].pop_back());
    chains[line].push_front(passer);
    wait_phase(passer, TXN_DONE);
    if (drop_monitor) monitor_valid[agent] = 1'b0;
    txn.due = cycle;
    wait_phase(txn, TXN_DONE);
    seen_remote[{"passed ", opcode.name(), " by ", snoop.name()}]++;
  endtask

  // Entry states of a fresh remote line: 0 miss, 1 SC {A}, 2 SC {A, B}, 3 SCU {A}, 4 UX A,
  // 5 SD owner A with B, 6 SCU {A, B}
  localparam agent_t RemoteA = 2;
  localparam agent_t RemoteB = 5;

  task automatic remote_prepare(line_t line, int unsigned kind);
    case (kind)
      1: remote_serial(REQ_READ_SHARED, line, RemoteA, 0);
      2: begin
        remote_serial(REQ_READ_SHARED, line, RemoteA, 0);
        remote_serial(REQ_READ_SHARED, line, RemoteB);
      end
      3: remote_serial(REQ_READ_EXCL, line, RemoteA, 1);
      4: remote_serial(REQ_READ_SHARED, line, RemoteA, 1);
      5: begin
        remote_serial(REQ_READ_SHARED, line, RemoteA, 1);
        forwarded_read(line, RemoteB, 1);
      end
      6: begin
        remote_serial(REQ_READ_EXCL, line, RemoteA, 1);
        remote_serial(REQ_READ_SHARED, line, RemoteB);
      end
      default: ;
    endcase
    drain();
  endtask

  function automatic logic remote_state_ok(line_t line, int unsigned kind);
    entry_t entry = entry_of(line);
    case (kind)
      0: return !entry.valid;
      1, 2: return entry.valid && entry.state == DIR_SC;
      3, 6: return entry.valid && entry.state == DIR_SCU;
      4: return entry.valid && entry.state == DIR_UX;
      default: return entry.valid && entry.state == DIR_SD;
    endcase
  endfunction

  // Every request on every socket state, with each link grant
  task automatic remote_rows();
    req_op_e types[14] = '{REQ_READ_SHARED, REQ_READ_EXCL, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_STORE_EXCL,
                           REQ_READ_ONCE, REQ_EVICT_CLEAN, REQ_EVICT_DIRTY, REQ_WRITE_CLEAN,
                           REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_ATOMIC, REQ_CLEAN_INVALID,
                           REQ_CLEAN_SHARED};
    int unsigned index = 0;
    foreach (types[type_index]) begin
      for (int unsigned kind = 0; kind < 7; kind++) begin
        for (int unsigned who = 0; who < 3; who++) begin
          for (int pick = 0; pick < 2; pick++) begin
            set_t set = make_set(90 + kind, type_index % BanksPerPipe);
            line_t line = remote_line(index++, set);
            agent_t agent = (who == 0) ? RemoteA : (who == 1) ? RemoteB : agent_t'(9);
            remote_prepare(line, kind);
            if (!remote_state_ok(line, kind)) fail($sformatf("remote line %h not prepared as state %0d", line, kind));
            // A StoreExcl of a holder finds its monitor armed when a ReadExcl came first
            if (types[type_index] == REQ_STORE_EXCL && pick == 1) begin
              remote_serial(REQ_READ_EXCL, line, agent, 1);
            end
            remote_serial(types[type_index], line, agent, pick);
            drain();
            // Leave the set for the next line
            if (entry_of(line).valid) remote_serial(REQ_CLEAN_INVALID, line, agent_t'(9));
            drain();
          end
        end
      end
    end
  endtask

  // Every link snoop on every socket state
  task automatic remote_link_snoops();
    snp_op_e types[9] = '{SNP_SHARED, SNP_SHARED_FWD, SNP_CLEAN_SHARED, SNP_UNIQUE, SNP_CLEAN_INVALID,
                          SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN, SNP_STASH_SHARED, SNP_STASH_UNIQUE};
    int unsigned index = 0;
    foreach (types[type_index]) begin
      for (int unsigned kind = 0; kind < 7; kind++) begin
        for (int round = 0; round < 3; round++) begin
          set_t set = make_set(100 + kind, type_index % BanksPerPipe);
          line_t line = remote_line(200 + index++, set);
          remote_prepare(line, kind);
          link_snoop(line, types[type_index], round + index % 2);
          // A request after the snoop sees the socket state the snoop left
          remote_serial(REQ_READ_UNIQUE, line, agent_t'(9), round);
          drain();
          remote_serial(REQ_CLEAN_INVALID, line, agent_t'(9));
          drain();
        end
      end
    end
  endtask

  // Stashes of remote lines, and stashes to the gateway agent
  task automatic remote_stashes();
    req_op_e types[4] = '{REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_STASH_ONCE_SHARED,
                          REQ_STASH_ONCE_UNIQUE};
    foreach (types[type_index]) begin
      for (int unsigned kind = 0; kind < 7; kind += 3) begin
        set_t set = make_set(110, type_index);
        line_t line = remote_line(300 + 8 * type_index + kind, set);
        line_t local_line = test_line(300 + 8 * type_index + kind, set);
        remote_prepare(line, kind);
        stash(types[type_index], line, agent_t'(11), agent_t'(9), 1);
        drain();
        stash_prepare(local_line, kind);
        drain();
        stash(types[type_index], local_line, agent_t'(11), Gateway, 1);
        drain();
      end
    end
  endtask

  // Link snoops that pass a waiting request
  task automatic remote_passing();
    set_t set = make_set(112, 1);
    for (int pick = 0; pick < 2; pick++) begin
      line_t line = remote_line(400 + 8 * pick, set);
      // The shared socket is taken: the ReadOnce answer leaves a miss, which asks again
      remote_prepare(line, 1);
      link_snoop_passes(REQ_READ_SHARED, line, RemoteB, SNP_UNIQUE, pick);
      drain();
      remote_serial(REQ_CLEAN_INVALID, line, agent_t'(9));

      // The Upgrade's entry lost R, so it is served as a ReadUnique with the link data
      line = remote_line(401 + 8 * pick, set);
      remote_prepare(line, 1);
      link_snoop_passes(REQ_UPGRADE, line, RemoteA, SNP_UNIQUE, pick);
      drain();
      remote_serial(REQ_CLEAN_INVALID, line, agent_t'(9));

      // A StoreExcl whose monitor the snoop cleared fails and ends the socket's new copy
      line = remote_line(402 + 8 * pick, set);
      remote_prepare(line, 1);
      remote_serial(REQ_READ_EXCL, line, RemoteA);
      link_snoop_passes(REQ_STORE_EXCL, line, RemoteA, SNP_UNIQUE, pick);
      drain();
      remote_serial(REQ_CLEAN_INVALID, line, agent_t'(9));

      // A StoreExcl that fails on the entry still held keeps the unique socket as SCU
      line = remote_line(403 + 8 * pick, set);
      remote_prepare(line, 1);
      remote_serial(REQ_READ_EXCL, line, RemoteA);
      link_snoop_passes(REQ_STORE_EXCL, line, RemoteA, SNP_SHARED, pick, 1'b1);
      if (entry_of(line).state != DIR_SCU) fail($sformatf("failed StoreExcl left line %h %s", line,
                                                          entry_of(line).state.name()));
      drain();
      remote_serial(REQ_CLEAN_INVALID, line, agent_t'(9));

      // A ReadUnique from a shared socket finds a miss after the remote home's snoop
      line = remote_line(404 + 8 * pick, set);
      remote_prepare(line, 2);
      link_snoop_passes(REQ_READ_UNIQUE, line, agent_t'(9), SNP_UNIQUE, pick);
      drain();
      remote_serial(REQ_CLEAN_INVALID, line, agent_t'(9));

      // The owner's ReadExcl on UX: the snoop leaves a miss, and the pass asks for ReadShared
      line = remote_line(405 + 8 * pick, set);
      remote_prepare(line, 4);
      link_snoop_passes(REQ_READ_EXCL, line, RemoteA, SNP_SHARED, pick);
      drain();
      remote_serial(REQ_CLEAN_INVALID, line, agent_t'(9));
    end
  endtask

  // Way drains of remote lines: a move keeps SCU, and a back-invalidation carries the state
  task automatic remote_drains();
    for (int round = 0; round < 8; round++) begin
      set_t set = make_set(114 + round, round % BanksPerPipe);
      int unsigned drained = (round * 3 + 1) % SfWays;
      logic move = (round % 2 == 0);
      set_t one[$];
      for (int index = 0; index < SfWays; index++) begin
        line_t line = remote_line(500 + index, set);
        case (index % 3)
          0: remote_serial(REQ_READ_EXCL, line, RemoteA, 1);
          1: remote_serial(REQ_READ_SHARED, line, RemoteA, 0);
          default: remote_serial(REQ_READ_SHARED, line, RemoteB, 1);
        endcase
      end
      drain();
      if (move) begin
        int unsigned way = (drained + 5) % SfWays;
        remote_serial(REQ_CLEAN_INVALID, make_line(dir[set][way].tag, set), agent_t'(9));
        drain();
      end
      if (!dir[set][drained].valid) begin
        fail($sformatf("remote drain round %0d: set %0h way %0d holds nothing", round, set, drained));
        continue;
      end
      way_alloc_i[drained] = 1'b0;
      sweep_drain = '0;
      sweep_drain[drained] = 1'b1;
      one.push_back(set);
      run_cycles(3);
      sweep_sets_wait(one);
      while (!sweep_idle() && cycle <= max_cycles) step();
      drain();
      if (dir[set][drained].valid) fail($sformatf("set %0h way %0d not drained", set, drained));
      way_alloc_i = '1;
      sweep_drain = '0;
    end
    if (seen_remote_drain == 0) fail("no remote line was back-invalidated by a drain");
  endtask

  task automatic report_remote();
    foreach (seen_remote[kind]) $display("remote: %s: %0d", kind, seen_remote[kind]);
  endtask

  task automatic test_remote();
    string needed[$];
    map_macros('1);
    link_setup();
    remote_rows();
    remote_link_snoops();
    remote_stashes();
    remote_passing();
    remote_drains();
    drain();
    report_remote();
    needed = '{"REQ_READ_SHARED first miss: link REQ_READ_SHARED", "REQ_READ_SHARED answered ST_S miss: served to DIR_SC",
               "REQ_READ_SHARED answered ST_E miss: served to DIR_UX", "REQ_READ_EXCL answered ST_E miss: served to DIR_SCU",
               "REQ_READ_UNIQUE first DIR_SC: link REQ_READ_UNIQUE", "REQ_READ_UNIQUE first DIR_SCU: link REQ_READ_ONCE",
               "REQ_UPGRADE first DIR_SC: link REQ_UPGRADE", "REQ_UPGRADE answered ST_E DIR_SC: local snoop to DIR_UX",
               "REQ_READ_UNIQUE answered ST_M miss: served to DIR_UX", "REQ_READ_ONCE first DIR_UX: link REQ_READ_ONCE",
               "REQ_EVICT_CLEAN first DIR_SC: served evict", "REQ_EVICT_DIRTY first DIR_UX: served evict",
               "REQ_WRITE_UNIQUE_FULL first DIR_SC: local snoop evict forward", "REQ_ATOMIC first miss: served forward",
               "REQ_CLEAN_SHARED first DIR_UX: local snoop forward",
               "SNP_SHARED first DIR_SCU: answer ST_S to DIR_SC", "SNP_SHARED first DIR_SC: answer ST_S",
               "SNP_CLEAN_SHARED first DIR_SCU: answer ST_E", "SNP_UNIQUE first DIR_SCU: local snoop",
               "SNP_UNIQUE completion DIR_SCU: answer ST_I", "SNP_SHARED completion DIR_UX: answer ST_S to DIR_SC",
               "SNP_CLEAN_SHARED completion DIR_SD: answer ST_E to DIR_SCU", "SNP_UNIQUE_FWD first miss: answer ST_I",
               "REQ_STASH_ONCE_SHARED first miss: served stash drop",
               "REQ_WRITE_UNIQUE_FULL first DIR_SCU: local snoop evict forward stash drop",
               "REQ_READ_SHARED answered ST_I miss: link REQ_READ_SHARED", "REQ_UPGRADE answered ST_E miss: served to DIR_UX",
               "REQ_STORE_EXCL answered ST_E miss: served evict", "REQ_STORE_EXCL answered ST_E DIR_SC: served to DIR_SCU",
               "REQ_READ_EXCL answered ST_I miss: link REQ_READ_SHARED"};
    foreach (needed[index]) begin
      if (!seen_remote.exists(needed[index])) fail($sformatf("remote case not reached: %s", needed[index]));
    end
    audit();
  endtask

  // Random requests on local lines and their remote twins, with link snoops
  task automatic test_remote_random();
    set_t sets[$];
    sets.push_back(make_set(58, 0));
    sets.push_back(make_set(58, 2));
    sets.push_back(make_set(59, 1));
    link_setup();
    all_requests = 1'b1;
    stash_requests = 1'b1;
    remote_percent = 60;
    lsnp_percent = 25;
    chain_percent = 20;
    random_traffic(sets, SfWays, 4000);
    drain();
    audit();
    report_remote();
    if (seen_remote.num() < 40) fail($sformatf("only %0d remote outcomes reached", seen_remote.num()));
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
      for (int way = 0; way < SfWays; way++) dir[set][way] = empty_entry();
    end
    foreach (slot_used[slot]) slot_used[slot] = 1'b0;
    foreach (monitor_valid[agent]) begin
      monitor_valid[agent] = 1'b0;
      monitor_line[agent]  = '0;
    end
    foreach (probe_known[bank, way]) probe_known[bank][way] = 1'b0;

    // Reset, then initialization with a lookup and an admitted request waiting
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    lo_valid_i = 1'b1;
    admit_valid_i = 1'b1;
    admit_free_i = 1'b1;
    admit_req_i = '0;
    admit_req_i.line = make_line('0, make_set(0, 0));
    while (!init_done_o) begin
      @(negedge clk_i);
      if (lo_ready_o && !init_done_o) fail("lookup port ready during initialization");
      if (admit_taken_o) fail("admitted lookup taken during initialization");
      if (cycle > 2000) begin
        $display("TEST FAILED: %s: initialization never finished", report_name);
        $fatal(1, "watchdog");
      end
    end
    lo_valid_i = 1'b0;
    admit_valid_i = 1'b0;
    admit_free_i = 1'b0;
    $display("initialization done after %0d cycles", cycle);
    finalized = longint'(cycle) - 1;
    running = 1'b1;

    case (test_name)
      "sf_pipe_basic": test_basic();
      "sf_pipe_set_conflict": test_set_conflict();
      "sf_pipe_random": test_random();
      "sf_pipe_dead_way": test_dead_way();
      "sf_pipe_ecc": test_ecc();
      "sf_pipe_requests": test_requests();
      "sf_pipe_comp_answer": test_comp_answer();
      "sf_pipe_bi_full": test_bi_full();
      "sf_pipe_drain": test_drain();
      "sf_pipe_distance_victim": test_distance("victim");
      "sf_pipe_distance_hit": test_distance("hit");
      "sf_pipe_distance_complete": test_distance("complete");
      "sf_pipe_distance_move": test_distance("move");
      "sf_pipe_distance_bank": test_distance("bank");
      "sf_pipe_distance_sweep": test_distance("sweep");
      "sf_pipe_tag_lost_distance": test_tag_lost_distance();
      "sf_pipe_admit": test_admit();
      "sf_pipe_pin_share": test_pin_share();
      "sf_pipe_bypass_flags": test_bypass_flags();
      "sf_pipe_stash": test_stash();
      "sf_pipe_stash_random": test_stash_random();
      "sf_pipe_write_clean": test_write_clean();
      "sf_pipe_remote": test_remote();
      "sf_pipe_remote_random": test_remote_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (cycle > max_cycles) fail($sformatf("cycle watchdog at %0d cycles", max_cycles));
    if (active.size() != 0) fail($sformatf("%0d transactions left at the end", active.size()));
    if (tag_error_expected.size() != 0) fail("an injected tag error was never reported");
    $display(
        "%0d transactions, %0d victims, %0d forwards, replays: all busy %0d, no entry %0d, victimized %0d",
        txn_count, seen_victims, seen_forward, count_of(REPLAY_ALL_BUSY), count_of(REPLAY_NO_BI),
        count_of(REPLAY_HIT_VICTIMIZED));
    $display("%0d cycles in which an op waited for a P5 write of its bank", seen_stall_hold);
    $display("%0d cycles in which an issue-port op waited behind the one before it", seen_behind_port);
    foreach (repeats[kind]) begin
      if (repeats[kind] > 1) $display("%s: %0d times in all", kind, repeats[kind]);
    end
    if (errors == 0) $display("TEST PASSED: %s", report_name);
    else $display("TEST FAILED: %s: %0d errors", report_name, errors);
    $finish;
  end

  function automatic int unsigned count_rule(logic [1:0] rule);
    return seen_sweep_rule.exists(rule) ? seen_sweep_rule[rule] : 0;
  endfunction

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
