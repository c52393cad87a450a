// P4 rows of remote lines: link-snoop rows and the socket changes laid over the request rows.
module fb_sf_link
  import fb_pkg::*;
(
  input logic clk_i,  // assertions only
  input logic rst_ni,
  input logic valid_i,  // P4 holds a tracker operation
  input pipe_op_t op_i,
  input logic hit_i,
  input dir_entry_t entry_i,  // hit entry of the P3 view
  input logic sharers_empty_i,

  // Socket view registered at P3
  input logic remote_i,
  input logic link_first_i,
  input logic evict_i,  // the pass leaves no local holder of a line that the socket holds
  input logic clear_i,  // the pass clears every monitor on the line
  input logic grant_dirty_i,
  input logic forward_i,
  input logic lsnp_i,
  input logic lsnp_lookup_i,
  input logic lsnp_snoop_i,
  input snp_op_e lsnp_snoop_op_i,
  input logic lsnp_broadcast_i,
  input logic lsnp_include_owner_i,
  input logic lsnp_include_sharers_i,
  input logic lsnp_answer_i,
  input line_state_e lsnp_kept_i,
  input logic lsnp_to_sc_i,
  input logic lsnp_unique_i,
  input logic lsnp_clean_i,
  input logic lsnp_held_i,

  // Request rows
  input logic dec_write_i,
  input logic dec_alloc_i,
  input logic dec_bi_hit_i,
  input dir_entry_t dec_entry_i,
  input logic dec_snoop_valid_i,
  input snoop_job_t dec_snoop_job_i,
  input logic dec_snoop_requester_i,
  input logic dec_mon_valid_i,
  input mon_update_t dec_mon_update_i,
  input data_src_e dec_data_src_i,
  input logic dec_need_comp_pass_i,
  input logic dec_need_comp_ack_i,
  input logic dec_write_memory_i,
  input logic dec_strobed_write_i,
  input line_state_e dec_grant_i,

  // Selected rows
  output logic write_o,
  output logic alloc_o,
  output dir_entry_t entry_o,
  output logic snoop_valid_o,
  output snoop_job_t snoop_job_o,
  output logic snoop_requester_o,
  output logic mon_valid_o,
  output mon_update_t mon_update_o,
  output data_src_e data_src_o,
  output logic need_comp_pass_o,
  output logic need_comp_ack_o,
  output logic write_memory_o,
  output logic strobed_write_o,
  output line_state_e grant_o,
  output logic socket_evict_o,
  output logic link_forward_o,
  output logic lsnp_answer_o,
  output line_state_e lsnp_kept_o
);

  logic home_write;

  assign home_write = (op_i.req.opcode == REQ_WRITE_UNIQUE_FULL) ||
                      (op_i.req.opcode == REQ_WRITE_UNIQUE_PTL) || (op_i.req.opcode == REQ_ATOMIC);

  // LINK SNOOP ROWS
  sharer_t add_owner;
  logic complete;
  line_state_e owner_kept;
  logic owner_stays;
  logic lsnp_write;
  dir_entry_t lsnp_entry;
  line_state_e lsnp_kept;
  snoop_job_t lsnp_job;

  /* verilator lint_off PINCONNECTEMPTY */
  fb_sharer_enc u_owner_enc (
    .sharers_i(entry_i.body.sharers),
    .agent_i  (entry_i.body.owner),
    .add_o    (add_owner),
    .remove_o (),
    .named_o  (),
    .covered_o(),
    .empty_o  (),
    .expand_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign complete = !lsnp_lookup_i;
  assign owner_kept = op_i.snp.owner_kept;
  assign owner_stays = (owner_kept != ST_I);

  // The owner of a shared or clean snoop that keeps a copy joins the sharers. The socket stays
  // unique after a clean snoop, so its SC entry is SCU.
  always_comb begin
    lsnp_write = 1'b0;
    lsnp_entry = entry_i;
    lsnp_entry.tag.tag = line_tag(op_i.req.line);
    if (!complete) begin
      lsnp_write = lsnp_to_sc_i;
      lsnp_entry.tag.state = lsnp_to_sc_i ? DIR_SC : entry_i.tag.state;
    end else if (lsnp_held_i) begin
      lsnp_write = 1'b1;
      if (lsnp_unique_i) begin
        lsnp_entry = '0;
      end else if (lsnp_clean_i && (owner_kept == ST_E)) begin
        lsnp_write = 1'b0;
      end else begin
        lsnp_entry.body.owner = '0;
        if (owner_stays) begin
          lsnp_entry.body.sharers = add_owner;
        end
        if (!owner_stays && sharers_empty_i) begin
          lsnp_entry = '0;
        end else begin
          lsnp_entry.tag.state = lsnp_clean_i ? DIR_SCU : DIR_SC;
        end
      end
    end
  end

  always_comb begin
    lsnp_kept = lsnp_kept_i;
    if (complete) begin
      if (lsnp_unique_i || (lsnp_write && (lsnp_entry.tag.state == DIR_I))) begin
        lsnp_kept = ST_I;
      end else begin
        lsnp_kept = lsnp_clean_i ? ST_E : ST_S;
      end
    end
  end

  always_comb begin
    lsnp_job = '0;
    lsnp_job.slot = op_i.slot;
    lsnp_job.line = op_i.req.line;
    lsnp_job.opcode = lsnp_snoop_op_i;
    lsnp_job.broadcast = lsnp_broadcast_i;
    lsnp_job.include_owner = lsnp_include_owner_i && !lsnp_broadcast_i;
    lsnp_job.include_sharers = lsnp_include_sharers_i && !lsnp_broadcast_i;
    lsnp_job.owner = entry_i.body.owner;
    lsnp_job.sharers = entry_i.body.sharers;
  end

  // FINAL SELECT
  // Every select below comes from a register, so that P4 keeps the depth of the request rows
  mon_update_t clear_all;

  assign clear_all.kind = MON_CLEAR_ALL;
  assign clear_all.agent = op_i.req.src;
  assign clear_all.line = op_i.req.line;

  assign write_o = lsnp_i ? lsnp_write : dec_write_i;
  assign alloc_o = dec_alloc_i && !lsnp_i && !link_first_i;
  assign entry_o = lsnp_i ? lsnp_entry : dec_entry_i;
  assign snoop_valid_o = lsnp_i ? lsnp_snoop_i : dec_snoop_valid_i;
  assign snoop_job_o = lsnp_i ? lsnp_job : dec_snoop_job_i;
  assign snoop_requester_o = !lsnp_i && dec_snoop_requester_i;

  assign mon_valid_o = clear_i || (!lsnp_i && dec_mon_valid_i);
  assign mon_update_o = clear_i ? clear_all : dec_mon_update_i;

  assign data_src_o = lsnp_i ? DATA_NONE : dec_data_src_i;
  assign need_comp_pass_o = lsnp_i ? lsnp_snoop_i : dec_need_comp_pass_i;
  assign need_comp_ack_o = !lsnp_i && dec_need_comp_ack_i;
  assign write_memory_o = lsnp_i ? 1'b0 : (forward_i && home_write) ? dec_snoop_valid_i :
                          dec_write_memory_i;
  assign strobed_write_o = !lsnp_i && !(forward_i && home_write) && dec_strobed_write_i;
  assign grant_o = lsnp_i ? ST_I : (grant_dirty_i && (dec_grant_i == ST_E)) ? ST_M : dec_grant_i;
  assign socket_evict_o = evict_i;
  assign link_forward_o = forward_i;
  assign lsnp_answer_o = lsnp_i && (complete || lsnp_answer_i);
  assign lsnp_kept_o = lsnp_i ? lsnp_kept : ST_I;

  logic unused_op;

  assign unused_op = ^{remote_i, op_i.kind, op_i.way, op_i.sweep, op_i.sweep_done_ways,
                       op_i.stash_read_err, op_i.link_answered, op_i.link_grant,
                       op_i.snp.data_to_home, op_i.snp.dirty, op_i.snp.forwarded, op_i.snp.count,
                       op_i.snp.stash_answered, op_i.snp.stash_accept, op_i.req.txn_id,
                       op_i.req.offset, op_i.req.qos, op_i.req.atomic_op, op_i.req.atomic_dword,
                       op_i.req.stash, op_i.req.stash_tgt, op_i.req.stash_enabled, op_i.req.remote,
                       op_i.req.link_snoop, op_i.req.lsnp_op};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic check;

  assign check = valid_i && !$isunknown({op_i, hit_i, lsnp_i, remote_i, dec_alloc_i, dec_write_i});

  // A link snoop never allocates, forwards or evicts, and never names a requester to leave out
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (check && lsnp_i) |-> !(alloc_o || socket_evict_o || link_forward_o ||
                                           snoop_requester_o || snoop_job_o.exclude_valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (check && lsnp_i && snoop_valid_o) |-> !(need_comp_pass_o && lsnp_answer_o &&
                                                            lsnp_lookup_i));
  // Local lines never take SCU
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (check && !remote_i && !lsnp_i && write_o) |-> (entry_o.tag.state != DIR_SCU));

  // The socket eviction decided at P3 is the one that the rows make: a held line left with no
  // local holder. A failed StoreExcl after a grant on a miss is the one case without a hit.
  logic no_holder;

  assign no_holder = hit_i ? (dec_write_i && (dec_entry_i.tag.state == DIR_I)) : !dec_alloc_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (check && remote_i && !link_first_i && !dec_bi_hit_i && hit_i) |->
                   (evict_i == (no_holder && (entry_i.tag.state != DIR_SA))));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (check && lsnp_i && lsnp_answer_o) |-> (clear_i == (lsnp_kept == ST_I)));
`endif

endmodule
