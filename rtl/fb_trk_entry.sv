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
  input  logic alloc_held_i,  // a link snoop is taken, or one of the line is open
  input  logic alloc_local_i,  // link snoop of a line that the map makes local
  input  slot_t alloc_remote_slot_i,  // link snoop: the remote home's slot
  input  slot_t alloc_root_i,
  input  logic release_grant_i,  // chosen for release, freed in the next cycle
  input  logic release_i,

  // Line ordering
  input  logic lost_tail_i,  // a younger entry of the line was admitted
  input  logic pred_free_valid_i,
  input  slot_t pred_free_slot_i,
  input  logic pred_free_flagged_i,
  input  logic pred_free_mid_i,  // the freed entry was itself behind another one
  input  slot_t pred_free_pred_i,  // its predecessor, the new one of its successor
  input  logic regain_tail_i,  // the freed tail was right behind this entry
  input  logic inherit_i,  // chained in the previous cycle, takes its root from the entry ahead
  input  slot_t inherit_root_i,
  input  logic inherit_miss_wait_i,
  input  logic head_free_i,  // the head of a chain frees
  input  slot_t head_free_slot_i,
  input  slot_t head_next_slot_i,  // the entry behind it, the chain's new head
  input  logic [NumPipes-1:0] root_result_valid_i,  // a result for some head
  input  slot_t [NumPipes-1:0] root_result_slot_i,
  input  logic [NumPipes-1:0] root_result_miss_i,  // missed and replays for a way or a BI entry
  input  logic bi_release_i,  // back-invalidation of this line freed
  input  logic bi_release_any_i,
  input  logic replay_tick_i,
  input  logic victim_hit_i,
  input  logic sweep_flag_i,
  input  logic sweep_passed_i,  // sweep passed P4 on this set
  input  logic sweep_busy_i,

  // Pipe
  input  logic issue_i,
  input  logic flush_i,  // lookup not accepted by the pipe, from an issue register or at admission
  input  logic result_valid_i,
  input  pipe_result_t result_i,

  // Snoops, data and memory
  input  logic snp_done_i,
  input  snp_summary_t snp_summary_i,
  input  txn_t snp_stash_txn_i,  // the target's id with an accept
  input  logic comp_ack_i,
  input  logic dat_arrival_i,
  input  dat_arrival_t dat_arrival_info_i,
  input  logic spec_issue_i,  // speculative read sent, in the cycle after allocation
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
  input  logic stash_drop_grant_i,  // this entry may drop its stash now, from a register
  input  logic sa_flag_i,  // an uncorrectable body error in the held way made it SA

  // Link
  input  logic link_issue_i,  // link request taken by the LREQ port
  input  logic answer_issue_i,  // link CompAck taken by the answer port
  input  logic link_rsp_i,  // RSP_COMP or RSP_COMP_DBID for this slot
  input  rsp_op_e link_rsp_op_i,
  input  line_state_e link_rsp_state_i,
  input  slot_t link_rsp_remote_i,
  input  logic link_rsp_err_i,
  input  logic link_retry_i,
  input  logic link_grant_i,  // this entry takes the credit grant of its class
  input  logic link_data_i,  // link data flit written into the slot
  input  dat_arrival_t link_data_info_i,

  // Link snoops
  input  logic lsnp_passed_dirty_i,  // a passed write-back of the line holds a dirty line
  input  slot_t lsnp_passed_slot_i,
  input  logic lsnp_given_i,  // a link snoop answered with this entry's write-back line
  input  logic lsnp_drop_way_i,  // a passing link snoop left the line with no local holder
  input  logic slot_lent_i,  // a link snoop's answer reads this slot
  input  logic fwd_clear_gnt_i,  // the data buffer clears the slot's byte enables now
  output logic passable_o,
  output logic dirty_open_o,
  output logic lend_o,
  output logic give_o,
  output logic fwd_clear_o,  // the forwarded request is ready and its slot wants a clear

  output trk_entry_t entry_o,
  output trk_want_t want_o,
  output logic stash_drop_ready_o,  // a stash to drop after its first pass
  output logic stash_drop_o
);

  trk_entry_t entry_q;
  trk_entry_t entry_d;
  trk_entry_t entry_alloc;
  trk_entry_t entry_next;  // running entry, without allocation
  logic done_now;
  logic done_q;  // registered, so the release arbiter starts from a flop
  logic atom_ready;
  logic atom_want_q;  // registered, so the atomic arbiter starts from a flop
  logic retire_want_q;  // registered from the entry, to keep the done terms off the next state

  // ==========================================================================
  // REQUESTS
  // ==========================================================================

  // Port requests and readiness of an entry. The same function serves the registered requests,
  // taken from the next state, and the entry's own logic. It reads only some fields, and each
  // caller uses only part of the result.
  /* verilator lint_off UNUSEDSIGNAL */
  typedef struct packed {
    logic atomic;
    logic stash_once;
    logic clean;  // CleanShared or CleanInvalid
    logic write_stash;
    logic old_line_needed;
    logic old_line_in;
    logic settled;
    logic memory_needed;
    logic offer_hold;
    logic finished;  // done apart from a PIPE_BI_RETIRE
    logic link_busy;  // a link message of the entry is owed or open
    logic local_data;  // data to the requester or the stash target is ready
    logic wb_dirty;  // the slot's dirty line goes to the remote home
    logic wb_clean;  // EvictClean of the socket
    logic local_over;  // snoops in, grants delivered and acknowledged, only link work left
    logic lsnp_decide;  // the link snoop's answer can be formed
    logic fwd_ready;  // the forwarded request can leave
    trk_want_t wants;
  } entry_view_t;

  function automatic entry_view_t view_of(trk_entry_t e);
    entry_view_t view;
    logic lookup;
    logic data_ready;
    logic write_ready;
    logic write_hold;
    logic snoop_write;
    logic dbid_hold;
    logic clean_hold;
    logic stash_reads;
    logic stash_line_in;
    logic stash_data;
    view = '0;
    view.atomic = (e.req.opcode == REQ_ATOMIC);
    view.stash_once = (e.req.opcode == REQ_STASH_ONCE_SHARED) ||
        (e.req.opcode == REQ_STASH_ONCE_UNIQUE);
    view.clean = (e.req.opcode == REQ_CLEAN_SHARED) || (e.req.opcode == REQ_CLEAN_INVALID);
    view.write_stash = e.stash_taken &&
        ((e.req.opcode == REQ_WRITE_UNIQUE_FULL) || (e.req.opcode == REQ_WRITE_UNIQUE_PTL));
    view.old_line_needed = (e.data_src == DATA_FROM_REQUESTER) &&
        (view.atomic || (e.req.opcode == REQ_WRITE_UNIQUE_PTL && !e.strobed));
    view.old_line_in = e.snoop_data || e.mem_data;
    view.settled = e.final_seen && !e.snp_wait;

    // A StashOnce or a partial write stash reads its line from the first pass on, without waiting
    // for the snoops or the offer. Snoop data still replaces it.
    stash_reads = e.first_done && e.stash_taken &&
        (view.stash_once || (e.req.opcode == REQ_WRITE_UNIQUE_PTL)) &&
        ((e.stash_phase == STASH_HOLD) || (e.stash_phase == STASH_OFFER) ||
         (e.stash_phase == STASH_DATA));
    view.memory_needed = !e.snoop_data && (stash_reads || view.settled &&
        ((e.data_src == DATA_MEMORY) || (e.data_src == DATA_HOME_AFTER_SNOOP) ||
         view.old_line_needed));

    // A partial write stash is offered only once the old line is in the slot. An old line read
    // with an error drops the stash instead, unless snoop data replaces it.
    view.offer_hold = (e.stash_phase == STASH_HOLD) && view.old_line_needed &&
        (!view.old_line_in || (e.rd_err && !e.snoop_data));

    // Stash line to the target: the writer's data over any old line, else snoop or memory data
    stash_line_in = view.write_stash ? e.req_data : view.old_line_in;
    stash_data = (e.stash_phase == STASH_DATA) && !e.dat_busy && !e.cancel_pending &&
        view.settled && stash_line_in;

    // A write stash writes its line only once declined. Accepted, it writes the dirty snoop data
    // alone, before the writer's bytes can merge over it, so its RSP_COMP_DBID waits for the answer
    // and then for that write.
    snoop_write = view.write_stash && e.stash_accept && e.snoop_data && !e.dbid_sent;
    write_hold = view.write_stash && ((e.stash_phase == STASH_HOLD) ||
        (e.stash_phase == STASH_OFFER) || e.stash_accept && !snoop_write);
    dbid_hold = view.write_stash && e.snoop_data && ((e.stash_phase == STASH_HOLD) ||
        (e.stash_phase == STASH_OFFER) || e.stash_accept && (e.wr_pending || e.wr_out));

    // A clean request completes only once both W beats of its collected data are accepted, because
    // a reader outside the coherent domain goes to memory as soon as it has RSP_COMP. A write with
    // no snoop data is skipped, so it holds nothing.
    clean_hold = view.clean && (e.wr_pending && e.snoop_data || e.wr_out);

    // Snoop data overrides memory data, so a read that is still out is cancelled before the slot
    // is used.
    data_ready = view.atomic ? e.atom_done :
        (e.data_src == DATA_MEMORY) ? e.mem_data : view.old_line_in;

    // Snoop data in the slot is written even when the requester's flits enable no byte
    write_ready = 1'b0;
    if (e.wr_pending && view.settled && !e.cancel_pending && !write_hold) begin
      if (snoop_write) begin
        write_ready = 1'b1;
      end else if (e.data_src == DATA_FROM_REQUESTER) begin
        write_ready = view.atomic ? e.atom_done : e.req_data && (e.req_be_any || e.snoop_data);
      end else begin
        write_ready = e.snoop_data || e.link_dirty;
      end
    end

    // Remote lines write to the remote home. One link request of the entry is open at a time, and
    // a write-back leaves only once the snoops are in and the line is complete in the slot.
    view.link_busy = e.link_send || e.link_resend || e.link_out || e.link_retried || e.wb_data ||
        e.link_dat_busy || e.link_ack_pending || e.fwd_open;
    view.wb_dirty = e.req.remote && write_ready && !view.link_busy;
    view.wb_clean = e.req.remote && e.socket_evict && view.settled && !e.wr_pending &&
        !e.cancel_pending && !view.link_busy;

    // A StashOnce answers its requester at the first pass, without waiting for the snoops
    lookup = e.valid && !e.first_done && !e.early && !e.issued && !e.pred_wait && !e.bi_wait &&
        !e.sweep_hold && !e.replay_wait && (e.stash_phase == STASH_NONE) && !e.link_first;
    view.wants.lookup_lo = lookup && !e.lookup_hi;
    view.wants.read = view.memory_needed && !e.mem_data && !e.rd_out && !e.req.remote;
    view.finished = e.valid && (e.first_done || e.early) && view.settled && !e.issued &&
        !e.comp_pass && !(e.ack_need && !e.ack_seen) && !e.rsp_pending && !e.dat_pending &&
        !e.dat_busy && !e.rd_out && !view.wants.read && !e.cancel_pending && !e.wr_pending &&
        !e.wr_out && !e.atom_busy && !(e.dbid_sent && !e.req_data) &&
        !(view.atomic && e.dbid_sent && !e.atom_done) && (e.stash_phase == STASH_NONE) &&
        !view.link_busy && !e.link_first && !e.link_answered && !e.link_ack_owed &&
        !e.socket_evict && !e.lsnp_owed && !e.lsnp_rsp && !e.lsnp_dat && !e.lsnp_fwd &&
        !e.fwd_owed && !e.fwd_data;

    view.wants.pipe_hi = lookup && e.lookup_hi ||
        e.valid && e.comp_pass && !e.snp_wait && !e.issued && !view.offer_hold;
    view.wants.cancel = e.cancel_pending && e.rd_out;
    view.wants.write = write_ready && !e.wr_out && !e.req.remote;
    view.local_data = e.dat_pending && view.settled && !e.cancel_pending && data_ready ||
        stash_data;
    view.wants.data = view.local_data || (e.wb_data || e.lsnp_fwd || e.lsnp_dat ||
        e.fwd_data && e.req_data) && !e.dat_busy;
    view.wants.link = (e.link_send || e.link_resend) && !e.link_ack_pending;
    view.wants.answer = e.link_ack_pending || e.lsnp_rsp;

    view.local_over = e.valid && e.first_done && view.settled && !e.issued && !e.comp_pass &&
        !(e.ack_need && !e.ack_seen) && !e.rsp_pending && !e.dat_pending &&
        !(e.dat_busy && !e.link_dat_busy) && !e.rd_out && !e.cancel_pending && !e.wr_out &&
        !e.atom_busy && !(e.dbid_sent && !e.req_data) && (e.stash_phase == STASH_NONE) &&
        !e.retire_owed && !e.link_ack_owed;
    view.lsnp_decide = e.valid && e.req.link_snoop && e.lsnp_owed && view.settled &&
        !e.cancel_pending;

    // The remote home sees the socket eviction answered before the forwarded request
    view.fwd_ready = e.valid && e.fwd_owed && e.first_done && view.settled && !e.comp_pass &&
        !e.issued && !e.wr_pending && !e.socket_evict && !e.cancel_pending && !view.link_busy;
    view.wants.rsp = e.rsp_pending && (view.settled || view.stash_once && e.final_seen) &&
        !dbid_hold && !clean_hold && (e.rsp_op != RSP_COMP_DBID || !view.old_line_needed ||
         (view.atomic ? e.atom_held : view.old_line_in));
    return view;
  endfunction

  logic is_atomic;
  logic stash_once;
  logic write_stash;
  logic stash_first;  // first pass that kept the stash
  logic stash_pass;  // offer pass or final pass
  logic late_ready;
  logic late_drop;
  logic old_line_needed;
  logic old_line_in;
  logic settled;
  logic write_skip;
  logic atom_lost;  // old line from a failed read, no snoop data
  logic data_drop;  // line victimized before the first pass, its read data dropped
  logic slot_quiet;
  logic stale_pass;
  logic eviction;
  logic early_now;
  slot_t root_now;
  entry_view_t view;
  entry_view_t next_view;
  /* verilator lint_on UNUSEDSIGNAL */
  // Port requests, registered from the next state. A new entry asks for nothing in its first
  // cycle, which keeps the admission compare out of these registers.
  trk_want_t wants_q;

  assign view = view_of(entry_q);
  assign next_view = view_of(entry_next);
  assign is_atomic = view.atomic;
  assign stash_once = view.stash_once;
  assign write_stash = view.write_stash;
  assign old_line_needed = view.old_line_needed;
  assign old_line_in = view.old_line_in;
  assign settled = view.settled;
  assign slot_quiet = !entry_q.rd_out && !entry_q.cancel_pending;
  assign eviction = entry_q.req.opcode inside {REQ_EVICT_CLEAN, REQ_EVICT_DIRTY, REQ_WRITE_CLEAN};
  assign early_now = entry_q.valid && entry_q.pred_wait && entry_q.miss_wait && !entry_q.early &&
      eviction;
  assign root_now = inherit_i ? inherit_root_i : entry_q.root;
  assign stale_pass = (result_i.kind == PIPE_LOOKUP) &&
      (entry_q.bi_wait || (victim_hit_i && !entry_q.first_done));
  assign stash_first = (result_i.kind == PIPE_LOOKUP) && entry_q.req.stash && !result_i.stash_drop &&
      result_i.stash_after_snoops;
  assign stash_pass = (result_i.kind == PIPE_COMPLETE) && (entry_q.stash_phase != STASH_NONE);

  // A partial write stash whose old line came from memory with a read error is dropped in place of
  // its offer pass. The tracker sends the answer pass of a decline instead, which takes the entry
  // back to I, and counts the drop itself. The entries take turns, so that at most one drop is
  // counted a cycle.
  assign late_ready = entry_q.valid && (entry_q.stash_phase == STASH_HOLD) && entry_q.stash_taken &&
      (entry_q.req.opcode == REQ_WRITE_UNIQUE_PTL) && settled && entry_q.mem_data &&
      entry_q.rd_err && !entry_q.snoop_data && !entry_q.issued && !entry_q.cancel_pending;
  assign late_drop = late_ready && stash_drop_grant_i;
  assign stash_drop_ready_o = late_ready;
  assign stash_drop_o = late_drop;

  // Decline, or a drop after the first pass. Only an entry that the first pass wrote UX for the
  // target needs the answer pass, and a write stash then writes memory as the plain write does.
  function automatic trk_entry_t stash_closed(trk_entry_t e, logic answer_pass, logic writes,
                                              logic reads);
    trk_entry_t next;
    next = e;
    next.stash_phase = answer_pass ? STASH_FINAL : STASH_NONE;
    next.stash_accept = 1'b0;
    next.comp_pass = answer_pass;
    next.snp.stash_answered = 1'b1;
    next.snp.stash_accept = 1'b0;
    if (writes) begin
      next.wr_pending = 1'b1;
    end
    if (reads && e.rd_out && !e.rd_cancelled) begin
      next.cancel_pending = 1'b1;
    end
    return next;
  endfunction

  // An atomic whose old line failed its memory read writes nothing, because no byte of the failed
  // line may reach memory and the operation has no old value to work on. The atomic unit still
  // runs, so the requester gets its result with err and the operand flits are taken.
  assign atom_lost = is_atomic && entry_q.mem_data && entry_q.rd_err && !entry_q.snoop_data;
  assign write_skip = entry_q.wr_pending && settled && !entry_q.cancel_pending &&
      ((entry_q.data_src == DATA_FROM_REQUESTER) ?
       (is_atomic ? atom_lost :
        entry_q.req_data && !entry_q.req_be_any && !entry_q.snoop_data) :
       !entry_q.snoop_data && !entry_q.link_dirty);

  always_comb begin
    // A transaction whose way turned SA sends the line to its broadcast before it frees the chain
    want_o = wants_q;
    want_o.pipe_hi = wants_q.pipe_hi || retire_want_q;
    atom_ready = is_atomic && old_line_needed && settled && old_line_in && slot_quiet &&
        !entry_q.atom_busy && !entry_q.atom_held;
    want_o.atom = atom_want_q;
    want_o.done = done_q;
    done_now = view.finished && !entry_q.retire_owed && !slot_lent_i;
  end

  // Link snoop answer by opcode, kept state and dirty data. The proxy never keeps O and never
  // forwards a clean line.
  function automatic trk_entry_t lsnp_answered(trk_entry_t e, logic with_data);
    trk_entry_t next;
    next = e;
    next.lsnp_rsp_op = RSP_SNP_RESP;
    next.lsnp_fwd_state = ST_I;
    next.lsnp_rsp = !with_data;
    next.lsnp_dat = with_data;
    next.lsnp_fwd = 1'b0;
    unique case (e.req.lsnp_op)
      SNP_SHARED_FWD: begin
        next.lsnp_fwd = with_data;
        next.lsnp_fwd_state = with_data ? ST_S : ST_I;
      end
      SNP_UNIQUE_FWD: begin
        next.lsnp_fwd = with_data;
        next.lsnp_fwd_state = with_data ? ST_M : ST_I;
        next.lsnp_rsp_op = with_data ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
        next.lsnp_rsp = 1'b1;
        next.lsnp_dat = 1'b0;
      end
      SNP_UNIQUE_FWD_CLEAN: begin
        next.lsnp_fwd = with_data;
        next.lsnp_fwd_state = with_data ? ST_E : ST_I;
      end
      SNP_STASH_SHARED, SNP_STASH_UNIQUE: begin
        next.lsnp_rsp_op = RSP_STASH_DECLINE;
        next.lsnp_rsp = 1'b1;
        next.lsnp_dat = 1'b0;
      end
      default: begin
      end
    endcase
    return next;
  endfunction

  assign passable_o = entry_q.valid && !entry_q.req.link_snoop &&
      (entry_q.link_first && !entry_q.issued || view.local_over);
  assign dirty_open_o = entry_q.valid && entry_q.req.remote && !entry_q.req.link_snoop &&
      entry_q.first_done && !entry_q.link_given &&
      (entry_q.wr_pending &&
       (entry_q.snoop_data || entry_q.link_dirty || entry_q.req_data && entry_q.req_be_any) ||
       (entry_q.link_op inside {REQ_EVICT_DIRTY, REQ_WRITE_CLEAN}) &&
       (entry_q.link_send || entry_q.link_resend || entry_q.link_out || entry_q.link_retried));
  assign lend_o = entry_q.lsnp_lend &&
      (entry_q.lsnp_dat || entry_q.lsnp_fwd || entry_q.link_dat_busy);
  // A local owner's newer data also makes the passed line stale, so it is counted as given either way
  assign give_o = view.lsnp_decide && lsnp_passed_dirty_i;

  // Collected dirty data left with the socket eviction, so only the requester's own bytes may
  // reach the remote home: the slot's byte enables are cleared as the forward leaves
  assign fwd_clear_o = view.fwd_ready;

  // ==========================================================================
  // NEXT STATE
  // ==========================================================================

  // A new entry is built apart from the running one, so the admission compare reaches only the
  // allocation fields
  always_comb begin
    entry_alloc = '0;
    entry_alloc.valid = 1'b1;
    entry_alloc.req = alloc_req_i;
    entry_alloc.tail = !alloc_req_i.link_snoop;
    entry_alloc.pred_wait = alloc_chain_i;
    entry_alloc.pred = alloc_pred_i;
    entry_alloc.root = alloc_root_i;
    entry_alloc.bi_wait = alloc_bi_wait_i;
    entry_alloc.sweep_hold = alloc_sweep_hold_i;
    entry_alloc.lookup_hi = alloc_victim_i;

    // The pipe may have taken the lookup in the admission cycle. If it did not, the entry is
    // flushed in the next cycle.
    entry_alloc.issued = !alloc_chain_i && !alloc_bi_wait_i && !alloc_sweep_hold_i && !alloc_held_i;

    // A link snoop of a local line is answered I with no lookup
    entry_alloc.remote_slot = alloc_remote_slot_i;
    if (alloc_req_i.link_snoop && alloc_local_i) begin
      entry_alloc.first_done = 1'b1;
      entry_alloc.final_seen = 1'b1;
      entry_alloc.lsnp_owed = 1'b1;
      entry_alloc.lsnp_kept = ST_I;
    end
  end

  always_comb begin
    entry_next = entry_q;
    data_drop = 1'b0;

    if (entry_q.valid) begin

      // Line ordering
      if (lost_tail_i) begin
        entry_next.tail = 1'b0;
      end
      if (regain_tail_i) begin
        entry_next.tail = 1'b1;
      end
      if (pred_free_valid_i && entry_q.pred_wait && pred_free_slot_i == entry_q.pred) begin
        if (pred_free_mid_i) begin
          entry_next.pred = pred_free_pred_i;
        end else begin
          entry_next.pred_wait = 1'b0;
          entry_next.sweep_hold = pred_free_flagged_i && !sweep_passed_i;
        end
      end

      // Chain head
      // Every result of the head says whether it still waits after a miss. The flag is read from
      // its register only, so an answer is decided before any later pass of the head can allocate.
      entry_next.root = root_now;
      if (inherit_i) begin
        entry_next.miss_wait = inherit_miss_wait_i;
      end
      for (int p = 0; p < NumPipes; p++) begin
        if (root_result_valid_i[p] && (root_result_slot_i[p] == root_now)) begin
          entry_next.miss_wait = root_result_miss_i[p];
        end
      end
      if (head_free_i && (head_free_slot_i == root_now)) begin
        entry_next.root = head_next_slot_i;
        entry_next.miss_wait = 1'b0;
      end

      // Early answer behind a waiting miss
      if (early_now) begin
        entry_next.early = 1'b1;
        entry_next.final_seen = 1'b1;
        entry_next.data_src = DATA_NONE;
        entry_next.rsp_op = RSP_COMP;
        entry_next.grant = ST_I;
        entry_next.rsp_err = 1'b0;
        entry_next.rsp_pending = 1'b1;
      end

      // Sweep hold
      // Every pass of the set renews the flag, so a flag only stands while the sweep still has
      // the way pending and will come back to the set. Once the sweep has finished, nothing holds.
      if (sweep_passed_i) begin
        entry_next.sweep_hold = 1'b0;
        entry_next.sweep_flag = sweep_flag_i;
      end
      if (!sweep_busy_i) begin
        entry_next.sweep_hold = 1'b0;
        entry_next.sweep_flag = 1'b0;
      end
      if (bi_release_i) begin
        entry_next.bi_wait = 1'b0;
      end
      if (bi_release_any_i || replay_tick_i) begin
        entry_next.replay_wait = 1'b0;
      end

      // Victim compare hit before the first pass
      if (victim_hit_i && !entry_q.first_done) begin
        entry_next.bi_wait = 1'b1;
        entry_next.lookup_hi = 1'b1;
        data_drop = 1'b1;
        if (entry_q.rd_out && !entry_q.rd_cancelled) begin
          entry_next.cancel_pending = 1'b1;
        end
      end

      // Pipe issue and results
      if (issue_i) begin
        entry_next.issued = 1'b1;
        entry_next.comp_pass = 1'b0;
        entry_next.retiring = view.finished && entry_q.retire_owed;
      end
      if (flush_i) begin
        entry_next.issued = 1'b0;
      end
      if (result_valid_i) begin
        entry_next.issued = 1'b0;
        if (result_i.replay != REPLAY_NONE) begin
          entry_next.replay_wait = (result_i.replay != REPLAY_HIT_VICTIMIZED);
          entry_next.retiring = 1'b0;
          if (result_i.kind == PIPE_COMPLETE) begin
            entry_next.comp_pass = 1'b1;
          end else begin
            entry_next.lookup_hi = 1'b1;
          end
        end else if (result_i.wait_backinv) begin
          // The pipe moved the line to a back-invalidation at this P4, so its release is still to
          // come even when no victim query named the line.
          entry_next.bi_wait = 1'b1;
          entry_next.lookup_hi = 1'b1;
          data_drop = 1'b1;
          if (entry_q.rd_out && !entry_q.rd_cancelled) begin
            entry_next.cancel_pending = 1'b1;
          end
        end else if (stale_pass) begin
          // A lookup that was already in the pipe when its line was victimized reads the set after
          // the victim left and comes back as a plain miss. It is dropped and looked up again after
          // the release, and its snoops, if any, are still waited for. A first pass never offers,
          // so a stash has sent nothing yet.
          entry_next.lookup_hi = 1'b1;
          entry_next.snp_wait = entry_q.snp_wait || result_i.snoop_sent;
        end else if (result_i.link_req) begin
          // Link first. The pass decided nothing, so only the hit way is kept busy. Data of an
          // earlier answer is dropped, and its grant gets the link CompAck at once.
          entry_next.way = result_i.way;
          entry_next.holds_way = result_i.hit;
          entry_next.link_first = 1'b1;
          entry_next.link_answered = 1'b0;
          entry_next.link_send = 1'b1;
          entry_next.link_op = result_i.link_op;
          entry_next.mem_data = 1'b0;
          entry_next.rd_err = 1'b0;
          entry_next.link_ack_pending = entry_q.link_ack_need;
          entry_next.link_ack_need = 1'b0;
        end else if (result_i.kind == PIPE_BI_RETIRE) begin
          entry_next.retire_owed = 1'b0;
          entry_next.retiring = 1'b0;
        end else if (stash_pass) begin
          // Offer and answer passes change only the stash. An offer pass that drops the stash has
          // already updated the entry as for a decline.
          unique case (entry_q.stash_phase)
            STASH_HOLD: begin
              if (result_i.stash_offer) begin
                entry_next.stash_phase = STASH_OFFER;
              end else begin
                entry_next = stash_closed(entry_next, 1'b0, write_stash, stash_once);
              end
            end
            STASH_FINAL: begin
              entry_next.stash_phase = STASH_NONE;
            end
            default: begin
            end
          endcase
        end else begin
          entry_next.snp_wait = entry_q.snp_wait || result_i.snoop_sent;
          entry_next.ack_need = entry_q.ack_need || result_i.need_comp_ack;
          entry_next.rsp_err = entry_q.rsp_err || result_i.rsp_err;
          entry_next.wr_pending = entry_q.wr_pending || result_i.write_memory;
          entry_next.socket_evict = entry_q.socket_evict || result_i.socket_evict;
          if (result_i.cancel_spec && entry_q.rd_out && !entry_q.rd_cancelled &&
              !(stash_first && (stash_once || entry_q.req.opcode == REQ_WRITE_UNIQUE_PTL))) begin
            entry_next.cancel_pending = 1'b1;
          end

          // The first pass fixes the answer to the requester. A completion pass only updates the
          // entry, apart from a forward that did not happen.
          if (result_i.kind == PIPE_LOOKUP) begin
            entry_next.first_done = 1'b1;
            entry_next.link_answered = 1'b0;
            // The link CompAck follows the local one, or leaves now when none follows
            if (entry_q.link_ack_need) begin
              entry_next.link_ack_need = 1'b0;
              entry_next.link_ack_owed = result_i.need_comp_ack;
              entry_next.link_ack_pending = !result_i.need_comp_ack;
            end
            // A line granted M that no local holder takes, as after a failed StoreExcl, is dirty,
            // so the socket eviction sends it back as EvictDirty.
            if (result_i.socket_evict && entry_q.link_answered && (entry_q.link_grant == ST_M)) begin
              entry_next.link_dirty = 1'b1;
              entry_next.wr_pending = 1'b1;
            end
            entry_next.way = result_i.way;
            entry_next.holds_way = result_i.hit;
            entry_next.data_src = result_i.data_src;
            entry_next.rsp_op = result_i.rsp_op;
            entry_next.grant = result_i.grant;
            // A partial write stash gathers the old line under the writer's bytes
            entry_next.strobed = result_i.strobed_write &&
                !(stash_first && entry_q.req.opcode == REQ_WRITE_UNIQUE_PTL) ||
                (result_i.data_src != DATA_FROM_REQUESTER);
            if (stash_first) begin
              entry_next.stash_taken = 1'b1;
              entry_next.stash_phase = STASH_HOLD;
              entry_next.stash_grant = result_i.stash_grant;
            end

            // A dropped StashOnce needs no line
            if (stash_once && !stash_first && entry_q.rd_out &&
                !entry_q.rd_cancelled) begin
              entry_next.cancel_pending = 1'b1;
            end
          end

          // The first pass of a stash fixes the answer to the requester, and its offer always
          // follows from a completion pass
          if (stash_first || (result_i.kind == PIPE_LOOKUP && result_i.need_comp_pass)) begin
            entry_next.comp_pass = 1'b1;
          end
          if (stash_first || !(result_i.kind == PIPE_LOOKUP && result_i.need_comp_pass)) begin
            entry_next.final_seen = 1'b1;
            if (entry_next.data_src == DATA_FORWARD && result_i.kind == PIPE_COMPLETE &&
                !entry_q.snp.forwarded) begin
              entry_next.data_src = DATA_HOME_AFTER_SNOOP;
            end
            entry_next.rsp_pending = (entry_next.data_src == DATA_NONE) ||
                (entry_next.data_src == DATA_FROM_REQUESTER);
            entry_next.dat_pending = !is_atomic && ((entry_next.data_src == DATA_MEMORY) ||
                (entry_next.data_src == DATA_HOME_AFTER_SNOOP));
          end

          // A forwarded request takes its answers from the remote home. Only dirty data of the
          // local holders is written back first.
          if (!entry_q.req.link_snoop && (entry_q.fwd_owed || result_i.link_forward)) begin
            entry_next.fwd_owed = 1'b1;
            entry_next.rsp_pending = 1'b0;
            entry_next.dat_pending = 1'b0;
            entry_next.data_src = DATA_NONE;
            entry_next.wr_pending = entry_q.wr_pending;
          end

          // A link snoop answers the remote home only, and its dirty data goes with the answer
          if (entry_q.req.link_snoop) begin
            entry_next.rsp_pending = 1'b0;
            entry_next.dat_pending = 1'b0;
            entry_next.ack_need = 1'b0;
            entry_next.wr_pending = 1'b0;
            entry_next.socket_evict = 1'b0;
            if (result_i.lsnp_answer) begin
              entry_next.lsnp_owed = 1'b1;
              entry_next.lsnp_kept = result_i.lsnp_kept;
            end
          end
        end
      end

      // Snoop summary and CompAck
      if (snp_done_i) begin
        entry_next.snp_wait = 1'b0;
        if (snp_summary_i.stash_answered && (entry_q.stash_phase == STASH_OFFER)) begin
          // The answer to the offer. The summary of the snoops before it stays for the final pass.
          entry_next.stash_txn = snp_stash_txn_i;
          if (snp_summary_i.stash_accept) begin
            entry_next.stash_phase = STASH_DATA;
            entry_next.stash_accept = 1'b1;
            entry_next.snp.stash_answered = 1'b1;
            entry_next.snp.stash_accept = 1'b1;
            if (write_stash) begin
              entry_next.wr_pending = entry_q.snoop_data;
              entry_next.strobed = entry_next.strobed || entry_q.snoop_data;
            end
          end else begin
            entry_next = stash_closed(entry_next, entry_q.stash_grant != ST_S, write_stash,
                                      stash_once);
          end
        end else begin
          entry_next.snp = snp_summary_i;
          if (snp_summary_i.data_to_home) begin
            entry_next.snoop_data = 1'b1;
            entry_next.wr_pending = 1'b1;
          end
          // A forwarding snoop answered without a forward leaves the data to the home.
          if (entry_next.final_seen && entry_next.data_src == DATA_FORWARD && !snp_summary_i.forwarded) begin
            entry_next.data_src = DATA_HOME_AFTER_SNOOP;
            entry_next.dat_pending = !is_atomic;
          end
        end
      end

      // A stash target may send its CompAck from its accept on
      if (comp_ack_i) begin
        entry_next.ack_seen = 1'b1;
        if (entry_q.link_ack_owed) begin
          entry_next.link_ack_owed = 1'b0;
          entry_next.link_ack_pending = 1'b1;
        end
      end

      // An entry already chosen for release keeps its choice, and the SA entry waits for a lookup
      if (sa_flag_i && entry_q.first_done && entry_q.holds_way && !done_q && !release_grant_i) begin
        entry_next.retire_owed = 1'b1;
      end

      // Data in
      if (dat_arrival_i) begin
        if (dat_arrival_info_i.opcode == DAT_SNP_RESP_DATA) begin
          entry_next.snoop_data = 1'b1;
          entry_next.wr_pending = !entry_q.req.link_snoop;
          if (entry_q.rd_out && !entry_q.rd_cancelled) begin
            entry_next.cancel_pending = 1'b1;
          end
        end else if (dat_arrival_info_i.last) begin
          entry_next.req_data = 1'b1;
          entry_next.req_be_any = dat_arrival_info_i.be_any;
        end
      end

      // Memory reads
      // A line victimized in the cycle its speculative read leaves still gets that read cancelled
      if (spec_issue_i) begin
        entry_next.rd_out = 1'b1;
        entry_next.cancel_pending = entry_next.cancel_pending || victim_hit_i;
      end
      if (rd_issue_i) begin
        entry_next.rd_out = 1'b1;
        entry_next.rd_cancelled = 1'b0;
      end
      if (cancel_issue_i) begin
        entry_next.cancel_pending = 1'b0;
        entry_next.rd_cancelled = 1'b1;
      end
      if (rd_done_i) begin
        entry_next.rd_out = 1'b0;
        entry_next.rd_cancelled = 1'b0;
        entry_next.cancel_pending = 1'b0;
        if (!rd_dropped_i && !entry_q.rd_cancelled && !entry_q.cancel_pending) begin
          entry_next.mem_data = 1'b1;
          entry_next.rd_err = rd_err_i;
        end
      end

      // Dropped read data takes its error with it, also when the read returns in the cycle of the
      // drop. The lookup after the back-invalidation then reads the line again.
      if (data_drop) begin
        entry_next.mem_data = 1'b0;
        entry_next.rd_err = 1'b0;
        if (entry_q.link_answered) begin
          entry_next.link_answered = 1'b0;
          entry_next.link_ack_pending = entry_q.link_ack_need;
          entry_next.link_ack_need = 1'b0;
        end
      end

      // The partial write goes to memory with its byte strobes, as a plain one with no dirty copy
      if (late_drop) begin
        entry_next = stash_closed(entry_next, 1'b1, 1'b1, 1'b0);
        entry_next.strobed = 1'b1;
      end

      // Memory writes
      if (write_skip) begin
        entry_next.wr_pending = 1'b0;
      end
      if (wr_issue_i) begin
        entry_next.wr_pending = 1'b0;
        entry_next.wr_out = 1'b1;
      end
      if (wr_done_i) begin
        entry_next.wr_out = 1'b0;
      end

      // Link requests
      // A write-back is chosen a cycle before it is offered, so the port reads its opcode from
      // the entry.
      if (view.wb_dirty || view.wb_clean) begin
        entry_next.link_send = 1'b1;
        entry_next.link_op = !view.wb_dirty ? REQ_EVICT_CLEAN :
            entry_q.socket_evict ? REQ_EVICT_DIRTY : REQ_WRITE_CLEAN;
        entry_next.wr_pending = 1'b0;
        entry_next.socket_evict = 1'b0;
      end
      if (view.fwd_ready && fwd_clear_gnt_i) begin
        entry_next.link_send = 1'b1;
        entry_next.link_op = entry_q.req.opcode;
        entry_next.fwd_owed = 1'b0;
        entry_next.fwd_open = 1'b1;
      end
      if (link_issue_i) begin
        entry_next.link_send = 1'b0;
        entry_next.link_resend = 1'b0;
        entry_next.link_out = 1'b1;
      end
      if (link_retry_i) begin
        entry_next.link_out = 1'b0;
        entry_next.link_retried = 1'b1;
      end
      if (link_grant_i) begin
        entry_next.link_retried = 1'b0;
        entry_next.link_resend = 1'b1;
      end
      if (answer_issue_i) begin
        entry_next.link_ack_pending = 1'b0;
        entry_next.lsnp_rsp = 1'b0;
      end

      // Link snoop answer. Dirty data in the own slot came from a local snoop and replaces the
      // line of a passed write-back.
      if (view.lsnp_decide) begin
        entry_next = lsnp_answered(entry_next, entry_q.snoop_data || lsnp_passed_dirty_i);
        entry_next.lsnp_owed = 1'b0;
        entry_next.lsnp_lend = !entry_q.snoop_data && lsnp_passed_dirty_i;
        entry_next.lsnp_data_slot = lsnp_passed_slot_i;
      end
      if (lsnp_given_i) begin
        entry_next.link_given = 1'b1;
      end
      if (lsnp_drop_way_i && !entry_q.first_done && (entry_q.link_first || entry_q.link_answered))
          begin
        entry_next.holds_way = 1'b0;
      end

      // Link answers
      // The data buffer has written the link data into the slot, where it stands for memory data
      if (link_data_i) begin
        if (!link_data_info_i.last) begin
          entry_next.link_data_err = link_data_info_i.err;
        end else if (entry_q.fwd_open) begin
          // DAT_ATOMIC_RESULT of a forwarded atomic, passed back from the slot
          entry_next.link_out = 1'b0;
          entry_next.fwd_open = 1'b0;
          entry_next.link_data_err = 1'b0;
          entry_next.atom_done = 1'b1;
          entry_next.dat_pending = 1'b1;
          entry_next.grant = ST_I;
          entry_next.rsp_err = entry_q.rsp_err || entry_q.link_data_err || link_data_info_i.err;
        end else begin
          entry_next.link_out = 1'b0;
          entry_next.link_first = 1'b0;
          entry_next.link_answered = 1'b1;
          entry_next.link_grant = link_data_info_i.state;
          entry_next.link_ack_need = (entry_q.link_op != REQ_READ_ONCE);
          entry_next.remote_slot = link_data_info_i.remote_slot;
          entry_next.link_data_err = 1'b0;
          entry_next.mem_data = 1'b1;
          entry_next.rd_err = entry_q.link_data_err || link_data_info_i.err;
        end
      end
      if (link_rsp_i) begin
        entry_next.link_out = 1'b0;
        entry_next.remote_slot = link_rsp_remote_i;
        if (entry_q.fwd_open) begin
          // Answers of a forwarded request go to the requester as they come
          entry_next.rsp_op = link_rsp_op_i;
          entry_next.grant = ST_I;
          entry_next.rsp_err = entry_q.rsp_err || link_rsp_err_i;
          entry_next.rsp_pending = 1'b1;
          if (link_rsp_op_i == RSP_COMP_DBID) begin
            entry_next.fwd_data = 1'b1;
            entry_next.link_out = is_atomic;
          end else begin
            entry_next.fwd_open = 1'b0;
          end
        end else if (entry_q.link_first) begin
          entry_next.link_first = 1'b0;
          if ((link_rsp_op_i == RSP_COMP) && !link_rsp_err_i &&
              (entry_q.link_op == REQ_UPGRADE)) begin
            entry_next.link_answered = 1'b1;
            entry_next.link_grant = link_rsp_state_i;
            entry_next.link_ack_need = 1'b1;
          end else begin
            // An error answer ends the transaction with nothing changed
            entry_next.first_done = 1'b1;
            entry_next.final_seen = 1'b1;
            entry_next.data_src = DATA_NONE;
            entry_next.rsp_op = RSP_COMP;
            entry_next.grant = ST_I;
            entry_next.rsp_err = 1'b1;
            entry_next.rsp_pending = 1'b1;
          end
        end else if (link_rsp_op_i == RSP_COMP_DBID) begin
          entry_next.wb_data = 1'b1;
        end
      end

      // Data and responses to the requester
      if (dat_issue_i) begin
        entry_next.dat_busy = 1'b1;
        if (view.local_data) begin
          entry_next.dat_pending = 1'b0;
          if (entry_q.stash_phase == STASH_DATA) begin
            entry_next.stash_phase = STASH_ACK;
          end
        end else begin
          entry_next.link_dat_busy = 1'b1;
          if (entry_q.wb_data) begin
            entry_next.wb_data = 1'b0;
          end else if (entry_q.fwd_data) begin
            entry_next.fwd_data = 1'b0;
            entry_next.fwd_dat_busy = 1'b1;
          end else if (entry_q.lsnp_fwd) begin
            entry_next.lsnp_fwd = 1'b0;
            entry_next.lsnp_fwd_busy = 1'b1;
          end else begin
            entry_next.lsnp_dat = 1'b0;
          end
        end
      end

      // The target has its line. Only a StashOnceShared on a hit adds it in an answer pass.
      if (entry_next.stash_phase == STASH_ACK && entry_next.ack_seen) begin
        entry_next.stash_phase = (entry_q.stash_grant != ST_S) ? STASH_NONE : STASH_FINAL;
        entry_next.comp_pass = (entry_q.stash_grant == ST_S);
        entry_next.ack_seen = 1'b0;
      end
      if (dat_sent_i) begin
        entry_next.dat_busy = 1'b0;
        entry_next.link_dat_busy = 1'b0;
        entry_next.lsnp_fwd_busy = 1'b0;
        entry_next.fwd_dat_busy = 1'b0;
        // A forwarded write is over once its data has left
        if (entry_q.fwd_dat_busy && !is_atomic) begin
          entry_next.fwd_open = 1'b0;
        end
      end
      if (rsp_issue_i) begin
        entry_next.rsp_pending = 1'b0;
        entry_next.dbid_sent = (entry_q.rsp_op == RSP_COMP_DBID);
      end

      // Atomics
      // The atomic unit reports twice on one port: first the old value saved, then the new flit
      // written to the slot.
      if (atom_issue_i) begin
        entry_next.atom_busy = 1'b1;
      end
      if (atom_done_i && !entry_q.atom_held) begin
        entry_next.atom_held = 1'b1;
      end
      if (atom_done_i && entry_q.atom_held) begin
        entry_next.atom_busy = 1'b0;
        entry_next.atom_done = 1'b1;
        entry_next.dat_pending = 1'b1;
      end

      if (release_i) begin
        entry_next = '0;
      end
    end
  end

  assign entry_d = alloc_i ? entry_alloc : entry_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      wants_q <= '0;
      done_q <= 1'b0;
      atom_want_q <= 1'b0;
      retire_want_q <= 1'b0;
    end else begin
      entry_q <= entry_d;
      wants_q <= alloc_i ? '0 : next_view.wants;
      done_q <= done_now && !release_i && !release_grant_i;
      atom_want_q <= atom_ready && !atom_issue_i && !alloc_i && !release_i;
      retire_want_q <= view.finished && entry_q.retire_owed && !entry_q.replay_wait && !issue_i &&
          !alloc_i && !release_i;
    end
  end

  assign entry_o = entry_q;

  // Result and arrival fields that other units act on
  logic unused_fields;

  assign unused_fields = ^{result_i.slot, result_i.prior_state, result_i.snoop_requester,
                           result_i.tag_lost_set, dat_arrival_info_i.slot, dat_arrival_info_i.src,
                           dat_arrival_info_i.flit_idx, dat_arrival_info_i.state,
                           dat_arrival_info_i.fwd_state, dat_arrival_info_i.err,
                           result_i.link_forward, result_i.lsnp_answer, result_i.lsnp_kept,
                           dat_arrival_info_i.remote_slot, link_data_info_i.slot,
                           link_data_info_i.opcode, link_data_info_i.src,
                           link_data_info_i.flit_idx, link_data_info_i.fwd_state,
                           link_data_info_i.be_any};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !entry_q.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> done_now);
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_grant_i |-> done_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
    alloc_i
  ) |-> wants_q == view.wants);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sweep_busy_i |=> !entry_q.sweep_hold);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> !entry_q.rd_out && !entry_q.wr_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !entry_q.issued);
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> entry_q.issued);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue_i |-> !entry_q.rd_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spec_issue_i |-> entry_q.valid && !entry_q.rd_out && !entry_q.first_done);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_issue_i |-> !entry_q.wr_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_done_i |-> entry_q.rd_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_i |-> entry_q.wr_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) atom_issue_i |-> !entry_q.atom_busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) atom_done_i |-> entry_q.atom_busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_issue_i && is_atomic && !entry_q.req.remote && entry_q.rsp_op == RSP_COMP_DBID |->
      entry_q.atom_held);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_issue_i && is_atomic |-> !atom_lost);
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_drop |=> !entry_q.mem_data);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q.valid && entry_q.first_done |-> !entry_q.pred_wait && !entry_q.bi_wait);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q.valid && entry_q.holds_way |-> entry_q.first_done || entry_q.link_first ||
      entry_q.link_answered);

  // Link
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_issue_i |-> entry_q.link_send || entry_q.link_resend);
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_retry_i |-> entry_q.link_out);
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_grant_i |-> entry_q.link_retried);
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_issue_i |->
      entry_q.link_ack_pending || entry_q.lsnp_rsp);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q.valid && !entry_q.req.remote |-> !view.link_busy && !entry_q.link_first &&
      !entry_q.socket_evict);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_issue_i || spec_issue_i || wr_issue_i) |-> !entry_q.req.remote);

  // A line granted M and left with no local holder never leaves by EvictClean
  a_granted_dirty_evict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q.valid && entry_q.link_dirty |-> !view.wb_clean &&
      !((entry_q.link_send || entry_q.link_resend) && (entry_q.link_op == REQ_EVICT_CLEAN)));

  // Early answer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      early_now |-> !entry_q.first_done && !entry_q.issued && !entry_q.rsp_pending &&
      !entry_q.rd_out && !entry_q.wr_pending && !entry_q.dbid_sent);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !entry_q.early);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q.valid && entry_q.early |-> eviction && !entry_q.wr_pending && !entry_q.wr_out &&
      !entry_q.rd_out && !entry_q.dat_pending && !entry_q.comp_pass);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_free_valid_i && pred_free_mid_i && entry_q.pred_wait && (pred_free_slot_i == entry_q.pred)
      |-> pred_free_pred_i != entry_q.pred);

  // Clean completion
  // A remote line's collected data goes to the remote home as a link write-back instead
  a_clean_comp_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_issue_i && view.clean |-> !(entry_q.wr_pending && entry_q.snoop_data) &&
      !entry_q.wr_out && !view.link_busy);

`ifndef SYNTHESIS
  logic written_q;  // both W beats of a write accepted

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else if (alloc_i || release_i) begin
      written_q <= 1'b0;
    end else if (wr_done_i) begin
      written_q <= 1'b1;
    end
  end

  a_clean_comp_after_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_issue_i && view.clean && entry_q.snoop_data && !entry_q.req.remote |-> written_q);
`endif

  // Stash
`ifndef SYNTHESIS
  logic declined_write;
  logic nothing_to_write;
  logic wrote_q;
  logic offered_q;  // a pass of this entry made an offer

  assign declined_write = write_stash && !entry_q.stash_accept;
  assign nothing_to_write = entry_q.req_data && !entry_q.req_be_any && !entry_q.snoop_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrote_q <= 1'b0;
    end else if (alloc_i || release_i) begin
      wrote_q <= 1'b0;
    end else if (wr_issue_i) begin
      wrote_q <= 1'b1;
    end
  end

  // Every result counts, a stale one too, because the pipe sends the offer at P4 whatever the
  // tracker then does with the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else if (alloc_i || release_i) begin
      offered_q <= 1'b0;
    end else if (result_valid_i && result_i.stash_offer) begin
      offered_q <= 1'b1;
    end
  end

  a_stash_no_first_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && (result_i.kind == PIPE_LOOKUP) |-> !result_i.stash_offer);
  a_stash_stale_no_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && stale_pass |-> !result_i.stash_offer);
  a_stash_offer_from_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && result_i.stash_offer |-> stash_pass && (entry_q.stash_phase == STASH_HOLD));
  a_stash_one_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && result_i.stash_offer |-> !offered_q);
  // Link data of a stash that the first pass dropped (a remote line) is the plain request's own
  a_stash_data_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_issue_i && entry_q.req.stash && view.local_data |->
      entry_q.stash_phase == STASH_DATA && entry_q.stash_accept);
  a_stash_link_data_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_issue_i && entry_q.req.stash && !view.local_data |-> !entry_q.stash_taken);
  a_stash_final_after_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q.valid && entry_next.stash_phase == STASH_FINAL && entry_q.stash_phase != STASH_FINAL
      |-> entry_next.snp.stash_answered &&
      (!entry_next.stash_accept ||
       (entry_q.stash_phase >= STASH_DATA && (entry_q.ack_seen || comp_ack_i))));
  a_stash_answer_pass_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q.valid && entry_next.stash_phase == STASH_FINAL && entry_q.stash_phase != STASH_FINAL
      |-> entry_next.stash_accept == (entry_q.stash_grant == ST_S));
  a_stash_final_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && entry_q.stash_phase == STASH_FINAL |->
      entry_q.snp.stash_answered && entry_q.snp.stash_accept == entry_q.stash_accept);
  a_stash_accepted_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_issue_i && write_stash && entry_q.stash_accept |-> entry_q.snoop_data && !entry_q.dbid_sent);
  a_stash_dbid_after_snoop_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_issue_i && write_stash && entry_q.snoop_data |-> entry_q.snp.stash_answered &&
      (!entry_q.stash_accept || !entry_q.wr_pending && !entry_q.wr_out));
  a_stash_declined_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i && declined_write |-> wrote_q || nothing_to_write);
  a_stash_ptl_dbid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_issue_i && entry_q.stash_taken && entry_q.rsp_op == RSP_COMP_DBID &&
      entry_q.req.opcode == REQ_WRITE_UNIQUE_PTL |-> old_line_in || entry_q.strobed);
`endif

endmodule
