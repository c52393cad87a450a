// Far-atomic ALU and per-agent exclusive monitors.
module fb_atomic
  import fb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  input  fb_cfg_t cfg_i,

  // Exclusive monitors, one port per pipe
  input  logic [NumPipes-1:0] mon_query_valid_i,
  input  agent_t [NumPipes-1:0] mon_query_agent_i,
  input  line_t [NumPipes-1:0] mon_query_line_i,
  output logic [NumPipes-1:0] mon_armed_o,
  input  logic [NumPipes-1:0] mon_update_valid_i,
  input  mon_update_t [NumPipes-1:0] mon_update_i,
  input  logic mon_clear_valid_i,  // a back-invalidation took the remote line out of the socket
  input  line_t mon_clear_line_i,

  // Atomic commands from the tracker
  input  logic cmd_valid_i,
  input  slot_t cmd_slot_i,
  input  atomic_op_e cmd_op_i,
  input  logic cmd_dword_i,
  input  logic [LineOffW-1:0] cmd_offset_i,
  output logic done_valid_o,  // twice per command: old value saved, then new flit written
  output slot_t done_slot_o,

  // Result flits for DAT out
  input  logic result_query_valid_i,
  input  slot_t result_query_slot_i,
  input  logic result_query_flit_i,
  output data_t result_data_o,
  output be_t result_be_o,
  input  logic sent_valid_i,
  input  slot_t sent_slot_i,

  // Operand arrivals
  input  logic dat_arrival_valid_i,
  input  dat_arrival_t dat_arrival_i,

  // Data buffer access
  output logic buf_rd_valid_o,
  output slot_t buf_rd_slot_o,
  output logic buf_rd_flit_o,
  input  logic buf_rd_ready_i,
  input  logic buf_rd_data_valid_i,
  input  data_t buf_rd_data_i,
  output logic buf_wr_valid_o,
  output slot_t buf_wr_slot_o,
  output logic buf_wr_flit_o,
  output data_t buf_wr_data_o,
  input  logic buf_wr_ready_i
);

  localparam int unsigned CmdEntries = fb_trk_pkg::AtomEntries;
  localparam int unsigned CmdW = $clog2(CmdEntries);
  localparam int unsigned ChunkW = 128;

  typedef logic [CmdW-1:0] cmd_index_t;

  typedef enum logic [2:0] {
    CMD_FREE    = 3'd0,
    CMD_CAPTURE = 3'd1,  // old chunk to be read from the slot
    CMD_WAIT    = 3'd2,  // old chunk held, operand not yet in the slot
    CMD_OPERAND = 3'd3,  // operand flit in the slot, to be read
    CMD_ALU     = 3'd4,  // operand read issued, result on its way to the slot
    CMD_DONE    = 3'd5,  // result written, completion to report
    CMD_RESULT  = 3'd6   // old value kept until DAT out has sent it
  } cmd_state_e;

  // ==========================================================================
  // EXCLUSIVE MONITORS
  // ==========================================================================

  logic [NumAgents-1:0] mon_valid_q;
  line_t [NumAgents-1:0] mon_line_q;
  logic [NumAgents-1:0] mon_valid_d;
  line_t [NumAgents-1:0] mon_line_d;

  // A back-invalidation clear is applied first, then pipe 0 updates before pipe 1 updates of the
  // same cycle, and an agent that left agent_online is cleared after all of them.
  always_comb begin
    mon_valid_d = mon_valid_q;
    mon_line_d  = mon_line_q;
    if (mon_clear_valid_i) begin
      for (int a = 0; a < NumAgents; a++) begin
        if (mon_line_d[a] == mon_clear_line_i) begin
          mon_valid_d[a] = 1'b0;
        end
      end
    end
    for (int p = 0; p < NumPipes; p++) begin
      if (mon_update_valid_i[p]) begin
        unique case (mon_update_i[p].kind)
          MON_ARM: begin
            mon_valid_d[mon_update_i[p].agent] = 1'b1;
            mon_line_d[mon_update_i[p].agent]  = mon_update_i[p].line;
          end
          MON_CLEAR_LINE: begin
            for (int a = 0; a < NumAgents; a++) begin
              if (agent_t'(a) != mon_update_i[p].agent && mon_line_d[a] == mon_update_i[p].line) begin
                mon_valid_d[a] = 1'b0;
              end
            end
          end
          MON_CLEAR_AGENT: mon_valid_d[mon_update_i[p].agent] = 1'b0;
          MON_CLEAR_ALL: begin
            for (int a = 0; a < NumAgents; a++) begin
              if (mon_line_d[a] == mon_update_i[p].line) begin
                mon_valid_d[a] = 1'b0;
              end
            end
          end
          default: ;
        endcase
      end
    end
    mon_valid_d = mon_valid_d & cfg_i.agent_online;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_valid_q <= '0;
    end else begin
      mon_valid_q <= mon_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    mon_line_q <= mon_line_d;
  end

  // The answer is taken from the next state, so an update at P4 in the query cycle is seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_armed_o <= '0;
    end else begin
      for (int p = 0; p < NumPipes; p++) begin
        mon_armed_o[p] <= mon_query_valid_i[p] && mon_valid_d[mon_query_agent_i[p]] &&
                          mon_line_d[mon_query_agent_i[p]] == mon_query_line_i[p];
      end
    end
  end

  // ==========================================================================
  // COMMAND TABLE
  // ==========================================================================

  cmd_state_e [CmdEntries-1:0] cmd_state_q;
  slot_t [CmdEntries-1:0] cmd_slot_q;
  atomic_op_e [CmdEntries-1:0] cmd_op_q;
  logic [CmdEntries-1:0] cmd_dword_q;
  logic [CmdEntries-1:0][LineOffW-1:0] cmd_offset_q;
  logic [CmdEntries-1:0] cmd_report_q;  // old chunk held, not yet reported
  logic [ChunkW-1:0] cmd_old_q[CmdEntries];

  logic [CmdEntries-1:0] entry_free;
  logic [CmdEntries-1:0] entry_capture;
  logic [CmdEntries-1:0] entry_operand;
  logic [CmdEntries-1:0] entry_done;
  logic [CmdEntries-1:0] entry_arrival;
  logic [CmdEntries-1:0] entry_sent;

  always_comb begin
    for (int e = 0; e < CmdEntries; e++) begin
      entry_free[e]    = cmd_state_q[e] == CMD_FREE;
      entry_capture[e] = cmd_state_q[e] == CMD_CAPTURE;
      entry_operand[e] = cmd_state_q[e] == CMD_OPERAND;
      entry_done[e]    = cmd_state_q[e] == CMD_DONE;
      entry_arrival[e] = dat_arrival_valid_i && dat_arrival_i.last && dat_arrival_i.opcode == DAT_ATOMIC_DATA &&
                         cmd_state_q[e] == CMD_WAIT && cmd_slot_q[e] == dat_arrival_i.slot;
      entry_sent[e]    = sent_valid_i && cmd_state_q[e] == CMD_RESULT && cmd_slot_q[e] == sent_slot_i;
    end
  end

  function automatic cmd_index_t first_index(logic [CmdEntries-1:0] request);
    cmd_index_t index;
    index = '0;
    for (int e = CmdEntries - 1; e >= 0; e--) begin
      if (request[e]) index = cmd_index_t'(e);
    end
    return index;
  endfunction

  cmd_index_t alloc_index;

  assign alloc_index = first_index(entry_free);

  // BUFFER READS
  // One read at a time: captures first, because each one holds back a DBID.
  // An operand read waits until the result path is empty.
  logic read_inflight_q;
  cmd_index_t read_index_q;
  logic read_operand_q;
  logic alu_busy_q;
  logic want_capture;
  logic want_operand;
  logic read_hold_q;  // request refused last cycle, kept as it was
  cmd_index_t hold_index_q;
  logic hold_capture_q;
  cmd_index_t read_index;
  logic read_capture;
  logic read_fire;

  assign want_capture = |entry_capture;
  assign want_operand = (|entry_operand) && !alu_busy_q;
  assign read_capture = read_hold_q ? hold_capture_q : want_capture;

  always_comb begin
    if (read_hold_q) begin
      read_index = hold_index_q;
    end else if (want_capture) begin
      read_index = first_index(entry_capture);
    end else begin
      read_index = first_index(entry_operand);
    end
  end

  assign buf_rd_valid_o = !read_inflight_q && (read_hold_q || want_capture || want_operand);
  assign buf_rd_slot_o  = cmd_slot_q[read_index];
  assign buf_rd_flit_o  = cmd_offset_q[read_index][LineOffW-1];
  assign read_fire      = buf_rd_valid_o && buf_rd_ready_i;

  // Chunk of the flit that holds the operand
  logic capture_data;
  logic operand_data;
  logic chunk_sel;
  logic [ChunkW-1:0] read_chunk;

  assign capture_data = buf_rd_data_valid_i && !read_operand_q;
  assign operand_data = buf_rd_data_valid_i && read_operand_q;
  assign chunk_sel    = cmd_offset_q[read_index_q][4];
  assign read_chunk   = chunk_sel ? buf_rd_data_i[ChunkW+:ChunkW] : buf_rd_data_i[ChunkW-1:0];

  always_ff @(posedge clk_i) begin
    if (capture_data) begin
      cmd_old_q[read_index_q] <= read_chunk;
    end
  end

  // ==========================================================================
  // ALU PIPELINE
  // ==========================================================================

  // Stage 1: operand flit and the command fields registered, so the ALU sees only flops
  logic operand_valid_q;
  cmd_index_t operand_index_q;
  data_t operand_flit_q;
  logic [ChunkW-1:0] operand_chunk_q;
  logic [ChunkW-1:0] old_chunk_q;
  atomic_op_e alu_op_q;
  logic alu_dword_q;
  logic [3:0] alu_offset_q;
  logic alu_high_q;

  // Stage 2: result flit registered, held until the buffer takes it
  logic result_valid_q;
  cmd_index_t result_index_q;
  data_t result_flit_q;

  logic [ChunkW-1:0] new_chunk;
  data_t new_flit;

  fb_atomic_alu u_alu (
    .op_i     (alu_op_q),
    .dword_i  (alu_dword_q),
    .offset_i (alu_offset_q),
    .old_i    (old_chunk_q),
    .operand_i(operand_chunk_q),
    .new_o    (new_chunk)
  );

  always_comb begin
    new_flit = operand_flit_q;
    if (alu_high_q) begin
      new_flit[ChunkW+:ChunkW] = new_chunk;
    end else begin
      new_flit[ChunkW-1:0] = new_chunk;
    end
  end

  logic result_fire;

  assign result_fire    = result_valid_q && buf_wr_ready_i;
  assign buf_wr_valid_o = result_valid_q;
  assign buf_wr_slot_o  = cmd_slot_q[result_index_q];
  assign buf_wr_flit_o  = cmd_offset_q[result_index_q][LineOffW-1];
  assign buf_wr_data_o  = result_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_inflight_q <= 1'b0;
      read_hold_q     <= 1'b0;
      hold_index_q    <= '0;
      hold_capture_q  <= 1'b0;
      read_index_q    <= '0;
      read_operand_q  <= 1'b0;
      alu_busy_q      <= 1'b0;
      operand_valid_q <= 1'b0;
      operand_index_q <= '0;
      result_valid_q  <= 1'b0;
      result_index_q  <= '0;
    end else begin
      if (read_fire) begin
        read_inflight_q <= 1'b1;
      end else if (buf_rd_data_valid_i) begin
        read_inflight_q <= 1'b0;
      end
      read_hold_q <= buf_rd_valid_o && !buf_rd_ready_i;
      if (buf_rd_valid_o) begin
        hold_index_q   <= read_index;
        hold_capture_q <= read_capture;
      end
      if (read_fire) begin
        read_index_q   <= read_index;
        read_operand_q <= !read_capture;
      end
      if (read_fire && !read_capture) begin
        alu_busy_q <= 1'b1;
      end else if (result_fire) begin
        alu_busy_q <= 1'b0;
      end
      operand_valid_q <= operand_data;
      if (operand_data) begin
        operand_index_q <= read_index_q;
      end
      if (operand_valid_q) begin
        result_valid_q <= 1'b1;
        result_index_q <= operand_index_q;
      end else if (result_fire) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (operand_data) begin
      operand_flit_q  <= buf_rd_data_i;
      operand_chunk_q <= read_chunk;
      old_chunk_q     <= cmd_old_q[read_index_q];
      alu_op_q        <= cmd_op_q[read_index_q];
      alu_dword_q     <= cmd_dword_q[read_index_q];
      alu_offset_q    <= cmd_offset_q[read_index_q][3:0];
      alu_high_q      <= chunk_sel;
    end
    if (operand_valid_q) begin
      result_flit_q <= new_flit;
    end
  end

  // ==========================================================================
  // RESULT FLITS
  // ==========================================================================

  // DAT out asks while a result flit is at the head of its queue and takes the answer a cycle
  // after its grant. Only the old operand-sized value is enabled.
  logic [CmdEntries-1:0] result_hit;
  cmd_index_t result_index;
  logic [LineOffW-1:0] result_offset;
  logic result_in_flit;
  logic [7:0] size_mask;
  be_t result_be;
  data_t result_data;
  data_t result_byte_mask;
  logic [ChunkW-1:0] result_chunk;

  always_comb begin
    for (int e = 0; e < CmdEntries; e++) begin
      result_hit[e] = cmd_state_q[e] == CMD_RESULT && cmd_slot_q[e] == result_query_slot_i;
    end
  end

  assign result_index   = first_index(result_hit);
  assign result_offset  = cmd_offset_q[result_index];
  assign result_chunk   = cmd_old_q[result_index];
  assign result_in_flit = (|result_hit) && (result_query_flit_i == result_offset[LineOffW-1]);
  assign size_mask      = cmd_dword_q[result_index] ? 8'hff : 8'h0f;

  always_comb begin
    result_be = '0;
    if (result_in_flit) begin
      result_be = be_t'(size_mask) << result_offset[LineOffW-2:0];
    end
    for (int unsigned byte_index = 0; byte_index < BeW; byte_index++) begin
      result_byte_mask[byte_index*8+:8] = {8{result_be[byte_index]}};
    end
    result_data = result_offset[4] ? {result_chunk, ChunkW'(0)} : {ChunkW'(0), result_chunk};
    result_data &= result_byte_mask;
  end

  always_ff @(posedge clk_i) begin
    if (result_query_valid_i) begin
      result_data_o <= result_data;
      result_be_o   <= result_be;
    end
  end

  // ==========================================================================
  // COMMAND STATE AND REPORTS
  // ==========================================================================

  // Two reports per command on the done port: first that the old chunk is held
  // (the tracker may then send the DBID), then that the new flit is in the slot.
  logic [CmdEntries-1:0] report_request;
  logic report_valid;
  cmd_index_t report_index;

  assign report_request = cmd_report_q | entry_done;
  assign report_valid   = |report_request;
  assign report_index   = first_index(report_request);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q  <= '{default: CMD_FREE};
      cmd_slot_q   <= '0;
      cmd_op_q     <= '{default: ATOMIC_ADD};
      cmd_dword_q  <= '0;
      cmd_offset_q <= '0;
      cmd_report_q <= '0;
      done_valid_o <= 1'b0;
      done_slot_o  <= '0;
    end else begin
      if (read_fire && !read_capture) begin
        cmd_state_q[read_index] <= CMD_ALU;
      end
      if (capture_data) begin
        cmd_state_q[read_index_q]  <= CMD_WAIT;
        cmd_report_q[read_index_q] <= 1'b1;
      end
      for (int e = 0; e < CmdEntries; e++) begin
        if (entry_arrival[e]) cmd_state_q[e] <= CMD_OPERAND;
      end
      if (result_fire) begin
        cmd_state_q[result_index_q] <= CMD_DONE;
      end

      done_valid_o <= report_valid;
      if (report_valid) begin
        done_slot_o <= cmd_slot_q[report_index];
        if (cmd_report_q[report_index]) begin
          cmd_report_q[report_index] <= 1'b0;
        end else begin
          cmd_state_q[report_index] <= CMD_RESULT;
        end
      end
      for (int e = 0; e < CmdEntries; e++) begin
        if (entry_sent[e]) cmd_state_q[e] <= CMD_FREE;
      end

      if (cmd_valid_i) begin
        cmd_state_q[alloc_index]  <= CMD_CAPTURE;
        cmd_slot_q[alloc_index]   <= cmd_slot_i;
        cmd_op_q[alloc_index]     <= cmd_op_i;
        cmd_dword_q[alloc_index]  <= cmd_dword_i;
        cmd_offset_q[alloc_index] <= cmd_offset_i;
      end
    end
  end

  logic unused_arrival;

  assign unused_arrival = ^{dat_arrival_i.src, dat_arrival_i.flit_idx, dat_arrival_i.state,
                            dat_arrival_i.fwd_state, dat_arrival_i.be_any, dat_arrival_i.err,
                            dat_arrival_i.remote_slot, cfg_i.way_enable, cfg_i.migratory_enable, cfg_i.migratory_threshold,
                            cfg_i.class_reserve, cfg_i.sweep_share, cfg_i.speculation_enable,
                            cfg_i.stash_enable, cfg_i.link, cfg_i.map};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  logic [CmdEntries-1:0] slot_in_use;
  logic [CmdEntries-1:0] early_arrival;

  always_comb begin
    for (int e = 0; e < CmdEntries; e++) begin
      slot_in_use[e]   = !entry_free[e] && cmd_slot_q[e] == cmd_slot_i;
      early_arrival[e] = entry_capture[e] && dat_arrival_valid_i && dat_arrival_i.opcode == DAT_ATOMIC_DATA &&
                         cmd_slot_q[e] == dat_arrival_i.slot;
    end
  end

  // Commands
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> (|entry_free));
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> slot_in_use == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> cmd_op_i <= ATOMIC_UMAX);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i |-> (cmd_dword_i ? cmd_offset_i[2:0] == '0 : cmd_offset_i[1:0] == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_op_i == ATOMIC_CAS |-> (cmd_dword_i ? cmd_offset_i[3:0] == '0 : cmd_offset_i[2:0] == '0));

  // The operand must not reach the slot before the old chunk is held
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_arrival == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(entry_arrival));

  // Results: every DAT_ATOMIC_RESULT finds its command, and a slot is sent once
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_query_valid_i |-> $onehot(result_hit));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(entry_sent));

  // Buffer handshakes
  logic rd_stall;
  logic wr_stall;
  logic [SlotW:0] rd_payload;
  logic [SlotW+DataW:0] wr_payload;

  assign rd_stall   = buf_rd_valid_o && !buf_rd_ready_i;
  assign wr_stall   = buf_wr_valid_o && !buf_wr_ready_i;
  assign rd_payload = {buf_rd_slot_o, buf_rd_flit_o};
  assign wr_payload = {buf_wr_slot_o, buf_wr_flit_o, buf_wr_data_o};

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_stall |=> buf_rd_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_stall |=> $stable(rd_payload));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_stall |=> buf_wr_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_stall |=> $stable(wr_payload));
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_rd_data_valid_i |-> read_inflight_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) operand_valid_q |-> !result_valid_q);

  // Monitors: an agent that left agent_online is disarmed in the next cycle
  agent_mask_t online;
  logic offline_armed;

  assign online        = cfg_i.agent_online;
  assign offline_armed = |(mon_valid_q & ~online);

  assert property (@(posedge clk_i) disable iff (!rst_ni) offline_armed |-> $changed(online));

  // A clear of every monitor on a line leaves none armed there, apart from an arm by pipe 1 in
  // the same cycle, which comes after it
`ifndef SYNTHESIS
  logic clear_all_left;

  always_comb begin
    clear_all_left = 1'b0;
    for (int p = 0; p < NumPipes; p++) begin
      if (mon_update_valid_i[p] && mon_update_i[p].kind == MON_CLEAR_ALL) begin
        for (int a = 0; a < NumAgents; a++) begin
          if (mon_valid_d[a] && mon_line_d[a] == mon_update_i[p].line &&
              !(p == 0 && mon_update_valid_i[1] && mon_update_i[1].kind == MON_ARM &&
                mon_update_i[1].agent == agent_t'(a))) begin
            clear_all_left = 1'b1;
          end
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_all_left);

  // The same for a back-invalidation clear, which comes before every pipe update
  logic line_clear_left;

  always_comb begin
    line_clear_left = 1'b0;
    if (mon_clear_valid_i) begin
      for (int a = 0; a < NumAgents; a++) begin
        if (mon_valid_d[a] && mon_line_d[a] == mon_clear_line_i) begin
          line_clear_left = 1'b1;
          for (int p = 0; p < NumPipes; p++) begin
            if (mon_update_valid_i[p] && mon_update_i[p].kind == MON_ARM &&
                mon_update_i[p].agent == agent_t'(a)) begin
              line_clear_left = 1'b0;
            end
          end
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_clear_left);
`endif

endmodule
