// Link port to the remote home: credits, the link snoop queue, and answers by slot.
module fb_link
  import fb_pkg::*;
#(
  parameter type req_flit_t = fb_req_flit_t,
  parameter type snp_flit_t = fb_snp_flit_t,
  parameter type rsp_flit_t = fb_rsp_flit_t,
  parameter type dat_flit_t = fb_dat_flit_t,
  parameter int unsigned SnoopQueueEntries = NumSlots,  // the remote home's slots
  parameter bit SnoopQueueMacro = 1'b1,
  localparam int unsigned LinkPerfEvents = 7,
  localparam int unsigned ReadsW = $clog2(NumSlots + 1)
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  link_cfg_t link_cfg_i,  // active copy, enable and link agent id used here
  input  logic init_done_i,  // SF initialized

  // Link port
  output logic lreq_valid_o,
  output req_flit_t lreq_flit_o,
  input  logic lreq_credit_i,
  input  logic lsnp_valid_i,
  input  snp_flit_t lsnp_flit_i,
  output logic lsnp_credit_o,
  output logic lrsp_out_valid_o,
  output rsp_flit_t lrsp_out_flit_o,
  input  logic lrsp_out_credit_i,
  input  logic lrsp_in_valid_i,
  input  rsp_flit_t lrsp_in_flit_i,
  output logic lrsp_in_credit_o,
  output logic ldat_out_valid_o,
  output dat_flit_t ldat_out_flit_o,
  input  logic ldat_out_credit_i,
  input  logic ldat_in_valid_i,
  input  dat_flit_t ldat_in_flit_i,
  output logic ldat_in_credit_o,
  output logic link_ready_o,
  input  logic link_ready_i,

  // Link requests from the tracker and from the back-invalidation entries, src and txn_id filled
  // here
  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_flit_t req_i,
  input  slot_t req_slot_i,
  input  logic bi_req_valid_i,
  output logic bi_req_ready_o,
  input  req_flit_t bi_req_i,
  input  slot_t bi_req_slot_i,

  // Answers of the remote home, by slot
  input  logic [NumSlots-1:0] expect_i,  // slots that wait for a link answer
  output logic rsp_valid_o,
  output slot_t rsp_slot_o,
  output rsp_flit_t rsp_o,
  output logic dat_valid_o,
  output slot_t dat_slot_o,
  output dat_flit_t dat_o,
  input  logic dat_free_i,  // a flit passed on has left the data buffer's queue
  output logic retry_valid_o,
  output slot_t retry_slot_o,
  output class_t retry_class_o,
  output logic grant_valid_o,
  output class_t grant_class_o,

  // Link snoops to the slice's link-snoop admission
  output logic snp_valid_o,
  input  logic snp_ready_i,
  output snp_flit_t snp_o,

  // Snoop answers and CompAck for LRSP out, data for LDAT out, src filled here
  input  logic answer_valid_i,
  output logic answer_ready_o,
  input  rsp_flit_t answer_i,
  input  logic data_valid_i,
  output logic data_ready_o,
  input  dat_flit_t data_i,

  output err_event_t err_o,
  output logic [LinkPerfEvents-1:0] perf_o,  // PERF22 to PERF28
  output logic [ReadsW-1:0] reads_open_o  // link reads counted in PERF29 this cycle
);

  localparam int unsigned SnoopCountW = $clog2(SnoopQueueEntries + 1);
  localparam int unsigned InCreditMax = (RspInCredits > DatInCredits) ? RspInCredits : DatInCredits;
  localparam int unsigned InCreditW = $clog2(InCreditMax + 1);
  localparam int unsigned SlotIndexW = $clog2(NumSlots);

  // Bits of perf_o, PERF22 to PERF28 in order
  localparam int unsigned LinkPerfRead = 0;
  localparam int unsigned LinkPerfUpgrade = 1;
  localparam int unsigned LinkPerfWriteback = 2;
  localparam int unsigned LinkPerfEvictClean = 3;
  localparam int unsigned LinkPerfForward = 4;
  localparam int unsigned LinkPerfRetry = 5;
  localparam int unsigned LinkPerfSnoop = 6;

  typedef logic [NumSlots-1:0] slot_mask_t;
  typedef logic [SlotIndexW-1:0] slot_index_t;

  function automatic slot_mask_t slot_decode(logic valid, slot_t slot);
    slot_mask_t mask;
    mask = '0;
    for (int s = 0; s < NumSlots; s++) begin
      mask[s] = valid && (slot == slot_t'(s));
    end
    return mask;
  endfunction

  function automatic logic slot_in_range(txn_t txn);
    return txn < txn_t'(NumSlots);
  endfunction

  // ==========================================================================
  // READY AND CONFIGURATION
  // ==========================================================================

  logic ready_q;
  logic remote_ready_q;
  logic enable_q;
  agent_t link_id_q;
  logic open_q;  // both homes ready and the link enabled, held until reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      remote_ready_q <= 1'b0;
      enable_q <= 1'b0;
      link_id_q <= '0;
      open_q <= 1'b0;
    end else begin
      ready_q <= ready_q || init_done_i;
      remote_ready_q <= link_ready_i;
      enable_q <= link_cfg_i.enable;
      link_id_q <= link_cfg_i.link_agent_id;
      open_q <= open_q || (ready_q && remote_ready_q && enable_q);
    end
  end

  assign link_ready_o = ready_q;

  // ==========================================================================
  // INPUT CREDITS
  // ==========================================================================

  // Credits held by the sender, counted down as flits arrive, and credits still owed to it. Nothing
  // is owed or returned before the link opens, so every flit before then is an overrun.
  logic [SnoopCountW-1:0] snp_held_q;
  logic [SnoopCountW-1:0] snp_owed_q;
  logic snp_credit_q;
  logic [InCreditW-1:0] rsp_held_q;
  logic [InCreditW-1:0] rsp_owed_q;
  logic rsp_credit_q;
  logic [InCreditW-1:0] dat_held_q;
  logic [InCreditW-1:0] dat_owed_q;
  logic dat_credit_q;

  logic snp_take;
  logic snp_overrun;
  logic rsp_take;
  logic rsp_overrun;
  logic dat_take;
  logic dat_overrun;
  logic dat_dropped;
  logic snp_issue;
  logic rsp_issue;
  logic dat_issue;
  logic [1:0] snp_freed;  // queue entry popped, own answer sent

  assign snp_take = lsnp_valid_i && (snp_held_q != '0);
  assign snp_overrun = lsnp_valid_i && (snp_held_q == '0);
  assign rsp_take = lrsp_in_valid_i && (rsp_held_q != '0);
  assign rsp_overrun = lrsp_in_valid_i && (rsp_held_q == '0);
  assign dat_take = ldat_in_valid_i && (dat_held_q != '0);
  assign dat_overrun = ldat_in_valid_i && (dat_held_q == '0);

  assign snp_issue = open_q && (snp_owed_q != '0);
  assign rsp_issue = open_q && (rsp_owed_q != '0);
  assign dat_issue = open_q && (dat_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_held_q <= '0;
      snp_owed_q <= SnoopCountW'(SnoopQueueEntries);
      snp_credit_q <= 1'b0;
      rsp_held_q <= '0;
      rsp_owed_q <= InCreditW'(RspInCredits);
      rsp_credit_q <= 1'b0;
      dat_held_q <= '0;
      dat_owed_q <= InCreditW'(DatInCredits);
      dat_credit_q <= 1'b0;
    end else begin
      snp_held_q <= snp_held_q + SnoopCountW'(snp_credit_q) - SnoopCountW'(snp_take);
      snp_owed_q <= snp_owed_q - SnoopCountW'(snp_issue) + SnoopCountW'(snp_freed[0])
                    + SnoopCountW'(snp_freed[1]);
      snp_credit_q <= snp_issue;
      rsp_held_q <= rsp_held_q + InCreditW'(rsp_credit_q) - InCreditW'(rsp_take);
      rsp_owed_q <= rsp_owed_q - InCreditW'(rsp_issue) + InCreditW'(rsp_take);
      rsp_credit_q <= rsp_issue;
      dat_held_q <= dat_held_q + InCreditW'(dat_credit_q) - InCreditW'(dat_take);
      dat_owed_q <= dat_owed_q - InCreditW'(dat_issue) + InCreditW'(dat_dropped)
                    + InCreditW'(dat_free_i);
      dat_credit_q <= dat_issue;
    end
  end

  assign lsnp_credit_o = snp_credit_q;
  assign lrsp_in_credit_o = rsp_credit_q;
  assign ldat_in_credit_o = dat_credit_q;

  // ==========================================================================
  // LSNP INTAKE
  // ==========================================================================

  // Own answers. A stash offer is declined, and a snoop that is not for us or is malformed gets a
  // plain answer that keeps I. Each is logged and never reaches the slice.
  typedef struct packed {
    logic decline;
    slot_t slot;
  } own_answer_t;

  // The link input registers take every flit, valid or not, to keep the valid inputs off the wide
  // enables
  logic snp_in_valid_q;
  snp_flit_t snp_in_q;
  logic snp_in_stash;
  logic snp_in_foreign;
  logic snp_in_own;
  logic snp_push;
  own_answer_t own_in;
  own_answer_t own_head;
  logic own_valid;
  logic own_ready;
  logic own_send;
  logic [SnoopCountW-1:0] snq_count;
  logic snq_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_in_valid_q <= 1'b0;
      snp_in_q <= '0;
    end else begin
      snp_in_valid_q <= snp_take;
      snp_in_q <= lsnp_flit_i;
    end
  end

  assign snp_in_stash = snp_in_q.opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE};
  assign snp_in_foreign = (snp_in_q.tgt != link_id_q) || (snp_in_q.slot >= slot_t'(NumSlots)) ||
                          (snp_in_q.opcode > SNP_STASH_UNIQUE);
  assign snp_in_own = snp_in_valid_q && (snp_in_stash || snp_in_foreign);
  assign snp_push = snp_in_valid_q && !snp_in_own;

  // An offer is always declined, because the remote home takes only a stash answer for it
  assign own_in.decline = snp_in_stash;
  assign own_in.slot = snp_in_q.slot;

  fb_link_snq #(
    .T       (snp_flit_t),
    .Entries (SnoopQueueEntries),
    .UseMacro(SnoopQueueMacro)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (snp_push),
    .push_data_i(snp_in_q),
    .pop_valid_o(snp_valid_o),
    .pop_ready_i(snp_ready_i),
    .pop_data_o (snp_o),
    .count_o    (snq_count)
  );

  assign snq_pop = snp_valid_o && snp_ready_i;

  // Every snoop in the link can be one of ours, so the own answers have room for all of them. The
  // depth is rounded up to a power of two, so no read index passes the end of the array.
  fb_fifo #(
    .T    (own_answer_t),
    .Depth(2 ** $clog2(SnoopQueueEntries))
  ) u_own (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (snp_in_own),
    .in_ready_o (own_ready),
    .in_data_i  (own_in),
    .out_valid_o(own_valid),
    .out_ready_i(own_send),
    .out_data_o (own_head)
  );

  assign snp_freed = {own_send, snq_pop};

  logic [SnoopCountW-1:0] own_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_count_q <= '0;
    end else begin
      own_count_q <= own_count_q + SnoopCountW'(snp_in_own) - SnoopCountW'(own_send);
    end
  end

  // ==========================================================================
  // LRSP AND LDAT INTAKE
  // ==========================================================================

  logic rsp_in_valid_q;
  rsp_flit_t rsp_in_q;
  logic dat_in_valid_q;
  dat_flit_t dat_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_in_valid_q <= 1'b0;
      rsp_in_q <= '0;
      dat_in_valid_q <= 1'b0;
      dat_in_q <= '0;
    end else begin
      rsp_in_valid_q <= rsp_take;
      rsp_in_q <= lrsp_in_flit_i;
      dat_in_valid_q <= dat_take;
      dat_in_q <= ldat_in_flit_i;
    end
  end

  // A grant names no slot. Everything else must name a slot that waits, and be addressed to us.
  logic rsp_slot_ok;
  logic rsp_is_grant;
  logic rsp_is_retry;
  logic rsp_is_answer;
  logic rsp_pass;
  logic rsp_retry;
  logic rsp_grant;
  logic rsp_unexpected;
  logic rsp_error;
  logic dat_slot_ok;
  logic dat_pass;
  logic dat_unexpected;
  logic dat_error;

  assign rsp_slot_ok = slot_in_range(rsp_in_q.txn_id) &&
                       expect_i[slot_index_t'(rsp_in_q.txn_id)];
  assign dat_slot_ok = slot_in_range(dat_in_q.txn_id) &&
                       expect_i[slot_index_t'(dat_in_q.txn_id)];

  assign rsp_is_grant = (rsp_in_q.opcode == RSP_CREDIT_GRANT);
  assign rsp_is_retry = (rsp_in_q.opcode == RSP_RETRY_ACK);
  assign rsp_is_answer = rsp_in_q.opcode inside {RSP_COMP, RSP_COMP_DBID};

  assign rsp_grant = rsp_in_valid_q && rsp_is_grant && (rsp_in_q.tgt == link_id_q);
  assign rsp_retry = rsp_in_valid_q && rsp_is_retry && (rsp_in_q.tgt == link_id_q) && rsp_slot_ok;
  assign rsp_pass = rsp_in_valid_q && rsp_is_answer && (rsp_in_q.tgt == link_id_q) && rsp_slot_ok;
  assign rsp_unexpected = rsp_in_valid_q && !rsp_grant && !rsp_retry && !rsp_pass;
  assign rsp_error = rsp_pass && rsp_in_q.err;

  assign dat_pass = dat_in_valid_q && (dat_in_q.opcode inside {DAT_COMP_DATA, DAT_ATOMIC_RESULT}) &&
                    (dat_in_q.tgt == link_id_q) && dat_slot_ok;
  assign dat_unexpected = dat_in_valid_q && !dat_pass;

  // A dropped flit gives its credit back at once. A passed flit gives it back once the data buffer
  // has written it, because the buffer's queue holds as many flits as there are credits.
  assign dat_dropped = dat_unexpected;
  assign dat_error = dat_pass && dat_in_q.err;

  // The flits are loaded every cycle and qualified by the valid bits alone
  logic rsp_valid_q;
  rsp_flit_t rsp_q;
  logic dat_valid_q;
  dat_flit_t dat_q;
  logic retry_valid_q;
  logic grant_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      dat_valid_q <= 1'b0;
      dat_q <= '0;
      retry_valid_q <= 1'b0;
      grant_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_pass;
      retry_valid_q <= rsp_retry;
      grant_valid_q <= rsp_grant;
      rsp_q <= rsp_in_q;
      dat_valid_q <= dat_pass;
      dat_q <= dat_in_q;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_slot_o = slot_t'(rsp_q.txn_id);
  assign rsp_o = rsp_q;
  assign dat_valid_o = dat_valid_q;
  assign dat_slot_o = slot_t'(dat_q.txn_id);
  assign dat_o = dat_q;
  assign retry_valid_o = retry_valid_q;
  assign retry_slot_o = slot_t'(rsp_q.txn_id);
  assign retry_class_o = rsp_q.qos;
  assign grant_valid_o = grant_valid_q;
  assign grant_class_o = rsp_q.qos;

  // ==========================================================================
  // LREQ OUT
  // ==========================================================================

  // The output registers load whenever a credit is held, valid or not, for the same reason. The
  // tracker and the back-invalidation entries take turns while both wait. A back-invalidation
  // request waits in a register of its own, so that neither ready depends on the other port's
  // valid and no path crosses the unit without a register.
  logic [CreditW-1:0] lreq_credit_q;
  logic lreq_valid_q;
  logic lreq_read_q;
  req_flit_t lreq_q;
  logic lreq_credit_held;
  logic bi_held_q;
  req_flit_t bi_held_req_q;
  slot_t bi_held_slot_q;
  logic bi_take;
  logic bi_first_q;
  logic bi_pick;
  logic trk_send;
  logic bi_send;
  logic req_send;
  logic req_read;
  req_flit_t req_pick;
  slot_t req_pick_slot;

  assign lreq_credit_held = (lreq_credit_q != '0);
  assign bi_req_ready_o = !bi_held_q;
  assign bi_take = bi_req_valid_i && !bi_held_q;
  assign req_ready_o = lreq_credit_held && (!bi_held_q || !bi_first_q);
  assign trk_send = req_valid_i && req_ready_o;
  assign bi_pick = bi_held_q && (bi_first_q || !req_valid_i);
  assign bi_send = lreq_credit_held && bi_pick;
  assign req_send = trk_send || bi_send;
  assign req_pick = bi_pick ? bi_held_req_q : req_i;
  assign req_pick_slot = bi_pick ? bi_held_slot_q : req_slot_i;
  assign req_read = req_pick.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_held_q <= 1'b0;
      bi_held_req_q <= '0;
      bi_held_slot_q <= '0;
    end else begin
      if (bi_take) begin
        bi_held_q <= 1'b1;
        bi_held_req_q <= bi_req_i;
        bi_held_slot_q <= bi_req_slot_i;
      end else if (bi_send) begin
        bi_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lreq_credit_q <= '0;
      lreq_valid_q <= 1'b0;
      lreq_read_q <= 1'b0;
      lreq_q <= '0;
      bi_first_q <= 1'b0;
    end else begin
      lreq_credit_q <= lreq_credit_q + CreditW'(lreq_credit_i) - CreditW'(req_send);
      lreq_valid_q <= req_send;
      lreq_read_q <= req_send && req_read;
      if (trk_send) begin
        bi_first_q <= 1'b1;
      end else if (bi_send) begin
        bi_first_q <= 1'b0;
      end
      if (lreq_credit_held) begin
        lreq_q <= req_pick;
        lreq_q.src <= link_id_q;
        lreq_q.txn_id <= txn_t'(req_pick_slot);
        lreq_q.stash <= 1'b0;
        lreq_q.stash_tgt <= '0;
      end
    end
  end

  assign lreq_valid_o = lreq_valid_q;
  assign lreq_flit_o = lreq_q;

  // ==========================================================================
  // LRSP OUT AND LDAT OUT
  // ==========================================================================

  // The slice and the own answers take turns while both wait
  logic [CreditW-1:0] lrsp_credit_q;
  logic lrsp_valid_q;
  rsp_flit_t lrsp_q;
  logic answer_first_q;
  logic answer_send;
  rsp_flit_t own_flit;

  assign answer_ready_o = (lrsp_credit_q != '0) && (!own_valid || answer_first_q);
  assign answer_send = answer_valid_i && answer_ready_o;
  assign own_send = own_valid && (lrsp_credit_q != '0) && !(answer_first_q && answer_valid_i);

  always_comb begin
    own_flit = '0;
    own_flit.opcode = own_head.decline ? RSP_STASH_DECLINE : RSP_SNP_RESP;
    own_flit.src = link_id_q;
    own_flit.slot = own_head.slot;
    own_flit.state = ST_I;
    own_flit.fwd_state = ST_I;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lrsp_credit_q <= '0;
      lrsp_valid_q <= 1'b0;
      lrsp_q <= '0;
      answer_first_q <= 1'b0;
    end else begin
      lrsp_credit_q <= lrsp_credit_q + CreditW'(lrsp_out_credit_i)
                       - CreditW'(answer_send || own_send);
      lrsp_valid_q <= answer_send || own_send;
      if (answer_send) begin
        lrsp_q <= answer_i;
        lrsp_q.src <= link_id_q;
        answer_first_q <= 1'b0;
      end else if (own_send) begin
        lrsp_q <= own_flit;
        answer_first_q <= 1'b1;
      end
    end
  end

  assign lrsp_out_valid_o = lrsp_valid_q;
  assign lrsp_out_flit_o = lrsp_q;

  logic [CreditW-1:0] ldat_credit_q;
  logic ldat_valid_q;
  dat_flit_t ldat_q;
  logic data_send;

  assign data_ready_o = (ldat_credit_q != '0);
  assign data_send = data_valid_i && data_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldat_credit_q <= '0;
      ldat_valid_q <= 1'b0;
      ldat_q <= '0;
    end else begin
      ldat_credit_q <= ldat_credit_q + CreditW'(ldat_out_credit_i) - CreditW'(data_send);
      ldat_valid_q <= data_send;
      if (data_ready_o) begin
        ldat_q <= data_i;
        ldat_q.src <= link_id_q;
      end
    end
  end

  assign ldat_out_valid_o = ldat_valid_q;
  assign ldat_out_flit_o = ldat_q;

  // ==========================================================================
  // OPEN READS
  // ==========================================================================

  // A read counts from the second cycle after its LREQ flit is at the port up to the cycle after
  // its second data flit, so the sum is the latency. Both ends are taken from registers, a cycle
  // late, to keep the slot mask input off the path into the count. A retry or a completion without
  // data also ends a read.
  slot_mask_t reads_q;
  slot_mask_t read_start;
  slot_mask_t read_end;
  slot_mask_t reads_counted;
  logic read_start_q;
  slot_t read_start_slot_q;
  logic [ReadsW-1:0] reads_count;
  logic [ReadsW-1:0] reads_open_q;

  assign read_start = slot_decode(read_start_q, read_start_slot_q);
  assign read_end = slot_decode(rsp_valid_q || retry_valid_q, slot_t'(rsp_q.txn_id)) |
                    slot_decode(dat_valid_q && dat_q.flit_idx, slot_t'(dat_q.txn_id));
  assign reads_counted = reads_q & ~read_end;

  always_comb begin
    reads_count = '0;
    for (int s = 0; s < NumSlots; s++) begin
      reads_count = reads_count + ReadsW'(reads_counted[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_start_q <= 1'b0;
      read_start_slot_q <= '0;
      reads_q <= '0;
      reads_open_q <= '0;
    end else begin
      read_start_q <= lreq_valid_q && lreq_read_q;
      read_start_slot_q <= slot_t'(lreq_q.txn_id);
      reads_q <= (reads_q & ~read_end) | read_start;
      reads_open_q <= reads_count;
    end
  end

  assign reads_open_o = reads_open_q;

  // ==========================================================================
  // ERRORS AND EVENTS
  // ==========================================================================

  // Overruns first, then own snoop answers, responses and data. The others count as extra. The
  // checks of responses and data against the slot mask are registered once more first, to keep
  // the mask input off the path into the event.
  localparam int unsigned NumErrKinds = 8;
  logic rsp_unexpected_q;
  logic rsp_error_q;
  logic dat_unexpected_q;
  logic dat_error_q;
  agent_t rsp_src_q;
  agent_t dat_src_q;
  logic [NumErrKinds-1:0] err_kinds;
  logic [ErrExtraW-1:0] err_total;
  err_event_t err_q;
  logic [LinkPerfEvents-1:0] perf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_unexpected_q <= 1'b0;
      rsp_error_q <= 1'b0;
      dat_unexpected_q <= 1'b0;
      dat_error_q <= 1'b0;
      rsp_src_q <= '0;
      dat_src_q <= '0;
    end else begin
      rsp_unexpected_q <= rsp_unexpected;
      rsp_error_q <= rsp_error;
      dat_unexpected_q <= dat_unexpected;
      dat_error_q <= dat_error;
      rsp_src_q <= rsp_in_q.src;
      dat_src_q <= dat_in_q.src;
    end
  end

  assign err_kinds = {dat_error_q, dat_unexpected_q, rsp_error_q, rsp_unexpected_q, snp_in_own,
                      dat_overrun, rsp_overrun, snp_overrun};

  always_comb begin
    err_total = '0;
    for (int k = 0; k < NumErrKinds; k++) begin
      err_total = err_total + ErrExtraW'(err_kinds[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      perf_q <= '0;
    end else begin
      err_q <= '0;
      err_q.irq <= |err_kinds;
      if (snp_overrun) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_CREDIT_OVERRUN;
        err_q.line <= lsnp_flit_i.line;
      end else if (rsp_overrun) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_CREDIT_OVERRUN;
        err_q.agent <= lrsp_in_flit_i.src;
      end else if (dat_overrun) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_CREDIT_OVERRUN;
        err_q.agent <= ldat_in_flit_i.src;
      end else if (snp_in_own) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_LINK_UNEXPECTED;
        err_q.line <= snp_in_q.line;
      end else if (rsp_unexpected_q) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_LINK_UNEXPECTED;
        err_q.agent <= rsp_src_q;
      end else if (rsp_error_q) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_LINK_ERR_RESP;
        err_q.agent <= rsp_src_q;
      end else if (dat_unexpected_q) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_LINK_UNEXPECTED;
        err_q.agent <= dat_src_q;
      end else if (dat_error_q) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_LINK_ERR_RESP;
        err_q.agent <= dat_src_q;
      end
      if (err_total != '0) begin
        err_q.extra <= err_total - 1'b1;
      end

      // Type counters take first sends only, a resend shows as the retry before it
      perf_q <= '0;
      perf_q[LinkPerfRead] <= req_send && req_pick.allow_retry && req_read;
      perf_q[LinkPerfUpgrade] <= req_send && req_pick.allow_retry &&
                                 (req_pick.opcode == REQ_UPGRADE);
      perf_q[LinkPerfWriteback] <= req_send && req_pick.allow_retry &&
                                   (req_pick.opcode inside {REQ_WRITE_CLEAN, REQ_EVICT_DIRTY});
      perf_q[LinkPerfEvictClean] <= req_send && req_pick.allow_retry &&
                                    (req_pick.opcode == REQ_EVICT_CLEAN);
      perf_q[LinkPerfForward] <= req_send && req_pick.allow_retry &&
                                 (req_pick.opcode inside {REQ_CLEAN_SHARED, REQ_CLEAN_INVALID,
                                  REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_ATOMIC});
      perf_q[LinkPerfRetry] <= rsp_retry;
      perf_q[LinkPerfSnoop] <= snp_take;
    end
  end

  assign err_o = err_q;
  assign perf_o = perf_q;

  // Fields not used here
  logic unused_inputs;
  assign unused_inputs = ^{link_cfg_i.gateway_id, link_cfg_i.gw_reserve};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  // Every LSNP credit is with the sender, owed, in flight or held by a snoop in this unit
  logic [SnoopCountW+1:0] snp_in_unit;
  assign snp_in_unit = (SnoopCountW + 2)'(snp_held_q) + (SnoopCountW + 2)'(snp_owed_q) +
                       (SnoopCountW + 2)'(snp_credit_q) + (SnoopCountW + 2)'(snp_in_valid_q) +
                       (SnoopCountW + 2)'(snq_count) + (SnoopCountW + 2)'(own_count_q);

  a_snp_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_in_unit == (SnoopCountW + 2)'(SnoopQueueEntries));

  a_snp_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_push |-> snq_count < SnoopCountW'(SnoopQueueEntries));

  a_own_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_in_own |-> own_ready);

  a_rsp_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_held_q + rsp_owed_q + InCreditW'(rsp_credit_q)) == InCreditW'(RspInCredits));

  // LDAT in credits are also held by flits in the unit and in the data buffer's queue
  logic [InCreditW-1:0] dat_away_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_away_q <= '0;
    end else begin
      dat_away_q <= dat_away_q + InCreditW'(dat_valid_q) - InCreditW'(dat_free_i);
    end
  end

  a_dat_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(dat_held_q) + 32'(dat_owed_q) + 32'(dat_credit_q) + 32'(dat_in_valid_q) + 32'(dat_valid_q)
    + 32'(dat_away_q) == DatInCredits);

  a_dat_free_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_free_i |-> (dat_away_q != '0) || dat_valid_q);

  a_nothing_before_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !open_q |-> !snp_take && !rsp_take && !dat_take && !snp_credit_q && !rsp_credit_q &&
    !dat_credit_q);

  a_lreq_credit_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lreq_credit_i && (lreq_credit_q == CreditW'(OutCreditMax)) |-> req_send);

  a_lrsp_credit_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lrsp_out_credit_i && (lrsp_credit_q == CreditW'(OutCreditMax)) |-> answer_send || own_send);

  a_ldat_credit_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ldat_out_credit_i && (ldat_credit_q == CreditW'(OutCreditMax)) |-> data_send);

  a_lrsp_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(answer_send && own_send));

  a_req_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> req_slot_i < slot_t'(TrkEntries));

  a_bi_req_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bi_req_valid_i |-> (bi_req_slot_i >= slot_t'(TrkEntries))
                       && (bi_req_slot_i < slot_t'(NumSlots)));

  a_lreq_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(trk_send && bi_send));

  a_bi_held_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bi_held_q && bi_first_q && lreq_credit_held |-> bi_send);

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({lsnp_valid_i, lrsp_in_valid_i, ldat_in_valid_i, lreq_credit_i, lrsp_out_credit_i,
                 ldat_out_credit_i, link_ready_i, req_valid_i, bi_req_valid_i, snp_ready_i,
                 answer_valid_i, data_valid_i, dat_free_i}));

endmodule
