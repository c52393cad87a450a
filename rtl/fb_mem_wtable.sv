// Write table of the memory interface: line writes from request to B response.
module fb_mem_wtable
  import fb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // Writes from the tracker (0) and the back-invalidation unit (1)
  input  logic [1:0] wr_valid_i,
  input  mem_write_t [1:0] wr_i,
  output logic [1:0] wr_ready_o,

  // Data job of each write sent on AW
  output logic job_valid_o,
  output slot_t job_slot_o,
  output logic job_strobed_o,
  input  logic job_ready_i,

  // Line hazard seen by the read path
  input  line_t read_line_i,
  input  logic read_issue_i,  // read_line_i is loaded into AR this cycle
  output logic read_hit_o,
  output logic [WriteTableW-1:0] read_hit_index_o,
  output logic read_hit_queued_o,  // the hit write has no table entry yet

  // Write entering the table, for reads parked behind a queued write
  output logic alloc_valid_o,
  output logic [WriteTableW-1:0] alloc_index_o,
  output line_t alloc_line_o,

  // AW and B
  output logic aw_valid_o,
  output logic [WriteTableW-1:0] aw_index_o,
  output line_t aw_line_o,
  input  logic aw_ready_i,
  input  logic b_valid_i,
  input  logic [WriteTableW-1:0] b_index_i,
  output line_t b_line_o,

  output logic idle_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam logic [QueueW-1:0] QueueLast = QueueW'(QueueDepth - 1);
  localparam int unsigned ParkEntries = 4;
  localparam int unsigned ParkW = $clog2(ParkEntries);

  typedef logic [WriteTableW-1:0] wt_index_t;

  // TABLE
  logic [WriteTableEntries-1:0] valid_q;
  line_t [WriteTableEntries-1:0] entry_line;
  logic [WriteTableEntries-1:0] line_load;
  logic [WriteTableEntries-1:0] b_select;

  // ==========================================================================
  // WRITE QUEUES
  // ==========================================================================

  // Each port has its own queue, so that its ready comes from the queue entries alone and never
  // from the valid of the other port. The arbiter picks between the two queue heads. The entries
  // are flops with their own valid bits, because the read hazard compares every one of them.
  logic [1:0] port_valid;
  mem_write_t [1:0] port_head;
  logic [1:0] port_grant;
  logic [1:0] port_pop;
  logic [1:0] port_push;
  logic queue_valid;
  mem_write_t queue_head;
  logic queue_pop;

  logic [1:0][QueueDepth-1:0] queue_entry_valid_q;
  mem_write_t [1:0][QueueDepth-1:0] queue_entry_q;
  logic [1:0][QueueW-1:0] queue_write_ptr_q;
  logic [1:0][QueueW-1:0] queue_read_ptr_q;

  // Older writes of the same line in the other port queue, one bit per entry there
  logic [1:0][QueueDepth-1:0][QueueDepth-1:0] queue_older_q;
  logic [1:0][QueueDepth-1:0] queue_older_next;
  logic [1:0][QueueDepth-1:0] queue_leave;
  logic [1:0] port_clear;

  for (genvar port = 0; port < 2; port++) begin : g_port
    assign wr_ready_o[port] = !(&queue_entry_valid_q[port]);
    assign port_push[port]  = wr_valid_i[port] && wr_ready_o[port];
    assign port_valid[port] = |queue_entry_valid_q[port];
    assign port_head[port]  = queue_entry_q[port][queue_read_ptr_q[port]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_entry_valid_q[port] <= '0;
        queue_write_ptr_q[port]   <= '0;
        queue_read_ptr_q[port]    <= '0;
      end else begin
        if (port_pop[port]) begin
          queue_entry_valid_q[port][queue_read_ptr_q[port]] <= 1'b0;
          queue_read_ptr_q[port] <= (queue_read_ptr_q[port] == QueueLast) ? '0 :
                                    queue_read_ptr_q[port] + 1'b1;
        end
        if (port_push[port]) begin
          queue_entry_valid_q[port][queue_write_ptr_q[port]] <= 1'b1;
          queue_write_ptr_q[port] <= (queue_write_ptr_q[port] == QueueLast) ? '0 :
                                     queue_write_ptr_q[port] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_push[port]) begin
        queue_entry_q[port][queue_write_ptr_q[port]] <= wr_i[port];
      end
    end
  end

  // WRITE ORDER ACROSS PORTS
  // A head waits while an older write of its line sits in the other queue, because the arbiter alone
  // could send the later write first. The bits are set when a write is taken, from every entry of
  // the other queue that stays, and cleared when that entry leaves. Two writes taken in the same
  // cycle count port 0 as the older.
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < QueueDepth; i++) begin
        queue_leave[port][i] = port_pop[port] && queue_read_ptr_q[port] == QueueW'(i);
      end
    end
    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < QueueDepth; i++) begin
        queue_older_next[port][i] = queue_entry_valid_q[1-port][i] && !queue_leave[1-port][i] &&
                                    queue_entry_q[1-port][i].line == wr_i[port].line;
      end
    end
    for (int i = 0; i < QueueDepth; i++) begin
      if (port_push[0] && queue_write_ptr_q[0] == QueueW'(i) && wr_i[0].line == wr_i[1].line) begin
        queue_older_next[1][i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_older_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        for (int i = 0; i < QueueDepth; i++) begin
          queue_older_q[port][i] <= queue_older_q[port][i] & ~queue_leave[1-port];
        end
        if (port_push[port]) begin
          queue_older_q[port][queue_write_ptr_q[port]] <= queue_older_next[port];
        end
      end
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_port_clear
    assign port_clear[port] = port_valid[port] && !(|queue_older_q[port][queue_read_ptr_q[port]]);
  end

  fb_rr_arb #(
      .N(2)
  ) u_port_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (port_clear),
    .gnt_o    (port_grant),
    .advance_i(queue_pop)
  );

  assign queue_valid = |port_clear;
  assign queue_head  = port_grant[1] ? port_head[1] : port_head[0];
  assign port_pop    = port_grant & {2{queue_pop}};

  // ==========================================================================
  // PARKED WRITES
  // ==========================================================================

  // A second write to a line waits here for the B of the first, so writes to other lines pass it
  logic [ParkEntries-1:0] park_valid_q;
  logic [ParkEntries-1:0] park_released_q;
  mem_write_t [ParkEntries-1:0] park_write_q;
  wt_index_t [ParkEntries-1:0] park_wait_q;
  logic [ParkEntries-1:0][ParkEntries-1:0] park_older_q;  // older parked writes of the same line
  logic [ParkEntries-1:0] park_older_next;
  logic [ParkEntries-1:0] park_leave;
  logic [ParkEntries-1:0] park_first;
  logic [ParkEntries-1:0] park_ready;
  logic [ParkEntries-1:0] park_pick_onehot;
  logic [ParkEntries-1:0] park_free_onehot;
  logic [ParkW-1:0] park_pick;
  logic [ParkW-1:0] park_free;

  always_comb begin
    for (int i = 0; i < ParkEntries; i++) park_first[i] = !(|park_older_q[i]);
    park_ready       = park_valid_q & park_released_q & park_first;
    park_pick_onehot = park_ready & ~(park_ready - 1'b1);
    park_free_onehot = ~park_valid_q & ~(~park_valid_q - 1'b1);
    park_pick        = '0;
    park_free        = '0;
    for (int i = 0; i < ParkEntries; i++) begin
      if (park_pick_onehot[i]) park_pick = ParkW'(i);
      if (park_free_onehot[i]) park_free = ParkW'(i);
    end
  end

  // ==========================================================================
  // LOOKUP AND ALLOCATION
  // ==========================================================================

  logic cand_from_park;
  logic cand_valid;
  mem_write_t cand;
  logic cand_hit;
  wt_index_t cand_hit_index;
  logic [WriteTableEntries-1:0] free_onehot;
  logic has_free;
  wt_index_t alloc_index;
  logic aw_free;
  logic alloc;
  logic park_store;
  logic park_rearm;

  assign cand_from_park = |park_ready;
  assign cand_valid     = cand_from_park || queue_valid;
  assign cand           = cand_from_park ? park_write_q[park_pick] : queue_head;
  assign free_onehot    = ~valid_q & ~(~valid_q - 1'b1);
  assign has_free       = |free_onehot;
  assign aw_free        = !aw_valid_o || aw_ready_i;

  always_comb begin
    cand_hit       = 1'b0;
    cand_hit_index = '0;
    alloc_index    = '0;
    for (int i = 0; i < WriteTableEntries; i++) begin
      if (valid_q[i] && entry_line[i] == cand.line) begin
        cand_hit       = 1'b1;
        cand_hit_index = WriteTableW'(i);
      end
      if (free_onehot[i]) alloc_index = WriteTableW'(i);
    end
  end

  assign alloc      = cand_valid && !cand_hit && has_free && aw_free && job_ready_i;
  assign park_rearm = cand_valid && cand_hit && cand_from_park;
  assign park_store = cand_valid && cand_hit && !cand_from_park && (|park_free_onehot);
  assign queue_pop  = !cand_from_park && (alloc || park_store);

  // PARK ORDER
  // Every write of a line that waits in the park is older than the writes of that line still in the
  // queues, so a write entering the park marks the parked writes of its line as older, and only the
  // oldest of a line may leave.
  always_comb begin
    for (int i = 0; i < ParkEntries; i++) begin
      park_older_next[i] = park_valid_q[i] && park_write_q[i].line == queue_head.line;
      park_leave[i]      = alloc && cand_from_park && park_pick == ParkW'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_older_q <= '0;
    end else begin
      for (int i = 0; i < ParkEntries; i++) begin
        park_older_q[i] <= park_older_q[i] & ~park_leave;
      end
      if (park_store) begin
        park_older_q[park_free] <= park_older_next;
      end
    end
  end

  assign job_valid_o   = alloc;
  assign alloc_valid_o = alloc;
  assign alloc_index_o = alloc_index;
  assign alloc_line_o  = cand.line;
  assign job_slot_o    = cand.slot;
  assign job_strobed_o = cand.strobed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q    <= '0;
      park_released_q <= '0;
      park_write_q    <= '0;
      park_wait_q     <= '0;
    end else begin
      for (int i = 0; i < ParkEntries; i++) begin
        if (b_valid_i && park_wait_q[i] == b_index_i) park_released_q[i] <= 1'b1;
      end
      if (alloc && cand_from_park) begin
        park_valid_q[park_pick] <= 1'b0;
      end
      if (park_rearm) begin
        park_wait_q[park_pick]     <= cand_hit_index;
        park_released_q[park_pick] <= b_valid_i && b_index_i == cand_hit_index;
      end
      if (park_store) begin
        park_valid_q[park_free]    <= 1'b1;
        park_write_q[park_free]    <= cand;
        park_wait_q[park_free]     <= cand_hit_index;
        park_released_q[park_free] <= b_valid_i && b_index_i == cand_hit_index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (b_valid_i) begin
        valid_q[b_index_i] <= 1'b0;
      end
      if (alloc) begin
        valid_q[alloc_index] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WriteTableEntries; i++) begin
      line_load[i] = alloc && free_onehot[i];
    end
  end

  // One register per entry, so that synthesis never builds the table as a memory
  for (genvar entry = 0; entry < WriteTableEntries; entry++) begin : g_entry
    line_t line_q;

    always_ff @(posedge clk_i) begin
      if (line_load[entry]) begin
        line_q <= cand.line;
      end
    end

    assign entry_line[entry] = line_q;
  end

  // B line as an AND-OR select
  always_comb begin
    b_line_o = '0;
    for (int i = 0; i < WriteTableEntries; i++) begin
      b_select[i] = b_index_i == wt_index_t'(i);
      b_line_o    = b_line_o | (entry_line[i] & {LineW{b_select[i]}});
    end
  end

  // AW register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
      aw_index_o <= '0;
      aw_line_o  <= '0;
    end else if (aw_free) begin
      aw_valid_o <= alloc;
      if (alloc) begin
        aw_index_o <= alloc_index;
        aw_line_o  <= cand.line;
      end
    end
  end

  // ==========================================================================
  // READ HAZARD
  // ==========================================================================

  // A write counts from the cycle after it is taken on its port, wherever it waits: in a port
  // queue, parked, or in the table. A hit on a write that has no table entry yet gives no index,
  // so the read parks until that write is allocated. The write allocated in this cycle gives its
  // new index, because the read and its AW would otherwise leave in the same cycle.
  logic table_hit;
  logic queued_hit;
  logic alloc_hit;
  wt_index_t table_hit_index;

  always_comb begin
    table_hit       = 1'b0;
    table_hit_index = '0;
    for (int i = 0; i < WriteTableEntries; i++) begin
      if (valid_q[i] && entry_line[i] == read_line_i) begin
        table_hit       = 1'b1;
        table_hit_index = WriteTableW'(i);
      end
    end
    queued_hit = 1'b0;
    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (queue_entry_valid_q[port][i] && queue_entry_q[port][i].line == read_line_i) queued_hit = 1'b1;
      end
    end
    for (int i = 0; i < ParkEntries; i++) begin
      if (park_valid_q[i] && park_write_q[i].line == read_line_i) queued_hit = 1'b1;
    end
  end

  assign alloc_hit         = alloc && cand.line == read_line_i;
  assign read_hit_o        = table_hit || queued_hit;
  assign read_hit_index_o  = alloc_hit ? alloc_index : table_hit_index;
  assign read_hit_queued_o = queued_hit && !table_hit && !alloc_hit;

  assign idle_o = !(|valid_q) && !(|queue_entry_valid_q) && !(|park_valid_q) && !aw_valid_o;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

`ifndef SYNTHESIS
  // Reference compares, written apart from the lookup above
  logic read_line_busy;
  logic aw_line_busy;
  logic [WriteTableW:0] occupancy;

  always_comb begin
    read_line_busy = 1'b0;
    aw_line_busy   = 1'b0;
    occupancy      = '0;
    for (int i = 0; i < WriteTableEntries; i++) begin
      if (valid_q[i] && entry_line[i] == read_line_i) read_line_busy = 1'b1;
      if (valid_q[i] && i != int'(aw_index_o) && entry_line[i] == aw_line_o) aw_line_busy = 1'b1;
      occupancy = occupancy + (WriteTableW + 1)'(valid_q[i]);
    end
    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (queue_entry_valid_q[port][i] && queue_entry_q[port][i].line == read_line_i) read_line_busy = 1'b1;
      end
    end
    for (int i = 0; i < ParkEntries; i++) begin
      if (park_valid_q[i] && park_write_q[i].line == read_line_i) read_line_busy = 1'b1;
    end
  end

  // No read and no second write to a line with a write outstanding
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_issue_i |-> !read_line_busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |-> !aw_line_busy);

  // Occupancy bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= (WriteTableW + 1)'(WriteTableEntries));
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> valid_q[b_index_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !valid_q[alloc_index]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !(b_valid_i && b_index_i == alloc_index));
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_store |-> park_valid_q != '1);

  // A queue head is taken only on its grant
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_pop |-> queue_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_pop));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (port_pop & ~port_valid) == '0);
  for (genvar port = 0; port < 2; port++) begin : g_queue_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_valid[port] |-> queue_entry_valid_q[port][queue_read_ptr_q[port]]);
  end

  // Write order, from a stamp taken at the port handshake, port 0 first in a cycle
  int unsigned taken_count;
  int unsigned queue_stamp[2][QueueDepth];
  int unsigned park_stamp[ParkEntries];
  int unsigned head_stamp;
  int unsigned cand_stamp;
  logic older_in_queues;
  logic older_anywhere;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_count <= 0;
    end else begin
      taken_count <= taken_count + 32'(port_push[0]) + 32'(port_push[1]);
      if (port_push[0]) queue_stamp[0][queue_write_ptr_q[0]] <= taken_count;
      if (port_push[1]) queue_stamp[1][queue_write_ptr_q[1]] <= taken_count + 32'(port_push[0]);
      if (park_store) park_stamp[park_free] <= head_stamp;
    end
  end

  always_comb begin
    head_stamp      = port_grant[1] ? queue_stamp[1][queue_read_ptr_q[1]] : queue_stamp[0][queue_read_ptr_q[0]];
    cand_stamp      = cand_from_park ? park_stamp[park_pick] : head_stamp;
    older_in_queues = 1'b0;
    older_anywhere  = 1'b0;
    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (queue_entry_valid_q[port][i] && queue_entry_q[port][i].line == cand.line &&
            queue_stamp[port][i] < cand_stamp) begin
          older_in_queues = 1'b1;
        end
      end
    end
    older_anywhere = older_in_queues;
    for (int i = 0; i < ParkEntries; i++) begin
      if (park_valid_q[i] && park_write_q[i].line == cand.line && park_stamp[i] < cand_stamp) older_anywhere = 1'b1;
    end
  end

  // A write leaves its queue after every older write of its line there, and takes a table entry
  // after every older write of its line that is still waiting
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_pop |-> !older_in_queues);
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !older_anywhere);

  // A hit without an index only for a write that is not in the table
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_hit_queued_o |-> !table_hit && !alloc_hit);
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_hit |-> !table_hit);
`endif

endmodule
