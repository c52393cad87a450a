module tb_tracker;
  import fb_pkg::*;
  import tracker_tb_pkg::*;

  localparam int unsigned PipeLatency = 5;  // P0 accept to P4 result, through PA
  localparam int unsigned MaxErrors = 40;
  localparam int unsigned TxnTimeout = 4000;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint now = 0;  // last rising edge

  always #5 clk_i = ~clk_i;

  // DUT PORTS
  fb_cfg_t cfg_i;
  logic free_o;
  logic admit_valid_i;
  req_info_t admit_req_i;
  slot_t alloc_slot_o;
  logic [NumPipes-1:0] admit_clear_o;
  logic [NumPipes-1:0] admit_taken_i;
  logic release_valid_o;
  class_t release_class_o;
  admit_mark_t admit_mark_i;
  admit_mark_t release_mark_o;
  logic [BiEntries-1:0] bi_line_valid_i;
  line_t [BiEntries-1:0] bi_line_i;
  logic bi_release_valid_i;
  line_t bi_release_line_i;
  logic [BiEntries-1:0] bi_pass_i;
  logic [BiEntries-1:0] bi_pass_dirty_i;
  logic bi_given_valid_o;
  slot_t bi_given_slot_o;
  logic [NumPipes-1:0] p5_victim_valid_i;
  line_t [NumPipes-1:0] p5_victim_line_i;
  logic [NumPipes-1:0] victim_query_valid_i;
  line_t [NumPipes-1:0] victim_query_line_i;
  logic [NumPipes-1:0] pipe_hi_valid_o;
  pipe_op_t [NumPipes-1:0] pipe_hi_op_o;
  logic [NumPipes-1:0] pipe_hi_ready_i;
  logic [NumPipes-1:0] pipe_lo_valid_o;
  pipe_op_t [NumPipes-1:0] pipe_lo_op_o;
  logic [NumPipes-1:0] pipe_lo_ready_i;
  logic [NumPipes-1:0] pipe_result_valid_i;
  pipe_result_t [NumPipes-1:0] pipe_result_i;
  set_t [NumPipes-1:0] busy_query_set_i;
  way_mask_t [NumPipes-1:0] busy_ways_o;
  logic [NumPipes-1:0] sweep_flag_valid_i;
  way_mask_t [NumPipes-1:0] sweep_flag_ways_i;
  logic [NumPipes-1:0] sweep_passed_valid_i;
  set_t [NumPipes-1:0] sweep_passed_set_i;
  logic sweep_busy_i;
  err_event_t [NumPipes-1:0] sf_err_i;
  logic snp_done_valid_i;
  slot_t snp_done_slot_i;
  snp_summary_t snp_done_summary_i;
  txn_t snp_done_stash_txn_i;
  logic comp_ack_valid_i;
  slot_t comp_ack_slot_i;
  agent_t comp_ack_src_i;
  logic dat_arrival_valid_i;
  dat_arrival_t dat_arrival_i;
  logic dat_send_valid_o;
  dat_send_t dat_send_o;
  logic dat_send_ready_i;
  logic dat_sent_valid_i;
  slot_t dat_sent_slot_i;
  logic buf_clear_valid_o;
  slot_t buf_clear_slot_o;
  logic mem_rd_valid_o;
  mem_read_t mem_rd_o;
  logic mem_rd_ready_i;
  logic mem_cancel_valid_o;
  slot_t mem_cancel_slot_o;
  logic mem_rd_done_valid_i;
  slot_t mem_rd_done_slot_i;
  logic mem_rd_done_err_i;
  logic mem_rd_done_dropped_i;
  logic mem_wr_valid_o;
  mem_write_t mem_wr_o;
  logic mem_wr_ready_i;
  logic mem_wr_done_valid_i;
  slot_t mem_wr_done_slot_i;
  logic atom_cmd_valid_o;
  slot_t atom_cmd_slot_o;
  atomic_op_e atom_cmd_op_o;
  logic atom_cmd_dword_o;
  logic [LineOffW-1:0] atom_cmd_offset_o;
  logic atom_done_valid_i;
  slot_t atom_done_slot_i;
  logic ing_rsp_valid_i;
  fb_rsp_flit_t ing_rsp_flit_i;
  logic ing_rsp_ready_o;
  logic rsp_valid_o;
  fb_rsp_flit_t rsp_flit_o;
  logic rsp_credit_i;
  agent_mask_t agent_busy_o;
  logic idle_o;
  err_event_t err_o;
  perf_vec_t perf_o;
  logic [TrkEntries-1:0] write_expect_o;
  logic [TrkEntries-1:0] evict_expect_o;
  logic link_req_valid_o;
  logic link_req_ready_i;
  fb_req_flit_t link_req_o;
  slot_t link_req_slot_o;
  logic [TrkEntries-1:0] link_expect_o;
  logic link_rsp_valid_i;
  slot_t link_rsp_slot_i;
  fb_rsp_flit_t link_rsp_i;
  logic link_retry_valid_i;
  slot_t link_retry_slot_i;
  class_t link_retry_class_i;
  logic link_grant_valid_i;
  class_t link_grant_class_i;
  logic bi_link_retried_i;
  logic link_arrival_valid_i;
  dat_arrival_t link_arrival_i;
  logic lsnp_valid_i;
  fb_snp_flit_t lsnp_i;
  logic lsnp_ready_o;
  logic link_answer_valid_o;
  fb_rsp_flit_t link_answer_o;
  logic link_answer_ready_i;
  err_event_t link_err_o;

  // The pipe takes one op per cycle, a completion pass or replay ahead of a lookup
  logic [NumPipes-1:0] hi_allow;
  logic [NumPipes-1:0] lo_allow;

  assign pipe_hi_ready_i = hi_allow;
  for (genvar p = 0; p < NumPipes; p++) begin : g_lo_ready
    assign pipe_lo_ready_i[p] = lo_allow[p] && !(pipe_hi_valid_o[p] && hi_allow[p]);
  end

  fb_tracker #(
    .req_flit_t(fb_req_flit_t),
    .snp_flit_t(fb_snp_flit_t),
    .rsp_flit_t(fb_rsp_flit_t),
    .dat_flit_t(fb_dat_flit_t)
  ) u_dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg_i),
    .free_o(free_o),
    .admit_valid_i(admit_valid_i),
    .admit_req_i(admit_req_i),
    .admit_mark_i(admit_mark_i),
    .alloc_slot_o(alloc_slot_o),
    .admit_clear_o(admit_clear_o),
    .admit_taken_i(admit_taken_i),
    .release_valid_o(release_valid_o),
    .release_class_o(release_class_o),
    .release_mark_o(release_mark_o),
    .bi_line_valid_i(bi_line_valid_i),
    .bi_line_i(bi_line_i),
    .bi_release_valid_i(bi_release_valid_i),
    .bi_release_line_i(bi_release_line_i),
    .bi_pass_i(bi_pass_i),
    .bi_pass_dirty_i(bi_pass_dirty_i),
    .bi_given_valid_o(bi_given_valid_o),
    .bi_given_slot_o(bi_given_slot_o),
    .p5_victim_valid_i(p5_victim_valid_i),
    .p5_victim_line_i(p5_victim_line_i),
    .victim_query_valid_i(victim_query_valid_i),
    .victim_query_line_i(victim_query_line_i),
    .pipe_hi_valid_o(pipe_hi_valid_o),
    .pipe_hi_op_o(pipe_hi_op_o),
    .pipe_hi_ready_i(pipe_hi_ready_i),
    .pipe_lo_valid_o(pipe_lo_valid_o),
    .pipe_lo_op_o(pipe_lo_op_o),
    .pipe_lo_ready_i(pipe_lo_ready_i),
    .pipe_result_valid_i(pipe_result_valid_i),
    .pipe_result_i(pipe_result_i),
    .busy_query_set_i(busy_query_set_i),
    .busy_ways_o(busy_ways_o),
    .sweep_flag_valid_i(sweep_flag_valid_i),
    .sweep_flag_ways_i(sweep_flag_ways_i),
    .sweep_passed_valid_i(sweep_passed_valid_i),
    .sweep_passed_set_i(sweep_passed_set_i),
    .sweep_busy_i(sweep_busy_i),
    .sf_err_i(sf_err_i),
    .snp_done_valid_i(snp_done_valid_i),
    .snp_done_slot_i(snp_done_slot_i),
    .snp_done_summary_i(snp_done_summary_i),
    .snp_done_stash_txn_i(snp_done_stash_txn_i),
    .comp_ack_valid_i(comp_ack_valid_i),
    .comp_ack_slot_i(comp_ack_slot_i),
    .comp_ack_src_i(comp_ack_src_i),
    .dat_arrival_valid_i(dat_arrival_valid_i),
    .dat_arrival_i(dat_arrival_i),
    .dat_send_valid_o(dat_send_valid_o),
    .dat_send_o(dat_send_o),
    .dat_send_ready_i(dat_send_ready_i),
    .dat_sent_valid_i(dat_sent_valid_i),
    .dat_sent_slot_i(dat_sent_slot_i),
    .buf_clear_valid_o(buf_clear_valid_o),
    .buf_clear_slot_o(buf_clear_slot_o),
    .write_expect_o(write_expect_o),
    .evict_expect_o(evict_expect_o),
    .mem_rd_valid_o(mem_rd_valid_o),
    .mem_rd_o(mem_rd_o),
    .mem_rd_ready_i(mem_rd_ready_i),
    .mem_cancel_valid_o(mem_cancel_valid_o),
    .mem_cancel_slot_o(mem_cancel_slot_o),
    .mem_rd_done_valid_i(mem_rd_done_valid_i),
    .mem_rd_done_slot_i(mem_rd_done_slot_i),
    .mem_rd_done_err_i(mem_rd_done_err_i),
    .mem_rd_done_dropped_i(mem_rd_done_dropped_i),
    .mem_wr_valid_o(mem_wr_valid_o),
    .mem_wr_o(mem_wr_o),
    .mem_wr_ready_i(mem_wr_ready_i),
    .mem_wr_done_valid_i(mem_wr_done_valid_i),
    .mem_wr_done_slot_i(mem_wr_done_slot_i),
    .atom_cmd_valid_o(atom_cmd_valid_o),
    .atom_cmd_slot_o(atom_cmd_slot_o),
    .atom_cmd_op_o(atom_cmd_op_o),
    .atom_cmd_dword_o(atom_cmd_dword_o),
    .atom_cmd_offset_o(atom_cmd_offset_o),
    .atom_done_valid_i(atom_done_valid_i),
    .atom_done_slot_i(atom_done_slot_i),
    .ing_rsp_valid_i(ing_rsp_valid_i),
    .ing_rsp_flit_i(ing_rsp_flit_i),
    .ing_rsp_ready_o(ing_rsp_ready_o),
    .rsp_valid_o(rsp_valid_o),
    .rsp_flit_o(rsp_flit_o),
    .rsp_credit_i(rsp_credit_i),
    .agent_busy_o(agent_busy_o),
    .idle_o(idle_o),
    .err_o(err_o),
    .perf_o(perf_o),
    .link_req_valid_o(link_req_valid_o),
    .link_req_ready_i(link_req_ready_i),
    .link_req_o(link_req_o),
    .link_req_slot_o(link_req_slot_o),
    .link_expect_o(link_expect_o),
    .link_rsp_valid_i(link_rsp_valid_i),
    .link_rsp_slot_i(link_rsp_slot_i),
    .link_rsp_i(link_rsp_i),
    .link_retry_valid_i(link_retry_valid_i),
    .link_retry_slot_i(link_retry_slot_i),
    .link_retry_class_i(link_retry_class_i),
    .link_grant_valid_i(link_grant_valid_i),
    .link_grant_class_i(link_grant_class_i),
    .bi_link_retried_i(bi_link_retried_i),
    .link_arrival_valid_i(link_arrival_valid_i),
    .link_arrival_i(link_arrival_i),
    .lsnp_valid_i(lsnp_valid_i),
    .lsnp_i(lsnp_i),
    .lsnp_ready_o(lsnp_ready_o),
    .link_answer_valid_o(link_answer_valid_o),
    .link_answer_o(link_answer_o),
    .link_answer_ready_i(link_answer_ready_i),
    .link_err_o(link_err_o)
  );

  // TEST CONTROL
  string test_name;
  string label;
  int unsigned seed;
  logic verbose;
  longint max_cycles;
  int unsigned errors = 0;
  string first_error = "";
  string only_case;  // run one case of a directed test
  int unsigned repeats[string];
  logic running = 1'b0;
  event stepped;

  // Handshake and delay knobs
  int unsigned ready_pct = 100;  // pipe, memory and data buffer ready
  int unsigned admit_pct = 100;
  int unsigned admit_gap = 0;  // idle cycles forced between admissions
  logic skip_unique_eb;  // leave out a case with a known failure, to look past it
  logic stale_replay = 1'b1;  // a victimized lookup is answered with a replay, else as a plain miss
  longint last_admit = -100;
  int unsigned credit_pct = 100;
  int unsigned victim_pct = 0;
  int unsigned ing_pct = 0;
  int unsigned delay_max = 20;
  int unsigned ack_delay = 4;
  int unsigned rd_latency = 12;
  int unsigned wr_latency = 6;
  longint hold_wr_until = 0;  // no write completes before this edge
  longint hold_ack_until = 0;  // no CompAck arrives before this edge
  longint lo_stall_until = 0;  // the pipe takes nothing from the lo port before this edge
  int unsigned take_pct = 100;  // pipe with nothing else takes the admitted lookup
  int unsigned taken_noise_pct = 0;  // admit_taken_i raised while admit_clear_o is low

  // MODEL STATE
  txn_c live[$];  // admitted and not yet released
  txn_c all_txns[$];
  txn_c recent[$];  // released in the last two cycles
  txn_c slot_owner[int];
  txn_c adm_queue[$];
  longint adm_at[$];
  txn_c line_txns[line_t][$];
  int line_way[line_t];
  flight_c flights[NumPipes][$];
  read_c reads[$];
  read_c slot_data[int];
  bi_c bis[BiEntries];
  line_t pool[$];
  int unsigned next_txn_id[int];
  int unsigned txn_count = 0;
  int unsigned read_count = 0;

  // Input port queues, one item driven per cycle each
  item_c snp_q[$];
  item_c ack_q[$];
  item_c sent_q[$];
  item_c wr_q[$];
  item_c arr_q[$];

  // Releases of a class that could not yet be tied to one transaction, because several of the
  // class were complete when the entry was freed
  int unsigned open_releases[int];
  admit_mark_t open_marks[int][$];  // release_mark_o of each open release

  // Sweep progress as the pipes report it
  typedef struct {
    longint at;
    set_t set;
    way_mask_t flag_ways;
  } sweep_event_t;
  sweep_event_t sweep_plan[$];
  logic sweep_running = 1'b0;

  // Scheduled hazard inputs
  typedef struct {
    longint at;
    int pipe;
    line_t line;
  } line_event_t;
  line_event_t victim_plan[$];
  line_event_t p5_plan[$];

  // RSP out
  int credits_avail = 0;
  int credits_owed = OutCreditMax;
  longint credit_start = 0;
  longint credit_return_at[$];
  fb_rsp_flit_t ing_expect[$];
  fb_rsp_flit_t ing_offer[$];
  logic ing_busy = 1'b0;
  int unsigned rsp_flits = 0;
  int unsigned ing_flits = 0;
  int unsigned credits_given = 0;

  // Inputs driven for the coming edge and what they stand for
  txn_c d_admit;
  logic [NumPipes-1:0] d_take = '0;  // the pipe chose the admitted lookup at P0
  txn_c verdict_txn;  // admitted at the last edge, its verdict is due at this one
  flight_c d_result[NumPipes];
  item_c d_snp;
  item_c d_ack;
  item_c d_sent;
  read_c d_rd;
  item_c d_wr;
  item_c d_arr;
  int d_bi_release;

  // Statistics
  int unsigned seen_victims = 0;
  int unsigned seen_evict_flits = 0;
  int unsigned seen_marks = 0;
  int unsigned seen_stale = 0;
  int unsigned seen_cancels = 0;
  int unsigned seen_replays = 0;
  int unsigned seen_chained = 0;
  int unsigned seen_hazard = 0;
  int unsigned busy_checks = 0;
  int unsigned seen_taken = 0;
  int unsigned seen_dropped = 0;
  int unsigned seen_untaken = 0;
  int unsigned seen_noise = 0;
  int unsigned seen_early = 0;

  // Sampled at the rising edge, before the DUT updates
  logic s_free;
  logic s_admit_valid;
  slot_t s_alloc_slot;
  logic [NumPipes-1:0] s_admit_clear;
  logic s_release_valid;
  class_t s_release_class;
  admit_mark_t s_release_mark;
  logic [NumPipes-1:0] s_hi_valid, s_hi_ready, s_lo_valid, s_lo_ready;
  pipe_op_t [NumPipes-1:0] s_hi_op, s_lo_op;
  set_t [NumPipes-1:0] s_busy_set;  // set asked in the cycle before, answered now
  set_t [NumPipes-1:0] busy_set_asked = '0;
  way_mask_t [NumPipes-1:0] s_busy_ways;
  logic s_dat_send_valid, s_dat_send_ready;
  dat_send_t s_dat_send;
  logic s_buf_clear_valid;
  slot_t s_buf_clear_slot;
  logic s_mem_rd_valid, s_mem_rd_ready;
  mem_read_t s_mem_rd;
  longint s_mem_rd_since = 0;  // first cycle of the current offer, which a stall extends
  logic mem_rd_held = 1'b0;
  logic s_cancel_valid;
  slot_t s_cancel_slot;
  logic s_mem_wr_valid, s_mem_wr_ready;
  mem_write_t s_mem_wr;
  logic s_ing_valid, s_ing_ready;
  fb_rsp_flit_t s_ing_flit;
  logic s_rsp_valid;
  fb_rsp_flit_t s_rsp_flit;
  logic s_rsp_credit;
  agent_mask_t s_agent_busy;
  logic s_idle;
  err_event_t s_err;
  logic s_atom_valid;
  logic [TrkEntries-1:0] s_evict_expect;

  always @(posedge clk_i) begin
    s_free = free_o;
    s_admit_valid = admit_valid_i;
    s_alloc_slot = alloc_slot_o;
    s_admit_clear = admit_clear_o;
    s_release_valid = release_valid_o;
    s_release_class = release_class_o;
    s_release_mark = release_mark_o;
    s_hi_valid = pipe_hi_valid_o;
    s_hi_ready = pipe_hi_ready_i;
    s_lo_valid = pipe_lo_valid_o;
    s_lo_ready = pipe_lo_ready_i;
    s_hi_op = pipe_hi_op_o;
    s_lo_op = pipe_lo_op_o;
    s_busy_set = busy_set_asked;
    busy_set_asked = busy_query_set_i;
    s_busy_ways = busy_ways_o;
    s_dat_send_valid = dat_send_valid_o;
    s_dat_send_ready = dat_send_ready_i;
    s_dat_send = dat_send_o;
    s_buf_clear_valid = buf_clear_valid_o;
    s_buf_clear_slot = buf_clear_slot_o;
    s_mem_rd_valid = mem_rd_valid_o;
    s_mem_rd_ready = mem_rd_ready_i;
    s_mem_rd = mem_rd_o;
    if (!mem_rd_held) s_mem_rd_since = now + 1;
    mem_rd_held = mem_rd_valid_o && !mem_rd_ready_i;
    s_cancel_valid = mem_cancel_valid_o;
    s_cancel_slot = mem_cancel_slot_o;
    s_mem_wr_valid = mem_wr_valid_o;
    s_mem_wr_ready = mem_wr_ready_i;
    s_mem_wr = mem_wr_o;
    s_ing_valid = ing_rsp_valid_i;
    s_ing_ready = ing_rsp_ready_o;
    s_ing_flit = ing_rsp_flit_i;
    s_rsp_valid = rsp_valid_o;
    s_rsp_flit = rsp_flit_o;
    s_rsp_credit = rsp_credit_i;
    s_agent_busy = agent_busy_o;
    s_idle = idle_o;
    s_err = err_o;
    s_atom_valid = atom_cmd_valid_o;
    s_evict_expect = evict_expect_o;
    now = now + 1;
  end

  // HELPERS
  function automatic void fail(string message);
    errors++;
    if (first_error == "") first_error = message;
    $display("ERROR cycle %0d: %s", now, message);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %s: %0d errors, first: %s", label, errors, first_error);
      $fatal(1, "stopping after %0d errors", errors);
    end
  endfunction

  // A fault that repeats on every transaction is reported once and counted
  function automatic void fail_kind(string kind, string message);
    if (repeats.exists(kind)) begin
      repeats[kind]++;
      return;
    end
    repeats[kind] = 1;
    fail(message);
  endfunction

  function automatic string txn_text(txn_c txn);
    return $sformatf("txn %0d (%s from %0d, line %h, class %0d, slot %0d, %s)", txn.id,
                     txn.req.opcode.name(), txn.req.src, txn.req.line, txn.req.qos, txn.slot,
                     txn.plan.name());
  endfunction

  // Marks given with a request, a fixed function of it so that neighbouring entries differ
  function automatic admit_mark_t mark_for(req_info_t req);
    admit_mark_t mark;
    mark.gateway = req.txn_id[0];
    mark.writeback = req.opcode inside {REQ_EVICT_CLEAN, REQ_EVICT_DIRTY, REQ_WRITE_CLEAN};
    return mark;
  endfunction

  function automatic string mark_text(admit_mark_t mark);
    return $sformatf("gateway %0b writeback %0b", mark.gateway, mark.writeback);
  endfunction

  function automatic string marks_text(admit_mark_t marks[$]);
    string text = "";
    foreach (marks[index]) text = {text, (index == 0) ? "" : ", ", mark_text(marks[index])};
    return (text == "") ? "none" : text;
  endfunction

  // Each mark value is freed no more often than the entries that may have freed carry it
  function automatic logic marks_fit(admit_mark_t freed[$], admit_mark_t held[$]);
    int count[1 << $bits(admit_mark_t)];
    foreach (count[value]) count[value] = 0;
    foreach (held[index]) count[int'(held[index])]++;
    foreach (freed[index]) count[int'(freed[index])]--;
    foreach (count[value]) if (count[value] < 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int unsigned rand_delay(int unsigned low, int unsigned high);
    return (high > low) ? $urandom_range(high, low) : low;
  endfunction

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic line_t make_line(int unsigned tag, set_t set);
    return {tag_t'(tag), set};
  endfunction

  function automatic logic reads_data(req_op_e opcode);
    return opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_READ_EXCL};
  endfunction

  function automatic logic never_reads(req_op_e opcode);
    return opcode inside {REQ_EVICT_CLEAN, REQ_EVICT_DIRTY, REQ_WRITE_CLEAN, REQ_CLEAN_SHARED,
                          REQ_CLEAN_INVALID, REQ_WRITE_UNIQUE_FULL};
  endfunction

  function automatic logic bi_active(line_t line, longint at);
    foreach (bis[index]) begin
      if (bis[index] != null && bis[index].line == line && bis[index].shown <= at &&
          bis[index].release_edge > at)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic bi_pending(line_t line);
    foreach (bis[index]) if (bis[index] != null && bis[index].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int bi_count();
    int count = 0;
    foreach (bis[index]) if (bis[index] != null) count++;
    return count;
  endfunction

  function automatic logic release_edge_taken(longint at);
    foreach (bis[index]) if (bis[index] != null && bis[index].release_edge == at) return 1'b1;
    return 1'b0;
  endfunction

  // A back-invalidation entry for line, seen by the tracker from shown until it is released
  function automatic void add_bi(line_t line, longint shown, longint life);
    bi_c entry = new();
    longint release_edge = shown + life;
    while (release_edge_taken(release_edge)) release_edge++;
    entry.line = line;
    entry.created = now;
    entry.shown = shown;
    entry.release_edge = release_edge;
    foreach (bis[index]) begin
      if (bis[index] == null) begin
        bis[index] = entry;
        return;
      end
    end
    fail("testbench ran out of back-invalidation entries");
  endfunction

  function automatic txn_c new_txn(req_op_e opcode, line_t line, int agent, plan_e plan, int qos);
    txn_c txn = new();
    int unsigned id;
    agent = agent % NumAgents;
    if (!next_txn_id.exists(agent)) next_txn_id[agent] = 0;
    id = next_txn_id[agent];
    next_txn_id[agent] = (id + 1) % 200;
    txn.id = txn_count++;
    txn.req = '0;
    txn.req.opcode = opcode;
    txn.req.src = agent_t'(agent);
    txn.req.txn_id = txn_t'(id);
    txn.req.line = line;
    txn.req.qos = class_t'(qos);
    txn.plan = plan;
    txn.fresh_after = 0;
    return txn;
  endfunction

  function automatic logic req_same(req_info_t a, req_info_t b);
    return a == b;
  endfunction

  function automatic txn_c owner_of(int slot, string what);
    if (!slot_owner.exists(slot) || slot_owner[slot] == null) begin
      fail($sformatf("%s for slot %0d, which holds no transaction", what, slot));
      return null;
    end
    if (slot_owner[slot].released) begin
      fail($sformatf("%s for slot %0d after its entry was freed (%s)", what, slot, txn_text(
                     slot_owner[slot])));
      return null;
    end
    return slot_owner[slot];
  endfunction

  // Give a transaction its slot, checking that the slot was free
  function automatic void bind_slot(txn_c txn, int slot, string how);
    if (txn.slot >= 0) begin
      if (txn.slot != slot)
        fail($sformatf("%s slot %0d for %s, which already has slot %0d", how, slot, txn_text(txn),
                       txn.slot));
      return;
    end
    if (slot >= TrkEntries) fail($sformatf("slot %0d is not a tracker slot", slot));
    settle_slot(slot);
    if (slot_owner.exists(slot) && slot_owner[slot] != null && !slot_owner[slot].complete)
      fail($sformatf("slot %0d given to %s while %s is not complete", slot, txn_text(txn), txn_text(
                     slot_owner[slot])));
    txn.slot = slot;
    slot_owner[slot] = txn;
    if (slot_data.exists(slot)) slot_data.delete(slot);
  endfunction

  function automatic txn_c find_unbound(req_info_t req);
    foreach (live[index]) if (live[index].slot < 0 && req_same(live[index].req, req)) return live[index];
    return null;
  endfunction

  // Way of a line in its set, kept stable while the line has an entry
  function automatic way_t way_for(line_t line);
    logic [SfWays-1:0] used = '0;
    if (line_way.exists(line)) return way_t'(line_way[line]);
    foreach (line_way[other]) if (line_set(other) == line_set(line)) used[line_way[other]] = 1'b1;
    for (int way = 0; way < SfWays; way++) begin
      if (!used[way]) begin
        line_way[line] = way;
        return way_t'(way);
      end
    end
    line_way[line] = 0;
    return '0;
  endfunction

  // PIPE MODEL
  function automatic pipe_result_t answer(txn_c txn, pipe_kind_e kind, logic stale);
    pipe_result_t result = '0;
    result.slot = slot_t'(txn.slot);
    result.kind = kind;
    result.grant = ST_I;
    result.rsp_op = RSP_COMP;
    if (kind == PIPE_COMPLETE) begin
      result.hit = 1'b1;
      result.way = txn.way;
      result.prior_state = DIR_SD;
      result.write_memory = txn.summary.data_to_home;
      result.strobed_write = txn.summary.data_to_home;
      return result;
    end
    if (txn.replays.size() != 0) begin
      result.replay = txn.replays.pop_front();
      result.prior_state = txn.replay_state;
      result.tag_lost_set = txn.replay_tag_lost;
      return result;
    end

    // A lookup behind an op that victimized its line finds its hit way gone
    if (stale && stale_replay) begin
      result.replay = REPLAY_HIT_VICTIMIZED;
      return result;
    end
    if (txn.wait_result) begin
      result.wait_backinv = 1'b1;
      return result;
    end
    case (txn.plan)
      PLAN_MISS: begin
        result.hit = 1'b1;
        result.prior_state = DIR_I;
        result.data_src = DATA_MEMORY;
        result.grant = ST_E;
        result.need_comp_ack = 1'b1;
      end
      PLAN_SC: begin
        result.hit = 1'b1;
        result.prior_state = DIR_SC;
        result.data_src = DATA_MEMORY;
        result.grant = ST_S;
        result.need_comp_ack = 1'b1;
      end
      PLAN_FWD, PLAN_FWD_EB: begin
        result.hit = 1'b1;
        result.prior_state = DIR_UX;
        result.data_src = DATA_FORWARD;
        result.snoop_sent = 1'b1;
        result.need_comp_pass = 1'b1;
        result.need_comp_ack = 1'b1;
        result.cancel_spec = 1'b1;
        result.grant = ST_S;
      end
      PLAN_UNIQUE_FWD_EB: begin
        result.hit = 1'b1;
        result.prior_state = DIR_UX;
        result.data_src = DATA_FORWARD;
        result.snoop_sent = 1'b1;
        result.need_comp_ack = 1'b1;
        result.cancel_spec = 1'b1;
        result.grant = ST_E;
      end
      PLAN_UNIQUE_SNOOP: begin
        result.hit = 1'b1;
        result.prior_state = DIR_SC;
        result.data_src = DATA_MEMORY;
        result.snoop_sent = 1'b1;
        result.need_comp_ack = 1'b1;
        result.grant = ST_E;
      end
      PLAN_UPGRADE: begin
        result.hit = 1'b1;
        result.prior_state = DIR_SC;
        result.data_src = DATA_NONE;
        result.snoop_sent = 1'b1;
        result.need_comp_ack = 1'b1;
        result.cancel_spec = 1'b1;
        result.grant = ST_E;
      end
      PLAN_EVICT_DIRTY: begin
        result.hit = 1'b1;
        result.prior_state = DIR_UX;
        result.data_src = DATA_FROM_REQUESTER;
        result.rsp_op = RSP_COMP_DBID;
        result.write_memory = 1'b1;
        result.strobed_write = 1'b1;
      end
      PLAN_EVICT_CLEAN: begin
        result.hit = 1'b1;
        result.prior_state = DIR_UX;
      end
      default: begin  // PLAN_EVICT_STALE
        result.hit = 1'b0;
        result.prior_state = DIR_I;
      end
    endcase
    if (result.hit) result.way = way_for(txn.req.line);
    return result;
  endfunction

  function automatic snp_summary_t summary_for(txn_c txn);
    snp_summary_t summary = '0;
    summary.count = 1;
    case (txn.plan)
      PLAN_FWD: begin
        summary.forwarded = 1'b1;
        summary.owner_kept = ST_S;
      end
      PLAN_FWD_EB, PLAN_UNIQUE_FWD_EB: begin
        summary.forwarded = 1'b1;
        summary.data_to_home = 1'b1;
        summary.dirty = 1'b1;
        summary.owner_kept = ST_I;
      end
      default: begin
        summary.count = 2;
        summary.owner_kept = ST_I;
      end
    endcase
    return summary;
  endfunction

  // Mark every transaction on line that has not done its first pass to wait for its back-invalidation
  function automatic void mark_line(line_t line, longint at, string why);
    txn_c chain[$];
    if (!line_txns.exists(line)) return;
    chain = line_txns[line];
    foreach (chain[index]) begin
      txn_c txn = chain[index];
      if (txn.released || txn.first_done) continue;
      if (!txn.waiting) txn.mark_edge = at;
      txn.waiting = 1'b1;
      txn.fresh_after = 64'h7fff_ffff_ffff_ffff;
      seen_marks++;
      for (int p = 0; p < NumPipes; p++) begin
        for (int f = 0; f < flights[p].size(); f++) begin
          if (flights[p][f].txn == txn && flights[p][f].accepted <= at) flights[p][f].stale = 1'b1;
        end
      end
      if (txn.spec_read != null && !txn.spec_read.done && !txn.spec_read.cancelled) begin
        txn.cancel_check = 1'b1;
        txn.cancel_due = at + 3;
      end
      if (verbose) $display("%0d: %s waits for back-invalidation (%s)", now, txn_text(txn), why);
    end
  endfunction

  // ADMISSION
  function automatic void commit_admission();
    txn_c txn;
    int pipe;
    // The request is offered regardless of free_o, as the ingress does, and taken only while free_o is high
    if (!s_admit_valid || !s_free) begin
      if (d_take != '0) fail("testbench: the pipe model took a lookup that was not admitted");
      return;
    end
    txn = d_admit;
    last_admit = now;
    void'(adm_queue.pop_front());
    void'(adm_at.pop_front());
    txn.admitted = now;
    live.push_back(txn);
    all_txns.push_back(txn);
    bind_slot(txn, int'(s_alloc_slot), "alloc_slot_o");
    if (!line_txns.exists(txn.req.line)) line_txns[txn.req.line] = {};
    for (int index = 0; index < line_txns[txn.req.line].size(); index++) begin
      if (!line_txns[txn.req.line][index].complete) txn.pred_live = 1'b1;
    end
    if (line_txns[txn.req.line].size() != 0) begin
      seen_chained++;
      txn.line_busy = 1'b1;
    end
    line_txns[txn.req.line].push_back(txn);
    for (int p = 0; p < NumPipes; p++) begin
      if (p5_victim_valid_i[p] && p5_victim_line_i[p] == txn.req.line) txn.hazard = 1'b1;
      if (victim_query_valid_i[p] && victim_query_line_i[p] == txn.req.line) txn.victim_at_admit = 1'b1;
    end
    if (bi_active(txn.req.line, now)) txn.hazard = 1'b1;
    if (txn.hazard) begin
      seen_hazard++;
      txn.waiting = 1'b1;
      txn.mark_edge = now;
      txn.fresh_after = 64'h7fff_ffff_ffff_ffff;
    end
    verdict_txn = txn;

    // A lookup taken at admission is in the pipe from this edge, and PA drops it a cycle later
    // unless the tracker finds the request clear
    pipe = int'(line_pipe(txn.req.line));
    if ((d_take & ~(NumPipes'(1) << pipe)) != '0)
      fail("testbench: the pipe model took an admitted lookup of the other pipe");
    if (d_take[pipe]) begin
      flight_c flight = new();
      flight.txn = txn;
      flight.kind = PIPE_LOOKUP;
      flight.accepted = now;
      flight.stale = txn.waiting;
      flight.admitted = 1'b1;
      flights[pipe].push_back(flight);
      txn.in_flight++;
      txn.admit_taken = 1'b1;
    end
    if (verbose)
      $display("%0d: admit %s%s%s%s", now, txn_text(txn), txn.pred_live ? " chained" : "",
               txn.hazard ? " behind a back-invalidation" : "",
               txn.admit_taken ? ", lookup taken by the pipe" : "");
  endfunction

  // Verdict on the request admitted at the last edge. It must not be clear where the line has a
  // transaction in flight, a back-invalidation, a P5 victim or a victim query, and it must be clear
  // where the line had nothing. A line whose last transaction is complete but not yet seen freed
  // may go either way.
  function automatic void take_admit_verdict();
    txn_c txn = verdict_txn;
    int pipe;
    logic must_wait;
    logic may_wait;
    verdict_txn = null;
    if (txn == null) begin
      if (s_admit_clear != '0)
        fail($sformatf("admit_clear_o %b with no admission in the cycle before", s_admit_clear));
      return;
    end
    pipe = int'(line_pipe(txn.req.line));
    if ((s_admit_clear & ~(NumPipes'(1) << pipe)) != '0)
      fail($sformatf("admit_clear_o %b for %s of pipe %0d", s_admit_clear, txn_text(txn), pipe));
    txn.admit_clear = s_admit_clear[pipe];
    must_wait = txn.pred_live || txn.hazard || txn.victim_at_admit;
    may_wait = must_wait || txn.line_busy;
    if (txn.admit_clear && must_wait)
      fail($sformatf("%s shown clear, admitted%s%s%s", txn_text(txn),
                     txn.pred_live ? " behind a transaction in flight" : "",
                     txn.hazard ? " behind a back-invalidation" : "",
                     txn.victim_at_admit ? " with a victim query on its line" : ""));
    if (!txn.admit_clear && !may_wait)
      fail($sformatf("%s not shown clear, admitted with nothing on its line", txn_text(txn)));

    if (!txn.admit_taken) begin
      if (txn.admit_clear) seen_untaken++;
      return;
    end
    for (int index = 0; index < flights[pipe].size(); index++) begin
      flight_c flight = flights[pipe][index];
      if (!flight.admitted || flight.txn != txn) continue;
      if (txn.admit_clear) begin
        seen_taken++;
        txn.lookups++;
        if (txn.issue_edge < 0) txn.issue_edge = flight.accepted;
        if (verbose) $display("%0d: pipe %0d keeps the admitted lookup of %s", now, pipe, txn_text(txn));
      end else begin
        seen_dropped++;
        flights[pipe].delete(index);
        txn.in_flight--;
        txn.admit_dropped = 1'b1;
        if (verbose) $display("%0d: pipe %0d drops the admitted lookup of %s", now, pipe, txn_text(txn));
      end
      return;
    end
    fail($sformatf("testbench lost the admitted lookup of %s", txn_text(txn)));
  endfunction

  // INPUTS TAKEN AT THIS EDGE
  function automatic void commit_inputs();
    for (int p = 0; p < NumPipes; p++) begin
      if (victim_query_valid_i[p]) begin
        seen_victims++;
        mark_line(victim_query_line_i[p], now, "victim query");
      end
    end

    if (d_bi_release >= 0) begin
      bi_c entry = bis[d_bi_release];
      bis[d_bi_release] = null;
      if (!bi_pending(entry.line) && line_txns.exists(entry.line)) begin
        txn_c chain[$] = line_txns[entry.line];
        foreach (chain[index]) begin
          txn_c txn = chain[index];
          if (txn.waiting) begin
            txn.waiting = 1'b0;
            txn.fresh_after = now;
          end
        end
      end
    end

    for (int p = 0; p < NumPipes; p++) if (d_result[p] != null) apply_result(d_result[p], pipe_result_i[p]);

    if (d_snp != null) begin
      d_snp.txn.snp_done = 1'b1;
      d_snp.txn.snp_done_edge = now;
    end
    if (d_ack != null) d_ack.txn.ack_done = 1'b1;
    if (d_sent != null) begin
      txn_c txn = d_sent.txn;
      txn.dat_sent = 1'b1;
      if (txn.need_ack) queue_ack(txn, now + rand_delay(2, 2 + ack_delay));
    end
    if (d_rd != null) begin
      read_c read = d_rd;
      read.done = 1'b1;
      read.done_edge = now;
      if (slot_owner.exists(read.slot) && slot_owner[read.slot] != null &&
          slot_owner[read.slot].id == read.txn_id) begin
        slot_owner[read.slot].reads_out--;
        if (!read.cancelled) slot_data[read.slot] = read;
      end
    end
    if (d_wr != null) d_wr.txn.writes_done++;
    if (d_arr != null) begin
      // The data buffer takes eviction data only for a slot that the tracker names
      if (d_arr.arrival.opcode == DAT_EVICT_DATA) begin
        seen_evict_flits++;
        if (!s_evict_expect[d_arr.txn.slot])
          fail($sformatf("eviction data for %s while its slot did not expect it", txn_text(d_arr.txn)));
      end
      d_arr.txn.arrivals++;
      if (d_arr.arrival.last) d_arr.txn.data_edge = now;
    end
  endfunction

  function automatic void queue_ack(txn_c txn, longint due);
    item_c item;
    if (txn.ack_queued) return;
    item = new();
    item.txn = txn;
    item.due = due;
    txn.ack_queued = 1'b1;
    ack_q.push_back(item);
  endfunction

  function automatic logic is_eviction(req_op_e opcode);
    return opcode inside {REQ_EVICT_CLEAN, REQ_EVICT_DIRTY, REQ_WRITE_CLEAN};
  endfunction

  // Every result says whether its transaction now waits after a miss, as the tracker reads it
  function automatic void note_miss_wait(txn_c txn, pipe_kind_e kind, pipe_result_t result);
    logic waits = (kind == PIPE_LOOKUP) &&
        (result.replay inside {REPLAY_ALL_BUSY, REPLAY_NO_BI}) && (result.prior_state == DIR_I) &&
        !result.tag_lost_set && !txn.waiting && !(txn.snoop && !txn.snp_done);
    if (waits && !txn.miss_wait) txn.miss_set.push_back(now);
    if (!waits && txn.miss_wait) txn.miss_end.push_back(now);
    txn.miss_wait = waits;
  endfunction

  // The transaction waited after a miss at some edge after the given one
  function automatic logic waited_after(txn_c txn, longint from);
    foreach (txn.miss_set[index]) begin
      if (index >= txn.miss_end.size() || txn.miss_end[index] > from) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void apply_result(flight_c flight, pipe_result_t result);
    txn_c txn = flight.txn;
    txn.in_flight--;
    note_miss_wait(txn, flight.kind, result);
    if (flight.stale) begin
      txn.stale_results++;
      seen_stale++;
      if (result.hit && result.replay == REPLAY_NONE && !result.wait_backinv) begin
        txn.stale_hold = 1'b1;
        txn.stale_way = result.way;
      end
      return;
    end
    if (flight.kind == PIPE_COMPLETE) begin
      txn.comp_done = 1'b1;
      return;
    end
    if (result.replay != REPLAY_NONE) begin
      seen_replays++;
      txn.replay_pending = 1'b1;
      return;
    end
    if (result.wait_backinv) begin
      txn.wait_result = 1'b0;
      txn.waiting = 1'b1;
      txn.mark_edge = now;
      txn.fresh_after = 64'h7fff_ffff_ffff_ffff;
      add_bi(txn.req.line, now + 1, rand_delay(10, 40));
      return;
    end

    // First pass
    txn.first_done = 1'b1;
    txn.first = result;
    txn.first_edge = now;
    txn.holds = result.hit;
    txn.way = result.way;
    txn.stale_hold = 1'b0;
    txn.snoop = result.snoop_sent;
    txn.expect_dat = (result.data_src == DATA_MEMORY);
    txn.expect_rsp = result.data_src inside {DATA_NONE, DATA_FROM_REQUESTER};
    txn.rsp_op = result.rsp_op;
    txn.dbid = (result.rsp_op == RSP_COMP_DBID);
    txn.need_ack = result.need_comp_ack;
    txn.expect_wr = result.write_memory;
    if (result.cancel_spec && txn.spec_read != null && !txn.spec_read.done &&
        !txn.spec_read.cancelled) begin
      txn.cancel_check = 1'b1;
      txn.cancel_due = now + 3;
    end
    if (result.snoop_sent) begin
      item_c item = new();
      txn.summary = summary_for(txn);
      txn.data_home = txn.summary.data_to_home;
      if (txn.data_home) begin
        txn.expect_wr = 1'b1;
        for (int flit = 0; flit < 2; flit++) begin
          item_c arrival = new();
          arrival.txn = txn;
          arrival.due = now + rand_delay(4, 4 + delay_max);
          arrival.arrival = '0;
          arrival.arrival.slot = slot_t'(txn.slot);
          arrival.arrival.opcode = DAT_SNP_RESP_DATA;
          arrival.arrival.src = txn.req.src + 1'b1;
          arrival.arrival.flit_idx = flit[0];
          arrival.arrival.last = (flit == 1);
          arrival.arrival.state = ST_I;
          arrival.arrival.fwd_state = ST_S;
          arrival.arrival.be_any = 1'b1;
          arr_q.push_back(arrival);
        end
      end
      item.txn = txn;
      item.due = now + rand_delay(5, 5 + delay_max);
      snp_q.push_back(item);
    end
    if (result.data_src == DATA_FORWARD && txn.need_ack)
      queue_ack(txn, now + rand_delay(6, 6 + delay_max));
  endfunction

  // OUTPUTS SEEN AT THIS EDGE
  function automatic void take_buf_clear();
    txn_c txn = null;
    if (!s_buf_clear_valid) return;

    // A clear one cycle after admission, for the slot that alloc_slot_o named
    if (slot_owner.exists(s_buf_clear_slot) && slot_owner[s_buf_clear_slot] != null &&
        !slot_owner[s_buf_clear_slot].released && !slot_owner[s_buf_clear_slot].cleared &&
        now - slot_owner[s_buf_clear_slot].admitted == 1) begin
      slot_owner[s_buf_clear_slot].cleared = 1'b1;
      return;
    end
    foreach (live[index]) begin
      if (live[index].slot < 0 && live[index].admitted <= now) begin
        txn = live[index];
        break;
      end
    end
    if (txn == null) begin
      fail_kind("clear", $sformatf("buf_clear for slot %0d with no admission waiting for a slot",
                                   s_buf_clear_slot));
      return;
    end
    if (now - txn.admitted > 1)
      fail_kind("clear_late", $sformatf("buf_clear for %s %0d cycles after admission", txn_text(txn),
                                        now - txn.admitted));
    bind_slot(txn, s_buf_clear_slot, "buf_clear");
    txn.cleared = 1'b1;
  endfunction

  function automatic logic chain_clear(txn_c txn);
    txn_c chain[$] = line_txns[txn.req.line];
    foreach (chain[index]) begin
      txn_c other = chain[index];
      if (other == txn) return 1'b1;
      if (!other.complete) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void take_pipe_op(int p, logic hi, pipe_op_t op);
    txn_c txn;
    flight_c flight;
    string port = hi ? "hi" : "lo";
    if (!slot_owner.exists(op.slot) || slot_owner[op.slot] == null || slot_owner[op.slot].released ||
        (slot_owner[op.slot].complete && !req_same(slot_owner[op.slot].req, op.req))) begin
      txn_c found = find_unbound(op.req);
      if (found != null) bind_slot(found, op.slot, "pipe op");
    end
    txn = owner_of(op.slot, $sformatf("pipe %0d %s op", p, port));
    if (txn == null) return;
    if (!req_same(op.req, txn.req))
      fail($sformatf("pipe op for slot %0d carries a request other than %s", op.slot, txn_text(txn)));
    if (p != int'(line_pipe(txn.req.line)))
      fail($sformatf("%s issued to pipe %0d, line bit 0 is %0d", txn_text(txn), p, line_pipe(
                     txn.req.line)));

    if (op.kind == PIPE_LOOKUP) begin
      if (txn.first_done) fail($sformatf("%s looked up again after its first pass", txn_text(txn)));
      if (txn.early)
        fail_kind("early_lookup", $sformatf("%s looked up after its early answer", txn_text(txn)));
      if (txn.in_flight != 0)
        fail($sformatf("%s issued a second lookup while one is in the pipe", txn_text(txn)));
      if (txn.waiting && now > txn.mark_edge)
        fail($sformatf("%s looked up while it waits for the back-invalidation of its line",
                       txn_text(txn)));
      if (!chain_clear(txn))
        fail($sformatf("%s looked up before the transaction ahead of it on the line completed",
                       txn_text(txn)));
      if (txn.replay_pending && !hi)
        fail_kind("replay_lo", $sformatf("%s replayed on the lo port", txn_text(txn)));
      txn.replay_pending = 1'b0;
      if (txn.issue_edge < 0) txn.issue_edge = now;
      txn.lookups++;
      if (hi) txn.hi_lookups++;
      else txn.lo_lookups++;
    end else if (op.kind == PIPE_COMPLETE) begin
      if (!hi) fail($sformatf("completion pass of %s on the lo port", txn_text(txn)));
      if (!txn.first_done || !txn.first.need_comp_pass)
        fail($sformatf("completion pass of %s that did not ask for one", txn_text(txn)));
      else if (!txn.snp_done)
        fail($sformatf("completion pass of %s before its snoops were done", txn_text(txn)));
      if (txn.comp_issued) fail($sformatf("second completion pass of %s", txn_text(txn)));
      if (op.way != txn.way)
        fail($sformatf("completion pass of %s carries way %0d, first pass way %0d", txn_text(txn),
                       op.way, txn.way));
      if (txn.snp_done && op.snp != txn.summary)
        fail($sformatf("completion pass of %s carries a snoop summary other than snp_done's",
                       txn_text(txn)));
      txn.comp_issued = 1'b1;
    end else begin
      fail($sformatf("tracker issued a %s op", op.kind.name()));
      return;
    end

    flight = new();
    flight.txn = txn;
    flight.kind = op.kind;
    flight.accepted = now;
    flight.hi = hi;
    flight.stale = txn.waiting;
    flights[p].push_back(flight);
    txn.in_flight++;
    if (verbose) $display("%0d: pipe %0d %s %s %s", now, p, port, op.kind.name(), txn_text(txn));
  endfunction

  function automatic void take_mem_read();
    read_c read;
    txn_c txn;
    if (!(s_mem_rd_valid && s_mem_rd_ready)) return;
    if (!slot_owner.exists(s_mem_rd.slot) || slot_owner[s_mem_rd.slot] == null ||
        slot_owner[s_mem_rd.slot].released) begin
      foreach (live[index]) begin
        if (live[index].slot < 0 && live[index].req.line == s_mem_rd.line &&
            live[index].admitted + 1 == s_mem_rd_since) begin
          bind_slot(live[index], s_mem_rd.slot, "mem_rd");
          break;
        end
      end
    end
    txn = owner_of(s_mem_rd.slot, "memory read");
    if (txn == null) return;
    if (s_mem_rd.line != txn.req.line)
      fail($sformatf("memory read of line %h for %s", s_mem_rd.line, txn_text(txn)));
    if (txn.reads_out != 0)
      fail($sformatf("second memory read for slot %0d while one is outstanding", txn.slot));
    // A speculative read is judged in the cycle it was first offered, because the memory interface
    // may hold it for some cycles
    if (s_mem_rd.spec) begin
      if (s_mem_rd_since != txn.admitted + 1)
        fail($sformatf("speculative read for %s first offered at %0d", txn_text(txn), s_mem_rd_since));
      if (txn.spec_read != null) fail($sformatf("second speculative read for %s", txn_text(txn)));
      if (txn.pred_live) fail($sformatf("speculative read for chained %s", txn_text(txn)));
      if (txn.hazard)
        fail($sformatf("speculative read for %s, admitted behind a back-invalidation", txn_text(
                       txn)));
      else if (txn.waiting && s_mem_rd_since > txn.mark_edge)
        fail($sformatf("speculative read for %s while it waits for a back-invalidation", txn_text(
                       txn)));
      if (never_reads(txn.req.opcode)) fail($sformatf("speculative read for %s", txn_text(txn)));
      if (!cfg_i.speculation_enable)
        fail($sformatf("speculative read for %s with speculation off", txn_text(txn)));
      if (txn.first_done && txn.first_edge < s_mem_rd_since)
        fail_kind("late_spec", $sformatf("speculative read for %s after its first pass", txn_text(
                                         txn)));
      txn.spec_edge = now;
    end else begin
      if (!txn.first_done || !txn.expect_dat)
        fail($sformatf("demand read for %s, which has no memory data to send", txn_text(txn)));
    end
    read = new();
    read.id = read_count++;
    read.slot = txn.slot;
    read.line = s_mem_rd.line;
    read.spec = s_mem_rd.spec;
    read.accepted = now;
    read.due = now + rand_delay(rd_latency, rd_latency + delay_max);
    read.txn_id = txn.id;
    if (s_mem_rd.spec) txn.spec_read = read;
    txn.reads_out++;
    txn.reads_total++;
    reads.push_back(read);
  endfunction

  function automatic void take_cancel();
    if (!s_cancel_valid) return;
    foreach (reads[index]) begin
      read_c read = reads[index];
      if (read.slot == s_cancel_slot && !read.done && !read.cancelled) begin
        read.cancelled = 1'b1;
        if (read.due > now + 3 && read.accepted + 2 > now) read.due = now + 2;
        seen_cancels++;
        if (slot_owner.exists(read.slot) && slot_owner[read.slot] != null)
          slot_owner[read.slot].cancelled = 1'b1;
      end
    end
  endfunction

  function automatic void take_mem_write();
    txn_c txn;
    item_c item;
    if (!(s_mem_wr_valid && s_mem_wr_ready)) return;
    txn = owner_of(s_mem_wr.slot, "memory write");
    if (txn == null) return;
    if (s_mem_wr.line != txn.req.line)
      fail($sformatf("memory write of line %h for %s", s_mem_wr.line, txn_text(txn)));
    if (!txn.first_done || !txn.expect_wr)
      fail($sformatf("memory write for %s, which has nothing to write", txn_text(txn)));
    else if (txn.arrivals < 2)
      fail($sformatf("memory write for %s before its data was complete (%0d of 2 flits)", txn_text(
                     txn), txn.arrivals));
    else if (txn.data_home && !txn.snp_done)
      fail($sformatf("memory write of snoop data for %s before the snoops were done", txn_text(txn)));
    if (txn.writes != 0) fail($sformatf("second memory write for %s", txn_text(txn)));
    if (!s_mem_wr.strobed)
      fail_kind("strobed", $sformatf("memory write for %s without strobes", txn_text(txn)));
    txn.writes++;
    item = new();
    item.txn = txn;
    item.due = now + rand_delay(wr_latency, wr_latency + delay_max);
    if (item.due < hold_wr_until) item.due = hold_wr_until;
    wr_q.push_back(item);
  endfunction

  function automatic void take_dat_send();
    txn_c txn;
    item_c item;
    read_c data;
    if (!(s_dat_send_valid && s_dat_send_ready)) return;
    txn = owner_of(s_dat_send.slot, "dat_send");
    if (txn == null) return;
    if (!txn.first_done || !txn.expect_dat) begin
      fail($sformatf("data sent for %s, which has no memory data to send", txn_text(txn)));
      return;
    end
    if (txn.dat_sent_req) fail($sformatf("data sent twice for %s", txn_text(txn)));
    if (txn.snoop && !txn.snp_done)
      fail($sformatf("data granted to %s before all snoop responses were in", txn_text(txn)));
    data = slot_data.exists(txn.slot) ? slot_data[txn.slot] : null;
    if (data == null || data.txn_id != txn.id)
      fail($sformatf("data sent for %s before any memory data reached its slot", txn_text(txn)));
    else if (data.accepted < txn.fresh_after)
      fail($sformatf("data sent for %s from a read issued at %0d, before the back-invalidation of its line freed at %0d",
                     txn_text(txn), data.accepted, txn.fresh_after));
    if (s_dat_send.opcode != DAT_COMP_DATA || s_dat_send.tgt != txn.req.src ||
        s_dat_send.txn_id != txn.req.txn_id || s_dat_send.state != txn.first.grant ||
        s_dat_send.err)
      fail($sformatf("dat_send %s to %0d txn %0d state %s err %0b for %s, expected DAT_COMP_DATA state %s",
                     s_dat_send.opcode.name(), s_dat_send.tgt, s_dat_send.txn_id,
                     s_dat_send.state.name(), s_dat_send.err, txn_text(txn), txn.first.grant.name()));
    txn.dat_sent_req = 1'b1;
    item = new();
    item.txn = txn;
    item.due = now + rand_delay(2, 2 + delay_max / 2);
    sent_q.push_back(item);
  endfunction

  function automatic void take_rsp();
    txn_c txn = null;
    if (!s_rsp_valid) return;
    rsp_flits++;
    if (credits_avail <= 0) fail("RSP flit sent without a credit");
    credits_avail--;
    credit_return_at.push_back(now + rand_delay(1, 1 + delay_max));

    foreach (ing_expect[index]) begin
      if (ing_expect[index] == s_rsp_flit) begin
        ing_expect.delete(index);
        return;
      end
    end

    foreach (all_txns[index]) begin
      txn_c other = all_txns[index];
      if (other.expect_rsp && other.rsp_seen == 0 && other.req.src == s_rsp_flit.tgt &&
          other.req.txn_id == s_rsp_flit.txn_id) begin
        txn = other;
        break;
      end
    end
    if (txn == null) begin
      foreach (all_txns[index]) begin
        txn_c other = all_txns[index];
        if (is_eviction(other.req.opcode) && !other.early && !other.first_done &&
            other.rsp_seen == 0 && other.slot >= 0 && !other.released &&
            other.req.src == s_rsp_flit.tgt && other.req.txn_id == s_rsp_flit.txn_id) begin
          take_early(other);
          return;
        end
      end
      foreach (all_txns[index]) begin
        txn_c other = all_txns[index];
        if (other.first_done && other.first.data_src == DATA_FORWARD &&
            other.req.src == s_rsp_flit.tgt && other.req.txn_id == s_rsp_flit.txn_id) begin
          fail_kind("fwd_rsp", $sformatf("RSP flit %s state %s sent to the requester of forwarded %s",
                                         s_rsp_flit.opcode.name(), s_rsp_flit.state.name(),
                                         txn_text(other)));
          return;
        end
      end
      fail($sformatf("unexpected RSP flit %s to %0d txn %0d slot %0d", s_rsp_flit.opcode.name(),
                     s_rsp_flit.tgt, s_rsp_flit.txn_id, s_rsp_flit.slot));
      return;
    end
    txn.rsp_seen++;
    txn.rsp_edge = now;
    if (s_rsp_flit.opcode != txn.rsp_op || s_rsp_flit.slot != slot_t'(txn.slot) || s_rsp_flit.err ||
        s_rsp_flit.src != '0 || (s_rsp_flit.opcode == RSP_COMP && s_rsp_flit.state != txn.first.grant))
      fail($sformatf("RSP flit %s slot %0d state %s err %0b src %0d for %s, expected %s slot %0d state %s",
                     s_rsp_flit.opcode.name(), s_rsp_flit.slot, s_rsp_flit.state.name(),
                     s_rsp_flit.err, s_rsp_flit.src, txn_text(txn), txn.rsp_op.name(), txn.slot,
                     txn.first.grant.name()));
    if (s_rsp_flit.qos != txn.req.qos || s_rsp_flit.fwd_state != ST_I)
      fail_kind("rsp_fields", $sformatf("RSP flit for %s has qos %0d fwd_state %s", txn_text(txn),
                                        s_rsp_flit.qos, s_rsp_flit.fwd_state.name()));
    if (txn.snoop && !txn.snp_done)
      fail($sformatf("RSP for %s sent before all snoop responses were in", txn_text(txn)));

    if (txn.dbid) begin
      longint due = now + rand_delay(3, 3 + delay_max);
      for (int flit = 0; flit < 2; flit++) begin
        item_c arrival = new();
        arrival.txn = txn;
        arrival.due = due + flit;
        arrival.arrival = '0;
        arrival.arrival.slot = slot_t'(txn.slot);
        arrival.arrival.opcode = DAT_EVICT_DATA;
        arrival.arrival.src = txn.req.src;
        arrival.arrival.flit_idx = flit[0];
        arrival.arrival.last = (flit == 1);
        arrival.arrival.be_any = 1'b1;
        arr_q.push_back(arrival);
      end
    end
    if (txn.need_ack) queue_ack(txn, now + rand_delay(2, 2 + ack_delay));
  endfunction

  // An eviction answered before any pass must sit behind an older request of its line that waited
  // after a miss while the eviction was in its entry
  function automatic void take_early(txn_c txn);
    txn_c head = null;
    foreach (all_txns[index]) begin
      txn_c other = all_txns[index];
      if (other != txn && other.req.line == txn.req.line && other.admitted < txn.admitted &&
          waited_after(other, txn.admitted))
        head = other;
    end
    seen_early++;
    txn.early = 1'b1;
    txn.early_edge = now;
    txn.expect_rsp = 1'b1;
    txn.rsp_op = RSP_COMP;
    txn.rsp_seen++;
    txn.rsp_edge = now;
    if (verbose) $display("%0d: early answer %s", now, txn_text(txn));
    if (head == null)
      fail_kind("early_unwarranted", $sformatf(
                "%s answered early with no older request of its line waiting after a miss",
                txn_text(txn)));
    if (txn.lookups != 0)
      fail_kind("early_after_lookup", $sformatf("%s answered early after %0d lookups", txn_text(txn),
                                                txn.lookups));
    if (s_rsp_flit.opcode != RSP_COMP || s_rsp_flit.err || s_rsp_flit.slot != slot_t'(txn.slot) ||
        s_rsp_flit.state != ST_I || s_rsp_flit.fwd_state != ST_I || s_rsp_flit.qos != txn.req.qos ||
        s_rsp_flit.src != '0)
      fail_kind("early_fields", $sformatf(
                "early answer to %s is %s slot %0d state %s err %0b qos %0d, expected RSP_COMP slot %0d state I",
                txn_text(txn), s_rsp_flit.opcode.name(), s_rsp_flit.slot, s_rsp_flit.state.name(),
                s_rsp_flit.err, s_rsp_flit.qos, txn.slot));
  endfunction

  function automatic void take_ingress();
    if (s_ing_valid && s_ing_ready) begin
      ing_expect.push_back(s_ing_flit);
      ing_flits++;
      ing_busy = 1'b0;
      void'(ing_offer.pop_front());
    end
  endfunction

  function automatic logic is_complete(txn_c txn);
    if (txn.early) return txn.rsp_seen != 0 && txn.in_flight == 0;
    return txn.first_done && txn.in_flight == 0 && (!txn.first.need_comp_pass || txn.comp_done) &&
        (!txn.snoop || txn.snp_done) && (!txn.expect_dat || txn.dat_sent) &&
        (!txn.need_ack || txn.ack_done) && txn.reads_out == 0 &&
        (!txn.expect_wr || txn.writes_done != 0) && (!txn.dbid || txn.arrivals == 2);
  endfunction

  function automatic void update_complete();
    foreach (live[index]) begin
      txn_c txn = live[index];
      if (!txn.complete && is_complete(txn)) begin
        txn.complete = 1'b1;
        txn.complete_edge = now;
      end
    end
  endfunction

  // RELEASES
  // release_valid_o names only a class and the marks of the entry, and finished entries are freed in
  // free order. A release is tied to a transaction once only one complete transaction of the class
  // can be meant, or once the freed slot is given to a new request. Until then its marks must match
  // those of a complete transaction of the class that no other open release has taken.
  function automatic void mark_released(txn_c txn);
    txn.released = 1'b1;
    txn.release_edge = now;
    foreach (live[index]) begin
      if (live[index] == txn) begin
        live.delete(index);
        break;
      end
    end
    recent.push_back(txn);
    for (int index = 0; index < line_txns[txn.req.line].size(); index++) begin
      if (line_txns[txn.req.line][index] == txn) begin
        line_txns[txn.req.line].delete(index);
        break;
      end
    end
    if (verbose) $display("%0d: release %s", now, txn_text(txn));
  endfunction

  function automatic void settle_releases(int cls);
    txn_c candidates[$];
    if (!open_releases.exists(cls) || open_releases[cls] == 0) return;
    foreach (live[index]) begin
      if (live[index].complete && live[index].req.qos == cls) candidates.push_back(live[index]);
    end
    if (open_releases[cls] < candidates.size()) return;
    foreach (candidates[index]) mark_released(candidates[index]);
    open_releases[cls] = 0;
    open_marks[cls] = {};
  endfunction

  // The marks of the open releases must come from complete transactions of the class
  function automatic void check_release_marks(int cls);
    admit_mark_t held[$];
    string text = "";
    foreach (live[index]) begin
      if (live[index].complete && live[index].req.qos == cls) begin
        held.push_back(live[index].mark);
        text = {text, (text == "") ? "" : "; ", txn_text(live[index]), " with ", mark_text(live[index].mark)};
      end
    end
    if (marks_fit(open_marks[cls], held)) return;
    fail($sformatf("entry of class %0d freed with marks %s, which no complete transaction of the class left to free carries. Open releases of the class carry %s. Complete transactions of the class: %s",
                   cls, mark_text(s_release_mark), marks_text(open_marks[cls]), (text == "") ? "none" : text));
  endfunction

  function automatic void take_release();
    int cls;
    int complete_count = 0;
    if (!s_release_valid) return;
    cls = int'(s_release_class);
    if (!open_releases.exists(cls)) open_releases[cls] = 0;
    foreach (live[index]) begin
      if (live[index].complete && live[index].req.qos == s_release_class) complete_count++;
    end
    if (complete_count <= int'(open_releases[cls])) begin
      txn_c early = null;
      foreach (live[index]) begin
        if (live[index].req.qos == s_release_class && !live[index].complete && live[index].slot >= 0) begin
          if (early == null || (live[index].first_done && !early.first_done)) early = live[index];
          if (verbose) $display("%0d: class %0d candidate %s", now, s_release_class, txn_text(live[index]));
        end
      end
      if (early != null)
        fail($sformatf("entry of class %0d freed while no further transaction of that class is complete, for example %s: first pass %0b snoops %0b/%0b data %0b/%0b ack %0b/%0b reads out %0d write %0b/%0d comp pass %0b/%0b",
                       s_release_class, txn_text(early), early.first_done, early.snoop,
                       early.snp_done, early.expect_dat, early.dat_sent, early.need_ack,
                       early.ack_done, early.reads_out, early.expect_wr, early.writes_done,
                       early.first.need_comp_pass, early.comp_done));
      else
        fail($sformatf("entry of class %0d freed with no further transaction of that class", s_release_class));
      return;
    end
    open_releases[cls]++;
    open_marks[cls].push_back(s_release_mark);
    check_release_marks(cls);
    settle_releases(cls);
  endfunction

  // A slot given to a new request was freed, so its last owner is the one an open release meant
  function automatic void settle_slot(int slot);
    txn_c old;
    int cls;
    int found[$];
    if (!slot_owner.exists(slot) || slot_owner[slot] == null || slot_owner[slot].released) return;
    old = slot_owner[slot];
    cls = int'(old.req.qos);
    if (!old.complete) return;
    if (!open_releases.exists(cls) || open_releases[cls] == 0) begin
      fail($sformatf("slot %0d given to a new request while %s was never freed", slot, txn_text(old)));
      return;
    end
    found = open_marks[cls].find_first_index(item) with (item == old.mark);
    if (found.size() == 0)
      fail($sformatf("slot %0d given to a new request, so %s with %s was freed, but no open release of class %0d carried those marks (%s)",
                     slot, txn_text(old), mark_text(old.mark), cls, marks_text(open_marks[cls])));
    else
      open_marks[cls].delete(found[0]);
    mark_released(old);
    open_releases[cls]--;
    settle_releases(cls);
  endfunction

  // busy_ways_o against the entries that hold a way after their first pass
  function automatic void check_busy();
    for (int p = 0; p < NumPipes; p++) begin
      way_mask_t must = '0;
      way_mask_t may = '0;
      set_t set = s_busy_set[p];
      txn_c candidates[$] = {live, recent};
      foreach (candidates[index]) begin
        txn_c txn = candidates[index];
        if (line_set(txn.req.line) != set) continue;
        if (txn.released && txn.release_edge + 1 < now) continue;
        // A first pass that missed still carries a way, which the tracker may count as held
        if (txn.first_done) begin
          may[txn.way] = 1'b1;
          if (txn.holds && txn.first_edge < now && !txn.complete) must[txn.way] = 1'b1;
        end
        if (txn.stale_hold) may[txn.stale_way] = 1'b1;
      end
      busy_checks++;
      if ((must & ~s_busy_ways[p]) != '0)
        fail_kind($sformatf("busy_miss_%0d", p), $sformatf(
                  "pipe %0d set %h: busy mask %h misses ways %h held by first-passed entries", p,
                  set, s_busy_ways[p], must & ~s_busy_ways[p]));
      if ((s_busy_ways[p] & ~may) != '0)
        fail_kind($sformatf("busy_extra_%0d", p), $sformatf(
                  "pipe %0d set %h: busy mask %h shows ways %h that no first-passed entry holds", p,
                  set, s_busy_ways[p], s_busy_ways[p] & ~may));
    end
  endfunction

  function automatic void prune_recent();
    while (recent.size() != 0 && recent[0].release_edge + 1 < now) void'(recent.pop_front());
  endfunction

  function automatic void check_agents();
    agent_mask_t must = '0;
    foreach (live[index]) if (!live[index].complete && live[index].admitted + 2 <= now) must[live[index].req.src] = 1'b1;
    if ((must & ~s_agent_busy) != '0)
      fail_kind("agent_busy", $sformatf("agent_busy_o %h misses agents %h with transactions in flight",
                                        s_agent_busy, must & ~s_agent_busy));
  endfunction

  function automatic void check_timers();
    foreach (live[index]) begin
      txn_c txn = live[index];
      if (txn.cancel_check && now >= txn.cancel_due) begin
        txn.cancel_check = 1'b0;
        if (txn.spec_read != null && !txn.spec_read.done && !txn.spec_read.cancelled)
          fail($sformatf("speculative read of %s not cancelled", txn_text(txn)));
      end
      if (now - txn.admitted == TxnTimeout && !(txn.complete && open_releases.exists(int'(txn.req.qos)) &&
                                                open_releases[int'(txn.req.qos)] != 0))
        fail($sformatf("%s not released %0d cycles after admission: first pass %0b waiting %0b lookups %0d snoops %0b/%0b data %0b/%0b ack %0b/%0b reads out %0d write %0b/%0d complete %0b",
                       txn_text(txn), TxnTimeout, txn.first_done, txn.waiting, txn.lookups,
                       txn.snoop, txn.snp_done, txn.expect_dat, txn.dat_sent, txn.need_ack,
                       txn.ack_done, txn.reads_out, txn.expect_wr, txn.writes_done, txn.complete));
    end
    if (s_err.valid)
      fail_kind($sformatf("err_%s", s_err.code.name()), $sformatf("error event %s agent %0d line %h",
                                                                  s_err.code.name(), s_err.agent,
                                                                  s_err.line));
    if (s_atom_valid) fail_kind("atom", "atomic command without an atomic request");
  endfunction

  // DRIVE THE NEXT EDGE
  function automatic item_c pop_due(ref item_c queue[$], input logic in_order);
    foreach (queue[index]) begin
      if (queue[index].due <= now + 1) begin
        item_c item = queue[index];
        queue.delete(index);
        return item;
      end
      if (in_order) break;
    end
    return null;
  endfunction

  function automatic void pick_victim(int p, flight_c flight, pipe_result_t result);
    line_t choices[$];
    line_t own = flight.txn.req.line;
    if (victim_pct == 0 || flight.stale || flight.kind != PIPE_LOOKUP) return;
    if (!(result.hit && result.prior_state == DIR_I && result.replay == REPLAY_NONE)) return;
    if (!chance(victim_pct) || bi_count() >= BiEntries - 1) return;
    foreach (pool[index]) begin
      line_t line = pool[index];
      logic taken = 1'b0;
      if (line == own || line_set(line) != line_set(own) || bi_pending(line)) continue;
      if (line_txns.exists(line)) begin
        txn_c chain[$] = line_txns[line];
        foreach (chain[t]) if (chain[t].first_done) taken = 1'b1;
      end
      if (!taken) choices.push_back(line);
    end
    if (choices.size() == 0) return;
    begin
      line_t victim = choices[$urandom_range(choices.size() - 1)];
      line_event_t p5;
      victim_query_valid_i[p] = 1'b1;
      victim_query_line_i[p] = victim;
      p5.at = now + 2;
      p5.pipe = p;
      p5.line = victim;
      p5_plan.push_back(p5);
      add_bi(victim, now + 2 + $urandom_range(1), rand_delay(8, 8 + 3 * delay_max));
      if (line_way.exists(victim)) line_way.delete(victim);
    end
  endfunction

  // The pipe only asks about its own sets, at P1 for the answer it takes at P2
  function automatic set_t random_set(int p);
    line_t mine[$];
    foreach (pool[index]) if (line_pipe(pool[index]) == p) mine.push_back(pool[index]);
    if (mine.size() == 0) return set_t'(p);
    return line_set(mine[$urandom_range(mine.size() - 1)]);
  endfunction

  function automatic void drive();
    longint next = now + 1;

    // Admission
    admit_valid_i = 1'b0;
    admit_req_i = '0;
    admit_mark_i = '0;
    d_admit = null;
    if (adm_queue.size() != 0 && adm_at[0] <= next && chance(admit_pct) &&
        next > last_admit + longint'(admit_gap) && (!adm_queue[0].on_release || release_valid_o)) begin
      adm_queue[0].mark = mark_for(adm_queue[0].req);
      admit_valid_i = 1'b1;
      admit_req_i = adm_queue[0].req;
      admit_mark_i = adm_queue[0].mark;
      d_admit = adm_queue[0];
    end

    // The pipe chooses the admitted lookup only when neither tracker port offers an op, and tells
    // the tracker from a register in the next cycle. take_pct stands for the sweep, a bank written
    // at P5 and the hold registers, which the model does not keep.
    admit_taken_i = d_take;
    d_take = '0;
    if (d_admit != null && free_o) begin
      int pipe = int'(line_pipe(d_admit.req.line));
      logic wanted = (d_admit.take_plan < 0) ? chance(take_pct) : (d_admit.take_plan == 1);
      if (wanted && !pipe_hi_valid_o[pipe] && !pipe_lo_valid_o[pipe]) d_take[pipe] = 1'b1;
    end
    for (int p = 0; p < NumPipes; p++) begin
      if (!admit_clear_o[p] && !admit_taken_i[p] && chance(taken_noise_pct)) begin
        admit_taken_i[p] = 1'b1;
        seen_noise++;
      end
    end

    // Ingress responses, held until taken
    if (!ing_busy && ing_offer.size() != 0 && chance(ing_pct)) ing_busy = 1'b1;
    ing_rsp_valid_i = ing_busy;
    ing_rsp_flit_i = ing_busy ? ing_offer[0] : '0;

    // Pipe handshakes and results
    for (int p = 0; p < NumPipes; p++) begin
      hi_allow[p] = chance(ready_pct);
      lo_allow[p] = chance(ready_pct) && next >= lo_stall_until;
      pipe_result_valid_i[p] = 1'b0;
      pipe_result_i[p] = '0;
      victim_query_valid_i[p] = 1'b0;
      victim_query_line_i[p] = '0;
      p5_victim_valid_i[p] = 1'b0;
      p5_victim_line_i[p] = '0;
      d_result[p] = null;
      busy_query_set_i[p] = random_set(p);
      for (int f = 0; f < flights[p].size(); f++) begin
        if (flights[p][f].accepted + 2 == next) busy_query_set_i[p] = line_set(flights[p][f].txn.req.line);
      end
      if (flights[p].size() != 0 && flights[p][0].accepted + PipeLatency == next) begin
        flight_c flight = flights[p].pop_front();
        pipe_result_t result = answer(flight.txn, flight.kind, flight.stale);
        pipe_result_valid_i[p] = 1'b1;
        pipe_result_i[p] = result;
        d_result[p] = flight;
        pick_victim(p, flight, result);
      end
    end
    foreach (victim_plan[index]) begin
      if (victim_plan[index].at == next) begin
        victim_query_valid_i[victim_plan[index].pipe] = 1'b1;
        victim_query_line_i[victim_plan[index].pipe] = victim_plan[index].line;
      end
    end
    foreach (p5_plan[index]) begin
      if (p5_plan[index].at == next) begin
        p5_victim_valid_i[p5_plan[index].pipe] = 1'b1;
        p5_victim_line_i[p5_plan[index].pipe] = p5_plan[index].line;
      end
    end

    // Sweep passes
    sweep_busy_i = sweep_running;
    sweep_passed_valid_i = '0;
    sweep_passed_set_i = '0;
    sweep_flag_valid_i = '0;
    sweep_flag_ways_i = '0;
    foreach (sweep_plan[index]) begin
      if (sweep_plan[index].at == next) begin
        int p = int'(sweep_plan[index].set[0]);
        sweep_passed_valid_i[p] = 1'b1;
        sweep_passed_set_i[p] = sweep_plan[index].set;
        sweep_flag_valid_i[p] = (sweep_plan[index].flag_ways != '0);
        sweep_flag_ways_i[p] = sweep_plan[index].flag_ways;
      end
    end

    // Back-invalidation entries
    bi_release_valid_i = 1'b0;
    bi_release_line_i = '0;
    d_bi_release = -1;
    foreach (bis[index]) begin
      bi_line_valid_i[index] = 1'b0;
      bi_line_i[index] = '0;
      if (bis[index] == null) continue;
      if (bis[index].release_edge == next) begin
        bi_release_valid_i = 1'b1;
        bi_release_line_i = bis[index].line;
        d_bi_release = index;
      end else if (bis[index].shown <= next) begin
        bi_line_valid_i[index] = 1'b1;
        bi_line_i[index] = bis[index].line;
      end
    end

    // Snoop completion, but not before the snoop data is in the slot
    snp_done_valid_i = 1'b0;
    snp_done_slot_i = '0;
    snp_done_summary_i = '0;
    d_snp = null;
    foreach (snp_q[index]) begin
      item_c item = snp_q[index];
      if (item.due <= next && (!item.txn.data_home || item.txn.arrivals == 2)) begin
        snp_q.delete(index);
        snp_done_valid_i = 1'b1;
        snp_done_slot_i = slot_t'(item.txn.slot);
        snp_done_summary_i = item.txn.summary;
        d_snp = item;
        break;
      end
    end

    d_ack = (next >= hold_ack_until) ? pop_due(ack_q, 1'b0) : null;
    comp_ack_valid_i = (d_ack != null);
    comp_ack_slot_i = (d_ack != null) ? slot_t'(d_ack.txn.slot) : '0;
    comp_ack_src_i = (d_ack != null) ? d_ack.txn.req.src : '0;

    d_sent = pop_due(sent_q, 1'b0);
    dat_sent_valid_i = (d_sent != null);
    dat_sent_slot_i = (d_sent != null) ? slot_t'(d_sent.txn.slot) : '0;

    d_wr = pop_due(wr_q, 1'b0);
    mem_wr_done_valid_i = (d_wr != null);
    mem_wr_done_slot_i = (d_wr != null) ? slot_t'(d_wr.txn.slot) : '0;

    d_arr = pop_due(arr_q, 1'b1);
    dat_arrival_valid_i = (d_arr != null);
    dat_arrival_i = (d_arr != null) ? d_arr.arrival : '0;

    // Memory read completion
    mem_rd_done_valid_i = 1'b0;
    mem_rd_done_slot_i = '0;
    mem_rd_done_dropped_i = 1'b0;
    mem_rd_done_err_i = 1'b0;
    d_rd = null;
    foreach (reads[index]) begin
      if (!reads[index].done && reads[index].due <= next) begin
        d_rd = reads[index];
        reads.delete(index);
        mem_rd_done_valid_i = 1'b1;
        mem_rd_done_slot_i = slot_t'(d_rd.slot);
        mem_rd_done_dropped_i = d_rd.cancelled;
        break;
      end
    end

    // RSP out credits from the fabric
    rsp_credit_i = 1'b0;
    foreach (credit_return_at[index]) begin
      if (credit_return_at[index] <= next) begin
        credit_return_at.delete(index);
        credits_owed++;
        break;
      end
    end
    if (next >= credit_start && credits_owed > 0 && chance(credit_pct)) begin
      rsp_credit_i = 1'b1;
      credits_owed--;
    end

    dat_send_ready_i = chance(ready_pct);
    mem_rd_ready_i = chance(ready_pct);
    mem_wr_ready_i = chance(ready_pct);
  endfunction

  function automatic void cycle_work();
    if (s_rsp_credit) begin
      credits_avail++;
      credits_given++;
    end
    take_admit_verdict();
    commit_admission();
    commit_inputs();
    take_buf_clear();
    for (int p = 0; p < NumPipes; p++) begin
      if (s_hi_valid[p] && s_hi_ready[p]) take_pipe_op(p, 1'b1, s_hi_op[p]);
      if (s_lo_valid[p] && s_lo_ready[p]) take_pipe_op(p, 1'b0, s_lo_op[p]);
    end
    take_mem_read();
    take_cancel();
    take_mem_write();
    take_dat_send();
    take_ingress();
    take_rsp();
    update_complete();
    take_release();
    prune_recent();
    check_busy();
    check_agents();
    check_timers();
    drive();
  endfunction

  always @(negedge clk_i) begin
    if (running) begin
      cycle_work();
      ->stepped;
    end
  end

  // SEQUENCES
  task automatic step();
    @(stepped);
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) step();
  endtask

  function automatic void admit_at(txn_c txn, longint at);
    adm_queue.push_back(txn);
    adm_at.push_back(at);
  endfunction

  function automatic logic quiet();
    return live.size() == 0 && adm_queue.size() == 0 && bi_count() == 0 && reads.size() == 0 &&
        ing_offer.size() == 0 && ing_expect.size() == 0 && snp_q.size() == 0 && ack_q.size() == 0 &&
        sent_q.size() == 0 && wr_q.size() == 0 && arr_q.size() == 0;
  endfunction

  task automatic drain(int unsigned limit);
    longint start = now;
    while (!quiet() && now - start < limit && now < max_cycles) step();
    run_cycles(8);
  endtask

  // Checks that close a test
  task automatic final_checks();
    foreach (all_txns[index]) begin
      txn_c txn = all_txns[index];
      if (!txn.released) fail($sformatf("%s never released", txn_text(txn)));
      if (txn.expect_rsp && txn.rsp_seen != 1)
        fail($sformatf("%s got %0d RSP flits, expected one", txn_text(txn), txn.rsp_seen));
      if (txn.expect_dat && !txn.dat_sent_req) fail($sformatf("%s never got its data", txn_text(txn)));
      if (txn.first_done && txn.first.need_comp_pass && !txn.comp_done)
        fail($sformatf("%s never had its completion pass", txn_text(txn)));
    end
    foreach (adm_queue[index]) fail($sformatf("%s was never admitted", txn_text(adm_queue[index])));
    foreach (ing_expect[index])
      fail($sformatf("ingress response %s to %0d never left on RSP out", ing_expect[index].opcode.name(),
                     ing_expect[index].tgt));
    if (ing_offer.size() != 0) fail($sformatf("%0d ingress responses never taken", ing_offer.size()));
    if (!idle_o) fail("idle_o low with no transaction left");
    if (agent_busy_o != '0) fail($sformatf("agent_busy_o %h with no transaction left", agent_busy_o));
    if (!free_o) fail("free_o low with every entry free");
    for (int p = 0; p < NumPipes; p++) begin
      if (busy_ways_o[p] != '0)
        fail($sformatf("pipe %0d busy mask %h with no transaction left", p, busy_ways_o[p]));
    end
  endtask

  // TESTS
  task automatic test_basic();
    txn_c odd, even, nospec, unique_miss, evict;
    line_t odd_line = make_line(5, 11'h013);
    line_t even_line = make_line(6, 11'h020);
    pool = {odd_line, even_line};

    // First with every lookup taken by the pipe in the admission cycle, then with none taken
    for (int round = 0; round < 2; round++) begin
      logic taken = (round == 0);
      txn_c txns[$];
      take_pct = taken ? 100 : 0;

      odd = new_txn(REQ_READ_SHARED, odd_line, 3, PLAN_MISS, 1);
      admit_at(odd, now + 3);
      drain(2000);
      even = new_txn(REQ_READ_SHARED, even_line, 5, PLAN_SC, 2);
      admit_at(even, now + 3);
      drain(2000);
      unique_miss = new_txn(REQ_READ_UNIQUE, make_line(7, 11'h013), 9, PLAN_MISS, 3);
      admit_at(unique_miss, now + 3);
      drain(2000);
      evict = new_txn(REQ_EVICT_CLEAN, odd_line, 3, PLAN_EVICT_CLEAN, 0);
      admit_at(evict, now + 3);
      drain(2000);

      cfg_i.speculation_enable = 1'b0;
      run_cycles(2);
      nospec = new_txn(REQ_READ_SHARED, make_line(8, 11'h055), 4, PLAN_MISS, 1);
      admit_at(nospec, now + 3);
      drain(2000);
      cfg_i.speculation_enable = 1'b1;

      txns = {odd, even, unique_miss, evict, nospec};
      foreach (txns[index]) begin
        txn_c txn = txns[index];
        logic spec_wanted = reads_data(txn.req.opcode) && txn != nospec;
        // The pipe has nothing else to do, so a lookup it takes is taken in the admission cycle.
        // One it does not take goes to the lo port once the verdict is in.
        check_lookups("basic", txn, taken, 1'b1, taken ? 0 : 1);
        if (taken ? txn.issue_edge != txn.admitted :
            txn.issue_edge < txn.admitted + 2 || txn.issue_edge > txn.admitted + 3)
          fail($sformatf("%s admitted at %0d first looked up at %0d, expected %s", txn_text(txn),
                         txn.admitted, txn.issue_edge,
                         taken ? "at admission" : "on the lo port two or three cycles later"));
        if (spec_wanted && txn.spec_edge != txn.admitted + 1)
          fail($sformatf("%s admitted at %0d: speculative read at %0d, expected in the next cycle",
                         txn_text(txn), txn.admitted, txn.spec_edge));
        if (!spec_wanted && txn.spec_read != null)
          fail($sformatf("%s has a speculative read", txn_text(txn)));
        if (txn.released && txn.need_ack && !txn.ack_done)
          fail($sformatf("%s freed before its CompAck", txn_text(txn)));
      end
      if (nospec.reads_total != 1 || nospec.spec_read != null)
        fail($sformatf("with speculation off %s made %0d reads", txn_text(nospec), nospec.reads_total));
    end
  endtask

  task automatic test_chain();
    line_t hot = make_line(1, 11'h101);
    line_t other = make_line(2, 11'h101);
    line_t far = make_line(3, 11'h200);
    txn_c head, second, third, fourth, overtake, overtake_far;
    longint base;
    pool = {hot, other, far};
    ack_delay = 60;

    base = now + 3;
    head = new_txn(REQ_READ_SHARED, hot, 1, PLAN_MISS, 0);
    second = new_txn(REQ_READ_SHARED, hot, 2, PLAN_FWD, 1);
    overtake = new_txn(REQ_READ_SHARED, other, 1, PLAN_MISS, 2);
    third = new_txn(REQ_READ_UNIQUE, hot, 3, PLAN_UNIQUE_SNOOP, 3);
    overtake_far = new_txn(REQ_EVICT_CLEAN, far, 4, PLAN_EVICT_CLEAN, 0);
    fourth = new_txn(REQ_EVICT_CLEAN, hot, 5, PLAN_EVICT_CLEAN, 1);
    admit_at(head, base);
    admit_at(second, base + 1);
    admit_at(overtake, base + 2);
    admit_at(third, base + 3);
    admit_at(overtake_far, base + 4);
    admit_at(fourth, base + 5);
    drain(4000);

    if (!(head.issue_edge < second.issue_edge && second.issue_edge < third.issue_edge &&
          third.issue_edge < fourth.issue_edge))
      fail($sformatf("line %h looked up out of order: %0d %0d %0d %0d", hot, head.issue_edge,
                     second.issue_edge, third.issue_edge, fourth.issue_edge));
    if (overtake.issue_edge > overtake.admitted + 3 || overtake_far.issue_edge >
        overtake_far.admitted + 3)
      fail("a request to another line waited behind the chain");
    if (second.first_edge >= 0 && second.issue_edge < head.complete_edge)
      fail("second request looked up before the head completed");

    // Longer chains from several agents on two lines
    ack_delay = 10;
    delay_max = 10;
    for (int index = 0; index < 24; index++) begin
      line_t line = index % 3 == 2 ? other : hot;
      plan_e plan = index % 4 == 0 ? PLAN_FWD : (index % 4 == 1 ? PLAN_SC : PLAN_MISS);
      admit_at(new_txn(REQ_READ_SHARED, line, 8 + index, plan, index % 4), now + 3 + index);
    end
    drain(8000);
  endtask

  // A request on a fresh line with a victim query on the same line at offset from its admission
  task automatic victim_case(string name, line_t line, int offset, logic with_query, int show,
                             int life, output txn_c txn);
    longint admit_edge = now + 6;
    line_event_t event_at;
    txn = new_txn(REQ_READ_SHARED, line, 7, PLAN_MISS, 2);
    if (only_case != "" && only_case != name) return;
    admit_at(txn, admit_edge);
    if (with_query) begin
      event_at.at = admit_edge + offset;
      event_at.pipe = line_pipe(line);
      event_at.line = line;
      victim_plan.push_back(event_at);
    end
    // The pipe sends the victim query and the P5 victim line from one register
    event_at.at = admit_edge + offset + (with_query ? 0 : 1);
    event_at.pipe = line_pipe(line);
    event_at.line = line;
    p5_plan.push_back(event_at);
    add_bi(line, admit_edge + offset + show, life);
    drain(3000);
    if (txn.admitted != admit_edge)
      fail($sformatf("%s: request admitted at %0d, planned %0d", name, txn.admitted, admit_edge));
    if (txn.first_edge >= 0 && txn.fresh_after > txn.first_edge)
      fail($sformatf("%s: first pass at %0d before the back-invalidation freed", name, txn.first_edge));
    if (verbose)
      $display("%s: admitted %0d lookups %0d stale %0d first pass %0d spec %0d cancel %0b", name,
               txn.admitted, txn.lookups, txn.stale_results, txn.first_edge, txn.spec_edge,
               txn.cancelled);
  endtask

  function automatic logic want(string name);
    return only_case == "" || only_case == name;
  endfunction

  task automatic test_same_cycle_victim();
    txn_c same, one_before, one_after, after_p2, after_miss, p5_only, bi_only, bi_edge, bi_gone,
        waited, chained_head, chained_tail;
    line_t base_line;
    longint admit_edge;
    pool = {};
    ack_delay = 4;
    rd_latency = 30;

    // Victim query in the admission cycle, one before and one after
    victim_case("same cycle", make_line(21, 11'h031), 0, 1'b1, 1, 40, same);
    victim_case("one cycle before", make_line(22, 11'h033), -1, 1'b1, 1, 40, one_before);
    victim_case("one cycle after", make_line(23, 11'h035), 1, 1'b1, 1, 40, one_after);
    victim_case("three cycles after", make_line(24, 11'h037), 3, 1'b1, 1, 40, after_p2);
    stale_replay = 1'b0;
    victim_case("one cycle after, plain miss", make_line(31, 11'h039), 1, 1'b1, 1, 40, after_miss);
    stale_replay = 1'b1;
    if (want("same cycle") && same.spec_read != null && !same.cancelled)
      fail("same cycle: speculative read was neither withheld nor cancelled");
    if (want("one cycle after") && one_after.spec_read != null && !one_after.cancelled)
      fail("one cycle after: speculative read was not cancelled");
    // A lookup issued in the query cycle comes back stale and is made again, and one withdrawn
    // before issue is made once after the release, which victim_case checks
    if (want("one cycle after, plain miss") && after_miss.first_edge < 0)
      fail("one cycle after, plain miss: the request made no first pass");
    // The stale pass sent no snoop, so nothing is left to wait for once the second pass is in. The
    // drain of the case bounds the wait.
    if (want("one cycle after, plain miss") && (after_miss.lookups < 2 || !after_miss.released))
      fail($sformatf("one cycle after, plain miss: %0d lookups and released %0b by the end of the case",
                     after_miss.lookups, after_miss.released));
    if (want("one cycle after") && one_after.first_edge < 0)
      fail("one cycle after: the request made no first pass");

    // P5 victim alone, then a back-invalidation entry alone
    victim_case("P5 victim only", make_line(25, 11'h041), -1, 1'b0, 2, 30, p5_only);
    if (want("BI entry only")) begin
      base_line = make_line(26, 11'h043);
      admit_edge = now + 6;
      add_bi(base_line, now + 2, 60);
      bi_only = new_txn(REQ_READ_SHARED, base_line, 8, PLAN_MISS, 1);
      admit_at(bi_only, admit_edge);
      drain(3000);
    end

    // Release in the admission cycle, and one cycle after it
    if (want("BI release in the admission cycle")) begin
      base_line = make_line(27, 11'h045);
      admit_edge = now + 8;
      add_bi(base_line, now + 2, admit_edge - now - 2);
      bi_gone = new_txn(REQ_READ_SHARED, base_line, 8, PLAN_MISS, 1);
      admit_at(bi_gone, admit_edge);
      drain(3000);
      if (bi_gone.hazard) fail("testbench: release-cycle case saw the line as busy");
    end
    if (want("BI release after admission")) begin
      base_line = make_line(28, 11'h047);
      admit_edge = now + 8;
      add_bi(base_line, now + 2, admit_edge - now - 1);
      bi_edge = new_txn(REQ_READ_SHARED, base_line, 8, PLAN_MISS, 1);
      admit_at(bi_edge, admit_edge);
      drain(3000);
    end

    // A chain behind a back-invalidation
    if (want("chain behind BI")) begin
      base_line = make_line(29, 11'h049);
      admit_edge = now + 6;
      add_bi(base_line, now + 2, 50);
      chained_head = new_txn(REQ_READ_SHARED, base_line, 10, PLAN_MISS, 0);
      chained_tail = new_txn(REQ_READ_UNIQUE, base_line, 11, PLAN_MISS, 1);
      admit_at(chained_head, admit_edge);
      admit_at(chained_tail, admit_edge + 3);
      drain(3000);
    end

    // A lookup answered with wait_backinv
    if (want("wait_backinv")) begin
      waited = new_txn(REQ_READ_SHARED, make_line(30, 11'h04b), 12, PLAN_MISS, 3);
      waited.wait_result = 1'b1;
      admit_at(waited, now + 4);
      drain(3000);
      if (waited.lookups < 2) fail("wait_backinv: the request did not look up again");
    end
  endtask

  task automatic test_completion();
    txn_c fwd, fwd_eb, evict, replayed, unique_snoop, unique_eb, upgrade, stale;
    line_t line = make_line(40, 11'h061);
    pool = {line};

    fwd = new_txn(REQ_READ_SHARED, make_line(41, 11'h061), 2, PLAN_FWD, 1);
    admit_at(fwd, now + 3);
    drain(3000);
    fwd_eb = new_txn(REQ_READ_SHARED, make_line(42, 11'h062), 3, PLAN_FWD_EB, 2);
    admit_at(fwd_eb, now + 3);
    drain(3000);

    // The write completes long after the data, so the entry must stay
    hold_wr_until = now + 300;
    evict = new_txn(REQ_EVICT_DIRTY, make_line(43, 11'h063), 4, PLAN_EVICT_DIRTY, 3);
    admit_at(evict, now + 3);
    drain(3000);
    if (evict.writes != 1) fail($sformatf("EvictDirty made %0d memory writes", evict.writes));
    hold_wr_until = 0;

    replayed = new_txn(REQ_READ_SHARED, make_line(44, 11'h064), 5, PLAN_MISS, 0);
    replayed.replays = {REPLAY_ALL_BUSY, REPLAY_HIT_VICTIMIZED, REPLAY_NO_BI};
    admit_at(replayed, now + 3);
    drain(3000);
    if (replayed.lookups != 4) fail($sformatf("replayed request looked up %0d times, expected 4",
                                               replayed.lookups));

    unique_snoop = new_txn(REQ_READ_UNIQUE, make_line(45, 11'h065), 6, PLAN_UNIQUE_SNOOP, 1);
    admit_at(unique_snoop, now + 3);
    drain(3000);
    unique_eb = new_txn(REQ_READ_UNIQUE, make_line(48, 11'h068), 9, PLAN_UNIQUE_FWD_EB, 0);
    admit_at(unique_eb, now + 3);
    drain(3000);
    upgrade = new_txn(REQ_UPGRADE, make_line(46, 11'h066), 7, PLAN_UPGRADE, 2);
    admit_at(upgrade, now + 3);
    drain(3000);
    stale = new_txn(REQ_EVICT_DIRTY, make_line(47, 11'h067), 8, PLAN_EVICT_STALE, 3);
    admit_at(stale, now + 3);
    drain(3000);
    if (stale.writes != 0) fail("stale EvictDirty wrote memory");
  endtask

  // WriteClean takes its data and writes memory as EvictDirty does, with no CompAck, and its entry
  // holds the line until the write is done. A stale one gets RSP_COMP and writes nothing.
  task automatic test_write_clean();
    txn_c writer, behind, stale;
    line_t line = make_line(50, 11'h071);
    int unsigned flits_before = seen_evict_flits;
    pool = {line};

    hold_wr_until = now + 300;
    writer = new_txn(REQ_WRITE_CLEAN, line, 4, PLAN_EVICT_DIRTY, 3);
    behind = new_txn(REQ_READ_SHARED, line, 6, PLAN_SC, 1);
    admit_at(writer, now + 3);
    admit_at(behind, now + 4);
    drain(3000);
    hold_wr_until = 0;
    if (writer.writes != 1) fail($sformatf("WriteClean made %0d memory writes", writer.writes));
    if (writer.rsp_op != RSP_COMP_DBID || writer.need_ack)
      fail($sformatf("WriteClean answered %s, CompAck wanted %0b", writer.rsp_op.name(), writer.need_ack));
    if (seen_evict_flits - flits_before != 2)
      fail($sformatf("%0d eviction flits for the WriteClean", seen_evict_flits - flits_before));
    if (!behind.released) fail("the read behind the WriteClean never finished");

    stale = new_txn(REQ_WRITE_CLEAN, make_line(51, 11'h072), 8, PLAN_EVICT_STALE, 2);
    admit_at(stale, now + 3);
    drain(3000);
    if (stale.writes != 0 || stale.rsp_op != RSP_COMP || stale.arrivals != 0)
      fail($sformatf("stale WriteClean answered %s with %0d writes", stale.rsp_op.name(), stale.writes));
  endtask

  task automatic test_rsp_merge();
    line_t lines[$];
    credit_start = now + 60;
    credit_pct = 15;
    ing_pct = 60;
    ready_pct = 70;
    for (int index = 0; index < 8; index++) lines.push_back(make_line(60 + index, set_t'(index * 5)));
    pool = lines;
    for (int index = 0; index < 40; index++) begin
      fb_rsp_flit_t flit = '0;
      case (index % 3)
        0: flit.opcode = RSP_RETRY_ACK;
        1: flit.opcode = RSP_CREDIT_GRANT;
        default: begin
          flit.opcode = RSP_COMP;
          flit.err = 1'b1;
        end
      endcase
      flit.tgt = agent_t'($urandom_range(NumAgents - 1));
      flit.txn_id = txn_t'(200 + index);
      flit.qos = class_t'($urandom);
      ing_offer.push_back(flit);
      admit_at(new_txn(REQ_EVICT_CLEAN, lines[index % 8], index % NumAgents, PLAN_EVICT_CLEAN,
                      index % 4), now + 2 + index);
    end
    while (now < credit_start) begin
      step();
      if (rsp_flits != 0) fail("RSP flit before any credit was returned");
    end
    drain(20000);
    if (ing_flits != 40) fail($sformatf("%0d of 40 ingress responses taken", ing_flits));
    if (rsp_flits != 80) fail($sformatf("%0d RSP flits, expected 80", rsp_flits));
  endtask

  // SWEEP HOLD
  // A head holds its way while a sweep flags it. Its successor on the line waits, after the head
  // frees, until the sweep passes the set again, and no longer than the sweep stays on the set or
  // runs at all.
  function automatic void plan_sweep_pass(line_t line, way_mask_t flag_ways, longint at);
    sweep_event_t pass;
    pass.at = at;
    pass.set = line_set(line);
    pass.flag_ways = flag_ways;
    sweep_plan.push_back(pass);
  endfunction

  task automatic sweep_hold_case(string name, line_t line, int agent, output txn_c tail);
    txn_c head;
    logic head_first;
    logic head_gone;
    longint free_edge;
    longint resume_edge = -1;
    longint lookup_by;
    tail = null;
    if (!want(name)) return;
    sweep_running = 1'b1;
    hold_ack_until = 64'h7fff_ffff_ffff_ffff;
    head = new_txn(REQ_READ_SHARED, line, agent, PLAN_MISS, 0);
    tail = new_txn(REQ_READ_UNIQUE, line, agent + 1, PLAN_MISS, 1);
    admit_at(head, now + 3);
    if (name == "successor admitted as the head frees") begin
      tail.on_release = 1'b1;
      tail.take_plan = 1;
    end
    admit_at(tail, now + 4);

    // Flag the head once it holds its way
    head_first = 1'b0;
    while (!head_first && now < max_cycles) begin
      step();
      head_first = head.first_done && now > head.first_edge + 1;
    end
    plan_sweep_pass(line, way_mask_t'(1) << head.way, now + 2);
    run_cycles(4);
    case (name)
      "sweep leaves the set": begin
        plan_sweep_pass(line, '0, now + 2);
        run_cycles(4);
      end
      "sweep ends before the head frees": begin
        sweep_running = 1'b0;
        run_cycles(4);
      end
      default: ;
    endcase

    // Free the head
    hold_ack_until = now + 2;
    head_gone = 1'b0;
    while (!head_gone && now < max_cycles) begin
      step();
      head_gone = head.released;
    end
    free_edge = head.release_edge;
    if (tail.on_release && tail.admitted != free_edge)
      fail($sformatf("testbench: %s: successor admitted at %0d, head freed at %0d", name,
                     tail.admitted, free_edge));
    case (name)
      "held until the next pass", "successor admitted as the head frees": begin
        run_cycles(20);
        if (tail.issue_edge >= 0)
          fail($sformatf("%s: successor looked up at %0d, before the sweep passed the set again", name,
                         tail.issue_edge));
        resume_edge = now + 2;
        plan_sweep_pass(line, '0, resume_edge);
      end
      "sweep ends while held": begin
        run_cycles(20);
        if (tail.issue_edge >= 0)
          fail($sformatf("%s: successor looked up at %0d, before the sweep ended", name,
                         tail.issue_edge));
        resume_edge = now + 1;
        sweep_running = 1'b0;
      end
      default: resume_edge = free_edge;
    endcase
    drain(3000);
    sweep_running = 1'b0;
    hold_ack_until = 0;

    lookup_by = resume_edge + 4;
    if (tail.issue_edge < 0 || tail.issue_edge > lookup_by)
      fail($sformatf("%s: head freed at %0d, hold ended at %0d, successor looked up at %0d, expected by %0d",
                     name, free_edge, resume_edge, tail.issue_edge, lookup_by));
    if (verbose)
      $display("%s: head freed %0d, resume %0d, successor lookup %0d", name, free_edge, resume_edge,
               tail.issue_edge);
  endtask

  // EARLY ANSWERS
  // A head that missed replays while requests of its line queue behind it. The evictions behind it
  // are answered at once when it replays for want of a way or a back-invalidation entry after a
  // miss outside a tag-lost set, and wait their turn otherwise.
  int unsigned unlinked_with_admission = 0;

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.admit && u_dut.mid_tail_freeing) unlinked_with_admission++;
  end

  function automatic plan_e plan_for(req_op_e opcode);
    case (opcode)
      REQ_EVICT_CLEAN, REQ_WRITE_CLEAN: return PLAN_EVICT_CLEAN;
      REQ_EVICT_DIRTY: return PLAN_EVICT_STALE;
      default: return PLAN_MISS;
    endcase
  endfunction

  function automatic txn_c waiting_head(line_t line, replay_e cause, int replays, int agent);
    txn_c head = new_txn(REQ_READ_SHARED, line, agent, PLAN_MISS, 0);
    repeat (replays) head.replays.push_back(cause);
    return head;
  endfunction

  // Requests behind the head in admission order: reads keep their order and start only after the
  // head's first pass, evictions are answered early or after the head, as the case wants
  function automatic void check_behind(string name, txn_c head, txn_c behind[$], logic early_wanted);
    longint last_issue = head.first_edge;
    if (head.first_edge < 0) fail($sformatf("%s: head %s never passed", name, txn_text(head)));
    foreach (behind[index]) begin
      txn_c txn = behind[index];
      if (is_eviction(txn.req.opcode) && early_wanted) begin
        if (!txn.early || txn.lookups != 0)
          fail($sformatf("%s: %s not answered early (early %0b, lookups %0d)", name, txn_text(txn),
                         txn.early, txn.lookups));
        else if (txn.early_edge >= head.first_edge)
          fail($sformatf("%s: %s answered at %0d, after the head passed at %0d", name,
                         txn_text(txn), txn.early_edge, head.first_edge));
        continue;
      end
      if (txn.early) begin
        fail($sformatf("%s: %s answered early", name, txn_text(txn)));
        continue;
      end
      if (txn.issue_edge <= last_issue)
        fail($sformatf("%s: %s looked up at %0d, not after the request ahead at %0d", name,
                       txn_text(txn), txn.issue_edge, last_issue));
      last_issue = txn.issue_edge;
    end
  endfunction

  task automatic early_case(string name, line_t line, replay_e cause, dir_state_e state,
                            logic tag_lost, logic early_wanted);
    req_op_e pattern[$] = '{REQ_READ_SHARED, REQ_EVICT_CLEAN, REQ_EVICT_DIRTY, REQ_READ_UNIQUE,
                            REQ_WRITE_CLEAN, REQ_READ_SHARED, REQ_EVICT_CLEAN};
    txn_c head;
    txn_c behind[$];
    int early_before = seen_early;
    if (!want(name)) return;
    pool = {line};
    head = waiting_head(line, cause, 6, 1);
    head.replay_state = state;
    head.replay_tag_lost = tag_lost;
    admit_at(head, now + 3);
    foreach (pattern[index]) begin
      txn_c txn = new_txn(pattern[index], line, 2 + index, plan_for(pattern[index]), index % 4);
      behind.push_back(txn);
      admit_at(txn, now + 4 + index);
    end
    drain(4000);
    if (head.lookups != 7)
      fail($sformatf("%s: head looked up %0d times, expected 7", name, head.lookups));
    check_behind(name, head, behind, early_wanted);
    if (verbose)
      $display("%s: %0d early answers, head passed at %0d", name, seen_early - early_before,
               head.first_edge);
  endtask

  task automatic test_early();
    early_case("no back-invalidation entry", make_line(90, 11'h0a1), REPLAY_NO_BI, DIR_I, 1'b0,
               1'b1);
    early_case("every way busy", make_line(91, 11'h0a2), REPLAY_ALL_BUSY, DIR_I, 1'b0, 1'b1);
    early_case("head hit", make_line(92, 11'h0a3), REPLAY_NO_BI, DIR_SA, 1'b0, 1'b0);
    early_case("tag-lost set", make_line(93, 11'h0a4), REPLAY_ALL_BUSY, DIR_I, 1'b1, 1'b0);
    early_case("head victimized", make_line(94, 11'h0a5), REPLAY_HIT_VICTIMIZED, DIR_I, 1'b0, 1'b0);
  endtask

  // An entry answered early frees from the middle or the tail of its chain
  task automatic early_unlink_case(string name, line_t line);
    txn_c head, first, eviction, second, late;
    txn_c behind[$];
    int admissions_before = unlinked_with_admission;
    if (!want(name)) return;
    pool = {line};
    head = waiting_head(line, REPLAY_NO_BI, 12, 1);
    admit_at(head, now + 3);
    first = new_txn(REQ_READ_SHARED, line, 2, PLAN_MISS, 1);
    eviction = new_txn(REQ_EVICT_DIRTY, line, 3, PLAN_EVICT_STALE, 0);
    second = new_txn(REQ_READ_UNIQUE, line, 4, PLAN_MISS, 2);
    late = new_txn(REQ_EVICT_CLEAN, line, 5, PLAN_EVICT_CLEAN, 3);
    case (name)
      "unlink right behind the head": begin
        admit_at(eviction, now + 4);
        admit_at(first, now + 5);
        behind = {eviction, first};
      end
      "unlink in the middle": begin
        admit_at(first, now + 4);
        admit_at(eviction, now + 5);
        admit_at(second, now + 6);
        behind = {first, eviction, second};
      end
      "unlink at the tail": begin
        admit_at(first, now + 4);
        admit_at(eviction, now + 5);
        while (!eviction.released && now < max_cycles) step();
        admit_at(second, now + 2);
        admit_at(late, now + 3);
        behind = {first, eviction, second, late};
      end
      default: begin  // admission in the unlink cycle
        admit_at(first, now + 4);
        admit_at(eviction, now + 5);
        second.on_release = 1'b1;
        admit_at(second, now + 6);
        admit_at(late, now + 7);
        behind = {first, eviction, second, late};
      end
    endcase
    drain(6000);
    check_behind(name, head, behind, 1'b1);
    if (second.admitted >= 0 && second.admitted >= head.first_edge && behind.size() > 3)
      fail($sformatf("%s: %s admitted at %0d, after the head passed at %0d", name, txn_text(second),
                     second.admitted, head.first_edge));
    if (name == "admission in the unlink cycle") begin
      if (second.admitted != eviction.release_edge)
        fail($sformatf("%s: %s admitted at %0d, the eviction freed at %0d", name, txn_text(second),
                       second.admitted, eviction.release_edge));
      if (unlinked_with_admission == admissions_before)
        fail($sformatf("%s: no admission met a tail freed from the middle of its chain", name));
    end
  endtask

  task automatic test_early_unlink();
    early_unlink_case("unlink right behind the head", make_line(95, 11'h0b1));
    early_unlink_case("unlink in the middle", make_line(96, 11'h0b2));
    early_unlink_case("unlink at the tail", make_line(97, 11'h0b3));
    early_unlink_case("admission in the unlink cycle", make_line(98, 11'h0b4));
  endtask

  task automatic test_sweep_hold();
    txn_c tail;
    pool = {};
    ack_delay = 4;
    sweep_hold_case("held until the next pass", make_line(80, 11'h081), 2, tail);
    sweep_hold_case("sweep leaves the set", make_line(81, 11'h082), 4, tail);
    sweep_hold_case("sweep ends before the head frees", make_line(82, 11'h083), 6, tail);
    sweep_hold_case("sweep ends while held", make_line(83, 11'h084), 8, tail);
  endtask

  // ADMITTED LOOKUPS
  // Each case checks one request. It must look up exactly once, and a lookup taken at admission
  // counts only when the request was clear.
  function automatic void check_lookups(string name, txn_c txn, logic taken, logic clear,
                                        int lo_count);
    if (txn == null) return;
    if (txn.admit_taken != taken)
      fail($sformatf("testbench: %s: the pipe model %s the admitted lookup of %s", name,
                     txn.admit_taken ? "took" : "did not take", txn_text(txn)));
    if (txn.admit_clear != clear)
      fail($sformatf("%s: admit_clear_o %0b for %s, expected %0b", name, txn.admit_clear,
                     txn_text(txn), clear));
    if (txn.admit_dropped != (taken && !clear))
      fail($sformatf("%s: admitted lookup of %s %s", name, txn_text(txn),
                     txn.admit_dropped ? "dropped" : "kept"));
    if (!txn.first_done || txn.lookups != 1)
      fail($sformatf("%s: %s looked up %0d times, first pass %0b, expected one lookup", name,
                     txn_text(txn), txn.lookups, txn.first_done));
    if (lo_count >= 0 && (txn.lo_lookups != lo_count || txn.hi_lookups != 0))
      fail($sformatf("%s: %s made %0d lookups on the lo port and %0d on the hi port, expected %0d and 0",
                     name, txn_text(txn), txn.lo_lookups, txn.hi_lookups, lo_count));
  endfunction

  task automatic test_admit_taken();
    req_op_e opcodes[7] = '{REQ_READ_SHARED, REQ_READ_SHARED, REQ_READ_SHARED, REQ_READ_UNIQUE,
                            REQ_UPGRADE, REQ_EVICT_DIRTY, REQ_EVICT_CLEAN};
    plan_e plans[7] = '{PLAN_MISS, PLAN_SC, PLAN_FWD, PLAN_UNIQUE_SNOOP, PLAN_UPGRADE,
                        PLAN_EVICT_DIRTY, PLAN_EVICT_CLEAN};
    txn_c txns[$];
    pool = {};
    take_pct = 0;

    // One request at a time, on both pipes
    foreach (opcodes[index]) begin
      txn_c txn = new_txn(opcodes[index], make_line(90 + index, set_t'(11'h0a0 + index)), index,
                          plans[index], index % 4);
      txn.take_plan = 1;
      pool.push_back(txn.req.line);
      txns.push_back(txn);
      admit_at(txn, now + 3);
      drain(3000);
    end

    // Back to back, alternating between the pipes
    for (int index = 0; index < 8; index++) begin
      txn_c txn = new_txn(REQ_READ_SHARED, make_line(100 + index, set_t'(11'h0b0 + index)),
                          8 + index, index % 2 ? PLAN_SC : PLAN_MISS, index % 4);
      txn.take_plan = 1;
      pool.push_back(txn.req.line);
      txns.push_back(txn);
      admit_at(txn, now + 3 + index);
    end
    drain(3000);

    foreach (txns[index]) begin
      txn_c txn = txns[index];
      check_lookups("taken and clear", txn, 1'b1, 1'b1, 0);
      if (txn.issue_edge != txn.admitted)
        fail($sformatf("taken and clear: %s admitted at %0d first looked up at %0d", txn_text(txn),
                       txn.admitted, txn.issue_edge));
      if (reads_data(txn.req.opcode) && txn.spec_edge != txn.admitted + 1)
        fail($sformatf("taken and clear: %s admitted at %0d, speculative read at %0d", txn_text(txn),
                       txn.admitted, txn.spec_edge));
    end
  endtask

  task automatic test_admit_dropped();
    txn_c head, chained, behind_bi, behind_p5, held;
    line_t line;
    longint admit_edge;
    line_event_t p5;
    pool = {};
    take_pct = 0;
    ack_delay = 40;

    // A request on a line with a transaction in flight
    if (want("chained")) begin
      line = make_line(110, 11'h0c1);
      pool = {line};
      head = new_txn(REQ_READ_SHARED, line, 1, PLAN_MISS, 0);
      chained = new_txn(REQ_READ_UNIQUE, line, 2, PLAN_MISS, 1);
      head.take_plan = 1;
      chained.take_plan = 1;
      admit_at(head, now + 3);
      admit_at(chained, now + 6);
      drain(3000);
      check_lookups("chained", chained, 1'b1, 1'b0, -1);
      if (chained.issue_edge <= head.complete_edge)
        fail($sformatf("chained: looked up at %0d, the transaction ahead completed at %0d",
                       chained.issue_edge, head.complete_edge));
    end

    // A line under back-invalidation
    if (want("back-invalidation")) begin
      line = make_line(111, 11'h0c3);
      pool = {line};
      admit_edge = now + 6;
      add_bi(line, now + 2, 40);
      behind_bi = new_txn(REQ_READ_SHARED, line, 3, PLAN_MISS, 2);
      behind_bi.take_plan = 1;
      admit_at(behind_bi, admit_edge);
      drain(3000);
      check_lookups("back-invalidation", behind_bi, 1'b1, 1'b0, -1);
      if (behind_bi.issue_edge <= behind_bi.fresh_after)
        fail($sformatf("back-invalidation: looked up at %0d, the entry freed at %0d",
                       behind_bi.issue_edge, behind_bi.fresh_after));
    end

    // The line in a P5 victim register in the admission cycle
    if (want("P5 victim")) begin
      line = make_line(112, 11'h0c5);
      pool = {line};
      admit_edge = now + 6;
      p5.at = admit_edge;
      p5.pipe = line_pipe(line);
      p5.line = line;
      p5_plan.push_back(p5);
      add_bi(line, admit_edge + 1, 30);
      behind_p5 = new_txn(REQ_READ_SHARED, line, 4, PLAN_MISS, 3);
      behind_p5.take_plan = 1;
      admit_at(behind_p5, admit_edge);
      drain(3000);
      check_lookups("P5 victim", behind_p5, 1'b1, 1'b0, -1);
      if (behind_p5.issue_edge <= behind_p5.fresh_after)
        fail($sformatf("P5 victim: looked up at %0d, the entry freed at %0d", behind_p5.issue_edge,
                       behind_p5.fresh_after));
    end

    // A successor admitted in the cycle its flagged head frees, held by the sweep
    ack_delay = 4;
    sweep_hold_case("successor admitted as the head frees", make_line(113, 11'h0c7), 5, held);
    if (held != null) check_lookups("sweep hold", held, 1'b1, 1'b0, 1);
  endtask

  task automatic test_admit_untaken();
    txn_c idle[$];
    txn_c queued, behind, marked;
    line_t line;
    longint admit_edge;
    line_event_t event_at;
    pool = {};
    take_pct = 0;

    // The pipe has nothing else to do and still does not take the lookup
    if (want("idle pipe")) begin
      for (int index = 0; index < 4; index++) begin
        txn_c txn = new_txn(index % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED,
                            make_line(120 + index, set_t'(11'h0d0 + index)), index, PLAN_MISS,
                            index % 4);
        pool.push_back(txn.req.line);
        idle.push_back(txn);
        admit_at(txn, now + 3);
        drain(3000);
      end
      foreach (idle[index]) begin
        txn_c txn = idle[index];
        check_lookups("idle pipe", txn, 1'b0, 1'b1, 1);
        if (txn.issue_edge < txn.admitted + 2 || txn.issue_edge > txn.admitted + 3)
          fail($sformatf("idle pipe: %s admitted at %0d on the lo port at %0d, expected at %0d or %0d",
                         txn_text(txn), txn.admitted, txn.issue_edge, txn.admitted + 2,
                         txn.admitted + 3));
      end
    end

    // The lo port holds an op the pipe does not accept, so the next admission is not taken
    if (want("lo port busy")) begin
      queued = new_txn(REQ_READ_SHARED, make_line(124, 11'h0d9), 5, PLAN_MISS, 0);
      behind = new_txn(REQ_READ_SHARED, make_line(125, 11'h0db), 6, PLAN_SC, 1);
      pool = {queued.req.line, behind.req.line};
      queued.take_plan = 0;
      behind.take_plan = 1;
      admit_edge = now + 3;
      lo_stall_until = admit_edge + 12;
      admit_at(queued, admit_edge);
      admit_at(behind, admit_edge + 5);
      drain(3000);
      lo_stall_until = 0;
      check_lookups("lo port busy", queued, 1'b0, 1'b1, 1);
      check_lookups("lo port busy", behind, 1'b0, 1'b1, 1);
      if (queued.issue_edge < admit_edge + 12 || behind.issue_edge <= queued.issue_edge)
        fail($sformatf("lo port busy: lookups at %0d and %0d, the pipe takes from the lo port from %0d on",
                       queued.issue_edge, behind.issue_edge, admit_edge + 12));
    end

    // A victim query on the line in the cycle of the verdict
    if (want("victim in the verdict cycle")) begin
      line = make_line(126, 11'h0dd);
      pool = {line};
      admit_edge = now + 6;
      event_at.at = admit_edge + 1;
      event_at.pipe = line_pipe(line);
      event_at.line = line;
      victim_plan.push_back(event_at);
      p5_plan.push_back(event_at);
      add_bi(line, admit_edge + 2, 30);
      marked = new_txn(REQ_READ_SHARED, line, 7, PLAN_MISS, 2);
      admit_at(marked, admit_edge);
      drain(3000);
      check_lookups("victim in the verdict cycle", marked, 1'b0, 1'b1, -1);
      if (marked.issue_edge <= marked.fresh_after)
        fail($sformatf("victim in the verdict cycle: looked up at %0d, the entry freed at %0d",
                       marked.issue_edge, marked.fresh_after));
    end
  endtask

  function automatic plan_e random_plan(req_op_e opcode);
    case (opcode)
      REQ_READ_SHARED: begin
        int unsigned pick = $urandom_range(3);
        return pick == 0 ? PLAN_MISS : (pick == 1 ? PLAN_SC : (pick == 2 ? PLAN_FWD : PLAN_FWD_EB));
      end
      REQ_READ_UNIQUE: begin
        int unsigned pick = $urandom_range(2);
        if (skip_unique_eb && pick == 2) pick = 0;
        return pick == 0 ? PLAN_MISS : (pick == 1 ? PLAN_UNIQUE_SNOOP : PLAN_UNIQUE_FWD_EB);
      end
      REQ_UPGRADE: return PLAN_UPGRADE;
      REQ_EVICT_DIRTY, REQ_WRITE_CLEAN: return chance(70) ? PLAN_EVICT_DIRTY : PLAN_EVICT_STALE;
      default: return PLAN_EVICT_CLEAN;
    endcase
  endfunction

  function automatic logic agent_on_line(int agent, line_t line);
    foreach (live[index]) if (live[index].req.src == agent && live[index].req.line == line) return 1'b1;
    foreach (adm_queue[index])
      if (adm_queue[index].req.src == agent && adm_queue[index].req.line == line) return 1'b1;
    return 1'b0;
  endfunction

  // Every agent has a request on the line, which the Small build can reach
  function automatic logic line_full(line_t line);
    agent_mask_t present = '0;
    foreach (live[index]) if (live[index].req.line == line) present[live[index].req.src] = 1'b1;
    foreach (adm_queue[index]) if (adm_queue[index].req.line == line) present[adm_queue[index].req.src] = 1'b1;
    return &present;
  endfunction

  task automatic test_random(int unsigned count);
    req_op_e kinds[6] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_EVICT_DIRTY, REQ_EVICT_CLEAN,
                          REQ_WRITE_CLEAN};
    set_t sets[3];
    sets[0] = set_t'($urandom_range(SfSets - 1)) | 11'h1;
    sets[1] = set_t'($urandom_range(SfSets - 1)) & ~11'h1;
    sets[2] = sets[0] ^ 11'h2;
    pool = {};
    foreach (sets[s]) for (int tag = 1; tag <= 3; tag++) pool.push_back(make_line(tag + 16 * s, sets[s]));
    ready_pct = 75;
    admit_pct = 60;
    take_pct = 50;
    taken_noise_pct = 10;
    credit_pct = 50;
    victim_pct = 25;
    ing_pct = 20;
    delay_max = 30;
    ack_delay = 20;
    rd_latency = 8;
    for (int index = 0; index < count; index++) begin
      req_op_e opcode = kinds[$urandom_range(5)];
      line_t line = pool[$urandom_range(pool.size() - 1)];
      int agent = $urandom_range(NumAgents - 1);
      txn_c txn;
      while (line_full(line)) line = pool[$urandom_range(pool.size() - 1)];
      while (agent_on_line(agent, line)) agent = $urandom_range(NumAgents - 1);
      txn = new_txn(opcode, line, agent, random_plan(opcode), $urandom_range(NumClasses - 1));
      if (chance(10)) begin
        replay_e choice[3] = '{REPLAY_ALL_BUSY, REPLAY_HIT_VICTIMIZED, REPLAY_NO_BI};
        txn.replays.push_back(choice[$urandom_range(2)]);
      end
      admit_at(txn, now + 1);
      if (chance(10)) begin
        fb_rsp_flit_t flit = '0;
        flit.opcode = RSP_RETRY_ACK;
        flit.tgt = agent_t'($urandom_range(NumAgents - 1));
        flit.txn_id = txn_t'(200 + $urandom_range(55));
        flit.qos = class_t'($urandom);
        ing_offer.push_back(flit);
      end
      while (adm_queue.size() > 4 || live.size() > 40) step();
      if (now >= max_cycles) break;
    end
    drain(30000);
    if (seen_taken == 0 || seen_dropped == 0 || seen_untaken == 0 || seen_noise == 0)
      fail($sformatf("admitted lookups not all seen: %0d taken and clear, %0d dropped, %0d not taken, %0d stray taken flags",
                     seen_taken, seen_dropped, seen_untaken, seen_noise));
  endtask

  // STASH
  // Directed cases of the stash phases, driven by hand with the model switched off. Each pipe result
  // is the row that the protocol notes give for the case, and each expected output follows from it.
  typedef struct {
    int pipe;
    logic hi;
    pipe_op_t op;
  } seen_op_t;

  string stash_case = "";
  logic stash_watch = 1'b0;
  seen_op_t stash_ops[$];
  fb_rsp_flit_t stash_rsps[$];
  dat_send_t stash_sends[$];
  mem_read_t stash_reads[$];
  mem_write_t stash_writes[$];
  slot_t stash_cancels[$];
  slot_t stash_atoms[$];
  err_event_t stash_errs[$];
  int unsigned stash_releases = 0;
  int unsigned stash_drops = 0;

  typedef struct {
    slot_t slot;
    fb_req_flit_t flit;
  } seen_link_req_t;
  seen_link_req_t link_reqs[$];
  fb_rsp_flit_t link_answers[$];
  err_event_t link_errs[$];
  slot_t bi_givens[$];

  // Marks of the entries the directed cases admitted, by slot, and of the releases not yet tied to
  // one of them, by class. A release is tied to an entry when its slot is given again, or when the
  // class has as many releases as entries.
  typedef struct {
    int cls;
    admit_mark_t mark;
  } held_mark_t;
  held_mark_t held_marks[int];
  admit_mark_t freed_marks[int][$];

  function automatic void direct_release(int cls, admit_mark_t mark);
    admit_mark_t held[$];
    int slots[$];
    if (!freed_marks.exists(cls)) freed_marks[cls] = {};
    freed_marks[cls].push_back(mark);
    foreach (held_marks[slot]) begin
      if (held_marks[slot].cls == cls) begin
        held.push_back(held_marks[slot].mark);
        slots.push_back(slot);
      end
    end
    if (!marks_fit(freed_marks[cls], held))
      fail($sformatf("stash case %s: entry of class %0d freed with marks %s, but the admitted entries of the class carry %s and the releases not yet tied to one carry %s",
                     stash_case, cls, mark_text(mark), marks_text(held), marks_text(freed_marks[cls])));
    if (freed_marks[cls].size() < held.size()) return;
    foreach (slots[index]) held_marks.delete(slots[index]);
    freed_marks[cls] = {};
  endfunction

  function automatic void direct_admit(int slot, int cls, admit_mark_t mark);
    if (held_marks.exists(slot)) begin
      held_mark_t old = held_marks[slot];
      int found[$];
      if (freed_marks.exists(old.cls)) found = freed_marks[old.cls].find_first_index(item) with (item == old.mark);
      if (found.size() == 0)
        fail($sformatf("stash case %s: slot %0d given again, but no release of class %0d carried the marks %s of its last entry",
                       stash_case, slot, old.cls, mark_text(old.mark)));
      else
        freed_marks[old.cls].delete(found[0]);
    end
    held_marks[slot] = '{cls, mark};
  endfunction

  always @(posedge clk_i) begin
    if (stash_watch) begin
      for (int p = 0; p < NumPipes; p++) begin
        if (pipe_hi_valid_o[p] && pipe_hi_ready_i[p]) stash_ops.push_back('{p, 1'b1, pipe_hi_op_o[p]});
        if (pipe_lo_valid_o[p] && pipe_lo_ready_i[p]) stash_ops.push_back('{p, 1'b0, pipe_lo_op_o[p]});
      end
      if (rsp_valid_o) stash_rsps.push_back(rsp_flit_o);
      if (dat_send_valid_o && dat_send_ready_i) stash_sends.push_back(dat_send_o);
      if (mem_rd_valid_o && mem_rd_ready_i) stash_reads.push_back(mem_rd_o);
      if (mem_wr_valid_o && mem_wr_ready_i) stash_writes.push_back(mem_wr_o);
      if (mem_cancel_valid_o) stash_cancels.push_back(mem_cancel_slot_o);
      if (atom_cmd_valid_o) stash_atoms.push_back(atom_cmd_slot_o);
      if (err_o.valid) stash_errs.push_back(err_o);
      if (release_valid_o) begin
        stash_releases++;
        direct_release(int'(release_class_o), release_mark_o);
      end
      if (admit_valid_i && free_o) direct_admit(int'(alloc_slot_o), int'(admit_req_i.qos), admit_mark_i);
      if (perf_o[PERF_STASH_DROP]) stash_drops++;
      if (link_req_valid_o && link_req_ready_i) link_reqs.push_back('{link_req_slot_o, link_req_o});
      if (link_answer_valid_o && link_answer_ready_i) link_answers.push_back(link_answer_o);
      if (link_err_o.valid) link_errs.push_back(link_err_o);
      if (bi_given_valid_o) bi_givens.push_back(bi_given_slot_o);
    end
  end

  // Inputs are set between two falling edges and cleared after the rising edge between them
  task automatic stash_cycles(int unsigned count);
    repeat (count) begin
      @(negedge clk_i);
      admit_valid_i = 1'b0;
      admit_mark_i = '0;
      pipe_result_valid_i = '0;
      pipe_result_i = '0;
      snp_done_valid_i = 1'b0;
      snp_done_summary_i = '0;
      snp_done_stash_txn_i = '0;
      comp_ack_valid_i = 1'b0;
      dat_arrival_valid_i = 1'b0;
      dat_sent_valid_i = 1'b0;
      atom_done_valid_i = 1'b0;
      mem_rd_done_valid_i = 1'b0;
      mem_rd_done_err_i = 1'b0;
      mem_rd_done_dropped_i = 1'b0;
      mem_wr_done_valid_i = 1'b0;
      rsp_credit_i = 1'b0;
      victim_query_valid_i = '0;
      bi_release_valid_i = 1'b0;
      sf_err_i = '0;
      link_rsp_valid_i = 1'b0;
      link_retry_valid_i = 1'b0;
      link_grant_valid_i = 1'b0;
      link_arrival_valid_i = 1'b0;
      lsnp_valid_i = 1'b0;
    end
  endtask

  function automatic void stash_count(string what, int got, int want);
    if (got != want) fail($sformatf("stash case %s: %0d %s, expected %0d", stash_case, got, what, want));
  endfunction

  function automatic void stash_check(logic ok, string what);
    if (!ok) fail($sformatf("stash case %s: %s", stash_case, what));
  endfunction

  function automatic void stash_clear();
    stash_ops = {};
    stash_rsps = {};
    stash_sends = {};
    stash_reads = {};
    stash_writes = {};
    stash_cancels = {};
    stash_atoms = {};
    stash_errs = {};
    stash_releases = 0;
    stash_drops = 0;
  endfunction

  function automatic req_info_t stash_req(req_op_e opcode, line_t line, int src, int txn, int tgt);
    req_info_t req = '0;
    req.opcode = opcode;
    req.src = agent_t'(src);
    req.txn_id = txn_t'(txn);
    req.line = line;
    req.qos = class_t'(1);
    req.stash = 1'b1;
    req.stash_tgt = agent_t'(tgt);
    req.stash_enabled = 1'b1;
    return req;
  endfunction

  function automatic pipe_result_t stash_result(slot_t slot, pipe_kind_e kind);
    pipe_result_t result = '0;
    result.slot = slot;
    result.kind = kind;
    result.rsp_op = RSP_COMP;
    result.grant = ST_I;
    result.stash_grant = ST_I;
    return result;
  endfunction

  task automatic stash_admit(req_info_t req, output slot_t slot);
    while (!free_o) stash_cycles(1);
    admit_valid_i = 1'b1;
    admit_req_i = req;
    admit_mark_i = mark_for(req);
    slot = alloc_slot_o;
    stash_cycles(1);
  endtask

  task automatic stash_pipe(line_t line, pipe_result_t result);
    pipe_result_valid_i[line_pipe(line)] = 1'b1;
    pipe_result_i[line_pipe(line)] = result;
    stash_cycles(1);
  endtask

  task automatic stash_answer(slot_t slot, logic accept, int txn);
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot;
    snp_done_summary_i = '0;
    snp_done_summary_i.count = 1;
    snp_done_summary_i.stash_answered = 1'b1;
    snp_done_summary_i.stash_accept = accept;
    snp_done_stash_txn_i = txn_t'(txn);
    stash_cycles(1);
  endtask

  task automatic stash_flits(slot_t slot, dat_op_e opcode, int src);
    for (int flit = 0; flit < 2; flit++) begin
      dat_arrival_valid_i = 1'b1;
      dat_arrival_i = '0;
      dat_arrival_i.slot = slot;
      dat_arrival_i.opcode = opcode;
      dat_arrival_i.src = agent_t'(src);
      dat_arrival_i.flit_idx = flit[0];
      dat_arrival_i.last = (flit == 1);
      dat_arrival_i.be_any = 1'b1;
      stash_cycles(1);
    end
  endtask

  task automatic stash_read_done(slot_t slot, logic err, logic dropped);
    mem_rd_done_valid_i = 1'b1;
    mem_rd_done_slot_i = slot;
    mem_rd_done_err_i = err;
    mem_rd_done_dropped_i = dropped;
    stash_cycles(1);
  endtask

  task automatic stash_ack(slot_t slot, int src);
    comp_ack_valid_i = 1'b1;
    comp_ack_slot_i = slot;
    comp_ack_src_i = agent_t'(src);
    stash_cycles(1);
  endtask

  task automatic stash_sent(slot_t slot);
    dat_sent_valid_i = 1'b1;
    dat_sent_slot_i = slot;
    stash_cycles(1);
  endtask

  // The requester gives back the credit of its RSP flit
  task automatic rsp_return();
    rsp_credit_i = 1'b1;
    stash_cycles(1);
  endtask

  task automatic stash_write_done(slot_t slot);
    mem_wr_done_valid_i = 1'b1;
    mem_wr_done_slot_i = slot;
    stash_cycles(1);
  endtask

  // The one op taken since the last check, which must be of this kind for this slot
  function automatic pipe_op_t stash_op(pipe_kind_e kind, slot_t slot, logic hi);
    pipe_op_t op = '0;
    stash_count("pipe ops", stash_ops.size(), 1);
    if (stash_ops.size() == 0) return op;
    op = stash_ops[0].op;
    stash_check(op.kind == kind && op.slot == slot && stash_ops[0].hi == hi,
                $sformatf("pipe op %s slot %0d on the %s port, expected %s slot %0d on the %s port",
                          op.kind.name(), op.slot, stash_ops[0].hi ? "hi" : "lo", kind.name(), slot,
                          hi ? "hi" : "lo"));
    stash_ops = {};
    return op;
  endfunction

  // The offer pass, which must be the only op since the last check, answered with the offer
  task automatic stash_offer_pass(line_t line, slot_t slot, int way);
    pipe_op_t op;
    pipe_result_t result;
    op = stash_op(PIPE_COMPLETE, slot, 1'b1);
    stash_check(!op.snp.stash_answered && op.way == way_t'(way), "offer pass carries an answer or another way");
    result = stash_result(slot, PIPE_COMPLETE);
    result.hit = 1'b1;
    result.way = way_t'(way);
    result.stash_offer = 1'b1;
    result.snoop_sent = 1'b1;
    stash_pipe(line, result);
  endtask

  function automatic void stash_rsp(rsp_op_e opcode, req_info_t req, slot_t slot);
    stash_count("RSP flits", stash_rsps.size(), 1);
    if (stash_rsps.size() == 0) return;
    stash_check(stash_rsps[0].opcode == opcode && stash_rsps[0].tgt == req.src &&
                stash_rsps[0].txn_id == req.txn_id && stash_rsps[0].slot == slot &&
                stash_rsps[0].state == ST_I && !stash_rsps[0].err,
                $sformatf("RSP %s to %0d txn %0d slot %0d state %s err %0b, expected %s to %0d txn %0d slot %0d state I",
                          stash_rsps[0].opcode.name(), stash_rsps[0].tgt, stash_rsps[0].txn_id,
                          stash_rsps[0].slot, stash_rsps[0].state.name(), stash_rsps[0].err,
                          opcode.name(), req.src, req.txn_id, slot));
    stash_rsps = {};
  endfunction

  function automatic void stash_rsp_state(rsp_op_e opcode, req_info_t req, slot_t slot,
                                         line_state_e state, logic err);
    stash_count("RSP flits", stash_rsps.size(), 1);
    if (stash_rsps.size() == 0) return;
    stash_check(stash_rsps[0].opcode == opcode && stash_rsps[0].tgt == req.src &&
                stash_rsps[0].txn_id == req.txn_id && stash_rsps[0].slot == slot &&
                stash_rsps[0].state == state && stash_rsps[0].err == err,
                $sformatf("RSP %s to %0d state %s err %0b, expected %s to %0d state %s err %0b",
                          stash_rsps[0].opcode.name(), stash_rsps[0].tgt, stash_rsps[0].state.name(),
                          stash_rsps[0].err, opcode.name(), req.src, state.name(), err));
    stash_rsps = {};
  endfunction

  function automatic void stash_send(slot_t slot, int tgt, int txn, line_state_e state);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() == 0) return;
    stash_check(stash_sends[0].slot == slot && stash_sends[0].opcode == DAT_COMP_DATA &&
                stash_sends[0].tgt == agent_t'(tgt) && stash_sends[0].txn_id == txn_t'(txn) &&
                stash_sends[0].state == state && !stash_sends[0].err,
                $sformatf("data %s slot %0d to %0d txn %0d state %s err %0b, expected DAT_COMP_DATA slot %0d to %0d txn %0d state %s",
                          stash_sends[0].opcode.name(), stash_sends[0].slot, stash_sends[0].tgt,
                          stash_sends[0].txn_id, stash_sends[0].state.name(), stash_sends[0].err,
                          slot, tgt, txn, state.name()));
    stash_sends = {};
  endfunction

  function automatic void stash_quiet(string when);
    stash_check(stash_ops.size() == 0 && stash_rsps.size() == 0 && stash_sends.size() == 0 &&
                stash_writes.size() == 0 && stash_releases == 0,
                $sformatf("%s: %0d pipe ops, %0d RSP flits, %0d data sends, %0d writes, %0d releases",
                          when, stash_ops.size(), stash_rsps.size(), stash_sends.size(),
                          stash_writes.size(), stash_releases));
  endfunction

  function automatic void stash_done(int unsigned writes);
    stash_count("releases", stash_releases, 1);
    stash_count("memory writes", stash_writes.size(), writes);
    stash_count("error events", stash_errs.size(), 0);
    stash_check(stash_ops.size() == 0 && stash_sends.size() == 0 && stash_rsps.size() == 0,
                "outputs left over at the end of the case");
    stash_clear();
  endfunction

  // StashOnceUnique on a miss: RSP_COMP at the first pass, the offer pass at once with no snoop to
  // wait for, an accept before the memory data, E to the target once the data is in, no answer pass
  task automatic stash_once_miss();
    line_t line = make_line(70, 11'h0a1);
    req_info_t req = stash_req(REQ_STASH_ONCE_UNIQUE, line, 3, 17, 9);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    stash_case = "StashOnceUnique miss, accepted";
    stash_admit(req, slot);
    stash_cycles(6);
    stash_count("memory reads", stash_reads.size(), 1);
    if (stash_reads.size() != 0)
      stash_check(stash_reads[0].spec && stash_reads[0].slot == slot && stash_reads[0].line == line,
                  "speculative read of the StashOnce");
    stash_reads = {};
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);
    stash_check(op.req == req, "lookup carries another request");

    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(2);
    result.prior_state = DIR_I;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_E;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp(RSP_COMP, req, slot);
    stash_offer_pass(line, slot, 2);
    stash_quiet("after the offer pass");

    // A CompAck before the accept is not expected
    stash_ack(slot, 9);
    stash_cycles(3);
    stash_count("error events", stash_errs.size(), 1);
    if (stash_errs.size() != 0)
      stash_check(stash_errs[0].code == ERR_UNEXPECTED_MSG && stash_errs[0].agent == agent_t'(9),
                  "early CompAck logged as another event");
    stash_errs = {};

    stash_answer(slot, 1'b1, 8'h5a);
    stash_cycles(6);
    stash_quiet("after the accept, before the memory data");
    stash_read_done(slot, 1'b0, 1'b0);
    stash_cycles(6);
    stash_send(slot, 9, 8'h5a, ST_E);
    stash_sent(slot);
    stash_cycles(6);
    stash_quiet("before the target's CompAck");
    stash_ack(slot, 9);
    stash_cycles(8);
    stash_count("memory reads", stash_reads.size(), 0);
    stash_done(0);
  endtask

  // WriteUniqueFull stash on a miss, declined: the writer's DBID at the first pass, the offer pass
  // at once, the answer pass of the decline, and the write with strobes as the plain write makes
  task automatic stash_write_decline();
    line_t line = make_line(71, 11'h0a2);
    req_info_t req = stash_req(REQ_WRITE_UNIQUE_FULL, line, 2, 40, 5);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    stash_case = "WriteUniqueFull stash miss, declined";
    stash_admit(req, slot);
    stash_cycles(6);
    stash_count("memory reads", stash_reads.size(), 0);
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);

    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(1);
    result.prior_state = DIR_I;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.strobed_write = 1'b1;
    result.cancel_spec = 1'b1;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_M;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp(RSP_COMP_DBID, req, slot);
    stash_offer_pass(line, slot, 1);
    stash_check(write_expect_o[slot], "write data not expected after RSP_COMP_DBID");
    stash_flits(slot, DAT_WRITE_DATA, 2);
    stash_cycles(6);
    stash_quiet("with the write data in and no answer");

    stash_answer(slot, 1'b0, 0);
    stash_cycles(6);
    op = stash_op(PIPE_COMPLETE, slot, 1'b1);
    stash_check(op.snp.stash_answered && !op.snp.stash_accept && op.way == way_t'(1),
                "answer pass of the decline");
    stash_count("memory writes", stash_writes.size(), 1);
    if (stash_writes.size() != 0)
      stash_check(stash_writes[0].slot == slot && stash_writes[0].line == line &&
                  stash_writes[0].strobed, "write of the declined stash");
    stash_pipe(line, stash_result(slot, PIPE_COMPLETE));
    stash_write_done(slot);
    stash_cycles(8);
    stash_count("data sends", stash_sends.size(), 0);
    stash_done(1);
  endtask

  // WriteUniquePtl stash on a miss: the DBID and the offer pass wait for the old line from memory.
  // With a read error the stash drops in place of the offer pass, and the write goes out with its
  // strobes. Otherwise the target accepts and gets M after the writer's data, and memory is not
  // written.
  task automatic stash_write_partial(logic read_error);
    line_t line = make_line(read_error ? 73 : 72, 11'h0a3);
    req_info_t req = stash_req(REQ_WRITE_UNIQUE_PTL, line, 4, 41, 7);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    stash_case = read_error ? "WriteUniquePtl stash miss, old line read error" :
        "WriteUniquePtl stash miss, accepted";
    stash_admit(req, slot);
    stash_cycles(6);
    stash_count("memory reads", stash_reads.size(), 1);
    if (stash_reads.size() != 0) stash_check(stash_reads[0].spec, "speculative read of the old line");
    stash_reads = {};
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);

    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(0);
    result.prior_state = DIR_I;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.strobed_write = 1'b1;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_M;
    stash_pipe(line, result);
    stash_cycles(12);
    stash_quiet("before the old line is in");
    stash_count("memory reads", stash_reads.size(), 0);

    stash_read_done(slot, read_error, 1'b0);
    stash_cycles(6);
    stash_rsp(RSP_COMP_DBID, req, slot);
    op = stash_op(PIPE_COMPLETE, slot, 1'b1);
    if (read_error) begin
      stash_check(op.snp.stash_answered && !op.snp.stash_accept,
                  "answer pass of a decline in place of the offer pass");
      stash_count("stash drops", stash_drops, 1);
      stash_pipe(line, stash_result(slot, PIPE_COMPLETE));
      stash_flits(slot, DAT_WRITE_DATA, 4);
      stash_cycles(6);
      stash_count("memory writes", stash_writes.size(), 1);
      if (stash_writes.size() != 0) stash_check(stash_writes[0].strobed, "write without strobes");
      stash_write_done(slot);
      stash_cycles(8);
      stash_count("data sends", stash_sends.size(), 0);
      stash_done(1);
      return;
    end
    stash_check(!op.snp.stash_answered, "offer pass carries an answer");
    result = stash_result(slot, PIPE_COMPLETE);
    result.hit = 1'b1;
    result.stash_offer = 1'b1;
    result.snoop_sent = 1'b1;
    stash_pipe(line, result);
    stash_answer(slot, 1'b1, 8'h21);
    stash_cycles(6);
    stash_quiet("after the accept, before the write data");
    stash_flits(slot, DAT_WRITE_DATA, 4);
    stash_cycles(6);
    stash_send(slot, 7, 8'h21, ST_M);
    stash_sent(slot);
    stash_ack(slot, 7);
    stash_cycles(8);
    stash_count("stash drops", stash_drops, 0);
    stash_done(0);
  endtask

  // WriteUniqueFull stash on a UX hit whose owner answers with dirty data. The DBID waits for the
  // answer. Accepted, the dirty data alone is written, then the DBID goes and the target gets M.
  // Declined, the DBID goes at once and the merged line is written once, as the plain write does.
  task automatic stash_write_hit(logic accept);
    line_t line = make_line(accept ? 76 : 79, 11'h0a6);
    req_info_t req = stash_req(REQ_WRITE_UNIQUE_FULL, line, 8, 44, 12);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    snp_summary_t summary;
    stash_case = accept ? "WriteUniqueFull stash UX hit with dirty data, accepted" :
        "WriteUniqueFull stash UX hit with dirty data, declined";
    stash_admit(req, slot);
    stash_cycles(6);
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);

    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(6);
    result.prior_state = DIR_UX;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.cancel_spec = 1'b1;
    result.snoop_sent = 1'b1;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_M;
    stash_pipe(line, result);
    stash_cycles(8);
    stash_quiet("before the snoop response");

    stash_flits(slot, DAT_SNP_RESP_DATA, 13);
    summary = '0;
    summary.data_to_home = 1'b1;
    summary.dirty = 1'b1;
    summary.owner_kept = ST_I;
    summary.count = 1;
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot;
    snp_done_summary_i = summary;
    stash_cycles(1);
    stash_cycles(6);
    op = stash_op(PIPE_COMPLETE, slot, 1'b1);
    stash_check(op.snp == summary, "offer pass without the snoop summary");
    result = stash_result(slot, PIPE_COMPLETE);
    result.hit = 1'b1;
    result.stash_offer = 1'b1;
    result.snoop_sent = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_quiet("before the answer");

    stash_answer(slot, accept, 8'h66);
    stash_cycles(6);
    if (accept) begin
      stash_count("memory writes", stash_writes.size(), 1);
      if (stash_writes.size() != 0)
        stash_check(stash_writes[0].strobed, "dirty data written without its byte enables");
      stash_count("RSP flits before the write completes", stash_rsps.size(), 0);
      stash_writes = {};
      stash_write_done(slot);
      stash_cycles(6);
      stash_rsp(RSP_COMP_DBID, req, slot);
      stash_flits(slot, DAT_WRITE_DATA, 8);
      stash_cycles(6);
      stash_send(slot, 12, 8'h66, ST_M);
      stash_sent(slot);
      stash_ack(slot, 12);
      stash_cycles(8);
      stash_done(0);
    end else begin
      stash_rsp(RSP_COMP_DBID, req, slot);
      op = stash_op(PIPE_COMPLETE, slot, 1'b1);
      stash_check(op.snp.stash_answered && !op.snp.stash_accept, "answer pass of the decline");
      stash_pipe(line, stash_result(slot, PIPE_COMPLETE));
      stash_count("memory writes before the write data", stash_writes.size(), 0);
      stash_flits(slot, DAT_WRITE_DATA, 8);
      stash_cycles(6);
      stash_count("memory writes", stash_writes.size(), 1);
      stash_write_done(slot);
      stash_cycles(8);
      stash_count("data sends", stash_sends.size(), 0);
      stash_done(1);
    end
  endtask

  // Two partial write stashes whose old lines both come back with read errors become ready to drop
  // in one cycle, one when its snoop completes and one when its read returns. Both drop, one a
  // cycle, and both drops are counted.
  task automatic stash_two_drops();
    line_t line_a = make_line(77, 11'h0a7);
    line_t line_b = make_line(78, 11'h0a9);
    req_info_t req_a = stash_req(REQ_WRITE_UNIQUE_PTL, line_a, 9, 45, 13);
    req_info_t req_b = stash_req(REQ_WRITE_UNIQUE_PTL, line_b, 10, 46, 14);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot_a;
    slot_t slot_b;
    snp_summary_t summary;
    stash_case = "two partial write stashes dropped for read errors";
    stash_admit(req_a, slot_a);
    stash_admit(req_b, slot_b);
    stash_cycles(6);
    stash_count("memory reads", stash_reads.size(), 2);
    stash_count("pipe ops", stash_ops.size(), 2);
    stash_reads = {};
    stash_ops = {};

    // A hits an entry with a holder to snoop, B misses
    result = stash_result(slot_a, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(3);
    result.prior_state = DIR_SC;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.snoop_sent = 1'b1;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_M;
    stash_pipe(line_a, result);
    result = stash_result(slot_b, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(3);
    result.prior_state = DIR_I;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_M;
    stash_pipe(line_b, result);
    stash_read_done(slot_a, 1'b1, 1'b0);
    stash_cycles(6);
    stash_quiet("with the snoop of A outstanding");

    summary = '0;
    summary.count = 1;
    summary.owner_kept = ST_I;
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot_a;
    snp_done_summary_i = summary;
    mem_rd_done_valid_i = 1'b1;
    mem_rd_done_slot_i = slot_b;
    mem_rd_done_err_i = 1'b1;
    stash_cycles(1);
    stash_cycles(8);
    stash_count("stash drops", stash_drops, 2);
    stash_count("RSP flits", stash_rsps.size(), 2);
    stash_count("pipe ops", stash_ops.size(), 2);
    foreach (stash_ops[index])
      stash_check(stash_ops[index].hi && stash_ops[index].op.kind == PIPE_COMPLETE &&
                  stash_ops[index].op.snp.stash_answered && !stash_ops[index].op.snp.stash_accept,
                  "answer pass of a decline in place of the offer pass");
    stash_ops = {};
    stash_rsps = {};
    stash_pipe(line_a, stash_result(slot_a, PIPE_COMPLETE));
    stash_pipe(line_b, stash_result(slot_b, PIPE_COMPLETE));
    stash_flits(slot_a, DAT_WRITE_DATA, 9);
    stash_flits(slot_b, DAT_WRITE_DATA, 10);
    stash_cycles(6);
    stash_count("memory writes", stash_writes.size(), 2);
    foreach (stash_writes[index]) stash_check(stash_writes[index].strobed, "write without strobes");
    stash_write_done(slot_a);
    stash_write_done(slot_b);
    stash_cycles(8);
    stash_count("releases", stash_releases, 2);
    stash_releases = 1;
    stash_done(2);
  endtask

  // The way of an accepted StashOnceUnique turns SA while the stash holds it. Once the stash is
  // over, the entry sends a PIPE_BI_RETIRE, replayed once for want of a back-invalidation entry,
  // and frees only after it.
  task automatic stash_busy_sa();
    line_t line = make_line(80, 11'h0b1);
    req_info_t req = stash_req(REQ_STASH_ONCE_UNIQUE, line, 15, 47, 16);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    stash_case = "StashOnceUnique whose way turns SA";
    stash_admit(req, slot);
    stash_cycles(6);
    stash_reads = {};
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(7);
    result.prior_state = DIR_I;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_E;
    stash_pipe(line, result);
    stash_cycles(4);
    stash_rsp(RSP_COMP, req, slot);
    stash_offer_pass(line, slot, 7);

    // An error in another way of the set is not this entry's
    sf_err_i[line_pipe(line)].valid = 1'b1;
    sf_err_i[line_pipe(line)].code = ERR_ECC_BODY_UNCORR;
    sf_err_i[line_pipe(line)].set = line_set(line);
    sf_err_i[line_pipe(line)].way = way_t'(6);
    stash_cycles(1);
    sf_err_i[line_pipe(line)].valid = 1'b1;
    sf_err_i[line_pipe(line)].code = ERR_ECC_BODY_UNCORR;
    sf_err_i[line_pipe(line)].set = line_set(line);
    sf_err_i[line_pipe(line)].way = way_t'(7);
    stash_cycles(1);
    stash_read_done(slot, 1'b0, 1'b0);
    stash_answer(slot, 1'b1, 8'h77);
    stash_cycles(6);
    stash_send(slot, 16, 8'h77, ST_E);
    stash_sent(slot);
    stash_ack(slot, 16);
    stash_cycles(6);
    op = stash_op(PIPE_BI_RETIRE, slot, 1'b1);
    stash_check(op.req == req, "retire carries another request");
    stash_count("releases before the retire", stash_releases, 0);
    result = stash_result(slot, PIPE_BI_RETIRE);
    result.replay = REPLAY_NO_BI;
    stash_pipe(line, result);
    stash_cycles(12);
    op = stash_op(PIPE_BI_RETIRE, slot, 1'b1);
    stash_count("releases before the retire", stash_releases, 0);
    stash_pipe(line, stash_result(slot, PIPE_BI_RETIRE));
    stash_cycles(6);
    stash_done(0);
  endtask

  // StashOnceShared on an SD entry: RSP_COMP at once, the owner's dirty data written and the read
  // cancelled, the offer pass after the snoop, S to the target and an answer pass that adds it
  task automatic stash_shared_hit();
    line_t line = make_line(74, 11'h0a4);
    req_info_t req = stash_req(REQ_STASH_ONCE_SHARED, line, 1, 42, 6);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    snp_summary_t summary;
    stash_case = "StashOnceShared SD hit, accepted";
    stash_admit(req, slot);
    stash_cycles(6);
    stash_count("memory reads", stash_reads.size(), 1);
    stash_reads = {};
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);

    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(5);
    result.prior_state = DIR_SD;
    result.snoop_sent = 1'b1;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_S;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp(RSP_COMP, req, slot);

    stash_flits(slot, DAT_SNP_RESP_DATA, 8);
    stash_cycles(4);
    stash_count("read cancels", stash_cancels.size(), 1);
    summary = '0;
    summary.data_to_home = 1'b1;
    summary.dirty = 1'b1;
    summary.owner_kept = ST_S;
    summary.count = 1;
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot;
    snp_done_summary_i = summary;
    stash_cycles(1);
    stash_read_done(slot, 1'b0, 1'b1);
    stash_cycles(6);
    op = stash_op(PIPE_COMPLETE, slot, 1'b1);
    stash_check(op.snp == summary, "offer pass without the snoop summary");
    stash_count("memory writes", stash_writes.size(), 1);
    stash_writes = {};

    result = stash_result(slot, PIPE_COMPLETE);
    result.hit = 1'b1;
    result.stash_offer = 1'b1;
    result.snoop_sent = 1'b1;
    stash_pipe(line, result);
    stash_answer(slot, 1'b1, 8'h33);
    stash_cycles(6);
    stash_send(slot, 6, 8'h33, ST_S);
    stash_sent(slot);
    stash_ack(slot, 6);
    stash_cycles(6);
    op = stash_op(PIPE_COMPLETE, slot, 1'b1);
    stash_check(op.snp.stash_answered && op.snp.stash_accept && op.snp.data_to_home,
                "answer pass of the accept");
    stash_pipe(line, stash_result(slot, PIPE_COMPLETE));
    stash_write_done(slot);
    stash_cycles(8);
    stash_done(0);
  endtask

  // A first pass that comes back stale after its line was victimized has sent no offer, so the
  // stash waits for the back-invalidation with nothing outstanding at its target. The lookup that
  // follows makes exactly one offer pass, and the decline takes the entry back to I in an answer
  // pass.
  task automatic stash_stale_pass();
    line_t line = make_line(75, 11'h0a5);
    req_info_t req = stash_req(REQ_STASH_ONCE_UNIQUE, line, 5, 43, 11);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    stash_case = "StashOnceUnique with a stale first pass";
    stash_admit(req, slot);
    stash_cycles(6);
    stash_reads = {};
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);

    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.prior_state = DIR_I;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_E;
    victim_query_valid_i[line_pipe(line)] = 1'b1;
    victim_query_line_i[line_pipe(line)] = line;
    stash_pipe(line, result);
    stash_cycles(4);
    stash_count("read cancels", stash_cancels.size(), 1);
    stash_read_done(slot, 1'b0, 1'b1);
    stash_cycles(20);
    stash_quiet("before the back-invalidation frees");
    stash_count("memory reads", stash_reads.size(), 0);

    // The target has nothing to answer, and an answer now is not expected
    stash_ack(slot, 11);
    stash_cycles(3);
    stash_count("error events", stash_errs.size(), 1);
    stash_errs = {};

    bi_release_valid_i = 1'b1;
    bi_release_line_i = line;
    stash_cycles(1);
    stash_cycles(12);
    op = stash_op(PIPE_LOOKUP, slot, 1'b1);
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(4);
    result.prior_state = DIR_I;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_E;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp(RSP_COMP, req, slot);
    stash_count("memory reads", stash_reads.size(), 1);
    if (stash_reads.size() != 0) stash_check(!stash_reads[0].spec, "demand read of the line");
    stash_reads = {};
    stash_offer_pass(line, slot, 4);
    stash_cycles(12);
    stash_quiet("with the offer out");

    stash_answer(slot, 1'b0, 0);
    stash_cycles(6);
    op = stash_op(PIPE_COMPLETE, slot, 1'b1);
    stash_check(op.snp.stash_answered && !op.snp.stash_accept && op.way == way_t'(4),
                "answer pass of the decline");
    stash_pipe(line, stash_result(slot, PIPE_COMPLETE));
    stash_cycles(4);
    stash_count("read cancels", stash_cancels.size(), 2);
    stash_read_done(slot, 1'b0, 1'b1);
    stash_cycles(8);
    stash_count("data sends", stash_sends.size(), 0);
    stash_done(0);
  endtask

  // StashOnceShared on an SC entry with nobody to snoop: the offer pass follows the first pass at
  // once, and an accept gets S and an answer pass that adds the target
  task automatic stash_shared_clean();
    line_t line = make_line(81, 11'h0b2);
    req_info_t req = stash_req(REQ_STASH_ONCE_SHARED, line, 6, 48, 2);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    stash_case = "StashOnceShared SC hit with nobody to snoop, accepted";
    stash_admit(req, slot);
    stash_cycles(6);
    stash_count("memory reads", stash_reads.size(), 1);
    stash_reads = {};
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);

    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(3);
    result.prior_state = DIR_SC;
    result.need_comp_pass = 1'b1;
    result.stash_after_snoops = 1'b1;
    result.stash_grant = ST_S;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp(RSP_COMP, req, slot);
    stash_offer_pass(line, slot, 3);
    stash_read_done(slot, 1'b0, 1'b0);
    stash_cycles(6);
    stash_quiet("with the offer out");

    stash_answer(slot, 1'b1, 8'h2c);
    stash_cycles(6);
    stash_send(slot, 2, 8'h2c, ST_S);
    stash_sent(slot);
    stash_ack(slot, 2);
    stash_cycles(6);
    op = stash_op(PIPE_COMPLETE, slot, 1'b1);
    stash_check(op.snp.stash_answered && op.snp.stash_accept, "answer pass of the accept");
    stash_pipe(line, stash_result(slot, PIPE_COMPLETE));
    stash_cycles(8);
    stash_done(0);
  endtask

  task automatic test_stash();
    running = 1'b0;
    hi_allow = '1;
    lo_allow = '1;
    dat_send_ready_i = 1'b1;
    mem_rd_ready_i = 1'b1;
    mem_wr_ready_i = 1'b1;
    admit_taken_i = '0;
    stash_watch = 1'b1;
    rsp_credit_i = 1'b1;
    repeat (OutCreditMax - 1) @(negedge clk_i);
    stash_cycles(2);
    stash_clear();
    if (only_case == "" || only_case == "once_miss") stash_once_miss();
    if (only_case == "" || only_case == "write_decline") stash_write_decline();
    if (only_case == "" || only_case == "write_partial") stash_write_partial(1'b0);
    if (only_case == "" || only_case == "write_partial_error") stash_write_partial(1'b1);
    if (only_case == "" || only_case == "two_drops") stash_two_drops();
    if (only_case == "" || only_case == "write_hit") stash_write_hit(1'b1);
    if (only_case == "" || only_case == "write_hit_decline") stash_write_hit(1'b0);
    if (only_case == "" || only_case == "shared_hit") stash_shared_hit();
    if (only_case == "" || only_case == "stale_pass") stash_stale_pass();
    if (only_case == "" || only_case == "shared_clean") stash_shared_clean();
    if (only_case == "" || only_case == "busy_sa") stash_busy_sa();
    stash_watch = 1'b0;
  endtask

  // OLD LINE
  // Writes over an old line from memory. Memory data that came with a read error and that no snoop
  // data replaced must never reach memory, so such a write takes the flits' byte enables as strobes.
  // The cases reuse the stash harness with the model switched off.
  function automatic req_info_t plain_req(req_op_e opcode, line_t line, int src, int txn);
    req_info_t req = '0;
    req.opcode = opcode;
    req.src = agent_t'(src);
    req.txn_id = txn_t'(txn);
    req.line = line;
    req.qos = class_t'(1);
    return req;
  endfunction

  function automatic void old_line_write(slot_t slot, line_t line, logic strobed);
    stash_count("memory writes", stash_writes.size(), 1);
    if (stash_writes.size() == 0) return;
    stash_check(stash_writes[0].slot == slot && stash_writes[0].line == line,
                "write of another slot or line");
    stash_check(stash_writes[0].strobed == strobed,
                strobed ? "write without strobes over an old line read with an error" :
                "whole line expected over a good old line");
  endfunction

  // Plain WriteUniquePtl on an SD entry whose owner answers without data. The old line is read
  // after the snoop, and the DBID waits for it.
  task automatic old_line_partial(logic read_error);
    line_t line = make_line(read_error ? 90 : 91, 11'h0c1);
    req_info_t req = plain_req(REQ_WRITE_UNIQUE_PTL, line, 3, 50);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    snp_summary_t summary;
    stash_case = read_error ? "WriteUniquePtl on SD, no snoop data, old line read error" :
        "WriteUniquePtl on SD, no snoop data, old line read";
    stash_admit(req, slot);
    stash_cycles(6);
    stash_count("speculative reads", stash_reads.size(), 0);
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);

    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(2);
    result.prior_state = DIR_SD;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.write_memory = 1'b1;
    result.cancel_spec = 1'b1;
    result.snoop_sent = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_quiet("before the snoop response");

    summary = '0;
    summary.count = 1;
    summary.owner_kept = ST_I;
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot;
    snp_done_summary_i = summary;
    stash_cycles(1);
    stash_cycles(6);
    stash_count("memory reads", stash_reads.size(), 1);
    if (stash_reads.size() != 0)
      stash_check(!stash_reads[0].spec && stash_reads[0].slot == slot, "demand read of the old line");
    stash_reads = {};
    stash_quiet("before the old line is in");

    stash_read_done(slot, read_error, 1'b0);
    stash_cycles(6);
    stash_rsp(RSP_COMP_DBID, req, slot);
    stash_flits(slot, DAT_WRITE_DATA, 3);
    stash_cycles(6);
    old_line_write(slot, line, read_error);
    stash_writes = {};
    stash_write_done(slot);
    stash_cycles(8);
    stash_done(0);
  endtask

  // Old value saved, operand flits, new flit written and the result sent. The result carries err
  // after a read error of the old line. An atomic whose old line failed and that no snoop data
  // replaced writes nothing, any other writes the whole line.
  task automatic atomic_finish(slot_t slot, req_info_t req, line_t line, logic err, logic writes);
    stash_count("atomic commands", stash_atoms.size(), 1);
    stash_atoms = {};
    atom_done_valid_i = 1'b1;
    atom_done_slot_i = slot;
    stash_cycles(1);
    stash_cycles(4);
    stash_rsp(RSP_COMP_DBID, req, slot);
    stash_flits(slot, DAT_ATOMIC_DATA, req.src);
    stash_cycles(2);
    atom_done_valid_i = 1'b1;
    atom_done_slot_i = slot;
    stash_cycles(1);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_ATOMIC_RESULT && stash_sends[0].tgt == req.src &&
                  stash_sends[0].err == err,
                  $sformatf("atomic result err %0b, expected %0b", stash_sends[0].err, err));
    stash_sends = {};
    stash_sent(slot);
    stash_cycles(4);
    if (writes) begin
      old_line_write(slot, line, 1'b0);
      stash_writes = {};
      stash_write_done(slot);
    end else begin
      stash_count("memory writes", stash_writes.size(), 0);
    end
    stash_cycles(8);
  endtask

  // Atomic with its speculative read of the old line coming back with an error. On a miss nothing
  // is written and the result carries err. When the dirty owner of a hit then sends its data, the
  // snoop data replaces the old line, the whole line is written and the result carries no err.
  task automatic old_line_atomic(logic owner_data);
    line_t line = make_line(owner_data ? 93 : 92, 11'h0c2);
    req_info_t req = plain_req(REQ_ATOMIC, line, 4, 51);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    snp_summary_t summary;
    stash_case = owner_data ? "Atomic on UX, read error, then the owner's data" :
        "Atomic miss, old line read error";
    req.atomic_op = ATOMIC_ADD;
    req.offset = '0;
    stash_admit(req, slot);
    stash_cycles(6);
    stash_count("speculative reads", stash_reads.size(), 1);
    stash_reads = {};
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);

    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = owner_data;
    result.way = way_t'(5);
    result.prior_state = owner_data ? DIR_UX : DIR_I;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.write_memory = 1'b1;
    result.snoop_sent = owner_data;
    stash_pipe(line, result);
    stash_read_done(slot, 1'b1, 1'b0);
    stash_cycles(6);

    if (owner_data) begin
      stash_count("atomic commands before the snoop response", stash_atoms.size(), 0);
      stash_flits(slot, DAT_SNP_RESP_DATA, 9);
      summary = '0;
      summary.data_to_home = 1'b1;
      summary.dirty = 1'b1;
      summary.owner_kept = ST_I;
      summary.count = 1;
      snp_done_valid_i = 1'b1;
      snp_done_slot_i = slot;
      snp_done_summary_i = summary;
      stash_cycles(1);
      stash_cycles(6);
    end

    atomic_finish(slot, req, line, !owner_data, owner_data);
    stash_done(0);
  endtask

  // A request whose speculative read is dropped because its line is victimized before the first
  // pass. The read returns with an error before the victim, after it (the cancel came too late)
  // or in the same cycle. The lookup after the back-invalidation reads the line itself, or takes
  // the owner's data, and the error of the dropped read is gone either way.
  task automatic dropped_read(req_op_e opcode, int unsigned when, logic owner_data);
    line_t line = make_line(100 + 10 * int'(opcode == REQ_ATOMIC) + 3 * when + int'(owner_data),
                            11'h0c4);
    req_info_t req = plain_req(opcode, line, 6, 52);
    logic is_atomic = (opcode == REQ_ATOMIC);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    snp_summary_t summary;
    string timing;
    timing = (when == 0) ? "returned before" : (when == 1) ? "returned after" : "returned with";
    stash_case = $sformatf("%s, speculative read %s the victim, then %s", opcode.name(), timing,
                           owner_data ? "the owner's data" : "a miss");
    req.atomic_op = ATOMIC_ADD;
    req.offset = '0;
    stash_admit(req, slot);
    stash_cycles(6);
    stash_count("speculative reads", stash_reads.size(), 1);
    stash_reads = {};
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);
    if (when == 0) begin
      stash_read_done(slot, 1'b1, 1'b0);
      stash_cycles(2);
    end

    // Stale first pass, with the victim query in its cycle
    result = stash_result(slot, PIPE_LOOKUP);
    result.prior_state = DIR_I;
    result.data_src = is_atomic ? DATA_FROM_REQUESTER : DATA_MEMORY;
    result.rsp_op = is_atomic ? RSP_COMP_DBID : RSP_COMP;
    result.write_memory = is_atomic;
    result.grant = is_atomic ? ST_I : ST_E;
    victim_query_valid_i[line_pipe(line)] = 1'b1;
    victim_query_line_i[line_pipe(line)] = line;
    if (when == 2) begin
      mem_rd_done_valid_i = 1'b1;
      mem_rd_done_slot_i = slot;
      mem_rd_done_err_i = 1'b1;
      mem_rd_done_dropped_i = 1'b0;
    end
    stash_pipe(line, result);
    stash_cycles(4);
    stash_count("read cancels", stash_cancels.size(), (when == 1) ? 1 : 0);
    stash_cancels = {};
    if (when == 1) stash_read_done(slot, 1'b1, 1'b0);
    stash_cycles(20);
    stash_quiet("before the back-invalidation frees");
    stash_count("memory reads", stash_reads.size(), 0);
    stash_count("atomic commands", stash_atoms.size(), 0);

    bi_release_valid_i = 1'b1;
    bi_release_line_i = line;
    stash_cycles(1);
    stash_cycles(12);
    op = stash_op(PIPE_LOOKUP, slot, 1'b1);
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = owner_data;
    result.way = way_t'(3);
    result.prior_state = owner_data ? DIR_UX : DIR_I;
    result.data_src = is_atomic ? DATA_FROM_REQUESTER :
        owner_data ? DATA_HOME_AFTER_SNOOP : DATA_MEMORY;
    result.rsp_op = is_atomic ? RSP_COMP_DBID : RSP_COMP;
    result.write_memory = is_atomic;
    result.grant = is_atomic ? ST_I : ST_E;
    result.snoop_sent = owner_data;
    stash_pipe(line, result);
    stash_cycles(6);

    if (owner_data) begin
      stash_count("memory reads before the snoop response", stash_reads.size(), 0);
      stash_flits(slot, DAT_SNP_RESP_DATA, 9);
      summary = '0;
      summary.data_to_home = 1'b1;
      summary.dirty = 1'b1;
      summary.owner_kept = ST_I;
      summary.count = 1;
      snp_done_valid_i = 1'b1;
      snp_done_slot_i = slot;
      snp_done_summary_i = summary;
      stash_cycles(1);
      stash_cycles(6);
      stash_count("memory reads", stash_reads.size(), 0);
    end else begin
      stash_count("memory reads", stash_reads.size(), 1);
      if (stash_reads.size() != 0)
        stash_check(!stash_reads[0].spec && stash_reads[0].slot == slot, "demand read of the line");
      stash_reads = {};
      stash_read_done(slot, 1'b0, 1'b0);
      stash_cycles(6);
    end

    if (is_atomic) begin
      atomic_finish(slot, req, line, 1'b0, 1'b1);
    end else begin
      stash_count("data sends", stash_sends.size(), 1);
      if (stash_sends.size() != 0)
        stash_check(stash_sends[0].opcode == DAT_COMP_DATA && stash_sends[0].tgt == req.src &&
                    !stash_sends[0].err, $sformatf("DAT_COMP_DATA err %0b after the dropped read",
                                                   stash_sends[0].err));
      stash_sends = {};
      stash_sent(slot);
      stash_cycles(4);
      // Snoop data of a read is written with its own byte enables as strobes
      if (owner_data) begin
        old_line_write(slot, line, 1'b1);
        stash_writes = {};
        stash_write_done(slot);
      end
      stash_cycles(8);
    end
    stash_done(0);
  endtask

  task automatic test_old_line();
    running = 1'b0;
    hi_allow = '1;
    lo_allow = '1;
    dat_send_ready_i = 1'b1;
    mem_rd_ready_i = 1'b1;
    mem_wr_ready_i = 1'b1;
    admit_taken_i = '0;
    stash_watch = 1'b1;
    rsp_credit_i = 1'b1;
    repeat (OutCreditMax - 1) @(negedge clk_i);
    stash_cycles(2);
    stash_clear();
    if (only_case == "" || only_case == "partial_error") old_line_partial(1'b1);
    if (only_case == "" || only_case == "partial") old_line_partial(1'b0);
    if (only_case == "" || only_case == "atomic_error") old_line_atomic(1'b0);
    if (only_case == "" || only_case == "atomic_snoop") old_line_atomic(1'b1);
    stash_watch = 1'b0;
  endtask

  task automatic test_dropped_read();
    running = 1'b0;
    hi_allow = '1;
    lo_allow = '1;
    dat_send_ready_i = 1'b1;
    mem_rd_ready_i = 1'b1;
    mem_wr_ready_i = 1'b1;
    admit_taken_i = '0;
    stash_watch = 1'b1;
    rsp_credit_i = 1'b1;
    repeat (OutCreditMax - 1) @(negedge clk_i);
    stash_cycles(2);
    stash_clear();
    for (int when = 0; when < 3; when++) begin
      dropped_read(REQ_READ_SHARED, when, 1'b0);
      dropped_read(REQ_READ_SHARED, when, 1'b1);
      dropped_read(REQ_ATOMIC, when, 1'b0);
      dropped_read(REQ_ATOMIC, when, 1'b1);
    end
    stash_watch = 1'b0;
  endtask

  // LINK
  // Directed cases of the proxy for remote lines, on the stash harness with the model switched off.
  // Each pipe result is the row of the protocol notes for the case (Forwarding to a remote socket's
  // home node), and each expected link message follows from it.
  function automatic req_info_t remote_req(req_op_e opcode, line_t line, int src, int txn, int qos);
    req_info_t req = plain_req(opcode, line, src, txn);
    req.qos = class_t'(qos);
    req.remote = 1'b1;
    return req;
  endfunction

  function automatic void link_clear();
    stash_clear();
    link_reqs = {};
    link_answers = {};
    link_errs = {};
  endfunction

  // The one link request since the last check. The requester's own request, when forwarded, keeps
  // its offset.
  function automatic void link_req_check(slot_t slot, req_op_e opcode, req_info_t req, logic first);
    stash_count("link requests", link_reqs.size(), 1);
    if (link_reqs.size() == 0) return;
    stash_check(link_reqs[0].slot == slot && link_reqs[0].flit.opcode == opcode &&
                paddr_line(link_reqs[0].flit.addr) == req.line &&
                link_reqs[0].flit.addr[LineOffW-1:0] == (opcode == req.opcode ? req.offset : '0) &&
                link_reqs[0].flit.qos == req.qos &&
                link_reqs[0].flit.allow_retry == first && !link_reqs[0].flit.stash,
                $sformatf("link request %s slot %0d qos %0d allow_retry %0b, expected %s slot %0d qos %0d allow_retry %0b",
                          link_reqs[0].flit.opcode.name(), link_reqs[0].slot, link_reqs[0].flit.qos,
                          link_reqs[0].flit.allow_retry, opcode.name(), slot, req.qos, first));
    link_reqs = {};
  endfunction

  function automatic void link_ack_check(slot_t slot, slot_t remote, req_info_t req);
    stash_count("link answers", link_answers.size(), 1);
    if (link_answers.size() == 0) return;
    stash_check(link_answers[0].opcode == RSP_COMP_ACK && link_answers[0].slot == remote &&
                link_answers[0].txn_id == txn_t'(slot) && link_answers[0].qos == req.qos &&
                !link_answers[0].err,
                $sformatf("link answer %s slot %0d txn %0d, expected RSP_COMP_ACK slot %0d txn %0d",
                          link_answers[0].opcode.name(), link_answers[0].slot,
                          link_answers[0].txn_id, remote, slot));
    link_answers = {};
  endfunction

  function automatic void link_quiet(string when);
    stash_quiet(when);
    stash_check(link_reqs.size() == 0 && link_answers.size() == 0 && stash_reads.size() == 0,
                $sformatf("%s: %0d link requests, %0d link answers, %0d memory reads", when,
                          link_reqs.size(), link_answers.size(), stash_reads.size()));
  endfunction

  function automatic void link_done();
    stash_check(link_reqs.size() == 0 && link_answers.size() == 0 && link_errs.size() == 0 &&
                stash_reads.size() == 0 && stash_cancels.size() == 0,
                $sformatf("left over: %0d link requests, %0d link answers, %0d link errors, %0d reads",
                          link_reqs.size(), link_answers.size(), link_errs.size(), stash_reads.size()));
    stash_check(link_expect_o == '0, "a slot still expects a link answer");
    stash_done(0);
    link_clear();
  endfunction

  task automatic link_data(slot_t slot, line_state_e state, slot_t remote, logic err);
    for (int flit = 0; flit < 2; flit++) begin
      link_arrival_valid_i = 1'b1;
      link_arrival_i = '0;
      link_arrival_i.slot = slot;
      link_arrival_i.opcode = DAT_COMP_DATA;
      link_arrival_i.flit_idx = flit[0];
      link_arrival_i.last = (flit == 1);
      link_arrival_i.state = state;
      link_arrival_i.be_any = 1'b1;
      link_arrival_i.err = err && (flit == 0);
      link_arrival_i.remote_slot = remote;
      stash_cycles(1);
    end
  endtask

  task automatic link_rsp(slot_t slot, rsp_op_e opcode, line_state_e state, slot_t remote,
                          logic err);
    link_rsp_valid_i = 1'b1;
    link_rsp_slot_i = slot;
    link_rsp_i = '0;
    link_rsp_i.opcode = opcode;
    link_rsp_i.txn_id = txn_t'(slot);
    link_rsp_i.slot = remote;
    link_rsp_i.state = state;
    link_rsp_i.err = err;
    stash_cycles(1);
  endtask

  task automatic link_grant(int cls, logic bi_retried);
    link_grant_valid_i = 1'b1;
    link_grant_class_i = class_t'(cls);
    bi_link_retried_i = bi_retried;
    stash_cycles(1);
    bi_link_retried_i = 1'b0;
  endtask

  function automatic pipe_result_t link_first_result(slot_t slot, req_op_e opcode, logic hit, int way);
    pipe_result_t result = stash_result(slot, PIPE_LOOKUP);
    result.link_req = 1'b1;
    result.link_op = opcode;
    result.hit = hit;
    result.way = way_t'(way);
    result.prior_state = hit ? DIR_SC : DIR_I;
    return result;
  endfunction

  // The lookup after the answer, which must be the only op since the last check
  function automatic void link_answered_check(slot_t slot, line_state_e grant);
    pipe_op_t op;
    stash_count("pipe ops", stash_ops.size(), 1);
    if (stash_ops.size() == 0) return;
    op = stash_ops[0].op;
    stash_check(op.kind == PIPE_LOOKUP && op.slot == slot && op.link_answered &&
                op.link_grant == grant,
                $sformatf("op %s slot %0d link_answered %0b grant %s, expected the lookup of slot %0d with the answer and %s",
                          op.kind.name(), op.slot, op.link_answered, op.link_grant.name(), slot,
                          grant.name()));
    stash_ops = {};
  endfunction

  // ReadShared in socket I: link ReadShared from the lookup, no memory read at all, the first pass
  // with the link data, and the link CompAck only after the local one
  task automatic link_read_first();
    line_t line = make_line(140, 11'h141);
    req_info_t req = remote_req(REQ_READ_SHARED, line, 3, 21, 2);
    pipe_result_t result;
    pipe_op_t op;
    slot_t slot;
    stash_case = "link first, ReadShared in socket I";
    stash_admit(req, slot);
    stash_cycles(6);
    op = stash_op(PIPE_LOOKUP, slot, 1'b0);
    stash_check(!op.link_answered, "first lookup marked answered");
    link_quiet("after the lookup");
    stash_pipe(line, link_first_result(slot, REQ_READ_SHARED, 1'b0, 0));
    stash_cycles(6);
    link_req_check(slot, REQ_READ_SHARED, req, 1'b1);
    stash_check(link_expect_o[slot], "slot does not expect the link answer");
    link_quiet("while the link answer is awaited");

    link_data(slot, ST_E, slot_t'(33), 1'b0);
    stash_cycles(6);
    stash_check(!link_expect_o[slot], "slot still expects a link answer");
    link_answered_check(slot, ST_E);
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(5);
    result.data_src = DATA_MEMORY;
    result.grant = ST_E;
    result.need_comp_ack = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_send(slot, 3, 21, ST_E);
    stash_sent(slot);
    stash_cycles(6);
    link_quiet("before the local CompAck");
    stash_ack(slot, 3);
    stash_cycles(6);
    link_ack_check(slot, slot_t'(33), req);
    link_done();
  endtask

  // Upgrade in socket S, hit way kept busy, the request retried and resent after a grant of its
  // class, RSP_COMP E, the Upgrade row and the link CompAck after the local one
  task automatic link_upgrade_retry();
    line_t line = make_line(141, 11'h143);
    req_info_t req = remote_req(REQ_UPGRADE, line, 4, 22, 0);
    pipe_result_t result;
    slot_t slot;
    stash_case = "link Upgrade, retried";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    stash_pipe(line, link_first_result(slot, REQ_UPGRADE, 1'b1, 6));
    stash_cycles(4);
    link_req_check(slot, REQ_UPGRADE, req, 1'b1);
    busy_query_set_i[line_pipe(line)] = line_set(line);
    stash_cycles(2);
    stash_check(busy_ways_o[line_pipe(line)][6], "hit way not busy while the link answer is awaited");

    link_retry_valid_i = 1'b1;
    link_retry_slot_i = slot;
    link_retry_class_i = '0;
    stash_cycles(1);
    stash_cycles(4);
    stash_check(!link_expect_o[slot], "retried slot still expects an answer");
    link_grant(1, 1'b0);
    link_grant(0, 1'b1);
    stash_cycles(6);
    link_quiet("after grants that are not the slot's");
    // A class-1 grant finds no retried request of its class, and the class-0 grant is the
    // back-invalidation unit's
    stash_count("link error events", link_errs.size(), 1);
    if (link_errs.size() != 0)
      stash_check(link_errs[0].code == ERR_LINK_UNEXPECTED, "stray grant logged as another event");
    link_errs = {};
    stash_check(busy_ways_o[line_pipe(line)][6], "hit way not busy while the request is retried");
    link_grant(0, 1'b0);
    stash_cycles(6);
    link_req_check(slot, REQ_UPGRADE, req, 1'b0);

    link_rsp(slot, RSP_COMP, ST_E, slot_t'(45), 1'b0);
    stash_cycles(6);
    link_answered_check(slot, ST_E);
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(6);
    result.prior_state = DIR_SC;
    result.grant = ST_E;
    result.need_comp_ack = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp_state(RSP_COMP, req, slot, ST_E, 1'b0);
    link_quiet("before the local CompAck");
    stash_ack(slot, 4);
    stash_cycles(6);
    link_ack_check(slot, slot_t'(45), req);
    link_done();
  endtask

  // An error answer: RSP_COMP with err to the requester, no first pass, no link CompAck
  task automatic link_error_answer();
    line_t line = make_line(142, 11'h145);
    req_info_t req = remote_req(REQ_READ_UNIQUE, line, 5, 23, 3);
    slot_t slot;
    stash_case = "link ReadUnique, error answer";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    stash_pipe(line, link_first_result(slot, REQ_READ_UNIQUE, 1'b1, 2));
    stash_cycles(6);
    link_req_check(slot, REQ_READ_UNIQUE, req, 1'b1);
    link_rsp(slot, RSP_COMP, ST_I, slot_t'(12), 1'b1);
    stash_cycles(8);
    stash_rsp_state(RSP_COMP, req, slot, ST_I, 1'b1);
    // The link unit logs the error answer, so the tracker logs nothing of its own
    stash_count("link error events", link_errs.size(), 0);
    link_errs = {};
    link_done();
  endtask

  // StoreExcl whose Upgrade is answered and whose first pass fails it: no local CompAck follows,
  // so the link CompAck leaves at the first pass
  task automatic link_ack_at_first_pass();
    line_t line = make_line(143, 11'h147);
    req_info_t req = remote_req(REQ_STORE_EXCL, line, 6, 24, 1);
    pipe_result_t result;
    slot_t slot;
    stash_case = "link StoreExcl, failed at the first pass";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    stash_pipe(line, link_first_result(slot, REQ_UPGRADE, 1'b1, 1));
    stash_cycles(6);
    link_req_check(slot, REQ_UPGRADE, req, 1'b1);
    link_rsp(slot, RSP_COMP, ST_E, slot_t'(70), 1'b0);
    stash_cycles(6);
    link_answered_check(slot, ST_E);
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(1);
    result.rsp_op = RSP_EXCL_FAIL;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp_state(RSP_EXCL_FAIL, req, slot, ST_I, 1'b0);
    link_ack_check(slot, slot_t'(70), req);
    link_done();
  endtask

  // StoreExcl whose Upgrade is served as a ReadUnique with M data after a link snoop left the
  // socket I, and whose first pass fails it with no local holder: the granted line is dirty, so the
  // socket eviction is EvictDirty and the line goes to the remote slot with its byte enables
  task automatic link_excl_fail_dirty();
    line_t line = make_line(149, 11'h14f);
    req_info_t req = remote_req(REQ_STORE_EXCL, line, 10, 28, 2);
    pipe_result_t result;
    slot_t slot;
    stash_case = "link StoreExcl granted M, failed at the first pass";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    stash_pipe(line, link_first_result(slot, REQ_UPGRADE, 1'b1, 2));
    stash_cycles(6);
    link_req_check(slot, REQ_UPGRADE, req, 1'b1);
    link_data(slot, ST_M, slot_t'(72), 1'b0);
    stash_cycles(6);
    link_answered_check(slot, ST_M);
    result = stash_result(slot, PIPE_LOOKUP);
    result.rsp_op = RSP_EXCL_FAIL;
    result.socket_evict = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp_state(RSP_EXCL_FAIL, req, slot, ST_I, 1'b0);
    link_ack_check(slot, slot_t'(72), req);
    link_req_check(slot, REQ_EVICT_DIRTY, req, 1'b1);
    link_quiet("while the link answer is awaited");
    link_rsp(slot, RSP_COMP_DBID, ST_I, slot_t'(93), 1'b0);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_EVICT_DATA && stash_sends[0].link &&
                  stash_sends[0].link_slot == slot_t'(93) && stash_sends[0].slot == slot &&
                  !stash_sends[0].no_be, "granted line not sent to the remote slot");
    stash_sends = {};
    stash_cycles(4);
    stash_count("releases", stash_releases, 0);
    stash_sent(slot);
    stash_cycles(6);
    link_done();
  endtask

  // ReadOnce: no CompAck on the link. The answer pass sends the request again when the entry needs
  // it, the earlier data is dropped, and an earlier grant gets its CompAck before the new request.
  task automatic link_read_again();
    line_t line = make_line(144, 11'h149);
    req_info_t req = remote_req(REQ_READ_SHARED, line, 7, 25, 1);
    pipe_result_t result;
    slot_t slot;
    stash_case = "link ReadShared sent again";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    stash_pipe(line, link_first_result(slot, REQ_READ_SHARED, 1'b0, 0));
    stash_cycles(6);
    link_req_check(slot, REQ_READ_SHARED, req, 1'b1);
    link_data(slot, ST_S, slot_t'(9), 1'b0);
    stash_cycles(6);
    link_answered_check(slot, ST_S);
    stash_pipe(line, link_first_result(slot, REQ_READ_ONCE, 1'b1, 3));
    stash_cycles(6);
    link_ack_check(slot, slot_t'(9), req);
    link_req_check(slot, REQ_READ_ONCE, req, 1'b1);
    link_quiet("while the second answer is awaited");

    // Flagged link data is passed on flagged
    link_data(slot, ST_I, slot_t'(11), 1'b1);
    stash_cycles(6);
    link_answered_check(slot, ST_I);
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(3);
    result.data_src = DATA_MEMORY;
    result.grant = ST_S;
    result.need_comp_ack = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_COMP_DATA && stash_sends[0].err &&
                  !stash_sends[0].link && stash_sends[0].tgt == req.src,
                  "flagged link data not passed on flagged to the requester");
    stash_sends = {};
    stash_sent(slot);
    stash_ack(slot, 7);
    stash_cycles(6);
    link_done();
  endtask

  // EvictDirty of a remote line whose socket keeps the line: WriteClean on the link once the
  // requester's data is in, RSP_COMP_DBID, the line to the remote slot, release after it is sent
  task automatic link_write_clean(logic last_holder);
    line_t line = make_line(last_holder ? 146 : 145, 11'h14b);
    req_info_t req = remote_req(REQ_EVICT_DIRTY, line, 8, 26, 2);
    pipe_result_t result;
    slot_t slot;
    stash_case = last_holder ? "EvictDirty of the last holder, link EvictDirty" :
        "EvictDirty, link WriteClean";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(4);
    result.prior_state = DIR_UX;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.write_memory = 1'b1;
    result.strobed_write = 1'b1;
    result.socket_evict = last_holder;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp(RSP_COMP_DBID, req, slot);
    link_quiet("before the requester's data");
    stash_flits(slot, DAT_EVICT_DATA, 8);
    stash_cycles(6);
    link_req_check(slot, last_holder ? REQ_EVICT_DIRTY : REQ_WRITE_CLEAN, req, 1'b1);
    link_quiet("while the link answer is awaited");
    link_rsp(slot, RSP_COMP_DBID, ST_I, slot_t'(90), 1'b0);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_EVICT_DATA && stash_sends[0].link &&
                  stash_sends[0].link_slot == slot_t'(90) && stash_sends[0].slot == slot &&
                  !stash_sends[0].no_be, "write-back data not sent to the remote slot");
    stash_sends = {};
    stash_cycles(4);
    stash_count("releases", stash_releases, 0);
    stash_sent(slot);
    stash_cycles(6);
    link_done();
  endtask

  // EvictClean of the last holder, and an EvictDirty of the last holder whose flits enable no
  // byte: both send EvictClean, answered with RSP_COMP
  task automatic link_evict_clean(logic stale_dirty);
    line_t line = make_line(stale_dirty ? 148 : 147, 11'h14d);
    req_info_t req = remote_req(stale_dirty ? REQ_EVICT_DIRTY : REQ_EVICT_CLEAN, line, 9, 27, 3);
    pipe_result_t result;
    slot_t slot;
    stash_case = stale_dirty ? "EvictDirty without data of the last holder" :
        "EvictClean of the last holder";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(0);
    result.prior_state = DIR_SC;
    result.socket_evict = 1'b1;
    if (stale_dirty) begin
      result.data_src = DATA_FROM_REQUESTER;
      result.rsp_op = RSP_COMP_DBID;
      result.write_memory = 1'b1;
      result.strobed_write = 1'b1;
    end
    stash_pipe(line, result);
    stash_cycles(6);
    if (stale_dirty) begin
      stash_rsp(RSP_COMP_DBID, req, slot);
      link_quiet("before the requester's data");
      for (int flit = 0; flit < 2; flit++) begin
        dat_arrival_valid_i = 1'b1;
        dat_arrival_i = '0;
        dat_arrival_i.slot = slot;
        dat_arrival_i.opcode = DAT_EVICT_DATA;
        dat_arrival_i.src = agent_t'(9);
        dat_arrival_i.flit_idx = flit[0];
        dat_arrival_i.last = (flit == 1);
        stash_cycles(1);
      end
      stash_cycles(6);
    end else begin
      stash_rsp(RSP_COMP, req, slot);
    end
    link_req_check(slot, REQ_EVICT_CLEAN, req, 1'b1);
    stash_cycles(4);
    stash_count("releases", stash_releases, 0);
    link_rsp(slot, RSP_COMP, ST_I, slot_t'(91), 1'b0);
    stash_cycles(6);
    link_done();
  endtask

  // Link snoops. A remote line is one that the map holds, so the cases map the whole address space.
  function automatic fb_snp_flit_t lsnp_flit(snp_op_e opcode, line_t line, int slot, int agent,
                                              int txn);
    fb_snp_flit_t flit = '0;
    flit.opcode = opcode;
    flit.slot = slot_t'(slot);
    flit.line = line;
    flit.fwd_agent = agent_t'(agent);
    flit.fwd_txn_id = txn_t'(txn);
    return flit;
  endfunction

  task automatic lsnp_admit(fb_snp_flit_t flit, output slot_t slot);
    logic taken;
    int unsigned waited = 0;
    do begin
      lsnp_valid_i = 1'b1;
      lsnp_i = flit;
      taken = lsnp_ready_o;
      slot = alloc_slot_o;
      if (taken) stash_check(!free_o, "free_o high in the cycle a link snoop takes the entry");
      stash_cycles(1);
      waited++;
    end while (!taken && waited < 20);
    stash_check(taken, "link snoop not taken");
  endtask

  function automatic void lsnp_map_all(logic enable);
    cfg_i.map = '0;
    cfg_i.map[0].enable = enable;
    cfg_i.map[0].size = '1;
    cfg_i.map[0].limit = map_limit_t'(1) << MapAddrW;
  endfunction

  function automatic void lsnp_answer_check(rsp_op_e opcode, int remote, line_state_e state,
                                            line_state_e fwd_state);
    stash_count("link answers", link_answers.size(), 1);
    if (link_answers.size() == 0) return;
    stash_check(link_answers[0].opcode == opcode && link_answers[0].slot == slot_t'(remote) &&
                link_answers[0].state == state && link_answers[0].fwd_state == fwd_state &&
                !link_answers[0].err,
                $sformatf("link answer %s slot %0d state %s fwd %s, expected %s slot %0d state %s fwd %s",
                          link_answers[0].opcode.name(), link_answers[0].slot,
                          link_answers[0].state.name(), link_answers[0].fwd_state.name(),
                          opcode.name(), remote, state.name(), fwd_state.name()));
    link_answers = {};
  endfunction

  function automatic void lsnp_send_check(int index, slot_t slot, dat_op_e opcode, int tgt, int txn,
                                          line_state_e state, line_state_e fwd_state, int remote);
    if (stash_sends.size() <= index) begin
      stash_check(0, $sformatf("link data %s not sent", opcode.name()));
      return;
    end
    stash_check(stash_sends[index].slot == slot && stash_sends[index].opcode == opcode &&
                stash_sends[index].link && stash_sends[index].link_slot == slot_t'(remote) &&
                stash_sends[index].state == state && stash_sends[index].fwd_state == fwd_state &&
                (opcode != DAT_COMP_DATA || stash_sends[index].tgt == agent_t'(tgt) &&
                 stash_sends[index].txn_id == txn_t'(txn)) && !stash_sends[index].no_be,
                $sformatf("link data %s from slot %0d state %s fwd %s to %0d txn %0d remote slot %0d, expected %s from slot %0d state %s fwd %s to %0d txn %0d remote slot %0d",
                          stash_sends[index].opcode.name(), stash_sends[index].slot,
                          stash_sends[index].state.name(), stash_sends[index].fwd_state.name(),
                          stash_sends[index].tgt, stash_sends[index].txn_id,
                          stash_sends[index].link_slot, opcode.name(), slot, state.name(),
                          fwd_state.name(), tgt, txn, remote));
  endfunction

  function automatic pipe_result_t lsnp_result(slot_t slot, pipe_kind_e kind, logic hit, int way,
                                               logic answer, line_state_e kept);
    pipe_result_t result = stash_result(slot, kind);
    result.hit = hit;
    result.way = way_t'(way);
    result.prior_state = hit ? DIR_UX : DIR_I;
    result.lsnp_answer = answer;
    result.lsnp_kept = kept;
    return result;
  endfunction

  function automatic void lsnp_op_check(slot_t slot, snp_op_e opcode, line_t line, int agent, int txn);
    pipe_op_t op = stash_op(PIPE_LOOKUP, slot, 1'b0);
    stash_check(op.req.link_snoop && op.req.lsnp_op == opcode && op.req.line == line &&
                op.req.src == agent_t'(agent) && op.req.txn_id == txn_t'(txn) && op.req.remote,
                "link snoop lookup carries another request");
  endfunction

  // A snoop that finds nothing is answered RSP_SNP_RESP I and frees with no release pulse. A
  // snoop of a line that the map makes local is answered the same way with no lookup, and logged.
  task automatic lsnp_miss(logic local_line);
    line_t line = make_line(local_line ? 151 : 150, 11'h151);
    slot_t slot;
    stash_case = local_line ? "link snoop of a local line" : "link snoop, miss";
    lsnp_map_all(!local_line);
    lsnp_admit(lsnp_flit(SNP_SHARED, line, 17, 40, 99), slot);
    stash_cycles(6);
    if (!local_line) begin
      lsnp_op_check(slot, SNP_SHARED, line, 40, 99);
      stash_pipe(line, lsnp_result(slot, PIPE_LOOKUP, 1'b0, 0, 1'b1, ST_I));
      stash_cycles(6);
    end else begin
      stash_count("link error events", link_errs.size(), 1);
      if (link_errs.size() != 0)
        stash_check(link_errs[0].code == ERR_LINK_MAP, "local link snoop logged as another event");
      link_errs = {};
    end
    lsnp_answer_check(RSP_SNP_RESP, 17, ST_I, ST_I);
    stash_count("releases", stash_releases, 0);
    stash_releases = 1;
    stash_check(link_expect_o == '0 && u_dut.entry_valid == '0, "link snoop entry not freed");
    link_done();
    lsnp_map_all(1'b1);
  endtask

  // Socket unique, the owner answers with dirty data. SNP_UNIQUE_FWD forwards M to fwd_agent and
  // answers RSP_SNP_RESP_FWDED (I, M). SNP_SHARED answers DAT_SNP_RESP_DATA S.
  task automatic lsnp_with_data(snp_op_e opcode);
    line_t line = make_line(opcode == SNP_SHARED ? 152 : 153, 11'h153);
    line_state_e kept = (opcode == SNP_SHARED) ? ST_S : ST_I;
    pipe_result_t result;
    slot_t slot;
    stash_case = $sformatf("link snoop %s with dirty data", opcode.name());
    lsnp_admit(lsnp_flit(opcode, line, 23, 41, 77), slot);
    stash_cycles(6);
    lsnp_op_check(slot, opcode, line, 41, 77);
    result = lsnp_result(slot, PIPE_LOOKUP, 1'b1, 5, 1'b0, ST_I);
    result.snoop_sent = 1'b1;
    result.need_comp_pass = 1'b1;
    stash_pipe(line, result);
    stash_cycles(4);
    link_quiet("while the local snoop is out");
    stash_flits(slot, DAT_SNP_RESP_DATA, 9);
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot;
    snp_done_summary_i = '0;
    snp_done_summary_i.count = 1;
    snp_done_summary_i.data_to_home = 1'b1;
    snp_done_summary_i.dirty = 1'b1;
    snp_done_summary_i.owner_kept = kept;
    stash_cycles(1);
    stash_cycles(6);
    void'(stash_op(PIPE_COMPLETE, slot, 1'b1));
    stash_pipe(line, lsnp_result(slot, PIPE_COMPLETE, 1'b1, 5, 1'b1, kept));
    stash_cycles(6);
    if (opcode == SNP_UNIQUE_FWD) begin
      stash_count("data sends", stash_sends.size(), 1);
      lsnp_send_check(0, slot, DAT_COMP_DATA, 41, 77, ST_M, ST_I, 23);
      stash_sends = {};
      stash_sent(slot);
      stash_cycles(4);
      lsnp_answer_check(RSP_SNP_RESP_FWDED, 23, ST_I, ST_M);
    end else begin
      stash_count("data sends", stash_sends.size(), 1);
      lsnp_send_check(0, slot, DAT_SNP_RESP_DATA, 0, 0, ST_S, ST_I, 23);
      stash_sends = {};
      stash_sent(slot);
      stash_cycles(4);
    end
    stash_cycles(4);
    stash_check(stash_writes.size() == 0 && link_reqs.size() == 0,
                "the snoop data went to memory or the link besides the answer");
    stash_releases = 1;
    stash_check(u_dut.entry_valid == '0, "link snoop entry not freed");
    link_done();
  endtask

  // A link snoop passes a transaction that waits for its link answer. The transaction's way is
  // given up when the snoop leaves the line with no local holder, and its next lookup follows the
  // snoop.
  task automatic lsnp_pass_link_first();
    line_t line = make_line(154, 11'h155);
    req_info_t req = remote_req(REQ_READ_UNIQUE, line, 2, 31, 1);
    pipe_result_t result;
    slot_t slot;
    slot_t snoop;
    stash_case = "link snoop passes a link-first ReadUnique";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    stash_pipe(line, link_first_result(slot, REQ_READ_UNIQUE, 1'b1, 2));
    stash_cycles(6);
    link_req_check(slot, REQ_READ_UNIQUE, req, 1'b1);

    lsnp_admit(lsnp_flit(SNP_UNIQUE, line, 5, 42, 78), snoop);
    stash_cycles(6);
    lsnp_op_check(snoop, SNP_UNIQUE, line, 42, 78);
    // The link answer arrives while the snoop is in the pipe, and the lookup waits for the snoop
    link_data(slot, ST_E, slot_t'(66), 1'b0);
    stash_cycles(6);
    link_quiet("while the passing snoop decides");
    stash_pipe(line, lsnp_result(snoop, PIPE_LOOKUP, 1'b1, 2, 1'b1, ST_I));
    stash_cycles(8);
    lsnp_answer_check(RSP_SNP_RESP, 5, ST_I, ST_I);
    stash_check(!u_dut.entry[slot].holds_way, "link-first entry kept its way after the snoop wrote it I");
    link_answered_check(slot, ST_E);
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(7);
    result.data_src = DATA_MEMORY;
    result.grant = ST_E;
    result.need_comp_ack = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_send(slot, 2, 31, ST_E);
    stash_sent(slot);
    stash_ack(slot, 2);
    stash_cycles(6);
    link_ack_check(slot, slot_t'(66), req);
    stash_releases = 1;
    link_done();
  endtask

  // A link snoop waits behind a started transaction with local work, and a request admitted
  // after the snoop waits behind the snoop
  task automatic lsnp_wait_behind();
    line_t line = make_line(155, 11'h157);
    req_info_t req = remote_req(REQ_READ_SHARED, line, 3, 32, 2);
    req_info_t later = remote_req(REQ_READ_SHARED, line, 4, 33, 2);
    pipe_result_t result;
    slot_t slot;
    slot_t snoop;
    slot_t behind;
    stash_case = "link snoop behind a started transaction";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(3);
    result.prior_state = DIR_UX;
    result.data_src = DATA_FORWARD;
    result.grant = ST_S;
    result.snoop_sent = 1'b1;
    result.need_comp_pass = 1'b1;
    result.need_comp_ack = 1'b1;
    stash_pipe(line, result);
    lsnp_admit(lsnp_flit(SNP_SHARED, line, 6, 43, 79), snoop);
    stash_cycles(10);
    link_quiet("while the transaction snoops its owner");
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot;
    snp_done_summary_i = '0;
    snp_done_summary_i.count = 1;
    snp_done_summary_i.forwarded = 1'b1;
    snp_done_summary_i.owner_kept = ST_S;
    stash_cycles(6);
    void'(stash_op(PIPE_COMPLETE, slot, 1'b1));
    stash_pipe(line, stash_result(slot, PIPE_COMPLETE));
    stash_cycles(6);
    // The owner forwarded the line, so the home sends the requester nothing
    link_quiet("before the requester's CompAck");
    stash_admit(later, behind);
    stash_check(admit_clear_o == '0, "request behind an open link snoop shown clear");
    stash_cycles(4);
    link_quiet("after a later request of the line");
    stash_ack(slot, 3);
    stash_cycles(8);
    lsnp_op_check(snoop, SNP_SHARED, line, 43, 79);
    stash_pipe(line, lsnp_result(snoop, PIPE_LOOKUP, 1'b1, 3, 1'b1, ST_S));
    stash_cycles(8);
    lsnp_answer_check(RSP_SNP_RESP, 6, ST_S, ST_I);
    void'(stash_op(PIPE_LOOKUP, behind, 1'b0));
    result = stash_result(behind, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(3);
    result.grant = ST_S;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp_state(RSP_COMP, later, behind, ST_S, 1'b0);
    stash_cycles(6);
    stash_releases = 1;
    link_done();
  endtask

  // A link snoop passes its line's own EvictDirty whose link request is out. It answers with the
  // eviction's line from the eviction's slot, and the later DAT_EVICT_DATA carries no byte enable.
  task automatic lsnp_pass_eviction();
    line_t line = make_line(156, 11'h159);
    req_info_t req = remote_req(REQ_EVICT_DIRTY, line, 8, 34, 3);
    pipe_result_t result;
    slot_t slot;
    slot_t snoop;
    stash_case = "link snoop passes an EvictDirty";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(4);
    result.prior_state = DIR_UX;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.write_memory = 1'b1;
    result.strobed_write = 1'b1;
    result.socket_evict = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp(RSP_COMP_DBID, req, slot);
    stash_flits(slot, DAT_EVICT_DATA, 8);
    stash_cycles(6);
    link_req_check(slot, REQ_EVICT_DIRTY, req, 1'b1);

    lsnp_admit(lsnp_flit(SNP_SHARED_FWD, line, 7, 44, 80), snoop);
    stash_cycles(6);
    lsnp_op_check(snoop, SNP_SHARED_FWD, line, 44, 80);
    stash_pipe(line, lsnp_result(snoop, PIPE_LOOKUP, 1'b0, 0, 1'b1, ST_I));
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    lsnp_send_check(0, slot, DAT_COMP_DATA, 44, 80, ST_S, ST_I, 7);
    stash_sends = {};
    stash_sent(slot);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    lsnp_send_check(0, slot, DAT_SNP_RESP_DATA, 0, 0, ST_I, ST_S, 7);
    stash_sends = {};
    stash_sent(slot);
    stash_cycles(6);
    link_rsp(slot, RSP_COMP_DBID, ST_I, slot_t'(92), 1'b0);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_EVICT_DATA && stash_sends[0].link &&
                  stash_sends[0].no_be && stash_sends[0].link_slot == slot_t'(92),
                  "eviction data after the snoop took its line not sent with byte enables clear");
    stash_sends = {};
    stash_sent(slot);
    stash_cycles(6);
    stash_releases = 1;
    link_done();
  endtask

  // A link snoop waits behind a back-invalidation of its line until only the socket eviction is
  // open, then passes it. With EvictDirty it answers from the entry's slot as from EB_M and the
  // line counts as given. With EvictClean it answers RSP_SNP_RESP I and forwards nothing.
  task automatic lsnp_pass_backinv(logic dirty);
    line_t line = make_line(dirty ? 157 : 158, 11'h15b);
    slot_t bi_slot = slot_t'(TrkEntries + 3);
    slot_t snoop;
    stash_case = dirty ? "link snoop passes a back-invalidation's EvictDirty" :
                         "link snoop passes a back-invalidation's EvictClean";
    bi_line_valid_i[3] = 1'b1;
    bi_line_i[3] = line;
    stash_cycles(2);
    lsnp_admit(lsnp_flit(SNP_SHARED_FWD, line, 9, 45, 81), snoop);
    stash_cycles(10);
    stash_count("lookups while the back-invalidation snoops", stash_ops.size(), 0);

    bi_pass_i[3] = 1'b1;
    bi_pass_dirty_i[3] = dirty;
    stash_cycles(6);
    lsnp_op_check(snoop, SNP_SHARED_FWD, line, 45, 81);
    stash_pipe(line, lsnp_result(snoop, PIPE_LOOKUP, 1'b0, 0, 1'b1, ST_I));
    stash_cycles(6);
    if (dirty) begin
      stash_count("data sends", stash_sends.size(), 1);
      lsnp_send_check(0, bi_slot, DAT_COMP_DATA, 45, 81, ST_S, ST_I, 9);
      stash_sends = {};
      stash_sent(bi_slot);
      stash_cycles(6);
      stash_count("data sends", stash_sends.size(), 1);
      lsnp_send_check(0, bi_slot, DAT_SNP_RESP_DATA, 0, 0, ST_I, ST_S, 9);
      stash_sends = {};
      stash_sent(bi_slot);
      stash_cycles(6);
      stash_count("line given notices", bi_givens.size(), 1);
      if (bi_givens.size() != 0)
        stash_check(bi_givens[0] == bi_slot, "line given notice names another slot");
    end else begin
      stash_count("data sends", stash_sends.size(), 0);
      lsnp_answer_check(RSP_SNP_RESP, 9, ST_I, ST_I);
      stash_count("line given notices", bi_givens.size(), 0);
    end
    stash_check(u_dut.entry_valid == '0, "link snoop entry not freed");
    stash_count("releases", stash_releases, 0);
    bi_givens = {};
    bi_pass_i = '0;
    bi_pass_dirty_i = '0;
    bi_line_valid_i = '0;
    bi_line_i = '0;
    stash_releases = 1;
    link_done();
  endtask

  // Forwarded requests. The local part takes the line out of the socket, the socket eviction is
  // answered, and then the requester's own request goes on LREQ with its answers passed through.
  task automatic fwd_write();
    line_t line = make_line(160, 11'h161);
    req_info_t req = remote_req(REQ_WRITE_UNIQUE_FULL, line, 10, 35, 2);
    pipe_result_t result;
    slot_t slot;
    stash_case = "forwarded WriteUniqueFull over a dirty local owner";
    req.offset = 6'h20;
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(2);
    result.prior_state = DIR_UX;
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.write_memory = 1'b1;
    result.snoop_sent = 1'b1;
    result.socket_evict = 1'b1;
    result.link_forward = 1'b1;
    stash_pipe(line, result);
    stash_cycles(4);
    link_quiet("while the local owner is snooped");
    stash_flits(slot, DAT_SNP_RESP_DATA, 11);
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot;
    snp_done_summary_i = '0;
    snp_done_summary_i.count = 1;
    snp_done_summary_i.data_to_home = 1'b1;
    snp_done_summary_i.dirty = 1'b1;
    stash_cycles(1);
    stash_cycles(6);
    link_req_check(slot, REQ_EVICT_DIRTY, req, 1'b1);
    link_quiet("while the socket eviction is open");
    link_rsp(slot, RSP_COMP_DBID, ST_I, slot_t'(93), 1'b0);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_EVICT_DATA && stash_sends[0].link &&
                  stash_sends[0].link_slot == slot_t'(93), "socket eviction data not sent");
    stash_sends = {};
    stash_cycles(4);
    link_quiet("before the eviction data has left");
    stash_sent(slot);
    stash_cycles(6);
    link_req_check(slot, REQ_WRITE_UNIQUE_FULL, req, 1'b1);
    link_rsp(slot, RSP_COMP_DBID, ST_I, slot_t'(94), 1'b0);
    stash_cycles(6);
    stash_rsp(RSP_COMP_DBID, req, slot);
    stash_check(write_expect_o[slot], "write data not expected after the passed DBID");
    stash_flits(slot, DAT_WRITE_DATA, 10);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_WRITE_DATA && stash_sends[0].link &&
                  stash_sends[0].link_slot == slot_t'(94) && stash_sends[0].slot == slot,
                  "write data not passed on to the remote slot");
    stash_sends = {};
    stash_cycles(4);
    stash_count("releases", stash_releases, 0);
    stash_sent(slot);
    stash_cycles(6);
    link_done();
  endtask

  // Write stash of a remote line in socket I. The first pass drops the stash, and the write is
  // forwarded and its data passed on to the remote slot as for the plain write.
  task automatic fwd_write_stash(req_op_e opcode);
    line_t line = make_line(opcode == REQ_WRITE_UNIQUE_FULL ? 163 : 164, 11'h167);
    req_info_t req = remote_req(opcode, line, 8, 40, 2);
    pipe_result_t result;
    slot_t slot;
    stash_case = (opcode == REQ_WRITE_UNIQUE_FULL) ? "forwarded WriteUniqueFull stash, dropped" :
        "forwarded WriteUniquePtl stash, dropped";
    req.stash = 1'b1;
    req.stash_tgt = agent_t'(9);
    req.stash_enabled = 1'b1;
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.write_memory = 1'b1;
    result.strobed_write = 1'b1;
    result.stash_drop = 1'b1;
    result.link_forward = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    link_req_check(slot, opcode, req, 1'b1);
    link_rsp(slot, RSP_COMP_DBID, ST_I, slot_t'(95), 1'b0);
    stash_cycles(6);
    stash_rsp(RSP_COMP_DBID, req, slot);
    rsp_return();
    stash_flits(slot, DAT_WRITE_DATA, 8);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_WRITE_DATA && stash_sends[0].link &&
                  stash_sends[0].link_slot == slot_t'(95) && stash_sends[0].slot == slot,
                  "write data not passed on to the remote slot");
    stash_sends = {};
    stash_cycles(4);
    stash_sent(slot);
    stash_cycles(6);
    link_done();
  endtask

  task automatic fwd_atomic();
    line_t line = make_line(161, 11'h163);
    req_info_t req = remote_req(REQ_ATOMIC, line, 11, 36, 3);
    pipe_result_t result;
    slot_t slot;
    stash_case = "forwarded Atomic in socket I";
    req.offset = 6'h08;
    req.atomic_op = ATOMIC_SMAX;
    req.atomic_dword = 1'b1;
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.data_src = DATA_FROM_REQUESTER;
    result.rsp_op = RSP_COMP_DBID;
    result.write_memory = 1'b1;
    result.link_forward = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_count("link requests", link_reqs.size(), 1);
    if (link_reqs.size() != 0)
      stash_check(link_reqs[0].flit.opcode == REQ_ATOMIC && link_reqs[0].flit.addr == {line, 6'h08} &&
                  link_reqs[0].flit.atomic_op == ATOMIC_SMAX && link_reqs[0].flit.atomic_dword &&
                  link_reqs[0].flit.qos == req.qos && link_reqs[0].flit.allow_retry,
                  "forwarded atomic is not the requester's request");
    link_reqs = {};
    link_quiet("before the link DBID");
    link_rsp(slot, RSP_COMP_DBID, ST_I, slot_t'(95), 1'b0);
    stash_cycles(6);
    stash_rsp(RSP_COMP_DBID, req, slot);
    stash_flits(slot, DAT_ATOMIC_DATA, 11);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_ATOMIC_DATA && stash_sends[0].link &&
                  stash_sends[0].link_slot == slot_t'(95), "operand not passed on to the remote slot");
    stash_sends = {};
    stash_sent(slot);
    stash_cycles(6);
    stash_check(link_expect_o[slot], "atomic result not expected");
    for (int flit = 0; flit < 2; flit++) begin
      link_arrival_valid_i = 1'b1;
      link_arrival_i = '0;
      link_arrival_i.slot = slot;
      link_arrival_i.opcode = DAT_ATOMIC_RESULT;
      link_arrival_i.flit_idx = flit[0];
      link_arrival_i.last = (flit == 1);
      link_arrival_i.remote_slot = slot_t'(95);
      stash_cycles(1);
    end
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_ATOMIC_RESULT && !stash_sends[0].link &&
                  stash_sends[0].tgt == req.src && stash_sends[0].txn_id == req.txn_id &&
                  !stash_sends[0].err, "atomic result not passed back to the requester");
    stash_sends = {};
    stash_sent(slot);
    stash_cycles(6);
    stash_count("atomic commands", stash_atoms.size(), 0);
    link_done();
  endtask

  task automatic fwd_clean_invalid();
    line_t line = make_line(162, 11'h165);
    req_info_t req = remote_req(REQ_CLEAN_INVALID, line, 12, 37, 0);
    pipe_result_t result;
    slot_t slot;
    stash_case = "forwarded CleanInvalid in socket S";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(1);
    result.prior_state = DIR_SC;
    result.snoop_sent = 1'b1;
    result.socket_evict = 1'b1;
    result.link_forward = 1'b1;
    stash_pipe(line, result);
    stash_cycles(4);
    link_quiet("while the sharers are snooped");
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot;
    snp_done_summary_i = '0;
    snp_done_summary_i.count = 2;
    stash_cycles(1);
    stash_cycles(6);
    link_req_check(slot, REQ_EVICT_CLEAN, req, 1'b1);
    link_rsp(slot, RSP_COMP, ST_I, slot_t'(96), 1'b0);
    stash_cycles(6);
    link_req_check(slot, REQ_CLEAN_INVALID, req, 1'b1);
    link_quiet("before the link RSP_COMP");
    link_rsp(slot, RSP_COMP, ST_I, slot_t'(96), 1'b0);
    stash_cycles(6);
    stash_rsp(RSP_COMP, req, slot);
    stash_cycles(4);
    link_done();
  endtask

  // Link snoops of one line are served in the order they came, and a link snoop goes ahead of a
  // chained request that had not started when the snoop came
  task automatic lsnp_order();
    line_t line = make_line(157, 11'h15b);
    req_info_t head = remote_req(REQ_READ_SHARED, line, 5, 38, 1);
    req_info_t chained = remote_req(REQ_READ_SHARED, line, 6, 39, 1);
    pipe_result_t result;
    slot_t head_slot;
    slot_t chained_slot;
    slot_t first;
    slot_t second;
    stash_case = "link snoops in order, ahead of a chained request";
    stash_admit(head, head_slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, head_slot, 1'b0));
    result = stash_result(head_slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(6);
    result.prior_state = DIR_SC;
    result.data_src = DATA_NONE;
    result.grant = ST_S;
    result.need_comp_ack = 1'b1;
    stash_pipe(line, result);
    stash_admit(chained, chained_slot);
    stash_cycles(4);
    stash_rsp_state(RSP_COMP, head, head_slot, ST_S, 1'b0);
    lsnp_admit(lsnp_flit(SNP_CLEAN_SHARED, line, 8, 45, 81), first);
    lsnp_admit(lsnp_flit(SNP_UNIQUE, line, 9, 46, 82), second);
    stash_cycles(6);
    link_quiet("while the head waits for its CompAck");
    stash_ack(head_slot, 5);
    stash_cycles(8);
    stash_count("releases", stash_releases, 1);
    stash_releases = 0;
    lsnp_op_check(first, SNP_CLEAN_SHARED, line, 45, 81);
    stash_cycles(6);
    link_quiet("while the first snoop is in the pipe");
    stash_pipe(line, lsnp_result(first, PIPE_LOOKUP, 1'b1, 6, 1'b1, ST_E));
    stash_cycles(8);
    lsnp_answer_check(RSP_SNP_RESP, 8, ST_E, ST_I);
    lsnp_op_check(second, SNP_UNIQUE, line, 46, 82);
    stash_pipe(line, lsnp_result(second, PIPE_LOOKUP, 1'b1, 6, 1'b1, ST_I));
    stash_cycles(8);
    lsnp_answer_check(RSP_SNP_RESP, 9, ST_I, ST_I);
    void'(stash_op(PIPE_LOOKUP, chained_slot, 1'b0));
    result = stash_result(chained_slot, PIPE_LOOKUP);
    result.rsp_op = RSP_COMP;
    result.rsp_err = 1'b1;
    stash_pipe(line, result);
    stash_cycles(6);
    stash_rsp_state(RSP_COMP, chained, chained_slot, ST_I, 1'b1);
    stash_cycles(4);
    stash_releases = 1;
    link_done();
  endtask

  task automatic test_link();
    running = 1'b0;
    hi_allow = '1;
    lo_allow = '1;
    dat_send_ready_i = 1'b1;
    mem_rd_ready_i = 1'b1;
    mem_wr_ready_i = 1'b1;
    admit_taken_i = '0;
    stash_watch = 1'b1;
    rsp_credit_i = 1'b1;
    repeat (OutCreditMax - 1) @(negedge clk_i);
    stash_cycles(2);
    link_clear();
    if (only_case == "" || only_case == "read_first") link_read_first();
    if (only_case == "" || only_case == "upgrade_retry") link_upgrade_retry();
    if (only_case == "" || only_case == "error_answer") link_error_answer();
    if (only_case == "" || only_case == "ack_first_pass") link_ack_at_first_pass();
    if (only_case == "" || only_case == "excl_fail_dirty") link_excl_fail_dirty();
    if (only_case == "" || only_case == "read_again") link_read_again();
    if (only_case == "" || only_case == "write_clean") link_write_clean(1'b0);
    if (only_case == "" || only_case == "evict_dirty") link_write_clean(1'b1);
    if (only_case == "" || only_case == "evict_clean") link_evict_clean(1'b0);
    if (only_case == "" || only_case == "evict_stale") link_evict_clean(1'b1);
    if (only_case == "" || only_case == "fwd_write") fwd_write();
    if (only_case == "" || only_case == "fwd_write_stash") fwd_write_stash(REQ_WRITE_UNIQUE_FULL);
    if (only_case == "" || only_case == "fwd_ptl_stash") fwd_write_stash(REQ_WRITE_UNIQUE_PTL);
    if (only_case == "" || only_case == "fwd_atomic") fwd_atomic();
    if (only_case == "" || only_case == "fwd_clean_invalid") fwd_clean_invalid();
    lsnp_map_all(1'b1);
    if (only_case == "" || only_case == "lsnp_miss") lsnp_miss(1'b0);
    if (only_case == "" || only_case == "lsnp_local") lsnp_miss(1'b1);
    if (only_case == "" || only_case == "lsnp_unique_fwd") lsnp_with_data(SNP_UNIQUE_FWD);
    if (only_case == "" || only_case == "lsnp_shared") lsnp_with_data(SNP_SHARED);
    if (only_case == "" || only_case == "lsnp_pass_link_first") lsnp_pass_link_first();
    if (only_case == "" || only_case == "lsnp_wait_behind") lsnp_wait_behind();
    if (only_case == "" || only_case == "lsnp_pass_eviction") lsnp_pass_eviction();
    if (only_case == "" || only_case == "lsnp_order") lsnp_order();
    if (only_case == "" || only_case == "lsnp_pass_backinv") lsnp_pass_backinv(1'b1);
    if (only_case == "" || only_case == "lsnp_pass_backinv_clean") lsnp_pass_backinv(1'b0);
    stash_watch = 1'b0;
  endtask

  // CLEANS
  // CleanShared and CleanInvalid end with RSP_COMP only after both W beats of any collected data
  // are accepted (protocol notes, ReadOnce and CleanShared, and CleanInvalid, WriteUniqueFull,
  // WriteUniquePtl and Atomic). For a remote line the write-back data goes on LDAT before the
  // request is forwarded.
  task automatic clean_snoop_done(slot_t slot, logic with_data, line_state_e kept);
    if (with_data) stash_flits(slot, DAT_SNP_RESP_DATA, 4);
    snp_done_valid_i = 1'b1;
    snp_done_slot_i = slot;
    snp_done_summary_i = '0;
    snp_done_summary_i.count = 1;
    snp_done_summary_i.data_to_home = with_data;
    snp_done_summary_i.dirty = with_data;
    snp_done_summary_i.owner_kept = kept;
    stash_cycles(1);
  endtask

  // The write of the collected data waits for WREADY, and RSP_COMP waits for the write to finish
  task automatic clean_local_write(slot_t slot, line_t line, req_info_t req);
    stash_cycles(20);
    stash_quiet("while the memory write is refused");
    mem_wr_ready_i = 1'b1;
    stash_cycles(4);
    stash_count("memory writes", stash_writes.size(), 1);
    if (stash_writes.size() != 0)
      stash_check(stash_writes[0].slot == slot && stash_writes[0].line == line,
                  "write of another slot or line");
    stash_writes = {};
    stash_cycles(20);
    stash_quiet("before both W beats are accepted");
    stash_write_done(slot);
    stash_cycles(6);
    stash_rsp(RSP_COMP, req, slot);
    rsp_return();
  endtask

  // CleanShared on UX. The owner's dirty data comes in before the completion pass.
  task automatic clean_shared_local(logic with_data, logic tag_lost);
    line_t line = make_line(with_data ? (tag_lost ? 182 : 180) : 181, 11'h181);
    req_info_t req = plain_req(REQ_CLEAN_SHARED, line, 1, 60);
    pipe_result_t result;
    slot_t slot;
    stash_case = tag_lost ? "CleanShared miss in a tag-lost set, broadcast data" :
        with_data ? "CleanShared on UX, snoop data" : "CleanShared on UX, no snoop data";
    mem_wr_ready_i = 1'b0;
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = !tag_lost;
    result.way = way_t'(3);
    result.prior_state = tag_lost ? DIR_I : DIR_UX;
    result.tag_lost_set = tag_lost;
    result.snoop_sent = 1'b1;
    result.need_comp_pass = !tag_lost;
    result.write_memory = 1'b1;
    stash_pipe(line, result);
    stash_cycles(4);
    stash_quiet("while the owner is snooped");
    clean_snoop_done(slot, with_data, tag_lost ? ST_I : ST_E);
    stash_cycles(6);
    if (!tag_lost) begin
      void'(stash_op(PIPE_COMPLETE, slot, 1'b1));
      result = stash_result(slot, PIPE_COMPLETE);
      result.hit = 1'b1;
      result.way = way_t'(3);
      result.prior_state = DIR_UX;
      result.write_memory = with_data;
      stash_pipe(line, result);
    end
    if (with_data) begin
      clean_local_write(slot, line, req);
    end else begin
      stash_cycles(6);
      stash_rsp(RSP_COMP, req, slot);
      rsp_return();
    end
    stash_cycles(8);
    mem_wr_ready_i = 1'b1;
    stash_done(0);
  endtask

  // CleanInvalid on UX: RSP_COMP is decided at the first pass and waits for the snoop and then for
  // the write of its data
  task automatic clean_invalid_local(logic with_data);
    line_t line = make_line(with_data ? 183 : 184, 11'h183);
    req_info_t req = plain_req(REQ_CLEAN_INVALID, line, 2, 61);
    pipe_result_t result;
    slot_t slot;
    stash_case = with_data ? "CleanInvalid on UX, snoop data" : "CleanInvalid on UX, no snoop data";
    mem_wr_ready_i = 1'b0;
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(5);
    result.prior_state = DIR_UX;
    result.snoop_sent = 1'b1;
    result.write_memory = 1'b1;
    stash_pipe(line, result);
    stash_cycles(4);
    stash_quiet("while the owner is snooped");
    clean_snoop_done(slot, with_data, ST_I);
    if (with_data) begin
      clean_local_write(slot, line, req);
    end else begin
      stash_cycles(6);
      stash_rsp(RSP_COMP, req, slot);
      rsp_return();
    end
    stash_cycles(8);
    mem_wr_ready_i = 1'b1;
    stash_done(0);
  endtask

  // Forwarded clean of a remote line in socket unique with a dirty local owner. The collected data
  // leaves as the proxy's WriteClean (CleanShared) or as the socket eviction (CleanInvalid), and the
  // request goes on LREQ only once that data has left.
  task automatic clean_forwarded(req_op_e opcode);
    logic invalid = (opcode == REQ_CLEAN_INVALID);
    line_t line = make_line(invalid ? 186 : 185, 11'h185);
    req_info_t req = remote_req(opcode, line, 4, 62, 1);
    pipe_result_t result;
    slot_t slot;
    stash_case = invalid ? "forwarded CleanInvalid, dirty local owner" :
        "forwarded CleanShared, dirty local owner";
    stash_admit(req, slot);
    stash_cycles(6);
    void'(stash_op(PIPE_LOOKUP, slot, 1'b0));
    result = stash_result(slot, PIPE_LOOKUP);
    result.hit = 1'b1;
    result.way = way_t'(6);
    result.prior_state = DIR_UX;
    result.snoop_sent = 1'b1;
    result.need_comp_pass = !invalid;
    result.write_memory = 1'b1;
    result.socket_evict = invalid;
    result.link_forward = 1'b1;
    stash_pipe(line, result);
    stash_cycles(4);
    link_quiet("while the local owner is snooped");
    clean_snoop_done(slot, 1'b1, invalid ? ST_I : ST_E);
    stash_cycles(6);
    if (!invalid) begin
      void'(stash_op(PIPE_COMPLETE, slot, 1'b1));
      result = stash_result(slot, PIPE_COMPLETE);
      result.hit = 1'b1;
      result.way = way_t'(6);
      result.prior_state = DIR_UX;
      result.write_memory = 1'b1;
      stash_pipe(line, result);
      stash_cycles(6);
    end
    link_req_check(slot, invalid ? REQ_EVICT_DIRTY : REQ_WRITE_CLEAN, req, 1'b1);
    link_quiet("while the write-back is open");
    link_rsp(slot, RSP_COMP_DBID, ST_I, slot_t'(70), 1'b0);
    stash_cycles(6);
    stash_count("data sends", stash_sends.size(), 1);
    if (stash_sends.size() != 0)
      stash_check(stash_sends[0].opcode == DAT_EVICT_DATA && stash_sends[0].link &&
                  stash_sends[0].link_slot == slot_t'(70) && !stash_sends[0].no_be,
                  "write-back data not sent to the remote slot");
    stash_sends = {};
    stash_cycles(10);
    link_quiet("before the write-back data has left");
    stash_sent(slot);
    stash_cycles(6);
    link_req_check(slot, opcode, req, 1'b1);
    link_quiet("before the link RSP_COMP");
    link_rsp(slot, RSP_COMP, ST_I, slot_t'(71), 1'b0);
    stash_cycles(6);
    stash_rsp(RSP_COMP, req, slot);
    rsp_return();
    stash_cycles(6);
    link_done();
  endtask

  task automatic test_clean();
    running = 1'b0;
    hi_allow = '1;
    lo_allow = '1;
    dat_send_ready_i = 1'b1;
    mem_rd_ready_i = 1'b1;
    mem_wr_ready_i = 1'b1;
    admit_taken_i = '0;
    stash_watch = 1'b1;
    rsp_credit_i = 1'b1;
    repeat (OutCreditMax - 1) @(negedge clk_i);
    stash_cycles(2);
    link_clear();
    if (only_case == "" || only_case == "shared") clean_shared_local(1'b1, 1'b0);
    if (only_case == "" || only_case == "shared_clean") clean_shared_local(1'b0, 1'b0);
    if (only_case == "" || only_case == "shared_tag_lost") clean_shared_local(1'b1, 1'b1);
    if (only_case == "" || only_case == "invalid") clean_invalid_local(1'b1);
    if (only_case == "" || only_case == "invalid_clean") clean_invalid_local(1'b0);
    if (only_case == "" || only_case == "fwd_shared") clean_forwarded(REQ_CLEAN_SHARED);
    if (only_case == "" || only_case == "fwd_invalid") clean_forwarded(REQ_CLEAN_INVALID);
    stash_watch = 1'b0;
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tracker_basic";
    if (!$value$plusargs("label=%s", label)) label = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("admit_gap=%d", admit_gap)) admit_gap = 0;
    if (!$value$plusargs("only=%s", only_case)) only_case = "";
    verbose = $test$plusargs("verbose");
    skip_unique_eb = $test$plusargs("skip_unique_eb");
    void'($urandom(seed));

    cfg_i = cfg_default();
    admit_valid_i = 1'b0;
    admit_req_i = '0;
    admit_mark_i = '0;
    admit_taken_i = '0;
    bi_line_valid_i = '0;
    bi_line_i = '0;
    bi_release_valid_i = 1'b0;
    bi_release_line_i = '0;
    bi_pass_i = '0;
    bi_pass_dirty_i = '0;
    p5_victim_valid_i = '0;
    p5_victim_line_i = '0;
    victim_query_valid_i = '0;
    victim_query_line_i = '0;
    hi_allow = '0;
    lo_allow = '0;
    pipe_result_valid_i = '0;
    pipe_result_i = '0;
    busy_query_set_i = '0;
    sweep_flag_valid_i = '0;
    sweep_flag_ways_i = '0;
    sweep_passed_valid_i = '0;
    sweep_passed_set_i = '0;
    sweep_busy_i = 1'b0;
    sf_err_i = '0;
    snp_done_valid_i = 1'b0;
    snp_done_slot_i = '0;
    snp_done_summary_i = '0;
    snp_done_stash_txn_i = '0;
    comp_ack_valid_i = 1'b0;
    comp_ack_slot_i = '0;
    comp_ack_src_i = '0;
    dat_arrival_valid_i = 1'b0;
    dat_arrival_i = '0;
    dat_send_ready_i = 1'b0;
    dat_sent_valid_i = 1'b0;
    dat_sent_slot_i = '0;
    mem_rd_ready_i = 1'b0;
    link_req_ready_i = 1'b1;
    link_rsp_valid_i = 1'b0;
    link_rsp_slot_i = '0;
    link_rsp_i = '0;
    link_retry_valid_i = 1'b0;
    link_retry_slot_i = '0;
    link_retry_class_i = '0;
    link_grant_valid_i = 1'b0;
    link_grant_class_i = '0;
    bi_link_retried_i = 1'b0;
    link_arrival_valid_i = 1'b0;
    link_arrival_i = '0;
    lsnp_valid_i = 1'b0;
    lsnp_i = '0;
    link_answer_ready_i = 1'b1;
    mem_rd_done_valid_i = 1'b0;
    mem_rd_done_slot_i = '0;
    mem_rd_done_err_i = 1'b0;
    mem_rd_done_dropped_i = 1'b0;
    mem_wr_ready_i = 1'b0;
    mem_wr_done_valid_i = 1'b0;
    mem_wr_done_slot_i = '0;
    atom_done_valid_i = 1'b0;
    atom_done_slot_i = '0;
    ing_rsp_valid_i = 1'b0;
    ing_rsp_flit_i = '0;
    rsp_credit_i = 1'b0;
    d_bi_release = -1;
    foreach (bis[index]) bis[index] = null;
    for (int p = 0; p < NumPipes; p++) d_result[p] = null;

    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    if (release_valid_o || rsp_valid_o || pipe_lo_valid_o != '0 || pipe_hi_valid_o != '0 ||
        mem_rd_valid_o || mem_wr_valid_o || dat_send_valid_o)
      fail("valid output right after reset");
    if (!free_o) fail("free_o low after reset");
    running = 1'b1;

    case (test_name)
      "tracker_basic": test_basic();
      "tracker_chain": test_chain();
      "tracker_same_cycle_victim": test_same_cycle_victim();
      "tracker_completion": test_completion();
      "tracker_rsp_merge": test_rsp_merge();
      "tracker_sweep_hold": test_sweep_hold();
      "tracker_random": test_random(600);
      "tracker_admit_taken": test_admit_taken();
      "tracker_admit_dropped": test_admit_dropped();
      "tracker_admit_untaken": test_admit_untaken();
      "tracker_stash": test_stash();
      "tracker_old_line": test_old_line();
      "tracker_dropped_read": test_dropped_read();
      "tracker_early": test_early();
      "tracker_early_unlink": test_early_unlink();
      "tracker_write_clean": test_write_clean();
      "tracker_link": test_link();
      "tracker_clean": test_clean();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();
    running = 1'b0;

    $display("%0d transactions, %0d chained, %0d behind a back-invalidation, %0d victim queries, %0d marks, %0d stale results, %0d replays, %0d cancels, %0d RSP flits, %0d busy checks",
             all_txns.size(), seen_chained, seen_hazard, seen_victims, seen_marks, seen_stale,
             seen_replays, seen_cancels, rsp_flits, busy_checks);
    $display("admitted lookups: %0d taken and clear, %0d taken and dropped, %0d clear and not taken, %0d taken flags with no clear verdict",
             seen_taken, seen_dropped, seen_untaken, seen_noise);
    $display("%0d evictions answered early behind a waiting miss", seen_early);
    foreach (repeats[kind]) if (repeats[kind] > 1) $display("%s: %0d times in all", kind, repeats[kind]);
    if (errors == 0) begin
      $display("TEST PASSED: %s", label);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %0d errors, first: %s", label, errors, first_error);
      $fatal(1, "test failed");
    end
  end

  // Cycle watchdog
  always @(posedge clk_i) begin
    if (now > max_cycles) begin
      $display("TEST FAILED: %s: cycle watchdog at %0d cycles, first error: %s", label, now,
               first_error);
      $fatal(1, "cycle watchdog");
    end
  end

  // HANDSHAKE ASSERTIONS
  // An op whose line is picked as a victim in the same cycle may be withdrawn, because its entry must
  // now wait for the back-invalidation instead of looking up.
  logic [NumPipes-1:0] hi_victimized;
  logic [NumPipes-1:0] lo_victimized;

  always_comb begin
    hi_victimized = '0;
    lo_victimized = '0;
    for (int p = 0; p < NumPipes; p++) begin
      for (int q = 0; q < NumPipes; q++) begin
        if (victim_query_valid_i[q] && victim_query_line_i[q] == pipe_hi_op_o[p].req.line)
          hi_victimized[p] = 1'b1;
        if (victim_query_valid_i[q] && victim_query_line_i[q] == pipe_lo_op_o[p].req.line)
          lo_victimized[p] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NumPipes; p++) begin : g_pipe_checks
    a_hi_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pipe_hi_valid_o[p] && !pipe_hi_ready_i[p] && !hi_victimized[p]
        |=> pipe_hi_valid_o[p] && $stable(pipe_hi_op_o[p]))
    else fail($sformatf("pipe %0d hi op dropped or changed before it was taken", p));

    a_lo_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pipe_lo_valid_o[p] && !pipe_lo_ready_i[p] && !lo_victimized[p]
        |=> pipe_lo_valid_o[p] && $stable(pipe_lo_op_o[p]))
    else fail($sformatf("pipe %0d lo op dropped or changed before it was taken", p));
  end

  a_dat_send_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_send_valid_o && !dat_send_ready_i |=> dat_send_valid_o && $stable(dat_send_o))
  else fail("dat_send dropped or changed before it was taken");

  a_mem_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_wr_valid_o && !mem_wr_ready_i |=> mem_wr_valid_o && $stable(mem_wr_o))
  else fail("mem_wr dropped or changed before it was taken");

  a_mem_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rd_valid_o && !mem_rd_ready_i |=> mem_rd_valid_o && $stable(mem_rd_o))
  else fail_kind("rd_hold", "mem_rd dropped or changed before it was taken");

  a_ing_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ing_rsp_valid_i && !ing_rsp_ready_o |=> ing_rsp_valid_i && $stable(ing_rsp_flit_i))
  else fail("testbench dropped an ingress response before it was taken");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({free_o, admit_clear_o, release_valid_o, pipe_hi_valid_o, pipe_lo_valid_o, dat_send_valid_o,
                   mem_rd_valid_o, mem_cancel_valid_o, mem_wr_valid_o, rsp_valid_o, ing_rsp_ready_o,
                   buf_clear_valid_o, atom_cmd_valid_o, idle_o}))
  else fail("a valid output of the tracker is unknown");

endmodule
