// Line buffer per slot, DAT in and DAT out, merge of partial writes.
module fb_databuf
  import fb_pkg::*;
#(
  parameter type dat_flit_t = fb_dat_flit_t
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i, // credits may be returned
  input logic [NumSlots-1:0] snoop_expect_i,  // slots with a snoop response outstanding
  input logic [TrkEntries-1:0] write_expect_i,  // slots waiting for request data, by opcode
  input logic [TrkEntries-1:0] evict_expect_i,
  input logic [TrkEntries-1:0] atomic_expect_i,

  // DAT in and DAT out channels
  input logic dat_in_valid_i,
  input dat_flit_t dat_in_flit_i,
  output logic dat_in_credit_o,
  output logic dat_out_valid_o,
  output dat_flit_t dat_out_flit_o,
  input logic dat_out_credit_i,

  // Arrival of every DAT in flit once written to its slot
  output logic arrival_valid_o,
  output dat_arrival_t arrival_o,

  // LDAT in from the link unit, taken without condition, and its arrivals for the tracker
  input  logic link_dat_valid_i,
  input  slot_t link_dat_slot_i,
  input  dat_flit_t link_dat_i,
  output logic link_dat_free_o,  // a flit left the LDAT in queue, written or dropped
  output logic link_arrival_valid_o,
  output dat_arrival_t link_arrival_o,

  // Slot allocation from the tracker (0) and the back-invalidation unit (1)
  input logic  [1:0] clear_valid_i,
  input slot_t [1:0] clear_slot_i,

  // Data egress commands from the tracker
  input logic send_valid_i,
  input dat_send_t send_i,
  output logic send_ready_o,
  output logic sent_valid_o,
  output slot_t sent_slot_o,

  // Data egress commands from the back-invalidation entries, link only
  input  logic bi_send_valid_i,
  input  dat_send_t bi_send_i,
  output logic bi_send_ready_o,
  output logic bi_sent_valid_o,
  output slot_t bi_sent_slot_o,

  // LDAT out, to the link unit's data port. The LDAT out credits at the link port are counted
  // here too, so a flit never waits in the link unit.
  input  logic link_out_credit_i,
  output logic link_out_valid_o,
  output dat_flit_t link_out_flit_o,
  input  logic link_out_ready_i,

  // Memory read data, always accepted
  input logic  mem_wr_valid_i,
  input slot_t mem_wr_slot_i,
  input logic  mem_wr_beat_i,
  input data_t mem_wr_data_i,

  // Memory write data
  input  logic  mem_rd_valid_i,
  input  slot_t mem_rd_slot_i,
  input  logic  mem_rd_beat_i,
  output logic  mem_rd_ready_o,
  output logic  mem_rd_data_valid_o,
  output data_t mem_rd_data_o,
  output be_t   mem_rd_strb_o,

  // Far-atomic access
  input  logic  atom_rd_valid_i,
  input  slot_t atom_rd_slot_i,
  input  logic  atom_rd_flit_i,
  output logic  atom_rd_ready_o,
  output logic  atom_rd_data_valid_o,
  output data_t atom_rd_data_o,
  input  logic  atom_wr_valid_i,
  input  slot_t atom_wr_slot_i,
  input  logic  atom_wr_flit_i,
  input  data_t atom_wr_data_i,
  output logic  atom_wr_ready_o,
  output logic  atom_result_valid_o,  // DAT_ATOMIC_RESULT at the head of the send queue
  output slot_t atom_result_slot_o,
  output logic  atom_result_flit_o,
  input  data_t atom_result_data_i,  // a cycle after the request
  input  be_t   atom_result_be_i,

  output err_event_t err_o,
  output err_event_t link_err_o  // LDAT in flits out of order, error source 8
);

  localparam int unsigned InCountW = $clog2(DatInCredits + 1);
  localparam int unsigned SendDepth = 2;
  localparam int unsigned SlotIndexW = $clog2(NumSlots);

  typedef logic [SlotIndexW-1:0] slot_index_t;

  // Control fields of a DAT in flit, queued beside the flit
  typedef struct packed {
    slot_t slot;
    logic  flit;
    logic  full;  // every byte enabled
    logic  empty;  // no byte enabled
    logic  snoop;  // snoop response data
  } in_info_t;

  typedef enum logic [1:0] {
    IN_IDLE,
    IN_MERGE_READ,  // old flit on the bank output
    IN_MERGE_WRITE
  } in_state_e;

  // ==========================================================================
  // AXI R STAGE
  // ==========================================================================

  // R data waits one cycle in a register and then takes its bank, which no other user
  // can hold against it, so the register never needs a second entry.
  logic  r_valid_q;
  slot_t r_slot_q;
  logic  r_beat_q;
  data_t r_data_q;
  logic  r_after_snoop;
  logic [NumSlots-1:0][FlitsPerLine-1:0] snoop_written_q;
  logic snoop_write;

  always_ff @(posedge clk_i) begin
    if (mem_wr_valid_i) begin
      r_slot_q <= mem_wr_slot_i;
      r_beat_q <= mem_wr_beat_i;
      r_data_q <= mem_wr_data_i;
    end
  end

  // ==========================================================================
  // DAT IN CREDITS AND SKID BUFFER
  // ==========================================================================

  logic [CreditW-1:0] in_sender_credits_q;  // credits the fabric holds
  logic [CreditW-1:0] in_returns_q;  // credits owed to the fabric
  logic [InCountW-1:0] in_held_q;  // flits accepted and not yet written
  logic in_credit_pulse;
  logic in_credit_q;
  logic in_has_credit;
  logic in_known;
  logic [NumSlots-1:0][FlitsPerLine-1:0] in_seen_q;  // flits of the current line taken at the port
  logic [FlitsPerLine-1:0] in_slot_seen;
  logic [NumSlots-1:0] in_req_done_q;  // both flits of the request data taken at the port
  logic in_is_req_data;
  logic in_slot_req_done;
  logic [NumSlots-1:0] write_expect;
  logic [NumSlots-1:0] evict_expect;
  logic [NumSlots-1:0] atomic_expect;
  logic in_slot_expect;
  logic in_repeat;
  logic in_expected;
  logic in_push;
  logic in_drop;
  logic in_overrun;
  logic in_fifo_ready;
  logic head_valid;
  logic head_pop;
  in_info_t in_info;
  in_info_t head_info;
  // The target and transaction id of an incoming flit are not needed once it is in its slot
  /* verilator lint_off UNUSEDSIGNAL */
  dat_flit_t head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_has_credit = (in_sender_credits_q != '0);
  assign in_known = (dat_in_flit_i.opcode inside {DAT_WRITE_DATA, DAT_EVICT_DATA, DAT_SNP_RESP_DATA,
                                                  DAT_ATOMIC_DATA})
      && (32'(dat_in_flit_i.slot) < NumSlots);

  // Back-invalidation slots never take request data
  assign write_expect  = NumSlots'(write_expect_i);
  assign evict_expect  = NumSlots'(evict_expect_i);
  assign atomic_expect = NumSlots'(atomic_expect_i);

  assign in_is_req_data = dat_in_flit_i.opcode inside {DAT_WRITE_DATA, DAT_EVICT_DATA, DAT_ATOMIC_DATA};

  // Slot lookups are AND-OR selects over the slots that exist, because a 7-bit slot can point
  // past the end of the Large build's 112 entries and a priority mux would be too deep.
  logic [NumSlots-1:0] in_select;
  logic [NumSlots-1:0] in_expect;

  always_comb begin
    unique case (dat_in_flit_i.opcode)
      DAT_SNP_RESP_DATA: in_expect = snoop_expect_i;
      DAT_WRITE_DATA: in_expect = write_expect;
      DAT_EVICT_DATA: in_expect = evict_expect;
      DAT_ATOMIC_DATA: in_expect = atomic_expect;
      default: in_expect = '0;
    endcase
  end

  always_comb begin
    in_slot_seen = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      in_select[slot] = 32'(dat_in_flit_i.slot) == slot;
      in_slot_seen |= in_seen_q[slot] & {FlitsPerLine{in_select[slot]}};
    end
    in_slot_expect = |(in_expect & in_select);
    in_slot_req_done = |(in_req_done_q & in_select);
  end

  // A flit that its slot does not expect, that repeats a flit index of the line coming in, or that
  // follows complete request data is dropped before it can overwrite the line that the slot holds.
  // The snoop unit and the tracker count data only after its last flit, so a slot still expects
  // both flits of data on its way.
  assign in_repeat = in_slot_seen[dat_in_flit_i.flit_idx] || (in_is_req_data && in_slot_req_done);
  assign in_expected = in_slot_expect && !in_repeat;
  assign in_push = dat_in_valid_i && in_has_credit && in_known && in_expected;
  assign in_drop = dat_in_valid_i && in_has_credit && !(in_known && in_expected);
  assign in_overrun = dat_in_valid_i && !in_has_credit;
  assign in_credit_pulse = init_done_i && (in_returns_q != '0);

  // The reset value of the owed count is the initial grant, held back until init_done_i
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sender_credits_q <= '0;
      in_returns_q <= CreditW'(DatInCredits);
      in_held_q <= '0;
      in_credit_q <= 1'b0;
    end else begin
      in_sender_credits_q <= in_sender_credits_q + CreditW'(in_credit_pulse)
          - CreditW'(in_push || in_drop);
      in_returns_q <= in_returns_q + CreditW'(head_pop) + CreditW'(in_drop)
          - CreditW'(in_credit_pulse);
      in_held_q <= in_held_q + InCountW'(in_push) - InCountW'(head_pop);
      in_credit_q <= in_credit_pulse;
    end
  end

  // The flits of each line as the port takes them, cleared when the line is complete or its slot
  // is allocated
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seen_q <= '0;
      in_req_done_q <= '0;
    end else begin
      if (in_push) begin
        if (in_slot_seen[!dat_in_flit_i.flit_idx]) begin
          in_seen_q[slot_index_t'(dat_in_flit_i.slot)] <= '0;
          in_req_done_q[slot_index_t'(dat_in_flit_i.slot)] <= in_slot_req_done || in_is_req_data;
        end else begin
          in_seen_q[slot_index_t'(dat_in_flit_i.slot)][dat_in_flit_i.flit_idx] <= 1'b1;
        end
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (clear_valid_i[port]) begin
          in_seen_q[slot_index_t'(clear_slot_i[port])] <= '0;
          in_req_done_q[slot_index_t'(clear_slot_i[port])] <= 1'b0;
        end
      end
    end
  end

  assign dat_in_credit_o = in_credit_q;

  fb_fifo #(
    .T    (dat_flit_t),
    .Depth(DatInCredits)
  ) u_in_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_push),
    .in_ready_o (in_fifo_ready),
    .in_data_i  (dat_in_flit_i),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head)
  );

  // The bank arbitration and the slot lookups read the head through a narrow copy of the queue,
  // whose read pointer does not also drive the wide flit mux.
  logic info_valid;
  logic info_ready;

  assign in_info.slot  = dat_in_flit_i.slot;
  assign in_info.flit  = dat_in_flit_i.flit_idx;
  assign in_info.full  = &dat_in_flit_i.be;
  assign in_info.empty = !(|dat_in_flit_i.be);
  assign in_info.snoop = dat_in_flit_i.opcode == DAT_SNP_RESP_DATA;

  fb_fifo #(
    .T    (in_info_t),
    .Depth(DatInCredits)
  ) u_in_info (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_push),
    .in_ready_o (info_ready),
    .in_data_i  (in_info),
    .out_valid_o(info_valid),
    .out_ready_i(head_pop),
    .out_data_o (head_info)
  );

  // ==========================================================================
  // LDAT IN
  // ==========================================================================

  // The queue holds as many flits as the link has LDAT in credits, because the link unit returns a
  // credit only when a flit leaves it. The narrow copy serves the bank arbitration, as for DAT in.
  typedef struct packed {
    slot_t slot;
    logic  flit;
  } link_info_t;

  logic link_head_valid;
  logic link_info_valid;
  logic link_queue_ready;
  logic link_info_ready;
  logic link_pop;
  link_info_t link_in_info;
  link_info_t link_head_info;
  // The target and transaction id were checked by the link unit
  /* verilator lint_off UNUSEDSIGNAL */
  dat_flit_t link_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic link_gnt;
  logic [NumSlots-1:0] link_first_q;  // first flit of the current line written
  logic [NumSlots-1:0] link_be_any_q;
  logic [NumSlots-1:0] link_result_q;  // slot holds an atomic result from the link
  logic [NumSlots-1:0] link_select;
  logic link_head_first;
  logic link_head_be_any;
  logic link_head_order;
  logic link_head_last;
  logic link_write;
  logic link_drop;
  slot_index_t link_index;

  assign link_in_info.slot = link_dat_slot_i;
  assign link_in_info.flit = link_dat_i.flit_idx;

  fb_fifo #(
    .T    (dat_flit_t),
    .Depth(DatInCredits)
  ) u_link_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (link_dat_valid_i),
    .in_ready_o (link_queue_ready),
    .in_data_i  (link_dat_i),
    .out_valid_o(link_head_valid),
    .out_ready_i(link_pop),
    .out_data_o (link_head)
  );

  fb_fifo #(
    .T    (link_info_t),
    .Depth(DatInCredits)
  ) u_link_info (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (link_dat_valid_i),
    .in_ready_o (link_info_ready),
    .in_data_i  (link_in_info),
    .out_valid_o(link_info_valid),
    .out_ready_i(link_pop),
    .out_data_o (link_head_info)
  );

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      link_select[slot] = 32'(link_head_info.slot) == slot;
    end
    link_head_first = |(link_first_q & link_select);
    link_head_be_any = |(link_be_any_q & link_select);
  end

  // The remote home sends the two flits of a line in order. A repeated flit, or a second flit
  // without its first, is dropped before it can overwrite the slot, and logged.
  assign link_index = slot_index_t'(link_head_info.slot);
  assign link_head_order = link_head_info.flit ? link_head_first : !link_head_first;
  assign link_head_last = link_head_info.flit;
  assign link_write = link_head_valid && link_head_order;
  assign link_drop = link_head_valid && !link_head_order;
  assign link_pop = link_drop || (link_write && link_gnt);
  assign link_dat_free_o = link_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_first_q <= '0;
      link_be_any_q <= '0;
      link_result_q <= '0;
    end else begin
      if (link_write && link_gnt) begin
        if (link_head_last) begin
          link_first_q[link_index] <= 1'b0;
          link_be_any_q[link_index] <= 1'b0;
        end else begin
          link_first_q[link_index] <= 1'b1;
          link_be_any_q[link_index] <= |link_head.be;
        end
        link_result_q[link_index] <= (link_head.opcode == DAT_ATOMIC_RESULT);
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (clear_valid_i[port]) begin
          link_first_q[slot_index_t'(clear_slot_i[port])] <= 1'b0;
          link_be_any_q[slot_index_t'(clear_slot_i[port])] <= 1'b0;
          link_result_q[slot_index_t'(clear_slot_i[port])] <= 1'b0;
        end
      end
    end
  end

  logic link_arrival_valid_q;
  dat_arrival_t link_arrival_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_arrival_valid_q <= 1'b0;
    end else begin
      link_arrival_valid_q <= link_write && link_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_write && link_gnt) begin
      link_arrival_q.slot <= link_head_info.slot;
      link_arrival_q.opcode <= link_head.opcode;
      link_arrival_q.src <= link_head.src;
      link_arrival_q.flit_idx <= link_head_info.flit;
      link_arrival_q.last <= link_head_last;
      link_arrival_q.state <= link_head.state;
      link_arrival_q.fwd_state <= link_head.fwd_state;
      link_arrival_q.be_any <= link_head_be_any || (|link_head.be);
      link_arrival_q.err <= link_head.err;
      link_arrival_q.remote_slot <= link_head.slot;
    end
  end

  assign link_arrival_valid_o = link_arrival_valid_q;
  assign link_arrival_o = link_arrival_q;

  err_event_t link_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_err_q <= '0;
    end else begin
      link_err_q <= '0;
      if (link_drop) begin
        link_err_q.valid <= 1'b1;
        link_err_q.code <= ERR_LINK_UNEXPECTED;
        link_err_q.irq <= 1'b1;
        link_err_q.agent <= link_head.src;
      end
    end
  end

  assign link_err_o = link_err_q;

  // ==========================================================================
  // DAT IN WRITE AND MERGE
  // ==========================================================================

  in_state_e in_state_q;
  logic in_idle;
  logic in_merge_write;
  data_t merged_q;
  data_t head_byte_mask;
  logic head_full;
  logic head_empty;
  logic in_req;
  logic in_write;
  logic in_gnt;
  data_t in_wdata;
  data_t in_rdata;

  assign snoop_write = head_pop && head_info.snoop && !head_empty;
  assign head_full  = head_info.full;
  assign head_empty = head_info.empty;

  // Snoop data wins over memory data whichever comes first. A read that was cancelled too late
  // can still return after the snoop data, so its beat is dropped here, also when the snoop flit
  // is written in the same cycle.
  always_comb begin
    r_after_snoop = snoop_write && (head_info.slot == mem_wr_slot_i) && (head_info.flit == mem_wr_beat_i);
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      r_after_snoop |= snoop_written_q[slot][mem_wr_beat_i] && 32'(mem_wr_slot_i) == slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= mem_wr_valid_i && !r_after_snoop;
    end
  end

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < BeW; byte_index++) begin
      head_byte_mask[byte_index*8+:8] = {8{head.be[byte_index]}};
    end
  end

  // A flit with no byte enable writes nothing and only reports its arrival
  assign in_idle = (in_state_q == IN_IDLE);
  assign in_merge_write = (in_state_q == IN_MERGE_WRITE);
  assign in_req = head_valid && ((in_idle && !head_empty) || in_merge_write);
  assign in_write = head_full || in_merge_write;
  assign in_wdata = in_merge_write ? merged_q : head.data;
  assign head_pop = head_valid
      && ((in_idle && (head_empty || (head_full && in_gnt))) || (in_merge_write && in_gnt));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_state_q <= IN_IDLE;
    end else begin
      unique case (in_state_q)
        IN_IDLE: begin
          if (in_gnt && !head_full) begin
            in_state_q <= IN_MERGE_READ;
          end
        end
        IN_MERGE_READ: begin
          in_state_q <= IN_MERGE_WRITE;
        end
        IN_MERGE_WRITE: begin
          if (in_gnt) begin
            in_state_q <= IN_IDLE;
          end
        end
        default: begin
          in_state_q <= IN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_state_q == IN_MERGE_READ) begin
      merged_q <= (in_rdata & ~head_byte_mask) | (head.data & head_byte_mask);
    end
  end

  // ==========================================================================
  // DAT OUT COMMANDS AND CREDITS
  // ==========================================================================

  logic trk_cmd_valid;
  logic trk_cmd_pop;
  dat_send_t trk_cmd;
  logic bi_cmd_valid;
  logic bi_cmd_pop;
  dat_send_t bi_cmd;
  logic cmd_valid;
  logic cmd_bi;  // the command comes from the back-invalidation queue
  logic cmd_link_result;
  dat_send_t cmd;
  logic out_flit_q;  // next flit of the head command
  logic out_bi_q;  // source of the command whose second flit is next
  logic bi_turn_q;
  logic [CreditW-1:0] out_credits_q;
  logic [CreditW-1:0] link_credits_q;
  logic trk_cmd_ok;
  logic bi_cmd_ok;
  logic out_req;
  logic out_gnt;

  fb_fifo #(
    .T    (dat_send_t),
    .Depth(SendDepth)
  ) u_send_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (send_valid_i),
    .in_ready_o (send_ready_o),
    .in_data_i  (send_i),
    .out_valid_o(trk_cmd_valid),
    .out_ready_i(trk_cmd_pop),
    .out_data_o (trk_cmd)
  );

  fb_fifo #(
    .T    (dat_send_t),
    .Depth(SendDepth)
  ) u_bi_send_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (bi_send_valid_i),
    .in_ready_o (bi_send_ready_o),
    .in_data_i  (bi_send_i),
    .out_valid_o(bi_cmd_valid),
    .out_ready_i(bi_cmd_pop),
    .out_data_o (bi_cmd)
  );

  // The two queues take turns by line while both can send, and a line's two flits leave together
  assign trk_cmd_ok = trk_cmd_valid
      && (trk_cmd.link ? (link_credits_q != '0) : (out_credits_q != '0));
  assign bi_cmd_ok = bi_cmd_valid && (link_credits_q != '0);
  assign cmd_bi = out_flit_q ? out_bi_q : (bi_cmd_ok && (bi_turn_q || !trk_cmd_ok));
  assign cmd_valid = cmd_bi ? bi_cmd_valid : trk_cmd_valid;
  assign cmd = cmd_bi ? bi_cmd : trk_cmd;
  assign out_req = cmd_bi ? bi_cmd_ok : trk_cmd_ok;
  assign trk_cmd_pop = out_gnt && out_flit_q && !cmd_bi;
  assign bi_cmd_pop = out_gnt && out_flit_q && cmd_bi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_flit_q <= 1'b0;
      out_bi_q <= 1'b0;
      bi_turn_q <= 1'b0;
      out_credits_q <= '0;
      link_credits_q <= '0;
    end else begin
      if (out_gnt) begin
        out_flit_q <= !out_flit_q;
      end
      if (out_gnt && !out_flit_q) begin
        out_bi_q <= cmd_bi;
        bi_turn_q <= !cmd_bi;
      end
      out_credits_q <= out_credits_q + CreditW'(dat_out_credit_i)
          - CreditW'(out_gnt && !cmd.link);
      link_credits_q <= link_credits_q + CreditW'(link_out_credit_i)
          - CreditW'(out_gnt && cmd.link);
    end
  end

  // The slot holds the new line by now, so an atomic result takes its old value from the atomic
  // unit. The request does not wait for the bank grant, which keeps the arbitration off this port,
  // and the atomic unit registers an answer every cycle the request is up. A forwarded atomic has
  // its result from the link in the slot instead.
  always_comb begin
    cmd_link_result = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      cmd_link_result |= link_result_q[slot] && (32'(cmd.slot) == slot);
    end
  end

  assign atom_result_valid_o = cmd_valid && (cmd.opcode == DAT_ATOMIC_RESULT) && !cmd_link_result;
  assign atom_result_slot_o  = cmd.slot;
  assign atom_result_flit_o  = out_flit_q;

  // ==========================================================================
  // BANKS
  // ==========================================================================

  logic  w_gnt;
  slot_t w_slot;  // head of the W queue
  logic  w_flit;
  data_t out_rdata;

  fb_databuf_banks u_banks (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .r_valid_i           (r_valid_q),
    .r_slot_i            (r_slot_q),
    .r_beat_i            (r_beat_q),
    .r_data_i            (r_data_q),
    .link_req_i          (link_write),
    .link_slot_i         (link_head_info.slot),
    .link_flit_i         (link_head_info.flit),
    .link_wdata_i        (link_head.data),
    .link_gnt_o          (link_gnt),
    .in_req_i            (in_req),
    .in_write_i          (in_write),
    .head_slot_i         (head_info.slot),
    .head_flit_i         (head_info.flit),
    .in_wdata_i          (in_wdata),
    .in_gnt_o            (in_gnt),
    .in_rdata_o          (in_rdata),
    .out_req_i           (out_req),
    .out_slot_i          (cmd.slot),
    .out_flit_i          (out_flit_q),
    .out_gnt_o           (out_gnt),
    .out_rdata_o         (out_rdata),
    .mem_rd_valid_i      (mem_rd_valid_i),
    .mem_rd_slot_i       (mem_rd_slot_i),
    .mem_rd_beat_i       (mem_rd_beat_i),
    .mem_rd_ready_o      (mem_rd_ready_o),
    .mem_rd_data_valid_o (mem_rd_data_valid_o),
    .mem_rd_data_o       (mem_rd_data_o),
    .w_gnt_o             (w_gnt),
    .w_slot_o            (w_slot),
    .w_flit_o            (w_flit),
    .atom_rd_valid_i     (atom_rd_valid_i),
    .atom_rd_slot_i      (atom_rd_slot_i),
    .atom_rd_flit_i      (atom_rd_flit_i),
    .atom_rd_ready_o     (atom_rd_ready_o),
    .atom_rd_data_valid_o(atom_rd_data_valid_o),
    .atom_rd_data_o      (atom_rd_data_o),
    .atom_wr_valid_i     (atom_wr_valid_i),
    .atom_wr_slot_i      (atom_wr_slot_i),
    .atom_wr_flit_i      (atom_wr_flit_i),
    .atom_wr_data_i      (atom_wr_data_i),
    .atom_wr_ready_o     (atom_wr_ready_o)
  );

  // ==========================================================================
  // READ RETURNS
  // ==========================================================================

  logic [NumSlots-1:0][FlitsPerLine-1:0][BeW-1:0] be_mask_q;
  be_t w_strb;
  be_t out_be;
  logic out_stage_valid_q;
  dat_send_t out_stage_cmd_q;
  logic out_stage_flit_q;
  logic out_stage_bi_q;
  logic out_stage_result_q;  // atomic result from the slot
  be_t out_stage_be_q;
  be_t w_stage_strb_q;
  logic dat_out_valid_q;
  logic link_out_valid_q;
  dat_flit_t out_data_flit_q;
  logic sent_valid_q;
  slot_t sent_slot_q;
  logic bi_sent_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_stage_valid_q <= 1'b0;
      dat_out_valid_q <= 1'b0;
      link_out_valid_q <= 1'b0;
      sent_valid_q <= 1'b0;
      bi_sent_valid_q <= 1'b0;
    end else begin
      out_stage_valid_q <= out_gnt;
      dat_out_valid_q <= out_stage_valid_q && !out_stage_cmd_q.link;
      link_out_valid_q <= out_stage_valid_q && out_stage_cmd_q.link;
      sent_valid_q <= out_stage_valid_q && out_stage_flit_q && !out_stage_bi_q;
      bi_sent_valid_q <= out_stage_valid_q && out_stage_flit_q && out_stage_bi_q;
    end
  end

  // Byte enables of the flit granted, for write and operand data forwarded on the link and for
  // an atomic result from the link
  always_comb begin
    out_be = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      out_be |= be_mask_q[slot][out_flit_q] & {BeW{32'(cmd.slot) == slot}};
    end
  end

  // W strobes, registered beside the W read in the banks
  always_comb begin
    w_strb = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      w_strb |= be_mask_q[slot][w_flit] & {BeW{32'(w_slot) == slot}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_gnt) begin
      out_stage_cmd_q  <= cmd;
      out_stage_flit_q <= out_flit_q;
      out_stage_bi_q <= cmd_bi;
      out_stage_result_q <= cmd_link_result;
      out_stage_be_q <= out_be;
    end
    if (w_gnt) begin
      w_stage_strb_q <= w_strb;
    end

    // DAT out and LDAT out share the flit register, and each has its own valid
    if (out_stage_valid_q) begin
      out_data_flit_q <= '0;
      out_data_flit_q.opcode <= out_stage_cmd_q.opcode;
      out_data_flit_q.tgt <= out_stage_cmd_q.tgt;
      out_data_flit_q.txn_id <= out_stage_cmd_q.txn_id;
      out_data_flit_q.slot <= out_stage_cmd_q.link ? out_stage_cmd_q.link_slot
                                                   : out_stage_cmd_q.slot;
      out_data_flit_q.flit_idx <= out_stage_flit_q;
      out_data_flit_q.state <= out_stage_cmd_q.state;
      out_data_flit_q.fwd_state <= out_stage_cmd_q.link ? out_stage_cmd_q.fwd_state : ST_I;
      out_data_flit_q.err <= out_stage_cmd_q.err;
      if ((out_stage_cmd_q.opcode == DAT_ATOMIC_RESULT) && !out_stage_result_q) begin
        out_data_flit_q.be <= atom_result_be_i;
        out_data_flit_q.data <= atom_result_data_i;
      end else begin
        out_data_flit_q.data <= out_rdata;
        if (out_stage_cmd_q.link && out_stage_cmd_q.no_be) begin
          out_data_flit_q.be <= '0;
        end else if (out_stage_result_q ||
                     (out_stage_cmd_q.link &&
                      (out_stage_cmd_q.opcode inside {DAT_WRITE_DATA, DAT_ATOMIC_DATA}))) begin
          out_data_flit_q.be <= out_stage_be_q;
        end else begin
          out_data_flit_q.be <= '1;
        end
      end
      sent_slot_q <= out_stage_cmd_q.slot;
    end
  end

  assign dat_out_valid_o = dat_out_valid_q;
  assign dat_out_flit_o = out_data_flit_q;
  assign link_out_valid_o = link_out_valid_q;
  assign link_out_flit_o = out_data_flit_q;
  assign sent_valid_o = sent_valid_q;
  assign sent_slot_o = sent_slot_q;
  assign bi_sent_valid_o = bi_sent_valid_q;
  assign bi_sent_slot_o = sent_slot_q;

  assign mem_rd_strb_o = w_stage_strb_q;

  // ==========================================================================
  // SLOT STATE AND ARRIVALS
  // ==========================================================================

  logic [NumSlots-1:0][FlitsPerLine-1:0] arrived_q;  // flits of the current line written
  logic [NumSlots-1:0] line_be_any_q;
  slot_index_t head_index;
  logic [FlitsPerLine-1:0] head_arrived;
  logic head_line_be_any;
  be_t head_be_mask;
  logic head_last;
  logic head_be_any;
  logic arrival_valid_q;
  dat_arrival_t arrival_q;

  logic [NumSlots-1:0] head_select;

  always_comb begin
    head_arrived = '0;
    head_be_mask = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      head_select[slot] = 32'(head_info.slot) == slot;
      head_arrived |= arrived_q[slot] & {FlitsPerLine{head_select[slot]}};
      head_be_mask |= be_mask_q[slot][head_info.flit] & {BeW{head_select[slot]}};
    end
    head_line_be_any = |(line_be_any_q & head_select);
  end

  assign head_index  = slot_index_t'(head_info.slot);
  assign head_last   = head_arrived[!head_info.flit];
  assign head_be_any = head_line_be_any || !head_empty;

  // A clear of the slot in the same cycle as a flit completes wins, because the
  // allocation that clears a slot comes before any data for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      line_be_any_q <= '0;
      snoop_written_q <= '0;
    end else begin
      if (snoop_write) begin
        snoop_written_q[head_index][head_info.flit] <= 1'b1;
      end
      if (head_pop) begin
        if (head_last) begin
          arrived_q[head_index] <= '0;
          line_be_any_q[head_index] <= 1'b0;
        end else begin
          arrived_q[head_index][head_info.flit] <= 1'b1;
          line_be_any_q[head_index] <= head_be_any;
        end
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (clear_valid_i[port]) begin
          arrived_q[slot_index_t'(clear_slot_i[port])] <= '0;
          line_be_any_q[slot_index_t'(clear_slot_i[port])] <= 1'b0;
          snoop_written_q[slot_index_t'(clear_slot_i[port])] <= '0;
        end
      end
    end
  end

  // Byte enables are data: every slot is cleared at allocation before use. A link flit replaces
  // the enables of its flit.
  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      be_mask_q[head_index][head_info.flit] <= head_be_mask | head.be;
    end
    if (link_write && link_gnt) begin
      be_mask_q[link_index][link_head_info.flit] <= link_head.be;
    end
    for (int unsigned port = 0; port < 2; port++) begin
      if (clear_valid_i[port]) begin
        be_mask_q[slot_index_t'(clear_slot_i[port])] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_valid_q <= 1'b0;
    end else begin
      arrival_valid_q <= head_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      arrival_q.slot <= head.slot;
      arrival_q.opcode <= head.opcode;
      arrival_q.src <= head.src;
      arrival_q.flit_idx <= head.flit_idx;
      arrival_q.last <= head_last;
      arrival_q.state <= head.state;
      arrival_q.fwd_state <= head.fwd_state;
      arrival_q.be_any <= head_be_any;
      arrival_q.err <= head.err;
      arrival_q.remote_slot <= '0;
    end
  end

  assign arrival_valid_o = arrival_valid_q;
  assign arrival_o = arrival_q;

  // ==========================================================================
  // ERRORS
  // ==========================================================================

  err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= '0;
      if (in_overrun || in_drop) begin
        err_q.valid <= 1'b1;
        err_q.code  <= in_overrun ? ERR_CREDIT_OVERRUN : ERR_UNEXPECTED_MSG;
        err_q.irq   <= 1'b1;
        err_q.agent <= dat_in_flit_i.src;
      end
    end
  end

  assign err_o = err_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(in_sender_credits_q) + 32'(in_held_q) + 32'(in_returns_q) == DatInCredits);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_push |-> in_fifo_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(out_credits_q) <= OutCreditMax);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_out_credit_i |-> (32'(out_credits_q) < OutCreditMax) || out_gnt);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_wr_valid_i |-> 32'(mem_wr_slot_i) < NumSlots);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_valid_i |-> 32'(send_i.slot) < NumSlots);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_valid_i[0] && clear_valid_i[1] |-> clear_slot_i[0] != clear_slot_i[1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_pop |-> !(clear_valid_i[0] && clear_slot_i[0] == head_info.slot)
                   && !(clear_valid_i[1] && clear_slot_i[1] == head_info.slot));
  assert property (@(posedge clk_i) disable iff (!rst_ni) info_valid == head_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_push |-> info_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid |-> head_info.slot == head.slot && head_info.flit == head.flit_idx
                     && head_info.full == (&head.be) && head_info.empty == !(|head.be));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_state_q != IN_IDLE |-> head_valid);

  // LDAT in queue and LDAT out
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_dat_valid_i |-> link_queue_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_dat_valid_i |-> link_info_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_info_valid == link_head_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_dat_valid_i |-> 32'(link_dat_slot_i) < NumSlots);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_head_valid |-> link_head_info.flit == link_head.flit_idx);
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_out_valid_o |-> link_out_ready_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(link_credits_q) <= OutCreditMax);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bi_send_valid_i |-> bi_send_i.link && slot_is_backinv(bi_send_i.slot));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_gnt && out_flit_q |-> cmd_bi == out_bi_q);

endmodule
