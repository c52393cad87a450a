// Snoop-filter lookup pipe, P0 to P7, for the sets of one parity.
module fb_sf_pipe
  import fb_pkg::*;
#(
  parameter int unsigned PipeIndex = 0
) (
  input logic clk_i,
  input logic rst_ni,
  input fb_cfg_t cfg_i,
  input way_mask_t way_live_i,  // enabled, or disabled and not yet drained
  input way_mask_t way_alloc_i,  // enabled and initialized
  output logic init_done_o,  // open for operations

  // Operations in, highest priority first
  input logic hi_valid_i,
  input pipe_op_t hi_op_i,
  output logic hi_ready_o,
  input logic sweep_valid_i,
  input pipe_op_t sweep_op_i,
  output logic sweep_ready_o,
  input logic lo_valid_i,
  input pipe_op_t lo_op_i,
  output logic lo_ready_o,

  // Admitted request, offered in its admission cycle only
  input logic admit_valid_i,
  input req_info_t admit_req_i,
  input logic admit_free_i,  // the tracker has an entry for it
  input slot_t admit_slot_i,  // the entry it takes
  output logic admit_taken_o,  // its lookup was chosen at P0 in the last cycle
  input logic admit_clear_i,  // the request admitted in the last cycle may look up

  // Results to the tracker
  output logic result_valid_o,
  output pipe_result_t result_o,
  output set_t busy_query_set_o,  // P1 set, answered at P2
  input way_mask_t busy_ways_i,
  output logic victim_query_valid_o,  // P5 back-invalidation line for the tracker compare
  output line_t victim_query_line_o,
  output logic p5_victim_valid_o,  // the same line for the admission compare
  output line_t p5_victim_line_o,
  output logic sweep_flag_valid_o,
  output way_mask_t sweep_flag_ways_o,  // busy ways with sweep work, in set sweep_passed_set_o
  output logic sweep_passed_valid_o,
  output set_t sweep_passed_set_o,

  // Snoop jobs and back-invalidations
  output logic snoop_job_valid_o,
  output snoop_job_t snoop_job_o,
  input logic [BiW:0] bi_free_count_i,  // free back-invalidation entries
  input logic peer_bi_valid_i,  // the other pipe hands over a request in this cycle
  output logic bi_req_valid_o,  // P5
  output backinv_req_t bi_req_o,
  input logic [BiEntries-1:0] bi_line_valid_i,  // lines under back-invalidation
  input line_t [BiEntries-1:0] bi_line_i,

  // Sweep progress to the sweep engine
  output logic sweep_result_valid_o,
  output set_t sweep_result_set_o,
  output way_mask_t sweep_result_done_ways_o,  // ways handled in this set so far
  output logic sweep_result_complete_o,  // nothing left in the set

  // Exclusive monitors
  output logic mon_query_valid_o,  // P2
  output agent_t mon_query_agent_o,
  output line_t mon_query_line_o,
  input logic mon_armed_i,  // next cycle, at P3
  output logic mon_update_valid_o,  // P4
  output mon_update_t mon_update_o,
  input logic peer_mon_update_valid_i,  // P4 update of the other pipe
  input mon_update_t peer_mon_update_i,

  output err_event_t err_o,
  output perf_vec_t perf_o,
  output logic [WayW:0] ecc_corrected_o  // ways corrected by the op that left P4
);

  localparam int unsigned PeerLeastFree = 2 - PipeIndex;  // fewest free entries the peer sends on

  typedef logic [BankW-1:0] bank_t;
  typedef dir_entry_t [SfWays-1:0] set_entries_t;

  function automatic logic is_tracker_op(pipe_kind_e kind);
    return (kind == PIPE_LOOKUP) || (kind == PIPE_COMPLETE) || (kind == PIPE_BI_RETIRE);
  endfunction

  // ==========================================================================
  // STAGE SIGNALS
  // ==========================================================================

  // P0
  logic init_done;
  logic p0_valid;
  logic p0_admit;  // from the admitted request
  pipe_op_t p0_op;
  set_t p0_set;
  logic [BanksPerPipe-1:0] p0_read_banks;
  logic [BanksPerPipe-1:0][BankRowW-1:0] p0_read_rows;

  // PA
  logic pa_valid_q;
  logic pa_admit_q;
  pipe_op_t pa_op_q;
  set_t pa_set_q;
  way_mask_t pa_read_q;
  logic pa_valid;  // after the admission verdict

  // P1
  logic p1_valid_q;
  pipe_op_t p1_op_q;
  set_t p1_set_q;
  way_mask_t p1_read_q;

  // P2
  logic p2_valid_q;
  pipe_op_t p2_op_q;
  set_t p2_set_q;
  way_mask_t p2_read_q;

  // P3
  logic p3_valid_q;
  pipe_op_t p3_op_q;
  set_t p3_set_q;
  set_entries_t p3_entries_q;
  plru_t p3_plru_q;
  logic p3_tag_lost_q;
  logic p3_plru_fix_q;
  way_mask_t p3_fix_q;
  way_mask_t p3_corrected_q;
  way_mask_t p3_tag_err_q;
  way_mask_t p3_body_err_q;
  way_mask_t p3_live_q;
  way_mask_t p3_alloc_q;
  way_mask_t p3_busy_q;
  way_mask_t p3_held_q;  // touched by an older operation on the set
  logic p3_lost_q;  // line back-invalidated by an older operation
  way_mask_t p3_hit;
  way_mask_t p3_invalid;
  way_mask_t p3_unique;
  way_mask_t p3_other;

  // P4
  logic p4_valid_q;
  pipe_op_t p4_op_q;
  set_t p4_set_q;
  set_entries_t p4_entries_q;
  plru_t p4_plru_q;
  logic p4_tag_lost_q;
  logic p4_plru_fix_q;
  way_mask_t p4_fix_q;
  way_mask_t p4_corrected_q;
  way_mask_t p4_tag_err_q;
  way_mask_t p4_body_err_q;
  way_mask_t p4_live_q;
  way_mask_t p4_hit_q;
  logic p4_armed_q;  // requester's monitor armed on the line
  way_mask_t p4_invalid_q;  // victim candidates
  way_mask_t p4_unique_q;
  way_mask_t p4_other_q;
  way_mask_t p4_blocked_q;
  logic p4_lost_q;
  logic [BiW:0] p4_bi_free_q;  // free count read at P3
  logic p4_peer_bi_q;  // peer request sent while this op was in P3
  logic p4_peer_may_q;  // peer may send while this op is in P4
  logic [BiW:0] bi_free_last_q;  // free count of the cycle before
  logic p4_mig_enable_q;
  logic [1:0] p4_mig_threshold_q;
  set_entries_t p4_entries;  // end-of-cycle result
  plru_t p4_plru;
  logic p4_tag_lost;
  way_mask_t p4_change;
  way_mask_t p4_write;
  way_mask_t p4_touch;
  logic p4_plru_write;
  logic p4_bi_valid;
  tag_t p4_bi_tag;
  logic p4_bi_ok;
  logic [BiW+1:0] bi_needed;

  // P5
  logic p5_valid_q;
  set_t p5_set_q;
  set_entries_t p5_entries_q;
  plru_t p5_plru_q;
  logic p5_tag_lost_q;
  way_mask_t p5_write_q;
  way_mask_t p5_touch_q;
  logic p5_plru_write_q;
  logic p5_bi_valid;
  line_t p5_bi_line;
  logic p5_write;
  bank_t p5_bank;

  // P6 macro write
  logic p6_valid_q;
  set_t p6_set_q;
  set_entries_t p6_entries_q;
  plru_t p6_plru_q;
  logic p6_tag_lost_q;
  way_mask_t p6_touch_q;
  logic p6_bi_valid_q;
  tag_t p6_bi_tag_q;

  // P7 write history
  logic p7_valid_q;
  set_t p7_set_q;
  set_entries_t p7_entries_q;
  plru_t p7_plru_q;
  logic p7_tag_lost_q;

  // ==========================================================================
  // P0 ARBITRATION
  // ==========================================================================

  logic admit_ok;
  logic admit_candidate;
  pipe_op_t admit_op;

  // The request, the free flag and the slot leave registers of their units and come early. The
  // valid comes late, and the choice takes it last.
  assign admit_ok = admit_free_i && (line_pipe(admit_req_i.line) == PipeIndex[0]);
  assign admit_candidate = admit_valid_i && admit_ok;

  // The lookup that the tracker would issue for the new entry
  always_comb begin
    admit_op      = '0;
    admit_op.kind = PIPE_LOOKUP;
    admit_op.slot = admit_slot_i;
    admit_op.req  = admit_req_i;
  end

  fb_sf_arb u_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sweep_share_i(cfg_i.sweep_share),
    .open_i       (init_done),
    .bank_write_i (p5_write),
    .bank_i       (p5_bank),
    .hi_valid_i   (hi_valid_i),
    .hi_op_i      (hi_op_i),
    .hi_ready_o   (hi_ready_o),
    .sweep_valid_i(sweep_valid_i),
    .sweep_op_i   (sweep_op_i),
    .sweep_ready_o(sweep_ready_o),
    .lo_valid_i   (lo_valid_i),
    .lo_op_i      (lo_op_i),
    .lo_ready_o   (lo_ready_o),
    .admit_valid_i(admit_valid_i),
    .admit_ok_i   (admit_ok),
    .admit_op_i   (admit_op),
    .valid_o      (p0_valid),
    .op_o         (p0_op),
    .admit_o      (p0_admit),
    .read_banks_o (p0_read_banks),
    .read_rows_o  (p0_read_rows)
  );

  assign p0_set = line_set(p0_op.req.line);

  // ==========================================================================
  // SF ARRAY, PA, P1 AND P2
  // ==========================================================================

  way_mask_t p2_live;
  set_entries_t p2_entries;
  way_mask_t p2_fix;
  way_mask_t p2_corrected;
  way_mask_t p2_tag_err;
  way_mask_t p2_body_err;
  plru_t p2_plru;
  logic p2_tag_lost;
  logic p2_plru_fix;

  fb_sf_array u_array (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .open_o         (init_done),
    .read_banks_i   (p0_read_banks),
    .read_rows_i    (p0_read_rows),
    .read_ways_i    (way_live_i),
    .live_i         (p2_live),
    .entries_o      (p2_entries),
    .fix_o          (p2_fix),
    .corrected_o    (p2_corrected),
    .tag_err_o      (p2_tag_err),
    .body_err_o     (p2_body_err),
    .plru_o         (p2_plru),
    .tag_lost_o     (p2_tag_lost),
    .plru_fix_o     (p2_plru_fix),
    .write_valid_i  (p5_write),
    .write_set_i    (p5_set_q),
    .write_ways_i   (p5_write_q),
    .write_entries_i(p5_entries_q),
    .write_plru_i   (p5_plru_write_q),
    .plru_i         (p5_plru_q),
    .tag_lost_i     (p5_tag_lost_q)
  );

  assign init_done_o = init_done;

  // An admitted lookup that the tracker does not call clear is dropped in PA, before
  // anything acts on it. Its read is wasted.
  assign pa_valid = pa_valid_q && (!pa_admit_q || admit_clear_i);
  assign admit_taken_o = pa_admit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pa_valid_q <= 1'b0;
      pa_admit_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      pa_read_q  <= '0;
      p1_read_q  <= '0;
      p2_read_q  <= '0;
    end else begin
      pa_valid_q <= p0_valid;
      pa_admit_q <= p0_admit;
      p1_valid_q <= pa_valid;
      p2_valid_q <= p1_valid_q;
      pa_read_q  <= p0_valid ? way_live_i : '0;
      p1_read_q  <= pa_valid ? pa_read_q : '0;
      p2_read_q  <= p1_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pa_op_q  <= p0_op;
    pa_set_q <= p0_set;
    p1_op_q  <= pa_op_q;
    p1_set_q <= pa_set_q;
    p2_op_q  <= p1_op_q;
    p2_set_q <= p1_set_q;
  end

  // A way is checked only if it is live now and was read at P0.
  assign p2_live = way_live_i & p2_read_q;

  assign busy_query_set_o = p1_set_q;

  assign mon_query_valid_o = p2_valid_q && (p2_op_q.kind == PIPE_LOOKUP) &&
                             (p2_op_q.req.opcode == REQ_STORE_EXCL);
  assign mon_query_agent_o = p2_op_q.req.src;
  assign mon_query_line_o = p2_op_q.req.line;

  // ==========================================================================
  // P3 ENTRY BYPASS
  // ==========================================================================

  logic p2_same4;
  logic p2_same5;
  logic p2_same6;
  logic p2_same7;
  logic p2_lost4;
  logic p2_lost5;
  logic p2_lost6;
  logic p2_under_bi;
  tag_t p2_tag;

  assign p2_tag   = line_tag(p2_op_q.req.line);
  assign p2_same4 = p4_valid_q && (p4_set_q == p2_set_q);
  assign p2_same5 = p5_valid_q && (p5_set_q == p2_set_q);
  assign p2_same6 = p6_valid_q && (p6_set_q == p2_set_q);
  assign p2_same7 = p7_valid_q && (p7_set_q == p2_set_q);
  assign p2_lost4 = p2_same4 && p4_bi_valid && (p4_bi_tag == p2_tag);
  assign p2_lost5 = p2_same5 && p5_bi_valid && (line_tag(p5_bi_line) == p2_tag);
  assign p2_lost6 = p2_same6 && p6_bi_valid_q && (p6_bi_tag_q == p2_tag);

  // A lookup that reaches the pipe after its line left for a back-invalidation replays, because
  // a tracker entry admitted in the cycle of the victim choice may already have issued it.
  always_comb begin
    p2_under_bi = 1'b0;
    for (int entry = 0; entry < BiEntries; entry++) begin
      p2_under_bi |= bi_line_valid_i[entry] && (bi_line_i[entry] == p2_op_q.req.line);
    end
    p2_under_bi = p2_under_bi && (p2_op_q.kind == PIPE_LOOKUP);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p3_op_q <= p2_op_q;
    p3_set_q <= p2_set_q;
    p3_live_q <= p2_live;
    p3_alloc_q <= way_alloc_i & p2_live;
    p3_busy_q <= busy_ways_i;
    p3_held_q <= (p2_same4 ? p4_touch : '0) | (p2_same5 ? p5_touch_q : '0) |
                 (p2_same6 ? p6_touch_q : '0);
    p3_lost_q <= p2_lost4 || p2_lost5 || p2_lost6 || p2_under_bi;

    // The youngest older operation on the set supplies the whole set, and it has
    // already corrected and reported what this read found.
    if (p2_same4 || p2_same5 || p2_same6 || p2_same7) begin
      p3_fix_q       <= '0;
      p3_corrected_q <= '0;
      p3_tag_err_q   <= '0;
      p3_body_err_q  <= '0;
      p3_plru_fix_q  <= 1'b0;
    end else begin
      p3_fix_q       <= p2_fix;
      p3_corrected_q <= p2_corrected;
      p3_tag_err_q   <= p2_tag_err;
      p3_body_err_q  <= p2_body_err;
      p3_plru_fix_q  <= p2_plru_fix;
    end

    if (p2_same4) begin
      p3_entries_q  <= p4_entries;
      p3_plru_q     <= p4_plru;
      p3_tag_lost_q <= p4_tag_lost;
    end else if (p2_same5) begin
      p3_entries_q  <= p5_entries_q;
      p3_plru_q     <= p5_plru_q;
      p3_tag_lost_q <= p5_tag_lost_q;
    end else if (p2_same6) begin
      p3_entries_q  <= p6_entries_q;
      p3_plru_q     <= p6_plru_q;
      p3_tag_lost_q <= p6_tag_lost_q;
    end else if (p2_same7) begin
      p3_entries_q  <= p7_entries_q;
      p3_plru_q     <= p7_plru_q;
      p3_tag_lost_q <= p7_tag_lost_q;
    end else begin
      p3_entries_q  <= p2_entries;
      p3_plru_q     <= p2_plru;
      p3_tag_lost_q <= p2_tag_lost;
    end
  end

  // ==========================================================================
  // P3 TAG COMPARE
  // ==========================================================================

  tag_t p3_tag;

  assign p3_tag = line_tag(p3_op_q.req.line);

  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      dir_state_e state;
      state = p3_entries_q[way].tag.state;
      p3_hit[way] = p3_live_q[way] && (state != DIR_I) && (p3_entries_q[way].tag.tag == p3_tag);
      p3_invalid[way] = p3_alloc_q[way] && (state == DIR_I);
      p3_unique[way] = p3_alloc_q[way] && (state == DIR_UX);
      p3_other[way] = p3_alloc_q[way] &&
                      ((state == DIR_SC) || (state == DIR_SD) || (state == DIR_SA));
    end
  end

  // ==========================================================================
  // P3 MONITOR ANSWER
  // ==========================================================================

  // The monitor answers the P2 query at P3 with its state from before this cycle. The P4
  // updates of both pipes in this cycle are applied here, so P4 sees the same answer as a
  // query made at P3.
  logic p3_armed;

  fb_sf_monitor #(
      .PipeIndex(PipeIndex)
  ) u_monitor (
    .armed_i      (mon_armed_i),
    .agent_i      (p3_op_q.req.src),
    .line_i       (p3_op_q.req.line),
    .online_i     (cfg_i.agent_online),
    .own_valid_i  (mon_update_valid_o),
    .own_update_i (mon_update_o),
    .peer_valid_i (peer_mon_update_valid_i),
    .peer_update_i(peer_mon_update_i),
    .armed_o      (p3_armed)
  );

  // ==========================================================================
  // P4 ENTRY BYPASS
  // ==========================================================================

  logic p3_same4;
  way_mask_t p3_ahead_touch;
  way_mask_t p3_ahead_change;
  way_mask_t p3_blocked;
  way_mask_t p3_rehit;

  assign p3_same4 = p4_valid_q && (p4_set_q == p3_set_q);
  assign p3_ahead_touch = p3_same4 ? p4_touch : '0;
  assign p3_ahead_change = p3_same4 ? p4_change : '0;

  // Victim candidates leave out busy ways and every way an older operation on the set touched
  assign p3_blocked = p3_busy_q | p3_held_q | p3_ahead_touch;

  // Ways that the operation one cycle ahead rewrites are compared again on its result.
  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      p3_rehit[way] = p3_ahead_change[way] ?
                      (p3_live_q[way] && (p4_entries[way].tag.state != DIR_I) &&
                       (p4_entries[way].tag.tag == p3_tag)) :
                      p3_hit[way];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q <= 1'b0;
      bi_free_last_q <= '0;
    end else begin
      p4_valid_q <= p3_valid_q;
      bi_free_last_q <= bi_free_count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    p4_op_q      <= p3_op_q;
    p4_set_q     <= p3_set_q;
    p4_live_q    <= p3_live_q;
    p4_hit_q     <= p3_rehit;
    p4_armed_q   <= p3_armed;
    p4_invalid_q <= p3_invalid & ~p3_blocked;
    p4_unique_q  <= p3_unique & ~p3_blocked;
    p4_other_q   <= p3_other & ~p3_blocked;
    p4_blocked_q <= p3_blocked;
    p4_lost_q    <= p3_lost_q || (p3_same4 && p4_bi_valid && (p4_bi_tag == p3_tag));
    p4_bi_free_q <= bi_free_count_i;
    p4_peer_bi_q <= peer_bi_valid_i;
    p4_peer_may_q <= (bi_free_last_q >= (BiW + 1)'(PeerLeastFree));
    p4_mig_enable_q    <= cfg_i.migratory_enable;
    p4_mig_threshold_q <= cfg_i.migratory_threshold;
    if (p3_same4) begin
      p4_entries_q   <= p4_entries;
      p4_plru_q      <= p4_plru;
      p4_tag_lost_q  <= p4_tag_lost;
      p4_fix_q       <= '0;
      p4_corrected_q <= '0;
      p4_tag_err_q   <= '0;
      p4_body_err_q  <= '0;
      p4_plru_fix_q  <= 1'b0;
    end else begin
      p4_entries_q   <= p3_entries_q;
      p4_plru_q      <= p3_plru_q;
      p4_tag_lost_q  <= p3_tag_lost_q;
      p4_fix_q       <= p3_fix_q;
      p4_corrected_q <= p3_corrected_q;
      p4_tag_err_q   <= p3_tag_err_q;
      p4_body_err_q  <= p3_body_err_q;
      p4_plru_fix_q  <= p3_plru_fix_q;
    end
  end

  // ==========================================================================
  // P4 DECISION
  // ==========================================================================

  logic tracker_op;
  logic sweep_op;
  logic hit;
  way_t hit_way;
  dir_entry_t hit_entry;
  logic act;
  replay_e replay;

  assign tracker_op = p4_valid_q && is_tracker_op(p4_op_q.kind);
  assign sweep_op   = p4_valid_q && (p4_op_q.kind == PIPE_SWEEP);
  assign hit        = |p4_hit_q;

  // The hit vector is one-hot, so the selects are plain AND-OR.
  always_comb begin
    hit_way   = '0;
    hit_entry = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      hit_way |= p4_hit_q[way] ? way_t'(way) : '0;
      hit_entry |= p4_hit_q[way] ? p4_entries_q[way] : '0;
    end
  end

  // Decision table
  logic dec_write;
  logic dec_alloc;
  logic dec_bi_hit;
  dir_entry_t dec_entry;
  data_src_e dec_data_src;
  logic dec_snoop_requester;
  logic dec_need_comp_pass;
  logic dec_need_comp_ack;
  logic dec_cancel_spec;
  logic dec_write_memory;
  logic dec_strobed_write;
  rsp_op_e dec_rsp_op;
  line_state_e dec_grant;
  logic dec_rsp_err;
  logic dec_snoop_valid;
  snoop_job_t dec_snoop_job;
  logic dec_mon_valid;
  mon_update_t dec_mon_update;
  logic dec_mig_grant;
  logic dec_mig_decay;

  fb_sf_decide u_decide (
    .op_i                 (p4_op_q),
    .hit_i                (hit),
    .entry_i              (hit_entry),
    .tag_lost_i           (p4_tag_lost),
    .mon_armed_i          (p4_armed_q),
    .migratory_enable_i   (p4_mig_enable_q),
    .migratory_threshold_i(p4_mig_threshold_q),
    .write_o              (dec_write),
    .alloc_o              (dec_alloc),
    .bi_hit_o             (dec_bi_hit),
    .entry_o              (dec_entry),
    .data_src_o           (dec_data_src),
    .snoop_requester_o    (dec_snoop_requester),
    .need_comp_pass_o     (dec_need_comp_pass),
    .need_comp_ack_o      (dec_need_comp_ack),
    .cancel_spec_o        (dec_cancel_spec),
    .write_memory_o       (dec_write_memory),
    .strobed_write_o      (dec_strobed_write),
    .rsp_op_o             (dec_rsp_op),
    .grant_o              (dec_grant),
    .rsp_err_o            (dec_rsp_err),
    .snoop_valid_o        (dec_snoop_valid),
    .snoop_job_o          (dec_snoop_job),
    .mon_update_valid_o   (dec_mon_valid),
    .mon_update_o         (dec_mon_update),
    .mig_grant_o          (dec_mig_grant),
    .mig_decay_o          (dec_mig_decay)
  );

  // Victim select
  logic victim_found;
  way_t victim_way;
  logic victim_free;
  logic need_victim;
  way_mask_t victim_pick;

  fb_sf_victim u_victim (
    .invalid_i     (p4_invalid_q),
    .unique_i      (p4_unique_q),
    .other_i       (p4_other_q),
    .plru_i        (p4_plru_q),
    .found_o       (victim_found),
    .way_o         (victim_way),
    .pick_o        (victim_pick),
    .way_invalid_o (victim_free),
    .touch_hit_i   (act && hit),
    .hit_way_i     (hit_way),
    .touch_victim_i(act && dec_alloc),
    .plru_o        (p4_plru)
  );

  assign need_victim = dec_alloc && victim_found && !victim_free;

  // Sweep work
  way_mask_t sweep_change;
  dir_entry_t sweep_entry;
  way_mask_t sweep_move_to;
  dir_entry_t sweep_move_entry;
  logic sweep_moved;
  logic sweep_drain_bi;
  way_mask_t sweep_done;
  logic sweep_complete;
  way_mask_t sweep_flag_ways;
  logic sweep_bi_valid;
  way_t sweep_bi_way;
  backinv_req_t sweep_bi_req;

  fb_sf_sweep u_sweep (
    .valid_i       (sweep_op),
    .cmd_i         (p4_op_q.sweep),
    .set_i         (p4_set_q),
    .done_i        (p4_op_q.sweep_done_ways),
    .entries_i     (p4_entries_q),
    .live_i        (p4_live_q),
    .blocked_i     (p4_blocked_q),
    .free_i        (p4_invalid_q & ~p4_tag_err_q),
    .body_err_i    (p4_body_err_q),
    .bi_free_i     (p4_bi_ok),
    .change_o      (sweep_change),
    .change_entry_o(sweep_entry),
    .move_to_o     (sweep_move_to),
    .move_entry_o  (sweep_move_entry),
    .moved_o       (sweep_moved),
    .drain_bi_o    (sweep_drain_bi),
    .done_o        (sweep_done),
    .complete_o    (sweep_complete),
    .flag_ways_o   (sweep_flag_ways),
    .bi_valid_o    (sweep_bi_valid),
    .bi_way_o      (sweep_bi_way),
    .bi_req_o      (sweep_bi_req)
  );

  // The free count was registered at P3 and the request chosen now leaves P5 in the next cycle,
  // so the requests sent from P5 in the last cycle and in this one count as taken. The peer's
  // request of this cycle is not known in time and counts whenever the peer could have chosen
  // it: the peer decided on the count of the cycle before the P3 cycle and needs at least one
  // entry, pipe 1 two. Pipe 1 also leaves one entry for pipe 0, which is served first when
  // both send in one cycle.
  assign bi_needed = (BiW + 2)'(PipeIndex + 1) + (BiW + 2)'(p6_bi_valid_q) +
                     (BiW + 2)'(p5_bi_valid) + (BiW + 2)'(p4_peer_bi_q) +
                     (BiW + 2)'(p4_peer_may_q);
  assign p4_bi_ok = ({1'b0, p4_bi_free_q} >= bi_needed);

  // Replay
  always_comb begin
    replay = REPLAY_NONE;
    if (p4_lost_q) begin
      replay = REPLAY_HIT_VICTIMIZED;
    end else if (dec_alloc && !victim_found) begin
      replay = REPLAY_ALL_BUSY;
    end else if ((need_victim || dec_bi_hit) && !p4_bi_ok) begin
      replay = REPLAY_NO_BI;
    end
  end

  assign act = tracker_op && (replay == REPLAY_NONE);

  // An uncorrectable body in a way that no transaction holds goes to a broadcast
  // back-invalidation at once when the port is not taken, else it stays SA.
  way_mask_t uncorr_ways;
  way_mask_t uncorr_pick;
  logic uncorr_bi;

  assign uncorr_ways = p4_body_err_q & ~p4_blocked_q & ~p4_hit_q;
  assign uncorr_pick = uncorr_ways & ~(uncorr_ways - 1'b1);
  assign uncorr_bi = p4_valid_q && (|uncorr_ways) && p4_bi_ok &&
                     !(act && (need_victim || dec_bi_hit)) && !(sweep_op && sweep_bi_valid);

  // ==========================================================================
  // P4 SET UPDATE
  // ==========================================================================

  always_comb begin
    way_t write_way;
    p4_entries = p4_entries_q;
    p4_change  = p4_tag_err_q | p4_body_err_q;
    write_way  = hit ? hit_way : victim_way;

    if (act && dec_write && (hit || victim_found)) begin
      p4_entries[write_way] = dec_entry;
      p4_change[write_way]  = 1'b1;
    end

    if (act && dec_bi_hit) begin
      p4_entries[hit_way] = '0;
      p4_change[hit_way]  = 1'b1;
    end

    // A move writes its free way with the entry and the drained way I
    if (sweep_op) begin
      for (int unsigned way = 0; way < SfWays; way++) begin
        if (sweep_move_to[way]) begin
          p4_entries[way] = sweep_move_entry;
        end else if (sweep_change[way]) begin
          p4_entries[way] = (sweep_bi_valid && (sweep_bi_way == way_t'(way))) ? sweep_entry : '0;
        end
      end
      p4_change = p4_change | sweep_change;
    end

    if (uncorr_bi) begin
      for (int unsigned way = 0; way < SfWays; way++) begin
        if (uncorr_pick[way]) begin
          p4_entries[way] = '0;
        end
      end
    end
  end

  assign p4_tag_lost = p4_tag_lost_q || (|p4_tag_err_q);
  assign p4_write = p4_valid_q ? (p4_change | p4_fix_q) : '0;
  assign p4_touch = p4_change | (tracker_op ? p4_hit_q : '0);
  assign p4_plru_write = p4_valid_q && ((p4_plru != p4_plru_q) ||
                                        (p4_tag_lost != p4_tag_lost_q) || p4_plru_fix_q);

  // Back-invalidation, sent from P5
  fb_sf_bi_req u_bi_req (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .set_i          (p4_set_q),
    .line_i         (p4_op_q.req.line),
    .entries_i      (p4_entries_q),
    .victim_valid_i (act && need_victim),
    .victim_select_i(tracker_op && need_victim),
    .victim_pick_i  (victim_pick),
    .hit_valid_i    (act && dec_bi_hit),
    .hit_select_i   (tracker_op && dec_bi_hit),
    .sweep_valid_i  (sweep_op && sweep_bi_valid),
    .sweep_req_i    (sweep_bi_req),
    .uncorr_valid_i (uncorr_bi),
    .uncorr_pick_i  (uncorr_pick),
    .p4_valid_o     (p4_bi_valid),
    .p4_tag_o       (p4_bi_tag),
    .req_valid_o    (p5_bi_valid),
    .req_o          (bi_req_o)
  );

  assign p5_bi_line = bi_req_o.line;
  assign bi_req_valid_o = p5_bi_valid;
  assign victim_query_valid_o = p5_bi_valid;
  assign victim_query_line_o = p5_bi_line;

  // ==========================================================================
  // P4 ACTIONS
  // ==========================================================================

  always_comb begin
    result_o = '0;
    result_o.slot = p4_op_q.slot;
    result_o.kind = p4_op_q.kind;
    result_o.replay = replay;
    result_o.tag_lost_set = p4_tag_lost;
    result_o.prior_state = hit ? hit_entry.tag.state : DIR_I;
    if (act) begin
      result_o.hit = (hit && !dec_bi_hit) || (dec_alloc && victim_found);
      result_o.way = hit ? hit_way : (dec_alloc ? victim_way : '0);
      result_o.data_src = dec_data_src;
      result_o.snoop_sent = dec_snoop_valid;
      result_o.snoop_requester = dec_snoop_requester;
      result_o.need_comp_pass = dec_need_comp_pass;
      result_o.need_comp_ack = dec_need_comp_ack;
      result_o.cancel_spec = dec_cancel_spec;
      result_o.write_memory = dec_write_memory;
      result_o.strobed_write = dec_strobed_write;
      result_o.rsp_op = dec_rsp_op;
      result_o.grant = dec_grant;
      result_o.rsp_err = dec_rsp_err;
      result_o.wait_backinv = dec_bi_hit && (p4_op_q.kind == PIPE_LOOKUP);
    end
  end

  assign result_valid_o           = tracker_op;
  assign snoop_job_valid_o        = act && dec_snoop_valid;
  assign snoop_job_o              = dec_snoop_job;
  assign mon_update_valid_o       = act && dec_mon_valid;
  assign mon_update_o             = dec_mon_update;

  // Sweep progress, sent from P5 so that no input reaches these outputs in the same cycle
  logic sweep_result_valid_q;
  set_t sweep_result_set_q;
  way_mask_t sweep_result_done_ways_q;
  logic sweep_result_complete_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_result_valid_q <= 1'b0;
    end else begin
      sweep_result_valid_q <= sweep_op;
    end
  end

  always_ff @(posedge clk_i) begin
    sweep_result_set_q       <= p4_set_q;
    sweep_result_done_ways_q <= sweep_done;
    sweep_result_complete_q  <= sweep_complete;
  end

  assign sweep_result_valid_o     = sweep_result_valid_q;
  assign sweep_result_set_o       = sweep_result_set_q;
  assign sweep_result_done_ways_o = sweep_result_done_ways_q;
  assign sweep_result_complete_o  = sweep_result_complete_q;
  assign sweep_passed_valid_o     = sweep_op;
  assign sweep_passed_set_o       = p4_set_q;

  assign sweep_flag_valid_o       = sweep_op && (|sweep_flag_ways);
  assign sweep_flag_ways_o        = sweep_flag_ways;

  // ==========================================================================
  // ERRORS AND COUNTERS
  // ==========================================================================

  fb_sf_report u_report (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_i        (p4_valid_q),
    .set_i          (p4_set_q),
    .entries_i      (p4_entries_q),
    .corrected_i    (p4_corrected_q),
    .body_err_i     (p4_body_err_q),
    .tag_err_i      (p4_tag_err_q),
    .lookup_hit_i   (act && (p4_op_q.kind == PIPE_LOOKUP) && hit),
    .lookup_miss_i  (act && (p4_op_q.kind == PIPE_LOOKUP) && !hit),
    .replay_i       (tracker_op && (replay != REPLAY_NONE)),
    .mig_grant_i    (act && dec_mig_grant),
    .mig_decay_i    (act && dec_mig_decay),
    .drain_moved_i  (sweep_op && sweep_moved),
    .drain_bi_i     (sweep_op && sweep_drain_bi),
    .backinv_i      (p4_bi_valid),
    .atomic_i       (act && (p4_op_q.kind == PIPE_LOOKUP) && (p4_op_q.req.opcode == REQ_ATOMIC)),
    .err_o          (err_o),
    .perf_o         (perf_o),
    .ecc_corrected_o(ecc_corrected_o)
  );

  // ==========================================================================
  // P5 WRITE, P6 AND P7 HISTORY
  // ==========================================================================

  // P5 loads the pin registers and the macro writes at the end of P6. P6 and P7 hold the
  // result for the P3-entry bypass until the read of a younger operation can see the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q      <= 1'b0;
      p5_write_q      <= '0;
      p5_plru_write_q <= 1'b0;
      p6_valid_q      <= 1'b0;
      p6_bi_valid_q   <= 1'b0;
      p7_valid_q      <= 1'b0;
    end else begin
      p5_valid_q      <= p4_valid_q;
      p5_write_q      <= p4_write;
      p5_plru_write_q <= p4_plru_write;
      p6_valid_q      <= p5_valid_q;
      p6_bi_valid_q   <= p5_bi_valid;
      p7_valid_q      <= p6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p5_set_q      <= p4_set_q;
    p5_entries_q  <= p4_entries;
    p5_plru_q     <= p4_plru;
    p5_tag_lost_q <= p4_tag_lost;
    p5_touch_q    <= p4_touch;
    p6_set_q      <= p5_set_q;
    p6_entries_q  <= p5_entries_q;
    p6_plru_q     <= p5_plru_q;
    p6_tag_lost_q <= p5_tag_lost_q;
    p6_touch_q    <= p5_touch_q;
    p6_bi_tag_q   <= line_tag(p5_bi_line);
    p7_set_q      <= p6_set_q;
    p7_entries_q  <= p6_entries_q;
    p7_plru_q     <= p6_plru_q;
    p7_tag_lost_q <= p6_tag_lost_q;
  end

  assign p5_write = p5_valid_q && ((|p5_write_q) || p5_plru_write_q);
  assign p5_bank = p5_set_q[BankW:1];

  assign p5_victim_valid_o = p5_bi_valid;
  assign p5_victim_line_o = p5_bi_line;

  // ==========================================================================
  // UNUSED
  // ==========================================================================

  logic unused_inputs;

  assign unused_inputs = ^{cfg_i.way_enable, cfg_i.class_reserve,
                           cfg_i.speculation_enable,
                           p4_op_q.way, p4_op_q.req.offset, p4_op_q.req.qos,
                           p4_op_q.req.atomic_op, p4_op_q.req.atomic_dword,
                           p4_op_q.snp.data_to_home, p4_op_q.snp.dirty,
                           p4_op_q.snp.forwarded, p4_op_q.snp.count};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_valid |-> (line_pipe(
      p0_op.req.line
  ) == PipeIndex[0]));

  // Admitted lookups
  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_admit |-> p0_valid && admit_candidate);

  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_taken_o |-> pa_valid_q);

  // an admitted op dropped in PA never reaches P1
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pa_valid_q && pa_admit_q && !admit_clear_i |=> !p1_valid_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_valid_q |-> $past(pa_valid_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni) tracker_op |-> $onehot0(p4_hit_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> is_tracker_op(
      result_o.kind
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (snoop_job_valid_o || mon_update_valid_o) |->
                   (result_valid_o && (result_o.replay == REPLAY_NONE)));

  assert property (@(posedge clk_i) disable iff (!rst_ni) p4_bi_valid |-> p4_bi_ok);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   p4_valid_q |-> !(|(p4_write & ~(p4_live_q | sweep_change))));

  // Way drain moves
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_op |-> $onehot0(sweep_move_to));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (sweep_op && sweep_moved) |->
                   ($onehot(sweep_move_to) && !sweep_bi_valid && !(|(sweep_move_to & uncorr_pick))));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (sweep_op && sweep_moved) |->
                   (|(sweep_move_to & p4_invalid_q & p4_live_q & ~p4_blocked_q)));

  // The free ways a move may take never include a draining or initialized way
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (sweep_op && sweep_moved) |->
                   !(|(sweep_move_to & (p4_op_q.sweep.drain_ways | p4_op_q.sweep.init_ways))));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (sweep_op && sweep_moved) |->
                   ($countones(sweep_change & ~p4_op_q.sweep.init_ways) == 2));

  // COVER POINTS
  cover property (@(posedge clk_i) disable iff (!rst_ni) tracker_op && (replay == REPLAY_ALL_BUSY));

  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_op && sweep_moved);

  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_op && sweep_drain_bi);

  cover property (@(posedge clk_i) disable iff (!rst_ni) tracker_op && (replay == REPLAY_NO_BI));

  // uncorrectable body error in a way that a transaction holds
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  p4_valid_q && (|(p4_body_err_q & p4_blocked_q)));

endmodule
