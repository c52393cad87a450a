// Firebrat-HN home node slice.
module fb_home_slice
  import fb_pkg::*;
#(
  parameter type req_flit_t = fb_req_flit_t,
  parameter type snp_flit_t = fb_snp_flit_t,
  parameter type rsp_flit_t = fb_rsp_flit_t,
  parameter type dat_flit_t = fb_dat_flit_t
) (
  input  logic clk_i,
  input  logic rst_ni,

  // REQ in
  input  logic req_valid_i,
  input  req_flit_t req_flit_i,
  output logic req_credit_o,

  // SNP out
  output logic snp_valid_o,
  output snp_flit_t snp_flit_o,
  input  logic snp_credit_i,

  // RSP out
  output logic rsp_out_valid_o,
  output rsp_flit_t rsp_out_flit_o,
  input  logic rsp_out_credit_i,

  // RSP in
  input  logic rsp_in_valid_i,
  input  rsp_flit_t rsp_in_flit_i,
  output logic rsp_in_credit_o,

  // DAT in
  input  logic dat_in_valid_i,
  input  dat_flit_t dat_in_flit_i,
  output logic dat_in_credit_o,

  // DAT out
  output logic dat_out_valid_o,
  output dat_flit_t dat_out_flit_o,
  input  logic dat_out_credit_i,

  // Link port
  output logic lreq_valid_o,
  output req_flit_t lreq_flit_o,
  input  logic lreq_credit_i,
  input  logic lsnp_valid_i,
  input  snp_flit_t lsnp_flit_i,
  output logic lsnp_credit_o,
  output logic lrsp_out_valid_o,
  output rsp_flit_t lrsp_out_flit_o,
  input  logic lrsp_out_credit_i,
  input  logic lrsp_in_valid_i,
  input  rsp_flit_t lrsp_in_flit_i,
  output logic lrsp_in_credit_o,
  output logic ldat_out_valid_o,
  output dat_flit_t ldat_out_flit_o,
  input  logic ldat_out_credit_i,
  input  logic ldat_in_valid_i,
  input  dat_flit_t ldat_in_flit_i,
  output logic ldat_in_credit_o,
  output logic link_ready_o,
  input  logic link_ready_i,

  // AXI4 master
  output logic [AxiIdW-1:0] m_axi_awid_o,
  output logic [AxiAddrW-1:0] m_axi_awaddr_o,
  output logic [7:0] m_axi_awlen_o,
  output logic [2:0] m_axi_awsize_o,
  output logic [1:0] m_axi_awburst_o,
  output logic m_axi_awlock_o,
  output logic [3:0] m_axi_awcache_o,
  output logic [2:0] m_axi_awprot_o,
  output logic [3:0] m_axi_awqos_o,
  output logic m_axi_awvalid_o,
  input  logic m_axi_awready_i,
  output logic [AxiDataW-1:0] m_axi_wdata_o,
  output logic [AxiStrbW-1:0] m_axi_wstrb_o,
  output logic m_axi_wlast_o,
  output logic m_axi_wvalid_o,
  input  logic m_axi_wready_i,
  input  logic [AxiIdW-1:0] m_axi_bid_i,
  input  logic [1:0] m_axi_bresp_i,
  input  logic m_axi_bvalid_i,
  output logic m_axi_bready_o,
  output logic [AxiIdW-1:0] m_axi_arid_o,
  output logic [AxiAddrW-1:0] m_axi_araddr_o,
  output logic [7:0] m_axi_arlen_o,
  output logic [2:0] m_axi_arsize_o,
  output logic [1:0] m_axi_arburst_o,
  output logic m_axi_arlock_o,
  output logic [3:0] m_axi_arcache_o,
  output logic [2:0] m_axi_arprot_o,
  output logic [3:0] m_axi_arqos_o,
  output logic m_axi_arvalid_o,
  input  logic m_axi_arready_i,
  input  logic [AxiIdW-1:0] m_axi_rid_i,
  input  logic [AxiDataW-1:0] m_axi_rdata_i,
  input  logic [1:0] m_axi_rresp_i,
  input  logic m_axi_rlast_i,
  input  logic m_axi_rvalid_i,
  output logic m_axi_rready_o,

  // APB4 slave
  input  logic psel_i,
  input  logic penable_i,
  input  logic pwrite_i,
  input  logic [ApbAddrW-1:0] paddr_i,
  input  logic [ApbDataW-1:0] pwdata_i,
  input  logic [ApbDataW/8-1:0] pstrb_i,
  input  logic [2:0] pprot_i,
  output logic [ApbDataW-1:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,

  // Way power control
  output way_mask_t way_drained_o,
  input  way_mask_t way_power_good_i,

  output logic irq_o
);

  // RESET
  logic rst_n;

  fb_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // CONFIGURATION
  fb_cfg_t cfg;
  way_mask_t way_live;
  way_mask_t way_alloc;
  agent_mask_t agent_snoopable;
  agent_mask_t agent_evict_ok;
  logic sweep_cmd_valid;
  sweep_cmd_t sweep_cmd;
  logic sweep_busy;
  logic sweep_done;
  agent_mask_t agent_busy;
  err_event_t [NumErrSources-1:0] err;
  perf_vec_t [NumErrSources-1:0] perf;
  err_event_t link_err;  // error source 8, driven by the ingress until the link unit is built
  logic [NumPipes-1:0][WayW:0] ecc_corrected;

  // SF initialization
  logic [NumPipes-1:0] pipe_init_done;
  logic init_done;

  assign init_done = &pipe_init_done;

  // INGRESS TO TRACKER
  logic trk_free;
  logic reserve_raise;  // to the configuration block
  logic admit_valid;
  req_info_t admit_req;
  slot_t alloc_slot;
  logic [NumPipes-1:0] admit_clear;
  logic [NumPipes-1:0] admit_taken;
  logic release_valid;
  class_t release_class;
  admit_mark_t admit_mark;
  admit_mark_t release_mark;
  logic ing_rsp_valid;
  rsp_flit_t ing_rsp_flit;
  logic ing_rsp_ready;

  // TRACKER, PIPES, BACK-INVALIDATION
  logic [BiEntries-1:0] bi_line_valid;
  line_t [BiEntries-1:0] bi_line;
  logic bi_release_valid;
  line_t bi_release_line;
  logic [NumPipes-1:0] p5_victim_valid;
  line_t [NumPipes-1:0] p5_victim_line;
  logic [NumPipes-1:0] victim_query_valid;
  line_t [NumPipes-1:0] victim_query_line;
  logic [NumPipes-1:0] pipe_hi_valid;
  pipe_op_t [NumPipes-1:0] pipe_hi_op;
  logic [NumPipes-1:0] pipe_hi_ready;
  logic [NumPipes-1:0] pipe_lo_valid;
  pipe_op_t [NumPipes-1:0] pipe_lo_op;
  logic [NumPipes-1:0] pipe_lo_ready;
  logic [NumPipes-1:0] sweep_valid;
  pipe_op_t [NumPipes-1:0] sweep_op;
  logic [NumPipes-1:0] sweep_ready;
  logic [NumPipes-1:0] pipe_result_valid;
  pipe_result_t [NumPipes-1:0] pipe_result;
  set_t [NumPipes-1:0] busy_query_set;
  way_mask_t [NumPipes-1:0] busy_ways;
  logic [NumPipes-1:0] sweep_flag_valid;
  way_mask_t [NumPipes-1:0] sweep_flag_ways;
  logic [NumPipes-1:0] sweep_passed_valid;
  set_t [NumPipes-1:0] sweep_passed_set;
  logic [BiW:0] bi_free_count;
  logic [NumPipes-1:0] bi_req_valid;
  backinv_req_t [NumPipes-1:0] bi_req;
  logic [NumPipes-1:0] bi_may;
  logic [NumPipes-1:0] bi_next;
  logic [NumPipes-1:0] bi_wait;
  logic [NumPipes-1:0] bi_turn;
  logic bi_turn_wait;
  logic [NumPipes-1:0] sweep_result_valid;
  set_t [NumPipes-1:0] sweep_result_set;
  way_mask_t [NumPipes-1:0] sweep_result_done_ways;
  logic [NumPipes-1:0] sweep_result_complete;
  logic [NumPipes-1:0] mon_query_valid;
  agent_t [NumPipes-1:0] mon_query_agent;
  line_t [NumPipes-1:0] mon_query_line;
  logic [NumPipes-1:0] mon_armed;
  logic [NumPipes-1:0] mon_update_valid;
  mon_update_t [NumPipes-1:0] mon_update;
  err_event_t [NumPipes-1:0] pipe_err;
  perf_vec_t [NumPipes-1:0] pipe_perf;

  // SNOOPS
  logic [2:0] job_valid;
  snoop_job_t [2:0] job;
  logic snp_done_valid;
  slot_t snp_done_slot;
  snp_summary_t snp_done_summary;
  txn_t snp_done_stash_txn;
  logic comp_ack_valid;
  slot_t comp_ack_slot;
  agent_t comp_ack_src;

  // DATA BUFFER
  logic dat_arrival_valid;
  dat_arrival_t dat_arrival;
  logic [NumSlots-1:0] snoop_dat_expect;
  logic [TrkEntries-1:0] write_expect;
  logic [TrkEntries-1:0] evict_expect;
  logic [TrkEntries-1:0] atomic_expect;
  logic dat_send_valid;
  dat_send_t dat_send;
  logic dat_send_ready;
  logic dat_sent_valid;
  slot_t dat_sent_slot;
  logic [1:0] buf_clear_valid;
  slot_t [1:0] buf_clear_slot;

  // MEMORY
  logic mem_rd_valid;
  mem_read_t mem_rd;
  logic mem_rd_ready;
  logic mem_cancel_valid;
  slot_t mem_cancel_slot;
  logic mem_rd_done_valid;
  slot_t mem_rd_done_slot;
  logic mem_rd_done_err;
  logic mem_rd_done_dropped;
  logic [1:0] mem_wr_valid;
  mem_write_t [1:0] mem_wr;
  logic [1:0] mem_wr_ready;
  logic mem_wr_done_valid;
  slot_t mem_wr_done_slot;
  logic mem_buf_wr_valid;
  slot_t mem_buf_wr_slot;
  logic mem_buf_wr_beat;
  data_t mem_buf_wr_data;
  logic mem_buf_rd_valid;
  slot_t mem_buf_rd_slot;
  logic mem_buf_rd_beat;
  logic mem_buf_rd_ready;
  logic mem_buf_rd_data_valid;
  data_t mem_buf_rd_data;
  be_t mem_buf_rd_strb;

  // ATOMICS
  logic atom_cmd_valid;
  slot_t atom_cmd_slot;
  atomic_op_e atom_cmd_op;
  logic atom_cmd_dword;
  logic [LineOffW-1:0] atom_cmd_offset;
  logic atom_done_valid;
  slot_t atom_done_slot;
  logic atom_buf_rd_valid;
  slot_t atom_buf_rd_slot;
  logic atom_buf_rd_flit;
  logic atom_buf_rd_ready;
  logic atom_buf_rd_data_valid;
  data_t atom_buf_rd_data;
  logic atom_buf_wr_valid;
  slot_t atom_buf_wr_slot;
  logic atom_buf_wr_flit;
  data_t atom_buf_wr_data;
  logic atom_buf_wr_ready;
  logic atom_result_valid;
  slot_t atom_result_slot;
  logic atom_result_flit;
  data_t atom_result_data;
  be_t atom_result_be;

  // LINK UNIT
  localparam int unsigned LinkPerfW = 7;
  localparam int unsigned LinkReadsW = $clog2(NumSlots + 1);
  logic link_req_valid;
  req_flit_t link_req;
  slot_t link_req_slot;
  logic link_req_ready;
  logic [NumSlots-1:0] link_expect;
  logic bi_link_req_valid;
  req_flit_t bi_link_req;
  slot_t bi_link_req_slot;
  logic bi_link_req_ready;
  logic [BiEntries-1:0] bi_link_expect;
  logic bi_link_retried;
  logic bi_link_rsp_valid;
  logic bi_link_retry_valid;
  logic link_dat_free;
  logic link_arrival_valid;
  dat_arrival_t link_arrival;
  logic bi_dat_send_valid;
  dat_send_t bi_dat_send;
  logic bi_dat_send_ready;
  logic bi_dat_sent_valid;
  slot_t bi_dat_sent_slot;
  err_event_t buf_link_err;
  logic unused_buf_link_err;  // the data buffer reports only code, agent and irq
  logic link_rsp_valid;
  slot_t link_rsp_slot;
  rsp_flit_t link_rsp;
  logic link_dat_valid;
  slot_t link_dat_slot;
  dat_flit_t link_dat;
  logic link_retry_valid;
  slot_t link_retry_slot;
  class_t link_retry_class;
  logic link_grant_valid;
  class_t link_grant_class;
  logic link_snp_valid;
  snp_flit_t link_snp;
  logic link_snp_ready;
  logic link_answer_valid;
  rsp_flit_t link_answer;
  logic link_answer_ready;
  logic link_data_valid;
  dat_flit_t link_data;
  logic link_data_ready;
  err_event_t link_unit_err;
  logic [LinkPerfW-1:0] link_perf;
  logic [LinkReadsW-1:0] link_reads_open;

  // Status
  logic trk_idle;
  logic mem_idle;
  logic bi_idle;

  // ==========================================================================
  // LINK CONNECTIONS OF THE TRACKER AND THE CONFIGURATION BLOCK
  // ==========================================================================

  // Tracker side of the link
  logic trk_link_req_valid;
  req_flit_t trk_link_req;
  slot_t trk_link_req_slot;
  logic [TrkEntries-1:0] trk_link_expect;
  logic trk_lsnp_ready;
  logic trk_answer_valid;
  rsp_flit_t trk_answer;
  err_event_t trk_link_err;
  // A link snoop that passes a back-invalidation entry's socket eviction takes its line
  logic trk_bi_given_valid;
  slot_t trk_bi_given_slot;
  logic [BiEntries-1:0] bi_link_pass;
  logic [BiEntries-1:0] bi_link_pass_dirty;
  logic bi_mon_clear_valid;
  line_t bi_mon_clear_line;
  // The lookup of a link snoop that passes a socket eviction must not replay at that entry's line
  logic [BiEntries-1:0] pipe_bi_line_valid;

  assign pipe_bi_line_valid = bi_line_valid & ~bi_link_pass;

  logic trk_link_rsp_valid;
  logic trk_link_retry_valid;

  assign link_req_valid = trk_link_req_valid;
  assign link_req = trk_link_req;
  assign link_req_slot = trk_link_req_slot;
  assign link_expect = {bi_link_expect, trk_link_expect};
  assign link_snp_ready = trk_lsnp_ready;
  assign link_answer_valid = trk_answer_valid;
  assign link_answer = trk_answer;

  // Answers and retries go to the tracker or the back-invalidation entries by slot, and a grant
  // goes to both
  assign trk_link_rsp_valid = link_rsp_valid && !slot_is_backinv(link_rsp_slot);
  assign bi_link_rsp_valid = link_rsp_valid && slot_is_backinv(link_rsp_slot);
  assign trk_link_retry_valid = link_retry_valid && !slot_is_backinv(link_retry_slot);
  assign bi_link_retry_valid = link_retry_valid && slot_is_backinv(link_retry_slot);

  // Configuration inputs: link_err_all (link_err_i, 0 ingress, 1 link unit, 2 tracker), link_perf
  // (link_perf_i) and link_reads_open (link_reads_open_i). The data buffer's LDAT in events join
  // those of the link unit, the unit's own first.
  err_event_t link_unit_events;
  err_event_t [2:0] link_err_all;

  always_comb begin
    link_unit_events = link_unit_err;
    link_unit_events.irq = link_unit_err.irq || buf_link_err.irq;
    if (!link_unit_err.valid) begin
      link_unit_events.valid = buf_link_err.valid;
      link_unit_events.code = buf_link_err.code;
      link_unit_events.agent = buf_link_err.agent;
    end else if (buf_link_err.valid && (link_unit_err.extra != '1)) begin
      link_unit_events.extra = link_unit_err.extra + 1'b1;
    end
  end

  assign unused_buf_link_err = ^buf_link_err;
  assign link_err_all[0] = link_err;
  assign link_err_all[1] = link_unit_events;
  assign link_err_all[2] = trk_link_err;


  // ==========================================================================
  // UNITS
  // ==========================================================================

  fb_cfg u_cfg (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .cfg_o            (cfg),
    .way_live_o       (way_live),
    .way_alloc_o      (way_alloc),
    .agent_snoopable_o(agent_snoopable),
    .agent_evict_ok_o (agent_evict_ok),
    .sweep_cmd_valid_o(sweep_cmd_valid),
    .sweep_cmd_o      (sweep_cmd),
    .sweep_busy_i     (sweep_busy),
    .sweep_done_i     (sweep_done),
    .agent_busy_i     (agent_busy),
    .init_done_i      (init_done),
    .reserve_raise_i  (reserve_raise),
    .way_drained_o    (way_drained_o),
    .way_power_good_i (way_power_good_i),
    .err_i            (err),
    .perf_i           (perf),
    .link_err_i       (link_err_all),
    .ecc_corrected_i  (ecc_corrected),
    .irq_o            (irq_o),
    .link_perf_i      (link_perf),
    .link_reads_open_i(link_reads_open),
    .link_ready_i     (link_ready_o),
    .link_remote_ready_i(link_ready_i)
  );

  fb_req_ingress #(
    .req_flit_t(req_flit_t),
    .rsp_flit_t(rsp_flit_t)
  ) u_req_ingress (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .init_done_i     (init_done),
    .agent_evict_ok_i(agent_evict_ok),
    .req_valid_i     (req_valid_i),
    .req_flit_i      (req_flit_i),
    .req_credit_o    (req_credit_o),
    .trk_free_i      (trk_free),
    .admit_valid_o   (admit_valid),
    .admit_req_o     (admit_req),
    .admit_mark_o    (admit_mark),
    .release_valid_i (release_valid),
    .release_class_i (release_class),
    .release_mark_i  (release_mark),
    .rsp_valid_o     (ing_rsp_valid),
    .rsp_flit_o      (ing_rsp_flit),
    .rsp_ready_i     (ing_rsp_ready),
    .reserve_raise_o (reserve_raise),
    .err_o           (err[0]),
    .link_err_o      (link_err),
    .perf_o          (perf[0])
  );

  fb_tracker #(
    .req_flit_t(req_flit_t),
    .snp_flit_t(snp_flit_t),
    .rsp_flit_t(rsp_flit_t),
    .dat_flit_t(dat_flit_t)
  ) u_tracker (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .cfg_i                (cfg),
    .free_o               (trk_free),
    .admit_valid_i        (admit_valid),
    .admit_req_i          (admit_req),
    .admit_mark_i         (admit_mark),
    .alloc_slot_o         (alloc_slot),
    .admit_clear_o        (admit_clear),
    .admit_taken_i        (admit_taken),
    .release_valid_o      (release_valid),
    .release_class_o      (release_class),
    .release_mark_o       (release_mark),
    .bi_line_valid_i      (bi_line_valid),
    .bi_line_i            (bi_line),
    .bi_release_valid_i   (bi_release_valid),
    .bi_release_line_i    (bi_release_line),
    .bi_pass_i            (bi_link_pass),
    .bi_pass_dirty_i      (bi_link_pass_dirty),
    .bi_given_valid_o     (trk_bi_given_valid),
    .bi_given_slot_o      (trk_bi_given_slot),
    .p5_victim_valid_i    (p5_victim_valid),
    .p5_victim_line_i     (p5_victim_line),
    .victim_query_valid_i (victim_query_valid),
    .victim_query_line_i  (victim_query_line),
    .pipe_hi_valid_o      (pipe_hi_valid),
    .pipe_hi_op_o         (pipe_hi_op),
    .pipe_hi_ready_i      (pipe_hi_ready),
    .pipe_lo_valid_o      (pipe_lo_valid),
    .pipe_lo_op_o         (pipe_lo_op),
    .pipe_lo_ready_i      (pipe_lo_ready),
    .pipe_result_valid_i  (pipe_result_valid),
    .pipe_result_i        (pipe_result),
    .busy_query_set_i     (busy_query_set),
    .busy_ways_o          (busy_ways),
    .sweep_flag_valid_i   (sweep_flag_valid),
    .sweep_flag_ways_i    (sweep_flag_ways),
    .sweep_passed_valid_i (sweep_passed_valid),
    .sweep_passed_set_i   (sweep_passed_set),
    .sweep_busy_i         (sweep_busy),
    .sf_err_i             (pipe_err),
    .snp_done_valid_i     (snp_done_valid),
    .snp_done_slot_i      (snp_done_slot),
    .snp_done_summary_i   (snp_done_summary),
    .snp_done_stash_txn_i (snp_done_stash_txn),
    .comp_ack_valid_i     (comp_ack_valid),
    .comp_ack_slot_i      (comp_ack_slot),
    .comp_ack_src_i       (comp_ack_src),
    .dat_arrival_valid_i  (dat_arrival_valid),
    .dat_arrival_i        (dat_arrival),
    .dat_send_valid_o     (dat_send_valid),
    .dat_send_o           (dat_send),
    .dat_send_ready_i     (dat_send_ready),
    .dat_sent_valid_i     (dat_sent_valid),
    .dat_sent_slot_i      (dat_sent_slot),
    .buf_clear_valid_o    (buf_clear_valid[0]),
    .buf_clear_slot_o     (buf_clear_slot[0]),
    .write_expect_o       (write_expect),
    .evict_expect_o       (evict_expect),
    .atomic_expect_o      (atomic_expect),
    .mem_rd_valid_o       (mem_rd_valid),
    .mem_rd_o             (mem_rd),
    .mem_rd_ready_i       (mem_rd_ready),
    .mem_cancel_valid_o   (mem_cancel_valid),
    .mem_cancel_slot_o    (mem_cancel_slot),
    .mem_rd_done_valid_i  (mem_rd_done_valid),
    .mem_rd_done_slot_i   (mem_rd_done_slot),
    .mem_rd_done_err_i    (mem_rd_done_err),
    .mem_rd_done_dropped_i(mem_rd_done_dropped),
    .mem_wr_valid_o       (mem_wr_valid[0]),
    .mem_wr_o             (mem_wr[0]),
    .mem_wr_ready_i       (mem_wr_ready[0]),
    .mem_wr_done_valid_i  (mem_wr_done_valid),
    .mem_wr_done_slot_i   (mem_wr_done_slot),
    .atom_cmd_valid_o     (atom_cmd_valid),
    .atom_cmd_slot_o      (atom_cmd_slot),
    .atom_cmd_op_o        (atom_cmd_op),
    .atom_cmd_dword_o     (atom_cmd_dword),
    .atom_cmd_offset_o    (atom_cmd_offset),
    .atom_done_valid_i    (atom_done_valid),
    .atom_done_slot_i     (atom_done_slot),
    .ing_rsp_valid_i      (ing_rsp_valid),
    .ing_rsp_flit_i       (ing_rsp_flit),
    .ing_rsp_ready_o      (ing_rsp_ready),
    .rsp_valid_o          (rsp_out_valid_o),
    .rsp_flit_o           (rsp_out_flit_o),
    .rsp_credit_i         (rsp_out_credit_i),
    .agent_busy_o         (agent_busy),
    .idle_o               (trk_idle),
    .err_o                (err[1]),
    .perf_o               (perf[1]),
    .link_req_valid_o     (trk_link_req_valid),
    .link_req_ready_i     (link_req_ready),
    .link_req_o           (trk_link_req),
    .link_req_slot_o      (trk_link_req_slot),
    .link_expect_o        (trk_link_expect),
    .link_rsp_valid_i     (trk_link_rsp_valid),
    .link_rsp_slot_i      (link_rsp_slot),
    .link_rsp_i           (link_rsp),
    .link_retry_valid_i   (trk_link_retry_valid),
    .link_retry_slot_i    (link_retry_slot),
    .link_retry_class_i   (link_retry_class),
    .link_grant_valid_i   (link_grant_valid),
    .link_grant_class_i   (link_grant_class),
    .bi_link_retried_i    (bi_link_retried),
    .link_arrival_valid_i (link_arrival_valid),
    .link_arrival_i       (link_arrival),
    .lsnp_valid_i         (link_snp_valid),
    .lsnp_i               (link_snp),
    .lsnp_ready_o         (trk_lsnp_ready),
    .link_answer_valid_o  (trk_answer_valid),
    .link_answer_o        (trk_answer),
    .link_answer_ready_i  (link_answer_ready),
    .link_err_o           (trk_link_err)
  );

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    fb_sf_pipe #(
      .PipeIndex(pipe)
    ) u_sf_pipe (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .cfg_i                   (cfg),
      .way_live_i              (way_live),
      .way_alloc_i             (way_alloc),
      .init_done_o             (pipe_init_done[pipe]),
      .admit_valid_i           (admit_valid),
      .admit_req_i             (admit_req),
      .admit_free_i            (trk_free),
      .admit_slot_i            (alloc_slot),
      .admit_taken_o           (admit_taken[pipe]),
      .admit_clear_i           (admit_clear[pipe]),
      .hi_valid_i              (pipe_hi_valid[pipe]),
      .hi_op_i                 (pipe_hi_op[pipe]),
      .hi_ready_o              (pipe_hi_ready[pipe]),
      .sweep_valid_i           (sweep_valid[pipe]),
      .sweep_op_i              (sweep_op[pipe]),
      .sweep_ready_o           (sweep_ready[pipe]),
      .lo_valid_i              (pipe_lo_valid[pipe]),
      .lo_op_i                 (pipe_lo_op[pipe]),
      .lo_ready_o              (pipe_lo_ready[pipe]),
      .result_valid_o          (pipe_result_valid[pipe]),
      .result_o                (pipe_result[pipe]),
      .busy_query_set_o        (busy_query_set[pipe]),
      .busy_ways_i             (busy_ways[pipe]),
      .victim_query_valid_o    (victim_query_valid[pipe]),
      .victim_query_line_o     (victim_query_line[pipe]),
      .p5_victim_valid_o       (p5_victim_valid[pipe]),
      .p5_victim_line_o        (p5_victim_line[pipe]),
      .sweep_flag_valid_o      (sweep_flag_valid[pipe]),
      .sweep_flag_ways_o       (sweep_flag_ways[pipe]),
      .sweep_passed_valid_o    (sweep_passed_valid[pipe]),
      .sweep_passed_set_o      (sweep_passed_set[pipe]),
      .snoop_job_valid_o       (job_valid[pipe]),
      .snoop_job_o             (job[pipe]),
      .bi_free_count_i         (bi_free_count),
      .peer_bi_valid_i         (bi_req_valid[NumPipes-1-pipe]),
      .peer_bi_may_i           (bi_may[NumPipes-1-pipe]),
      .peer_bi_next_i          (bi_next[NumPipes-1-pipe]),
      .bi_turn_i               (bi_turn[pipe]),
      .bi_turn_wait_i          (bi_turn_wait),
      .bi_may_o                (bi_may[pipe]),
      .bi_next_o               (bi_next[pipe]),
      .bi_wait_o               (bi_wait[pipe]),
      .bi_req_valid_o          (bi_req_valid[pipe]),
      .bi_req_o                (bi_req[pipe]),
      .bi_line_valid_i         (pipe_bi_line_valid),
      .bi_line_i               (bi_line),
      .sweep_result_valid_o    (sweep_result_valid[pipe]),
      .sweep_result_set_o      (sweep_result_set[pipe]),
      .sweep_result_done_ways_o(sweep_result_done_ways[pipe]),
      .sweep_result_complete_o (sweep_result_complete[pipe]),
      .mon_query_valid_o       (mon_query_valid[pipe]),
      .mon_query_agent_o       (mon_query_agent[pipe]),
      .mon_query_line_o        (mon_query_line[pipe]),
      .mon_armed_i             (mon_armed[pipe]),
      .mon_update_valid_o      (mon_update_valid[pipe]),
      .mon_update_o            (mon_update[pipe]),
      .peer_mon_update_valid_i (mon_update_valid[NumPipes-1-pipe]),
      .peer_mon_update_i       (mon_update[NumPipes-1-pipe]),
      .err_o                   (pipe_err[pipe]),
      .perf_o                  (pipe_perf[pipe]),
      .ecc_corrected_o         (ecc_corrected[pipe])
    );
  end

  // Speculative reads and replays are counted by the memory interface and the pipes. The tracker
  // counts only the stashes that it drops after their first pass.
  assign perf[6] = '0;
  assign err[3] = pipe_err[0];
  assign err[4] = pipe_err[1];
  assign perf[3] = pipe_perf[0];
  assign perf[4] = pipe_perf[1];

  fb_backinv #(
    .req_flit_t(req_flit_t),
    .rsp_flit_t(rsp_flit_t)
  ) u_backinv (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_n),
    .cfg_i                   (cfg),
    .free_count_o            (bi_free_count),
    .req_valid_i             (bi_req_valid),
    .req_i                   (bi_req),
    .wait_i                  (bi_wait),
    .turn_o                  (bi_turn),
    .turn_wait_o             (bi_turn_wait),
    .line_valid_o            (bi_line_valid),
    .line_o                  (bi_line),
    .release_valid_o         (bi_release_valid),
    .release_line_o          (bi_release_line),
    .job_valid_o             (job_valid[2]),
    .job_o                   (job[2]),
    .snp_done_valid_i        (snp_done_valid),
    .snp_done_slot_i         (snp_done_slot),
    .snp_done_summary_i      (snp_done_summary),
    .buf_clear_valid_o       (buf_clear_valid[1]),
    .buf_clear_slot_o        (buf_clear_slot[1]),
    .mem_wr_valid_o          (mem_wr_valid[1]),
    .mem_wr_o                (mem_wr[1]),
    .mem_wr_ready_i          (mem_wr_ready[1]),
    .mem_wr_done_valid_i     (mem_wr_done_valid),
    .mem_wr_done_slot_i      (mem_wr_done_slot),
    .link_req_valid_o        (bi_link_req_valid),
    .link_req_ready_i        (bi_link_req_ready),
    .link_req_o              (bi_link_req),
    .link_req_slot_o         (bi_link_req_slot),
    .link_expect_o           (bi_link_expect),
    .link_rsp_valid_i        (bi_link_rsp_valid),
    .link_rsp_slot_i         (link_rsp_slot),
    .link_rsp_i              (link_rsp),
    .link_retry_valid_i      (bi_link_retry_valid),
    .link_retry_slot_i       (link_retry_slot),
    .link_grant_valid_i      (link_grant_valid),
    .link_grant_class_i      (link_grant_class),
    .link_retried_o          (bi_link_retried),
    .line_given_valid_i      (trk_bi_given_valid),
    .line_given_slot_i       (trk_bi_given_slot),
    .link_pass_o             (bi_link_pass),
    .link_pass_dirty_o       (bi_link_pass_dirty),
    .mon_clear_valid_o       (bi_mon_clear_valid),
    .mon_clear_line_o        (bi_mon_clear_line),
    .dat_send_valid_o        (bi_dat_send_valid),
    .dat_send_o              (bi_dat_send),
    .dat_send_ready_i        (bi_dat_send_ready),
    .dat_sent_valid_i        (bi_dat_sent_valid),
    .dat_sent_slot_i         (bi_dat_sent_slot),
    .sweep_cmd_valid_i       (sweep_cmd_valid),
    .sweep_cmd_i             (sweep_cmd),
    .sweep_busy_o            (sweep_busy),
    .sweep_done_o            (sweep_done),
    .sweep_valid_o           (sweep_valid),
    .sweep_op_o              (sweep_op),
    .sweep_ready_i           (sweep_ready),
    .sweep_result_valid_i    (sweep_result_valid),
    .sweep_result_set_i      (sweep_result_set),
    .sweep_result_done_ways_i(sweep_result_done_ways),
    .sweep_result_complete_i (sweep_result_complete),
    .idle_o                  (bi_idle)
  );

  fb_snoop #(
    .snp_flit_t(snp_flit_t),
    .rsp_flit_t(rsp_flit_t)
  ) u_snoop (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .init_done_i        (init_done),
    .agent_snoopable_i  (agent_snoopable),
    .job_valid_i        (job_valid),
    .job_i              (job),
    .snp_valid_o        (snp_valid_o),
    .snp_flit_o         (snp_flit_o),
    .snp_credit_i       (snp_credit_i),
    .rsp_valid_i        (rsp_in_valid_i),
    .rsp_flit_i         (rsp_in_flit_i),
    .rsp_credit_o       (rsp_in_credit_o),
    .dat_arrival_valid_i(dat_arrival_valid),
    .dat_arrival_i      (dat_arrival),
    .done_valid_o       (snp_done_valid),
    .done_slot_o        (snp_done_slot),
    .done_summary_o     (snp_done_summary),
    .done_stash_txn_o   (snp_done_stash_txn),
    .comp_ack_valid_o   (comp_ack_valid),
    .comp_ack_slot_o    (comp_ack_slot),
    .comp_ack_src_o     (comp_ack_src),
    .dat_expect_o       (snoop_dat_expect),
    .err_o              (err[2]),
    .perf_o             (perf[2])
  );

  fb_mem_if u_mem_if (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .rd_valid_i         (mem_rd_valid),
    .rd_i               (mem_rd),
    .rd_ready_o         (mem_rd_ready),
    .cancel_valid_i     (mem_cancel_valid),
    .cancel_slot_i      (mem_cancel_slot),
    .rd_done_valid_o    (mem_rd_done_valid),
    .rd_done_slot_o     (mem_rd_done_slot),
    .rd_done_err_o      (mem_rd_done_err),
    .rd_done_dropped_o  (mem_rd_done_dropped),
    .buf_wr_valid_o     (mem_buf_wr_valid),
    .buf_wr_slot_o      (mem_buf_wr_slot),
    .buf_wr_beat_o      (mem_buf_wr_beat),
    .buf_wr_data_o      (mem_buf_wr_data),
    .wr_valid_i         (mem_wr_valid),
    .wr_i               (mem_wr),
    .wr_ready_o         (mem_wr_ready),
    .wr_done_valid_o    (mem_wr_done_valid),
    .wr_done_slot_o     (mem_wr_done_slot),
    .buf_rd_valid_o     (mem_buf_rd_valid),
    .buf_rd_slot_o      (mem_buf_rd_slot),
    .buf_rd_beat_o      (mem_buf_rd_beat),
    .buf_rd_ready_i     (mem_buf_rd_ready),
    .buf_rd_data_valid_i(mem_buf_rd_data_valid),
    .buf_rd_data_i      (mem_buf_rd_data),
    .buf_rd_strb_i      (mem_buf_rd_strb),
    .m_axi_awid_o       (m_axi_awid_o),
    .m_axi_awaddr_o     (m_axi_awaddr_o),
    .m_axi_awlen_o      (m_axi_awlen_o),
    .m_axi_awsize_o     (m_axi_awsize_o),
    .m_axi_awburst_o    (m_axi_awburst_o),
    .m_axi_awlock_o     (m_axi_awlock_o),
    .m_axi_awcache_o    (m_axi_awcache_o),
    .m_axi_awprot_o     (m_axi_awprot_o),
    .m_axi_awqos_o      (m_axi_awqos_o),
    .m_axi_awvalid_o    (m_axi_awvalid_o),
    .m_axi_awready_i    (m_axi_awready_i),
    .m_axi_wdata_o      (m_axi_wdata_o),
    .m_axi_wstrb_o      (m_axi_wstrb_o),
    .m_axi_wlast_o      (m_axi_wlast_o),
    .m_axi_wvalid_o     (m_axi_wvalid_o),
    .m_axi_wready_i     (m_axi_wready_i),
    .m_axi_bid_i        (m_axi_bid_i),
    .m_axi_bresp_i      (m_axi_bresp_i),
    .m_axi_bvalid_i     (m_axi_bvalid_i),
    .m_axi_bready_o     (m_axi_bready_o),
    .m_axi_arid_o       (m_axi_arid_o),
    .m_axi_araddr_o     (m_axi_araddr_o),
    .m_axi_arlen_o      (m_axi_arlen_o),
    .m_axi_arsize_o     (m_axi_arsize_o),
    .m_axi_arburst_o    (m_axi_arburst_o),
    .m_axi_arlock_o     (m_axi_arlock_o),
    .m_axi_arcache_o    (m_axi_arcache_o),
    .m_axi_arprot_o     (m_axi_arprot_o),
    .m_axi_arqos_o      (m_axi_arqos_o),
    .m_axi_arvalid_o    (m_axi_arvalid_o),
    .m_axi_arready_i    (m_axi_arready_i),
    .m_axi_rid_i        (m_axi_rid_i),
    .m_axi_rdata_i      (m_axi_rdata_i),
    .m_axi_rresp_i      (m_axi_rresp_i),
    .m_axi_rlast_i      (m_axi_rlast_i),
    .m_axi_rvalid_i     (m_axi_rvalid_i),
    .m_axi_rready_o     (m_axi_rready_o),
    .idle_o             (mem_idle),
    .err_o              (err[5]),
    .perf_o             (perf[5])
  );

  fb_databuf #(
    .dat_flit_t(dat_flit_t)
  ) u_databuf (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .init_done_i         (init_done),
    .snoop_expect_i      (snoop_dat_expect),
    .write_expect_i      (write_expect),
    .evict_expect_i      (evict_expect),
    .atomic_expect_i     (atomic_expect),
    .dat_in_valid_i      (dat_in_valid_i),
    .dat_in_flit_i       (dat_in_flit_i),
    .dat_in_credit_o     (dat_in_credit_o),
    .dat_out_valid_o     (dat_out_valid_o),
    .dat_out_flit_o      (dat_out_flit_o),
    .dat_out_credit_i    (dat_out_credit_i),
    .arrival_valid_o     (dat_arrival_valid),
    .arrival_o           (dat_arrival),
    .link_dat_valid_i    (link_dat_valid),
    .link_dat_slot_i     (link_dat_slot),
    .link_dat_i          (link_dat),
    .link_dat_free_o     (link_dat_free),
    .link_arrival_valid_o(link_arrival_valid),
    .link_arrival_o      (link_arrival),
    .clear_valid_i       (buf_clear_valid),
    .clear_slot_i        (buf_clear_slot),
    .send_valid_i        (dat_send_valid),
    .send_i              (dat_send),
    .send_ready_o        (dat_send_ready),
    .sent_valid_o        (dat_sent_valid),
    .sent_slot_o         (dat_sent_slot),
    .bi_send_valid_i     (bi_dat_send_valid),
    .bi_send_i           (bi_dat_send),
    .bi_send_ready_o     (bi_dat_send_ready),
    .bi_sent_valid_o     (bi_dat_sent_valid),
    .bi_sent_slot_o      (bi_dat_sent_slot),
    .link_out_credit_i   (ldat_out_credit_i),
    .link_out_valid_o    (link_data_valid),
    .link_out_flit_o     (link_data),
    .link_out_ready_i    (link_data_ready),
    .mem_wr_valid_i      (mem_buf_wr_valid),
    .mem_wr_slot_i       (mem_buf_wr_slot),
    .mem_wr_beat_i       (mem_buf_wr_beat),
    .mem_wr_data_i       (mem_buf_wr_data),
    .mem_rd_valid_i      (mem_buf_rd_valid),
    .mem_rd_slot_i       (mem_buf_rd_slot),
    .mem_rd_beat_i       (mem_buf_rd_beat),
    .mem_rd_ready_o      (mem_buf_rd_ready),
    .mem_rd_data_valid_o (mem_buf_rd_data_valid),
    .mem_rd_data_o       (mem_buf_rd_data),
    .mem_rd_strb_o       (mem_buf_rd_strb),
    .atom_rd_valid_i     (atom_buf_rd_valid),
    .atom_rd_slot_i      (atom_buf_rd_slot),
    .atom_rd_flit_i      (atom_buf_rd_flit),
    .atom_rd_ready_o     (atom_buf_rd_ready),
    .atom_rd_data_valid_o(atom_buf_rd_data_valid),
    .atom_rd_data_o      (atom_buf_rd_data),
    .atom_wr_valid_i     (atom_buf_wr_valid),
    .atom_wr_slot_i      (atom_buf_wr_slot),
    .atom_wr_flit_i      (atom_buf_wr_flit),
    .atom_wr_data_i      (atom_buf_wr_data),
    .atom_wr_ready_o     (atom_buf_wr_ready),
    .atom_result_valid_o (atom_result_valid),
    .atom_result_slot_o  (atom_result_slot),
    .atom_result_flit_o  (atom_result_flit),
    .atom_result_data_i  (atom_result_data),
    .atom_result_be_i    (atom_result_be),
    .err_o               (err[6]),
    .link_err_o          (buf_link_err)
  );

  fb_atomic u_atomic (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .cfg_i               (cfg),
    .mon_query_valid_i   (mon_query_valid),
    .mon_query_agent_i   (mon_query_agent),
    .mon_query_line_i    (mon_query_line),
    .mon_armed_o         (mon_armed),
    .mon_update_valid_i  (mon_update_valid),
    .mon_update_i        (mon_update),
    .mon_clear_valid_i   (bi_mon_clear_valid),
    .mon_clear_line_i    (bi_mon_clear_line),
    .cmd_valid_i         (atom_cmd_valid),
    .cmd_slot_i          (atom_cmd_slot),
    .cmd_op_i            (atom_cmd_op),
    .cmd_dword_i         (atom_cmd_dword),
    .cmd_offset_i        (atom_cmd_offset),
    .done_valid_o        (atom_done_valid),
    .done_slot_o         (atom_done_slot),
    .result_query_valid_i(atom_result_valid),
    .result_query_slot_i (atom_result_slot),
    .result_query_flit_i (atom_result_flit),
    .result_data_o       (atom_result_data),
    .result_be_o         (atom_result_be),
    .sent_valid_i        (dat_sent_valid),
    .sent_slot_i         (dat_sent_slot),
    .dat_arrival_valid_i (dat_arrival_valid),
    .dat_arrival_i       (dat_arrival),
    .buf_rd_valid_o      (atom_buf_rd_valid),
    .buf_rd_slot_o       (atom_buf_rd_slot),
    .buf_rd_flit_o       (atom_buf_rd_flit),
    .buf_rd_ready_i      (atom_buf_rd_ready),
    .buf_rd_data_valid_i (atom_buf_rd_data_valid),
    .buf_rd_data_i       (atom_buf_rd_data),
    .buf_wr_valid_o      (atom_buf_wr_valid),
    .buf_wr_slot_o       (atom_buf_wr_slot),
    .buf_wr_flit_o       (atom_buf_wr_flit),
    .buf_wr_data_o       (atom_buf_wr_data),
    .buf_wr_ready_i      (atom_buf_wr_ready)
  );

  fb_link #(
    .req_flit_t(req_flit_t),
    .snp_flit_t(snp_flit_t),
    .rsp_flit_t(rsp_flit_t),
    .dat_flit_t(dat_flit_t)
  ) u_link (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .link_cfg_i       (cfg.link),
    .init_done_i      (init_done),
    .lreq_valid_o     (lreq_valid_o),
    .lreq_flit_o      (lreq_flit_o),
    .lreq_credit_i    (lreq_credit_i),
    .lsnp_valid_i     (lsnp_valid_i),
    .lsnp_flit_i      (lsnp_flit_i),
    .lsnp_credit_o    (lsnp_credit_o),
    .lrsp_out_valid_o (lrsp_out_valid_o),
    .lrsp_out_flit_o  (lrsp_out_flit_o),
    .lrsp_out_credit_i(lrsp_out_credit_i),
    .lrsp_in_valid_i  (lrsp_in_valid_i),
    .lrsp_in_flit_i   (lrsp_in_flit_i),
    .lrsp_in_credit_o (lrsp_in_credit_o),
    .ldat_out_valid_o (ldat_out_valid_o),
    .ldat_out_flit_o  (ldat_out_flit_o),
    .ldat_out_credit_i(ldat_out_credit_i),
    .ldat_in_valid_i  (ldat_in_valid_i),
    .ldat_in_flit_i   (ldat_in_flit_i),
    .ldat_in_credit_o (ldat_in_credit_o),
    .link_ready_o     (link_ready_o),
    .link_ready_i     (link_ready_i),
    .req_valid_i      (link_req_valid),
    .req_ready_o      (link_req_ready),
    .req_i            (link_req),
    .req_slot_i       (link_req_slot),
    .bi_req_valid_i   (bi_link_req_valid),
    .bi_req_ready_o   (bi_link_req_ready),
    .bi_req_i         (bi_link_req),
    .bi_req_slot_i    (bi_link_req_slot),
    .expect_i         (link_expect),
    .rsp_valid_o      (link_rsp_valid),
    .rsp_slot_o       (link_rsp_slot),
    .rsp_o            (link_rsp),
    .dat_valid_o      (link_dat_valid),
    .dat_slot_o       (link_dat_slot),
    .dat_o            (link_dat),
    .dat_free_i       (link_dat_free),
    .retry_valid_o    (link_retry_valid),
    .retry_slot_o     (link_retry_slot),
    .retry_class_o    (link_retry_class),
    .grant_valid_o    (link_grant_valid),
    .grant_class_o    (link_grant_class),
    .snp_valid_o      (link_snp_valid),
    .snp_ready_i      (link_snp_ready),
    .snp_o            (link_snp),
    .answer_valid_i   (link_answer_valid),
    .answer_ready_o   (link_answer_ready),
    .answer_i         (link_answer),
    .data_valid_i     (link_data_valid),
    .data_ready_o     (link_data_ready),
    .data_i           (link_data),
    .err_o            (link_unit_err),
    .perf_o           (link_perf),
    .reads_open_o     (link_reads_open)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Snoops and memory traffic belong to live tracker or back-invalidation entries
  assert property (@(posedge clk_i) disable iff (!rst_n) snp_valid_o |-> !(trk_idle && bi_idle));
  assert property (@(posedge clk_i) disable iff (!rst_n) m_axi_arvalid_o |-> !trk_idle);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   mem_idle |-> !(m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o));
`endif

endmodule
