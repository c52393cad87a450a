// Write data of the memory interface: data buffer reads to AXI4 W beats.
module fb_mem_wdata
  import fb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // Data job of each write sent on AW
  input  logic job_valid_i,
  input  slot_t job_slot_i,
  input  logic job_strobed_i,
  output logic job_ready_o,

  // Write data from the data buffer
  output logic buf_rd_valid_o,
  output slot_t buf_rd_slot_o,
  output logic buf_rd_beat_o,
  input  logic buf_rd_ready_i,
  input  logic buf_rd_data_valid_i,
  input  data_t buf_rd_data_i,
  input  be_t buf_rd_strb_i,

  // AXI4 W
  output logic [AxiDataW-1:0] m_axi_wdata_o,
  output logic [AxiStrbW-1:0] m_axi_wstrb_o,
  output logic m_axi_wlast_o,
  output logic m_axi_wvalid_o,
  input  logic m_axi_wready_i,

  output logic wr_done_valid_o,  // both W beats of the slot accepted
  output slot_t wr_done_slot_o,
  output logic idle_o
);

  localparam int unsigned WriteJobDepth = 4;
  localparam int unsigned WriteBeatDepth = 4;
  localparam int unsigned BeatCountW = 3;

  typedef struct packed {
    slot_t slot;
    logic strobed;
  } write_job_t;

  // A buffer read waiting for its data
  typedef struct packed {
    slot_t slot;
    logic strobed;
    logic last;
  } inflight_t;

  typedef struct packed {
    data_t data;
    be_t strb;
    logic last;
    slot_t slot;
  } write_beat_t;

  // JOB QUEUE
  write_job_t job_in;
  write_job_t job;
  logic job_valid;
  logic job_pop;

  assign job_in.slot    = job_slot_i;
  assign job_in.strobed = job_strobed_i;

  fb_fifo #(
      .T    (write_job_t),
      .Depth(WriteJobDepth)
  ) u_job_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (job_valid_i),
    .in_ready_o (job_ready_o),
    .in_data_i  (job_in),
    .out_valid_o(job_valid),
    .out_ready_i(job_pop),
    .out_data_o (job)
  );

  // BUFFER READS
  // Limited to the room left in the beat queue
  logic read_beat_q;
  logic [BeatCountW-1:0] beats_reserved_q;
  logic buf_read;
  logic beat_valid;
  logic beat_pop;
  logic beat_in_ready;
  write_beat_t beat;
  write_beat_t beat_in;
  inflight_t inflight_in;
  inflight_t inflight;
  logic inflight_valid;
  logic inflight_ready;

  assign buf_rd_valid_o = job_valid && (beats_reserved_q < BeatCountW'(WriteBeatDepth));
  assign buf_rd_slot_o  = job.slot;
  assign buf_rd_beat_o  = read_beat_q;
  assign buf_read       = buf_rd_valid_o && buf_rd_ready_i;
  assign job_pop        = buf_read && read_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q      <= 1'b0;
      beats_reserved_q <= '0;
    end else begin
      if (buf_read) begin
        read_beat_q <= !read_beat_q;
      end
      if (buf_read && !beat_pop) begin
        beats_reserved_q <= beats_reserved_q + 1'b1;
      end else if (!buf_read && beat_pop) begin
        beats_reserved_q <= beats_reserved_q - 1'b1;
      end
    end
  end

  // The data buffer answers a read one or more cycles after taking it, in order, so the reads
  // wait for their data in a queue as deep as the beats they have reserved.
  assign inflight_in.slot    = job.slot;
  assign inflight_in.strobed = job.strobed;
  assign inflight_in.last    = read_beat_q;

  fb_fifo #(
      .T    (inflight_t),
      .Depth(WriteBeatDepth)
  ) u_inflight (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (buf_read),
    .in_ready_o (inflight_ready),
    .in_data_i  (inflight_in),
    .out_valid_o(inflight_valid),
    .out_ready_i(buf_rd_data_valid_i),
    .out_data_o (inflight)
  );

  // W BEATS
  assign beat_in.data = buf_rd_data_i;
  assign beat_in.strb = inflight.strobed ? buf_rd_strb_i : '1;
  assign beat_in.last = inflight.last;
  assign beat_in.slot = inflight.slot;

  fb_fifo #(
      .T    (write_beat_t),
      .Depth(WriteBeatDepth)
  ) u_beat_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (buf_rd_data_valid_i),
    .in_ready_o (beat_in_ready),
    .in_data_i  (beat_in),
    .out_valid_o(beat_valid),
    .out_ready_i(m_axi_wready_i),
    .out_data_o (beat)
  );

  assign beat_pop       = beat_valid && m_axi_wready_i;
  assign m_axi_wvalid_o = beat_valid;
  assign m_axi_wdata_o  = beat.data;
  assign m_axi_wstrb_o  = beat.strb;
  assign m_axi_wlast_o  = beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_valid_o <= 1'b0;
      wr_done_slot_o  <= '0;
    end else begin
      wr_done_valid_o <= beat_pop && beat.last;
      if (beat_pop && beat.last) begin
        wr_done_slot_o <= beat.slot;
      end
    end
  end

  assign idle_o = !job_valid && (beats_reserved_q == '0);

  // ASSERTIONS
  logic w_stall;
  logic buf_rd_stall;
  write_beat_t w_payload;
  logic [SlotW:0] buf_rd_payload;

  assign w_stall        = m_axi_wvalid_o && !m_axi_wready_i;
  assign buf_rd_stall   = buf_rd_valid_o && !buf_rd_ready_i;
  assign w_payload      = beat;
  assign buf_rd_payload = {buf_rd_slot_o, buf_rd_beat_o};

  assert property (@(posedge clk_i) disable iff (!rst_ni) w_stall |=> m_axi_wvalid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_stall |=> $stable(w_payload));
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_rd_stall |=> buf_rd_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_rd_stall |=> $stable(buf_rd_payload));

  // Room for every beat is reserved before its buffer read
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_rd_data_valid_i |-> inflight_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_read |-> inflight_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_rd_data_valid_i |-> beat_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beats_reserved_q <= BeatCountW'(WriteBeatDepth));

endmodule
