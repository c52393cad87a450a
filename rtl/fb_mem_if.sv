// AXI4 master with speculative reads, cancel and the write table.
module fb_mem_if
  import fb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // Reads from the tracker
  input  logic rd_valid_i,
  input  mem_read_t rd_i,
  output logic rd_ready_o,
  input  logic cancel_valid_i,
  input  slot_t cancel_slot_i,
  output logic rd_done_valid_o,
  output slot_t rd_done_slot_o,
  output logic rd_done_err_o,
  output logic rd_done_dropped_o,

  // Read data to the data buffer, always accepted
  output logic buf_wr_valid_o,
  output slot_t buf_wr_slot_o,
  output logic buf_wr_beat_o,
  output data_t buf_wr_data_o,

  // Writes from the tracker (0) and the back-invalidation unit (1)
  input  logic [1:0] wr_valid_i,
  input  mem_write_t [1:0] wr_i,
  output logic [1:0] wr_ready_o,
  output logic wr_done_valid_o,  // both W beats of the slot accepted
  output slot_t wr_done_slot_o,

  // Write data from the data buffer
  output logic buf_rd_valid_o,
  output slot_t buf_rd_slot_o,
  output logic buf_rd_beat_o,
  input  logic buf_rd_ready_i,
  input  logic buf_rd_data_valid_i,
  input  data_t buf_rd_data_i,
  input  be_t buf_rd_strb_i,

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

  output logic idle_o,
  output err_event_t err_o,
  output perf_vec_t perf_o
);

  localparam int unsigned ParkEntries = 4;

  // AXI attributes, the same on every burst
  localparam logic [7:0] BurstLen = 8'd1;  // two beats
  localparam logic [2:0] BurstSize = 3'd5;  // 32 bytes
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheAttr = 4'b0011;  // normal non-cacheable bufferable
  localparam logic [2:0] ProtAttr = 3'b000;  // unprivileged, secure, data
  localparam logic [3:0] QosAttr = 4'd0;

  typedef logic [WriteTableW-1:0] wt_index_t;

  localparam int unsigned SlotIndexW = $clog2(TrkEntries);
  localparam int unsigned SlotSpan = 2 ** SlotIndexW;

  // Reads use tracker slots only, so the Small build drops the top slot bit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotIndexW-1:0] slot_index(slot_t slot);
    return SlotIndexW'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [AxiAddrW-1:0] line_addr(line_t line);
    return {line, {LineOffW{1'b0}}};
  endfunction

  // ==========================================================================
  // READ REQUESTS
  // ==========================================================================

  // Per-slot read state
  logic [TrkEntries-1:0] rd_pending_q;
  logic [TrkEntries-1:0] rd_cancel_q;
  logic [TrkEntries-1:0] rd_beat_q;
  logic [TrkEntries-1:0] rd_err_q;
  line_t rd_line_q[TrkEntries];

  // Read views padded to a power of two, so that a slot index past the tracker reads zero
  logic [SlotSpan-1:0] rd_pending_view;
  logic [SlotSpan-1:0] rd_cancel_view;
  logic [SlotSpan-1:0] rd_beat_view;
  logic [SlotSpan-1:0] rd_err_view;
  line_t rd_line_view[SlotSpan];

  always_comb begin
    for (int s = 0; s < SlotSpan; s++) begin
      rd_pending_view[s] = (s < TrkEntries) ? rd_pending_q[s] : 1'b0;
      rd_cancel_view[s]  = (s < TrkEntries) ? rd_cancel_q[s] : 1'b0;
      rd_beat_view[s]    = (s < TrkEntries) ? rd_beat_q[s] : 1'b0;
      rd_err_view[s]     = (s < TrkEntries) ? rd_err_q[s] : 1'b0;
      rd_line_view[s]    = (s < TrkEntries) ? rd_line_q[s] : '0;
    end
  end

  // AR queue of slot ids, with its oldest read and that read's line held in registers
  logic queue_in_ready;
  logic queue_valid;
  slot_t queue_slot;
  line_t queue_line;
  logic queue_pop;
  logic rd_accept;
  logic fifo_push;
  logic fifo_valid;
  slot_t fifo_slot;
  logic fifo_pop;
  logic head_valid_q;
  slot_t head_slot_q;
  line_t head_line_q;
  logic head_cancel_q;
  logic head_free;
  logic head_direct;

  assign rd_accept  = rd_valid_i && rd_ready_o;
  assign rd_ready_o = queue_in_ready;

  // A read goes straight to the head when no other read waits ahead of it
  assign head_free   = !queue_valid || queue_pop;
  assign fifo_pop    = head_free && fifo_valid;
  assign head_direct = rd_accept && head_free && !fifo_valid;
  assign fifo_push   = rd_accept && !head_direct;

  fb_fifo #(
      .T    (slot_t),
      .Depth(SlotSpan)
  ) u_ar_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (fifo_push),
    .in_ready_o (queue_in_ready),
    .in_data_i  (rd_i.slot),
    .out_valid_o(fifo_valid),
    .out_ready_i(fifo_pop),
    .out_data_o (fifo_slot)
  );

  // The cancel flag of the head read is kept beside it, so that the candidate does not look up
  // the slot flags on its way to the read completion port.
  logic cancel_hits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      head_slot_q   <= '0;
      head_line_q   <= '0;
      head_cancel_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= fifo_valid || head_direct;
      if (fifo_valid) begin
        head_slot_q   <= fifo_slot;
        head_line_q   <= rd_line_view[slot_index(fifo_slot)];
        head_cancel_q <= rd_cancel_view[slot_index(fifo_slot)] ||
                         (cancel_hits && cancel_slot_i == fifo_slot);
      end else if (head_direct) begin
        head_slot_q   <= rd_i.slot;
        head_line_q   <= rd_i.line;
        head_cancel_q <= cancel_hits && cancel_slot_i == rd_i.slot;
      end
    end else if (cancel_hits && cancel_slot_i == head_slot_q) begin
      head_cancel_q <= 1'b1;
    end
  end

  assign queue_valid = head_valid_q;
  assign queue_slot  = head_slot_q;
  assign queue_line  = head_line_q;

  always_ff @(posedge clk_i) begin
    if (rd_accept) begin
      rd_line_q[slot_index(rd_i.slot)] <= rd_i.line;
    end
  end

  // Parked reads wait for the B of the write they collided with. A read that hit a write still
  // queued ahead of the table first waits for that write to be allocated, and then for its B.
  logic [ParkEntries-1:0] park_valid_q;
  logic [ParkEntries-1:0] park_wait_alloc_q;  // hit write not in the table yet
  logic [ParkEntries-1:0] park_released_q;
  logic [ParkEntries-1:0] park_cancel_q;
  slot_t [ParkEntries-1:0] park_slot_q;
  line_t [ParkEntries-1:0] park_line_q;
  wt_index_t [ParkEntries-1:0] park_wait_q;
  logic [ParkEntries-1:0] park_ready;
  logic [ParkEntries-1:0] park_free_onehot;
  logic [ParkEntries-1:0] park_pick_onehot;
  logic [$clog2(ParkEntries)-1:0] park_pick;
  logic [$clog2(ParkEntries)-1:0] park_free;
  logic park_any_ready;
  logic park_has_free;

  // B response
  logic b_fire;
  wt_index_t b_index;

  assign b_fire  = m_axi_bvalid_i;
  assign b_index = m_axi_bid_i[WriteTableW-1:0];

  always_comb begin
    for (int i = 0; i < ParkEntries; i++) begin
      park_ready[i] = park_valid_q[i] && (park_released_q[i] || park_cancel_q[i]);
    end
    park_pick_onehot = park_ready & ~(park_ready - 1'b1);
    park_free_onehot = ~park_valid_q & ~(~park_valid_q - 1'b1);
    park_any_ready   = |park_ready;
    park_has_free    = |park_free_onehot;
    park_pick        = '0;
    park_free        = '0;
    for (int i = 0; i < ParkEntries; i++) begin
      if (park_pick_onehot[i]) park_pick = i[$clog2(ParkEntries)-1:0];
      if (park_free_onehot[i]) park_free = i[$clog2(ParkEntries)-1:0];
    end
  end

  // Candidate check
  logic cand_valid;
  logic cand_from_park;
  slot_t cand_slot;
  line_t cand_line;
  logic cand_cancel;
  logic cand_hit;
  wt_index_t cand_hit_index;
  logic cand_hit_queued;

  // Write entering the table
  logic alloc_valid;
  wt_index_t alloc_index;
  line_t alloc_line;

  assign cand_from_park = park_any_ready;
  assign cand_valid     = park_any_ready || queue_valid;
  assign cand_slot      = park_any_ready ? park_slot_q[park_pick] : queue_slot;
  assign cand_line      = park_any_ready ? park_line_q[park_pick] : queue_line;

  // A cancel that arrives in the cycle the read is loaded into AR is too late to stop it,
  // so that read's data is dropped on return instead.
  assign cand_cancel = park_any_ready ? park_cancel_q[park_pick] : head_cancel_q;

  // AR register
  logic ar_valid_q;
  slot_t ar_slot_q;
  line_t ar_line_q;
  logic ar_free;
  logic ar_load;

  assign ar_free = !ar_valid_q || m_axi_arready_i;

  // Completion of reads, from R beats or from cancelled reads leaving the queue
  logic r_done;
  logic cancel_done;
  logic park_store;
  logic park_rearm;
  logic cand_consume;

  always_comb begin
    ar_load      = 1'b0;
    cancel_done  = 1'b0;
    park_store   = 1'b0;
    park_rearm   = 1'b0;
    cand_consume = 1'b0;
    if (cand_valid) begin
      if (cand_cancel) begin
        cancel_done  = !r_done;
        cand_consume = !r_done;
      end else if (cand_hit) begin
        park_rearm   = cand_from_park;
        park_store   = !cand_from_park && park_has_free;
        cand_consume = park_store;
      end else begin
        ar_load      = ar_free;
        cand_consume = ar_free;
      end
    end
  end

  assign queue_pop = cand_consume && !cand_from_park;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q      <= '0;
      park_wait_alloc_q <= '0;
      park_released_q   <= '0;
      park_cancel_q     <= '0;
      park_slot_q       <= '0;
      park_line_q       <= '0;
      park_wait_q       <= '0;
    end else begin
      for (int i = 0; i < ParkEntries; i++) begin
        if (b_fire && park_valid_q[i] && !park_wait_alloc_q[i] && park_wait_q[i] == b_index) begin
          park_released_q[i] <= 1'b1;
        end
        if (alloc_valid && park_valid_q[i] && park_wait_alloc_q[i] && alloc_line == park_line_q[i]) begin
          park_wait_alloc_q[i] <= 1'b0;
          park_wait_q[i]       <= alloc_index;
        end
        if (cancel_hits && park_valid_q[i] && cancel_slot_i == park_slot_q[i]) begin
          park_cancel_q[i] <= 1'b1;
        end
      end
      if (cand_from_park && cand_consume) begin
        park_valid_q[park_pick] <= 1'b0;
      end
      if (park_rearm) begin
        park_wait_alloc_q[park_pick] <= cand_hit_queued;
        park_wait_q[park_pick]       <= cand_hit_index;
        park_released_q[park_pick]   <= !cand_hit_queued && b_fire && b_index == cand_hit_index;
      end
      if (park_store) begin
        park_valid_q[park_free]      <= 1'b1;
        park_wait_alloc_q[park_free] <= cand_hit_queued;
        park_slot_q[park_free]       <= cand_slot;
        park_line_q[park_free]       <= cand_line;
        park_wait_q[park_free]       <= cand_hit_index;
        park_released_q[park_free]   <= !cand_hit_queued && b_fire && b_index == cand_hit_index;
        park_cancel_q[park_free]     <= cancel_hits && cancel_slot_i == cand_slot;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_slot_q  <= '0;
      ar_line_q  <= '0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load;
      if (ar_load) begin
        ar_slot_q <= cand_slot;
        ar_line_q <= cand_line;
      end
    end
  end

  assign m_axi_arid_o    = AxiIdW'(ar_slot_q);
  assign m_axi_araddr_o  = line_addr(ar_line_q);
  assign m_axi_arlen_o   = BurstLen;
  assign m_axi_arsize_o  = BurstSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = CacheAttr;
  assign m_axi_arprot_o  = ProtAttr;
  assign m_axi_arqos_o   = QosAttr;
  assign m_axi_arvalid_o = ar_valid_q;

  // ==========================================================================
  // READ DATA
  // ==========================================================================

  logic r_valid_q;
  slot_t r_slot_q;
  data_t r_data_q;
  logic r_err_q;
  logic r_last_q;
  logic r_beat_q;  // the second beat of its read
  logic r_dropped_q;  // its read was cancelled
  logic r_first_err_q;  // the first beat of its read had an error

  assign m_axi_rready_o = 1'b1;

  // The slot flags of a beat are looked up as it is taken, so that the data buffer and the tracker
  // see registers. An update of the same slot in that cycle is passed on, because the flags are
  // written only at the next edge.
  slot_t r_in_slot;
  logic r_in_follows;
  logic r_in_beat;
  logic r_in_dropped;
  logic r_in_first_err;

  assign r_in_slot      = m_axi_rid_i[SlotW-1:0];
  assign r_in_follows   = r_valid_q && !r_beat_q && r_slot_q == r_in_slot;
  assign r_in_beat      = rd_beat_view[slot_index(r_in_slot)] || r_in_follows;
  assign r_in_dropped   = rd_cancel_view[slot_index(r_in_slot)] ||
                          (cancel_valid_i && cancel_slot_i == r_in_slot);
  assign r_in_first_err = rd_err_view[slot_index(r_in_slot)] || (r_in_follows && r_err_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q     <= 1'b0;
      r_slot_q      <= '0;
      r_err_q       <= 1'b0;
      r_last_q      <= 1'b0;
      r_beat_q      <= 1'b0;
      r_dropped_q   <= 1'b0;
      r_first_err_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i;
      if (m_axi_rvalid_i) begin
        r_slot_q      <= r_in_slot;
        r_err_q       <= m_axi_rresp_i[1];
        r_last_q      <= m_axi_rlast_i;
        r_beat_q      <= r_in_beat;
        r_dropped_q   <= r_in_dropped;
        r_first_err_q <= r_in_first_err;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i) begin
      r_data_q <= m_axi_rdata_i;
    end
  end

  logic r_beat;
  logic r_dropped;

  assign r_beat    = r_beat_q;
  assign r_dropped = r_dropped_q;
  assign r_done    = r_valid_q && r_beat;

  assign buf_wr_valid_o = r_valid_q && !r_dropped;
  assign buf_wr_slot_o  = r_slot_q;
  assign buf_wr_beat_o  = r_beat;
  assign buf_wr_data_o  = r_data_q;

  assign rd_done_valid_o   = r_done || cancel_done;
  assign rd_done_slot_o    = r_done ? r_slot_q : cand_slot;
  assign rd_done_err_o     = r_done && (r_err_q || r_first_err_q);
  assign rd_done_dropped_o = r_done ? r_dropped : 1'b1;

  // Per-slot state update
  logic cancel_pending;
  logic cancel_completes;

  assign cancel_pending   = rd_pending_view[slot_index(cancel_slot_i)];
  assign cancel_completes = rd_done_valid_o && rd_done_slot_o == cancel_slot_i;
  assign cancel_hits      = cancel_valid_i && cancel_pending && !cancel_completes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= '0;
      rd_cancel_q  <= '0;
      rd_beat_q    <= '0;
      rd_err_q     <= '0;
    end else begin
      if (r_valid_q && !r_beat) begin
        rd_beat_q[slot_index(r_slot_q)] <= 1'b1;
        rd_err_q[slot_index(r_slot_q)]  <= r_err_q;
      end
      if (cancel_hits) begin
        rd_cancel_q[slot_index(cancel_slot_i)] <= 1'b1;
      end
      if (rd_done_valid_o) begin
        rd_pending_q[slot_index(rd_done_slot_o)] <= 1'b0;
        rd_cancel_q[slot_index(rd_done_slot_o)]  <= 1'b0;
        rd_beat_q[slot_index(rd_done_slot_o)]    <= 1'b0;
        rd_err_q[slot_index(rd_done_slot_o)]     <= 1'b0;
      end
      if (rd_accept) begin
        rd_pending_q[slot_index(rd_i.slot)] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // WRITE REQUESTS
  // ==========================================================================

  logic job_in_valid;
  slot_t job_in_slot;
  logic job_in_strobed;
  logic job_in_ready;
  logic wtable_idle;
  wt_index_t aw_index;
  line_t aw_line;
  line_t b_line;

  fb_mem_wtable u_wtable (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wr_valid_i      (wr_valid_i),
    .wr_i            (wr_i),
    .wr_ready_o      (wr_ready_o),
    .job_valid_o     (job_in_valid),
    .job_slot_o      (job_in_slot),
    .job_strobed_o   (job_in_strobed),
    .job_ready_i     (job_in_ready),
    .read_line_i     (cand_line),
    .read_issue_i    (ar_load),
    .read_hit_o      (cand_hit),
    .read_hit_index_o(cand_hit_index),
    .read_hit_queued_o(cand_hit_queued),
    .alloc_valid_o   (alloc_valid),
    .alloc_index_o   (alloc_index),
    .alloc_line_o    (alloc_line),
    .aw_valid_o      (m_axi_awvalid_o),
    .aw_index_o      (aw_index),
    .aw_line_o       (aw_line),
    .aw_ready_i      (m_axi_awready_i),
    .b_valid_i       (b_fire),
    .b_index_i       (b_index),
    .b_line_o        (b_line),
    .idle_o          (wtable_idle)
  );

  assign m_axi_awid_o    = AxiIdW'(aw_index);
  assign m_axi_awaddr_o  = line_addr(aw_line);
  assign m_axi_awlen_o   = BurstLen;
  assign m_axi_awsize_o  = BurstSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = CacheAttr;
  assign m_axi_awprot_o  = ProtAttr;
  assign m_axi_awqos_o   = QosAttr;

  assign m_axi_bready_o  = 1'b1;

  // ==========================================================================
  // WRITE DATA
  // ==========================================================================

  logic wdata_idle;

  fb_mem_wdata u_wdata (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .job_valid_i        (job_in_valid),
    .job_slot_i         (job_in_slot),
    .job_strobed_i      (job_in_strobed),
    .job_ready_o        (job_in_ready),
    .buf_rd_valid_o     (buf_rd_valid_o),
    .buf_rd_slot_o      (buf_rd_slot_o),
    .buf_rd_beat_o      (buf_rd_beat_o),
    .buf_rd_ready_i     (buf_rd_ready_i),
    .buf_rd_data_valid_i(buf_rd_data_valid_i),
    .buf_rd_data_i      (buf_rd_data_i),
    .buf_rd_strb_i      (buf_rd_strb_i),
    .m_axi_wdata_o      (m_axi_wdata_o),
    .m_axi_wstrb_o      (m_axi_wstrb_o),
    .m_axi_wlast_o      (m_axi_wlast_o),
    .m_axi_wvalid_o     (m_axi_wvalid_o),
    .m_axi_wready_i     (m_axi_wready_i),
    .wr_done_valid_o    (wr_done_valid_o),
    .wr_done_slot_o     (wr_done_slot_o),
    .idle_o             (wdata_idle)
  );

  // ==========================================================================
  // ERRORS, COUNTERS, IDLE
  // ==========================================================================

  // A write error goes ahead of a read error in the same cycle, which then counts as extra
  logic b_err;
  logic r_err_event;
  err_event_t err_d;

  assign b_err       = b_fire && m_axi_bresp_i[1];
  assign r_err_event = r_done && (r_err_q || r_first_err_q);

  always_comb begin
    err_d = '0;
    if (b_err) begin
      err_d.valid = 1'b1;
      err_d.code  = ERR_AXI_WRITE;
      err_d.irq   = 1'b1;
      err_d.line  = b_line;
      err_d.extra = ErrExtraW'(r_err_event);
    end else if (r_err_event) begin
      err_d.valid = 1'b1;
      err_d.code  = ERR_AXI_READ;
      err_d.line  = rd_line_view[slot_index(r_slot_q)];
    end
    err_d.set = line_set(err_d.line);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= err_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_o <= '0;
    end else begin
      perf_o                   <= '0;
      perf_o[PERF_AXI_READ]    <= m_axi_arvalid_o && m_axi_arready_i;
      perf_o[PERF_AXI_WRITE]   <= m_axi_awvalid_o && m_axi_awready_i;
      perf_o[PERF_SPEC_READ]   <= rd_accept && rd_i.spec;
      perf_o[PERF_SPEC_CANCEL] <= cancel_hits;
    end
  end

  assign idle_o = !(|rd_pending_q) && wtable_idle && wdata_idle && !ar_valid_q;

  // Upper id bits and the OKAY/EXOKAY bit
  logic unused_inputs;

  assign unused_inputs = ^{m_axi_rid_i, m_axi_bid_i, m_axi_rresp_i[0], m_axi_bresp_i[0]};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  // Handshake stability
  logic ar_stall;
  logic aw_stall;

  assign ar_stall     = m_axi_arvalid_o && !m_axi_arready_i;
  assign aw_stall     = m_axi_awvalid_o && !m_axi_awready_i;

  logic [AxiAddrW+AxiIdW-1:0] ar_payload;
  logic [AxiAddrW+AxiIdW-1:0] aw_payload;

  assign ar_payload     = {m_axi_araddr_o, m_axi_arid_o};
  assign aw_payload     = {m_axi_awaddr_o, m_axi_awid_o};

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_stall |=> m_axi_arvalid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_stall |=> $stable(ar_payload));
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_stall |=> m_axi_awvalid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_stall |=> $stable(aw_payload));

  // Reads: tracker slots only, one per slot, R beats only for issued reads
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> rd_i.slot < slot_t'(TrkEntries));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> rd_ready_o);

  logic accept_busy_slot;
  logic r_unknown_slot;

  assign accept_busy_slot = rd_accept && rd_pending_view[slot_index(rd_i.slot)];
  assign r_unknown_slot   = m_axi_rvalid_i && (m_axi_rid_i >= AxiIdW'(TrkEntries) ||
                                              !rd_pending_view[slot_index(m_axi_rid_i[SlotW-1:0])]);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept_busy_slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_unknown_slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> r_last_q == r_beat);

  // Flags taken with a beat against the slot state
  logic [SlotIndexW-1:0] r_index;

  assign r_index = slot_index(r_slot_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> r_beat_q == rd_beat_view[r_index]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> r_dropped_q == rd_cancel_view[r_index]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> r_first_err_q == rd_err_view[r_index]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_load |-> !cand_cancel);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid |-> cand_line == rd_line_view[slot_index(cand_slot)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_valid |-> queue_valid);

  // Cancel flags held beside the head and the parked reads against the slot flags
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> head_cancel_q == rd_cancel_view[slot_index(head_slot_q)]);
  for (genvar entry = 0; entry < ParkEntries; entry++) begin : g_park_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_valid_q[entry] |-> park_cancel_q[entry] == rd_cancel_view[slot_index(park_slot_q[entry])]);
  end

  // B ids name write-table entries
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> m_axi_bid_i < AxiIdW'(WriteTableEntries));

  // A parked read waits on a table index only once its write has one
  for (genvar entry = 0; entry < ParkEntries; entry++) begin : g_park_wait_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_valid_q[entry] && park_wait_alloc_q[entry] |-> !park_released_q[entry]);
  end

`ifndef SYNTHESIS
  // Every write from its port handshake to its B, kept from the AXI ports alone and apart from
  // the write table. A B frees a record in the next cycle, as the table frees its entry.
  localparam int unsigned ShadowEntries = WriteTableEntries + 16;

  logic [ShadowEntries-1:0] shadow_valid_q;
  logic [ShadowEntries-1:0] shadow_valid_d;
  logic [ShadowEntries-1:0] shadow_issued_q;
  logic [ShadowEntries-1:0] shadow_issued_d;
  line_t shadow_line_q[ShadowEntries];
  line_t shadow_line_d[ShadowEntries];
  logic [AxiIdW-1:0] shadow_id_q[ShadowEntries];
  logic [AxiIdW-1:0] shadow_id_d[ShadowEntries];
  logic [1:0] shadow_placed;
  logic shadow_aw_found;
  logic ar_line_written;

  always_comb begin
    shadow_valid_d  = shadow_valid_q;
    shadow_issued_d = shadow_issued_q;
    shadow_line_d   = shadow_line_q;
    shadow_id_d     = shadow_id_q;
    shadow_placed   = '0;
    shadow_aw_found = 1'b0;
    ar_line_written = 1'b0;

    for (int i = 0; i < ShadowEntries; i++) begin
      if (b_fire && shadow_valid_q[i] && shadow_issued_q[i] && shadow_id_q[i] == m_axi_bid_i) begin
        shadow_valid_d[i] = 1'b0;
      end
      if (m_axi_awvalid_o && m_axi_awready_i && !shadow_aw_found && shadow_valid_q[i] &&
          !shadow_issued_q[i] && line_addr(shadow_line_q[i]) == m_axi_awaddr_o) begin
        shadow_issued_d[i] = 1'b1;
        shadow_id_d[i]     = m_axi_awid_o;
        shadow_aw_found    = 1'b1;
      end
      if (shadow_valid_q[i] && shadow_line_q[i] == cand_line) ar_line_written = 1'b1;
    end

    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < ShadowEntries; i++) begin
        if (wr_valid_i[port] && wr_ready_o[port] && !shadow_placed[port] && !shadow_valid_d[i]) begin
          shadow_valid_d[i]   = 1'b1;
          shadow_issued_d[i]  = 1'b0;
          shadow_line_d[i]    = wr_i[port].line;
          shadow_placed[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q  <= '0;
      shadow_issued_q <= '0;
    end else begin
      shadow_valid_q  <= shadow_valid_d;
      shadow_issued_q <= shadow_issued_d;
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_line_q <= shadow_line_d;
    shadow_id_q   <= shadow_id_d;
  end

  // No AR for a line with a write outstanding anywhere in the unit
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_load |-> !ar_line_written);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && m_axi_awready_i |-> shadow_aw_found);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_valid_i & wr_ready_o) == shadow_placed);
`endif

endmodule
