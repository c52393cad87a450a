// Back-invalidation entries and the reconfiguration sweep engine.
module fb_backinv
  import fb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  input  fb_cfg_t cfg_i,

  // Victims and sweep removals from the pipes
  output logic [BiW:0] free_count_o,  // the pipes count their own requests in flight against it
  input  logic [NumPipes-1:0] req_valid_i,
  input  backinv_req_t [NumPipes-1:0] req_i,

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

  typedef enum logic [2:0] {
    STAGE_FREE       = 3'd0,
    STAGE_ISSUE      = 3'd1,  // snoop job not yet sent to fb_snoop
    STAGE_SNOOP      = 3'd2,
    STAGE_WRITE      = 3'd3,  // snoop data to be written to memory
    STAGE_WRITE_WAIT = 3'd4,  // both W beats not yet accepted
    STAGE_RELEASE    = 3'd5
  } stage_e;

  typedef struct packed {
    line_t line;
    logic broadcast;
    logic include_owner;
    logic include_sharers;
    agent_t owner;
    sharer_t sharers;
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
      info.include_sharers = (req.state == DIR_SC) || (req.state == DIR_SD);
    end
    return info;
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

  assign req_info[0] = request_info(req_i[0]);
  assign req_info[1] = request_info(req_i[1]);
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
              stage_q[e] <= snp_done_summary_i.data_to_home ? STAGE_WRITE : STAGE_RELEASE;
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

  // The configuration reaches this unit through the sweep command
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, snp_done_summary_i.dirty, snp_done_summary_i.forwarded,
                        snp_done_summary_i.owner_kept, snp_done_summary_i.count,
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

endmodule
