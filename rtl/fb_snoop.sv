// Multicast snoop generation, forwarding snoops and response counting.
module fb_snoop
  import fb_pkg::*;
#(
  parameter type snp_flit_t = fb_snp_flit_t,
  parameter type rsp_flit_t = fb_rsp_flit_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic init_done_i,  // SF initialized, credits may be returned
  input  agent_mask_t agent_snoopable_i,

  // Jobs from pipe 0, pipe 1 and the back-invalidation unit, always accepted
  input  logic [2:0] job_valid_i,
  input  snoop_job_t [2:0] job_i,

  // SNP channel
  output logic snp_valid_o,
  output snp_flit_t snp_flit_o,
  input  logic snp_credit_i,

  // RSP in channel
  input  logic rsp_valid_i,
  input  rsp_flit_t rsp_flit_i,
  output logic rsp_credit_o,

  // Snoop responses that came with data
  input  logic dat_arrival_valid_i,
  input  dat_arrival_t dat_arrival_i,

  output logic done_valid_o,
  output slot_t done_slot_o,
  output snp_summary_t done_summary_o,
  output txn_t done_stash_txn_o,  // with an accepted offer: the target's id for its grant
  output logic comp_ack_valid_o,
  output slot_t comp_ack_slot_o,
  output agent_t comp_ack_src_o,
  output logic [NumSlots-1:0] dat_expect_o,  // slots with a snoop response outstanding

  output err_event_t err_o,
  output perf_vec_t perf_o
);

  localparam int unsigned NumSources = 3;
  localparam int unsigned QueueDepth = NumSlots;  // every slot may have a job waiting
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned OutstandingW = AgentW + 1;
  localparam int unsigned RspCreditW = $clog2(RspInCredits + 1);

  localparam int unsigned SlotIndexW = $clog2(NumSlots);

  typedef logic [NumSlots-1:0] slot_mask_t;
  typedef logic [SlotIndexW-1:0] slot_index_t;
  typedef logic [OutstandingW-1:0] outstanding_t;

  function automatic logic is_forwarding(snp_op_e opcode);
    return opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN};
  endfunction

  function automatic logic is_stash(snp_op_e opcode);
    return opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE};
  endfunction

  // Opcode for a target of a forwarding job that is not its owner
  function automatic snp_op_e plain_opcode(snp_op_e opcode);
    case (opcode)
      SNP_SHARED_FWD: return SNP_SHARED;
      SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN: return SNP_UNIQUE;
      default: return opcode;
    endcase
  endfunction

  function automatic logic [QueueW-1:0] queue_wrap(logic [QueueW:0] index);
    if (index >= (QueueW + 1)'(QueueDepth)) begin
      return QueueW'(index - (QueueW + 1)'(QueueDepth));
    end
    return QueueW'(index);
  endfunction

  function automatic slot_mask_t slot_decode(logic valid, slot_t slot);
    slot_mask_t mask;
    mask = '0;
    for (int s = 0; s < NumSlots; s++) begin
      mask[s] = valid && (slot == slot_t'(s));
    end
    return mask;
  endfunction

  // ==========================================================================
  // JOB QUEUE
  // ==========================================================================

  snoop_job_t [QueueDepth-1:0] queue_q;  // flops, written up to three at a time
  logic [QueueW-1:0] queue_head_q;
  logic [QueueW-1:0] queue_tail_q;
  logic [QueueCountW-1:0] queue_count_q;

  logic active_valid_q;
  logic active_free;
  logic active_finish;
  logic queue_pop;
  logic [NumSources-1:0] job_bypass;
  logic [NumSources-1:0] job_push;
  logic [NumSources-1:0][1:0] push_rank;
  logic [QueueCountW-1:0] push_count;

  assign active_free = !active_valid_q || active_finish;
  assign queue_pop   = active_free && (queue_count_q != '0);

  // An idle sender takes the first arriving job at once, to keep the snoop path at one cycle
  always_comb begin
    job_bypass = '0;
    if (active_free && (queue_count_q == '0)) begin
      for (int k = NumSources - 1; k >= 0; k--) begin
        if (job_valid_i[k]) begin
          job_bypass = NumSources'(1) << k;
        end
      end
    end
  end

  assign job_push = job_valid_i & ~job_bypass;

  always_comb begin
    push_rank[0] = 2'd0;
    push_rank[1] = 2'(job_push[0]);
    push_rank[2] = 2'(job_push[0]) + 2'(job_push[1]);
    push_count   = QueueCountW'(push_rank[2]) + QueueCountW'(job_push[2]);
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumSources; k++) begin
      if (job_push[k]) begin
        queue_q[queue_wrap({1'b0, queue_tail_q}+(QueueW+1)'(push_rank[k]))] <= job_i[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_pop) begin
        queue_head_q <= queue_wrap({1'b0, queue_head_q} + 1'b1);
      end
      queue_tail_q  <= queue_wrap({1'b0, queue_tail_q} + (QueueW + 1)'(push_count));
      queue_count_q <= queue_count_q + push_count - QueueCountW'(queue_pop);
    end
  end

  // ==========================================================================
  // ACTIVE JOB
  // ==========================================================================

  snoop_job_t active_job_q;
  logic active_stash_q;  // the active job is a stash offer, decoded as it is loaded
  logic active_fresh_q;
  agent_mask_t active_remaining_q;
  snoop_job_t next_job;

  // Explicit head mux, so that no read can pass the end of the queue
  always_comb begin
    next_job = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (queue_head_q == QueueW'(i)) begin
        next_job = queue_q[i];
      end
    end
    if (!queue_pop) begin
      for (int k = NumSources - 1; k >= 0; k--) begin
        if (job_bypass[k]) begin
          next_job = job_i[k];
        end
      end
    end
  end

  // Target expansion
  agent_mask_t sharer_expand;
  agent_mask_t job_targets;
  agent_mask_t targets;
  agent_mask_t first_target;
  agent_mask_t remaining;
  agent_t first_agent;
  logic has_target;
  logic send;
  logic [CreditW-1:0] snp_credit_q;

  sharer_t unused_add;
  sharer_t unused_remove;
  logic unused_named;
  logic unused_covered;
  logic unused_empty;

  fb_sharer_enc u_expand (
      .sharers_i(active_job_q.sharers),
      .agent_i  (active_job_q.owner),
      .add_o    (unused_add),
      .remove_o (unused_remove),
      .named_o  (unused_named),
      .covered_o(unused_covered),
      .empty_o  (unused_empty),
      .expand_o (sharer_expand)
  );

  // A stash offer goes to its target alone, named by the owner field
  logic active_stash;

  assign active_stash = active_stash_q;

  always_comb begin
    job_targets = '0;
    if (active_stash) begin
      job_targets[active_job_q.owner] = 1'b1;
    end else if (active_job_q.broadcast) begin
      job_targets = '1;
    end else begin
      if (active_job_q.include_sharers) begin
        job_targets = sharer_expand;
      end
      if (active_job_q.include_owner) begin
        job_targets[active_job_q.owner] = 1'b1;
      end
    end
    job_targets = job_targets & agent_snoopable_i;
    if (active_job_q.exclude_valid && !active_stash) begin
      job_targets[active_job_q.exclude] = 1'b0;
    end
  end

  assign targets = active_fresh_q ? job_targets : active_remaining_q;
  assign has_target = |targets;

  // Lowest agent first
  assign first_target = targets & (~targets + 1'b1);
  assign remaining = targets & ~first_target;

  always_comb begin
    first_agent = '0;
    for (int a = 0; a < NumAgents; a++) begin
      if (first_target[a]) begin
        first_agent = first_agent | agent_t'(a);
      end
    end
  end

  assign send = active_valid_q && has_target && (snp_credit_q != '0);
  assign active_finish = active_valid_q && (!has_target || (send && (remaining == '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_valid_q <= 1'b0;
      active_job_q <= '0;
      active_stash_q <= 1'b0;
      active_fresh_q <= 1'b0;
      active_remaining_q <= '0;
    end else begin
      if (queue_pop || (|job_bypass)) begin
        active_valid_q <= 1'b1;
        active_job_q   <= next_job;
        active_stash_q <= is_stash(next_job.opcode);
        active_fresh_q <= 1'b1;
      end else begin
        if (active_finish) begin
          active_valid_q <= 1'b0;
        end
        active_fresh_q <= 1'b0;
        if (active_valid_q) begin
          active_remaining_q <= send ? remaining : targets;
        end
      end
    end
  end

  // ==========================================================================
  // SNP CHANNEL
  // ==========================================================================

  snp_op_e send_opcode;
  logic snp_valid_q;
  snp_flit_t snp_flit_q;

  logic active_forwarding;
  logic first_is_owner;
  logic send_forwarding;

  assign active_forwarding = is_forwarding(active_job_q.opcode);
  assign first_is_owner = active_job_q.include_owner && (first_agent == active_job_q.owner);
  assign send_forwarding = active_forwarding && first_is_owner;

  always_comb begin
    send_opcode = active_job_q.opcode;
    if (active_forwarding && !first_is_owner) begin
      send_opcode = plain_opcode(active_job_q.opcode);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_credit_q <= '0;
      snp_valid_q  <= 1'b0;
      snp_flit_q   <= '0;
    end else begin
      snp_credit_q <= snp_credit_q + CreditW'(snp_credit_i) - CreditW'(send);
      snp_valid_q  <= send;
      // Only a forwarding opcode names the requester
      if (send) begin
        snp_flit_q.opcode <= send_opcode;
        snp_flit_q.tgt <= first_agent;
        snp_flit_q.slot <= active_job_q.slot;
        snp_flit_q.line <= active_job_q.line;
        snp_flit_q.fwd_agent <= send_forwarding ? active_job_q.fwd_agent : '0;
        snp_flit_q.fwd_txn_id <= send_forwarding ? active_job_q.fwd_txn_id : '0;
      end
    end
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_flit_o  = snp_flit_q;

  // ==========================================================================
  // RSP IN CREDITS AND INTAKE
  // ==========================================================================

  logic [RspCreditW-1:0] rsp_credit_held_q;  // held by the fabric
  logic [RspCreditW-1:0] rsp_credit_owed_q;  // still to be returned
  logic rsp_credit_q;
  logic rsp_credit_issue;
  logic rsp_accept;
  logic rsp_overrun;

  assign rsp_accept = rsp_valid_i && (rsp_credit_held_q != '0);
  assign rsp_overrun = rsp_valid_i && (rsp_credit_held_q == '0);
  assign rsp_credit_issue = init_done_i && (rsp_credit_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_held_q <= '0;
      rsp_credit_owed_q <= RspCreditW'(RspInCredits);
      rsp_credit_q <= 1'b0;
    end else begin
      rsp_credit_held_q <= rsp_credit_held_q + RspCreditW'(rsp_credit_q) - RspCreditW'(rsp_accept);
      rsp_credit_owed_q <= rsp_credit_owed_q - RspCreditW'(rsp_credit_issue)
                           + RspCreditW'(rsp_accept);
      rsp_credit_q <= rsp_credit_issue;
    end
  end

  assign rsp_credit_o = rsp_credit_q;

  // Registered response and data arrival
  logic rsp_in_valid_q;
  rsp_op_e rsp_in_opcode_q;
  agent_t rsp_in_src_q;
  txn_t rsp_in_txn_q;
  slot_t rsp_in_slot_q;
  line_state_e rsp_in_state_q;
  logic rsp_in_dirty_q;  // kept O or forwarded M
  logic dat_in_valid_q;
  dat_arrival_t dat_in_q;
  logic unused_remote_slot;  // set on LDAT in arrivals only, which do not come here

  assign unused_remote_slot = ^dat_in_q.remote_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_in_valid_q <= 1'b0;
      rsp_in_opcode_q <= RSP_COMP;
      rsp_in_src_q <= '0;
      rsp_in_txn_q <= '0;
      rsp_in_slot_q <= '0;
      rsp_in_state_q <= ST_I;
      rsp_in_dirty_q <= 1'b0;
      dat_in_valid_q <= 1'b0;
      dat_in_q <= '0;
    end else begin
      rsp_in_valid_q <= rsp_accept;
      if (rsp_accept) begin
        rsp_in_opcode_q <= rsp_flit_i.opcode;
        rsp_in_src_q <= rsp_flit_i.src;
        rsp_in_txn_q <= rsp_flit_i.txn_id;
        rsp_in_slot_q <= rsp_flit_i.slot;
        rsp_in_state_q <= rsp_flit_i.state;
        rsp_in_dirty_q <= (rsp_flit_i.state == ST_O) ||
                          ((rsp_flit_i.opcode == RSP_SNP_RESP_FWDED) &&
                           (rsp_flit_i.fwd_state == ST_M));
      end
      dat_in_valid_q <= dat_arrival_valid_i && (dat_arrival_i.opcode == DAT_SNP_RESP_DATA)
                        && dat_arrival_i.last;
      if (dat_arrival_valid_i) begin
        dat_in_q <= dat_arrival_i;
      end
    end
  end

  // ==========================================================================
  // SLOT TABLE
  // ==========================================================================

  logic [NumSlots-1:0] slot_busy_q;
  logic [NumSlots-1:0] slot_sending_q;
  logic [NumSlots-1:0] slot_stash_q;  // the job is a stash offer
  txn_t [TrkEntries-1:0] slot_stash_txn_q;
  outstanding_t [NumSlots-1:0] slot_outstanding_q;
  logic [NumSlots-1:0] slot_key_valid_q;  // owner_kept follows this agent
  agent_t [NumSlots-1:0] slot_key_q;
  snp_summary_t [NumSlots-1:0] slot_summary_q;

  // Response checks against the table, read through one-hot selects
  slot_mask_t rsp_select;
  slot_mask_t dat_select;
  logic rsp_busy;
  logic dat_busy;
  logic rsp_stash;
  logic dat_stash;
  outstanding_t rsp_outstanding;
  outstanding_t dat_outstanding;
  logic rsp_key_valid;
  logic dat_key_valid;
  agent_t rsp_key;
  agent_t dat_key;

  assign rsp_select = slot_decode(1'b1, rsp_in_slot_q);
  assign dat_select = slot_decode(1'b1, dat_in_q.slot);

  always_comb begin
    rsp_busy = 1'b0;
    dat_busy = 1'b0;
    rsp_stash = 1'b0;
    dat_stash = 1'b0;
    rsp_outstanding = '0;
    dat_outstanding = '0;
    rsp_key_valid = 1'b0;
    dat_key_valid = 1'b0;
    rsp_key = '0;
    dat_key = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (rsp_select[s]) begin
        rsp_busy = rsp_busy | slot_busy_q[s];
        rsp_stash = rsp_stash | slot_stash_q[s];
        rsp_outstanding = rsp_outstanding | slot_outstanding_q[s];
        rsp_key_valid = rsp_key_valid | slot_key_valid_q[s];
        rsp_key = rsp_key | slot_key_q[s];
      end
      if (dat_select[s]) begin
        dat_busy = dat_busy | slot_busy_q[s];
        dat_stash = dat_stash | slot_stash_q[s];
        dat_outstanding = dat_outstanding | slot_outstanding_q[s];
        dat_key_valid = dat_key_valid | slot_key_valid_q[s];
        dat_key = dat_key | slot_key_q[s];
      end
    end
  end

  logic rsp_is_snoop;
  logic rsp_is_answer;
  logic rsp_is_ack;
  logic rsp_count;
  logic rsp_from_key;
  logic rsp_unexpected;
  outstanding_t dat_left;
  logic dat_count;
  logic dat_from_key;
  logic dat_unexpected;

  assign rsp_is_snoop = (rsp_in_opcode_q == RSP_SNP_RESP)
                        || (rsp_in_opcode_q == RSP_SNP_RESP_FWDED);
  assign rsp_is_answer = (rsp_in_opcode_q == RSP_STASH_ACCEPT)
                         || (rsp_in_opcode_q == RSP_STASH_DECLINE);

  // CompAcks of requesters and stash targets alike go to the tracker by slot. An outstanding offer
  // takes only a stash answer, and a stash slot takes no snoop response or data. As for snoops, the
  // agent that answers is not checked.
  assign rsp_is_ack = (rsp_in_opcode_q == RSP_COMP_ACK) && (rsp_in_slot_q < slot_t'(TrkEntries));
  assign rsp_from_key = rsp_key_valid && (rsp_key == rsp_in_src_q);
  assign rsp_count = rsp_in_valid_q && rsp_busy && (rsp_outstanding != '0) &&
                     (rsp_stash ? rsp_is_answer : rsp_is_snoop);
  assign rsp_unexpected = rsp_in_valid_q && !rsp_count && !rsp_is_ack;

  // A data response and a plain response for one slot in the same cycle need two outstanding snoops
  assign dat_left = dat_outstanding - outstanding_t'(rsp_count && (rsp_in_slot_q == dat_in_q.slot));
  assign dat_count = dat_in_valid_q && dat_busy && !dat_stash && (dat_left != '0);
  assign dat_from_key = dat_key_valid && (dat_key == dat_in_q.src);
  assign dat_unexpected = dat_in_valid_q && !dat_count;

  assign comp_ack_valid_o = rsp_in_valid_q && rsp_is_ack;
  assign comp_ack_slot_o = rsp_in_slot_q;
  assign comp_ack_src_o = rsp_in_src_q;

  // Per-slot events
  slot_mask_t arrive_mask;
  slot_mask_t send_mask;
  slot_mask_t finish_mask;
  slot_mask_t rsp_mask;
  slot_mask_t dat_mask;
  slot_mask_t done_ready;
  slot_mask_t done_grant;
  slot_mask_t arrive_stash;
  logic [NumSlots-1:0] arrive_key_valid;
  agent_t [NumSlots-1:0] arrive_key;

  always_comb begin
    arrive_mask = '0;
    arrive_stash = '0;
    arrive_key_valid = '0;
    arrive_key = '0;
    for (int k = 0; k < NumSources; k++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (job_valid_i[k] && (job_i[k].slot == slot_t'(s))) begin
          arrive_mask[s] = 1'b1;
          arrive_stash[s] = is_stash(job_i[k].opcode);
          arrive_key_valid[s] = job_i[k].include_owner && !job_i[k].broadcast ||
                                is_stash(job_i[k].opcode);
          arrive_key[s] = job_i[k].owner;
        end
      end
    end
  end

  assign send_mask = slot_decode(send, active_job_q.slot);
  assign finish_mask = slot_decode(active_finish, active_job_q.slot);
  assign rsp_mask = slot_decode(rsp_count, rsp_in_slot_q);

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      dat_expect_o[s] = slot_busy_q[s] && !slot_stash_q[s] && (slot_outstanding_q[s] != '0);
    end
  end
  assign dat_mask = slot_decode(dat_count, dat_in_q.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_sending_q <= '0;
      slot_stash_q <= '0;
      slot_outstanding_q <= '0;
      slot_key_valid_q <= '0;
      slot_key_q <= '0;
      slot_summary_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (arrive_mask[s]) begin
          slot_busy_q[s] <= 1'b1;
          slot_sending_q[s] <= 1'b1;
          slot_stash_q[s] <= arrive_stash[s];
          slot_outstanding_q[s] <= '0;
          slot_key_valid_q[s] <= arrive_key_valid[s];
          slot_key_q[s] <= arrive_key[s];
          slot_summary_q[s] <= '0;
        end else begin
          if (done_grant[s]) begin
            slot_busy_q[s] <= 1'b0;
          end
          if (finish_mask[s]) begin
            slot_sending_q[s] <= 1'b0;
          end
          slot_outstanding_q[s] <= slot_outstanding_q[s] + outstanding_t'(send_mask[s])
                                   - outstanding_t'(rsp_mask[s]) - outstanding_t'(dat_mask[s]);

          // Without an owner the first target stands for it
          if (send_mask[s] && !slot_key_valid_q[s]) begin
            slot_key_valid_q[s] <= 1'b1;
            slot_key_q[s] <= first_agent;
          end

          // Summary
          slot_summary_q[s].count <= slot_summary_q[s].count + (AgentW + 1)'(rsp_mask[s])
                                     + (AgentW + 1)'(dat_mask[s]);
          if (rsp_mask[s] && slot_stash_q[s]) begin
            slot_summary_q[s].stash_answered <= 1'b1;
            slot_summary_q[s].stash_accept <= (rsp_in_opcode_q == RSP_STASH_ACCEPT);
          end else if (rsp_mask[s]) begin
            if (rsp_in_opcode_q == RSP_SNP_RESP_FWDED) begin
              slot_summary_q[s].forwarded <= 1'b1;
            end
            if (rsp_in_dirty_q) begin
              slot_summary_q[s].dirty <= 1'b1;
            end
            if (rsp_from_key) begin
              slot_summary_q[s].owner_kept <= rsp_in_state_q;
            end
          end

          // An offer whose target cannot be snooped is declined here, without a flit
          if (finish_mask[s] && !send_mask[s] && slot_stash_q[s]) begin
            slot_summary_q[s].stash_answered <= 1'b1;
            slot_summary_q[s].stash_accept <= 1'b0;
          end
          // Snoop data marks the owner dirty whatever its byte enables, but only data with a byte
          // enable is a line that a back-invalidation writes back
          if (dat_mask[s]) begin
            slot_summary_q[s].data_to_home <= 1'b1;
            slot_summary_q[s].dirty <= 1'b1;
            if (dat_in_q.be_any) begin
              slot_summary_q[s].dirty_data <= 1'b1;
            end
            if (dat_in_q.fwd_state != ST_I) begin
              slot_summary_q[s].forwarded <= 1'b1;
            end
            if (dat_from_key) begin
              slot_summary_q[s].owner_kept <= dat_in_q.state;
            end
          end
        end
      end
    end
  end

  // The id of an accept, kept until its job reports. Offers name tracker slots only.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < TrkEntries; s++) begin
      if (rsp_mask[s] && slot_stash_q[s]) begin
        slot_stash_txn_q[s] <= rsp_in_txn_q;
      end
    end
  end

  // ==========================================================================
  // COMPLETION
  // ==========================================================================

  slot_index_t done_index;
  snp_summary_t done_summary;
  txn_t done_stash_txn;
  logic done_valid_q;
  slot_t done_slot_q;
  snp_summary_t done_summary_q;
  txn_t done_stash_txn_q;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      done_ready[s] = slot_busy_q[s] && !slot_sending_q[s] && (slot_outstanding_q[s] == '0);
    end
  end

  fb_rr_arb #(
      .N(NumSlots)
  ) u_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (done_ready),
      .gnt_o    (done_grant),
      .advance_i(|done_ready)
  );

  always_comb begin
    done_index   = '0;
    done_summary = '0;
    done_stash_txn = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (done_grant[s]) begin
        done_index   = done_index | slot_index_t'(s);
        done_summary = done_summary | slot_summary_q[s];
      end
    end
    for (int s = 0; s < TrkEntries; s++) begin
      if (done_grant[s] && slot_stash_q[s]) begin
        done_stash_txn = done_stash_txn | slot_stash_txn_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_slot_q <= '0;
      done_summary_q <= '0;
      done_stash_txn_q <= '0;
    end else begin
      done_valid_q <= |done_grant;
      if (|done_grant) begin
        done_slot_q <= slot_t'(done_index);
        done_summary_q <= done_summary;
        done_stash_txn_q <= done_stash_txn;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_slot_o = done_slot_q;
  assign done_summary_o = done_summary_q;
  assign done_stash_txn_o = done_stash_txn_q;

  // ==========================================================================
  // ERRORS AND EVENTS
  // ==========================================================================

  // Overrun, then unexpected response, then unexpected data. The others count as extra.
  err_event_t err_q;
  perf_vec_t  perf_q;
  logic [ErrExtraW-1:0] err_total;

  assign err_total = ErrExtraW'(rsp_overrun) + ErrExtraW'(rsp_unexpected) +
                     ErrExtraW'(dat_unexpected);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q  <= '0;
      perf_q <= '0;
    end else begin
      err_q <= '0;
      if (rsp_overrun) begin
        err_q.valid <= 1'b1;
        err_q.code  <= ERR_CREDIT_OVERRUN;
        err_q.irq   <= 1'b1;
        err_q.agent <= rsp_flit_i.src;
      end else if (rsp_unexpected) begin
        err_q.valid <= 1'b1;
        err_q.code  <= ERR_UNEXPECTED_MSG;
        err_q.irq   <= 1'b1;
        err_q.agent <= rsp_in_src_q;
      end else if (dat_unexpected) begin
        err_q.valid <= 1'b1;
        err_q.code  <= ERR_UNEXPECTED_MSG;
        err_q.irq   <= 1'b1;
        err_q.agent <= dat_in_q.src;
      end
      if (err_total != '0) begin
        err_q.extra <= err_total - 1'b1;
      end

      // Answers to offers are counted from the done report, one a cycle, so that an internal
      // decline never meets an answer from RSP in
      perf_q <= '0;
      perf_q[PERF_SNP_SENT] <= send;
      perf_q[PERF_FWD_SNP] <= send && send_forwarding;
      perf_q[PERF_STASH_ACCEPT] <= done_valid_q && done_summary_q.stash_answered &&
                                   done_summary_q.stash_accept;
      perf_q[PERF_STASH_DECLINE] <= done_valid_q && done_summary_q.stash_answered &&
                                    !done_summary_q.stash_accept;
    end
  end

  assign err_o  = err_q;
  assign perf_o = perf_q;

  // Fields not used here
  logic unused_fields;
  assign unused_fields = ^{unused_add, unused_remove, unused_named, unused_covered, unused_empty,
                           dat_in_q.flit_idx, dat_in_q.last, dat_in_q.err, dat_in_q.opcode,
                           rsp_flit_i.tgt, rsp_flit_i.qos, rsp_flit_i.err};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  for (genvar k = 0; k < NumSources; k++) begin : g_job_assert
    a_job_slot_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i[k] |-> job_i[k].slot < slot_t'(NumSlots));

    a_job_slot_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i[k] |-> !slot_busy_q[slot_index_t'(job_i[k].slot)]);

    a_forward_has_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i[k] && (job_i[k].opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD,
      SNP_UNIQUE_FWD_CLEAN}) |-> job_i[k].include_owner);

    for (genvar j = k + 1; j < NumSources; j++) begin : g_pair
      a_job_slot_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid_i[k] && job_valid_i[j] |-> job_i[k].slot != job_i[j].slot);
    end
  end

  a_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (queue_count_q - QueueCountW'(queue_pop) + push_count) <= QueueCountW'(QueueDepth));

  a_send_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> snp_credit_q != '0);

  a_snp_credit_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_credit_i && (snp_credit_q == CreditW'(OutCreditMax)) |-> send);

  a_one_flit_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(send_mask));

  a_rsp_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_credit_held_q + rsp_credit_owed_q + RspCreditW'(rsp_credit_q))
        == RspCreditW'(RspInCredits));

  a_send_count_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send |-> slot_outstanding_q[slot_index_t'(active_job_q.slot)] != '1);

  a_rsp_count_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_count |-> rsp_outstanding != '0);

  a_dat_count_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_count |-> dat_left != '0);

  a_done_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(done_grant));

  a_done_granted_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_grant & ~done_ready) == '0);

  a_active_stash_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_valid_q |-> active_stash_q == is_stash(active_job_q.opcode));

  a_snp_fwd_fields_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_valid_o && !is_forwarding(snp_flit_o.opcode) |->
    (snp_flit_o.fwd_agent == '0) && (snp_flit_o.fwd_txn_id == '0));

  a_active_slot_sending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_valid_q |-> slot_sending_q[slot_index_t'(active_job_q.slot)]);

  // Stash offers
  for (genvar k = 0; k < NumSources; k++) begin : g_stash_job_assert
    a_stash_job_form :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i[k] && is_stash(job_i[k].opcode) |->
      job_i[k].include_owner && !job_i[k].broadcast && job_i[k].slot < slot_t'(TrkEntries));
  end

  a_stash_one_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_valid_q && active_stash |-> $onehot0(targets));

  a_stash_answer_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_count |-> rsp_stash == rsp_is_answer);

  a_stash_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dat_expect_o & slot_stash_q) == '0);

  for (genvar s = 0; s < NumSlots; s++) begin : g_stash_slot_assert
    a_stash_one_flit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_busy_q[s] && slot_stash_q[s] |-> slot_outstanding_q[s] <= outstanding_t'(1));

    a_stash_done_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_grant[s] && slot_stash_q[s] |-> slot_summary_q[s].stash_answered);
  end

endmodule
