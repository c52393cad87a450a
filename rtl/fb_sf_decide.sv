// P4 protocol decision for the entry that a tracker operation hits or allocates.
module fb_sf_decide
  import fb_pkg::*;
(
  input logic clk_i,  // assertions only
  input logic rst_ni,
  input logic valid_i,  // P4 holds an operation
  input pipe_op_t op_i,
  input logic hit_i,
  input dir_entry_t entry_i,  // hit entry after bypass
  input logic tag_lost_i,
  input logic mon_armed_i,
  input logic migratory_enable_i,
  input logic [1:0] migratory_threshold_i,

  // Requester in the hit entry at P3, registered
  input logic owner_is_requester_i,
  input logic requester_named_i,
  input logic requester_covered_i,
  input logic rest_empty_i,
  input logic sharers_empty_i,
  input logic migrate_i,
  input logic cap_shared_i,  // ReadShared miss of a remote line whose socket holds S
  input logic shared_unique_i,  // remote line whose socket is unique: SC entries are written SCU
  input logic fail_keep_i,  // failed StoreExcl after a unique grant: the SC entry is written SCU

  // Stash case of the P3 view
  input logic stash_first_i,
  input logic stash_first_drop_i,
  input logic stash_own_i,
  input logic stash_alloc_i,
  input logic stash_share_i,
  input logic stash_complete_i,
  input logic stash_offer_pass_i,
  input logic stash_offer_drop_i,
  input logic stash_decline_i,
  input logic stash_add_i,
  input logic stash_target_unique_i,
  input logic stash_covered_i,
  input line_state_e stash_grant_i,

  // Entry change
  output logic write_o,  // hit way, or the allocated way, takes entry_o
  output logic alloc_o,  // a way is needed for a new entry
  output logic bi_hit_o,  // hit entry goes to a back-invalidation first
  output dir_entry_t entry_o,

  // Result fields
  output data_src_e data_src_o,
  output logic snoop_requester_o,
  output logic need_comp_pass_o,
  output logic need_comp_ack_o,
  output logic cancel_spec_o,
  output logic write_memory_o,
  output logic strobed_write_o,
  output rsp_op_e rsp_op_o,
  output line_state_e grant_o,
  output logic rsp_err_o,

  output logic snoop_valid_o,
  output snoop_job_t snoop_job_o,
  output logic mon_update_valid_o,
  output mon_update_t mon_update_o,
  output logic mig_grant_o,
  output logic mig_decay_o,

  output logic stash_offer_o,
  output logic stash_after_snoops_o,
  output logic stash_drop_o,
  output line_state_e stash_grant_o
);

  typedef enum logic [4:0] {
    ROW_NOP,
    ROW_REPLY,
    ROW_ALLOC_UNIQUE,
    ROW_ALLOC_SHARED,
    ROW_SHARED_ADD,
    ROW_SHARED_FWD,
    ROW_SHARED_OWNER,
    ROW_SHARED_MIGRATE,
    ROW_UNIQUE,
    ROW_UPGRADE,
    ROW_EVICT_REMOVE,
    ROW_EVICT_TAKE,
    ROW_TAKE_DATA,  // requester's data to memory, entry unchanged
    ROW_CLEAN_SHARE,
    ROW_CLEAN_SHARED,
    ROW_INVALIDATE,
    ROW_EXCL_FAIL,
    ROW_BACKINV_HIT,
    ROW_COMPLETE_SHARED,
    ROW_COMPLETE_CLEAN,
    ROW_COMPLETE_GRANT
  } row_e;

  row_e row;
  req_op_e opcode;
  agent_t requester;
  agent_t owner;
  dir_state_e state;
  logic lookup;
  logic complete;
  logic has_owner;
  logic owner_is_requester;
  logic owner_other;
  logic requester_named;
  logic requester_covered;
  logic others_in_sharers;
  logic sharers_empty;
  logic other_holder;
  logic any_holder;
  logic only_owner;  // the owner, not the requester, is the only holder besides it
  logic grant_pending;  // a UX owner holding a migratory grant is snooped for another agent
  logic migrate;
  logic read_shared;
  logic read_op;  // ReadShared or ReadExcl
  logic once_op;  // ReadOnce or CleanShared
  logic unique_op;  // ReadUnique, Upgrade or StoreExcl
  logic home_write;  // WriteUniqueFull, WriteUniquePtl or Atomic
  logic once;  // StashOnceShared or StashOnceUnique
  logic miss_broadcast;
  line_state_e owner_kept;

  sharer_t add_requester;
  sharer_t remove_requester;
  sharer_t add_owner;
  sharer_t requester_alone;
  mig_t mig_next;
  logic dirty_read;
  logic upgrade_nonowner;
  logic wasted_grant;

  // ENTRY VIEW
  dir_state_e shared_state;

  assign shared_state = shared_unique_i ? DIR_SCU : DIR_SC;
  assign opcode = op_i.req.opcode;
  assign requester = op_i.req.src;
  assign owner = entry_i.body.owner;
  // The rows see SCU as SC. The socket changes are laid over them after the row.
  assign state = !hit_i ? DIR_I : (entry_i.tag.state == DIR_SCU) ? DIR_SC : entry_i.tag.state;
  assign lookup = (op_i.kind == PIPE_LOOKUP);
  assign complete = (op_i.kind == PIPE_COMPLETE);
  assign has_owner = (state == DIR_SD) || (state == DIR_UX);
  assign owner_is_requester = owner_is_requester_i;
  assign owner_other = has_owner && !owner_is_requester;
  assign owner_kept = op_i.snp.owner_kept;

  assign read_shared = (opcode == REQ_READ_SHARED);
  assign read_op = read_shared || (opcode == REQ_READ_EXCL);
  assign once_op = (opcode == REQ_READ_ONCE) || (opcode == REQ_CLEAN_SHARED);
  assign unique_op = (opcode == REQ_READ_UNIQUE) || (opcode == REQ_UPGRADE) ||
                     (opcode == REQ_STORE_EXCL);
  assign home_write = (opcode == REQ_WRITE_UNIQUE_FULL) || (opcode == REQ_WRITE_UNIQUE_PTL) ||
                      (opcode == REQ_ATOMIC);
  assign once = (opcode == REQ_STASH_ONCE_SHARED) || (opcode == REQ_STASH_ONCE_UNIQUE);

  // Each instance serves only some outputs of the shared encoder and detector
  /* verilator lint_off PINCONNECTEMPTY */
  fb_sharer_enc u_requester_enc (
    .sharers_i(entry_i.body.sharers),
    .agent_i  (requester),
    .add_o    (add_requester),
    .remove_o (remove_requester),
    .named_o  (),
    .covered_o(),
    .empty_o  (),
    .expand_o ()
  );

  fb_sharer_enc u_owner_enc (
    .sharers_i(entry_i.body.sharers),
    .agent_i  (owner),
    .add_o    (add_owner),
    .remove_o (),
    .named_o  (),
    .covered_o(),
    .empty_o  (),
    .expand_o ()
  );

  fb_sharer_enc u_alone_enc (
    .sharers_i('0),
    .agent_i  (requester),
    .add_o    (requester_alone),
    .remove_o (),
    .named_o  (),
    .covered_o(),
    .empty_o  (),
    .expand_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STASH
  logic stash_rows;
  logic stash_own;
  logic stash_alloc;
  logic stash_share;
  logic stash_free;
  logic stash_add;
  logic stash_clear_all;
  logic stash_clear_others;
  logic share_sharers;
  sharer_t share_targets;
  sharer_t target_added;
  logic stash_offer;
  logic stash_after_snoops;
  logic stash_drop;

  fb_sf_stash u_stash (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .valid_i           (valid_i),
    .op_i              (op_i),
    .hit_i             (hit_i),
    .entry_i           (entry_i),
    .tag_lost_i        (tag_lost_i),
    .requester_alone_i (requester_alone),
    .requester_sharer_i(requester_covered_i),
    .first_i           (stash_first_i),
    .first_drop_i      (stash_first_drop_i),
    .own_i             (stash_own_i),
    .alloc_i           (stash_alloc_i),
    .share_i           (stash_share_i),
    .complete_i        (stash_complete_i),
    .offer_pass_i      (stash_offer_pass_i),
    .offer_drop_i      (stash_offer_drop_i),
    .decline_i         (stash_decline_i),
    .add_i             (stash_add_i),
    .target_unique_i   (stash_target_unique_i),
    .covered_i         (stash_covered_i),
    .grant_i           (stash_grant_i),
    .rows_o            (stash_rows),
    .own_o             (stash_own),
    .alloc_o           (stash_alloc),
    .share_o           (stash_share),
    .free_o            (stash_free),
    .add_o             (stash_add),
    .added_o           (target_added),
    .share_sharers_o   (share_sharers),
    .share_targets_o   (share_targets),
    .offer_o           (stash_offer),
    .after_snoops_o    (stash_after_snoops),
    .drop_o            (stash_drop),
    .grant_o           (stash_grant_o),
    .clear_all_o       (stash_clear_all),
    .clear_others_o    (stash_clear_others)
  );

  snp_op_e offer_opcode;

  assign offer_opcode = (opcode == REQ_STASH_ONCE_SHARED) ? SNP_STASH_SHARED : SNP_STASH_UNIQUE;
  assign stash_offer_o = stash_offer;
  assign stash_after_snoops_o = stash_after_snoops;
  assign stash_drop_o = stash_drop;

  assign requester_named = owner_is_requester || (hit_i && requester_named_i);
  assign requester_covered = owner_is_requester || (hit_i && requester_covered_i);
  assign sharers_empty = sharers_empty_i;
  assign others_in_sharers = hit_i && !rest_empty_i;
  assign other_holder = owner_other || others_in_sharers;
  assign any_holder = other_holder || requester_covered;
  assign only_owner = owner_other && !others_in_sharers && !requester_covered;
  assign grant_pending = (state == DIR_UX) && owner_other && entry_i.body.mig.mig_grant;

  // MIGRATORY
  /* verilator lint_off PINCONNECTEMPTY */
  assign migrate = migrate_i;

  assign dirty_read = (row == ROW_COMPLETE_SHARED) && (owner_kept == ST_O);
  assign upgrade_nonowner = lookup && (opcode == REQ_UPGRADE) && (state == DIR_SD) &&
                            !owner_is_requester;
  assign wasted_grant = entry_i.body.mig.mig_grant && !op_i.snp.dirty &&
                        ((row == ROW_COMPLETE_SHARED) || (row == ROW_COMPLETE_GRANT) ||
                         ((row == ROW_COMPLETE_CLEAN) && owner_other));

  fb_migratory u_migratory_update (
    .mig_i             (entry_i.body.mig),
    .enable_i          (migratory_enable_i),
    .threshold_i       (migratory_threshold_i),
    .dirty_read_i      (dirty_read),
    .upgrade_nonowner_i(upgrade_nonowner),
    .grant_i           (row == ROW_SHARED_MIGRATE),
    .wasted_grant_i    (wasted_grant),
    .mig_o             (mig_next),
    .migrate_o         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ROW SELECT
  always_comb begin
    row = ROW_NOP;
    unique case (op_i.kind)
      PIPE_LOOKUP: begin
        if (state == DIR_SA) begin
          row = ROW_BACKINV_HIT;
        end else begin
          unique case (opcode)
            REQ_READ_SHARED, REQ_READ_EXCL: begin
              if (!hit_i) begin
                row = (read_shared && !cap_shared_i) ? ROW_ALLOC_UNIQUE : ROW_ALLOC_SHARED;
              end
              else if (state == DIR_SC) row = ROW_SHARED_ADD;
              else if (owner_is_requester) row = ROW_SHARED_OWNER;
              else if (read_shared && migrate) row = ROW_SHARED_MIGRATE;
              else row = ROW_SHARED_FWD;
            end
            REQ_READ_UNIQUE, REQ_UPGRADE, REQ_STORE_EXCL: begin
              if ((opcode == REQ_STORE_EXCL) && !mon_armed_i) row = ROW_EXCL_FAIL;
              else if (!hit_i) row = ROW_ALLOC_UNIQUE;
              else if ((opcode != REQ_READ_UNIQUE) && requester_named) row = ROW_UPGRADE;
              else row = ROW_UNIQUE;
            end
            REQ_EVICT_CLEAN: begin
              row = requester_named ? ROW_EVICT_REMOVE : ROW_REPLY;
            end
            REQ_EVICT_DIRTY: begin
              if (owner_is_requester) row = ROW_EVICT_TAKE;
              else if (requester_named) row = ROW_EVICT_REMOVE;
              else if (!hit_i && tag_lost_i) row = ROW_TAKE_DATA;
              else row = ROW_REPLY;
            end
            REQ_WRITE_CLEAN: begin
              if (owner_is_requester && (state == DIR_SD)) row = ROW_CLEAN_SHARE;
              else if (owner_is_requester || (!hit_i && tag_lost_i)) row = ROW_TAKE_DATA;
              else row = ROW_REPLY;
            end
            REQ_READ_ONCE, REQ_CLEAN_SHARED: begin
              row = has_owner ? ROW_CLEAN_SHARED : ROW_REPLY;
            end
            REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_ATOMIC, REQ_CLEAN_INVALID: begin
              row = ROW_INVALIDATE;
            end
            REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE: begin
              row = ROW_NOP;
            end
            default: row = ROW_REPLY;
          endcase
        end
      end
      PIPE_COMPLETE: begin
        if (read_op && (state == DIR_SD) && owner_other) row = ROW_COMPLETE_SHARED;
        else if (once_op && has_owner) row = ROW_COMPLETE_CLEAN;
        else if ((read_shared || unique_op) && (state == DIR_UX) && owner_is_requester &&
                 entry_i.body.mig.mig_grant)
          row = ROW_COMPLETE_GRANT;
      end
      PIPE_BI_RETIRE: begin
        if (state == DIR_SA) row = ROW_BACKINV_HIT;
      end
      default: row = ROW_NOP;
    endcase
  end

  // A miss in a tag-lost set broadcasts SnpCleanInvalid for its own line first, because
  // the lost entry may have named a dirty owner. Evictions and WriteClean bring their own data
  // and skip it.
  assign miss_broadcast = lookup && !hit_i && tag_lost_i && (row != ROW_EXCL_FAIL) &&
                          (opcode != REQ_EVICT_CLEAN) && (opcode != REQ_EVICT_DIRTY) &&
                          (opcode <= REQ_ATOMIC);

  // ROW OUTPUTS
  logic base_write;
  dir_entry_t base_entry;
  data_src_e base_data_src;
  logic base_snoop_requester;
  logic base_need_comp_pass;
  logic base_need_comp_ack;
  logic base_cancel_spec;
  logic base_write_memory;
  logic base_strobed_write;
  rsp_op_e base_rsp_op;
  line_state_e base_grant;
  logic base_snoop_valid;
  snoop_job_t base_snoop_job;
  logic base_mon_update_valid;
  mon_update_t base_mon_update;

  always_comb begin
    base_write = 1'b0;
    alloc_o = 1'b0;
    bi_hit_o = 1'b0;
    base_entry = entry_i;
    base_entry.tag.tag = line_tag(op_i.req.line);

    base_data_src = DATA_NONE;
    base_need_comp_pass = 1'b0;
    base_need_comp_ack = 1'b0;
    base_cancel_spec = 1'b0;
    base_write_memory = 1'b0;
    base_strobed_write = 1'b0;
    base_rsp_op = RSP_COMP;
    base_grant = ST_I;

    base_snoop_valid = 1'b0;
    base_snoop_job = '0;
    base_snoop_job.slot = op_i.slot;
    base_snoop_job.line = op_i.req.line;
    base_snoop_job.owner = owner;
    base_snoop_job.sharers = entry_i.body.sharers;
    base_snoop_job.exclude = requester;
    base_snoop_job.fwd_agent = requester;
    base_snoop_job.fwd_txn_id = op_i.req.txn_id;

    base_mon_update_valid = 1'b0;
    base_mon_update.kind = MON_NONE;
    base_mon_update.agent = requester;
    base_mon_update.line = op_i.req.line;

    unique case (row)
      ROW_ALLOC_UNIQUE: begin
        base_write = 1'b1;
        alloc_o = 1'b1;
        base_entry.tag.state = DIR_UX;
        base_entry.body = '0;
        base_entry.body.owner = requester;
        base_data_src = DATA_MEMORY;
        base_need_comp_ack = 1'b1;
        base_grant = ST_E;
      end
      ROW_ALLOC_SHARED: begin
        base_write = 1'b1;
        alloc_o = 1'b1;
        base_entry.tag.state = shared_state;
        base_entry.body = '0;
        base_entry.body.sharers = requester_alone;
        base_data_src = DATA_MEMORY;
        base_need_comp_ack = 1'b1;
        base_grant = ST_S;
      end
      ROW_SHARED_ADD: begin
        base_write = 1'b1;
        base_entry.body.sharers = add_requester;
        base_data_src = DATA_MEMORY;
        base_need_comp_ack = 1'b1;
        base_grant = ST_S;
      end
      ROW_SHARED_FWD: begin
        // A covered requester is snooped too, so the owner is no longer the only
        // target and the home supplies the data.
        base_write = 1'b1;
        base_entry.tag.state = DIR_SD;
        base_entry.body.sharers = add_requester;
        base_snoop_valid = 1'b1;
        base_snoop_job.opcode = requester_covered ? SNP_SHARED : SNP_SHARED_FWD;
        base_snoop_job.include_owner = 1'b1;
        base_snoop_job.include_sharers = requester_covered;
        base_snoop_job.sharers = requester_alone;
        base_data_src = requester_covered ? DATA_HOME_AFTER_SNOOP : DATA_FORWARD;
        base_need_comp_pass = 1'b1;
        base_need_comp_ack = 1'b1;
        base_cancel_spec = !requester_covered;
        base_write_memory = 1'b1;
        base_grant = ST_S;
      end
      ROW_SHARED_OWNER: begin
        base_write = 1'b1;
        base_entry.tag.state = shared_state;
        base_entry.body.owner = '0;
        base_entry.body.sharers = add_requester;
        base_snoop_valid = 1'b1;
        base_snoop_job.opcode = SNP_SHARED;
        base_snoop_job.include_owner = 1'b1;
        base_data_src = DATA_HOME_AFTER_SNOOP;
        base_need_comp_ack = 1'b1;
        base_write_memory = 1'b1;
        base_grant = ST_S;
      end
      ROW_SHARED_MIGRATE: begin
        base_write = 1'b1;
        base_entry.tag.state = DIR_UX;
        base_entry.body.owner = requester;
        base_entry.body.sharers = '0;
        base_entry.body.mig = mig_next;
        base_entry.body.mig.dirty_read = 1'b0;
        base_snoop_valid = 1'b1;
        base_snoop_job.opcode = only_owner ? SNP_UNIQUE_FWD_CLEAN : SNP_UNIQUE;
        base_snoop_job.include_owner = 1'b1;
        base_snoop_job.include_sharers = !only_owner;
        base_data_src = only_owner ? DATA_FORWARD : DATA_HOME_AFTER_SNOOP;
        base_need_comp_pass = grant_pending;
        base_need_comp_ack = 1'b1;
        base_cancel_spec = only_owner;
        base_write_memory = 1'b1;
        base_grant = ST_E;
      end
      ROW_UNIQUE: begin
        // A UX owner holding a migratory grant keeps the flag as a mark until the
        // completion pass has seen whether it was still clean.
        base_write = 1'b1;
        base_entry.tag.state = DIR_UX;
        base_entry.body.owner = requester;
        base_entry.body.sharers = '0;
        base_entry.body.mig = mig_next;
        base_entry.body.mig.dirty_read = 1'b0;
        base_entry.body.mig.mig_grant = grant_pending;
        base_snoop_valid = any_holder;
        base_snoop_job.opcode = only_owner ? SNP_UNIQUE_FWD : SNP_UNIQUE;
        base_snoop_job.include_owner = has_owner;
        base_snoop_job.include_sharers = !only_owner;
        base_data_src = only_owner ? DATA_FORWARD : any_holder ? DATA_HOME_AFTER_SNOOP : DATA_MEMORY;
        base_need_comp_pass = grant_pending;
        base_need_comp_ack = 1'b1;
        base_cancel_spec = only_owner;
        base_write_memory = any_holder;
        base_grant = ST_E;
      end
      ROW_UPGRADE: begin
        base_write = 1'b1;
        base_entry.tag.state = DIR_UX;
        base_entry.body.owner = requester;
        base_entry.body.sharers = '0;
        base_entry.body.mig = mig_next;
        base_entry.body.mig.dirty_read = 1'b0;
        base_entry.body.mig.mig_grant = 1'b0;
        base_snoop_valid = other_holder;
        base_snoop_job.opcode = SNP_UNIQUE;
        base_snoop_job.include_owner = owner_other;
        base_snoop_job.include_sharers = 1'b1;
        base_snoop_job.exclude_valid = 1'b1;
        base_need_comp_ack = 1'b1;
        base_cancel_spec = 1'b1;
        base_write_memory = other_holder;
        base_grant = owner_is_requester ? ST_M : ST_E;
      end
      ROW_EVICT_REMOVE: begin
        base_write = 1'b1;
        if (owner_is_requester) begin
          base_entry.body.owner = '0;
          base_entry.tag.state  = ((state == DIR_SD) && !sharers_empty) ? shared_state : DIR_I;
        end else begin
          base_entry.body.sharers = remove_requester;
          if ((state == DIR_SC) && rest_empty_i) begin
            base_entry.tag.state = DIR_I;
          end
        end
      end
      ROW_EVICT_TAKE: begin
        base_write = 1'b1;
        base_entry.body.owner = '0;
        base_entry.tag.state = ((state == DIR_SD) && !sharers_empty) ? shared_state : DIR_I;
        base_rsp_op = RSP_COMP_DBID;
        base_data_src = DATA_FROM_REQUESTER;
        base_write_memory = 1'b1;
        base_strobed_write = 1'b1;
      end
      ROW_TAKE_DATA: begin
        base_rsp_op = RSP_COMP_DBID;
        base_data_src = DATA_FROM_REQUESTER;
        base_write_memory = 1'b1;
        base_strobed_write = 1'b1;
      end
      ROW_CLEAN_SHARE: begin
        base_write = 1'b1;
        base_entry.tag.state = shared_state;
        base_entry.body.owner = '0;
        base_entry.body.sharers = add_requester;
        base_rsp_op = RSP_COMP_DBID;
        base_data_src = DATA_FROM_REQUESTER;
        base_write_memory = 1'b1;
        base_strobed_write = 1'b1;
      end
      ROW_CLEAN_SHARED: begin
        base_snoop_valid = 1'b1;
        base_snoop_job.opcode = SNP_CLEAN_SHARED;
        base_snoop_job.include_owner = 1'b1;
        base_snoop_job.include_sharers = requester_covered && !owner_is_requester;
        base_snoop_job.sharers = requester_alone;
        base_need_comp_pass = 1'b1;
        base_write_memory = 1'b1;
        if (opcode == REQ_READ_ONCE) begin
          base_data_src = DATA_HOME_AFTER_SNOOP;
        end
      end
      ROW_INVALIDATE: begin
        base_write = hit_i;
        base_entry = '0;
        base_snoop_valid = any_holder;
        base_snoop_job.opcode = (opcode == REQ_CLEAN_INVALID) ? SNP_CLEAN_INVALID : SNP_UNIQUE;
        base_snoop_job.include_owner = has_owner;
        base_snoop_job.include_sharers = 1'b1;
        base_write_memory = any_holder;
        if (home_write) begin
          base_rsp_op = RSP_COMP_DBID;
          base_data_src = DATA_FROM_REQUESTER;
          base_write_memory = 1'b1;
          base_strobed_write = !any_holder && (opcode != REQ_ATOMIC);
          base_cancel_spec = (opcode != REQ_ATOMIC);
        end
      end
      ROW_EXCL_FAIL: begin
        base_rsp_op = RSP_EXCL_FAIL;
        base_write = fail_keep_i;
        base_entry.tag.state = DIR_SCU;
      end
      ROW_BACKINV_HIT: begin
        bi_hit_o = 1'b1;
      end
      ROW_COMPLETE_SHARED: begin
        base_write = 1'b1;
        base_entry.body.mig = mig_next;
        base_entry.body.mig.mig_grant = 1'b0;
        unique case (owner_kept)
          ST_S: begin
            base_entry.tag.state = shared_state;
            base_entry.body.owner = '0;
            base_entry.body.sharers = add_owner;
          end
          ST_I: begin
            base_entry.tag.state  = sharers_empty ? DIR_I : shared_state;
            base_entry.body.owner = '0;
          end
          default: begin
          end
        endcase
      end
      ROW_COMPLETE_CLEAN: begin
        base_write = 1'b1;
        base_entry.body.mig = mig_next;
        if (owner_other) begin
          base_entry.body.mig.mig_grant = 1'b0;
        end
        unique case (owner_kept)
          ST_S: begin
            base_entry.tag.state = shared_state;
            base_entry.body.owner = '0;
            base_entry.body.sharers = add_owner;
          end
          ST_I: begin
            base_entry.tag.state  = sharers_empty ? DIR_I : shared_state;
            base_entry.body.owner = '0;
          end
          default: begin
          end
        endcase
      end
      ROW_COMPLETE_GRANT: begin
        base_write = 1'b1;
        base_entry.body.mig = mig_next;
        base_entry.body.mig.mig_grant = read_shared;
      end
      ROW_REPLY: begin
        if (lookup && (opcode == REQ_READ_ONCE)) begin
          base_data_src = DATA_MEMORY;
        end
      end
      default: begin
      end
    endcase

    // The answer of a completion pass follows from the request and the snoop summary
    // alone, because an entry that turned SA meanwhile no longer shows the first pass.
    if (complete) begin
      base_write_memory = op_i.snp.data_to_home;
      if (read_op || unique_op) begin
        base_data_src = op_i.snp.forwarded ? DATA_FORWARD : DATA_HOME_AFTER_SNOOP;
        base_need_comp_ack = 1'b1;
        base_grant = (unique_op || (read_shared && (state == DIR_UX) && owner_is_requester)) ?
                     ST_E : ST_S;
      end else if (opcode == REQ_READ_ONCE) begin
        base_data_src = DATA_HOME_AFTER_SNOOP;
      end
    end

    // A StashOnce that reaches the base rows was dropped and reads nothing
    if (lookup && once && (row == ROW_NOP)) begin
      base_cancel_spec = 1'b1;
    end

    // Kept out of the row, because the replay decision waits for it
    if (stash_alloc) begin
      alloc_o = 1'b1;
    end

    // Tag-lost overlay
    if (miss_broadcast) begin
      base_snoop_valid = 1'b1;
      base_snoop_job.opcode = SNP_CLEAN_INVALID;
      base_snoop_job.broadcast = 1'b1;
      base_snoop_job.include_owner = 1'b0;
      base_snoop_job.include_sharers = 1'b0;
      base_snoop_job.exclude_valid = 1'b0;
      base_write_memory = 1'b1;
      base_strobed_write = 1'b0;
      if (base_data_src == DATA_MEMORY) begin
        base_data_src = DATA_HOME_AFTER_SNOOP;
      end
    end

    // Monitors
    if (lookup && (opcode == REQ_READ_EXCL) && (row != ROW_BACKINV_HIT)) begin
      base_mon_update_valid = 1'b1;
      base_mon_update.kind  = MON_ARM;
    end else if (((row == ROW_ALLOC_UNIQUE) || (row == ROW_SHARED_MIGRATE) ||
                  (row == ROW_UNIQUE) || (row == ROW_UPGRADE) ||
                  ((row == ROW_INVALIDATE) && home_write))) begin
      base_mon_update_valid = 1'b1;
      base_mon_update.kind  = MON_CLEAR_LINE;
    end
  end

  assign base_snoop_requester = base_snoop_valid &&
                                (base_snoop_job.broadcast ||
                                 (!base_snoop_job.exclude_valid &&
                                  ((base_snoop_job.include_owner && owner_is_requester) ||
                                   (base_snoop_job.include_sharers && requester_covered))));

  // STASH ROWS
  // The stash case comes from registers, so these rows are chosen over the base rows by a late
  // select and stay off the path through the row select.
  logic stash_write;
  dir_entry_t stash_entry;
  data_src_e stash_data_src;
  logic stash_snoop_requester;
  logic stash_cancel_spec;
  logic stash_write_memory;
  logic stash_strobed_write;
  rsp_op_e stash_rsp_op;
  logic stash_snoop_valid;
  snoop_job_t stash_snoop_job;
  logic stash_mon_update_valid;
  mon_update_t stash_mon_update;

  always_comb begin
    stash_write = stash_own || stash_share || stash_free || stash_add;
    stash_entry = entry_i;
    stash_entry.tag.tag = line_tag(op_i.req.line);
    stash_data_src = DATA_NONE;
    stash_cancel_spec = 1'b0;
    stash_write_memory = 1'b0;
    stash_strobed_write = 1'b0;
    stash_rsp_op = RSP_COMP;

    stash_snoop_valid = 1'b0;
    stash_snoop_job = '0;
    stash_snoop_job.slot = op_i.slot;
    stash_snoop_job.line = op_i.req.line;
    stash_snoop_job.owner = owner;
    stash_snoop_job.sharers = entry_i.body.sharers;
    stash_snoop_job.exclude = requester;
    stash_snoop_job.fwd_agent = requester;
    stash_snoop_job.fwd_txn_id = op_i.req.txn_id;

    stash_mon_update_valid = stash_clear_all || stash_clear_others;
    stash_mon_update.kind = stash_clear_all ? MON_CLEAR_ALL : MON_CLEAR_LINE;
    stash_mon_update.agent = home_write ? requester : op_i.req.stash_tgt;
    stash_mon_update.line = op_i.req.line;

    // Over a hit the counter stays, and the flags go as for any new owner
    if (stash_own) begin
      stash_entry.tag.state = DIR_UX;
      stash_entry.body.owner = op_i.req.stash_tgt;
      stash_entry.body.sharers = '0;
      stash_entry.body.mig.dirty_read = 1'b0;
      stash_entry.body.mig.mig_grant = 1'b0;
      if (!hit_i) begin
        stash_entry.body.mig = '0;
      end
      stash_snoop_valid = any_holder;
      stash_snoop_job.opcode = hit_i ? SNP_UNIQUE : SNP_SHARED;
      stash_snoop_job.include_owner = has_owner;
      stash_snoop_job.include_sharers = hit_i;
      if (home_write) begin
        stash_rsp_op = RSP_COMP_DBID;
        stash_data_src = DATA_FROM_REQUESTER;
        stash_cancel_spec = (opcode == REQ_WRITE_UNIQUE_FULL);
      end else begin
        stash_write_memory = any_holder;
      end
    end

    if (stash_share) begin
      stash_entry.tag.state = DIR_SC;
      stash_entry.body.owner = '0;
      stash_entry.body.sharers = add_owner;
      stash_snoop_valid = 1'b1;
      stash_snoop_job.opcode = SNP_SHARED;
      stash_snoop_job.include_owner = 1'b1;
      stash_snoop_job.include_sharers = share_sharers;
      stash_snoop_job.sharers = share_targets;
      stash_write_memory = 1'b1;
    end

    if (stash_free) begin
      stash_entry = '0;
    end

    if (stash_add) begin
      stash_entry.body.sharers = target_added;
    end

    // A write stash goes to memory only when it is dropped at its offer pass, and then as the
    // plain write would write it. The answer pass of a decline leaves the write to the tracker.
    if (stash_complete_i) begin
      stash_write_memory = home_write ? stash_drop :
                           (op_i.snp.data_to_home && !op_i.snp.stash_answered);
      stash_strobed_write = home_write && stash_drop && op_i.stash_read_err;
    end

    // Offer, one target
    if (stash_offer) begin
      stash_snoop_valid = 1'b1;
      stash_snoop_job.opcode = offer_opcode;
      stash_snoop_job.include_owner = 1'b1;
      stash_snoop_job.owner = op_i.req.stash_tgt;
      stash_snoop_job.fwd_agent = '0;
      stash_snoop_job.fwd_txn_id = '0;
    end
  end

  // The target is never the requester, so an offer never snoops it
  assign stash_snoop_requester = stash_snoop_valid && !stash_offer &&
                                 ((stash_snoop_job.include_owner && owner_is_requester) ||
                                  (stash_snoop_job.include_sharers && requester_covered));

  // LATE SELECT
  assign write_o = stash_rows ? stash_write : base_write;
  assign entry_o = stash_rows ? stash_entry : base_entry;
  assign data_src_o = stash_rows ? stash_data_src : base_data_src;
  assign snoop_requester_o = stash_rows ? stash_snoop_requester : base_snoop_requester;
  assign need_comp_pass_o = stash_rows ? stash_after_snoops : base_need_comp_pass;
  assign need_comp_ack_o = stash_rows ? 1'b0 : base_need_comp_ack;
  assign cancel_spec_o = stash_rows ? stash_cancel_spec : base_cancel_spec;
  assign write_memory_o = stash_rows ? stash_write_memory : base_write_memory;
  assign strobed_write_o = stash_rows ? stash_strobed_write : base_strobed_write;
  assign rsp_op_o = stash_rows ? stash_rsp_op : base_rsp_op;
  assign grant_o = stash_rows ? ST_I : base_grant;
  // The ingress refuses every malformed request, so no decision answers with an error
  assign rsp_err_o = 1'b0;
  assign snoop_valid_o = stash_rows ? stash_snoop_valid : base_snoop_valid;
  assign snoop_job_o = stash_rows ? stash_snoop_job : base_snoop_job;
  assign mon_update_valid_o = stash_rows ? stash_mon_update_valid : base_mon_update_valid;
  assign mon_update_o = stash_rows ? stash_mon_update : base_mon_update;

  assign mig_grant_o = (row == ROW_SHARED_MIGRATE);
  assign mig_decay_o = wasted_grant && (entry_i.body.mig.counter != '0);

  logic unused_op;

  assign unused_op = ^{op_i.way, op_i.sweep, op_i.sweep_done_ways, op_i.req.offset, op_i.req.qos,
                       op_i.req.atomic_op, op_i.req.atomic_dword, op_i.req.stash_enabled,
                       op_i.snp.count};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked at the clock edge while P4 holds an operation, because the P4 registers have no reset
  // and hold any value until the first edge in reset
  logic check;

  assign check = valid_i &&
                 !$isunknown({op_i, hit_i, entry_i, tag_lost_i, mon_armed_i, stash_first_i,
                              stash_first_drop_i, stash_own_i, stash_alloc_i, stash_share_i,
                              stash_complete_i, stash_offer_pass_i, stash_offer_drop_i, stash_decline_i,
                              stash_add_i, stash_target_unique_i, stash_covered_i, stash_grant_i});

  assert property (@(posedge clk_i) disable iff (!rst_ni) check |-> !(alloc_o && hit_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> !(bi_hit_o && (write_o || snoop_valid_o)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> !(snoop_valid_o && snoop_job_o.exclude_valid && snoop_requester_o));

  // Stash
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> $onehot0({stash_offer_o, stash_after_snoops_o, stash_drop_o}));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> (!stash_offer_o ||
                              (snoop_valid_o && snoop_job_o.include_owner && !snoop_job_o.include_sharers &&
                               !snoop_job_o.broadcast && !snoop_job_o.exclude_valid &&
                               (snoop_job_o.owner == op_i.req.stash_tgt) &&
                               (snoop_job_o.opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE}))));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> (!stash_after_snoops_o || need_comp_pass_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) check |-> (!stash_offer_o || complete));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> (!(stash_rows && lookup) || stash_after_snoops_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) check |-> (!stash_offer_o || !snoop_requester_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> (!(stash_drop_o && lookup && !home_write) ||
                              !(write_o || alloc_o || snoop_valid_o || mon_update_valid_o)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> (!(stash_drop_o && lookup && home_write) ||
                              ((row == ROW_INVALIDATE) && !alloc_o &&
                               (!write_o || (entry_o.tag.state == DIR_I)))));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check |-> (!(stash_drop_o && complete) ||
                              (!alloc_o && (!write_o || (entry_o.tag.state == DIR_I)))));
`endif

endmodule
