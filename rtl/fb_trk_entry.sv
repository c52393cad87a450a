// Control state of one tracker entry, from allocation to release.
module fb_trk_entry
  import fb_pkg::*;
  import fb_trk_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // Allocation
  input  logic alloc_i,
  input  req_info_t alloc_req_i,
  input  logic alloc_chain_i,
  input  slot_t alloc_pred_i,
  input  logic alloc_bi_wait_i,
  input  logic alloc_sweep_hold_i,
  input  logic alloc_victim_i,  // victimized in the admission cycle
  input  logic alloc_issued_i,  // bypassed into the lo issue register
  input  logic alloc_spec_i,  // speculative read sent
  input  logic release_i,

  // Line ordering
  input  logic lost_tail_i,  // a younger entry of the line was admitted
  input  logic pred_free_valid_i,
  input  slot_t pred_free_slot_i,
  input  logic pred_free_flagged_i,
  input  logic bi_release_i,  // back-invalidation of this line freed
  input  logic bi_release_any_i,
  input  logic replay_tick_i,
  input  logic victim_hit_i,
  input  logic sweep_flag_i,
  input  logic sweep_passed_i,  // sweep passed P4 on this set

  // Pipe
  input  logic issue_i,
  input  logic flush_i,  // taken out of an issue register before the pipe accepted it
  input  logic result_valid_i,
  input  pipe_result_t result_i,

  // Snoops, data and memory
  input  logic snp_done_i,
  input  snp_summary_t snp_summary_i,
  input  logic comp_ack_i,
  input  logic dat_arrival_i,
  input  dat_arrival_t dat_arrival_info_i,
  input  logic rd_issue_i,
  input  logic rd_done_i,
  input  logic rd_dropped_i,
  input  logic rd_err_i,
  input  logic cancel_issue_i,
  input  logic wr_issue_i,
  input  logic wr_done_i,
  input  logic dat_issue_i,
  input  logic dat_sent_i,
  input  logic rsp_issue_i,
  input  logic atom_issue_i,
  input  logic atom_done_i,

  output trk_entry_t entry_o,
  output trk_want_t want_o
);

  trk_entry_t entry_q;
  trk_entry_t entry_d;
  logic done_now;
  logic done_q;  // registered, so the release arbiter starts from a flop
  logic atom_ready;
  logic atom_want_q;  // registered, so the atomic arbiter starts from a flop

  // ==========================================================================
  // REQUESTS
  // ==========================================================================

  logic is_atomic;
  logic old_line_needed;
  logic old_line_in;
  logic settled;
  logic memory_needed;
  logic write_ready;
  logic write_skip;
  logic data_ready;
  logic slot_quiet;
  logic stale_pass;

  assign is_atomic = (entry_q.req.opcode == REQ_ATOMIC);
  assign old_line_needed = (entry_q.data_src == DATA_FROM_REQUESTER) &&
      (is_atomic || (entry_q.req.opcode == REQ_WRITE_UNIQUE_PTL && !entry_q.strobed));
  assign old_line_in = entry_q.snoop_data || entry_q.mem_data;
  assign settled = entry_q.final_seen && !entry_q.snp_wait;
  assign slot_quiet = !entry_q.rd_out && !entry_q.cancel_pending;
  assign stale_pass = (result_i.kind == PIPE_LOOKUP) &&
      (entry_q.bi_wait || (victim_hit_i && !entry_q.first_done));

  assign memory_needed = settled && !entry_q.snoop_data &&
      ((entry_q.data_src == DATA_MEMORY) || (entry_q.data_src == DATA_HOME_AFTER_SNOOP) ||
       old_line_needed);

  // Snoop data overrides memory data, so a read that is still out is cancelled before the slot is used.
  assign data_ready = is_atomic ? entry_q.atom_done :
      (entry_q.data_src == DATA_MEMORY) ? entry_q.mem_data : old_line_in;

  // Snoop data in the slot is written even when the requester's flits enable no byte
  always_comb begin
    write_ready = 1'b0;
    write_skip = 1'b0;
    if (entry_q.wr_pending && settled && !entry_q.cancel_pending) begin
      if (entry_q.data_src == DATA_FROM_REQUESTER) begin
        write_ready = is_atomic ? entry_q.atom_done :
            entry_q.req_data && (entry_q.req_be_any || entry_q.snoop_data);
        write_skip = !is_atomic && entry_q.req_data && !entry_q.req_be_any && !entry_q.snoop_data;
      end else begin
        write_ready = entry_q.snoop_data;
        write_skip = !entry_q.snoop_data;
      end
    end
  end

  always_comb begin
    want_o = '0;
    want_o.lookup_lo = entry_q.valid && !entry_q.first_done && !entry_q.issued &&
        !entry_q.pred_wait && !entry_q.bi_wait && !entry_q.sweep_hold && !entry_q.replay_wait;
    want_o.pipe_hi = want_o.lookup_lo && entry_q.lookup_hi ||
        entry_q.valid && entry_q.comp_pass && !entry_q.snp_wait && !entry_q.issued;
    want_o.lookup_lo = want_o.lookup_lo && !entry_q.lookup_hi;
    want_o.read = memory_needed && !entry_q.mem_data && !entry_q.rd_out;
    want_o.cancel = entry_q.cancel_pending && entry_q.rd_out && !rd_done_i;
    want_o.write = write_ready && !entry_q.wr_out;
    want_o.data = entry_q.dat_pending && settled && !entry_q.cancel_pending && data_ready;
    want_o.rsp = entry_q.rsp_pending && settled &&
        (entry_q.rsp_op != RSP_COMP_DBID || !old_line_needed ||
         (is_atomic ? entry_q.atom_held : old_line_in));
    atom_ready = is_atomic && old_line_needed && settled && old_line_in && slot_quiet &&
        !entry_q.atom_busy && !entry_q.atom_held;
    want_o.atom = atom_want_q;
    want_o.done = done_q;
    done_now = entry_q.valid && entry_q.first_done && settled && !entry_q.issued &&
        !entry_q.comp_pass && !(entry_q.ack_need && !entry_q.ack_seen) && !entry_q.rsp_pending &&
        !entry_q.dat_pending && !entry_q.dat_busy && !entry_q.rd_out && !want_o.read &&
        !entry_q.cancel_pending && !entry_q.wr_pending && !entry_q.wr_out && !entry_q.atom_busy &&
        !(entry_q.dbid_sent && !entry_q.req_data) && !(is_atomic && entry_q.dbid_sent &&
        !entry_q.atom_done);
  end

  // ==========================================================================
  // NEXT STATE
  // ==========================================================================

  always_comb begin
    entry_d = entry_q;

    if (alloc_i) begin
      entry_d = '0;
      entry_d.valid = 1'b1;
      entry_d.req = alloc_req_i;
      entry_d.tail = 1'b1;
      entry_d.pred_wait = alloc_chain_i;
      entry_d.pred = alloc_pred_i;
      entry_d.bi_wait = alloc_bi_wait_i;
      entry_d.sweep_hold = alloc_sweep_hold_i;
      entry_d.lookup_hi = alloc_victim_i;
      entry_d.issued = alloc_issued_i;
      entry_d.rd_out = alloc_spec_i;
    end else if (entry_q.valid) begin

      // Line ordering
      if (lost_tail_i) begin
        entry_d.tail = 1'b0;
      end
      if (pred_free_valid_i && entry_q.pred_wait && pred_free_slot_i == entry_q.pred) begin
        entry_d.pred_wait = 1'b0;
        entry_d.sweep_hold = pred_free_flagged_i && !sweep_passed_i;
      end
      if (sweep_passed_i) begin
        entry_d.sweep_hold = 1'b0;
      end
      if (sweep_flag_i) begin
        entry_d.sweep_flag = 1'b1;
      end
      if (bi_release_i) begin
        entry_d.bi_wait = 1'b0;
      end
      if (bi_release_any_i || replay_tick_i) begin
        entry_d.replay_wait = 1'b0;
      end

      // Victim compare hit before the first pass
      if (victim_hit_i && !entry_q.first_done) begin
        entry_d.bi_wait = 1'b1;
        entry_d.lookup_hi = 1'b1;
        entry_d.mem_data = 1'b0;
        if (entry_q.rd_out && !entry_q.rd_cancelled) begin
          entry_d.cancel_pending = 1'b1;
        end
      end

      // Pipe issue and results
      if (issue_i) begin
        entry_d.issued = 1'b1;
        entry_d.comp_pass = 1'b0;
      end
      if (flush_i) begin
        entry_d.issued = 1'b0;
      end
      if (result_valid_i) begin
        entry_d.issued = 1'b0;
        if (result_i.replay != REPLAY_NONE) begin
          entry_d.replay_wait = (result_i.replay != REPLAY_HIT_VICTIMIZED);
          if (result_i.kind == PIPE_COMPLETE) begin
            entry_d.comp_pass = 1'b1;
          end else begin
            entry_d.lookup_hi = 1'b1;
          end
        end else if (result_i.wait_backinv) begin
          // The pipe moved the line to a back-invalidation at this P4, so its release is still to
          // come even when no victim query named the line.
          entry_d.bi_wait = 1'b1;
          entry_d.lookup_hi = 1'b1;
          entry_d.mem_data = 1'b0;
          if (entry_q.rd_out && !entry_q.rd_cancelled) begin
            entry_d.cancel_pending = 1'b1;
          end
        end else if (stale_pass) begin
          // A lookup that was already in the pipe when its line was victimized reads the set after
          // the victim left and comes back as a plain miss. It is dropped and looked up again after
          // the release, and its snoops, if any, are still waited for.
          entry_d.lookup_hi = 1'b1;
          entry_d.snp_wait = entry_q.snp_wait || result_i.snoop_sent;
        end else begin
          entry_d.snp_wait = entry_q.snp_wait || result_i.snoop_sent;
          entry_d.ack_need = entry_q.ack_need || result_i.need_comp_ack;
          entry_d.rsp_err = entry_q.rsp_err || result_i.rsp_err;
          entry_d.wr_pending = entry_q.wr_pending || result_i.write_memory;
          if (result_i.cancel_spec && entry_q.rd_out && !entry_q.rd_cancelled) begin
            entry_d.cancel_pending = 1'b1;
          end

          // The first pass fixes the answer to the requester. A completion pass only updates the
          // entry, apart from a forward that did not happen.
          if (result_i.kind == PIPE_LOOKUP) begin
            entry_d.first_done = 1'b1;
            entry_d.way = result_i.way;
            entry_d.holds_way = result_i.hit;
            entry_d.data_src = result_i.data_src;
            entry_d.rsp_op = result_i.rsp_op;
            entry_d.grant = result_i.grant;
            entry_d.strobed = result_i.strobed_write ||
                (result_i.data_src != DATA_FROM_REQUESTER);
          end
          if (result_i.kind == PIPE_LOOKUP && result_i.need_comp_pass) begin
            entry_d.comp_pass = 1'b1;
          end else begin
            entry_d.final_seen = 1'b1;
            if (entry_d.data_src == DATA_FORWARD && result_i.kind == PIPE_COMPLETE &&
                !entry_q.snp.forwarded) begin
              entry_d.data_src = DATA_HOME_AFTER_SNOOP;
            end
            entry_d.rsp_pending = (entry_d.data_src == DATA_NONE) ||
                (entry_d.data_src == DATA_FROM_REQUESTER);
            entry_d.dat_pending = !is_atomic && ((entry_d.data_src == DATA_MEMORY) ||
                (entry_d.data_src == DATA_HOME_AFTER_SNOOP));
          end
        end
      end

      // Snoop summary and CompAck
      if (snp_done_i) begin
        entry_d.snp_wait = 1'b0;
        entry_d.snp = snp_summary_i;
        if (snp_summary_i.data_to_home) begin
          entry_d.snoop_data = 1'b1;
          entry_d.wr_pending = 1'b1;
        end
        // A forwarding snoop answered without a forward leaves the data to the home.
        if (entry_d.final_seen && entry_d.data_src == DATA_FORWARD && !snp_summary_i.forwarded) begin
          entry_d.data_src = DATA_HOME_AFTER_SNOOP;
          entry_d.dat_pending = !is_atomic;
        end
      end
      if (comp_ack_i) begin
        entry_d.ack_seen = 1'b1;
      end

      // Data in
      if (dat_arrival_i) begin
        if (dat_arrival_info_i.opcode == DAT_SNP_RESP_DATA) begin
          entry_d.snoop_data = 1'b1;
          entry_d.wr_pending = 1'b1;
          if (entry_q.rd_out && !entry_q.rd_cancelled) begin
            entry_d.cancel_pending = 1'b1;
          end
        end else if (dat_arrival_info_i.last) begin
          entry_d.req_data = 1'b1;
          entry_d.req_be_any = dat_arrival_info_i.be_any;
        end
      end

      // Memory reads
      if (rd_issue_i) begin
        entry_d.rd_out = 1'b1;
        entry_d.rd_cancelled = 1'b0;
      end
      if (cancel_issue_i) begin
        entry_d.cancel_pending = 1'b0;
        entry_d.rd_cancelled = 1'b1;
      end
      if (rd_done_i) begin
        entry_d.rd_out = 1'b0;
        entry_d.rd_cancelled = 1'b0;
        entry_d.cancel_pending = 1'b0;
        if (!rd_dropped_i && !entry_q.rd_cancelled && !entry_d.cancel_pending) begin
          entry_d.mem_data = 1'b1;
          entry_d.rd_err = rd_err_i;
        end
      end

      // Memory writes
      if (write_skip) begin
        entry_d.wr_pending = 1'b0;
      end
      if (wr_issue_i) begin
        entry_d.wr_pending = 1'b0;
        entry_d.wr_out = 1'b1;
      end
      if (wr_done_i) begin
        entry_d.wr_out = 1'b0;
      end

      // Data and responses to the requester
      if (dat_issue_i) begin
        entry_d.dat_pending = 1'b0;
        entry_d.dat_busy = 1'b1;
      end
      if (dat_sent_i) begin
        entry_d.dat_busy = 1'b0;
      end
      if (rsp_issue_i) begin
        entry_d.rsp_pending = 1'b0;
        entry_d.dbid_sent = (entry_q.rsp_op == RSP_COMP_DBID);
      end

      // Atomics
      // The atomic unit reports twice on one port: first the old value saved, then the new flit
      // written to the slot.
      if (atom_issue_i) begin
        entry_d.atom_busy = 1'b1;
      end
      if (atom_done_i && !entry_q.atom_held) begin
        entry_d.atom_held = 1'b1;
      end
      if (atom_done_i && entry_q.atom_held) begin
        entry_d.atom_busy = 1'b0;
        entry_d.atom_done = 1'b1;
        entry_d.dat_pending = 1'b1;
      end

      if (release_i) begin
        entry_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      done_q <= 1'b0;
      atom_want_q <= 1'b0;
    end else begin
      entry_q <= entry_d;
      done_q <= done_now && !release_i;
      atom_want_q <= atom_ready && !atom_issue_i && !alloc_i && !release_i;
    end
  end

  assign entry_o = entry_q;

  // Result and arrival fields that other units act on
  logic unused_fields;

  assign unused_fields = ^{result_i.slot, result_i.prior_state, result_i.snoop_requester,
                           result_i.tag_lost_set, dat_arrival_info_i.slot, dat_arrival_info_i.src,
                           dat_arrival_info_i.flit_idx, dat_arrival_info_i.state,
                           dat_arrival_info_i.fwd_state, dat_arrival_info_i.err};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !entry_q.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> done_now);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> !entry_q.rd_out && !entry_q.wr_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !entry_q.issued);
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> entry_q.issued);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue_i |-> !entry_q.rd_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_issue_i |-> !entry_q.wr_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_done_i |-> entry_q.rd_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_i |-> entry_q.wr_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) atom_issue_i |-> !entry_q.atom_busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) atom_done_i |-> entry_q.atom_busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_issue_i && is_atomic && entry_q.rsp_op == RSP_COMP_DBID |-> entry_q.atom_held);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q.valid && entry_q.first_done |-> !entry_q.pred_wait && !entry_q.bi_wait);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q.valid && entry_q.holds_way |-> entry_q.first_done);

endmodule
