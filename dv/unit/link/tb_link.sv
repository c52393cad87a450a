module tb_link;
  import fb_pkg::*;

  localparam int unsigned MaxErrors = 40;
  localparam int unsigned SnoopDepth = NumSlots;
  localparam int unsigned ReadsW = $clog2(NumSlots + 1);
  localparam agent_t LinkId = agent_t'(NumAgents - 3);

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint now = 0;

  always #5 clk_i = ~clk_i;
  always @(posedge clk_i) now <= now + 1;

  // DUT PORTS
  link_cfg_t link_cfg_i;
  logic init_done_i;
  logic lreq_valid_o;
  fb_req_flit_t lreq_flit_o;
  logic lreq_credit_i;
  logic lsnp_valid_i;
  fb_snp_flit_t lsnp_flit_i;
  logic lsnp_credit_o;
  logic lrsp_out_valid_o;
  fb_rsp_flit_t lrsp_out_flit_o;
  logic lrsp_out_credit_i;
  logic lrsp_in_valid_i;
  fb_rsp_flit_t lrsp_in_flit_i;
  logic lrsp_in_credit_o;
  logic ldat_out_valid_o;
  fb_dat_flit_t ldat_out_flit_o;
  logic ldat_out_credit_i;
  logic ldat_in_valid_i;
  fb_dat_flit_t ldat_in_flit_i;
  logic ldat_in_credit_o;
  logic link_ready_o;
  logic link_ready_i;
  logic req_valid_i;
  logic req_ready_o;
  fb_req_flit_t req_i;
  slot_t req_slot_i;
  logic bi_req_valid_i;
  logic bi_req_ready_o;
  fb_req_flit_t bi_req_i;
  slot_t bi_req_slot_i;
  logic [NumSlots-1:0] expect_i;
  logic rsp_valid_o;
  slot_t rsp_slot_o;
  fb_rsp_flit_t rsp_o;
  logic dat_valid_o;
  slot_t dat_slot_o;
  fb_dat_flit_t dat_o;
  logic dat_free_i;
  logic retry_valid_o;
  slot_t retry_slot_o;
  class_t retry_class_o;
  logic grant_valid_o;
  class_t grant_class_o;
  logic snp_valid_o;
  logic snp_ready_i;
  fb_snp_flit_t snp_o;
  logic answer_valid_i;
  logic answer_ready_o;
  fb_rsp_flit_t answer_i;
  logic data_valid_i;
  logic data_ready_o;
  fb_dat_flit_t data_i;
  err_event_t err_o;
  logic [6:0] perf_o;
  logic [ReadsW-1:0] reads_open_o;

  fb_link #(
    .req_flit_t(fb_req_flit_t),
    .snp_flit_t(fb_snp_flit_t),
    .rsp_flit_t(fb_rsp_flit_t),
    .dat_flit_t(fb_dat_flit_t)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .link_cfg_i       (link_cfg_i),
    .init_done_i      (init_done_i),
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
    .req_valid_i      (req_valid_i),
    .req_ready_o      (req_ready_o),
    .req_i            (req_i),
    .req_slot_i       (req_slot_i),
    .bi_req_valid_i   (bi_req_valid_i),
    .bi_req_ready_o   (bi_req_ready_o),
    .bi_req_i         (bi_req_i),
    .bi_req_slot_i    (bi_req_slot_i),
    .expect_i         (expect_i),
    .rsp_valid_o      (rsp_valid_o),
    .rsp_slot_o       (rsp_slot_o),
    .rsp_o            (rsp_o),
    .dat_valid_o      (dat_valid_o),
    .dat_slot_o       (dat_slot_o),
    .dat_o            (dat_o),
    .dat_free_i       (dat_free_i),
    .retry_valid_o    (retry_valid_o),
    .retry_slot_o     (retry_slot_o),
    .retry_class_o    (retry_class_o),
    .grant_valid_o    (grant_valid_o),
    .grant_class_o    (grant_class_o),
    .snp_valid_o      (snp_valid_o),
    .snp_ready_i      (snp_ready_i),
    .snp_o            (snp_o),
    .answer_valid_i   (answer_valid_i),
    .answer_ready_o   (answer_ready_o),
    .answer_i         (answer_i),
    .data_valid_i     (data_valid_i),
    .data_ready_o     (data_ready_o),
    .data_i           (data_i),
    .err_o            (err_o),
    .perf_o           (perf_o),
    .reads_open_o     (reads_open_o)
  );

  // DATAPATH BENCH

  // A second link unit with the data buffer and the back-invalidation entries, wired as in the
  // slice. The bench stands for the remote home, the tracker, the pipes and the snoop unit.
  fb_cfg_t path_cfg;
  logic p_lreq_valid;
  fb_req_flit_t p_lreq_flit;
  logic p_lreq_credit;
  logic p_lrsp_out_valid;
  fb_rsp_flit_t p_lrsp_out_flit;
  logic p_lrsp_in_valid;
  fb_rsp_flit_t p_lrsp_in_flit;
  logic p_lrsp_in_credit;
  logic p_ldat_out_valid;
  fb_dat_flit_t p_ldat_out_flit;
  logic p_ldat_out_credit;
  logic p_ldat_in_valid;
  fb_dat_flit_t p_ldat_in_flit;
  logic p_ldat_in_credit;
  logic p_link_ready;
  logic [TrkEntries-1:0] p_trk_expect;
  logic p_bi_req_valid;
  logic p_bi_req_ready;
  fb_req_flit_t p_bi_req;
  slot_t p_bi_req_slot;
  logic [BiEntries-1:0] p_bi_expect;
  logic p_rsp_valid;
  slot_t p_rsp_slot;
  fb_rsp_flit_t p_rsp;
  logic p_dat_valid;
  slot_t p_dat_slot;
  fb_dat_flit_t p_dat;
  logic p_dat_free;
  logic p_retry_valid;
  slot_t p_retry_slot;
  class_t p_retry_class;
  logic p_grant_valid;
  class_t p_grant_class;
  logic p_data_valid;
  logic p_data_ready;
  fb_dat_flit_t p_data;
  err_event_t p_link_err;

  logic p_dat_in_valid;
  fb_dat_flit_t p_dat_in_flit;
  logic p_dat_in_credit;
  logic p_dat_out_valid;
  fb_dat_flit_t p_dat_out_flit;
  logic p_dat_out_credit;
  logic p_arrival_valid;
  dat_arrival_t p_arrival;
  logic p_link_arrival_valid;
  dat_arrival_t p_link_arrival;
  logic [NumSlots-1:0] p_snoop_expect;
  logic p_trk_clear_valid;
  slot_t p_trk_clear_slot;
  logic p_bi_clear_valid;
  slot_t p_bi_clear_slot;
  logic p_send_valid;
  dat_send_t p_send;
  logic p_send_ready;
  logic p_sent_valid;
  slot_t p_sent_slot;
  logic p_bi_send_valid;
  dat_send_t p_bi_send;
  logic p_bi_send_ready;
  logic p_bi_sent_valid;
  slot_t p_bi_sent_slot;
  logic p_atom_result_valid;
  err_event_t p_buf_err;
  err_event_t p_buf_link_err;

  logic [NumPipes-1:0] p_bi_in_valid;
  backinv_req_t [NumPipes-1:0] p_bi_in;
  logic [BiW:0] p_bi_free;
  logic p_bi_release_valid;
  line_t p_bi_release_line;
  logic p_job_valid;
  snoop_job_t p_job;
  logic p_snp_done_valid;
  slot_t p_snp_done_slot;
  snp_summary_t p_snp_done_summary;
  logic p_mem_wr_valid;
  logic p_bi_retried;
  logic p_given_valid;
  slot_t p_given_slot;
  logic [BiEntries-1:0] p_bi_pass;
  logic [BiEntries-1:0] p_bi_pass_dirty;
  logic p_mon_clear_valid;
  line_t p_mon_clear_line;

  fb_link #(
    .req_flit_t(fb_req_flit_t),
    .snp_flit_t(fb_snp_flit_t),
    .rsp_flit_t(fb_rsp_flit_t),
    .dat_flit_t(fb_dat_flit_t)
  ) u_path_link (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .link_cfg_i       (path_cfg.link),
    .init_done_i      (1'b1),
    .lreq_valid_o     (p_lreq_valid),
    .lreq_flit_o      (p_lreq_flit),
    .lreq_credit_i    (p_lreq_credit),
    .lsnp_valid_i     (1'b0),
    .lsnp_flit_i      ('0),
    .lsnp_credit_o    (),
    .lrsp_out_valid_o (p_lrsp_out_valid),
    .lrsp_out_flit_o  (p_lrsp_out_flit),
    .lrsp_out_credit_i(1'b0),
    .lrsp_in_valid_i  (p_lrsp_in_valid),
    .lrsp_in_flit_i   (p_lrsp_in_flit),
    .lrsp_in_credit_o (p_lrsp_in_credit),
    .ldat_out_valid_o (p_ldat_out_valid),
    .ldat_out_flit_o  (p_ldat_out_flit),
    .ldat_out_credit_i(p_ldat_out_credit),
    .ldat_in_valid_i  (p_ldat_in_valid),
    .ldat_in_flit_i   (p_ldat_in_flit),
    .ldat_in_credit_o (p_ldat_in_credit),
    .link_ready_o     (p_link_ready),
    .link_ready_i     (1'b1),
    .req_valid_i      (1'b0),
    .req_ready_o      (),
    .req_i            ('0),
    .req_slot_i       ('0),
    .bi_req_valid_i   (p_bi_req_valid),
    .bi_req_ready_o   (p_bi_req_ready),
    .bi_req_i         (p_bi_req),
    .bi_req_slot_i    (p_bi_req_slot),
    .expect_i         ({p_bi_expect, p_trk_expect}),
    .rsp_valid_o      (p_rsp_valid),
    .rsp_slot_o       (p_rsp_slot),
    .rsp_o            (p_rsp),
    .dat_valid_o      (p_dat_valid),
    .dat_slot_o       (p_dat_slot),
    .dat_o            (p_dat),
    .dat_free_i       (p_dat_free),
    .retry_valid_o    (p_retry_valid),
    .retry_slot_o     (p_retry_slot),
    .retry_class_o    (p_retry_class),
    .grant_valid_o    (p_grant_valid),
    .grant_class_o    (p_grant_class),
    .snp_valid_o      (),
    .snp_ready_i      (1'b0),
    .snp_o            (),
    .answer_valid_i   (1'b0),
    .answer_ready_o   (),
    .answer_i         ('0),
    .data_valid_i     (p_data_valid),
    .data_ready_o     (p_data_ready),
    .data_i           (p_data),
    .err_o            (p_link_err),
    .perf_o           (),
    .reads_open_o     ()
  );

  fb_databuf #(
    .dat_flit_t(fb_dat_flit_t)
  ) u_path_buf (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_i         (1'b1),
    .snoop_expect_i      (p_snoop_expect),
    .write_expect_i      ('0),
    .evict_expect_i      ('0),
    .atomic_expect_i     ('0),
    .dat_in_valid_i      (p_dat_in_valid),
    .dat_in_flit_i       (p_dat_in_flit),
    .dat_in_credit_o     (p_dat_in_credit),
    .dat_out_valid_o     (p_dat_out_valid),
    .dat_out_flit_o      (p_dat_out_flit),
    .dat_out_credit_i    (p_dat_out_credit),
    .arrival_valid_o     (p_arrival_valid),
    .arrival_o           (p_arrival),
    .link_dat_valid_i    (p_dat_valid),
    .link_dat_slot_i     (p_dat_slot),
    .link_dat_i          (p_dat),
    .link_dat_free_o     (p_dat_free),
    .link_arrival_valid_o(p_link_arrival_valid),
    .link_arrival_o      (p_link_arrival),
    .clear_valid_i       ({p_bi_clear_valid, p_trk_clear_valid}),
    .clear_slot_i        ({p_bi_clear_slot, p_trk_clear_slot}),
    .send_valid_i        (p_send_valid),
    .send_i              (p_send),
    .send_ready_o        (p_send_ready),
    .sent_valid_o        (p_sent_valid),
    .sent_slot_o         (p_sent_slot),
    .bi_send_valid_i     (p_bi_send_valid),
    .bi_send_i           (p_bi_send),
    .bi_send_ready_o     (p_bi_send_ready),
    .bi_sent_valid_o     (p_bi_sent_valid),
    .bi_sent_slot_o      (p_bi_sent_slot),
    .link_out_credit_i   (p_ldat_out_credit),
    .link_out_valid_o    (p_data_valid),
    .link_out_flit_o     (p_data),
    .link_out_ready_i    (p_data_ready),
    .mem_wr_valid_i      (1'b0),
    .mem_wr_slot_i       ('0),
    .mem_wr_beat_i       (1'b0),
    .mem_wr_data_i       ('0),
    .mem_rd_valid_i      (1'b0),
    .mem_rd_slot_i       ('0),
    .mem_rd_beat_i       (1'b0),
    .mem_rd_ready_o      (),
    .mem_rd_data_valid_o (),
    .mem_rd_data_o       (),
    .mem_rd_strb_o       (),
    .atom_rd_valid_i     (1'b0),
    .atom_rd_slot_i      ('0),
    .atom_rd_flit_i      (1'b0),
    .atom_rd_ready_o     (),
    .atom_rd_data_valid_o(),
    .atom_rd_data_o      (),
    .atom_wr_valid_i     (1'b0),
    .atom_wr_slot_i      ('0),
    .atom_wr_flit_i      (1'b0),
    .atom_wr_data_i      ('0),
    .atom_wr_ready_o     (),
    .atom_result_valid_o (p_atom_result_valid),
    .atom_result_slot_o  (),
    .atom_result_flit_o  (),
    .atom_result_data_i  ('0),
    .atom_result_be_i    ('0),
    .err_o               (p_buf_err),
    .link_err_o          (p_buf_link_err)
  );

  fb_backinv #(
    .req_flit_t(fb_req_flit_t),
    .rsp_flit_t(fb_rsp_flit_t)
  ) u_path_backinv (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .cfg_i                   (path_cfg),
    .free_count_o            (p_bi_free),
    .req_valid_i             (p_bi_in_valid),
    .req_i                   (p_bi_in),
    .wait_i                  ('0),
    .turn_o                  (),
    .turn_wait_o             (),
    .line_valid_o            (),
    .line_o                  (),
    .release_valid_o         (p_bi_release_valid),
    .release_line_o          (p_bi_release_line),
    .job_valid_o             (p_job_valid),
    .job_o                   (p_job),
    .snp_done_valid_i        (p_snp_done_valid),
    .snp_done_slot_i         (p_snp_done_slot),
    .snp_done_summary_i      (p_snp_done_summary),
    .buf_clear_valid_o       (p_bi_clear_valid),
    .buf_clear_slot_o        (p_bi_clear_slot),
    .mem_wr_valid_o          (p_mem_wr_valid),
    .mem_wr_o                (),
    .mem_wr_ready_i          (1'b1),
    .mem_wr_done_valid_i     (1'b0),
    .mem_wr_done_slot_i      ('0),
    .link_req_valid_o        (p_bi_req_valid),
    .link_req_ready_i        (p_bi_req_ready),
    .link_req_o              (p_bi_req),
    .link_req_slot_o         (p_bi_req_slot),
    .link_expect_o           (p_bi_expect),
    .link_rsp_valid_i        (p_rsp_valid && slot_is_backinv(p_rsp_slot)),
    .link_rsp_slot_i         (p_rsp_slot),
    .link_rsp_i              (p_rsp),
    .link_retry_valid_i      (p_retry_valid && slot_is_backinv(p_retry_slot)),
    .link_retry_slot_i       (p_retry_slot),
    .link_grant_valid_i      (p_grant_valid),
    .link_grant_class_i      (p_grant_class),
    .link_retried_o          (p_bi_retried),
    .line_given_valid_i      (p_given_valid),
    .line_given_slot_i       (p_given_slot),
    .link_pass_o             (p_bi_pass),
    .link_pass_dirty_o       (p_bi_pass_dirty),
    .mon_clear_valid_o       (p_mon_clear_valid),
    .mon_clear_line_o        (p_mon_clear_line),
    .dat_send_valid_o        (p_bi_send_valid),
    .dat_send_o              (p_bi_send),
    .dat_send_ready_i        (p_bi_send_ready),
    .dat_sent_valid_i        (p_bi_sent_valid),
    .dat_sent_slot_i         (p_bi_sent_slot),
    .sweep_cmd_valid_i       (1'b0),
    .sweep_cmd_i             ('0),
    .sweep_busy_o            (),
    .sweep_done_o            (),
    .sweep_valid_o           (),
    .sweep_op_o              (),
    .sweep_ready_i           ('0),
    .sweep_result_valid_i    ('0),
    .sweep_result_set_i      ('0),
    .sweep_result_done_ways_i('0),
    .sweep_result_complete_i ('0),
    .idle_o                  ()
  );

  // TEST CONTROL
  string test_name;
  string label;
  int unsigned seed;
  int unsigned errors = 0;
  string first_error = "";
  string case_name = "";

  function automatic void fail(string message);
    errors++;
    if (first_error == "") first_error = message;
    $display("ERROR cycle %0d: %s: %s", now, case_name, message);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %s: %0d errors, first: %s", label, errors, first_error);
      $fatal(1, "stopping after %0d errors", errors);
    end
  endfunction

  // An unknown result fails too
  function automatic void check(logic ok, string what);
    if (ok !== 1'b1) fail(what);
  endfunction

  // REMOTE HOME SIDE
  // Credits the bench holds for the link inputs, and credits it has given for the link outputs
  int lsnp_credits = 0;
  int lrsp_in_credits = 0;
  int ldat_in_credits = 0;
  int lreq_given = 0;
  int lrsp_out_given = 0;
  int ldat_out_given = 0;
  int lsnp_returned = 0;
  int lrsp_in_returned = 0;
  int ldat_in_returned = 0;

  // Output credit policy: the remote returns a credit for every flit it takes, after this many
  // cycles, while out_credit_hold is clear
  int unsigned out_credit_delay = 2;
  bit out_credit_hold = 1'b0;
  longint lreq_return_at[$];
  longint lrsp_return_at[$];
  longint ldat_return_at[$];

  fb_req_flit_t lreqs[$];
  fb_rsp_flit_t lrsp_outs[$];
  fb_dat_flit_t ldat_outs[$];

  // SLICE SIDE
  fb_snp_flit_t snoops[$];
  longint snoop_cycles[$];
  fb_rsp_flit_t rsps[$];
  slot_t rsp_slots[$];
  fb_dat_flit_t dats[$];
  slot_t dat_slots[$];
  slot_t retry_slots[$];
  class_t retry_classes[$];
  class_t grant_classes[$];
  err_event_t errs[$];
  int unsigned perf_count[7];
  longint reads_sum = 0;
  longint lreq_port_at[int];  // cycle of the last LREQ flit of each slot
  longint read_end_at[int];  // cycle of the answer that ends each slot's read
  longint lsnp_port_at[int];  // cycle of the last LSNP flit of each slot
  longint lrsp_in_at[$];
  longint lrsp_out_at[$];
  longint rsp_at[$];
  int unsigned snp_ready_percent = 100;

  // Queues the bench drives from, one flit a cycle each
  fb_snp_flit_t lsnp_send[$];
  fb_rsp_flit_t lrsp_in_send[$];
  fb_dat_flit_t ldat_in_send[$];
  fb_req_flit_t req_send[$];
  fb_req_flit_t bi_req_send[$];
  bit lreq_from_bi[$];  // source of each LREQ flit, by the handshake order
  bit req_source_seen[$];
  bit hold_dat_free = 1'b0;  // the data buffer keeps every flit passed on
  int dat_kept = 0;  // flits passed on and not yet freed
  fb_rsp_flit_t answer_send[$];
  fb_dat_flit_t data_send[$];
  bit ignore_credit = 1'b0;  // send link input flits without credits

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Link outputs, each against a credit the bench gave
      if (lreq_valid_o) begin
        lreqs.push_back(lreq_flit_o);
        req_source_seen.push_back(int'(lreq_flit_o.txn_id) >= TrkEntries);
        lreq_port_at[int'(lreq_flit_o.txn_id)] = now;
        check(lreq_given > 0, "LREQ flit without a credit");
        lreq_given--;
        lreq_return_at.push_back(now + out_credit_delay);
      end
      if (lrsp_out_valid_o) begin
        lrsp_outs.push_back(lrsp_out_flit_o);
        lrsp_out_at.push_back(now);
        check(lrsp_out_given > 0, "LRSP out flit without a credit");
        lrsp_out_given--;
        lrsp_return_at.push_back(now + out_credit_delay);
      end
      if (ldat_out_valid_o) begin
        ldat_outs.push_back(ldat_out_flit_o);
        check(ldat_out_given > 0, "LDAT out flit without a credit");
        ldat_out_given--;
        ldat_return_at.push_back(now + out_credit_delay);
      end
      if (lreq_credit_i) lreq_given++;
      if (lrsp_out_credit_i) lrsp_out_given++;
      if (ldat_out_credit_i) ldat_out_given++;
      check(lreq_given <= OutCreditMax && lrsp_out_given <= OutCreditMax &&
            ldat_out_given <= OutCreditMax, "testbench: output credits above OutCreditMax");

      // Input credits
      if (lsnp_credit_o) begin
        lsnp_credits++;
        lsnp_returned++;
      end
      if (lrsp_in_credit_o) begin
        lrsp_in_credits++;
        lrsp_in_returned++;
      end
      if (ldat_in_credit_o) begin
        ldat_in_credits++;
        ldat_in_returned++;
      end
      check(lsnp_credits <= SnoopDepth, $sformatf("%0d LSNP credits held", lsnp_credits));
      check(lrsp_in_credits <= RspInCredits, $sformatf("%0d LRSP in credits held", lrsp_in_credits));
      check(ldat_in_credits <= DatInCredits, $sformatf("%0d LDAT in credits held", ldat_in_credits));
      if (lsnp_valid_i && !ignore_credit) lsnp_credits--;
      if (lrsp_in_valid_i && !ignore_credit) lrsp_in_credits--;
      if (ldat_in_valid_i && !ignore_credit) ldat_in_credits--;
      if (ldat_in_valid_i && ldat_in_flit_i.flit_idx) read_end_at[int'(ldat_in_flit_i.txn_id)] = now;
      if (lrsp_in_valid_i && lrsp_in_flit_i.opcode inside {RSP_COMP, RSP_RETRY_ACK}) begin
        read_end_at[int'(lrsp_in_flit_i.txn_id)] = now;
      end

      // Slice side
      if (snp_valid_o && snp_ready_i) begin
        snoops.push_back(snp_o);
        snoop_cycles.push_back(now);
      end
      if (lsnp_valid_i) lsnp_port_at[int'(lsnp_flit_i.slot)] = now;
      if (lrsp_in_valid_i) lrsp_in_at.push_back(now);
      if (rsp_valid_o) begin
        rsps.push_back(rsp_o);
        rsp_at.push_back(now);
        rsp_slots.push_back(rsp_slot_o);
      end
      if (dat_valid_o) begin
        dats.push_back(dat_o);
        dat_slots.push_back(dat_slot_o);
      end
      if (retry_valid_o) begin
        retry_slots.push_back(retry_slot_o);
        retry_classes.push_back(retry_class_o);
      end
      if (grant_valid_o) grant_classes.push_back(grant_class_o);
      check(($countones({rsp_valid_o, retry_valid_o, grant_valid_o})) <= 1,
            "two LRSP events in one cycle");
      if (err_o.valid) errs.push_back(err_o);
      for (int k = 0; k < 7; k++) begin
        if (perf_o[k]) perf_count[k]++;
      end
      reads_sum += reads_open_o;

      // Handshakes of the bench's own queues
      if (lsnp_valid_i) void'(lsnp_send.pop_front());
      if (lrsp_in_valid_i) void'(lrsp_in_send.pop_front());
      if (ldat_in_valid_i) void'(ldat_in_send.pop_front());
      if (req_valid_i && req_ready_o) void'(req_send.pop_front());
      if (bi_req_valid_i && bi_req_ready_o) void'(bi_req_send.pop_front());
      if (dat_valid_o) dat_kept++;
      if (dat_free_i) dat_kept--;
      if (answer_valid_i && answer_ready_o) void'(answer_send.pop_front());
      if (data_valid_i && data_ready_o) void'(data_send.pop_front());
    end
  end

  // Inputs change after the falling edge
  always @(negedge clk_i) begin
    lreq_credit_i = 1'b0;
    lrsp_out_credit_i = 1'b0;
    ldat_out_credit_i = 1'b0;
    if (rst_ni && !out_credit_hold) begin
      if (lreq_return_at.size() > 0 && lreq_return_at[0] <= now) begin
        void'(lreq_return_at.pop_front());
        lreq_credit_i = 1'b1;
      end
      if (lrsp_return_at.size() > 0 && lrsp_return_at[0] <= now) begin
        void'(lrsp_return_at.pop_front());
        lrsp_out_credit_i = 1'b1;
      end
      if (ldat_return_at.size() > 0 && ldat_return_at[0] <= now) begin
        void'(ldat_return_at.pop_front());
        ldat_out_credit_i = 1'b1;
      end
    end

    lsnp_valid_i = 1'b0;
    lsnp_flit_i = '0;
    if (lsnp_send.size() > 0 && (ignore_credit || lsnp_credits > 0)) begin
      lsnp_valid_i = 1'b1;
      lsnp_flit_i = lsnp_send[0];
    end
    lrsp_in_valid_i = 1'b0;
    lrsp_in_flit_i = '0;
    if (lrsp_in_send.size() > 0 && (ignore_credit || lrsp_in_credits > 0)) begin
      lrsp_in_valid_i = 1'b1;
      lrsp_in_flit_i = lrsp_in_send[0];
    end
    ldat_in_valid_i = 1'b0;
    ldat_in_flit_i = '0;
    if (ldat_in_send.size() > 0 && (ignore_credit || ldat_in_credits > 0)) begin
      ldat_in_valid_i = 1'b1;
      ldat_in_flit_i = ldat_in_send[0];
    end

    req_valid_i = (req_send.size() > 0);
    req_i = req_valid_i ? req_send[0] : '0;
    req_slot_i = req_valid_i ? slot_t'(req_send[0].txn_id) : '0;
    bi_req_valid_i = (bi_req_send.size() > 0);
    bi_req_i = bi_req_valid_i ? bi_req_send[0] : '0;
    bi_req_slot_i = bi_req_valid_i ? slot_t'(bi_req_send[0].txn_id) : '0;
    // The data buffer frees one flit a cycle, a cycle after it arrives
    dat_free_i = !hold_dat_free && (dat_kept > 0);
    answer_valid_i = (answer_send.size() > 0);
    answer_i = answer_valid_i ? answer_send[0] : '0;
    data_valid_i = (data_send.size() > 0);
    data_i = data_valid_i ? data_send[0] : '0;
    snp_ready_i = ($urandom_range(99) < snp_ready_percent);
  end

  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk_i);
  endtask

  // Waits until every bench queue is sent and the unit is quiet
  task automatic settle(int unsigned extra = 12);
    int unsigned guard = 0;
    while ((lsnp_send.size() + lrsp_in_send.size() + ldat_in_send.size() + req_send.size() +
            bi_req_send.size() + answer_send.size() + data_send.size()) != 0) begin
      cycles(1);
      guard++;
      if (guard > 3000) begin
        fail("bench queues did not drain");
        break;
      end
    end
    cycles(extra);
  endtask

  function automatic void clear_seen();
    lreqs = {};
    lrsp_outs = {};
    ldat_outs = {};
    snoops = {};
    snoop_cycles = {};
    rsps = {};
    rsp_slots = {};
    dats = {};
    dat_slots = {};
    retry_slots = {};
    retry_classes = {};
    grant_classes = {};
    errs = {};
    foreach (perf_count[k]) perf_count[k] = 0;
    reads_sum = 0;
    lreq_port_at.delete();
    read_end_at.delete();
    lsnp_port_at.delete();
    lrsp_in_at = {};
    lrsp_out_at = {};
    rsp_at = {};
    req_source_seen = {};
  endfunction

  // FLITS
  function automatic fb_snp_flit_t snoop(snp_op_e opcode, int slot, int line);
    fb_snp_flit_t flit = '0;
    flit.opcode = opcode;
    flit.tgt = LinkId;
    flit.slot = slot_t'(slot);
    flit.line = line_t'(line);
    if (opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN}) begin
      flit.fwd_agent = agent_t'(2);
      flit.fwd_txn_id = txn_t'(slot + 1);
    end
    return flit;
  endfunction

  function automatic fb_rsp_flit_t home_rsp(rsp_op_e opcode, int proxy_slot, int home_slot);
    fb_rsp_flit_t flit = '0;
    flit.opcode = opcode;
    flit.tgt = LinkId;
    flit.txn_id = txn_t'(proxy_slot);
    flit.slot = slot_t'(home_slot);
    flit.state = (opcode == RSP_COMP) ? ST_E : ST_I;
    return flit;
  endfunction

  function automatic fb_dat_flit_t home_dat(dat_op_e opcode, int proxy_slot, int home_slot, bit index);
    fb_dat_flit_t flit = '0;
    flit.opcode = opcode;
    flit.tgt = LinkId;
    flit.txn_id = txn_t'(proxy_slot);
    flit.slot = slot_t'(home_slot);
    flit.flit_idx = index;
    flit.state = ST_S;
    flit.be = '1;
    flit.data = {8{32'(proxy_slot * 1000 + home_slot * 2 + index)}};
    return flit;
  endfunction

  function automatic fb_req_flit_t request(req_op_e opcode, int slot, int line, bit first);
    fb_req_flit_t flit = '0;
    flit.opcode = opcode;
    flit.src = agent_t'(1);  // overwritten by the unit
    flit.txn_id = txn_t'(slot);  // the bench's driver takes the slot from here
    flit.addr = paddr_t'({line_t'(line), 6'h00});
    flit.qos = class_t'(slot % NumClasses);
    flit.allow_retry = first;
    flit.stash = 1'b1;  // cleared by the unit
    flit.stash_tgt = '1;
    return flit;
  endfunction

  function automatic void expect_errors(err_code_e code, int count);
    int seen = 0;
    foreach (errs[k]) begin
      if (errs[k].code == code) seen += 1 + int'(errs[k].extra);
      check(errs[k].irq && !errs[k].fatal, "link event without the interrupt, or fatal");
    end
    check(seen == count, $sformatf("%0d %s events, expected %0d", seen, code.name(), count));
  endfunction

  function automatic void expect_no_errors();
    check(errs.size() == 0, $sformatf("%0d error events, first %s", errs.size(),
                                      errs.size() ? errs[0].code.name() : "none"));
  endfunction

  // Opens the link: initialization done, remote ready, enable, in that order unless told
  task automatic open_link(bit enable_first = 1'b0);
    if (enable_first) begin
      link_cfg_i.enable = 1'b1;
      cycles(5);
    end
    init_done_i = 1'b1;
    cycles(5);
    link_ready_i = 1'b1;
    cycles(5);
    link_cfg_i.enable = 1'b1;
    cycles(SnoopDepth + 12);
  endtask

  // CASES
  // Nothing is returned or taken until both homes are ready and the link is enabled. Each gate is
  // held back in turn, and flits that arrive meanwhile are dropped as overruns.
  task automatic case_credits_at_start();
    case_name = "credits at start";
    cycles(10);
    check(!link_ready_o, "link_ready_o before initialization");
    check(lsnp_returned == 0 && lrsp_in_returned == 0 && ldat_in_returned == 0,
          "credits returned before initialization");

    // Output credits count from the first cycle after reset
    for (int k = 0; k < 3; k++) begin
      lreq_return_at.push_back(now);
      lrsp_return_at.push_back(now);
      ldat_return_at.push_back(now);
    end
    req_send.push_back(request(REQ_READ_SHARED, 3, 'h100, 1'b1));
    cycles(8);
    check(lreqs.size() == 1, "LREQ not sent on a credit given before the link opened");

    init_done_i = 1'b1;
    cycles(3);
    check(link_ready_o, "link_ready_o not set after initialization");
    link_cfg_i.enable = 1'b1;
    cycles(20);
    check(lsnp_returned == 0 && lrsp_in_returned == 0 && ldat_in_returned == 0,
          "credits returned before the remote home was ready");

    // Flits without credits are dropped, all three in one cycle and then one at a time
    ignore_credit = 1'b1;
    lsnp_send.push_back(snoop(SNP_SHARED, 4, 'h200));
    lrsp_in_send.push_back(home_rsp(RSP_COMP, 3, 9));
    ldat_in_send.push_back(home_dat(DAT_COMP_DATA, 3, 9, 1'b0));
    cycles(10);
    expect_errors(ERR_CREDIT_OVERRUN, 3);
    errs = {};
    begin
      fb_rsp_flit_t flit = home_rsp(RSP_COMP, 3, 9);
      fb_dat_flit_t data = home_dat(DAT_COMP_DATA, 3, 9, 1'b0);
      flit.src = agent_t'(5);
      data.src = agent_t'(6);
      lrsp_in_send.push_back(flit);
      cycles(4);
      ldat_in_send.push_back(data);
      cycles(4);
      lsnp_send.push_back(snoop(SNP_UNIQUE, 4, 'h201));
      cycles(6);
    end
    check(errs.size() == 3 && errs[0].agent == agent_t'(5) && errs[1].agent == agent_t'(6) &&
          errs[2].line == line_t'('h201), "overruns logged one at a time without the flit's src or line");
    ignore_credit = 1'b0;
    expect_errors(ERR_CREDIT_OVERRUN, 3);
    check(snoops.size() == 0 && rsps.size() == 0 && dats.size() == 0,
          "a flit was taken before the link opened");
    errs = {};

    link_ready_i = 1'b1;
    cycles(SnoopDepth + 12);
    check(lsnp_returned == SnoopDepth && lrsp_in_returned == RspInCredits &&
          ldat_in_returned == DatInCredits,
          $sformatf("%0d, %0d and %0d credits returned at start, expected %0d, %0d and %0d",
                    lsnp_returned, lrsp_in_returned, ldat_in_returned, SnoopDepth, RspInCredits,
                    DatInCredits));
    expect_no_errors();
    clear_seen();
  endtask

  // The sender of LSNP can fill the whole queue while the slice takes nothing, and every snoop then
  // reaches the slice once, in order, with one credit back for each
  task automatic case_snoop_flood();
    int unsigned first_ok;
    case_name = "snoop flood";
    open_link();
    snp_ready_percent = 0;
    for (int k = 0; k < SnoopDepth; k++) begin
      lsnp_send.push_back(snoop(snp_op_e'(k % 7), k, 'h1000 + k));
    end
    settle(20);
    check(lsnp_credits == 0, $sformatf("%0d LSNP credits left after the flood", lsnp_credits));
    check(snoops.size() == 0, "snoops taken while the slice was not ready");
    check(lsnp_returned == SnoopDepth, "a credit came back while the queue was full");

    // One more is an overrun
    ignore_credit = 1'b1;
    lsnp_send.push_back(snoop(SNP_SHARED, 0, 'h9999));
    cycles(4);
    ignore_credit = 1'b0;
    expect_errors(ERR_CREDIT_OVERRUN, 1);
    errs = {};

    snp_ready_percent = 100;
    cycles(SnoopDepth + 20);
    check(snoops.size() == SnoopDepth, $sformatf("%0d snoops drained, expected %0d", snoops.size(),
                                                 SnoopDepth));
    first_ok = 1;
    foreach (snoops[k]) begin
      if (snoops[k] !== snoop(snp_op_e'(k % 7), k, 'h1000 + k) && first_ok) begin
        fail($sformatf("snoop %0d drained as slot %0d line %0h", k, snoops[k].slot, snoops[k].line));
        first_ok = 0;
      end
    end
    // A full drain leaves at one snoop per cycle
    if (snoops.size() == SnoopDepth) begin
      check(snoop_cycles[SnoopDepth-1] - snoop_cycles[0] == SnoopDepth - 1,
            $sformatf("drain of %0d snoops took %0d cycles", SnoopDepth,
                      snoop_cycles[SnoopDepth-1] - snoop_cycles[0] + 1));
    end
    check(lsnp_credits == SnoopDepth, $sformatf("%0d LSNP credits after the drain", lsnp_credits));
    check(perf_count[6] == SnoopDepth, $sformatf("%0d snoops counted in PERF28", perf_count[6]));
    expect_no_errors();
    clear_seen();
  endtask

  // Snoops arrive every cycle while the slice takes them at random. Nothing is lost, duplicated or
  // reordered, whatever the banks of the writes and reads.
  task automatic case_snoop_stream();
    int unsigned total = 4 * SnoopDepth + 37;
    int unsigned bad = 0;
    case_name = "snoop stream";
    open_link();
    snp_ready_percent = 70;
    for (int k = 0; k < total; k++) begin
      lsnp_send.push_back(snoop(snp_op_e'(k % 7), k % NumSlots, 'h4000 + k));
    end
    settle(10);
    snp_ready_percent = 100;
    cycles(SnoopDepth + 10);
    check(snoops.size() == total, $sformatf("%0d snoops, expected %0d", snoops.size(), total));
    foreach (snoops[k]) begin
      if (snoops[k].line !== line_t'('h4000 + k) && bad++ == 0) begin
        fail($sformatf("snoop %0d has line %0h", k, snoops[k].line));
      end
    end
    check(lsnp_credits == SnoopDepth, $sformatf("%0d LSNP credits after the stream", lsnp_credits));

    // At full rate on both sides one snoop leaves per cycle
    clear_seen();
    for (int k = 0; k < 3 * SnoopDepth; k++) begin
      lsnp_send.push_back(snoop(SNP_UNIQUE, k % NumSlots, 'h8000 + k));
    end
    settle(10);
    check(snoops.size() == 3 * SnoopDepth, $sformatf("%0d snoops at full rate", snoops.size()));
    if (snoops.size() == 3 * SnoopDepth) begin
      check(snoop_cycles[3*SnoopDepth-1] - snoop_cycles[0] <= 3 * SnoopDepth + 2,
            $sformatf("%0d snoops at full rate took %0d cycles", 3 * SnoopDepth,
                      snoop_cycles[3*SnoopDepth-1] - snoop_cycles[0] + 1));
    end
    expect_no_errors();
    clear_seen();
  endtask

  // Stash offers are declined at once and never reach the slice, snoops for another agent and
  // malformed snoops get RSP_SNP_RESP I. Each is logged, and each credit comes back.
  task automatic case_stash_decline();
    case_name = "stash decline";
    open_link();
    for (int k = 0; k < OutCreditMax; k++) lrsp_return_at.push_back(now);
    lsnp_send.push_back(snoop(SNP_STASH_SHARED, 11, 'h300));
    lsnp_send.push_back(snoop(SNP_SHARED, 12, 'h301));
    lsnp_send.push_back(snoop(SNP_STASH_UNIQUE, NumSlots - 1, 'h302));
    begin
      fb_snp_flit_t other = snoop(SNP_UNIQUE, 14, 'h303);
      fb_snp_flit_t bad_op = snoop(SNP_SHARED, 15, 'h304);
      other.tgt = LinkId + 1'b1;
      bad_op.opcode = snp_op_e'(4'd9);
      lsnp_send.push_back(other);
      lsnp_send.push_back(bad_op);
    end
    settle(20);
    check(snoops.size() == 1 && snoops[0].slot == slot_t'(12), "only the plain snoop reaches the slice");
    check(snoop_cycles.size() == 1 && snoop_cycles[0] - lsnp_port_at[12] == 4,
          "a snoop into the empty queue did not reach the slice 4 cycles after the port");
    check(lrsp_out_at.size() > 0 && lrsp_out_at[0] - lsnp_port_at[11] == 3,
          "a decline with a credit held did not leave 3 cycles after its snoop");
    check(lrsp_outs.size() == 4, $sformatf("%0d own answers, expected 4", lrsp_outs.size()));
    if (lrsp_outs.size() == 4) begin
      check(lrsp_outs[0].opcode == RSP_STASH_DECLINE && lrsp_outs[0].slot == slot_t'(11) &&
            lrsp_outs[0].src == LinkId, "SNP_STASH_SHARED not declined with its slot and our id");
      check(lrsp_outs[1].opcode == RSP_STASH_DECLINE && lrsp_outs[1].slot == slot_t'(NumSlots - 1),
            "SNP_STASH_UNIQUE not declined");
      check(lrsp_outs[2].opcode == RSP_SNP_RESP && lrsp_outs[2].state == ST_I &&
            lrsp_outs[2].slot == slot_t'(14) && lrsp_outs[2].src == LinkId,
            "snoop for another agent not answered RSP_SNP_RESP I");
      check(lrsp_outs[3].opcode == RSP_SNP_RESP && lrsp_outs[3].slot == slot_t'(15),
            "malformed snoop not answered");
    end
    expect_errors(ERR_LINK_UNEXPECTED, 4);
    begin
      line_t logged[$];
      foreach (errs[k]) if (errs[k].code == ERR_LINK_UNEXPECTED) logged.push_back(errs[k].line);
      check(logged.size() == 4 && logged[0] == line_t'('h300) && logged[1] == line_t'('h302) &&
            logged[2] == line_t'('h303) && logged[3] == line_t'('h304),
            "own answers not logged with the lines of their snoops");
    end
    check(lsnp_credits == SnoopDepth, $sformatf("%0d LSNP credits after the answers", lsnp_credits));
    clear_seen();

    // A flood of offers while LRSP out has no credit waits in the own answers, and each credit
    // comes back as its decline leaves
    out_credit_hold = 1'b1;
    cycles(OutCreditMax + 4);
    begin
      int held = lrsp_out_given;
      for (int k = 0; k < SnoopDepth; k++) lsnp_send.push_back(snoop(SNP_STASH_UNIQUE, k, 'h500 + k));
      settle(10);
      check(lrsp_outs.size() == held, $sformatf("%0d declines sent on %0d credits", lrsp_outs.size(),
                                                held));
      check(lsnp_credits == held, $sformatf("%0d LSNP credits with %0d declines sent", lsnp_credits,
                                             held));
    end
    out_credit_hold = 1'b0;
    cycles(3 * SnoopDepth + 20);
    check(lrsp_outs.size() == SnoopDepth, $sformatf("%0d declines, expected %0d", lrsp_outs.size(),
                                                     SnoopDepth));
    foreach (lrsp_outs[k]) begin
      check(lrsp_outs[k].opcode == RSP_STASH_DECLINE && lrsp_outs[k].slot == slot_t'(k),
            $sformatf("decline %0d for slot %0d", k, lrsp_outs[k].slot));
    end
    check(lsnp_credits == SnoopDepth, $sformatf("%0d LSNP credits after the declines", lsnp_credits));
    check(snoops.size() == 0, "an offer reached the slice");
    clear_seen();
  endtask

  // Answers by slot: only slots that the slice marks pass, the rest are dropped and logged
  task automatic case_unexpected_slot();
    case_name = "unexpected slot";
    open_link();
    expect_i = '0;
    expect_i[7] = 1'b1;
    expect_i[NumSlots-1] = 1'b1;
    lrsp_in_send.push_back(home_rsp(RSP_COMP_DBID, 7, 33));
    lrsp_in_send.push_back(home_rsp(RSP_COMP, 8, 33));
    lrsp_in_send.push_back(home_rsp(RSP_COMP, NumSlots, 33));
    begin
      fb_rsp_flit_t other = home_rsp(RSP_COMP, 7, 34);
      fb_rsp_flit_t agent_op = home_rsp(RSP_SNP_RESP, 7, 35);
      other.tgt = LinkId - 1'b1;
      lrsp_in_send.push_back(other);
      lrsp_in_send.push_back(agent_op);
    end
    ldat_in_send.push_back(home_dat(DAT_COMP_DATA, NumSlots - 1, 40, 1'b0));
    ldat_in_send.push_back(home_dat(DAT_COMP_DATA, NumSlots - 1, 40, 1'b1));
    ldat_in_send.push_back(home_dat(DAT_COMP_DATA, 9, 41, 1'b0));
    ldat_in_send.push_back(home_dat(DAT_SNP_RESP_DATA, 7, 42, 1'b0));
    ldat_in_send.push_back(home_dat(DAT_ATOMIC_RESULT, 7, 43, 1'b0));
    settle(10);
    check(rsps.size() == 1 && rsp_slots[0] == slot_t'(7) && rsps[0].opcode == RSP_COMP_DBID &&
          rsps[0].slot == slot_t'(33), "RSP_COMP_DBID for slot 7 not passed on by slot");
    check(rsp_at.size() == 1 && lrsp_in_at.size() > 0 && rsp_at[0] - lrsp_in_at[0] == 2,
          "a response did not reach the slice 2 cycles after the port");
    check(dats.size() == 3, $sformatf("%0d data flits passed, expected 3", dats.size()));
    if (dats.size() == 3) begin
      check(dat_slots[0] == slot_t'(NumSlots - 1) && dat_slots[1] == slot_t'(NumSlots - 1) &&
            dats[0] == home_dat(DAT_COMP_DATA, NumSlots - 1, 40, 1'b0) &&
            dats[1] == home_dat(DAT_COMP_DATA, NumSlots - 1, 40, 1'b1),
            "grant data not passed on whole and by slot");
      check(dat_slots[2] == slot_t'(7) && dats[2].opcode == DAT_ATOMIC_RESULT,
            "atomic result not passed on");
    end
    expect_errors(ERR_LINK_UNEXPECTED, 6);
    check(lrsp_in_credits == RspInCredits && ldat_in_credits == DatInCredits,
          "a dropped flit kept its credit");
    expect_i = '0;
    clear_seen();
  endtask

  // Error responses and flagged data are passed on and logged
  task automatic case_error_response();
    fb_rsp_flit_t comp;
    fb_dat_flit_t flagged;
    case_name = "error response";
    open_link();
    expect_i = '0;
    expect_i[20] = 1'b1;
    expect_i[21] = 1'b1;
    comp = home_rsp(RSP_COMP, 20, 5);
    comp.err = 1'b1;
    lrsp_in_send.push_back(comp);
    flagged = home_dat(DAT_COMP_DATA, 21, 6, 1'b0);
    flagged.err = 1'b1;
    ldat_in_send.push_back(flagged);
    flagged.flit_idx = 1'b1;
    ldat_in_send.push_back(flagged);
    settle(10);
    check(rsps.size() == 1 && rsps[0] == comp, "error response not passed on");
    check(dats.size() == 2 && dats[0].err && dats[1].err, "flagged data not passed on flagged");
    expect_errors(ERR_LINK_ERR_RESP, 3);
    expect_i = '0;
    clear_seen();
  endtask

  // RSP_RETRY_ACK and RSP_CREDIT_GRANT become events, and the resend counts only as a retry
  task automatic case_retry_grant();
    fb_rsp_flit_t grant;
    case_name = "retry and grant";
    open_link();
    for (int k = 0; k < 8; k++) lreq_return_at.push_back(now);
    req_send.push_back(request(REQ_READ_UNIQUE, 30, 'h700, 1'b1));
    req_send.push_back(request(REQ_EVICT_DIRTY, 31, 'h701, 1'b1));
    settle(4);
    expect_i = '0;
    expect_i[30] = 1'b1;
    expect_i[31] = 1'b1;
    lrsp_in_send.push_back(home_rsp(RSP_RETRY_ACK, 30, 0));
    lrsp_in_send[$].qos = class_t'(2);
    grant = home_rsp(RSP_CREDIT_GRANT, 0, 0);
    grant.qos = class_t'(2);
    lrsp_in_send.push_back(grant);
    lrsp_in_send.push_back(home_rsp(RSP_RETRY_ACK, 32, 0));
    grant.tgt = LinkId + 1'b1;
    lrsp_in_send.push_back(grant);
    settle(6);
    check(retry_slots.size() == 1 && retry_slots[0] == slot_t'(30) && retry_classes[0] == class_t'(2),
          "retry of slot 30 in class 2 not reported");
    check(grant_classes.size() == 1 && grant_classes[0] == class_t'(2),
          "grant of class 2 not reported");
    check(rsps.size() == 0, "retry or grant passed on as a response");
    expect_errors(ERR_LINK_UNEXPECTED, 2);
    errs = {};
    req_send.push_back(request(REQ_READ_UNIQUE, 30, 'h700, 1'b0));
    settle(4);
    check(lreqs.size() == 3 && !lreqs[2].allow_retry && lreqs[2].txn_id == txn_t'(30),
          "resend not sent with allow_retry clear");
    check(perf_count[0] == 1 && perf_count[2] == 1 && perf_count[5] == 1,
          $sformatf("PERF22 %0d, PERF24 %0d, PERF27 %0d, expected 1 each", perf_count[0],
                    perf_count[2], perf_count[5]));
    foreach (lreqs[k]) begin
      check(lreqs[k].src == LinkId && !lreqs[k].stash && lreqs[k].stash_tgt == '0,
            "LREQ src or stash fields not set by the unit");
    end
    expect_i = '0;
    expect_no_errors();
    clear_seen();
  endtask

  // Every link request type counts once in its counter, and PERF29 sums the read latency
  task automatic case_requests();
    req_op_e ops[] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_UPGRADE, REQ_WRITE_CLEAN,
                       REQ_EVICT_DIRTY, REQ_EVICT_CLEAN, REQ_CLEAN_SHARED, REQ_CLEAN_INVALID,
                       REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_ATOMIC};
    longint want = 0;
    case_name = "requests";
    open_link();

    // Four credits for twelve requests, each back 6 cycles after its flit
    out_credit_delay = 6;
    for (int k = 0; k < 4; k++) lreq_return_at.push_back(now);
    foreach (ops[k]) req_send.push_back(request(ops[k], 30 + k, 'h800 + k, 1'b1));
    cycles(12);
    check(lreqs.size() < ops.size(), "requests did not wait for credits");
    settle(6);
    out_credit_delay = 2;
    check(lreqs.size() == ops.size(), $sformatf("%0d LREQ flits, expected %0d", lreqs.size(),
                                                ops.size()));
    foreach (lreqs[k]) begin
      fb_req_flit_t want = request(ops[k], 30 + k, 'h800 + k, 1'b1);
      want.src = LinkId;
      want.stash = 1'b0;
      want.stash_tgt = '0;
      check(lreqs[k] == want, $sformatf("LREQ %0d is %p", k, lreqs[k]));
    end
    check(perf_count[0] == 3 && perf_count[1] == 1 && perf_count[2] == 2 && perf_count[3] == 1 &&
          perf_count[4] == 5, $sformatf("request counters %0d %0d %0d %0d %0d", perf_count[0],
          perf_count[1], perf_count[2], perf_count[3], perf_count[4]));

    // Close the three reads, 30, 50 and 70 cycles after the last LREQ flit, with a completion
    // for the third
    expect_i = '0;
    expect_i[30] = 1'b1;
    expect_i[31] = 1'b1;
    expect_i[32] = 1'b1;
    cycles(28);
    ldat_in_send.push_back(home_dat(DAT_COMP_DATA, 30, 1, 1'b0));
    ldat_in_send.push_back(home_dat(DAT_COMP_DATA, 30, 1, 1'b1));
    cycles(19);
    ldat_in_send.push_back(home_dat(DAT_COMP_DATA, 31, 2, 1'b0));
    ldat_in_send.push_back(home_dat(DAT_COMP_DATA, 31, 2, 1'b1));
    cycles(20);
    lrsp_in_send.push_back(home_rsp(RSP_COMP, 32, 3));
    settle(10);
    check(reads_open_o == '0, "a read still counted after its answer");
    for (int k = 30; k <= 32; k++) want += read_end_at[k] - lreq_port_at[k];
    check(reads_sum == want && want > 150, $sformatf("PERF29 summed %0d read cycles, expected %0d",
                                                     reads_sum, want));
    expect_i = '0;
    expect_no_errors();
    clear_seen();
  endtask

  // Both outputs under backpressure: the slice's answers and the unit's declines share LRSP out,
  // and neither output sends without a credit or reorders a source's flits
  task automatic case_out_backpressure();
    int unsigned answers = 40;
    int unsigned declines = 30;
    int unsigned bad = 0;
    int next_answer = 0;
    int next_decline = 0;
    case_name = "output backpressure";
    open_link();
    out_credit_delay = 9;
    for (int k = 0; k < 3; k++) begin
      lrsp_return_at.push_back(now);
      ldat_return_at.push_back(now);
    end
    for (int k = 0; k < answers; k++) begin
      fb_rsp_flit_t answer = '0;
      fb_dat_flit_t data = home_dat(DAT_SNP_RESP_DATA, k, k, k[0]);
      answer.opcode = (k % 3 == 0) ? RSP_COMP_ACK : RSP_SNP_RESP;
      answer.slot = slot_t'(k);
      answer.state = ST_S;
      answer_send.push_back(answer);
      data.src = '0;
      data.tgt = '0;
      data_send.push_back(data);
    end
    for (int k = 0; k < declines; k++) lsnp_send.push_back(snoop(SNP_STASH_SHARED, k, 'h900 + k));
    settle(40);
    out_credit_delay = 2;
    check(lrsp_outs.size() == answers + declines, $sformatf("%0d LRSP out flits, expected %0d",
                                                            lrsp_outs.size(), answers + declines));
    check(ldat_outs.size() == answers, $sformatf("%0d LDAT out flits, expected %0d",
                                                 ldat_outs.size(), answers));
    foreach (lrsp_outs[k]) begin
      check(lrsp_outs[k].src == LinkId, "LRSP out without our id");
      if (lrsp_outs[k].opcode == RSP_STASH_DECLINE) begin
        if (lrsp_outs[k].slot !== slot_t'(next_decline) && bad++ == 0) fail("declines reordered");
        next_decline++;
      end else begin
        if (lrsp_outs[k].slot !== slot_t'(next_answer) && bad++ == 0) fail("answers reordered");
        next_answer++;
      end
    end
    foreach (ldat_outs[k]) begin
      fb_dat_flit_t want = home_dat(DAT_SNP_RESP_DATA, k, k, k[0]);
      want.src = LinkId;
      want.tgt = '0;
      if (ldat_outs[k] !== want && bad++ == 0) fail($sformatf("LDAT out flit %0d changed", k));
    end
    check(lsnp_credits == SnoopDepth, "LSNP credits not back after the declines");
    expect_errors(ERR_LINK_UNEXPECTED, declines);
    clear_seen();

    // With declines and answers both waiting when credits come back, the two take turns
    out_credit_hold = 1'b1;
    cycles(OutCreditMax + 4);
    begin
      int held = lrsp_out_given;
      for (int k = 0; k < held; k++) lsnp_send.push_back(snoop(SNP_STASH_SHARED, k, 'ha80 + k));
      settle(4);
    end
    check(lrsp_out_given == 0, "testbench: LRSP out credits left before the turns");
    clear_seen();
    for (int k = 0; k < 10; k++) lsnp_send.push_back(snoop(SNP_STASH_SHARED, k, 'ha00 + k));
    settle(4);
    for (int k = 0; k < 10; k++) begin
      fb_rsp_flit_t answer = '0;
      answer.opcode = RSP_SNP_RESP;
      answer.slot = slot_t'(k);
      answer_send.push_back(answer);
    end
    cycles(2);
    out_credit_hold = 1'b0;
    settle(30);
    check(lrsp_outs.size() == 20, $sformatf("%0d LRSP out flits, expected 20", lrsp_outs.size()));
    for (int k = 0; k + 1 < lrsp_outs.size(); k++) begin
      if ((lrsp_outs[k].opcode == lrsp_outs[k+1].opcode) && bad++ == 0) begin
        fail($sformatf("flits %0d and %0d of LRSP out are both %s while the other source waited", k,
                       k + 1, lrsp_outs[k].opcode.name()));
      end
    end
    clear_seen();
  endtask

  // Random traffic on every channel. Every LSNP flit leaves exactly once, to the slice or as an own
  // answer, in order. Every answer of the remote home is passed on or dropped as the slots that
  // wait decide, and every credit is back at the end.
  task automatic case_random();
    fb_snp_flit_t want_snoops[$];
    fb_rsp_flit_t want_own[$];
    fb_rsp_flit_t want_rsps[$];
    fb_dat_flit_t want_dats[$];
    fb_rsp_flit_t want_answers[$];
    slot_t want_retries[$];
    class_t want_grants[$];
    int want_errors = 0;
    int seen_errors = 0;
    int bad = 0;
    int next_own = 0;
    int next_answer = 0;
    case_name = "random";
    open_link();
    out_credit_delay = 4;
    for (int k = 0; k < OutCreditMax; k++) begin
      lrsp_return_at.push_back(now);
      ldat_return_at.push_back(now);
      lreq_return_at.push_back(now);
    end
    snp_ready_percent = 60;
    for (int s = 0; s < NumSlots; s++) expect_i[s] = ($urandom_range(1) == 1);

    for (int round = 0; round < 600; round++) begin
      // LSNP
      if ($urandom_range(99) < 60) begin
        int kind = $urandom_range(9);
        fb_snp_flit_t flit = snoop(snp_op_e'($urandom_range(6)), $urandom_range(NumSlots - 1),
                                   $urandom);
        fb_rsp_flit_t own = '0;
        own.src = LinkId;
        own.state = ST_I;
        own.fwd_state = ST_I;
        if (kind == 0) flit.opcode = ($urandom_range(1) == 1) ? SNP_STASH_SHARED : SNP_STASH_UNIQUE;
        if (kind == 1) flit.tgt = agent_t'($urandom_range(NumAgents - 4));
        if (kind == 2) flit.opcode = snp_op_e'($urandom_range(15, 9));
        lsnp_send.push_back(flit);
        if (kind <= 2) begin
          own.opcode = (flit.opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE}) ? RSP_STASH_DECLINE
                                                                               : RSP_SNP_RESP;
          own.slot = flit.slot;
          want_own.push_back(own);
          want_errors++;
        end else begin
          want_snoops.push_back(flit);
        end
      end

      // LRSP in
      if ($urandom_range(99) < 50) begin
        int slot = $urandom_range(NumSlots + 3);
        rsp_op_e ops[] = '{RSP_COMP, RSP_COMP_DBID, RSP_RETRY_ACK, RSP_CREDIT_GRANT, RSP_SNP_RESP};
        fb_rsp_flit_t flit = home_rsp(ops[$urandom_range(4)], slot, $urandom_range(NumSlots - 1));
        bit for_us = ($urandom_range(9) != 0);
        bit waits;
        flit.qos = class_t'($urandom_range(3));
        flit.err = ($urandom_range(9) == 0);
        if (!for_us) flit.tgt = LinkId + 1'b1;
        waits = (slot < NumSlots) && expect_i[slot];
        lrsp_in_send.push_back(flit);
        if (!for_us || flit.opcode == RSP_SNP_RESP) begin
          want_errors++;
        end else if (flit.opcode == RSP_CREDIT_GRANT) begin
          want_grants.push_back(flit.qos);
        end else if (!waits) begin
          want_errors++;
        end else if (flit.opcode == RSP_RETRY_ACK) begin
          want_retries.push_back(slot_t'(slot));
        end else begin
          want_rsps.push_back(flit);
          if (flit.err) want_errors++;
        end
      end

      // LDAT in
      if ($urandom_range(99) < 50) begin
        int slot = $urandom_range(NumSlots + 3);
        dat_op_e ops[] = '{DAT_COMP_DATA, DAT_ATOMIC_RESULT, DAT_COMP_DATA, DAT_EVICT_DATA};
        fb_dat_flit_t flit = home_dat(ops[$urandom_range(3)], slot, $urandom_range(NumSlots - 1),
                                      $urandom_range(1));
        bit for_us = ($urandom_range(9) != 0);
        flit.err = ($urandom_range(9) == 0);
        if (!for_us) flit.tgt = LinkId - 1'b1;
        ldat_in_send.push_back(flit);
        if (!for_us || flit.opcode == DAT_EVICT_DATA || slot >= NumSlots || !expect_i[slot]) begin
          want_errors++;
        end else begin
          want_dats.push_back(flit);
          if (flit.err) want_errors++;
        end
      end

      // Slice answers and data
      if ($urandom_range(99) < 30) begin
        fb_rsp_flit_t answer = '0;
        answer.opcode = ($urandom_range(1) == 1) ? RSP_COMP_ACK : RSP_SNP_RESP;
        answer.slot = slot_t'($urandom_range(NumSlots - 1));
        answer.txn_id = txn_t'(round);
        answer_send.push_back(answer);
        answer.src = LinkId;
        want_answers.push_back(answer);
      end
      if ($urandom_range(99) < 30) data_send.push_back(home_dat(DAT_SNP_RESP_DATA, round % 100, 0, 0));
      if ($urandom_range(99) < 20) begin
        req_send.push_back(request(req_op_e'($urandom_range(15)), $urandom_range(TrkEntries - 1),
                                   $urandom, $urandom_range(1)));
      end
      if ($urandom_range(99) < 10) begin
        bi_req_send.push_back(request(($urandom_range(1) == 1) ? REQ_EVICT_CLEAN : REQ_EVICT_DIRTY,
                                      $urandom_range(NumSlots - 1, TrkEntries), $urandom,
                                      $urandom_range(1)));
      end
      cycles(1);
    end
    settle(20);
    snp_ready_percent = 100;
    cycles(SnoopDepth + 40);

    check(snoops.size() == want_snoops.size(), $sformatf("%0d snoops at the slice, expected %0d",
                                                         snoops.size(), want_snoops.size()));
    foreach (snoops[k]) begin
      if (k < want_snoops.size() && snoops[k] !== want_snoops[k] && bad++ == 0) begin
        fail($sformatf("snoop %0d at the slice differs", k));
      end
    end
    foreach (lrsp_outs[k]) begin
      if (next_answer < want_answers.size() && lrsp_outs[k] === want_answers[next_answer]) begin
        next_answer++;
      end else if (next_own < want_own.size() && lrsp_outs[k] === want_own[next_own]) begin
        next_own++;
      end else if (bad++ == 0) begin
        fail($sformatf("LRSP out flit %0d (%s slot %0d) is neither the next answer nor the next own one",
                       k, lrsp_outs[k].opcode.name(), lrsp_outs[k].slot));
      end
    end
    check(next_answer == want_answers.size() && next_own == want_own.size(),
          $sformatf("%0d of %0d slice answers and %0d of %0d own answers sent", next_answer,
                    want_answers.size(), next_own, want_own.size()));
    check(rsps.size() == want_rsps.size(), $sformatf("%0d responses passed, expected %0d",
                                                     rsps.size(), want_rsps.size()));
    foreach (rsps[k]) begin
      if (k < want_rsps.size() && (rsps[k] !== want_rsps[k] || rsp_slots[k] !== slot_t'(rsps[k].txn_id))
          && bad++ == 0) fail($sformatf("response %0d differs", k));
    end
    check(dats.size() == want_dats.size(), $sformatf("%0d data flits passed, expected %0d",
                                                     dats.size(), want_dats.size()));
    foreach (dats[k]) begin
      if (k < want_dats.size() && dats[k] !== want_dats[k] && bad++ == 0) begin
        fail($sformatf("data flit %0d differs", k));
      end
    end
    check(retry_slots == want_retries, "retry events differ");
    check(grant_classes == want_grants, "grant events differ");
    foreach (errs[k]) seen_errors += 1 + int'(errs[k].extra);
    check(seen_errors == want_errors, $sformatf("%0d error events, expected %0d", seen_errors,
                                                want_errors));
    check(lsnp_credits == SnoopDepth && lrsp_in_credits == RspInCredits &&
          ldat_in_credits == DatInCredits, $sformatf("input credits %0d, %0d and %0d at the end",
          lsnp_credits, lrsp_in_credits, ldat_in_credits));
    out_credit_delay = 2;
    expect_i = '0;
    clear_seen();
  endtask

  // The back-invalidation port and the tracker port take turns while both wait, with one credit or
  // with many. A back-invalidation slot gets its answers and retries like a tracker slot.
  task automatic case_bi_requests();
    int bad = 0;
    int bi_seen = 0;
    case_name = "back-invalidation requests";
    open_link();

    // One credit at a time: the two sources alternate
    out_credit_delay = 3;
    lreq_return_at.push_back(now);
    for (int k = 0; k < 6; k++) begin
      req_send.push_back(request(REQ_READ_SHARED, 10 + k, 'h1000 + k, 1'b1));
      bi_req_send.push_back(request((k % 2) ? REQ_EVICT_CLEAN : REQ_EVICT_DIRTY, TrkEntries + k,
                                    'h2000 + k, 1'b1));
      bi_req_send[$].qos = '0;
    end
    settle(8);
    check(lreqs.size() == 12, $sformatf("%0d LREQ flits, expected 12", lreqs.size()));
    for (int k = 0; k + 1 < req_source_seen.size(); k++) begin
      if (req_source_seen[k] == req_source_seen[k+1] && bad++ == 0) begin
        fail($sformatf("LREQ flits %0d and %0d came from the same port while the other waited", k,
                       k + 1));
      end
    end
    foreach (lreqs[k]) begin
      int slot = int'(lreqs[k].txn_id);
      check(lreqs[k].src == LinkId && !lreqs[k].stash, "LREQ src or stash not set by the unit");
      if (slot >= TrkEntries) begin
        bi_seen++;
        check(lreqs[k].addr == paddr_t'({line_t'('h2000 + slot - TrkEntries), 6'h00}) &&
              lreqs[k].qos == '0, $sformatf("back-invalidation request of slot %0d changed", slot));
      end else begin
        check(lreqs[k].opcode == REQ_READ_SHARED, "tracker request changed");
      end
    end
    check(bi_seen == 6, $sformatf("%0d back-invalidation requests, expected 6", bi_seen));
    check(perf_count[0] == 6 && perf_count[2] == 3 && perf_count[3] == 3,
          $sformatf("PERF22 %0d, PERF24 %0d, PERF25 %0d, expected 6, 3 and 3", perf_count[0],
                    perf_count[2], perf_count[3]));
    clear_seen();

    // Many credits: the back-invalidation port alone streams one request a cycle
    for (int k = 0; k < 8; k++) lreq_return_at.push_back(now);
    for (int k = 0; k < 8; k++) begin
      bi_req_send.push_back(request(REQ_WRITE_CLEAN, TrkEntries + k, 'h3000 + k, 1'b1));
    end
    settle(8);
    check(lreqs.size() == 8, $sformatf("%0d LREQ flits, expected 8", lreqs.size()));

    // Answers and a retry of back-invalidation slots
    expect_i = '0;
    expect_i[TrkEntries + 2] = 1'b1;
    expect_i[TrkEntries + 3] = 1'b1;
    lrsp_in_send.push_back(home_rsp(RSP_COMP_DBID, TrkEntries + 2, 17));
    lrsp_in_send.push_back(home_rsp(RSP_RETRY_ACK, TrkEntries + 3, 0));
    lrsp_in_send.push_back(home_rsp(RSP_COMP, TrkEntries + 4, 0));
    settle(6);
    check(rsps.size() == 1 && rsp_slots[0] == slot_t'(TrkEntries + 2) && rsps[0].slot == slot_t'(17),
          "RSP_COMP_DBID of a back-invalidation slot not passed on");
    check(retry_slots.size() == 1 && retry_slots[0] == slot_t'(TrkEntries + 3),
          "retry of a back-invalidation slot not reported");
    expect_errors(ERR_LINK_UNEXPECTED, 1);
    expect_i = '0;
    out_credit_delay = 2;
    clear_seen();
  endtask

  // An LDAT in credit comes back only once the data buffer has taken the flit out of its queue
  task automatic case_ldat_free();
    case_name = "LDAT in credits freed by the data buffer";
    open_link();
    hold_dat_free = 1'b1;
    expect_i = '0;
    expect_i[5] = 1'b1;
    for (int k = 0; k < DatInCredits; k++) ldat_in_send.push_back(home_dat(DAT_COMP_DATA, 5, 3, k[0]));
    settle(10);
    check(dats.size() == DatInCredits, $sformatf("%0d data flits passed, expected %0d", dats.size(),
                                                 DatInCredits));
    check(ldat_in_credits == 0, $sformatf("%0d LDAT in credits back while the buffer held the flits",
                                          ldat_in_credits));
    // A dropped flit still gives its credit back at once
    hold_dat_free = 1'b0;
    settle(20);
    check(ldat_in_credits == DatInCredits, $sformatf("%0d LDAT in credits back, expected %0d",
                                                     ldat_in_credits, DatInCredits));
    hold_dat_free = 1'b1;
    ldat_in_send.push_back(home_dat(DAT_COMP_DATA, 6, 3, 1'b0));
    settle(10);
    check(ldat_in_credits == DatInCredits, "credit of a dropped flit not back");
    expect_errors(ERR_LINK_UNEXPECTED, 1);
    hold_dat_free = 1'b0;
    settle(4);
    expect_i = '0;
    clear_seen();
  endtask

  // Remote home and unit sides of the datapath bench
  localparam int unsigned RemoteBase = 'h100;  // map range 0, in 1 MiB units
  fb_rsp_flit_t p_lrsp_in_send[$];
  fb_dat_flit_t p_ldat_in_send[$];
  fb_dat_flit_t p_dat_in_send[$];
  dat_send_t p_send_queue[$];
  int p_lrsp_in_credits = 0;
  int p_ldat_in_credits = 0;
  int p_dat_in_credits = 0;
  int p_lreq_owed = OutCreditMax;
  int p_ldat_out_owed = OutCreditMax;
  int p_dat_out_owed = OutCreditMax;
  fb_req_flit_t p_lreqs[$];
  fb_dat_flit_t p_ldat_outs[$];
  fb_dat_flit_t p_dat_outs[$];
  dat_arrival_t p_link_arrivals[$];
  int p_arrivals = 0;
  snoop_job_t p_jobs[$];
  line_t p_releases[$];
  line_t p_mon_clears[$];
  err_event_t p_buf_link_errs[$];
  int p_mem_writes = 0;
  int p_atom_results = 0;
  int p_bi_sents = 0;
  bit p_retried_seen = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (p_lreq_valid) begin
        p_lreqs.push_back(p_lreq_flit);
        p_lreq_owed++;
      end
      if (p_ldat_out_valid) begin
        p_ldat_outs.push_back(p_ldat_out_flit);
        p_ldat_out_owed++;
      end
      if (p_dat_out_valid) begin
        p_dat_outs.push_back(p_dat_out_flit);
        p_dat_out_owed++;
      end
      if (p_link_arrival_valid) p_link_arrivals.push_back(p_link_arrival);
      if (p_arrival_valid) p_arrivals++;
      if (p_job_valid) p_jobs.push_back(p_job);
      if (p_bi_release_valid) p_releases.push_back(p_bi_release_line);
      if (p_mon_clear_valid) p_mon_clears.push_back(p_mon_clear_line);
      if (p_buf_link_err.valid) p_buf_link_errs.push_back(p_buf_link_err);
      if (p_mem_wr_valid) p_mem_writes++;
      if (p_atom_result_valid) p_atom_results++;
      if (p_bi_sent_valid) p_bi_sents++;
      if (p_bi_retried) p_retried_seen = 1'b1;
      if (p_lrsp_in_credit) p_lrsp_in_credits++;
      if (p_ldat_in_credit) p_ldat_in_credits++;
      if (p_dat_in_credit) p_dat_in_credits++;
      if (p_lrsp_in_valid) begin
        p_lrsp_in_credits--;
        void'(p_lrsp_in_send.pop_front());
      end
      if (p_ldat_in_valid) begin
        p_ldat_in_credits--;
        void'(p_ldat_in_send.pop_front());
      end
      if (p_dat_in_valid) begin
        p_dat_in_credits--;
        void'(p_dat_in_send.pop_front());
      end
      if (p_send_valid && p_send_ready) void'(p_send_queue.pop_front());
      check(!(p_data_valid && !p_data_ready), "datapath: LDAT out flit offered without a credit");
      check(!p_buf_err.valid, "datapath: DAT in event of the data buffer");
    end
  end

  always @(negedge clk_i) begin
    p_lreq_credit = 1'b0;
    p_ldat_out_credit = 1'b0;
    p_dat_out_credit = 1'b0;
    if (rst_ni && p_dat_out_owed > 0) begin
      p_dat_out_credit = 1'b1;
      p_dat_out_owed--;
    end
    if (rst_ni && p_lreq_owed > 0) begin
      p_lreq_credit = 1'b1;
      p_lreq_owed--;
    end
    if (rst_ni && p_ldat_out_owed > 0) begin
      p_ldat_out_credit = 1'b1;
      p_ldat_out_owed--;
    end
    p_lrsp_in_valid = (p_lrsp_in_send.size() > 0) && (p_lrsp_in_credits > 0);
    p_lrsp_in_flit = p_lrsp_in_valid ? p_lrsp_in_send[0] : '0;
    p_ldat_in_valid = (p_ldat_in_send.size() > 0) && (p_ldat_in_credits > 0);
    p_ldat_in_flit = p_ldat_in_valid ? p_ldat_in_send[0] : '0;
    p_dat_in_valid = (p_dat_in_send.size() > 0) && (p_dat_in_credits > 0);
    p_dat_in_flit = p_dat_in_valid ? p_dat_in_send[0] : '0;
    p_send_valid = (p_send_queue.size() > 0);
    p_send = p_send_valid ? p_send_queue[0] : '0;
  end

  function automatic void path_clear_seen();
    p_lreqs = {};
    p_ldat_outs = {};
    p_dat_outs = {};
    p_link_arrivals = {};
    p_arrivals = 0;
    p_jobs = {};
    p_releases = {};
    p_mon_clears = {};
    p_buf_link_errs = {};
    p_mem_writes = 0;
    p_atom_results = 0;
    p_bi_sents = 0;
    p_retried_seen = 1'b0;
  endfunction

  function automatic line_t remote_line(int index);
    return line_t'({MapAddrW'(RemoteBase + 2), 14'(index)});
  endfunction

  function automatic line_t local_line(int index);
    return line_t'({MapAddrW'(3), 14'(index)});
  endfunction

  // One precise sharer in either build's sharer field
  function automatic sharer_t one_sharer(agent_t agent);
    sharer_large_t pointers;
    if (!IsLarge) return sharer_t'(1) << agent;
    pointers = '0;
    pointers.ptr_valid[0] = 1'b1;
    pointers.payload[5:0] = 6'(agent);
    return sharer_t'(pointers);
  endfunction

  function automatic fb_rsp_flit_t path_rsp(rsp_op_e opcode, slot_t proxy_slot, int home_slot,
                                            class_t qos);
    fb_rsp_flit_t flit = '0;
    flit.opcode = opcode;
    flit.tgt = LinkId;
    flit.txn_id = txn_t'(proxy_slot);
    flit.slot = slot_t'(home_slot);
    flit.qos = qos;
    return flit;
  endfunction

  function automatic data_t line_data(int seed_value, bit index);
    return {8{32'(seed_value * 2 + int'(index))}};
  endfunction

  task automatic path_wait(string what, int unsigned limit, ref int count, input int want);
    int unsigned guard = 0;
    while (count < want) begin
      cycles(1);
      guard++;
      if (guard > limit) begin
        fail($sformatf("datapath: %s did not come", what));
        break;
      end
    end
  endtask

  task automatic path_open();
    int unsigned guard = 0;
    while ((p_lrsp_in_credits < RspInCredits || p_ldat_in_credits < DatInCredits ||
            p_dat_in_credits < DatInCredits) && guard < 200) begin
      cycles(1);
      guard++;
    end
    check(p_lrsp_in_credits == RspInCredits && p_ldat_in_credits == DatInCredits,
          "datapath: link input credits not returned at start");
  endtask

  // A back-invalidation from pipe 0, then its snoop job and the snoop data the bench sends for it
  task automatic path_backinv(backinv_req_t req, bit with_data, bit dirty, int data_seed,
                              output slot_t slot);
    p_bi_in_valid[0] = 1'b1;
    p_bi_in[0] = req;
    cycles(1);
    p_bi_in_valid = '0;
    p_bi_in = '0;
    for (int k = 0; k < 40 && p_jobs.size() == 0; k++) cycles(1);
    check(p_jobs.size() == 1 && p_jobs[0].line == req.line && p_jobs[0].opcode == SNP_CLEAN_INVALID,
          "datapath: no snoop job for the back-invalidation");
    slot = (p_jobs.size() > 0) ? p_jobs[0].slot : slot_t'(TrkEntries);
    check(slot_is_backinv(slot), "datapath: job slot not a back-invalidation slot");
    if (with_data) begin
      int target;
      p_snoop_expect[slot] = 1'b1;
      for (int index = 0; index < 2; index++) begin
        fb_dat_flit_t flit = '0;
        flit.opcode = DAT_SNP_RESP_DATA;
        flit.src = agent_t'(3);
        flit.slot = slot;
        flit.flit_idx = index[0];
        flit.be = dirty ? '1 : '0;
        flit.data = line_data(data_seed, index[0]);
        p_dat_in_send.push_back(flit);
      end
      target = p_arrivals + 2;
      path_wait("snoop data", 100, p_arrivals, target);
      p_snoop_expect[slot] = 1'b0;
    end
    p_snp_done_valid = 1'b1;
    p_snp_done_slot = slot;
    p_snp_done_summary = '0;
    p_snp_done_summary.data_to_home = with_data;
    p_snp_done_summary.dirty = with_data;
    p_snp_done_summary.dirty_data = with_data && dirty;
    p_snp_done_summary.count = 1;
    cycles(1);
    p_snp_done_valid = 1'b0;
  endtask

  // A link snoop may pass an entry whose only open item is its socket eviction, and the monitors
  // of the line are cleared once when the socket gives the line up
  task automatic path_pass_check(string what, slot_t slot, line_t line, bit pass, bit dirty,
                                 bit clear);
    int unsigned index = int'(slot) - TrkEntries;
    check(p_bi_pass[index] == pass && p_bi_pass_dirty[index] == (pass && dirty),
          $sformatf("datapath: %s: pass %0b dirty %0b, expected %0b %0b", what, p_bi_pass[index],
                    p_bi_pass_dirty[index], pass, pass && dirty));
    check((p_bi_pass & ~(BiEntries'(1) << index)) == '0,
          $sformatf("datapath: %s: another entry passable", what));
    check(p_mon_clears.size() == int'(clear) && (!clear || p_mon_clears[0] == line),
          $sformatf("datapath: %s: %0d monitor clears, expected %0d", what, p_mon_clears.size(),
                    clear));
  endtask

  // CASES
  // A victim of a remote line with dirty snoop data sends EvictDirty in class 0, is retried, sends
  // again on a class-0 grant with allow_retry clear, and sends its line after RSP_COMP_DBID
  task automatic case_path_evict();
    backinv_req_t req;
    slot_t slot;
    int count;
    case_name = "datapath eviction";
    path_open();
    req = '0;
    req.line = remote_line(5);
    req.reason = BI_VICTIM;
    req.state = DIR_UX;
    req.owner = agent_t'(3);
    path_backinv(req, 1'b1, 1'b1, 77, slot);
    count = 1;
    for (int k = 0; k < 30 && p_lreqs.size() < 1; k++) cycles(1);
    check(p_lreqs.size() == 1, "datapath: no EvictDirty on LREQ");
    if (p_lreqs.size() == 1) begin
      check(p_lreqs[0].opcode == REQ_EVICT_DIRTY && p_lreqs[0].txn_id == txn_t'(slot) &&
            p_lreqs[0].addr == paddr_t'({req.line, 6'h00}) && p_lreqs[0].qos == '0 &&
            p_lreqs[0].allow_retry && p_lreqs[0].src == LinkId,
            $sformatf("datapath: eviction request is %p", p_lreqs[0]));
    end
    check(p_mem_writes == 0, "datapath: a remote line was written to memory");
    path_pass_check("EvictDirty sent", slot, req.line, 1'b1, 1'b1, 1'b1);

    // Retry, a grant of another class, then the class-0 grant
    p_lrsp_in_send.push_back(path_rsp(RSP_RETRY_ACK, slot, 0, '0));
    cycles(10);
    check(p_retried_seen && p_bi_retried, "datapath: link_retried_o not set while the entry waits");
    begin
      fb_rsp_flit_t grant = path_rsp(RSP_CREDIT_GRANT, '0, 0, class_t'(1));
      p_lrsp_in_send.push_back(grant);
      cycles(10);
      check(p_lreqs.size() == 1 && p_bi_retried, "datapath: resent on a grant of class 1");
      grant.qos = '0;
      p_lrsp_in_send.push_back(grant);
      cycles(12);
    end
    check(!p_bi_retried, "datapath: link_retried_o still set after the grant");
    path_pass_check("EvictDirty resent", slot, req.line, 1'b1, 1'b1, 1'b1);
    check(p_lreqs.size() == 2 && p_lreqs[1].opcode == REQ_EVICT_DIRTY && !p_lreqs[1].allow_retry &&
          p_lreqs[1].txn_id == txn_t'(slot), "datapath: eviction not resent with allow_retry clear");

    // The answer asks for the data
    p_lrsp_in_send.push_back(path_rsp(RSP_COMP_DBID, slot, 41, '0));
    for (int k = 0; k < 40 && p_releases.size() == 0; k++) cycles(1);
    check(p_ldat_outs.size() == 2, $sformatf("datapath: %0d LDAT out flits, expected 2",
                                             p_ldat_outs.size()));
    foreach (p_ldat_outs[k]) begin
      check(p_ldat_outs[k].opcode == DAT_EVICT_DATA && p_ldat_outs[k].slot == slot_t'(41) &&
            p_ldat_outs[k].src == LinkId && p_ldat_outs[k].flit_idx == k[0] &&
            p_ldat_outs[k].be == '1 && p_ldat_outs[k].data == line_data(77, k[0]) &&
            p_ldat_outs[k].txn_id == txn_t'(slot),
            $sformatf("datapath: eviction data flit %0d is wrong", k));
    end
    check(p_releases.size() == 1 && p_releases[0] == req.line, "datapath: entry not released");
    check(p_bi_pass == '0, "datapath: entry still passable after its answer");
    check(p_bi_free == (BiW + 1)'(BiEntries), "datapath: entry not free at the end");
    check(p_mem_writes == 0 && p_dat_outs.size() == 0, "datapath: memory write or DAT out flit");
    path_clear_seen();

    // Clean copies: EvictClean, answered RSP_COMP, no data
    req.line = remote_line(6);
    req.reason = BI_DRAIN;
    req.state = DIR_SC;
    req.sharers = one_sharer(agent_t'(2));
    path_backinv(req, 1'b0, 1'b0, 0, slot);
    for (int k = 0; k < 30 && p_lreqs.size() < 1; k++) cycles(1);
    check(p_lreqs.size() == 1 && p_lreqs[0].opcode == REQ_EVICT_CLEAN, "datapath: no EvictClean");
    path_pass_check("EvictClean sent", slot, req.line, 1'b1, 1'b0, 1'b1);
    p_lrsp_in_send.push_back(path_rsp(RSP_COMP, slot, 0, '0));
    for (int k = 0; k < 30 && p_releases.size() == 0; k++) cycles(1);
    check(p_releases.size() == 1 && p_ldat_outs.size() == 0, "datapath: EvictClean not finished");
    check(p_link_err.valid == 1'b0, "datapath: link event");
    path_clear_seen();

    // An SA entry: the broadcast collects every local copy, then the socket evicts
    req = '0;
    req.line = remote_line(7);
    req.reason = BI_UNCORR;
    req.state = DIR_SA;
    path_backinv(req, 1'b1, 1'b1, 91, slot);
    check(p_jobs.size() == 1 && p_jobs[0].broadcast, "datapath: SA back-invalidation not broadcast");
    for (int k = 0; k < 30 && p_lreqs.size() < 1; k++) cycles(1);
    check(p_lreqs.size() == 1 && p_lreqs[0].opcode == REQ_EVICT_DIRTY,
          "datapath: no EvictDirty after the broadcast");
    path_pass_check("broadcast EvictDirty sent", slot, req.line, 1'b1, 1'b1, 1'b1);

    // A link snoop passes the eviction and takes its line, so the data carries no byte enable
    p_given_valid = 1'b1;
    p_given_slot = slot;
    cycles(1);
    p_given_valid = 1'b0;
    p_lrsp_in_send.push_back(path_rsp(RSP_COMP_DBID, slot, 3, '0));
    for (int k = 0; k < 40 && p_releases.size() == 0; k++) cycles(1);
    check(p_ldat_outs.size() == 2 && p_ldat_outs[1].data == line_data(91, 1'b1) &&
          p_ldat_outs[0].be == '0 && p_ldat_outs[1].be == '0 &&
          p_releases.size() == 1 && p_mem_writes == 0, "datapath: broadcast eviction not finished");
    path_clear_seen();
  endtask

  // An offline removal that leaves other holders sends WriteClean with dirty data and nothing
  // without it. A local line still writes memory.
  task automatic case_path_writeclean();
    backinv_req_t req;
    slot_t slot;
    case_name = "datapath WriteClean";
    path_open();
    req = '0;
    req.line = remote_line(9);
    req.reason = BI_OFFLINE;
    req.state = DIR_SD;
    req.owner = agent_t'(3);
    req.sharers = one_sharer(agent_t'(4));
    req.single_valid = 1'b1;
    req.single = agent_t'(4);
    path_backinv(req, 1'b1, 1'b1, 12, slot);
    for (int k = 0; k < 30 && p_lreqs.size() < 1; k++) cycles(1);
    check(p_lreqs.size() == 1 && p_lreqs[0].opcode == REQ_WRITE_CLEAN,
          "datapath: no WriteClean for an offline removal that leaves the owner");
    path_pass_check("WriteClean sent", slot, req.line, 1'b1, 1'b1, 1'b0);
    p_lrsp_in_send.push_back(path_rsp(RSP_COMP_DBID, slot, 7, '0));
    for (int k = 0; k < 40 && p_releases.size() == 0; k++) cycles(1);
    check(p_ldat_outs.size() == 2 && p_releases.size() == 1, "datapath: WriteClean data not sent");
    path_clear_seen();

    // No dirty data: the entry frees without a link request
    path_backinv(req, 1'b0, 1'b0, 0, slot);
    for (int k = 0; k < 30 && p_releases.size() == 0; k++) cycles(1);
    check(p_releases.size() == 1 && p_lreqs.size() == 0, "datapath: clean offline removal used the link");
    check(p_mon_clears.size() == 0, "datapath: offline removal that leaves holders cleared monitors");
    path_clear_seen();

    // The last holder leaves: the socket evicts
    req.state = DIR_UX;
    req.owner = agent_t'(4);
    req.sharers = '0;
    path_backinv(req, 1'b0, 1'b0, 0, slot);
    for (int k = 0; k < 30 && p_lreqs.size() < 1; k++) cycles(1);
    check(p_lreqs.size() == 1 && p_lreqs[0].opcode == REQ_EVICT_CLEAN,
          "datapath: no EvictClean when the last holder goes offline");
    path_pass_check("offline EvictClean sent", slot, req.line, 1'b1, 1'b0, 1'b1);
    p_lrsp_in_send.push_back(path_rsp(RSP_COMP, slot, 0, '0));
    for (int k = 0; k < 30 && p_releases.size() == 0; k++) cycles(1);
    check(p_releases.size() == 1, "datapath: entry not released");
    path_clear_seen();

    // A local line writes memory as before, and a remote line with the link disabled does too
    req = '0;
    req.line = local_line(9);
    req.reason = BI_VICTIM;
    req.state = DIR_UX;
    req.owner = agent_t'(3);
    path_backinv(req, 1'b1, 1'b1, 5, slot);
    cycles(20);
    check(p_mem_writes == 1 && p_lreqs.size() == 0, "datapath: local victim did not write memory");
    check(p_mon_clears.size() == 0 && p_bi_pass == '0, "datapath: local victim cleared monitors");
    path_clear_seen();
    path_cfg.link.enable = 1'b0;
    req.line = remote_line(10);
    path_backinv(req, 1'b1, 1'b1, 5, slot);
    cycles(20);
    check(p_mem_writes == 1 && p_lreqs.size() == 0,
          "datapath: remote line with the link disabled did not write memory");
    path_cfg.link.enable = 1'b1;
    path_clear_seen();
  endtask

  // LDAT in flits are written to their slot, reported as arrivals, checked for order, and read back
  // on DAT out and LDAT out
  task automatic case_path_ldat();
    slot_t slot = slot_t'(5);
    int want;
    case_name = "datapath LDAT";
    path_open();
    p_trk_expect[5] = 1'b1;
    p_trk_expect[6] = 1'b1;
    for (int index = 0; index < 2; index++) begin
      fb_dat_flit_t flit = home_dat(DAT_COMP_DATA, 5, 33, index[0]);
      flit.data = line_data(50, index[0]);
      flit.state = ST_E;
      p_ldat_in_send.push_back(flit);
    end
    want = 2;
    for (int k = 0; k < 30 && p_link_arrivals.size() < want; k++) cycles(1);
    check(p_link_arrivals.size() == 2, "datapath: LDAT in arrivals missing");
    if (p_link_arrivals.size() == 2) begin
      check(p_link_arrivals[0].slot == slot && !p_link_arrivals[0].last &&
            p_link_arrivals[1].last && p_link_arrivals[1].remote_slot == slot_t'(33) &&
            p_link_arrivals[1].state == ST_E && p_link_arrivals[1].opcode == DAT_COMP_DATA &&
            p_link_arrivals[1].be_any, "datapath: LDAT in arrival fields");
    end
    check(p_arrivals == 0, "datapath: LDAT in reported as DAT in");

    // The line goes to the local requester on DAT out
    begin
      dat_send_t send = '0;
      send.slot = slot;
      send.opcode = DAT_COMP_DATA;
      send.tgt = agent_t'(2);
      send.txn_id = txn_t'(9);
      send.state = ST_E;
      p_send_queue.push_back(send);
      // and on LDAT out as write-back data given to a link snoop, every byte enable clear
      send.link = 1'b1;
      send.link_slot = slot_t'(60);
      send.opcode = DAT_SNP_RESP_DATA;
      send.state = ST_I;
      send.fwd_state = ST_S;
      send.no_be = 1'b1;
      p_send_queue.push_back(send);
    end
    cycles(20);
    check(p_dat_outs.size() == 2 && p_ldat_outs.size() == 2, "datapath: sends missing");
    foreach (p_dat_outs[k]) begin
      check(p_dat_outs[k].data == line_data(50, k[0]) && p_dat_outs[k].be == '1 &&
            p_dat_outs[k].slot == slot && p_dat_outs[k].fwd_state == ST_I,
            $sformatf("datapath: DAT out flit %0d", k));
    end
    foreach (p_ldat_outs[k]) begin
      check(p_ldat_outs[k].data == line_data(50, k[0]) && p_ldat_outs[k].be == '0 &&
            p_ldat_outs[k].slot == slot_t'(60) && p_ldat_outs[k].fwd_state == ST_S &&
            p_ldat_outs[k].opcode == DAT_SNP_RESP_DATA && p_ldat_outs[k].src == LinkId,
            $sformatf("datapath: LDAT out flit %0d", k));
    end
    path_clear_seen();

    // Out of order: a second flit first, then the first twice
    begin
      fb_dat_flit_t flit = home_dat(DAT_COMP_DATA, 6, 34, 1'b1);
      p_ldat_in_send.push_back(flit);
      flit.flit_idx = 1'b0;
      p_ldat_in_send.push_back(flit);
      p_ldat_in_send.push_back(flit);
      flit.flit_idx = 1'b1;
      p_ldat_in_send.push_back(flit);
    end
    cycles(30);
    check(p_link_arrivals.size() == 2 && p_link_arrivals[1].last, "datapath: ordered flits not written");
    check(p_buf_link_errs.size() == 2 && p_buf_link_errs[0].code == ERR_LINK_UNEXPECTED,
          $sformatf("datapath: %0d LINK_UNEXPECTED events of the data buffer, expected 2",
                    p_buf_link_errs.size()));
    check(p_ldat_in_credits == DatInCredits, "datapath: LDAT in credits not back");
    path_clear_seen();

    // A forwarded atomic: the result from the link goes to the requester from the slot, with its
    // byte enables, and the operand goes out with the requester's enables
    begin
      fb_dat_flit_t flit;
      dat_send_t send = '0;
      p_trk_clear_valid = 1'b1;
      p_trk_clear_slot = slot_t'(6);
      cycles(1);
      p_trk_clear_valid = 1'b0;
      for (int index = 0; index < 2; index++) begin
        flit = home_dat(DAT_ATOMIC_RESULT, 6, 35, index[0]);
        flit.data = line_data(60, index[0]);
        flit.be = index ? '0 : be_t'('hff);
        p_ldat_in_send.push_back(flit);
      end
      cycles(20);
      send.slot = slot_t'(6);
      send.opcode = DAT_ATOMIC_RESULT;
      send.tgt = agent_t'(2);
      p_send_queue.push_back(send);
      cycles(20);
      check(p_dat_outs.size() == 2 && p_atom_results == 0, "datapath: atomic result not sent from the slot");
      if (p_dat_outs.size() == 2) begin
        check(p_dat_outs[0].be == be_t'('hff) && p_dat_outs[1].be == '0 &&
              p_dat_outs[0].data == line_data(60, 1'b0), "datapath: atomic result data or enables");
      end
      send.opcode = DAT_ATOMIC_DATA;
      send.link = 1'b1;
      send.link_slot = slot_t'(35);
      p_send_queue.push_back(send);
      cycles(20);
      check(p_ldat_outs.size() == 2 && p_ldat_outs[0].be == be_t'('hff) && p_ldat_outs[1].be == '0,
            "datapath: operand enables not passed on the link");
    end
    p_trk_expect = '0;
    path_clear_seen();
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "link_credits";
    if (!$value$plusargs("label=%s", label)) label = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    link_cfg_i = '0;
    link_cfg_i.link_agent_id = LinkId;
    link_cfg_i.gateway_id = agent_t'(1);
    link_cfg_i.gw_reserve = GwReserveW'(4);
    init_done_i = 1'b0;
    link_ready_i = 1'b0;
    expect_i = '0;
    lsnp_valid_i = 1'b0;
    lsnp_flit_i = '0;
    lrsp_in_valid_i = 1'b0;
    lrsp_in_flit_i = '0;
    ldat_in_valid_i = 1'b0;
    ldat_in_flit_i = '0;
    lreq_credit_i = 1'b0;
    lrsp_out_credit_i = 1'b0;
    ldat_out_credit_i = 1'b0;
    req_valid_i = 1'b0;
    req_i = '0;
    req_slot_i = '0;
    bi_req_valid_i = 1'b0;
    bi_req_i = '0;
    bi_req_slot_i = '0;
    dat_free_i = 1'b0;
    answer_valid_i = 1'b0;
    answer_i = '0;
    data_valid_i = 1'b0;
    data_i = '0;
    snp_ready_i = 1'b1;

    path_cfg = cfg_default();
    path_cfg.link.enable = 1'b1;
    path_cfg.link.link_agent_id = LinkId;
    path_cfg.map[0].enable = 1'b1;
    path_cfg.map[0].base = map_addr_t'(RemoteBase);
    path_cfg.map[0].size = map_addr_t'('h10);
    path_cfg.map[0].limit = map_limit_t'(RemoteBase + 'h10);
    p_lreq_credit = 1'b0;
    p_ldat_out_credit = 1'b0;
    p_dat_out_credit = 1'b0;
    p_lrsp_in_valid = 1'b0;
    p_lrsp_in_flit = '0;
    p_ldat_in_valid = 1'b0;
    p_ldat_in_flit = '0;
    p_dat_in_valid = 1'b0;
    p_dat_in_flit = '0;
    p_trk_expect = '0;
    p_snoop_expect = '0;
    p_trk_clear_valid = 1'b0;
    p_trk_clear_slot = '0;
    p_send_valid = 1'b0;
    p_send = '0;
    p_bi_in_valid = '0;
    p_bi_in = '0;
    p_snp_done_valid = 1'b0;
    p_snp_done_slot = '0;
    p_snp_done_summary = '0;
    p_given_valid = 1'b0;
    p_given_slot = '0;

    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);

    case (test_name)
      "link_credits": case_credits_at_start();
      "link_snoop_flood": case_snoop_flood();
      "link_snoop_stream": case_snoop_stream();
      "link_stash_decline": case_stash_decline();
      "link_unexpected_slot": case_unexpected_slot();
      "link_error_response": case_error_response();
      "link_retry_grant": case_retry_grant();
      "link_requests": case_requests();
      "link_out_backpressure": case_out_backpressure();
      "link_random": case_random();
      "link_bi_requests": case_bi_requests();
      "link_ldat_free": case_ldat_free();
      "link_path_evict": case_path_evict();
      "link_path_writeclean": case_path_writeclean();
      "link_path_ldat": case_path_ldat();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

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
    if (now > 20000) begin
      $display("TEST FAILED: %s: cycle watchdog at %0d cycles, first error: %s", label, now,
               first_error);
      $fatal(1, "cycle watchdog");
    end
  end

endmodule
