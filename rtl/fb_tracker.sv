// Point-of-coherence transaction tracker with per-line chains.
module fb_tracker
  import fb_pkg::*;
  import fb_trk_pkg::*;
#(
  parameter type req_flit_t = fb_req_flit_t,
  parameter type snp_flit_t = fb_snp_flit_t,
  parameter type rsp_flit_t = fb_rsp_flit_t,
  parameter type dat_flit_t = fb_dat_flit_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  fb_cfg_t cfg_i,

  // Admission, taken while free_o is high
  output logic free_o,
  input  logic admit_valid_i,
  input  req_info_t admit_req_i,
  input  admit_mark_t admit_mark_i,  // kept by the entry for release_mark_o
  output slot_t alloc_slot_o,  // slot of the next admitted request
  output logic [NumPipes-1:0] admit_clear_o,  // request admitted in the previous cycle matched nothing
  input  logic [NumPipes-1:0] admit_taken_i,  // its pipe chose the lookup in the admission cycle
  output logic release_valid_o,
  output class_t release_class_o,
  output admit_mark_t release_mark_o,

  // Hazard sources outside the tracker
  input  logic [BiEntries-1:0] bi_line_valid_i,
  input  line_t [BiEntries-1:0] bi_line_i,
  input  logic bi_release_valid_i,
  input  line_t bi_release_line_i,
  input  logic [BiEntries-1:0] bi_pass_i,  // only the socket eviction is open
  input  logic [BiEntries-1:0] bi_pass_dirty_i,
  output logic bi_given_valid_o,  // a link snoop answered with that eviction's line
  output slot_t bi_given_slot_o,
  input  logic [NumPipes-1:0] p5_victim_valid_i,
  input  line_t [NumPipes-1:0] p5_victim_line_i,
  input  logic [NumPipes-1:0] victim_query_valid_i,
  input  line_t [NumPipes-1:0] victim_query_line_i,

  // Pipe issue and results
  output logic [NumPipes-1:0] pipe_hi_valid_o,
  output pipe_op_t [NumPipes-1:0] pipe_hi_op_o,
  input  logic [NumPipes-1:0] pipe_hi_ready_i,
  output logic [NumPipes-1:0] pipe_lo_valid_o,
  output pipe_op_t [NumPipes-1:0] pipe_lo_op_o,
  input  logic [NumPipes-1:0] pipe_lo_ready_i,
  input  logic [NumPipes-1:0] pipe_result_valid_i,
  input  pipe_result_t [NumPipes-1:0] pipe_result_i,
  input  set_t [NumPipes-1:0] busy_query_set_i,  // answered in the next cycle
  output way_mask_t [NumPipes-1:0] busy_ways_o,
  input  logic [NumPipes-1:0] sweep_flag_valid_i,  // sweep found ways with work busy
  input  way_mask_t [NumPipes-1:0] sweep_flag_ways_i,  // in set sweep_passed_set_i
  input  logic [NumPipes-1:0] sweep_passed_valid_i,  // sweep operation for the set passed P4
  input  set_t [NumPipes-1:0] sweep_passed_set_i,
  input  logic sweep_busy_i,  // a sweep is running
  input  err_event_t [NumPipes-1:0] sf_err_i,  // error events of the pipes, a cycle after P4

  // Snoop completion and CompAck
  input  logic snp_done_valid_i,
  input  slot_t snp_done_slot_i,
  input  snp_summary_t snp_done_summary_i,
  input  txn_t snp_done_stash_txn_i,  // the target's id with an accepted offer
  input  logic comp_ack_valid_i,
  input  slot_t comp_ack_slot_i,
  input  agent_t comp_ack_src_i,

  // Data buffer
  input  logic dat_arrival_valid_i,
  input  dat_arrival_t dat_arrival_i,
  output logic dat_send_valid_o,
  output dat_send_t dat_send_o,
  input  logic dat_send_ready_i,
  input  logic dat_sent_valid_i,
  input  slot_t dat_sent_slot_i,
  output logic buf_clear_valid_o,  // slot allocated, clear its byte enables
  output slot_t buf_clear_slot_o,
  output logic [TrkEntries-1:0] write_expect_o,  // RSP_COMP_DBID sent, request data not all in
  output logic [TrkEntries-1:0] evict_expect_o,
  output logic [TrkEntries-1:0] atomic_expect_o,

  // Memory interface
  output logic mem_rd_valid_o,
  output mem_read_t mem_rd_o,
  input  logic mem_rd_ready_i,
  output logic mem_cancel_valid_o,
  output slot_t mem_cancel_slot_o,
  input  logic mem_rd_done_valid_i,
  input  slot_t mem_rd_done_slot_i,
  input  logic mem_rd_done_err_i,
  input  logic mem_rd_done_dropped_i,
  output logic mem_wr_valid_o,
  output mem_write_t mem_wr_o,
  input  logic mem_wr_ready_i,
  input  logic mem_wr_done_valid_i,
  input  slot_t mem_wr_done_slot_i,

  // Far atomics
  output logic atom_cmd_valid_o,
  output slot_t atom_cmd_slot_o,
  output atomic_op_e atom_cmd_op_o,
  output logic atom_cmd_dword_o,
  output logic [LineOffW-1:0] atom_cmd_offset_o,
  input  logic atom_done_valid_i,
  input  slot_t atom_done_slot_i,

  // RSP out, with the ingress responses merged in
  input  logic ing_rsp_valid_i,
  input  rsp_flit_t ing_rsp_flit_i,
  output logic ing_rsp_ready_o,
  output logic rsp_valid_o,
  output rsp_flit_t rsp_flit_o,
  input  logic rsp_credit_i,

  // Link requests to the link unit
  output logic link_req_valid_o,
  input  logic link_req_ready_i,
  output req_flit_t link_req_o,  // src and txn_id filled in by the link unit
  output slot_t link_req_slot_o,
  output logic [TrkEntries-1:0] link_expect_o,  // slots waiting for a link answer

  // Answers of the remote home for tracker slots
  input  logic link_rsp_valid_i,  // RSP_COMP or RSP_COMP_DBID, slot field the remote slot
  input  slot_t link_rsp_slot_i,
  input  rsp_flit_t link_rsp_i,
  input  logic link_retry_valid_i,
  input  slot_t link_retry_slot_i,
  input  class_t link_retry_class_i,
  input  logic link_grant_valid_i,  // RSP_CREDIT_GRANT of a class
  input  class_t link_grant_class_i,
  input  logic bi_link_retried_i,  // the next class-0 grant belongs to fb_backinv

  // LDAT in flits written into tracker slots
  input  logic link_arrival_valid_i,
  input  dat_arrival_t link_arrival_i,

  // Link snoops, head of the link unit's snoop queue
  input  logic lsnp_valid_i,
  input  snp_flit_t lsnp_i,
  output logic lsnp_ready_o,

  // LRSP out: link snoop answers without data and link CompAcks
  output logic link_answer_valid_o,
  output rsp_flit_t link_answer_o,  // src filled in by the link unit
  input  logic link_answer_ready_i,
  output err_event_t link_err_o,

  output agent_mask_t agent_busy_o,  // agent has a transaction in flight
  output logic idle_o,
  output err_event_t err_o,
  output perf_vec_t perf_o
);

  localparam int unsigned N = TrkEntries;
  localparam int unsigned IndexW = $clog2(N);

  typedef trk_mask_t entry_mask_t;
  typedef logic [IndexW-1:0] index_t;

  // Tracker slots sit below the back-invalidation slots, so the top slot bit is dropped in the Small build
  function automatic index_t index_of(slot_t slot);
    slot_t unused_slot;
    unused_slot = slot;
    return index_t'(unused_slot);
  endfunction

  // Slot-addressed reads stay inside the tracker: slots past the last entry read as zero
  function automatic logic slot_bit(entry_mask_t mask, slot_t slot);
    logic bit_value;
    bit_value = 1'b0;
    for (int i = 0; i < N; i++) begin
      bit_value |= mask[i] && (slot == slot_t'(i));
    end
    return bit_value;
  endfunction

  // A StashOnce reads for its target, and a partial write stash for the old line under its bytes
  function automatic logic reads_data(req_op_e opcode, logic stash);
    return opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_READ_EXCL, REQ_ATOMIC,
                          REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE} ||
        stash && (opcode == REQ_WRITE_UNIQUE_PTL);
  endfunction

  function automatic logic slot_hit(logic valid, slot_t slot, slot_t index);
    return valid && (slot == index);
  endfunction

  function automatic slot_t slot_field(slot_t [N-1:0] field, slot_t slot);
    slot_t value;
    value = '0;
    for (int i = 0; i < N; i++) begin
      value |= (slot == slot_t'(i)) ? field[i] : '0;
    end
    return value;
  endfunction

  trk_entry_t [N-1:0] entry;
  trk_want_t [N-1:0] want;
  entry_mask_t entry_valid;
  entry_mask_t entry_tail;
  entry_mask_t entry_first_done;
  entry_mask_t entry_holds;
  entry_mask_t entry_sweep_flag;
  entry_mask_t entry_sweep_hold;
  entry_mask_t entry_pred_wait;
  entry_mask_t entry_miss_wait;
  entry_mask_t entry_early;
  entry_mask_t entry_snp_wait;
  slot_t [N-1:0] entry_pred;
  slot_t [N-1:0] entry_root;
  entry_mask_t entry_rd_out;
  entry_mask_t entry_wr_out;
  entry_mask_t entry_bi_wait;
  entry_mask_t entry_ack_wait;
  entry_mask_t entry_stash_drop;
  entry_mask_t entry_drop_ready;
  entry_mask_t drop_grant_q;
  entry_mask_t sa_hit;
  line_t [N-1:0] entry_line;
  way_t [N-1:0] entry_way;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_valid[i] = entry[i].valid;
      entry_tail[i] = entry[i].tail;
      entry_first_done[i] = entry[i].first_done;
      entry_holds[i] = entry[i].holds_way;
      entry_sweep_flag[i] = entry[i].sweep_flag;
      entry_sweep_hold[i] = entry[i].sweep_hold;
      entry_pred_wait[i] = entry[i].pred_wait;
      entry_miss_wait[i] = entry[i].miss_wait;
      entry_early[i] = entry[i].early;
      entry_snp_wait[i] = entry[i].snp_wait;
      entry_pred[i] = entry[i].pred;
      entry_root[i] = entry[i].root;
      entry_rd_out[i] = entry[i].rd_out;
      entry_wr_out[i] = entry[i].wr_out;
      entry_bi_wait[i] = entry[i].bi_wait;
      entry_ack_wait[i] = entry[i].valid && !entry[i].ack_seen && (entry[i].ack_need ||
          entry[i].stash_phase == STASH_DATA || entry[i].stash_phase == STASH_ACK);
      entry_line[i] = entry[i].req.line;
      entry_way[i] = entry[i].way;
    end
  end

  // ==========================================================================
  // ALLOCATION
  // ==========================================================================

  // The next free entry is chosen a cycle ahead, so the admission cycle only selects between two
  // precomputed candidates. The ingress offers a request without looking at free_o, and the request
  // is taken only while the tracker shows a free entry, which keeps the ingress valid free of a path
  // that comes back out of the tracker.
  slot_t alloc_slot_q;
  logic free_q;
  logic free_out_q;  // free_q without the cycles held for a link snoop, from its own register
  logic lsnp_turn_next;
  logic admit;
  logic alloc_any;  // a request or a link snoop takes the entry
  logic lsnp_turn;  // the cycle is held for a link snoop
  logic lsnp_take;
  entry_mask_t free_mask;
  entry_mask_t free_after_admit;
  entry_mask_t alloc_onehot;
  entry_mask_t alloc_slot_onehot;

  always_comb begin
    free_mask = ~entry_valid;
    free_after_admit = free_mask;
    free_after_admit[index_of(alloc_slot_q)] = 1'b0;
    alloc_slot_onehot = '0;
    alloc_slot_onehot[index_of(alloc_slot_q)] = 1'b1;
    alloc_onehot = alloc_any ? alloc_slot_onehot : '0;
  end

  assign admit = admit_valid_i && free_out_q;
  assign alloc_any = admit || lsnp_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_slot_q <= '0;
      free_q <= 1'b0;
      free_out_q <= 1'b0;
    end else if (alloc_any) begin
      alloc_slot_q <= first_slot(free_after_admit);
      free_q <= |free_after_admit;
      free_out_q <= |free_after_admit && !lsnp_turn_next;
    end else begin
      alloc_slot_q <= first_slot(free_mask);
      free_q <= |free_mask;
      free_out_q <= |free_mask && !lsnp_turn_next;
    end
  end

  assign free_o = free_out_q;
  assign alloc_slot_o = alloc_slot_q;

  // ==========================================================================
  // HAZARD COMPARE
  // ==========================================================================

  entry_mask_t admit_tail;
  entry_mask_t admit_match;
  line_t admit_line;
  entry_mask_t victim_hit;
  entry_mask_t bi_release_hit;
  entry_mask_t sweep_passed_hit;
  entry_mask_t sweep_flag_hit;
  logic admit_bi;
  logic admit_victim;
  entry_mask_t release_onehot;
  slot_t release_slot;
  logic release_any;

  fb_trk_cam u_cam (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .entry_valid_i       (entry_valid),
    .entry_tail_i        (entry_tail),
    .entry_first_done_i  (entry_first_done),
    .entry_holds_i       (entry_holds),
    .entry_line_i        (entry_line),
    .entry_way_i         (entry_way),
    .admit_line_i        (admit_line),
    .bi_line_valid_i     (bi_line_valid_i),
    .bi_line_i           (bi_line_i),
    .p5_victim_valid_i   (p5_victim_valid_i),
    .p5_victim_line_i    (p5_victim_line_i),
    .admit_tail_o        (admit_tail),
    .admit_match_o       (admit_match),
    .admit_bi_o          (admit_bi),
    .admit_victim_o      (admit_victim),
    .victim_query_valid_i(victim_query_valid_i),
    .victim_query_line_i (victim_query_line_i),
    .victim_hit_o        (victim_hit),
    .bi_release_valid_i  (bi_release_valid_i),
    .bi_release_line_i   (bi_release_line_i),
    .bi_release_hit_o    (bi_release_hit),
    .sweep_passed_valid_i(sweep_passed_valid_i),
    .sweep_passed_set_i  (sweep_passed_set_i),
    .sweep_passed_hit_o  (sweep_passed_hit),
    .sweep_flag_valid_i  (sweep_flag_valid_i),
    .sweep_flag_ways_i   (sweep_flag_ways_i),
    .sweep_flag_hit_o    (sweep_flag_hit),
    .busy_query_set_i    (busy_query_set_i),
    .busy_ways_o         (busy_ways_o)
  );

  // A tail that frees in the admission cycle passes its line on as if the new entry had been chained.
  // A tail answered early behind a waiting miss frees from the middle of its chain, so the new
  // entry is chained to the entry ahead of it instead.
  entry_mask_t chain_tail;
  logic chain;
  logic tail_freeing;
  logic mid_tail_freeing;
  slot_t chain_pred;
  logic release_mid;  // the entry freed in this cycle was behind another one
  logic release_tail;
  slot_t release_pred;
  logic admit_sweep_passed;
  logic admit_sweep_hold;
  logic admit_wait_bi;
  logic admit_clear;
  logic admit_lsnp_hit;  // a link snoop of the line is open

  assign chain_tail = admit_tail & ~release_onehot;
  assign tail_freeing = |(admit_tail & release_onehot);
  assign mid_tail_freeing = tail_freeing && release_mid;
  assign chain = |chain_tail || mid_tail_freeing;
  assign chain_pred = onehot_slot(chain_tail) | (mid_tail_freeing ? release_pred : '0);

  always_comb begin
    admit_sweep_passed = 1'b0;
    for (int p = 0; p < NumPipes; p++) begin
      admit_sweep_passed |= sweep_passed_valid_i[p] &&
        sweep_passed_set_i[p] == line_set(admit_req_i.line);
    end
  end

  assign admit_sweep_hold = tail_freeing && !release_mid &&
      slot_bit(entry_sweep_flag | entry_sweep_hold, release_slot) && !admit_sweep_passed &&
      sweep_busy_i;
  assign admit_wait_bi = admit_bi || admit_victim;
  assign admit_clear = !chain && !admit_wait_bi && !admit_sweep_hold && !admit_lsnp_hit;

  // ==========================================================================
  // ADMITTED LOOKUP
  // ==========================================================================

  // The pipe may take the lookup of a request in its admission cycle, before the hazard compare is
  // known, so a clear entry is written as issued and the pipe drops a lookup that is not clear. A
  // clear lookup that the pipe did not take is un-issued in the next cycle and goes to the lo port.
  logic [NumPipes-1:0] admit_clear_q;
  slot_t admit_slot_q;
  logic admit_untaken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_clear_q <= '0;
      admit_slot_q <= '0;
    end else begin
      for (int p = 0; p < NumPipes; p++) begin
        admit_clear_q[p] <= admit && admit_clear && (line_pipe(admit_req_i.line) == 1'(p));
      end
      admit_slot_q <= alloc_slot_q;
    end
  end

  assign admit_clear_o = admit_clear_q;
  assign admit_untaken = |(admit_clear_q & ~admit_taken_i);

  // ==========================================================================
  // SPECULATIVE READ
  // ==========================================================================

  // A speculative read claims the read register of the memory port in its admission cycle, ahead of
  // any demand read, and leaves from that register in the next cycle. The hazard compare only drops
  // the claim, so it ends at the valid flop. A read register still held by the memory interface
  // refuses the claim, and the request then reads on demand after its lookup.
  logic spec_claim;
  logic spec_taken;
  entry_mask_t spec_issue_q;
  entry_mask_t spec_issue;
  logic rd_port_valid;
  logic rd_port_ready;
  mem_read_t rd_port_data;

  // The link has no cancel, so a remote line never reads ahead
  assign spec_claim = admit && cfg_i.speculation_enable && !admit_req_i.remote &&
      reads_data(admit_req_i.opcode, admit_req_i.stash);

  // The entry learns of its read in the cycle after allocation, when the read is offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_issue_q <= '0;
    end else begin
      spec_issue_q <= spec_taken ? alloc_slot_onehot : '0;
    end
  end

  assign spec_issue = spec_issue_q;
  assign rd_port_ready = mem_rd_ready_i;
  assign mem_rd_valid_o = rd_port_valid;
  assign mem_rd_o = rd_port_data;

  // ==========================================================================
  // PIPE ISSUE
  // ==========================================================================

  pipe_op_t [N-1:0] entry_op;
  entry_mask_t [NumPipes-1:0] lo_req;
  entry_mask_t [NumPipes-1:0] hi_req;
  entry_mask_t [NumPipes-1:0] lo_take;
  entry_mask_t [NumPipes-1:0] hi_take;
  logic [NumPipes-1:0] lo_flush;
  logic [NumPipes-1:0] hi_flush;
  logic [NumPipes-1:0] lo_pending;
  logic [NumPipes-1:0] hi_pending;
  pipe_op_t [NumPipes-1:0] lo_held;
  pipe_op_t [NumPipes-1:0] hi_held;
  entry_mask_t flush_mask;
  entry_mask_t lookup_wait;
  entry_mask_t lookup_req;
  entry_mask_t slot_lent;  // slots whose line a link snoop's answer reads
  err_event_t link_unit_err;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_op[i] = '0;
      // The kind stays put while the op waits in an issue register, which selects it after the take
      entry_op[i].kind = !entry[i].first_done ? PIPE_LOOKUP :
          (entry[i].retiring || entry[i].retire_owed && !entry[i].comp_pass && !entry[i].issued) ?
          PIPE_BI_RETIRE : PIPE_COMPLETE;
      entry_op[i].slot = slot_t'(i);
      entry_op[i].req = entry[i].req;
      entry_op[i].way = entry[i].way;
      entry_op[i].snp = entry[i].snp;
      entry_op[i].link_answered = entry[i].link_answered;
      entry_op[i].link_grant = entry[i].link_grant;
    end
  end

  logic [NumPipes-1:0] unused_lo_bypass;
  logic [NumPipes-1:0] unused_lo_bypass_open;
  logic [NumPipes-1:0] unused_hi_bypass;
  logic [NumPipes-1:0] unused_hi_bypass_open;
  entry_mask_t [NumPipes-1:0] lo_winner;
  entry_mask_t [NumPipes-1:0] hi_winner;

  for (genvar p = 0; p < NumPipes; p++) begin : g_issue
    always_comb begin
      // Lookups of a line wait while a link snoop of the line goes, and a link snoop looks up
      // only once it may go
      for (int i = 0; i < N; i++) begin
        lo_req[p][i] = want[i].lookup_lo && (line_pipe(entry[i].req.line) == 1'(p)) &&
            !lookup_wait[i];
        hi_req[p][i] = want[i].pipe_hi && (line_pipe(entry[i].req.line) == 1'(p)) &&
            !(lookup_wait[i] && !entry[i].first_done);
      end
    end

    // A lookup whose line was victimized after it was picked is never offered. The mark is a
    // registered one, which keeps the victim compare out of the arbiter and the port valid. A lookup
    // of the line in the pipe's P5 victim register is still offered in that cycle, because the pipe
    // holds it for the P5 write to the same bank, and the victim query marks its entry in time for
    // the next cycle.
    assign lo_flush[p] = |(lo_winner[p] & entry_bi_wait);
    assign hi_flush[p] = |(hi_winner[p] & entry_bi_wait);
    assign pipe_lo_op_o[p] = lo_held[p];
    assign pipe_hi_op_o[p] = hi_held[p];

    fb_trk_port #(
      .T(pipe_op_t),
      .N(N)
    ) u_lo_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (lo_req[p]),
      .data_i         (entry_op),
      .take_o         (lo_take[p]),
      .bypass_valid_i (1'b0),
      .bypass_onehot_i('0),
      .bypass_open_o  (unused_lo_bypass_open[p]),
      .bypass_taken_o (unused_lo_bypass[p]),
      .bypass_drop_i  (1'b0),
      .flush_i        (lo_flush[p]),
      .pending_o      (lo_pending[p]),
      .winner_o       (lo_winner[p]),
      .valid_o        (pipe_lo_valid_o[p]),
      .data_o         (lo_held[p]),
      .ready_i        (pipe_lo_ready_i[p])
    );

    fb_trk_port #(
      .T(pipe_op_t),
      .N(N)
    ) u_hi_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (hi_req[p]),
      .data_i         (entry_op),
      .take_o         (hi_take[p]),
      .bypass_valid_i (1'b0),
      .bypass_onehot_i('0),
      .bypass_open_o  (unused_hi_bypass_open[p]),
      .bypass_taken_o (unused_hi_bypass[p]),
      .bypass_drop_i  (1'b0),
      .flush_i        (hi_flush[p]),
      .pending_o      (hi_pending[p]),
      .winner_o       (hi_winner[p]),
      .valid_o        (pipe_hi_valid_o[p]),
      .data_o         (hi_held[p]),
      .ready_i        (pipe_hi_ready_i[p])
    );
  end

  always_comb begin
    lookup_req = '0;
    for (int p = 0; p < NumPipes; p++) begin
      lookup_req |= lo_req[p] | hi_req[p];
    end
  end

  always_comb begin
    flush_mask = '0;
    for (int p = 0; p < NumPipes; p++) begin
      if (lo_flush[p]) begin
        flush_mask |= lo_winner[p];
      end
      if (hi_flush[p]) begin
        flush_mask |= hi_winner[p];
      end
    end
    for (int i = 0; i < N; i++) begin
      flush_mask[i] |= slot_hit(admit_untaken, admit_slot_q, slot_t'(i));
    end
  end

  // ==========================================================================
  // MEMORY, DATA AND RESPONSE PORTS
  // ==========================================================================

  entry_mask_t read_take;
  entry_mask_t cancel_take;
  entry_mask_t write_take;
  entry_mask_t data_take;
  entry_mask_t atom_take;
  entry_mask_t rsp_take;
  logic out_busy;
  entry_mask_t entry_atomic;
  logic atom_free;

  // An atomic table entry frees when its result has left. A remote atomic runs at the remote home.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_atomic[i] = entry[i].valid && (entry[i].req.opcode == REQ_ATOMIC) &&
          !entry[i].req.remote;
    end
  end

  assign atom_free = dat_sent_valid_i && slot_bit(entry_atomic, dat_sent_slot_i);

  // A write-back slot whose line a link snoop's answer reads sends nothing of its own meanwhile
  trk_want_t [N-1:0] want_out;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      want_out[i] = want[i];
      want_out[i].data = want[i].data && !slot_lent[i];
    end
  end

  fb_trk_out #(
    .rsp_flit_t(rsp_flit_t)
  ) u_out (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .entry_i           (entry),
    .want_i            (want_out),
    .spec_claim_i      (spec_claim),
    .spec_drop_i       (!admit_clear),
    .spec_onehot_i     (alloc_slot_onehot),
    .spec_taken_o      (spec_taken),
    .rd_port_valid_o   (rd_port_valid),
    .rd_port_o         (rd_port_data),
    .rd_port_ready_i   (rd_port_ready),
    .read_take_o       (read_take),
    .rd_done_valid_i   (mem_rd_done_valid_i),
    .rd_done_slot_i    (mem_rd_done_slot_i),
    .mem_cancel_valid_o(mem_cancel_valid_o),
    .mem_cancel_slot_o (mem_cancel_slot_o),
    .cancel_take_o     (cancel_take),
    .mem_wr_valid_o    (mem_wr_valid_o),
    .mem_wr_o          (mem_wr_o),
    .mem_wr_ready_i    (mem_wr_ready_i),
    .write_take_o      (write_take),
    .dat_send_valid_o  (dat_send_valid_o),
    .dat_send_o        (dat_send_o),
    .dat_send_ready_i  (dat_send_ready_i),
    .data_take_o       (data_take),
    .atom_cmd_valid_o  (atom_cmd_valid_o),
    .atom_cmd_slot_o   (atom_cmd_slot_o),
    .atom_cmd_op_o     (atom_cmd_op_o),
    .atom_cmd_dword_o  (atom_cmd_dword_o),
    .atom_cmd_offset_o (atom_cmd_offset_o),
    .atom_take_o       (atom_take),
    .atom_free_i       (atom_free),
    .ing_rsp_valid_i   (ing_rsp_valid_i),
    .ing_rsp_flit_i    (ing_rsp_flit_i),
    .ing_rsp_ready_o   (ing_rsp_ready_o),
    .rsp_valid_o       (rsp_valid_o),
    .rsp_flit_o        (rsp_flit_o),
    .rsp_credit_i      (rsp_credit_i),
    .rsp_take_o        (rsp_take),
    .busy_o            (out_busy)
  );

  // ==========================================================================
  // LINK
  // ==========================================================================

  entry_mask_t link_take;
  entry_mask_t answer_take;
  entry_mask_t link_retry_hit;
  entry_mask_t link_grant_take;
  entry_mask_t link_rsp_hit;
  entry_mask_t link_arrival_hit;
  logic link_busy;
  rsp_op_e link_rsp_op;
  line_state_e link_rsp_state;
  slot_t link_rsp_remote;
  logic link_rsp_err;

  fb_trk_link #(
    .req_flit_t(req_flit_t),
    .rsp_flit_t(rsp_flit_t)
  ) u_link (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .entry_i             (entry),
    .want_i              (want),
    .link_req_valid_o    (link_req_valid_o),
    .link_req_ready_i    (link_req_ready_i),
    .link_req_o          (link_req_o),
    .link_req_slot_o     (link_req_slot_o),
    .link_take_o         (link_take),
    .link_retry_valid_i  (link_retry_valid_i),
    .link_retry_slot_i   (link_retry_slot_i),
    .link_grant_valid_i  (link_grant_valid_i),
    .link_grant_class_i  (link_grant_class_i),
    .bi_link_retried_i   (bi_link_retried_i),
    .retry_hit_o         (link_retry_hit),
    .grant_take_o        (link_grant_take),
    .link_rsp_valid_i    (link_rsp_valid_i),
    .link_rsp_slot_i     (link_rsp_slot_i),
    .link_rsp_i          (link_rsp_i),
    .rsp_hit_o           (link_rsp_hit),
    .link_arrival_valid_i(link_arrival_valid_i),
    .link_arrival_i      (link_arrival_i),
    .arrival_hit_o       (link_arrival_hit),
    .link_answer_valid_o (link_answer_valid_o),
    .link_answer_o       (link_answer_o),
    .link_answer_ready_i (link_answer_ready_i),
    .answer_take_o       (answer_take),
    .link_err_o          (link_unit_err),
    .busy_o              (link_busy)
  );

  assign link_rsp_op = rsp_op_e'(link_rsp_i.opcode);
  assign link_rsp_state = line_state_e'(link_rsp_i.state);
  assign link_rsp_remote = link_rsp_i.slot;
  assign link_rsp_err = link_rsp_i.err;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      link_expect_o[i] = entry[i].valid && entry[i].link_out;
    end
  end

  // ==========================================================================
  // LINK SNOOPS
  // ==========================================================================

  req_info_t lsnp_req;
  logic lsnp_local;
  slot_t lsnp_remote_slot;
  entry_mask_t lsnp_hold;
  entry_mask_t lsnp_go;
  entry_mask_t lsnp_passed_dirty;
  slot_t [N-1:0] lsnp_passed_slot;
  entry_mask_t lsnp_give;
  entry_mask_t lsnp_given;
  entry_mask_t lsnp_bi_passed;
  entry_mask_t entry_sent;
  entry_mask_t lsnp_drop_way;
  entry_mask_t entry_passable;
  entry_mask_t entry_dirty_open;
  entry_mask_t entry_lend;
  entry_mask_t entry_fwd_clear;
  entry_mask_t fwd_clear_gnt;  // the clear port is free of allocations
  entry_mask_t entry_lsnp;
  err_event_t lsnp_err;
  logic lsnp_busy;
  logic unused_retry_class;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_lsnp[i] = entry[i].valid && entry[i].req.link_snoop;
    end
  end

  fb_trk_lsnp #(
    .snp_flit_t(snp_flit_t)
  ) u_lsnp (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .map_i              (cfg_i.map),
    .lsnp_valid_i       (lsnp_valid_i),
    .lsnp_i             (lsnp_i),
    .lsnp_ready_o       (lsnp_ready_o),
    .free_i             (free_q),
    .turn_o             (lsnp_turn),
    .turn_next_o        (lsnp_turn_next),
    .take_o             (lsnp_take),
    .take_req_o         (lsnp_req),
    .take_local_o       (lsnp_local),
    .take_remote_slot_o (lsnp_remote_slot),
    .alloc_slot_i       (alloc_slot_q),
    .line_match_i       (admit_match),
    .admit_i            (admit),
    .admit_line_i       (admit_req_i.line),
    .admit_hit_o        (admit_lsnp_hit),
    .entry_i            (entry),
    .lookup_req_i       (lookup_req),
    .passable_i         (entry_passable),
    .dirty_open_i       (entry_dirty_open),
    .lend_i             (entry_lend),
    .release_i          (release_onehot),
    .bi_line_valid_i    (bi_line_valid_i),
    .bi_line_i          (bi_line_i),
    .bi_pass_i          (bi_pass_i),
    .bi_pass_dirty_i    (bi_pass_dirty_i),
    .bi_passed_o        (lsnp_bi_passed),
    .bi_given_valid_o   (bi_given_valid_o),
    .bi_given_slot_o    (bi_given_slot_o),
    .hold_o             (lsnp_hold),
    .go_o               (lsnp_go),
    .passed_dirty_o     (lsnp_passed_dirty),
    .passed_slot_o      (lsnp_passed_slot),
    .give_i             (lsnp_give),
    .given_o            (lsnp_given),
    .lent_o             (slot_lent),
    .dat_sent_valid_i   (dat_sent_valid_i),
    .dat_sent_slot_i    (dat_sent_slot_i),
    .sent_o             (entry_sent),
    .result_valid_i     (pipe_result_valid_i),
    .result_i           (pipe_result_i),
    .drop_way_o         (lsnp_drop_way),
    .err_o              (lsnp_err),
    .busy_o             (lsnp_busy)
  );

  assign admit_line = lsnp_turn ? lsnp_i.line : admit_req_i.line;
  assign lookup_wait = lsnp_hold | (entry_lsnp & ~lsnp_go);
  assign unused_retry_class = ^link_retry_class_i;

  // One link event a cycle, the other counted in extra
  always_comb begin
    link_err_o = lsnp_err.valid ? lsnp_err : link_unit_err;
    if (lsnp_err.valid && link_unit_err.valid) begin
      link_err_o.extra = link_unit_err.extra + 1'b1;
    end
  end

  // ==========================================================================
  // RELEASE
  // ==========================================================================

  // The entry to free is chosen a cycle ahead and freed from a register, which keeps the release
  // search out of the admission compare. The chosen entry drops its request with the grant.
  entry_mask_t done_req;
  entry_mask_t release_grant;
  entry_mask_t release_onehot_q;
  logic release_any_q;
  logic release_lsnp_q;  // a link snoop entry frees, with no release pulse
  slot_t release_slot_q;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      done_req[i] = want[i].done;
    end
  end

  fb_trk_arb #(
    .N(N)
  ) u_release_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (done_req),
    .gnt_o    (release_grant),
    .advance_i(|done_req)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_onehot_q <= '0;
      release_any_q <= 1'b0;
      release_lsnp_q <= 1'b0;
      release_slot_q <= '0;
    end else begin
      release_onehot_q <= release_grant;
      release_any_q <= |done_req;
      release_lsnp_q <= |(release_grant & entry_lsnp);
      release_slot_q <= onehot_slot(release_grant);
    end
  end

  assign release_onehot = release_onehot_q;
  assign release_any = release_any_q;
  assign release_slot = release_slot_q;
  assign release_valid_o = release_any_q && !release_lsnp_q;

  always_comb begin
    release_class_o = '0;
    for (int i = 0; i < N; i++) begin
      if (release_onehot_q[i]) begin
        release_class_o = entry[i].req.qos;
      end
    end
  end

  // Admission marks
  // Each entry keeps the marks of the request it admitted, which the ingress counts back. A link
  // snoop takes its entry without marks.
  admit_mark_t [N-1:0] mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (alloc_onehot[i]) begin
          mark_q[i] <= admit ? admit_mark_i : '0;
        end
      end
    end
  end

  always_comb begin
    release_mark_o = '0;
    for (int i = 0; i < N; i++) begin
      if (release_onehot_q[i]) begin
        release_mark_o = mark_q[i];
      end
    end
  end

  // ==========================================================================
  // CHAIN UPKEEP
  // ==========================================================================

  // Only an early answer frees an entry that still waits for the one ahead. Its successor is then
  // pointed at that entry, and the entry ahead becomes the tail again unless a request of the line
  // is chained to it in the same cycle.
  entry_mask_t regain_tail;
  entry_mask_t successor;
  logic head_free;
  slot_t head_next;

  always_comb begin
    release_mid = 1'b0;
    release_tail = 1'b0;
    release_pred = '0;
    for (int i = 0; i < N; i++) begin
      release_mid |= release_onehot[i] && entry[i].pred_wait;
      release_tail |= release_onehot[i] && entry[i].tail;
      release_pred |= release_onehot[i] ? entry[i].pred : '0;
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      regain_tail[i] = release_any && release_mid && release_tail &&
          (release_pred == slot_t'(i)) && !(admit && tail_freeing);
      successor[i] = entry_valid[i] && entry_pred_wait[i] && (entry_pred[i] == release_slot);
    end
  end

  assign head_free = release_any && !release_mid;
  assign head_next = onehot_slot(successor);

  // An entry learns the head of its chain in the cycle after admission, from the entry it was
  // chained to, which keeps the head flags off the admission compare.
  logic inherit_q;
  slot_t inherit_pred_q;
  slot_t inherit_root;
  logic inherit_miss_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inherit_q <= 1'b0;
      inherit_pred_q <= '0;
    end else begin
      inherit_q <= admit && chain;
      inherit_pred_q <= chain_pred;
    end
  end

  assign inherit_root = slot_field(entry_root, inherit_pred_q);
  assign inherit_miss_wait = slot_bit(entry_miss_wait, inherit_pred_q);

  // A first pass that missed outside a tag-lost set and replays for want of a way or a
  // back-invalidation entry, by a head that waits for nothing else
  logic [NumPipes-1:0] root_result_miss;
  slot_t [NumPipes-1:0] root_result_slot;

  always_comb begin
    for (int p = 0; p < NumPipes; p++) begin
      root_result_slot[p] = pipe_result_i[p].slot;
      root_result_miss[p] = (pipe_result_i[p].kind == PIPE_LOOKUP) &&
          (pipe_result_i[p].replay inside {REPLAY_ALL_BUSY, REPLAY_NO_BI}) &&
          (pipe_result_i[p].prior_state == DIR_I) && !pipe_result_i[p].tag_lost_set &&
          !slot_bit(entry_bi_wait | entry_snp_wait, pipe_result_i[p].slot);
    end
  end

  // ==========================================================================
  // ENTRIES
  // ==========================================================================

  localparam int unsigned TickW = $clog2(ReplayWaitCycles);

  logic [TickW-1:0] tick_q;
  logic replay_tick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
    end
  end

  assign replay_tick = (tick_q == '1);

  for (genvar i = 0; i < N; i++) begin : g_entry
    logic result_valid;
    pipe_result_t result;

    always_comb begin
      result_valid = 1'b0;
      result = pipe_result_i[0];
      for (int p = NumPipes - 1; p >= 0; p--) begin
        if (slot_hit(pipe_result_valid_i[p], pipe_result_i[p].slot, slot_t'(i))) begin
          result_valid = 1'b1;
          result = pipe_result_i[p];
        end
      end
    end

    fb_trk_entry u_entry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (alloc_onehot[i]),
      .alloc_req_i        (lsnp_turn ? lsnp_req : admit_req_i),
      .alloc_chain_i      (chain && !lsnp_turn),
      .alloc_pred_i       (chain_pred),
      .alloc_bi_wait_i    (admit_wait_bi),
      .alloc_sweep_hold_i (admit_sweep_hold && !lsnp_turn),
      .alloc_victim_i     (admit_victim),
      .alloc_held_i       (lsnp_turn || admit_lsnp_hit),
      .alloc_local_i      (lsnp_local),
      .alloc_remote_slot_i(lsnp_remote_slot),
      .alloc_root_i       (alloc_slot_q),
      .release_grant_i    (release_grant[i]),
      .release_i          (release_onehot[i]),
      .lost_tail_i        (admit && chain_tail[i]),
      .pred_free_valid_i  (release_any),
      .pred_free_slot_i   (release_slot),
      .pred_free_flagged_i(slot_bit(entry_sweep_flag | entry_sweep_hold, release_slot)),
      .pred_free_mid_i    (release_mid),
      .pred_free_pred_i   (release_pred),
      .regain_tail_i      (regain_tail[i]),
      .inherit_i          (inherit_q && (admit_slot_q == slot_t'(i))),
      .inherit_root_i     (inherit_root),
      .inherit_miss_wait_i(inherit_miss_wait),
      .head_free_i        (head_free),
      .head_free_slot_i   (release_slot),
      .head_next_slot_i   (head_next),
      .root_result_valid_i(pipe_result_valid_i),
      .root_result_slot_i (root_result_slot),
      .root_result_miss_i (root_result_miss),
      .bi_release_i       (bi_release_hit[i] || lsnp_bi_passed[i]),
      .bi_release_any_i   (bi_release_valid_i),
      .replay_tick_i      (replay_tick),
      .victim_hit_i       (victim_hit[i]),
      .sweep_flag_i       (sweep_flag_hit[i]),
      .sweep_passed_i     (sweep_passed_hit[i]),
      .sweep_busy_i       (sweep_busy_i),
      .issue_i            (lo_take[0][i] || lo_take[1][i] || hi_take[0][i] || hi_take[1][i]),
      .flush_i            (flush_mask[i]),
      .result_valid_i     (result_valid),
      .result_i           (result),
      .snp_done_i         (slot_hit(snp_done_valid_i, snp_done_slot_i, slot_t'(i))),
      .snp_summary_i      (snp_done_summary_i),
      .snp_stash_txn_i    (snp_done_stash_txn_i),
      .comp_ack_i         (slot_hit(comp_ack_valid_i, comp_ack_slot_i, slot_t'(i)) && entry_ack_wait[i]),
      .dat_arrival_i      (slot_hit(dat_arrival_valid_i, dat_arrival_i.slot, slot_t'(i))),
      .dat_arrival_info_i (dat_arrival_i),
      .spec_issue_i       (spec_issue[i]),
      .rd_issue_i         (read_take[i]),
      .rd_done_i          (slot_hit(mem_rd_done_valid_i, mem_rd_done_slot_i, slot_t'(i))),
      .rd_dropped_i       (mem_rd_done_dropped_i),
      .rd_err_i           (mem_rd_done_err_i),
      .cancel_issue_i     (cancel_take[i]),
      .wr_issue_i         (write_take[i]),
      .wr_done_i          (slot_hit(mem_wr_done_valid_i, mem_wr_done_slot_i, slot_t'(i))),
      .dat_issue_i        (data_take[i]),
      .dat_sent_i         (entry_sent[i]),
      .rsp_issue_i        (rsp_take[i]),
      .atom_issue_i       (atom_take[i]),
      .atom_done_i        (slot_hit(atom_done_valid_i, atom_done_slot_i, slot_t'(i))),
      .stash_drop_grant_i (drop_grant_q[i]),
      .sa_flag_i          (sa_hit[i]),
      .link_issue_i       (link_take[i]),
      .answer_issue_i     (answer_take[i]),
      .link_rsp_i         (link_rsp_hit[i]),
      .link_rsp_op_i      (link_rsp_op),
      .link_rsp_state_i   (link_rsp_state),
      .link_rsp_remote_i  (link_rsp_remote),
      .link_rsp_err_i     (link_rsp_err),
      .link_retry_i       (link_retry_hit[i]),
      .link_grant_i       (link_grant_take[i]),
      .link_data_i        (link_arrival_hit[i]),
      .link_data_info_i   (link_arrival_i),
      .lsnp_passed_dirty_i(lsnp_passed_dirty[i]),
      .lsnp_passed_slot_i (lsnp_passed_slot[i]),
      .lsnp_given_i       (lsnp_given[i]),
      .lsnp_drop_way_i    (lsnp_drop_way[i]),
      .slot_lent_i        (slot_lent[i]),
      .fwd_clear_gnt_i    (fwd_clear_gnt[i]),
      .passable_o         (entry_passable[i]),
      .dirty_open_o       (entry_dirty_open[i]),
      .lend_o             (entry_lend[i]),
      .give_o             (lsnp_give[i]),
      .fwd_clear_o        (entry_fwd_clear[i]),
      .entry_o            (entry[i]),
      .want_o             (want[i]),
      .stash_drop_ready_o (entry_drop_ready[i]),
      .stash_drop_o       (entry_stash_drop[i])
    );
  end

  // An uncorrectable body error in a way that an entry holds has made the way SA. The pipe reports
  // the set and way a cycle after P4, and the entry sends its line to the broadcast when it is done.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      sa_hit[i] = 1'b0;
      for (int p = 0; p < NumPipes; p++) begin
        sa_hit[i] |= sf_err_i[p].valid && (sf_err_i[p].code == ERR_ECC_BODY_UNCORR) &&
            entry_valid[i] && entry_holds[i] && (line_pipe(entry_line[i]) == 1'(p)) &&
            (line_set(entry_line[i]) == sf_err_i[p].set) && (entry_way[i] == sf_err_i[p].way);
      end
    end
  end

  // One stash dropped after its first pass a cycle, granted from a register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_grant_q <= '0;
    end else begin
      drop_grant_q <= first_onehot(entry_drop_ready & ~drop_grant_q);
    end
  end

  // ==========================================================================
  // STATUS, ERRORS AND EVENTS
  // ==========================================================================

  // The target of a stash is not busy with it: the offline sweep waits for its way instead
  agent_mask_t agent_busy_q;
  logic buf_clear_valid_q;
  slot_t buf_clear_slot_q;
  perf_vec_t perf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_busy_q <= '0;
      buf_clear_valid_q <= 1'b0;
      buf_clear_slot_q <= '0;
      perf_q <= '0;
    end else begin
      agent_busy_q <= '0;
      for (int i = 0; i < N; i++) begin
        if (entry[i].valid && !entry[i].req.link_snoop) begin
          agent_busy_q[entry[i].req.src] <= 1'b1;
        end
      end
      buf_clear_valid_q <= alloc_any || (|fwd_clear_gnt);
      buf_clear_slot_q <= alloc_any ? alloc_slot_q : onehot_slot(fwd_clear_gnt);
      perf_q <= '0;
      perf_q[PERF_STASH_DROP] <= |entry_stash_drop;
    end
  end

  assign perf_o = perf_q;

  assign agent_busy_o = agent_busy_q;
  assign fwd_clear_gnt = alloc_any ? '0 : first_onehot(entry_fwd_clear);
  assign buf_clear_valid_o = buf_clear_valid_q;
  assign buf_clear_slot_o = buf_clear_slot_q;
  assign idle_o = !(|entry_valid) && !(|lo_pending) && !(|hi_pending) && !out_busy && !link_busy &&
      !lsnp_busy;

  // Request data that the data buffer may take, by opcode
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic waits_data;
      waits_data = entry[i].valid && entry[i].dbid_sent && !entry[i].req_data;
      write_expect_o[i] = waits_data && ((entry[i].req.opcode == REQ_WRITE_UNIQUE_FULL) ||
                                         (entry[i].req.opcode == REQ_WRITE_UNIQUE_PTL));
      evict_expect_o[i] = waits_data && ((entry[i].req.opcode == REQ_EVICT_DIRTY) ||
                                         (entry[i].req.opcode == REQ_WRITE_CLEAN));
      atomic_expect_o[i] = waits_data && (entry[i].req.opcode == REQ_ATOMIC);
    end
  end

  // Messages for a slot that does not expect them are logged and otherwise ignored
  logic tracker_slot_ack;
  logic unexpected_ack;
  logic unexpected_read;
  logic unexpected_write;
  err_event_t err_q;

  assign tracker_slot_ack = comp_ack_valid_i && !slot_is_backinv(comp_ack_slot_i);
  assign unexpected_ack = tracker_slot_ack && !slot_bit(entry_ack_wait, comp_ack_slot_i);
  assign unexpected_read = mem_rd_done_valid_i && !slot_is_backinv(mem_rd_done_slot_i) &&
      !slot_bit(entry_rd_out, mem_rd_done_slot_i);
  assign unexpected_write = mem_wr_done_valid_i && !slot_is_backinv(mem_wr_done_slot_i) &&
      !slot_bit(entry_wr_out, mem_wr_done_slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= '0;
      if (unexpected_ack || unexpected_read || unexpected_write) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_UNEXPECTED_MSG;
        err_q.irq <= 1'b1;
        err_q.agent <= unexpected_ack ? comp_ack_src_i : '0;
      end
    end
  end

  assign err_o = err_q;

  // Configuration fields the tracker does not use
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.way_enable, cfg_i.agent_online, cfg_i.migratory_enable,
                        cfg_i.migratory_threshold, cfg_i.class_reserve, cfg_i.sweep_share,
                        cfg_i.stash_enable, cfg_i.link, cfg_i.map};


  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  index_t admitted_index;  // entry admitted in the previous cycle

  assign admitted_index = index_of(admit_slot_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> !entry_valid[index_of(
    alloc_slot_q
  )]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc_onehot));
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_out_q == (free_q && !lsnp_turn));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(admit_tail));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(release_onehot));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(admit_clear_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|admit_clear_q) |-> entry_valid[admitted_index] && entry[admitted_index].issued &&
      !entry_first_done[admitted_index] && admit_clear_q[line_pipe(entry_line[admitted_index])]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sweep_flag_valid_i & ~sweep_passed_valid_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_any |-> !slot_bit(
    entry_rd_out, release_slot
  ) && !slot_bit(
    entry_wr_out, release_slot
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_taken |-> spec_claim && admit_clear);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|spec_issue) |-> $past(
    admit && !chain && !admit_wait_bi
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(spec_issue));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rd_valid_o && !mem_rd_ready_i |=> mem_rd_valid_o && $stable(
    mem_rd_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {admit_valid_i, pipe_result_valid_i, snp_done_valid_i, comp_ack_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {dat_arrival_valid_i, mem_rd_done_valid_i, mem_wr_done_valid_i, dat_sent_valid_i}
  ));

  // Victim marks
  cover_victim_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) victim_hit != '0);
  cover_victim_withdraw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (lo_flush | hi_flush) != '0);

  // Sweep hold
  cover_sweep_hold_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (entry_sweep_hold & ~$past(
    entry_sweep_hold
  )) != '0);
  cover_sweep_hold_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_busy_i && (entry_sweep_hold & sweep_passed_hit) != '0);
  cover_sweep_hold_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !sweep_busy_i && entry_sweep_hold != '0);
  cover_sweep_flag_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_busy_i && (entry_sweep_flag & sweep_passed_hit & ~sweep_flag_hit) != '0);
  cover_sweep_flag_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !sweep_busy_i && entry_sweep_flag != '0);

  // Stash: one late drop a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(entry_stash_drop));

  // Data of a stash transaction goes only to its target
  for (genvar i = 0; i < N; i++) begin : g_stash_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dat_send_valid_o && dat_send_ready_i && dat_send_o.slot == slot_t'(i) && entry[i].req.stash &&
        !dat_send_o.link |-> dat_send_o.tgt == entry[i].req.stash_tgt && dat_send_o.opcode == DAT_COMP_DATA);
  end

  // Chain integrity: a waiting entry sits right behind an older entry of its own line
  for (genvar i = 0; i < N; i++) begin : g_chain_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry[i].valid && entry[i].pred_wait |->
        entry[index_of(
      entry[i].pred
    )].valid && !entry[index_of(
      entry[i].pred
    )].tail && entry[index_of(
      entry[i].pred
    )].req.line == entry[i].req.line);
  end

  // Early answers behind a waiting miss
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(successor));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(regain_tail));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_any && release_mid |-> slot_bit(entry_early, release_slot) && !slot_bit(
    entry_sweep_flag | entry_sweep_hold, release_slot
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_free |-> (successor & entry_miss_wait) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mid_tail_freeing && admit |-> chain_tail == '0);

  for (genvar i = 0; i < N; i++) begin : g_root_check
    logic settled_root;  // past the first cycle after admission

    assign settled_root = !(inherit_q && admitted_index == index_t'(i));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid[i] && !entry_pred_wait[i] |-> entry_root[i] == slot_t'(i));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid[i] && entry_pred_wait[i] && settled_root |->
        entry_valid[index_of(entry_root[i])] && !entry_pred_wait[index_of(entry_root[i])] &&
        entry_line[index_of(entry_root[i])] == entry_line[i]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid[i] && entry_pred_wait[i] && entry_miss_wait[i] |->
        !entry_first_done[index_of(entry_root[i])]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid[i] && entry_early[i] |-> !entry_holds[i] && !entry[i].issued &&
        !entry[i].first_done);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (lo_take[0][i] || lo_take[1][i] || hi_take[0][i] || hi_take[1][i]) |-> !entry_early[i]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_take[i] && entry_early[i] |-> entry[i].rsp_op == RSP_COMP && !entry[i].rsp_err &&
        entry[i].grant == ST_I);
  end

  cover_early_answer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (entry_early & ~$past(entry_early)) != '0);
  cover_unlink_middle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_any && release_mid && !release_tail);
  cover_unlink_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_any && release_mid && release_tail);
  cover_unlink_admit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admit && mid_tail_freeing);

endmodule
