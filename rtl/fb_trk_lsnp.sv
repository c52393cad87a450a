// Admission and ordering of link snoops against the tracker entries of their line.
module fb_trk_lsnp
  import fb_pkg::*;
  import fb_trk_pkg::*;
#(
  parameter type snp_flit_t = fb_snp_flit_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  map_range_t [NumMapRanges-1:0] map_i,

  // LSNP admission. The snoop takes the next free entry in a cycle that it holds free_o low for the
  // ingress.
  input  logic lsnp_valid_i,
  input  snp_flit_t lsnp_i,
  output logic lsnp_ready_o,
  input  logic free_i,
  output logic turn_o,
  output logic turn_next_o,  // the next cycle is held for a snoop
  output logic take_o,
  output req_info_t take_req_o,
  output logic take_local_o,  // the map makes the line local, answered I at once
  output slot_t take_remote_slot_o,
  input  slot_t alloc_slot_i,
  input  trk_mask_t line_match_i,  // entries of the snoop's line, from the admission compare

  // Request admission
  input  logic admit_i,
  input  line_t admit_line_i,
  output logic admit_hit_o,  // a link snoop of the line is open, so the lookup waits

  // Entries
  input  trk_entry_t [TrkEntries-1:0] entry_i,
  input  trk_mask_t lookup_req_i,  // entries offered to a pipe port in this cycle
  input  trk_mask_t passable_i,  // a link snoop may pass the entry's transaction
  input  trk_mask_t dirty_open_i,  // the entry's open write-back holds a dirty line
  input  trk_mask_t lend_i,  // link snoop entries whose answer reads another slot
  input  trk_mask_t release_i,

  // Back-invalidation entries whose socket eviction a link snoop may pass
  input  logic [BiEntries-1:0] bi_line_valid_i,
  input  line_t [BiEntries-1:0] bi_line_i,
  input  logic [BiEntries-1:0] bi_pass_i,
  input  logic [BiEntries-1:0] bi_pass_dirty_i,
  output trk_mask_t bi_passed_o,  // link snoop entries that no longer wait for a back-invalidation
  output logic bi_given_valid_o,  // the eviction line of that back-invalidation slot was given
  output slot_t bi_given_slot_o,

  output trk_mask_t hold_o,  // request lookups held behind a link snoop
  output trk_mask_t go_o,  // link snoop entries whose lookup may go
  output trk_mask_t passed_dirty_o,  // per link snoop entry
  output slot_t [TrkEntries-1:0] passed_slot_o,
  input  trk_mask_t give_i,  // link snoop entries that answer with the passed line
  output trk_mask_t given_o,  // write-back entries whose line was given
  output trk_mask_t lent_o,  // slots read by a link snoop's answer
  input  logic dat_sent_valid_i,
  input  slot_t dat_sent_slot_i,
  output trk_mask_t sent_o,  // data sent, by the entry that asked for it
  input  logic [NumPipes-1:0] result_valid_i,
  input  pipe_result_t [NumPipes-1:0] result_i,
  output trk_mask_t drop_way_o,  // passed link-first entries that give up their way

  output err_event_t err_o,
  output logic busy_o
);

  localparam int unsigned R = LinkSnoopEntries;
  localparam int unsigned IndexW = $clog2(TrkEntries);

  typedef logic [R-1:0] rec_mask_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [BiEntries-1:0] bi_mask_t;

  // Tracker slots sit below the back-invalidation slots, so the Small build drops the top slot bit
  function automatic index_t index_of(slot_t slot);
    slot_t unused_slot;
    unused_slot = slot;
    return index_t'(unused_slot);
  endfunction

  // RECORDS
  // A record follows one link snoop entry. Its mask holds the request entries of the line, from
  // the snoop's admission on, and its ahead bits the older link snoops of the line.
  logic [R-1:0] valid_q;
  logic [R-1:0] go_q;
  logic [R-1:0] blocked_q;  // a started transaction of the line held the snoop back
  slot_t [R-1:0] slot_q;
  line_t [R-1:0] line_q;
  trk_mask_t [R-1:0] mask_q;
  rec_mask_t [R-1:0] ahead_q;

  logic [R-1:0] rec_free;
  logic [R-1:0] rec_new;
  logic [R-1:0] rec_line_hit;
  logic [R-1:0] rec_admit_hit;
  logic [R-1:0] rec_release;
  trk_mask_t snoop_entries;
  trk_mask_t started;
  trk_mask_t blocking;

  function automatic rec_mask_t first_rec(rec_mask_t value);
    rec_mask_t pick;
    pick = '0;
    for (int s = R - 1; s >= 0; s--) begin
      if (value[s]) begin
        pick = '0;
        pick[s] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic bi_mask_t first_bi(bi_mask_t value);
    return value & (~value + 1'b1);
  endfunction

  function automatic slot_t bi_slot(bi_mask_t onehot);
    slot_t slot;
    slot = '0;
    for (int b = 0; b < BiEntries; b++) begin
      if (onehot[b]) begin
        slot = slot_t'(TrkEntries) + slot_t'(b);
      end
    end
    return slot;
  endfunction

  always_comb begin
    for (int i = 0; i < TrkEntries; i++) begin
      snoop_entries[i] = entry_i[i].valid && entry_i[i].req.link_snoop;
      started[i] = entry_i[i].valid && !entry_i[i].req.link_snoop &&
          (entry_i[i].issued || entry_i[i].first_done || entry_i[i].link_first ||
           entry_i[i].link_answered || lookup_req_i[i]);
      blocking[i] = started[i] && !passable_i[i];
    end
    for (int s = 0; s < R; s++) begin
      rec_free[s] = !valid_q[s];
      rec_line_hit[s] = valid_q[s] && (line_q[s] == lsnp_i.line);
      rec_admit_hit[s] = valid_q[s] && (line_q[s] == admit_line_i);
      rec_release[s] = 1'b0;
      for (int i = 0; i < TrkEntries; i++) begin
        rec_release[s] |= valid_q[s] && release_i[i] && (slot_q[s] == slot_t'(i));
      end
    end
  end

  // ADMISSION
  logic turn_q;
  logic local_q;  // map decode of the waiting snoop, which stays at the port until taken
  logic local_line;
  err_event_t err_q;

  assign lsnp_ready_o = turn_q && free_i;
  assign take_o = lsnp_valid_i && lsnp_ready_o;
  assign turn_o = turn_q;
  assign turn_next_o = lsnp_valid_i && !take_o && (|rec_free);
  assign local_line = local_q;
  assign rec_new = take_o ? first_rec(rec_free) : '0;
  assign admit_hit_o = |rec_admit_hit;

  always_comb begin
    take_req_o = '0;
    take_req_o.src = lsnp_i.fwd_agent;
    take_req_o.txn_id = lsnp_i.fwd_txn_id;
    take_req_o.line = lsnp_i.line;
    take_req_o.remote = 1'b1;
    take_req_o.link_snoop = 1'b1;
    take_req_o.lsnp_op = lsnp_i.opcode;
  end

  assign take_local_o = local_line;
  assign take_remote_slot_o = lsnp_i.slot;

  // The turn holds one cycle of admission for a waiting snoop and needs a free record. A snoop is
  // taken only in a turn, so its map decode is a cycle old by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      local_q <= 1'b0;
      err_q <= '0;
    end else begin
      turn_q <= turn_next_o;
      local_q <= !map_remote(lsnp_i.line, map_i);
      err_q <= '0;
      if (take_o && local_line) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_LINK_MAP;
        err_q.irq <= 1'b1;
        err_q.agent <= lsnp_i.fwd_agent;
        err_q.line <= lsnp_i.line;
        err_q.set <= line_set(lsnp_i.line);
      end
    end
  end

  assign err_o = err_q;

  // ORDER
  // A snoop goes once no older snoop of its line is open and no started transaction of the line
  // blocks it. The lookups of the line's requests that have not started wait behind it, unless a
  // started transaction held it back in the cycle before, which keeps the hold off the loop
  // through the lookup requests.
  logic [R-1:0] go_next;

  always_comb begin
    for (int s = 0; s < R; s++) begin
      go_next[s] = valid_q[s] && !go_q[s] && (ahead_q[s] == '0) && !(|(mask_q[s] & blocking));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      go_q <= '0;
      blocked_q <= '0;
      slot_q <= '0;
      line_q <= '0;
      mask_q <= '0;
      ahead_q <= '0;
    end else begin
      for (int s = 0; s < R; s++) begin
        if (rec_new[s]) begin
          valid_q[s] <= 1'b1;
          go_q[s] <= local_line;
          blocked_q[s] <= 1'b0;
          slot_q[s] <= alloc_slot_i;
          line_q[s] <= lsnp_i.line;
          mask_q[s] <= local_line ? '0 : (line_match_i & ~snoop_entries & ~release_i);
          ahead_q[s] <= local_line ? '0 : rec_line_hit & ~rec_release;
        end else begin
          if (rec_release[s]) begin
            valid_q[s] <= 1'b0;
            go_q[s] <= 1'b0;
          end else if (go_next[s]) begin
            go_q[s] <= 1'b1;
          end
          blocked_q[s] <= valid_q[s] && !go_q[s] && (|(mask_q[s] & blocking));
          mask_q[s] <= mask_q[s] & ~release_i;
          if (admit_i && rec_admit_hit[s]) begin
            mask_q[s][index_of(alloc_slot_i)] <= 1'b1;
          end
          ahead_q[s] <= ahead_q[s] & ~rec_release;
        end
      end
    end
  end

  // VIEWS BY ENTRY
  trk_mask_t [R-1:0] rec_slot_onehot;
  trk_mask_t [R-1:0] passed_onehot;
  slot_t [R-1:0] passed_slot;
  logic [R-1:0] passed_dirty;
  logic [R-1:0] rec_lend;
  slot_t [R-1:0] rec_data_slot;
  logic [R-1:0] rec_give;
  logic [R-1:0] rec_sent;
  logic [R-1:0] rec_drop;
  bi_mask_t [R-1:0] rec_bi_line;
  bi_mask_t [R-1:0] rec_bi_dirty;
  logic [R-1:0] rec_bi_passed;
  logic [R-1:0] rec_bi_give;

  // A back-invalidation of the snoop's line holds it until only the socket eviction is open
  always_comb begin
    for (int s = 0; s < R; s++) begin
      for (int b = 0; b < BiEntries; b++) begin
        rec_bi_line[s][b] = valid_q[s] && bi_line_valid_i[b] && (bi_line_i[b] == line_q[s]);
      end
      rec_bi_passed[s] = (|(rec_bi_line[s] & bi_pass_i)) && !(|(rec_bi_line[s] & ~bi_pass_i));
      rec_bi_dirty[s] = first_bi(rec_bi_line[s] & bi_pass_i & bi_pass_dirty_i);
    end
  end

  always_comb begin
    for (int s = 0; s < R; s++) begin
      rec_slot_onehot[s] = '0;
      if (valid_q[s]) begin
        rec_slot_onehot[s][index_of(slot_q[s])] = 1'b1;
      end
      passed_onehot[s] = first_onehot(mask_q[s] & dirty_open_i);
      passed_slot[s] = onehot_slot(passed_onehot[s]);
      passed_dirty[s] = |passed_onehot[s];
      if (!passed_dirty[s] && (|rec_bi_dirty[s])) begin
        passed_slot[s] = bi_slot(rec_bi_dirty[s]);
        passed_dirty[s] = 1'b1;
      end
      rec_lend[s] = |(rec_slot_onehot[s] & lend_i);
      rec_data_slot[s] = '0;
      for (int i = 0; i < TrkEntries; i++) begin
        rec_data_slot[s] |= rec_slot_onehot[s][i] ? entry_i[i].lsnp_data_slot : '0;
      end
      rec_sent[s] = dat_sent_valid_i && rec_lend[s] && (rec_data_slot[s] == dat_sent_slot_i);
      rec_drop[s] = 1'b0;
      for (int p = 0; p < NumPipes; p++) begin
        rec_drop[s] |= valid_q[s] && result_valid_i[p] && (result_i[p].slot == slot_q[s]) &&
            result_i[p].lsnp_answer && (result_i[p].lsnp_kept == ST_I);
      end
    end

    hold_o = '0;
    go_o = '0;
    passed_dirty_o = '0;
    passed_slot_o = '0;
    lent_o = '0;
    drop_way_o = '0;
    bi_passed_o = '0;
    for (int s = 0; s < R; s++) begin
      hold_o |= (valid_q[s] && (go_q[s] || !blocked_q[s])) ? mask_q[s] : '0;
      go_o |= go_q[s] ? rec_slot_onehot[s] : '0;
      passed_dirty_o |= passed_dirty[s] ? rec_slot_onehot[s] : '0;
      for (int i = 0; i < TrkEntries; i++) begin
        passed_slot_o[i] |= rec_slot_onehot[s][i] ? passed_slot[s] : '0;
      end
      bi_passed_o |= rec_bi_passed[s] ? rec_slot_onehot[s] : '0;
      if (valid_q[s] && rec_lend[s] && !slot_is_backinv(rec_data_slot[s])) begin
        lent_o[index_of(rec_data_slot[s])] = 1'b1;
      end
      drop_way_o |= rec_drop[s] ? mask_q[s] : '0;
    end

    // A sent notice of a lent slot belongs to the snoop that reads it
    for (int i = 0; i < TrkEntries; i++) begin
      sent_o[i] = dat_sent_valid_i && (dat_sent_slot_i == slot_t'(i)) && !lent_o[i];
    end
    for (int s = 0; s < R; s++) begin
      sent_o |= rec_sent[s] ? rec_slot_onehot[s] : '0;
    end
  end

  // The give pulse comes back from the entry that read passed_dirty_o, so it is kept apart
  always_comb begin
    given_o = '0;
    for (int s = 0; s < R; s++) begin
      rec_give[s] = |(rec_slot_onehot[s] & give_i);
      rec_bi_give[s] = rec_give[s] && !(|passed_onehot[s]) && (|rec_bi_dirty[s]);
      given_o |= rec_give[s] ? passed_onehot[s] : '0;
    end
  end

  // Registered, because the back-invalidation unit takes it
  logic bi_given_valid_q;
  slot_t bi_given_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_given_valid_q <= 1'b0;
      bi_given_slot_q <= '0;
    end else begin
      bi_given_valid_q <= |rec_bi_give;
      for (int s = 0; s < R; s++) begin
        if (rec_bi_give[s]) begin
          bi_given_slot_q <= passed_slot[s];
        end
      end
    end
  end

  assign bi_given_valid_o = bi_given_valid_q;
  assign bi_given_slot_o = bi_given_slot_q;

  assign busy_o = |valid_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_o |-> (|rec_free));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rec_new));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_o && admit_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsnp_valid_i && !lsnp_ready_o |=> lsnp_valid_i && $stable(lsnp_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_o |-> $past(lsnp_valid_i));
  for (genvar s = 0; s < R; s++) begin : g_record_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[s] |-> entry_i[index_of(slot_q[s])].valid &&
        entry_i[index_of(slot_q[s])].req.link_snoop &&
        (entry_i[index_of(slot_q[s])].req.line == line_q[s]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mask_q[s] & dirty_open_i));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rec_bi_give));

endmodule
