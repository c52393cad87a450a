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
  input logic peer_bi_may_i,  // the other pipe may hand over one in the next cycle
  input logic peer_bi_next_i,  // the other pipe has an operation in P3
  input logic bi_turn_i,  // this pipe has the turn
  input logic bi_turn_wait_i,  // the pipe with the turn waits for an entry
  output logic bi_may_o,  // the P4 operation may send a request from P5
  output logic bi_next_o,  // an operation is in P3
  output logic bi_wait_o,  // P5, the P4 operation found no entry for its back-invalidation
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

  typedef logic [BankW-1:0] bank_t;
  typedef dir_entry_t [SfWays-1:0] set_entries_t;

  function automatic logic is_tracker_op(pipe_kind_e kind);
    return (kind == PIPE_LOOKUP) || (kind == PIPE_COMPLETE) || (kind == PIPE_BI_RETIRE);
  endfunction

  // ==========================================================================
  // STAGE SIGNALS
  // ==========================================================================

  // P2 and P3
  logic p2_valid_q;
  pipe_op_t p2_op_q;
  set_t p2_set_q;
  logic p3_valid_q;
  pipe_op_t p3_op_q;
  set_t p3_set_q;
  way_mask_t p3_live_q;
  way_mask_t p3_alloc_q;
  way_mask_t p3_busy_q;

  // P4
  logic p4_valid_q;
  pipe_op_t p4_op_q;
  set_t p4_set_q;
  set_entries_t p4_entries_q;
  plru_t p4_plru_q;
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
  logic bi_yield;  // leave one entry to the peer for its P4 operation or its wait
  logic [BiW+1:0] bi_taken;
  logic p4_bi_one_q;  // an entry is left beyond those counted at P3
  logic p4_bi_two_q;  // and one more for the request that leaves P5 now
  logic p4_bi_last_q;  // the turn is held and the peer has an operation in P4
  logic p4_mig_enable_q;
  logic [1:0] p4_mig_threshold_q;
  plru_t p4_plru;  // end-of-cycle result
  logic p4_tag_lost;
  way_mask_t p4_write;
  logic p4_bi_valid;
  tag_t p4_bi_tag;
  logic p4_bi_ok;

  // P5 write and P6
  set_t p5_set_q;
  set_entries_t p5_entries_q;
  plru_t p5_plru_q;
  logic p5_tag_lost_q;
  way_mask_t p5_write_q;
  logic p5_plru_write_q;
  logic p5_bi_valid;
  logic p5_bi_wait_q;
  line_t p5_bi_line;
  logic p5_write;
  bank_t p5_bank;

  // ==========================================================================
  // P0 TO P2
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

  fb_sf_front #(
    .PipeIndex(PipeIndex)
  ) u_front (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sweep_share_i  (cfg_i.sweep_share),
    .way_live_i     (way_live_i),
    .open_o         (init_done_o),
    .hi_valid_i     (hi_valid_i),
    .hi_op_i        (hi_op_i),
    .hi_ready_o     (hi_ready_o),
    .sweep_valid_i  (sweep_valid_i),
    .sweep_op_i     (sweep_op_i),
    .sweep_ready_o  (sweep_ready_o),
    .lo_valid_i     (lo_valid_i),
    .lo_op_i        (lo_op_i),
    .lo_ready_o     (lo_ready_o),
    .admit_valid_i  (admit_valid_i),
    .admit_req_i    (admit_req_i),
    .admit_free_i   (admit_free_i),
    .admit_slot_i   (admit_slot_i),
    .admit_taken_o  (admit_taken_o),
    .admit_clear_i  (admit_clear_i),
    .p1_set_o       (busy_query_set_o),
    .p2_valid_o     (p2_valid_q),
    .p2_op_o        (p2_op_q),
    .p2_set_o       (p2_set_q),
    .p2_live_o      (p2_live),
    .p2_entries_o   (p2_entries),
    .p2_fix_o       (p2_fix),
    .p2_corrected_o (p2_corrected),
    .p2_tag_err_o   (p2_tag_err),
    .p2_body_err_o  (p2_body_err),
    .p2_plru_o      (p2_plru),
    .p2_tag_lost_o  (p2_tag_lost),
    .p2_plru_fix_o  (p2_plru_fix),
    .write_valid_i  (p5_write),
    .write_bank_i   (p5_bank),
    .write_set_i    (p5_set_q),
    .write_ways_i   (p5_write_q),
    .write_entries_i(p5_entries_q),
    .write_plru_i   (p5_plru_write_q),
    .plru_i         (p5_plru_q),
    .tag_lost_i     (p5_tag_lost_q)
  );

  assign mon_query_valid_o = p2_valid_q && (p2_op_q.kind == PIPE_LOOKUP) &&
                             (p2_op_q.req.opcode == REQ_STORE_EXCL);
  assign mon_query_agent_o = p2_op_q.req.src;
  assign mon_query_line_o = p2_op_q.req.line;

  // ==========================================================================
  // P3
  // ==========================================================================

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
  end

  dir_entry_t [SfWays-1:0] p3_entries;
  way_mask_t p3_hit;
  logic p3_tag_lost;
  dir_entry_t p3_hit_entry;
  logic p4_owner_is_requester_q;
  logic p4_requester_named_q;
  logic p4_requester_covered_q;
  logic p4_rest_empty_q;
  logic p4_sharers_empty_q;
  logic p4_migrate_q;
  logic p4_stash_first_q;
  logic p4_stash_first_drop_q;
  logic p4_stash_own_q;
  logic p4_stash_alloc_q;
  logic p4_stash_share_q;
  logic p4_stash_complete_q;
  logic p4_stash_offer_pass_q;
  logic p4_stash_offer_drop_q;
  logic p4_stash_decline_q;
  logic p4_stash_add_q;
  logic p4_stash_target_unique_q;
  logic p4_stash_covered_q;
  line_state_e p4_stash_grant_q;
  logic p4_stash_remote_drop_q;
  logic p3_owner_is_requester;
  logic p3_requester_named;
  logic p3_requester_covered;
  logic p3_rest_empty;
  logic p3_sharers_empty;
  logic p3_migrate;

  fb_sf_stash_view u_stash_view (
    .clk_i                  (clk_i),
    .op_i                   (p3_op_q),
    .entries_i              (p3_entries),
    .hit_i                  (p3_hit),
    .hit_entry_i            (p3_hit_entry),
    .tag_lost_i             (p3_tag_lost),
    .online_i               (cfg_i.agent_online),
    .link_i                 (cfg_i.link),
    .migratory_enable_i     (cfg_i.migratory_enable),
    .migratory_threshold_i  (cfg_i.migratory_threshold),
    .owner_is_requester_o   (p4_owner_is_requester_q),
    .requester_named_o      (p4_requester_named_q),
    .requester_covered_o    (p4_requester_covered_q),
    .rest_empty_o           (p4_rest_empty_q),
    .sharers_empty_o        (p4_sharers_empty_q),
    .migrate_o              (p4_migrate_q),
    .p3_owner_is_requester_o(p3_owner_is_requester),
    .p3_requester_named_o   (p3_requester_named),
    .p3_requester_covered_o (p3_requester_covered),
    .p3_rest_empty_o        (p3_rest_empty),
    .p3_sharers_empty_o     (p3_sharers_empty),
    .p3_migrate_o           (p3_migrate),
    .first_o                (p4_stash_first_q),
    .first_drop_o           (p4_stash_first_drop_q),
    .own_o                  (p4_stash_own_q),
    .alloc_o                (p4_stash_alloc_q),
    .share_o                (p4_stash_share_q),
    .complete_o             (p4_stash_complete_q),
    .offer_pass_o           (p4_stash_offer_pass_q),
    .offer_drop_o           (p4_stash_offer_drop_q),
    .decline_o              (p4_stash_decline_q),
    .add_o                  (p4_stash_add_q),
    .target_unique_o        (p4_stash_target_unique_q),
    .covered_o              (p4_stash_covered_q),
    .grant_o                (p4_stash_grant_q),
    .remote_drop_o          (p4_stash_remote_drop_q)
  );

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
  // P3 SOCKET VIEW
  // ==========================================================================

  logic p4_remote_q;
  logic p4_link_wanted_q;
  logic p4_exclusive_q;
  logic p4_fail_wanted_q;
  logic p4_link_first;
  req_op_e p4_link_op_q;
  logic p4_socket_unique_q;
  logic p4_evict_q;
  logic p4_clear_q;
  logic p4_fail_clear_q;
  logic p4_evict;
  logic p4_clear;
  logic p4_cap_shared_q;
  logic p4_grant_dirty_q;
  logic p4_forward_q;
  logic p4_fail_keep;
  logic p4_exclusive_fail;
  logic p4_lsnp_q;
  logic p4_lsnp_lookup_q;
  logic p4_lsnp_snoop_q;
  snp_op_e p4_lsnp_snoop_op_q;
  logic p4_lsnp_broadcast_q;
  logic p4_lsnp_include_owner_q;
  logic p4_lsnp_include_sharers_q;
  logic p4_lsnp_answer_q;
  line_state_e p4_lsnp_kept_q;
  logic p4_lsnp_to_sc_q;
  logic p4_lsnp_unique_q;
  logic p4_lsnp_clean_q;
  logic p4_lsnp_held_q;

  fb_sf_link_view u_link_view (
    .clk_i                 (clk_i),
    .op_i                  (p3_op_q),
    .hit_i                 (|p3_hit),
    .hit_entry_i           (p3_hit_entry),
    .tag_lost_i            (p3_tag_lost),
    .owner_is_requester_i  (p3_owner_is_requester),
    .requester_named_i     (p3_requester_named),
    .requester_covered_i   (p3_requester_covered),
    .rest_empty_i          (p3_rest_empty),
    .sharers_empty_i       (p3_sharers_empty),
    .migrate_i             (p3_migrate),
    .remote_o              (p4_remote_q),
    .link_first_o          (p4_link_wanted_q),
    .exclusive_o           (p4_exclusive_q),
    .link_op_o             (p4_link_op_q),
    .socket_unique_o       (p4_socket_unique_q),
    .evict_o               (p4_evict_q),
    .clear_o               (p4_clear_q),
    .cap_shared_o          (p4_cap_shared_q),
    .grant_dirty_o         (p4_grant_dirty_q),
    .forward_o             (p4_forward_q),
    .fail_keep_o           (p4_fail_wanted_q),
    .fail_clear_o          (p4_fail_clear_q),
    .lsnp_o                (p4_lsnp_q),
    .lsnp_lookup_o         (p4_lsnp_lookup_q),
    .lsnp_snoop_o          (p4_lsnp_snoop_q),
    .lsnp_snoop_op_o       (p4_lsnp_snoop_op_q),
    .lsnp_broadcast_o      (p4_lsnp_broadcast_q),
    .lsnp_include_owner_o  (p4_lsnp_include_owner_q),
    .lsnp_include_sharers_o(p4_lsnp_include_sharers_q),
    .lsnp_answer_o         (p4_lsnp_answer_q),
    .lsnp_kept_o           (p4_lsnp_kept_q),
    .lsnp_to_sc_o          (p4_lsnp_to_sc_q),
    .lsnp_unique_o         (p4_lsnp_unique_q),
    .lsnp_clean_o          (p4_lsnp_clean_q),
    .lsnp_held_o           (p4_lsnp_held_q)
  );

  // A StoreExcl whose monitor is not armed fails without a link request
  assign p4_exclusive_fail = p4_exclusive_q && !p4_armed_q;
  assign p4_link_first = p4_link_wanted_q && !p4_exclusive_fail;
  assign p4_fail_keep = p4_fail_wanted_q && p4_exclusive_fail;
  assign p4_evict = p4_evict_q || (p4_fail_clear_q && p4_exclusive_fail);
  assign p4_clear = p4_clear_q || (p4_fail_clear_q && p4_exclusive_fail);

  // ==========================================================================
  // P4
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p4_op_q      <= p3_op_q;
    p4_set_q     <= p3_set_q;
    p4_live_q    <= p3_live_q;
    p4_armed_q   <= p3_armed;
    p4_bi_one_q  <= ({1'b0, bi_free_count_i} >= bi_taken);
    p4_bi_two_q  <= ({1'b0, bi_free_count_i} > bi_taken);
    p4_bi_last_q <= bi_turn_i && peer_bi_next_i;
    p4_mig_enable_q    <= cfg_i.migratory_enable;
    p4_mig_threshold_q <= cfg_i.migratory_threshold;
  end

  // ==========================================================================
  // P4 DECISION
  // ==========================================================================

  logic tracker_op;
  logic sweep_op;
  logic hit;
  way_t hit_way;
  dir_entry_t p4_hit_entry_q;
  dir_entry_t hit_entry;
  logic act;
  replay_e replay;

  assign tracker_op = p4_valid_q && is_tracker_op(p4_op_q.kind);
  assign sweep_op   = p4_valid_q && (p4_op_q.kind == PIPE_SWEEP);
  assign hit        = |p4_hit_q;
  assign hit_entry  = p4_hit_entry_q;

  // The hit vector is one-hot, so the select is plain AND-OR
  always_comb begin
    hit_way = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      hit_way |= p4_hit_q[way] ? way_t'(way) : '0;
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
  logic dec_stash_offer;
  logic dec_stash_after;
  logic dec_stash_drop;
  line_state_e dec_stash_grant;

  fb_sf_decide u_decide (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .valid_i              (p4_valid_q),
    .op_i                 (p4_op_q),
    .hit_i                (hit),
    .entry_i              (hit_entry),
    .tag_lost_i           (p4_tag_lost),
    .mon_armed_i          (p4_armed_q),
    .migratory_enable_i   (p4_mig_enable_q),
    .migratory_threshold_i(p4_mig_threshold_q),
    .owner_is_requester_i (p4_owner_is_requester_q),
    .requester_named_i    (p4_requester_named_q),
    .requester_covered_i  (p4_requester_covered_q),
    .rest_empty_i         (p4_rest_empty_q),
    .sharers_empty_i      (p4_sharers_empty_q),
    .migrate_i            (p4_migrate_q),
    .cap_shared_i         (p4_cap_shared_q),
    .shared_unique_i      (p4_socket_unique_q),
    .fail_keep_i          (p4_fail_keep),
    .stash_first_i        (p4_stash_first_q),
    .stash_first_drop_i   (p4_stash_first_drop_q),
    .stash_own_i          (p4_stash_own_q),
    .stash_alloc_i        (p4_stash_alloc_q),
    .stash_share_i        (p4_stash_share_q),
    .stash_complete_i     (p4_stash_complete_q),
    .stash_offer_pass_i   (p4_stash_offer_pass_q),
    .stash_offer_drop_i   (p4_stash_offer_drop_q),
    .stash_decline_i      (p4_stash_decline_q),
    .stash_add_i          (p4_stash_add_q),
    .stash_target_unique_i(p4_stash_target_unique_q),
    .stash_covered_i      (p4_stash_covered_q),
    .stash_grant_i        (p4_stash_grant_q),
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
    .mig_decay_o          (dec_mig_decay),
    .stash_offer_o        (dec_stash_offer),
    .stash_after_snoops_o (dec_stash_after),
    .stash_drop_o         (dec_stash_drop),
    .stash_grant_o        (dec_stash_grant)
  );

  // Rows of remote lines and the final select
  logic sel_write;
  logic sel_alloc;
  dir_entry_t sel_entry;
  logic sel_snoop_valid;
  snoop_job_t sel_snoop_job;
  logic sel_snoop_requester;
  logic sel_mon_valid;
  mon_update_t sel_mon_update;
  data_src_e sel_data_src;
  logic sel_need_comp_pass;
  logic sel_need_comp_ack;
  logic sel_write_memory;
  logic sel_strobed_write;
  line_state_e sel_grant;
  logic sel_socket_evict;
  logic sel_link_forward;
  logic sel_lsnp_answer;
  line_state_e sel_lsnp_kept;

  fb_sf_link u_link (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .valid_i               (tracker_op),
    .op_i                  (p4_op_q),
    .hit_i                 (hit),
    .entry_i               (hit_entry),
    .sharers_empty_i       (p4_sharers_empty_q),
    .remote_i              (p4_remote_q),
    .link_first_i          (p4_link_first),
    .evict_i               (p4_evict),
    .clear_i               (p4_clear),
    .grant_dirty_i         (p4_grant_dirty_q),
    .forward_i             (p4_forward_q),
    .lsnp_i                (p4_lsnp_q),
    .lsnp_lookup_i         (p4_lsnp_lookup_q),
    .lsnp_snoop_i          (p4_lsnp_snoop_q),
    .lsnp_snoop_op_i       (p4_lsnp_snoop_op_q),
    .lsnp_broadcast_i      (p4_lsnp_broadcast_q),
    .lsnp_include_owner_i  (p4_lsnp_include_owner_q),
    .lsnp_include_sharers_i(p4_lsnp_include_sharers_q),
    .lsnp_answer_i         (p4_lsnp_answer_q),
    .lsnp_kept_i           (p4_lsnp_kept_q),
    .lsnp_to_sc_i          (p4_lsnp_to_sc_q),
    .lsnp_unique_i         (p4_lsnp_unique_q),
    .lsnp_clean_i          (p4_lsnp_clean_q),
    .lsnp_held_i           (p4_lsnp_held_q),
    .dec_write_i           (dec_write),
    .dec_alloc_i           (dec_alloc),
    .dec_bi_hit_i          (dec_bi_hit),
    .dec_entry_i           (dec_entry),
    .dec_snoop_valid_i     (dec_snoop_valid),
    .dec_snoop_job_i       (dec_snoop_job),
    .dec_snoop_requester_i (dec_snoop_requester),
    .dec_mon_valid_i       (dec_mon_valid),
    .dec_mon_update_i      (dec_mon_update),
    .dec_data_src_i        (dec_data_src),
    .dec_need_comp_pass_i  (dec_need_comp_pass),
    .dec_need_comp_ack_i   (dec_need_comp_ack),
    .dec_write_memory_i    (dec_write_memory),
    .dec_strobed_write_i   (dec_strobed_write),
    .dec_grant_i           (dec_grant),
    .write_o               (sel_write),
    .alloc_o               (sel_alloc),
    .entry_o               (sel_entry),
    .snoop_valid_o         (sel_snoop_valid),
    .snoop_job_o           (sel_snoop_job),
    .snoop_requester_o     (sel_snoop_requester),
    .mon_valid_o           (sel_mon_valid),
    .mon_update_o          (sel_mon_update),
    .data_src_o            (sel_data_src),
    .need_comp_pass_o      (sel_need_comp_pass),
    .need_comp_ack_o       (sel_need_comp_ack),
    .write_memory_o        (sel_write_memory),
    .strobed_write_o       (sel_strobed_write),
    .grant_o               (sel_grant),
    .socket_evict_o        (sel_socket_evict),
    .link_forward_o        (sel_link_forward),
    .lsnp_answer_o         (sel_lsnp_answer),
    .lsnp_kept_o           (sel_lsnp_kept)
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
    .touch_victim_i(act && sel_alloc),
    .plru_o        (p4_plru)
  );

  assign need_victim = sel_alloc && victim_found && !victim_free;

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
  logic sweep_bi_wanted;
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
    .map_i         (cfg_i.map),
    .change_o      (sweep_change),
    .change_entry_o(sweep_entry),
    .move_to_o     (sweep_move_to),
    .move_entry_o  (sweep_move_entry),
    .moved_o       (sweep_moved),
    .drain_bi_o    (sweep_drain_bi),
    .done_o        (sweep_done),
    .complete_o    (sweep_complete),
    .flag_ways_o   (sweep_flag_ways),
    .bi_wanted_o   (sweep_bi_wanted),
    .bi_valid_o    (sweep_bi_valid),
    .bi_way_o      (sweep_bi_way),
    .bi_req_o      (sweep_bi_req)
  );

  // Back-invalidation entry
  // The count is compared at P3 and the request chosen at P4 leaves P5 one cycle later. The
  // requests of both pipes leaving P5 in the P3 cycle count as taken, and so does the peer's of
  // the P4 cycle, which is not known in time and counts when the peer's P4 operation of the P3
  // cycle had an entry. The peer's operation in P4 with this one may send in the same cycle, so
  // the pipe without the turn leaves it one entry, and one for a waiting turn. The own request
  // leaving P5 in the P4 cycle only selects between the two compares.
  assign bi_yield = !bi_turn_i && (bi_turn_wait_i || peer_bi_next_i);
  assign bi_taken = (BiW + 2)'(1) + (BiW + 2)'(bi_yield) + (BiW + 2)'(p5_bi_valid) +
                    (BiW + 2)'(peer_bi_valid_i) + (BiW + 2)'(peer_bi_may_i);
  assign p4_bi_ok = p5_bi_valid ? p4_bi_two_q : p4_bi_one_q;
  assign bi_may_o = p4_valid_q && p4_bi_ok;
  assign bi_next_o = p3_valid_q;

  // Replay
  always_comb begin
    replay = REPLAY_NONE;
    if (p4_lost_q) begin
      replay = REPLAY_HIT_VICTIMIZED;
    end else if (sel_alloc && !victim_found) begin
      replay = REPLAY_ALL_BUSY;
    end else if ((need_victim || dec_bi_hit) && !p4_bi_ok) begin
      replay = REPLAY_NO_BI;
    end
  end

  // A link-first pass decides nothing and changes nothing
  logic link_first;

  assign act = tracker_op && (replay == REPLAY_NONE) && !p4_link_first;
  assign link_first = tracker_op && (replay == REPLAY_NONE) && p4_link_first;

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
  // SET FROM P3 TO P7
  // ==========================================================================

  fb_sf_history u_history (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .p2_set_i          (p2_set_q),
    .p2_line_i         (p2_op_q.req.line),
    .p2_lookup_i       (p2_op_q.kind == PIPE_LOOKUP),
    .p2_entries_i      (p2_entries),
    .p2_fix_i          (p2_fix),
    .p2_corrected_i    (p2_corrected),
    .p2_tag_err_i      (p2_tag_err),
    .p2_body_err_i     (p2_body_err),
    .p2_plru_i         (p2_plru),
    .p2_tag_lost_i     (p2_tag_lost),
    .p2_plru_fix_i     (p2_plru_fix),
    .bi_line_valid_i   (bi_line_valid_i),
    .bi_line_i         (bi_line_i),
    .p3_set_i          (p3_set_q),
    .p3_line_i         (p3_op_q.req.line),
    .p3_live_i         (p3_live_q),
    .p3_alloc_i        (p3_alloc_q),
    .p3_busy_i         (p3_busy_q),
    .p3_entries_o      (p3_entries),
    .p3_hit_o          (p3_hit),
    .p3_tag_lost_o     (p3_tag_lost),
    .p3_hit_entry_o    (p3_hit_entry),
    .p4_entries_o      (p4_entries_q),
    .p4_plru_o         (p4_plru_q),
    .p4_corrected_o    (p4_corrected_q),
    .p4_tag_err_o      (p4_tag_err_q),
    .p4_body_err_o     (p4_body_err_q),
    .p4_hit_o          (p4_hit_q),
    .p4_hit_entry_o    (p4_hit_entry_q),
    .p4_invalid_o      (p4_invalid_q),
    .p4_unique_o       (p4_unique_q),
    .p4_other_o        (p4_other_q),
    .p4_blocked_o      (p4_blocked_q),
    .p4_lost_o         (p4_lost_q),
    .p4_valid_i        (p4_valid_q),
    .p4_set_i          (p4_set_q),
    .p4_plru_next_i    (p4_plru),
    .tracker_op_i      (tracker_op),
    .act_i             (act),
    .hit_i             (hit),
    .hit_way_i         (hit_way),
    .dec_write_i       (sel_write),
    .dec_bi_hit_i      (dec_bi_hit),
    .dec_entry_i       (sel_entry),
    .victim_found_i    (victim_found),
    .victim_way_i      (victim_way),
    .sweep_op_i        (sweep_op),
    .sweep_change_i    (sweep_change),
    .sweep_entry_i     (sweep_entry),
    .sweep_move_to_i   (sweep_move_to),
    .sweep_move_entry_i(sweep_move_entry),
    .sweep_bi_valid_i  (sweep_bi_valid),
    .sweep_bi_way_i    (sweep_bi_way),
    .uncorr_bi_i       (uncorr_bi),
    .uncorr_pick_i     (uncorr_pick),
    .p4_bi_valid_i     (p4_bi_valid),
    .p4_bi_tag_i       (p4_bi_tag),
    .p5_bi_valid_i     (p5_bi_valid),
    .p5_bi_line_i      (p5_bi_line),
    .p4_write_o        (p4_write),
    .p4_tag_lost_next_o(p4_tag_lost),
    .p5_write_o        (p5_write),
    .p5_bank_o         (p5_bank),
    .p5_set_o          (p5_set_q),
    .p5_ways_o         (p5_write_q),
    .p5_entries_o      (p5_entries_q),
    .p5_plru_write_o   (p5_plru_write_q),
    .p5_plru_o         (p5_plru_q),
    .p5_tag_lost_o     (p5_tag_lost_q)
  );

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

  // A miss or sweep operation that found no entry marks the pipe as waiting
  logic bi_refused;

  assign bi_refused = (tracker_op && (replay == REPLAY_NO_BI)) ||
                      (sweep_op && sweep_bi_wanted && !p4_bi_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_bi_wait_q <= 1'b0;
    end else begin
      p5_bi_wait_q <= bi_refused;
    end
  end

  assign bi_wait_o = p5_bi_wait_q;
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
      result_o.hit = (hit && !dec_bi_hit) || (sel_alloc && victim_found);
      result_o.way = hit ? hit_way : (sel_alloc ? victim_way : '0);
      result_o.data_src = sel_data_src;
      result_o.snoop_sent = sel_snoop_valid;
      result_o.snoop_requester = sel_snoop_requester;
      result_o.need_comp_pass = sel_need_comp_pass;
      result_o.need_comp_ack = sel_need_comp_ack;
      result_o.cancel_spec = dec_cancel_spec && !p4_lsnp_q;
      result_o.write_memory = sel_write_memory;
      result_o.strobed_write = sel_strobed_write;
      result_o.rsp_op = p4_lsnp_q ? RSP_COMP : dec_rsp_op;
      result_o.grant = sel_grant;
      result_o.rsp_err = dec_rsp_err;
      result_o.wait_backinv = dec_bi_hit && (p4_op_q.kind == PIPE_LOOKUP);
      result_o.stash_offer = dec_stash_offer;
      result_o.stash_after_snoops = dec_stash_after;
      result_o.stash_drop = dec_stash_drop;
      result_o.stash_grant = dec_stash_grant;
      result_o.socket_evict = sel_socket_evict;
      result_o.link_forward = sel_link_forward;
      result_o.lsnp_answer = sel_lsnp_answer;
      result_o.lsnp_kept = sel_lsnp_kept;
    end else if (link_first) begin
      result_o.hit = hit;
      result_o.way = hit ? hit_way : '0;
      result_o.link_req = 1'b1;
      result_o.link_op = p4_link_op_q;
    end
  end

  assign result_valid_o           = tracker_op;
  assign snoop_job_valid_o        = act && sel_snoop_valid;
  assign snoop_job_o              = sel_snoop_job;
  assign mon_update_valid_o       = act && sel_mon_valid;
  assign mon_update_o             = sel_mon_update;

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
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .valid_i            (p4_valid_q),
    .set_i              (p4_set_q),
    .entries_i          (p4_entries_q),
    .corrected_i        (p4_corrected_q),
    .body_err_i         (p4_body_err_q),
    .tag_err_i          (p4_tag_err_q),
    .lookup_hit_i       (act && (p4_op_q.kind == PIPE_LOOKUP) && hit),
    .lookup_miss_i      (act && (p4_op_q.kind == PIPE_LOOKUP) && !hit),
    .replay_i           (tracker_op && (replay != REPLAY_NONE)),
    .mig_grant_i        (act && dec_mig_grant),
    .mig_decay_i        (act && dec_mig_decay),
    .drain_moved_i      (sweep_op && sweep_moved),
    .drain_bi_i         (sweep_op && sweep_drain_bi),
    .backinv_i          (p4_bi_valid),
    .atomic_i           (act && (p4_op_q.kind == PIPE_LOOKUP) && (p4_op_q.req.opcode == REQ_ATOMIC)),
    .stash_offer_i      (act && dec_stash_offer),
    .stash_drop_i       (act && dec_stash_drop),
    .stash_drop_remote_i(act && dec_stash_drop && p4_stash_remote_drop_q),
    .err_o              (err_o),
    .perf_o             (perf_o),
    .ecc_corrected_o    (ecc_corrected_o)
  );

  // ==========================================================================
  // P5 VICTIM
  // ==========================================================================

  assign p5_victim_valid_o = p5_bi_valid;
  assign p5_victim_line_o = p5_bi_line;

  // ==========================================================================
  // UNUSED
  // ==========================================================================

  logic unused_inputs;

  assign unused_inputs = ^{cfg_i.way_enable, cfg_i.class_reserve,
                           cfg_i.speculation_enable, cfg_i.stash_enable,
                           p4_op_q.way, p4_op_q.req.offset, p4_op_q.req.qos,
                           p4_op_q.req.atomic_op, p4_op_q.req.atomic_dword,
                           p4_op_q.snp.data_to_home, p4_op_q.snp.dirty,
                           p4_op_q.snp.forwarded, p4_op_q.snp.count};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni) tracker_op |-> $onehot0(p4_hit_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> is_tracker_op(
      result_o.kind
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (snoop_job_valid_o || mon_update_valid_o) |->
                   (result_valid_o && (result_o.replay == REPLAY_NONE)));

  // Back-invalidation entries
  assert property (@(posedge clk_i) disable iff (!rst_ni) p4_bi_valid |-> p4_bi_ok);

  assert property (@(posedge clk_i) disable iff (!rst_ni) p4_bi_valid |-> bi_may_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) p4_valid_q |-> $past(bi_next_o));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bi_wait_o && bi_req_valid_o));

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

  // At most one stash verdict per pass, and an offer is a snoop job
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_o |->
                   $onehot0({result_o.stash_offer, result_o.stash_after_snoops, result_o.stash_drop}));

  assert property (@(posedge clk_i) disable iff (!rst_ni) result_o.stash_offer |-> snoop_job_valid_o);

  // COVER POINTS
  cover property (@(posedge clk_i) disable iff (!rst_ni) tracker_op && (replay == REPLAY_ALL_BUSY));

  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_op && sweep_moved);

  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_op && sweep_drain_bi);

  cover property (@(posedge clk_i) disable iff (!rst_ni) tracker_op && (replay == REPLAY_NO_BI));

  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_op && sweep_bi_wanted && !p4_bi_ok);

  // the last free entry taken with the turn while the peer had an operation in P4
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  p4_bi_valid && p4_bi_last_q && !p5_bi_valid && !p4_bi_two_q);

  // uncorrectable body error in a way that a transaction holds
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  p4_valid_q && (|(p4_body_err_q & p4_blocked_q)));

endmodule
