// Tracker requests to memory, the data buffer and RSP out, one entry per port and cycle.
module fb_trk_out
  import fb_pkg::*;
  import fb_trk_pkg::*;
#(
  parameter type rsp_flit_t = fb_rsp_flit_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  trk_entry_t [TrkEntries-1:0] entry_i,
  input  trk_want_t [TrkEntries-1:0] want_i,

  // Memory reads. A speculative read claims the register in its admission cycle, ahead of the
  // demand reads, and is dropped there if the admission compare finds a hazard.
  input  logic spec_claim_i,
  input  logic spec_drop_i,
  input  trk_mask_t spec_onehot_i,
  output logic spec_taken_o,
  output logic rd_port_valid_o,
  output mem_read_t rd_port_o,
  input  logic rd_port_ready_i,
  output trk_mask_t read_take_o,
  input  logic rd_done_valid_i,
  input  slot_t rd_done_slot_i,
  output logic mem_cancel_valid_o,
  output slot_t mem_cancel_slot_o,
  output trk_mask_t cancel_take_o,

  // Memory writes
  output logic mem_wr_valid_o,
  output mem_write_t mem_wr_o,
  input  logic mem_wr_ready_i,
  output trk_mask_t write_take_o,

  // Data to the requester
  output logic dat_send_valid_o,
  output dat_send_t dat_send_o,
  input  logic dat_send_ready_i,
  output trk_mask_t data_take_o,

  // Far atomics
  output logic atom_cmd_valid_o,
  output slot_t atom_cmd_slot_o,
  output atomic_op_e atom_cmd_op_o,
  output logic atom_cmd_dword_o,
  output logic [LineOffW-1:0] atom_cmd_offset_o,
  output trk_mask_t atom_take_o,
  input  logic atom_free_i,

  // RSP out
  input  logic ing_rsp_valid_i,
  input  rsp_flit_t ing_rsp_flit_i,
  output logic ing_rsp_ready_o,
  output logic rsp_valid_o,
  output rsp_flit_t rsp_flit_o,
  input  logic rsp_credit_i,
  output trk_mask_t rsp_take_o,

  output logic busy_o  // a request waits in a port register
);

  trk_mask_t read_req;
  trk_mask_t write_req;
  trk_mask_t data_req;
  trk_mask_t rsp_req;
  mem_read_t [TrkEntries-1:0] entry_read;
  mem_write_t [TrkEntries-1:0] entry_write;
  dat_send_t [TrkEntries-1:0] entry_send;
  rsp_flit_t [TrkEntries-1:0] entry_rsp;
  logic trk_rsp_valid;
  rsp_flit_t trk_rsp_flit;
  logic trk_rsp_ready;
  logic unused_read_pending;
  trk_mask_t read_winner;
  mem_read_t read_data;
  logic read_open;
  logic read_spec_q;
  logic unused_write_bypass;
  logic unused_write_bypass_open;
  logic unused_write_pending;
  trk_mask_t unused_write_winner;
  logic unused_data_bypass;
  logic unused_data_bypass_open;
  logic unused_data_pending;
  trk_mask_t unused_data_winner;
  logic unused_rsp_bypass;
  logic unused_rsp_bypass_open;
  logic unused_rsp_pending;
  trk_mask_t unused_rsp_winner;

  always_comb begin
    for (int i = 0; i < TrkEntries; i++) begin
      read_req[i] = want_i[i].read;
      write_req[i] = want_i[i].write;
      data_req[i] = want_i[i].data;
      rsp_req[i] = want_i[i].rsp;

      entry_read[i] = '0;
      entry_read[i].slot = slot_t'(i);
      entry_read[i].line = entry_i[i].req.line;

      entry_write[i] = '0;
      entry_write[i].slot = slot_t'(i);
      entry_write[i].line = entry_i[i].req.line;
      // Memory data that came with a read error and that no snoop data replaced is never written
      // back, so the write then takes the byte enables of the flits as strobes
      entry_write[i].strobed = entry_i[i].strobed ||
          (entry_i[i].mem_data && entry_i[i].rd_err && !entry_i[i].snoop_data);

      // The requester of a stash gets no data, so every line that a stash sends goes to its target
      entry_send[i] = '0;
      entry_send[i].slot = slot_t'(i);
      entry_send[i].opcode = (entry_i[i].req.opcode == REQ_ATOMIC) ? DAT_ATOMIC_RESULT : DAT_COMP_DATA;
      entry_send[i].tgt = entry_i[i].req.src;
      entry_send[i].txn_id = entry_i[i].req.txn_id;
      entry_send[i].state = entry_i[i].grant;
      entry_send[i].err = entry_i[i].rsp_err || (entry_i[i].rd_err && !entry_i[i].snoop_data);
      if (entry_i[i].req.stash) begin
        entry_send[i].tgt = entry_i[i].req.stash_tgt;
        entry_send[i].txn_id = entry_i[i].stash_txn;
        entry_send[i].state = entry_i[i].stash_grant;
        entry_send[i].err = entry_i[i].rd_err && !entry_i[i].snoop_data;
      end

      // Write-back data of a remote line goes to the remote home's slot
      if (entry_i[i].link_dat_busy) begin
        entry_send[i].opcode = DAT_EVICT_DATA;
        entry_send[i].tgt = '0;
        entry_send[i].txn_id = txn_t'(i);
        entry_send[i].state = ST_I;
        entry_send[i].err = 1'b0;
        entry_send[i].link = 1'b1;
        entry_send[i].link_slot = entry_i[i].remote_slot;
        entry_send[i].no_be = entry_i[i].link_given;
        if (entry_i[i].fwd_dat_busy) begin
          entry_send[i].opcode = (entry_i[i].req.opcode == REQ_ATOMIC) ? DAT_ATOMIC_DATA :
              DAT_WRITE_DATA;
          entry_send[i].no_be = 1'b0;
        end
      end

      // Link snoop answer with data and its forward, from the own slot or from the slot of a
      // passed write-back
      if (entry_i[i].req.link_snoop) begin
        entry_send[i].slot = entry_i[i].lsnp_lend ? entry_i[i].lsnp_data_slot : slot_t'(i);
        entry_send[i].opcode = entry_i[i].lsnp_fwd_busy ? DAT_COMP_DATA : DAT_SNP_RESP_DATA;
        entry_send[i].tgt = entry_i[i].lsnp_fwd_busy ? entry_i[i].req.src : '0;
        entry_send[i].txn_id = entry_i[i].lsnp_fwd_busy ? entry_i[i].req.txn_id : '0;
        entry_send[i].state = entry_i[i].lsnp_fwd_busy ? entry_i[i].lsnp_fwd_state :
            entry_i[i].lsnp_kept;
        entry_send[i].fwd_state = entry_i[i].lsnp_fwd_busy ? ST_I : entry_i[i].lsnp_fwd_state;
        entry_send[i].err = 1'b0;
        entry_send[i].link = 1'b1;
        entry_send[i].link_slot = entry_i[i].remote_slot;
        entry_send[i].no_be = 1'b0;
      end

      entry_rsp[i] = '0;
      entry_rsp[i].opcode = entry_i[i].rsp_op;
      entry_rsp[i].tgt = entry_i[i].req.src;
      entry_rsp[i].txn_id = entry_i[i].req.txn_id;
      entry_rsp[i].slot = slot_t'(i);
      entry_rsp[i].state = entry_i[i].grant;
      entry_rsp[i].fwd_state = ST_I;
      entry_rsp[i].qos = entry_i[i].req.qos;
      entry_rsp[i].err = entry_i[i].rsp_err;
    end
  end

  fb_trk_port #(
    .T          (mem_read_t),
    .N          (TrkEntries),
    .BypassFirst(1'b1)
  ) u_read_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (read_req),
    .data_i         (entry_read),
    .take_o         (read_take_o),
    .bypass_valid_i (spec_claim_i),
    .bypass_onehot_i(spec_onehot_i),
    .bypass_open_o  (read_open),
    .bypass_taken_o (spec_taken_o),
    .bypass_drop_i  (spec_drop_i),
    .flush_i        (1'b0),
    .pending_o      (unused_read_pending),
    .winner_o       (read_winner),
    .valid_o        (rd_port_valid_o),
    .data_o         (read_data),
    .ready_i        (rd_port_ready_i)
  );

  // The speculative read is built from its entry, which is written in the admission cycle, and
  // only the flag is kept apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_spec_q <= 1'b0;
    end else if (read_open) begin
      read_spec_q <= spec_claim_i;
    end
  end

  always_comb begin
    rd_port_o = read_data;
    rd_port_o.spec = read_spec_q;
  end

  fb_trk_port #(
    .T(mem_write_t),
    .N(TrkEntries)
  ) u_write_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (write_req),
    .data_i         (entry_write),
    .take_o         (write_take_o),
    .bypass_valid_i (1'b0),
    .bypass_onehot_i('0),
    .bypass_open_o  (unused_write_bypass_open),
    .bypass_taken_o (unused_write_bypass),
    .bypass_drop_i  (1'b0),
    .flush_i        (1'b0),
    .pending_o      (unused_write_pending),
    .winner_o       (unused_write_winner),
    .valid_o        (mem_wr_valid_o),
    .data_o         (mem_wr_o),
    .ready_i        (mem_wr_ready_i)
  );

  fb_trk_port #(
    .T(dat_send_t),
    .N(TrkEntries)
  ) u_data_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (data_req),
    .data_i         (entry_send),
    .take_o         (data_take_o),
    .bypass_valid_i (1'b0),
    .bypass_onehot_i('0),
    .bypass_open_o  (unused_data_bypass_open),
    .bypass_taken_o (unused_data_bypass),
    .bypass_drop_i  (1'b0),
    .flush_i        (1'b0),
    .pending_o      (unused_data_pending),
    .winner_o       (unused_data_winner),
    .valid_o        (dat_send_valid_o),
    .data_o         (dat_send_o),
    .ready_i        (dat_send_ready_i)
  );

  // The response is built from the entry, which may free as soon as the response is taken, so this
  // port keeps its own copy while RSP out credits are held back.
  fb_trk_port #(
    .T      (rsp_flit_t),
    .N      (TrkEntries),
    .Capture(1'b1)
  ) u_rsp_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (rsp_req),
    .data_i         (entry_rsp),
    .take_o         (rsp_take_o),
    .bypass_valid_i (1'b0),
    .bypass_onehot_i('0),
    .bypass_open_o  (unused_rsp_bypass_open),
    .bypass_taken_o (unused_rsp_bypass),
    .bypass_drop_i  (1'b0),
    .flush_i        (1'b0),
    .pending_o      (unused_rsp_pending),
    .winner_o       (unused_rsp_winner),
    .valid_o        (trk_rsp_valid),
    .data_o         (trk_rsp_flit),
    .ready_i        (trk_rsp_ready)
  );

  fb_trk_rsp #(
    .rsp_flit_t(rsp_flit_t)
  ) u_rsp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .trk_valid_i (trk_rsp_valid),
    .trk_flit_i  (trk_rsp_flit),
    .trk_ready_o (trk_rsp_ready),
    .ing_valid_i (ing_rsp_valid_i),
    .ing_flit_i  (ing_rsp_flit_i),
    .ing_ready_o (ing_rsp_ready_o),
    .rsp_valid_o (rsp_valid_o),
    .rsp_flit_o  (rsp_flit_o),
    .rsp_credit_i(rsp_credit_i)
  );

  // Cancels have no back pressure. Atomic commands are counted against the atomic table, whose
  // entries stay taken until the result has left.
  localparam int unsigned AtomCountW = $clog2(AtomEntries + 1);

  trk_mask_t cancel_req;
  trk_mask_t atom_req;
  slot_t cancel_slot;
  slot_t atom_slot;
  logic [AtomCountW-1:0] atom_credits_q;
  logic atom_credit;

  assign atom_credit = (atom_credits_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atom_credits_q <= AtomCountW'(AtomEntries);
    end else begin
      atom_credits_q <= atom_credits_q + AtomCountW'(atom_free_i) - AtomCountW'(|atom_req);
    end
  end

  // A read still in the port register has not reached the memory interface and cannot be cancelled yet.
  always_comb begin
    for (int i = 0; i < TrkEntries; i++) begin
      cancel_req[i] = want_i[i].cancel && !read_winner[i];
      atom_req[i] = want_i[i].atom && atom_credit;
    end
  end

  fb_trk_arb #(
    .N(TrkEntries)
  ) u_cancel_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (cancel_req),
    .gnt_o    (cancel_take_o),
    .advance_i(|cancel_req)
  );

  fb_trk_arb #(
    .N(TrkEntries)
  ) u_atom_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (atom_req),
    .gnt_o    (atom_take_o),
    .advance_i(|atom_req)
  );

  // Cancels and atomic commands leave from registers. A cancel may then reach the memory interface in
  // the cycle its read completes, and is ignored there. A cancel picked in the cycle its read
  // completes is dropped here, which keeps the completion out of the arbiter.
  logic cancel_valid_q;
  slot_t cancel_slot_q;
  logic atom_valid_q;
  slot_t atom_slot_q;
  atomic_op_e atom_op_q;
  logic atom_dword_q;
  logic [LineOffW-1:0] atom_offset_q;

  assign cancel_slot = onehot_slot(cancel_take_o);
  // The atomic grant is one-hot, so its fields are gathered with an AND-OR tree rather than a priority chain
  atomic_op_e atom_op;
  logic atom_dword;
  logic [LineOffW-1:0] atom_offset;

  always_comb begin
    atom_slot = '0;
    atom_op = atomic_op_e'('0);
    atom_dword = 1'b0;
    atom_offset = '0;
    for (int i = 0; i < TrkEntries; i++) begin
      atom_slot |= slot_t'(i) & {SlotW{atom_take_o[i]}};
      atom_op =
        atomic_op_e'(atom_op | (entry_i[i].req.atomic_op & {$bits(atomic_op_e) {atom_take_o[i]}}));
      atom_dword |= entry_i[i].req.atomic_dword & atom_take_o[i];
      atom_offset |= entry_i[i].req.offset & {LineOffW{atom_take_o[i]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_valid_q <= 1'b0;
      cancel_slot_q <= '0;
      atom_valid_q <= 1'b0;
      atom_slot_q <= '0;
      atom_op_q <= ATOMIC_ADD;
      atom_dword_q <= 1'b0;
      atom_offset_q <= '0;
    end else begin
      cancel_valid_q <= |cancel_req && !(rd_done_valid_i && rd_done_slot_i == cancel_slot);
      cancel_slot_q <= cancel_slot;
      atom_valid_q <= |atom_req;
      atom_slot_q <= atom_slot;
      if (|atom_req) begin
        atom_op_q <= atom_op;
        atom_dword_q <= atom_dword;
        atom_offset_q <= atom_offset;
      end
    end
  end

  assign mem_cancel_valid_o = cancel_valid_q;
  assign mem_cancel_slot_o = cancel_slot_q;
  assign atom_cmd_valid_o = atom_valid_q;
  assign atom_cmd_slot_o = atom_slot_q;
  assign atom_cmd_op_o = atom_op_q;
  assign atom_cmd_dword_o = atom_dword_q;
  assign atom_cmd_offset_o = atom_offset_q;

  assign busy_o = rd_port_valid_o || mem_wr_valid_o || dat_send_valid_o || trk_rsp_valid;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cancel_take_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(atom_take_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(atom_credits_q) <= AtomEntries);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atom_free_i |-> 32'(atom_credits_q) < AtomEntries || (|atom_req));
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_cancel_valid_o |-> !slot_is_backinv(
    mem_cancel_slot_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_claim_i |-> $onehot(spec_onehot_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spec_taken_o |=> rd_port_valid_o && rd_port_o.spec);

endmodule
