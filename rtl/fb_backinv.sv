// Back-invalidation entries and the reconfiguration sweep engine.
module fb_backinv
  import fb_pkg::*;
#(
  parameter type req_flit_t = fb_req_flit_t,
  parameter type rsp_flit_t = fb_rsp_flit_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  fb_cfg_t cfg_i,

  // Victims and sweep removals from the pipes
  output logic [BiW:0] free_count_o,  // the pipes count their own requests in flight against it
  input  logic [NumPipes-1:0] req_valid_i,
  input  backinv_req_t [NumPipes-1:0] req_i,
  input  logic [NumPipes-1:0] wait_i,  // a pipe found no entry for an operation
  output logic [NumPipes-1:0] turn_o,  // the pipe that may take the last free entry
  output logic turn_wait_o,  // and waits for one

  // Entry lines for the admission compare
  output logic [BiEntries-1:0] line_valid_o,
  output line_t [BiEntries-1:0] line_o,
  output logic release_valid_o,
  output line_t release_line_o,

  // Snoops
  output logic job_valid_o,
  output snoop_job_t job_o,
  input  logic snp_done_valid_i,
  input  slot_t snp_done_slot_i,
  input  snp_summary_t snp_done_summary_i,
  output logic buf_clear_valid_o,
  output slot_t buf_clear_slot_o,

  // Memory writes
  output logic mem_wr_valid_o,
  output mem_write_t mem_wr_o,
  input  logic mem_wr_ready_i,
  input  logic mem_wr_done_valid_i,
  input  slot_t mem_wr_done_slot_i,

  // Socket evictions and WriteClean of remote lines, on the link
  output logic link_req_valid_o,
  input  logic link_req_ready_i,
  output req_flit_t link_req_o,
  output slot_t link_req_slot_o,
  output logic [BiEntries-1:0] link_expect_o,  // entries waiting for a link answer
  input  logic link_rsp_valid_i,  // RSP_COMP or RSP_COMP_DBID of a back-invalidation slot
  input  slot_t link_rsp_slot_i,
  input  rsp_flit_t link_rsp_i,
  input  logic link_retry_valid_i,
  input  slot_t link_retry_slot_i,
  input  logic link_grant_valid_i,
  input  class_t link_grant_class_i,
  output logic link_retried_o,  // an entry waits for a class-0 grant
  input  logic line_given_valid_i,  // a passing link snoop answered with the entry's line
  input  slot_t line_given_slot_i,
  output logic [BiEntries-1:0] link_pass_o,  // only the socket eviction is open, link snoops pass
  output logic [BiEntries-1:0] link_pass_dirty_o,  // and the slot holds the dirty line
  output logic mon_clear_valid_o,  // the socket eviction leaves socket I, monitors of the line end
  output line_t mon_clear_line_o,

  // DAT_EVICT_DATA to the link through the data buffer
  output logic dat_send_valid_o,
  output dat_send_t dat_send_o,
  input  logic dat_send_ready_i,
  input  logic dat_sent_valid_i,
  input  slot_t dat_sent_slot_i,

  // Sweep
  input  logic sweep_cmd_valid_i,
  input  sweep_cmd_t sweep_cmd_i,
  output logic sweep_busy_o,
  output logic sweep_done_o,
  output logic [NumPipes-1:0] sweep_valid_o,
  output pipe_op_t [NumPipes-1:0] sweep_op_o,
  input  logic [NumPipes-1:0] sweep_ready_i,
  input  logic [NumPipes-1:0] sweep_result_valid_i,
  input  set_t [NumPipes-1:0] sweep_result_set_i,
  input  way_mask_t [NumPipes-1:0] sweep_result_done_ways_i,
  input  logic [NumPipes-1:0] sweep_result_complete_i,

  output logic idle_o
);

  typedef logic [BiEntries-1:0] entry_mask_t;
  typedef logic [BiW-1:0] entry_t;

  typedef enum logic [3:0] {
    STAGE_FREE       = 4'd0,
    STAGE_ISSUE      = 4'd1,  // snoop job not yet sent to fb_snoop
    STAGE_SNOOP      = 4'd2,
    STAGE_WRITE      = 4'd3,  // snoop data to be written to memory
    STAGE_WRITE_WAIT = 4'd4,  // both W beats not yet accepted
    STAGE_RELEASE    = 4'd5,
    STAGE_LINK       = 4'd6,  // link request not yet sent
    STAGE_LINK_WAIT  = 4'd7,  // link answer awaited
    STAGE_LINK_RETRY = 4'd8,  // refused, waits for a class-0 grant
    STAGE_LINK_DATA  = 4'd9,  // DAT_EVICT_DATA not yet queued in the data buffer
    STAGE_LINK_SENT  = 4'd10  // both flits not yet sent
  } stage_e;

  typedef struct packed {
    line_t line;
    logic broadcast;
    logic include_owner;
    logic include_sharers;
    agent_t owner;
    sharer_t sharers;
    logic remote;  // the map made the line remote while the link was enabled
    logic others_left;  // offline removal of one agent that leaves other holders
  } entry_info_t;

  function automatic entry_t mask_index(entry_mask_t mask);
    entry_t index;
    index = '0;
    for (int e = 0; e < BiEntries; e++) begin
      if (mask[e]) begin
        index = index | entry_t'(e);
      end
    end
    return index;
  endfunction

  function automatic entry_mask_t lowest(entry_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic slot_t entry_slot(entry_t index);
    return slot_t'(TrkEntries) + slot_t'(index);
  endfunction

  // Targets of the back-invalidation snoop
  function automatic entry_info_t request_info(backinv_req_t req);
    entry_info_t info;
    info = '0;
    info.line = req.line;
    info.owner = req.owner;
    info.sharers = req.sharers;
    info.broadcast = req.broadcast || (req.state == DIR_SA) || (req.reason == BI_UNCORR);
    if (req.single_valid) begin
      info.include_owner = 1'b1;
      info.owner = req.single;
    end else begin
      info.include_owner   = (req.state == DIR_SD) || (req.state == DIR_UX);
      info.include_sharers = (req.state == DIR_SC) || (req.state == DIR_SD)
                             || (req.state == DIR_SCU);
    end
    return info;
  endfunction

  // The entry keeps holders after an offline removal of one agent as the sweep writes it: an SD
  // owner leaves its sharers, a sharer leaves the owner or the other sharers
  function automatic logic holders_left(dir_state_e state, agent_t owner, agent_t single,
                                        logic single_valid, logic broadcast, logic removed_empty);
    logic has_owner;
    has_owner = (state == DIR_SD) || (state == DIR_UX);
    if (!single_valid || broadcast) begin
      return 1'b0;
    end
    if (has_owner && (owner == single)) begin
      return (state == DIR_SD) && !removed_empty;
    end
    return has_owner || !removed_empty;
  endfunction

  stage_e [BiEntries-1:0] stage_q;
  entry_info_t [BiEntries-1:0] info_q;

  // ==========================================================================
  // ALLOCATION
  // ==========================================================================

  entry_mask_t free_mask;
  entry_mask_t first_free;
  entry_mask_t second_free;
  entry_mask_t [NumPipes-1:0] alloc_mask;

  always_comb begin
    for (int e = 0; e < BiEntries; e++) begin
      free_mask[e] = stage_q[e] == STAGE_FREE;
    end
  end

  assign first_free = lowest(free_mask);
  assign second_free = lowest(free_mask & ~first_free);

  assign alloc_mask[0] = req_valid_i[0] ? first_free : '0;
  assign alloc_mask[1] = !req_valid_i[1] ? '0 : req_valid_i[0] ? second_free : first_free;

  // Free entries load the request info every cycle, whether a request comes or not, so that the
  // request valids reach only the stage registers and one info mux.
  entry_info_t [NumPipes-1:0] req_info;
  entry_info_t first_info;

  logic [NumPipes-1:0] req_remote;
  logic [NumPipes-1:0] req_removed_empty;

  for (genvar p = 0; p < NumPipes; p++) begin : g_req_decode
    sharer_t removed;

    /* verilator lint_off PINCONNECTEMPTY */
    fb_sharer_enc u_remove (
      .sharers_i(req_i[p].sharers),
      .agent_i  (req_i[p].single),
      .add_o    (),
      .remove_o (removed),
      .named_o  (),
      .covered_o(),
      .empty_o  (),
      .expand_o ()
    );

    fb_sharer_enc u_empty (
      .sharers_i(removed),
      .agent_i  (req_i[p].single),
      .add_o    (),
      .remove_o (),
      .named_o  (),
      .covered_o(),
      .empty_o  (req_removed_empty[p]),
      .expand_o ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign req_remote[p] = cfg_i.link.enable && map_remote(req_i[p].line, cfg_i.map);

    always_comb begin
      req_info[p] = request_info(req_i[p]);
      req_info[p].remote = req_remote[p];
      req_info[p].others_left = holders_left(req_i[p].state, req_i[p].owner, req_i[p].single,
                                             req_i[p].single_valid, req_info[p].broadcast,
                                             req_removed_empty[p]);
    end
  end

  assign first_info  = req_valid_i[0] ? req_info[0] : req_info[1];

  // ==========================================================================
  // SNOOP ISSUE
  // ==========================================================================

  entry_mask_t issue_ready;
  entry_mask_t issue_grant;
  entry_t issue_index;
  logic job_valid_q;
  snoop_job_t job_q;

  always_comb begin
    for (int e = 0; e < BiEntries; e++) begin
      issue_ready[e] = stage_q[e] == STAGE_ISSUE;
    end
  end

  fb_rr_arb #(
      .N(BiEntries)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (issue_ready),
      .gnt_o    (issue_grant),
      .advance_i(|issue_ready)
  );

  assign issue_index = mask_index(issue_grant);

  // The slot is cleared with the job, before any snoop data can reach it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q <= '0;
    end else begin
      job_valid_q <= |issue_grant;
      if (|issue_grant) begin
        job_q <= '0;
        job_q.slot <= entry_slot(issue_index);
        job_q.line <= info_q[issue_index].line;
        job_q.opcode <= SNP_CLEAN_INVALID;
        job_q.broadcast <= info_q[issue_index].broadcast;
        job_q.include_owner <= info_q[issue_index].include_owner;
        job_q.include_sharers <= info_q[issue_index].include_sharers;
        job_q.owner <= info_q[issue_index].owner;
        job_q.sharers <= info_q[issue_index].sharers;
      end
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o = job_q;
  assign buf_clear_valid_o = job_valid_q;
  assign buf_clear_slot_o = job_q.slot;

  // ==========================================================================
  // SNOOP DONE AND MEMORY WRITE
  // ==========================================================================

  logic   done_hit;
  entry_t done_index;
  logic   wr_done_hit;
  entry_t wr_done_index;

  assign done_hit = snp_done_valid_i && slot_is_backinv(snp_done_slot_i);
  assign done_index = entry_t'(snp_done_slot_i - slot_t'(TrkEntries));
  assign wr_done_hit = mem_wr_done_valid_i && slot_is_backinv(mem_wr_done_slot_i);
  assign wr_done_index = entry_t'(mem_wr_done_slot_i - slot_t'(TrkEntries));

  entry_mask_t write_ready;
  entry_mask_t write_grant;
  entry_t write_index;
  logic write_load;
  logic mem_wr_valid_q;
  mem_write_t mem_wr_q;

  always_comb begin
    for (int e = 0; e < BiEntries; e++) begin
      write_ready[e] = stage_q[e] == STAGE_WRITE;
    end
  end

  assign write_load = !mem_wr_valid_q || mem_wr_ready_i;

  fb_rr_arb #(
      .N(BiEntries)
  ) u_write_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (write_ready),
      .gnt_o    (write_grant),
      .advance_i(write_load && (|write_ready))
  );

  assign write_index = mask_index(write_grant);

  // Strobed, so that snoop data that came with clear byte enables writes nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_wr_valid_q <= 1'b0;
      mem_wr_q <= '0;
    end else if (write_load) begin
      mem_wr_valid_q <= |write_grant;
      if (|write_grant) begin
        mem_wr_q.slot <= entry_slot(write_index);
        mem_wr_q.line <= info_q[write_index].line;
        mem_wr_q.strobed <= 1'b1;
      end
    end
  end

  assign mem_wr_valid_o = mem_wr_valid_q;
  assign mem_wr_o = mem_wr_q;

  // ==========================================================================
  // LINK REQUESTS OF REMOTE LINES
  // ==========================================================================

  // Once its snoops are in, an entry of a remote line sends the socket eviction, or WriteClean
  // when an offline removal leaves other holders. The request leaves in class 0, is resent after a
  // retry and a class-0 grant, and the entry waits for the answer and the data it asks for.
  req_op_e [BiEntries-1:0] link_op_q;
  logic [BiEntries-1:0] link_resend_q;  // the next send uses a granted credit
  logic [BiEntries-1:0] line_given_q;  // eviction data goes with every byte enable clear
  slot_t [BiEntries-1:0] remote_slot_q;  // remote home's slot from RSP_COMP_DBID

  entry_mask_t link_ready;
  entry_mask_t link_grant;
  entry_t link_index;
  logic link_load;
  logic link_req_valid_q;
  req_flit_t link_req_q;
  slot_t link_req_slot_q;

  always_comb begin
    for (int e = 0; e < BiEntries; e++) begin
      link_ready[e] = stage_q[e] == STAGE_LINK;
    end
  end

  assign link_load = !link_req_valid_q || link_req_ready_i;

  fb_rr_arb #(
      .N(BiEntries)
  ) u_link_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (link_ready),
      .gnt_o    (link_grant),
      .advance_i(link_load && (|link_ready))
  );

  assign link_index = mask_index(link_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_req_valid_q <= 1'b0;
      link_req_q <= '0;
      link_req_slot_q <= '0;
    end else if (link_load) begin
      link_req_valid_q <= |link_grant;
      if (|link_grant) begin
        link_req_q <= '0;
        link_req_q.opcode <= link_op_q[link_index];
        link_req_q.addr <= {info_q[link_index].line, LineOffW'(0)};
        link_req_q.qos <= '0;
        link_req_q.allow_retry <= !link_resend_q[link_index];
        link_req_slot_q <= entry_slot(link_index);
      end
    end
  end

  assign link_req_valid_o = link_req_valid_q;
  assign link_req_o = link_req_q;
  assign link_req_slot_o = link_req_slot_q;

  // Answers, retries and grants
  logic   answer_hit;
  entry_t answer_index;
  logic   answer_dbid;
  logic   retry_hit;
  entry_t retry_index;
  entry_mask_t retry_waiting;
  entry_mask_t retry_granted;

  assign answer_hit = link_rsp_valid_i && slot_is_backinv(link_rsp_slot_i);
  assign answer_index = entry_t'(link_rsp_slot_i - slot_t'(TrkEntries));
  assign answer_dbid = link_rsp_i.opcode == RSP_COMP_DBID;
  assign retry_hit = link_retry_valid_i && slot_is_backinv(link_retry_slot_i);
  assign retry_index = entry_t'(link_retry_slot_i - slot_t'(TrkEntries));

  // One grant of class 0 lets the lowest waiting entry send again
  always_comb begin
    for (int e = 0; e < BiEntries; e++) begin
      retry_waiting[e] = stage_q[e] == STAGE_LINK_RETRY;
      link_expect_o[e] = stage_q[e] == STAGE_LINK_WAIT;
    end
  end

  assign retry_granted = (link_grant_valid_i && (link_grant_class_i == '0)) ? lowest(retry_waiting)
                                                                             : '0;
  assign link_retried_o = |retry_waiting;

  // Data of an answer RSP_COMP_DBID
  entry_mask_t data_ready;
  entry_mask_t data_grant;
  entry_t data_index;
  logic data_load;
  logic dat_send_valid_q;
  dat_send_t dat_send_q;
  logic given_hit;
  entry_t given_index;
  logic sent_hit;
  entry_t sent_index;

  always_comb begin
    for (int e = 0; e < BiEntries; e++) begin
      data_ready[e] = stage_q[e] == STAGE_LINK_DATA;
    end
  end

  assign data_load = !dat_send_valid_q || dat_send_ready_i;

  fb_rr_arb #(
      .N(BiEntries)
  ) u_data_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (data_ready),
      .gnt_o    (data_grant),
      .advance_i(data_load && (|data_ready))
  );

  assign data_index = mask_index(data_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_send_valid_q <= 1'b0;
      dat_send_q <= '0;
    end else if (data_load) begin
      dat_send_valid_q <= |data_grant;
      if (|data_grant) begin
        dat_send_q <= '0;
        dat_send_q.slot <= entry_slot(data_index);
        dat_send_q.opcode <= DAT_EVICT_DATA;
        dat_send_q.txn_id <= txn_t'(entry_slot(data_index));
        dat_send_q.state <= ST_I;
        dat_send_q.link <= 1'b1;
        dat_send_q.link_slot <= remote_slot_q[data_index];
        dat_send_q.fwd_state <= ST_I;
        dat_send_q.no_be <= line_given_q[data_index];
      end
    end
  end

  assign dat_send_valid_o = dat_send_valid_q;
  assign dat_send_o = dat_send_q;

  // PASSING LINK SNOOPS
  // An entry whose snoops are in has no local work left until its link answer, so a link snoop of
  // its line may pass it. The mask is set with the stage that sends the request and ends with the
  // answer.
  logic [BiEntries-1:0] link_pass_q;
  logic [BiEntries-1:0] link_pass_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_pass_q <= '0;
      link_pass_dirty_q <= '0;
    end else begin
      for (int e = 0; e < BiEntries; e++) begin
        if ((stage_q[e] == STAGE_SNOOP) && done_hit && (done_index == entry_t'(e))) begin
          link_pass_q[e] <= info_q[e].remote &&
              (!info_q[e].others_left || snp_done_summary_i.dirty_data);
          link_pass_dirty_q[e] <= snp_done_summary_i.dirty_data;
        end else if ((stage_q[e] == STAGE_LINK_WAIT) && answer_hit &&
                     (answer_index == entry_t'(e))) begin
          link_pass_q[e] <= 1'b0;
          link_pass_dirty_q[e] <= 1'b0;
        end else if (!(stage_q[e] inside {STAGE_LINK, STAGE_LINK_WAIT, STAGE_LINK_RETRY})) begin
          link_pass_q[e] <= 1'b0;
          link_pass_dirty_q[e] <= 1'b0;
        end
      end
    end
  end

  // MONITOR CLEAR
  // Writes at the remote home no longer reach the socket once it has given the line up, so every
  // local monitor on it is cleared when the eviction is chosen. A WriteClean keeps the socket's
  // copy and clears nothing.
  logic mon_clear_valid_q;
  line_t mon_clear_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_clear_valid_q <= 1'b0;
      mon_clear_line_q <= '0;
    end else begin
      mon_clear_valid_q <= done_hit && (stage_q[done_index] == STAGE_SNOOP) &&
          info_q[done_index].remote && !info_q[done_index].others_left;
      if (done_hit) begin
        mon_clear_line_q <= info_q[done_index].line;
      end
    end
  end

  assign mon_clear_valid_o = mon_clear_valid_q;
  assign mon_clear_line_o = mon_clear_line_q;

  assign link_pass_o = link_pass_q;
  assign link_pass_dirty_o = link_pass_dirty_q;

  assign given_hit = line_given_valid_i && slot_is_backinv(line_given_slot_i);
  assign given_index = entry_t'(line_given_slot_i - slot_t'(TrkEntries));
  assign sent_hit = dat_sent_valid_i && slot_is_backinv(dat_sent_slot_i);
  assign sent_index = entry_t'(dat_sent_slot_i - slot_t'(TrkEntries));

  // ==========================================================================
  // RELEASE
  // ==========================================================================

  entry_mask_t release_ready;
  entry_mask_t release_grant;
  entry_t release_index;
  logic release_valid_q;
  line_t release_line_q;

  always_comb begin
    for (int e = 0; e < BiEntries; e++) begin
      release_ready[e] = stage_q[e] == STAGE_RELEASE;
    end
  end

  fb_rr_arb #(
      .N(BiEntries)
  ) u_release_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (release_ready),
      .gnt_o    (release_grant),
      .advance_i(|release_ready)
  );

  assign release_index = mask_index(release_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_line_q  <= '0;
    end else begin
      release_valid_q <= |release_grant;
      if (|release_grant) begin
        release_line_q <= info_q[release_index].line;
      end
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_line_o  = release_line_q;

  // ==========================================================================
  // FREE COUNT
  // ==========================================================================

  // The count is kept in a register so that the pipes read it from a flop. An entry leaves FREE
  // on each request and returns to it on a release grant.
  logic [BiW:0] free_count_q;
  logic [BiW:0] free_count_d;

  always_comb begin
    free_count_d = free_count_q;
    for (int p = 0; p < NumPipes; p++) begin
      free_count_d = free_count_d - (BiW + 1)'(req_valid_i[p]);
    end
    free_count_d = free_count_d + (BiW + 1)'(|release_grant);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= (BiW + 1)'(BiEntries);
    end else begin
      free_count_q <= free_count_d;
    end
  end

  assign free_count_o = free_count_q;

  // ==========================================================================
  // TURN
  // ==========================================================================

  // A pipe waits from the cycle it finds no entry until it sends a request. The turn passes to a
  // waiting pipe only when its holder does not wait, so a waiting holder keeps it, and the other
  // pipe leaves it an entry, until the holder has sent.
  logic [NumPipes-1:0] wait_q;
  logic [NumPipes-1:0] wait_d;
  logic turn_q;
  logic turn_d;
  logic turn_wait_q;

  assign wait_d = wait_i | (wait_q & ~req_valid_i);
  assign turn_d = (wait_d[!turn_q] && !wait_d[turn_q]) ? !turn_q : turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      turn_q      <= 1'b0;
      turn_wait_q <= 1'b0;
    end else begin
      wait_q      <= wait_d;
      turn_q      <= turn_d;
      turn_wait_q <= wait_d[turn_d];
    end
  end

  assign turn_o = {turn_q, !turn_q};
  assign turn_wait_o = turn_wait_q;

  // ==========================================================================
  // ENTRY STATE
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '{default: STAGE_FREE};
      info_q  <= '0;
    end else begin
      for (int e = 0; e < BiEntries; e++) begin
        case (stage_q[e])
          STAGE_FREE: begin
            info_q[e] <= first_free[e] ? first_info : req_info[1];
            if (alloc_mask[0][e] || alloc_mask[1][e]) begin
              stage_q[e] <= STAGE_ISSUE;
            end
          end
          STAGE_ISSUE: begin
            if (issue_grant[e]) begin
              stage_q[e] <= STAGE_SNOOP;
            end
          end
          STAGE_SNOOP: begin
            if (done_hit && (done_index == entry_t'(e))) begin
              if (!info_q[e].remote) begin
                stage_q[e] <= snp_done_summary_i.data_to_home ? STAGE_WRITE : STAGE_RELEASE;
              end else if (!info_q[e].others_left || snp_done_summary_i.dirty_data) begin
                stage_q[e] <= STAGE_LINK;
              end else begin
                stage_q[e] <= STAGE_RELEASE;
              end
            end
          end
          STAGE_LINK: begin
            if (link_load && link_grant[e]) begin
              stage_q[e] <= STAGE_LINK_WAIT;
            end
          end
          STAGE_LINK_WAIT: begin
            if (answer_hit && (answer_index == entry_t'(e))) begin
              stage_q[e] <= answer_dbid ? STAGE_LINK_DATA : STAGE_RELEASE;
            end else if (retry_hit && (retry_index == entry_t'(e))) begin
              stage_q[e] <= STAGE_LINK_RETRY;
            end
          end
          STAGE_LINK_RETRY: begin
            if (retry_granted[e]) begin
              stage_q[e] <= STAGE_LINK;
            end
          end
          STAGE_LINK_DATA: begin
            if (data_load && data_grant[e]) begin
              stage_q[e] <= STAGE_LINK_SENT;
            end
          end
          STAGE_LINK_SENT: begin
            if (sent_hit && (sent_index == entry_t'(e))) begin
              stage_q[e] <= STAGE_RELEASE;
            end
          end
          STAGE_WRITE: begin
            if (write_load && write_grant[e]) begin
              stage_q[e] <= STAGE_WRITE_WAIT;
            end
          end
          STAGE_WRITE_WAIT: begin
            if (wr_done_hit && (wr_done_index == entry_t'(e))) begin
              stage_q[e] <= STAGE_RELEASE;
            end
          end
          STAGE_RELEASE: begin
            if (release_grant[e]) begin
              stage_q[e] <= STAGE_FREE;
            end
          end
          default: stage_q[e] <= STAGE_FREE;
        endcase
      end
    end
  end

  // Link fields of each entry: the request chosen when the snoops are in, the resend after a grant
  // and the remote slot of RSP_COMP_DBID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_op_q <= '{default: REQ_EVICT_CLEAN};
      link_resend_q <= '0;
      line_given_q <= '0;
      remote_slot_q <= '0;
    end else begin
      for (int e = 0; e < BiEntries; e++) begin
        if (stage_q[e] == STAGE_FREE) begin
          link_resend_q[e] <= 1'b0;
          line_given_q[e] <= 1'b0;
        end
        if (given_hit && (given_index == entry_t'(e))) begin
          line_given_q[e] <= 1'b1;
        end
        if ((stage_q[e] == STAGE_SNOOP) && done_hit && (done_index == entry_t'(e))) begin
          if (info_q[e].others_left) begin
            link_op_q[e] <= REQ_WRITE_CLEAN;
          end else begin
            link_op_q[e] <= snp_done_summary_i.dirty_data ? REQ_EVICT_DIRTY : REQ_EVICT_CLEAN;
          end
        end
        if ((stage_q[e] == STAGE_LINK_WAIT) && retry_hit && (retry_index == entry_t'(e))) begin
          link_resend_q[e] <= 1'b1;
        end
        if ((stage_q[e] == STAGE_LINK_WAIT) && answer_hit && (answer_index == entry_t'(e))) begin
          remote_slot_q[e] <= link_rsp_i.slot;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < BiEntries; e++) begin
      line_valid_o[e] = stage_q[e] != STAGE_FREE;
      line_o[e] = info_q[e].line;
    end
  end

  // ==========================================================================
  // SWEEP ENGINE
  // ==========================================================================

  logic [BiEntries-1:0] entry_alloc;

  assign entry_alloc = alloc_mask[0] | alloc_mask[1];

  fb_bi_sweep u_sweep (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_valid_i       (sweep_cmd_valid_i),
      .cmd_i             (sweep_cmd_i),
      .entry_live_i      (line_valid_o),
      .entry_alloc_i     (entry_alloc),
      .busy_o            (sweep_busy_o),
      .done_o            (sweep_done_o),
      .op_valid_o        (sweep_valid_o),
      .op_o              (sweep_op_o),
      .op_ready_i        (sweep_ready_i),
      .result_valid_i    (sweep_result_valid_i),
      .result_set_i      (sweep_result_set_i),
      .result_done_ways_i(sweep_result_done_ways_i),
      .result_complete_i (sweep_result_complete_i)
  );

  assign idle_o = !(|line_valid_o) && !sweep_busy_o;

  // Only the map and the link enable of the configuration are read here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, link_rsp_i, snp_done_summary_i.dirty,
                        snp_done_summary_i.forwarded, snp_done_summary_i.owner_kept,
                        snp_done_summary_i.count,
                        snp_done_summary_i.stash_answered, snp_done_summary_i.stash_accept};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  logic [NumPipes-1:0] alloc_one;

  always_comb begin
    for (int p = 0; p < NumPipes; p++) begin
      alloc_one[p] = $onehot(alloc_mask[p]);
    end
  end

  for (genvar p = 0; p < NumPipes; p++) begin : g_req_assert
    a_req_has_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i[p] |-> alloc_one[p]);
  end

  a_no_double_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((alloc_mask[0] & alloc_mask[1]) == '0)
        && (((alloc_mask[0] | alloc_mask[1]) & ~free_mask) == '0));

  logic [BiW:0] free_total;

  always_comb begin
    free_total = '0;
    for (int e = 0; e < BiEntries; e++) begin
      free_total = free_total + (BiW + 1)'(free_mask[e]);
    end
  end

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_q == free_total);

  // Both pipes decide at P4 on the turn registered at P3, two cycles before the request. A pipe
  // without the turn sends then only while the entry of the waiting holder stays free.
  for (genvar p = 0; p < NumPipes; p++) begin : g_turn_assert
    a_turn_entry_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_valid_i[p] && $past(!turn_o[p] && turn_wait_o, 2)) |-> (free_count_q >= (BiW + 1)'(2)));

    a_wait_request_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(wait_i[p] && req_valid_i[p]));
  end

  a_turn_kept_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (turn_wait_o && !req_valid_i[turn_q]) |=> $stable(turn_q));

  a_turn_wait_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) turn_wait_q == wait_q[turn_q]);

  c_turn_passed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) turn_q != turn_d);

  c_holder_served :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    turn_wait_o && req_valid_i[turn_q] && (free_count_q == (BiW + 1)'(1)));

  a_release_valid_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |release_grant |-> stage_q[release_index] == STAGE_RELEASE);

  a_done_in_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_hit |-> (snp_done_slot_i < slot_t'(NumSlots)) && (stage_q[done_index] == STAGE_SNOOP));

  a_write_done_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_done_hit |-> (mem_wr_done_slot_i < slot_t'(NumSlots))
                    && (stage_q[wr_done_index] == STAGE_WRITE_WAIT));

  logic mem_wr_stall;

  assign mem_wr_stall = mem_wr_valid_o && !mem_wr_ready_i;

  a_mem_wr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_wr_stall |=> mem_wr_valid_o);

  a_mem_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_wr_stall |=> $stable(mem_wr_o));

  a_issue_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(issue_grant));

  a_write_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_grant));

  a_release_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(release_grant));

  c_table_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_mask == '0);

  // Link requests, answers and data
  a_remote_no_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |write_grant |-> !info_q[write_index].remote);

  a_link_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_req_valid_o && !link_req_ready_i |=> link_req_valid_o && $stable(link_req_o));

  a_dat_send_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_send_valid_o && !dat_send_ready_i |=> dat_send_valid_o && $stable(dat_send_o));

  a_answer_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_hit |-> (link_rsp_slot_i < slot_t'(NumSlots))
                   && (stage_q[answer_index] == STAGE_LINK_WAIT)
                   && (link_rsp_i.opcode inside {RSP_COMP, RSP_COMP_DBID}));

  a_retry_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_hit |-> (link_retry_slot_i < slot_t'(NumSlots))
                  && (stage_q[retry_index] == STAGE_LINK_WAIT));

  a_sent_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sent_hit |-> (dat_sent_slot_i < slot_t'(NumSlots)) && (stage_q[sent_index] == STAGE_LINK_SENT));

  a_pass_in_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (link_pass_q & ~link_expect_o & ~link_ready & ~retry_waiting) == '0);

  a_given_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    given_hit |-> link_pass_q[given_index]);

  a_link_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(link_grant) && $onehot0(data_grant));

endmodule
