// Link requests, link CompAcks, credit grants and link error events of the tracker entries.
module fb_trk_link
  import fb_pkg::*;
  import fb_trk_pkg::*;
#(
  parameter type req_flit_t = fb_req_flit_t,
  parameter type rsp_flit_t = fb_rsp_flit_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  trk_entry_t [TrkEntries-1:0] entry_i,
  input  trk_want_t [TrkEntries-1:0] want_i,

  // LREQ
  output logic link_req_valid_o,
  input  logic link_req_ready_i,
  output req_flit_t link_req_o,
  output slot_t link_req_slot_o,
  output trk_mask_t link_take_o,

  // Retries and credit grants
  input  logic link_retry_valid_i,
  input  slot_t link_retry_slot_i,
  input  logic link_grant_valid_i,
  input  class_t link_grant_class_i,
  input  logic bi_link_retried_i,
  output trk_mask_t retry_hit_o,
  output trk_mask_t grant_take_o,

  // Answers of the remote home
  input  logic link_rsp_valid_i,
  input  slot_t link_rsp_slot_i,
  input  rsp_flit_t link_rsp_i,
  output trk_mask_t rsp_hit_o,
  input  logic link_arrival_valid_i,
  input  dat_arrival_t link_arrival_i,
  output trk_mask_t arrival_hit_o,

  // LRSP out
  output logic link_answer_valid_o,
  output rsp_flit_t link_answer_o,
  input  logic link_answer_ready_i,
  output trk_mask_t answer_take_o,

  output err_event_t link_err_o,
  output logic busy_o
);

  typedef struct packed {
    slot_t slot;
    req_flit_t flit;
  } link_send_t;

  trk_mask_t link_req;
  trk_mask_t answer_req;
  trk_mask_t link_out;
  trk_mask_t link_retried;
  trk_mask_t data_wait;
  link_send_t [TrkEntries-1:0] entry_send;
  rsp_flit_t [TrkEntries-1:0] entry_answer;

  // ENTRY MESSAGES
  always_comb begin
    for (int i = 0; i < TrkEntries; i++) begin
      link_req[i] = want_i[i].link;
      answer_req[i] = want_i[i].answer;
      link_out[i] = entry_i[i].valid && entry_i[i].link_out;
      link_retried[i] = entry_i[i].valid && entry_i[i].link_retried &&
          (entry_i[i].req.qos == link_grant_class_i);
      data_wait[i] = link_out[i] && (entry_i[i].link_first || entry_i[i].fwd_open);

      // fb_link fills src and txn_id
      entry_send[i] = '0;
      entry_send[i].slot = slot_t'(i);
      entry_send[i].flit.opcode = entry_i[i].link_op;
      entry_send[i].flit.addr = {entry_i[i].req.line, {LineOffW{1'b0}}};
      entry_send[i].flit.qos = entry_i[i].req.qos;
      entry_send[i].flit.allow_retry = !entry_i[i].link_resend;

      // A forwarded request is the requester's own, stash dropped
      if (entry_i[i].fwd_open) begin
        entry_send[i].flit.addr = {entry_i[i].req.line, entry_i[i].req.offset};
        entry_send[i].flit.atomic_op = entry_i[i].req.atomic_op;
        entry_send[i].flit.atomic_dword = entry_i[i].req.atomic_dword;
      end

      // The proxy's slot is the txn_id of its link requests, and so of their CompAck
      entry_answer[i] = '0;
      entry_answer[i].opcode = RSP_COMP_ACK;
      entry_answer[i].txn_id = txn_t'(i);
      entry_answer[i].slot = entry_i[i].remote_slot;
      entry_answer[i].state = ST_I;
      entry_answer[i].fwd_state = ST_I;
      entry_answer[i].qos = entry_i[i].req.qos;

      // Link snoop answer without data, with the snoop's slot
      if (entry_i[i].req.link_snoop) begin
        entry_answer[i].opcode = entry_i[i].lsnp_rsp_op;
        entry_answer[i].txn_id = '0;
        entry_answer[i].state = entry_i[i].lsnp_kept;
        entry_answer[i].fwd_state = entry_i[i].lsnp_fwd_state;
        entry_answer[i].qos = '0;
      end
    end
  end

  // PORTS
  link_send_t send_q;
  logic unused_req_bypass;
  logic unused_req_bypass_open;
  logic unused_req_pending;
  trk_mask_t unused_req_winner;
  logic unused_answer_bypass;
  logic unused_answer_bypass_open;
  logic unused_answer_pending;
  trk_mask_t unused_answer_winner;

  fb_trk_port #(
    .T      (link_send_t),
    .N      (TrkEntries),
    .Capture(1'b1)
  ) u_req_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (link_req),
    .data_i         (entry_send),
    .take_o         (link_take_o),
    .bypass_valid_i (1'b0),
    .bypass_onehot_i('0),
    .bypass_open_o  (unused_req_bypass_open),
    .bypass_taken_o (unused_req_bypass),
    .bypass_drop_i  (1'b0),
    .flush_i        (1'b0),
    .pending_o      (unused_req_pending),
    .winner_o       (unused_req_winner),
    .valid_o        (link_req_valid_o),
    .data_o         (send_q),
    .ready_i        (link_req_ready_i)
  );

  assign link_req_o = send_q.flit;
  assign link_req_slot_o = send_q.slot;

  fb_trk_port #(
    .T      (rsp_flit_t),
    .N      (TrkEntries),
    .Capture(1'b1)
  ) u_answer_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (answer_req),
    .data_i         (entry_answer),
    .take_o         (answer_take_o),
    .bypass_valid_i (1'b0),
    .bypass_onehot_i('0),
    .bypass_open_o  (unused_answer_bypass_open),
    .bypass_taken_o (unused_answer_bypass),
    .bypass_drop_i  (1'b0),
    .flush_i        (1'b0),
    .pending_o      (unused_answer_pending),
    .winner_o       (unused_answer_winner),
    .valid_o        (link_answer_valid_o),
    .data_o         (link_answer_o),
    .ready_i        (link_answer_ready_i)
  );

  assign busy_o = link_req_valid_o || link_answer_valid_o;

  // ANSWERS BY SLOT
  // An answer reaches only an entry whose request is out, so a late or stray flit changes nothing
  trk_mask_t rsp_slot;
  trk_mask_t retry_slot;
  trk_mask_t arrival_slot;

  always_comb begin
    for (int i = 0; i < TrkEntries; i++) begin
      rsp_slot[i] = link_rsp_valid_i && (link_rsp_slot_i == slot_t'(i));
      retry_slot[i] = link_retry_valid_i && (link_retry_slot_i == slot_t'(i));
      arrival_slot[i] = link_arrival_valid_i && (link_arrival_i.slot == slot_t'(i)) &&
          (entry_i[i].fwd_open ? (link_arrival_i.opcode == DAT_ATOMIC_RESULT) :
           (link_arrival_i.opcode == DAT_COMP_DATA));
    end
  end

  assign rsp_hit_o = rsp_slot & link_out;
  assign retry_hit_o = retry_slot & link_out;
  assign arrival_hit_o = arrival_slot & data_wait;

  // CREDIT GRANTS
  // A grant goes to one retried entry of its class. While the back-invalidation unit waits for a
  // class-0 grant, the next one is its own.
  logic grant_ours;

  assign grant_ours = link_grant_valid_i && !(bi_link_retried_i && (link_grant_class_i == '0));
  assign grant_take_o = grant_ours ? first_onehot(link_retried) : '0;

  // ERRORS
  // An answer with err set is logged by the link unit, which sees every LRSP and LDAT in flit
  logic rsp_unexpected;
  logic retry_unexpected;
  logic arrival_unexpected;
  logic grant_unexpected;
  err_event_t err_q;

  assign rsp_unexpected = link_rsp_valid_i && !(|rsp_hit_o);
  assign retry_unexpected = link_retry_valid_i && !(|retry_hit_o);
  assign arrival_unexpected = link_arrival_valid_i && !(|arrival_hit_o);
  assign grant_unexpected = grant_ours && !(|link_retried);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= '0;
      if (rsp_unexpected || retry_unexpected || arrival_unexpected || grant_unexpected) begin
        err_q.valid <= 1'b1;
        err_q.code <= ERR_LINK_UNEXPECTED;
        err_q.irq <= 1'b1;
        err_q.extra <= ErrExtraW'(32'(rsp_unexpected) + 32'(retry_unexpected) +
                                  32'(arrival_unexpected) + 32'(grant_unexpected) - 1);
      end
    end
  end

  assign link_err_o = err_q;

  // Fields that the entries take directly
  logic unused_fields;

  assign unused_fields = ^{link_rsp_i, link_arrival_i};

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_take_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(link_take_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(answer_take_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_req_valid_o && !link_req_ready_i |=> link_req_valid_o && $stable(link_req_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_answer_valid_o && !link_answer_ready_i |=>
      link_answer_valid_o && $stable(link_answer_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {link_rsp_valid_i, link_retry_valid_i, link_grant_valid_i, link_arrival_valid_i}
  ));

endmodule
