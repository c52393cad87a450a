// P4 protocol decision for the entry that a tracker operation hits or allocates.
module fb_sf_decide
  import fb_pkg::*;
(
  input pipe_op_t op_i,
  input logic hit_i,
  input dir_entry_t entry_i,  // hit entry after bypass
  input logic tag_lost_i,
  input logic mon_armed_i,
  input logic migratory_enable_i,
  input logic [1:0] migratory_threshold_i,

  // Stash target at P3, registered
  input logic stash_early_drop_i,
  input logic stash_named_i,
  input logic stash_covered_i,
  input logic stash_owner_i,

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
    ROW_EVICT_TAKE_MISS,
    ROW_CLEAN_SHARED,
    ROW_INVALIDATE,
    ROW_EXCL_FAIL,
    ROW_BACKINV_HIT,
    ROW_COMPLETE_SHARED,
    ROW_COMPLETE_CLEAN,
    ROW_COMPLETE_GRANT,
    ROW_STASH_OWN,
    ROW_STASH_SHARE,
    ROW_STASH_FREE,
    ROW_STASH_ADD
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
  logic miss_broadcast;
  line_state_e owner_kept;

  sharer_t add_requester;
  sharer_t remove_requester;
  sharer_t add_owner;
  sharer_t requester_alone;
  logic named;
  logic covered;
  logic rest_empty;
  mig_t mig_next;
  logic dirty_read;
  logic upgrade_nonowner;
  logic wasted_grant;

  // ENTRY VIEW
  assign opcode = op_i.req.opcode;
  assign requester = op_i.req.src;
  assign owner = entry_i.body.owner;
  assign state = hit_i ? entry_i.tag.state : DIR_I;
  assign lookup = (op_i.kind == PIPE_LOOKUP);
  assign complete = (op_i.kind == PIPE_COMPLETE);
  assign has_owner = (state == DIR_SD) || (state == DIR_UX);
  assign owner_is_requester = has_owner && (owner == requester);
  assign owner_other = has_owner && !owner_is_requester;
  assign owner_kept = op_i.snp.owner_kept;

  assign read_shared = (opcode == REQ_READ_SHARED);
  assign read_op = read_shared || (opcode == REQ_READ_EXCL);
  assign once_op = (opcode == REQ_READ_ONCE) || (opcode == REQ_CLEAN_SHARED);
  assign unique_op = (opcode == REQ_READ_UNIQUE) || (opcode == REQ_UPGRADE) ||
                     (opcode == REQ_STORE_EXCL);
  assign home_write = (opcode == REQ_WRITE_UNIQUE_FULL) || (opcode == REQ_WRITE_UNIQUE_PTL) ||
                      (opcode == REQ_ATOMIC);

  // Each instance serves only some outputs of the shared encoder and detector
  /* verilator lint_off PINCONNECTEMPTY */
  fb_sharer_enc u_requester_enc (
    .sharers_i(entry_i.body.sharers),
    .agent_i  (requester),
    .add_o    (add_requester),
    .remove_o (remove_requester),
    .named_o  (named),
    .covered_o(covered),
    .empty_o  (sharers_empty),
    .expand_o ()
  );

  fb_sharer_enc u_rest_enc (
    .sharers_i(remove_requester),
    .agent_i  (requester),
    .add_o    (),
    .remove_o (),
    .named_o  (),
    .covered_o(),
    .empty_o  (rest_empty),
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
  logic stash;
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
    .op_i              (op_i),
    .hit_i             (hit_i),
    .entry_i           (entry_i),
    .tag_lost_i        (tag_lost_i),
    .requester_alone_i (requester_alone),
    .requester_sharer_i(covered),
    .early_drop_i      (stash_early_drop_i),
    .named_i           (stash_named_i),
    .covered_i         (stash_covered_i),
    .owner_i           (stash_owner_i),
    .own_o             (stash_own),
    .alloc_o           (stash_alloc),
    .share_o           (stash_share),
    .free_o            (stash_free),
    .add_o             (stash_add),
    .added_o           (target_added),
    .share_sharers_o   (share_sharers),
    .share_targets_o   (share_targets),
    .stash_o           (stash),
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

  assign requester_named = owner_is_requester || (hit_i && named);
  assign requester_covered = owner_is_requester || (hit_i && covered);
  assign others_in_sharers = hit_i && !rest_empty;
  assign other_holder = owner_other || others_in_sharers;
  assign any_holder = other_holder || requester_covered;
  assign only_owner = owner_other && !others_in_sharers && !requester_covered;
  assign grant_pending = (state == DIR_UX) && owner_other && entry_i.body.mig.mig_grant;

  // MIGRATORY
  /* verilator lint_off PINCONNECTEMPTY */
  fb_migratory u_migratory_check (
    .mig_i             (entry_i.body.mig),
    .enable_i          (migratory_enable_i),
    .threshold_i       (migratory_threshold_i),
    .dirty_read_i      (1'b0),
    .upgrade_nonowner_i(1'b0),
    .grant_i           (1'b0),
    .wasted_grant_i    (1'b0),
    .mig_o             (),
    .migrate_o         (migrate)
  );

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
              if (!hit_i) row = read_shared ? ROW_ALLOC_UNIQUE : ROW_ALLOC_SHARED;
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
              else if (!hit_i && tag_lost_i) row = ROW_EVICT_TAKE_MISS;
              else row = ROW_REPLY;
            end
            REQ_READ_ONCE, REQ_CLEAN_SHARED: begin
              row = has_owner ? ROW_CLEAN_SHARED : ROW_REPLY;
            end
            REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: begin
              row = stash_own ? ROW_STASH_OWN : ROW_INVALIDATE;
            end
            REQ_ATOMIC, REQ_CLEAN_INVALID: begin
              row = ROW_INVALIDATE;
            end
            REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE: begin
              row = stash_own ? ROW_STASH_OWN : stash_share ? ROW_STASH_SHARE : ROW_NOP;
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
        else if (stash_free) row = ROW_STASH_FREE;
        else if (stash_add) row = ROW_STASH_ADD;
      end
      PIPE_BI_RETIRE: begin
        if (state == DIR_SA) row = ROW_BACKINV_HIT;
      end
      default: row = ROW_NOP;
    endcase
  end

  // A miss in a tag-lost set broadcasts SnpCleanInvalid for its own line first, because
  // the lost entry may have named a dirty owner. Evictions need no data and skip it.
  assign miss_broadcast = lookup && !hit_i && tag_lost_i && (row != ROW_EXCL_FAIL) &&
                          (opcode != REQ_EVICT_CLEAN) && (opcode != REQ_EVICT_DIRTY) &&
                          (opcode <= REQ_ATOMIC);

  // ROW OUTPUTS
  always_comb begin
    write_o = 1'b0;
    alloc_o = 1'b0;
    bi_hit_o = 1'b0;
    entry_o = entry_i;
    entry_o.tag.tag = line_tag(op_i.req.line);

    data_src_o = DATA_NONE;
    need_comp_pass_o = 1'b0;
    need_comp_ack_o = 1'b0;
    cancel_spec_o = 1'b0;
    write_memory_o = 1'b0;
    strobed_write_o = 1'b0;
    rsp_op_o = RSP_COMP;
    grant_o = ST_I;
    rsp_err_o = 1'b0;

    snoop_valid_o = 1'b0;
    snoop_job_o = '0;
    snoop_job_o.slot = op_i.slot;
    snoop_job_o.line = op_i.req.line;
    snoop_job_o.owner = owner;
    snoop_job_o.sharers = entry_i.body.sharers;
    snoop_job_o.exclude = requester;
    snoop_job_o.fwd_agent = requester;
    snoop_job_o.fwd_txn_id = op_i.req.txn_id;

    mon_update_valid_o = 1'b0;
    mon_update_o.kind = MON_NONE;
    mon_update_o.agent = (stash && !home_write) ? op_i.req.stash_tgt : requester;
    mon_update_o.line = op_i.req.line;

    unique case (row)
      ROW_ALLOC_UNIQUE: begin
        write_o = 1'b1;
        alloc_o = 1'b1;
        entry_o.tag.state = DIR_UX;
        entry_o.body = '0;
        entry_o.body.owner = requester;
        data_src_o = DATA_MEMORY;
        need_comp_ack_o = 1'b1;
        grant_o = ST_E;
      end
      ROW_ALLOC_SHARED: begin
        write_o = 1'b1;
        alloc_o = 1'b1;
        entry_o.tag.state = DIR_SC;
        entry_o.body = '0;
        entry_o.body.sharers = requester_alone;
        data_src_o = DATA_MEMORY;
        need_comp_ack_o = 1'b1;
        grant_o = ST_S;
      end
      ROW_SHARED_ADD: begin
        write_o = 1'b1;
        entry_o.body.sharers = add_requester;
        data_src_o = DATA_MEMORY;
        need_comp_ack_o = 1'b1;
        grant_o = ST_S;
      end
      ROW_SHARED_FWD: begin
        // A covered requester is snooped too, so the owner is no longer the only
        // target and the home supplies the data.
        write_o = 1'b1;
        entry_o.tag.state = DIR_SD;
        entry_o.body.sharers = add_requester;
        snoop_valid_o = 1'b1;
        snoop_job_o.opcode = requester_covered ? SNP_SHARED : SNP_SHARED_FWD;
        snoop_job_o.include_owner = 1'b1;
        snoop_job_o.include_sharers = requester_covered;
        snoop_job_o.sharers = requester_alone;
        data_src_o = requester_covered ? DATA_HOME_AFTER_SNOOP : DATA_FORWARD;
        need_comp_pass_o = 1'b1;
        need_comp_ack_o = 1'b1;
        cancel_spec_o = !requester_covered;
        write_memory_o = 1'b1;
        grant_o = ST_S;
      end
      ROW_SHARED_OWNER: begin
        write_o = 1'b1;
        entry_o.tag.state = DIR_SC;
        entry_o.body.owner = '0;
        entry_o.body.sharers = add_requester;
        snoop_valid_o = 1'b1;
        snoop_job_o.opcode = SNP_SHARED;
        snoop_job_o.include_owner = 1'b1;
        data_src_o = DATA_HOME_AFTER_SNOOP;
        need_comp_ack_o = 1'b1;
        write_memory_o = 1'b1;
        grant_o = ST_S;
      end
      ROW_SHARED_MIGRATE: begin
        write_o = 1'b1;
        entry_o.tag.state = DIR_UX;
        entry_o.body.owner = requester;
        entry_o.body.sharers = '0;
        entry_o.body.mig = mig_next;
        entry_o.body.mig.dirty_read = 1'b0;
        snoop_valid_o = 1'b1;
        snoop_job_o.opcode = only_owner ? SNP_UNIQUE_FWD_CLEAN : SNP_UNIQUE;
        snoop_job_o.include_owner = 1'b1;
        snoop_job_o.include_sharers = !only_owner;
        data_src_o = only_owner ? DATA_FORWARD : DATA_HOME_AFTER_SNOOP;
        need_comp_pass_o = grant_pending;
        need_comp_ack_o = 1'b1;
        cancel_spec_o = only_owner;
        write_memory_o = 1'b1;
        grant_o = ST_E;
      end
      ROW_UNIQUE: begin
        // A UX owner holding a migratory grant keeps the flag as a mark until the
        // completion pass has seen whether it was still clean.
        write_o = 1'b1;
        entry_o.tag.state = DIR_UX;
        entry_o.body.owner = requester;
        entry_o.body.sharers = '0;
        entry_o.body.mig = mig_next;
        entry_o.body.mig.dirty_read = 1'b0;
        entry_o.body.mig.mig_grant = grant_pending;
        snoop_valid_o = any_holder;
        snoop_job_o.opcode = only_owner ? SNP_UNIQUE_FWD : SNP_UNIQUE;
        snoop_job_o.include_owner = has_owner;
        snoop_job_o.include_sharers = !only_owner;
        data_src_o = only_owner ? DATA_FORWARD : any_holder ? DATA_HOME_AFTER_SNOOP : DATA_MEMORY;
        need_comp_pass_o = grant_pending;
        need_comp_ack_o = 1'b1;
        cancel_spec_o = only_owner;
        write_memory_o = any_holder;
        grant_o = ST_E;
      end
      ROW_UPGRADE: begin
        write_o = 1'b1;
        entry_o.tag.state = DIR_UX;
        entry_o.body.owner = requester;
        entry_o.body.sharers = '0;
        entry_o.body.mig = mig_next;
        entry_o.body.mig.dirty_read = 1'b0;
        entry_o.body.mig.mig_grant = 1'b0;
        snoop_valid_o = other_holder;
        snoop_job_o.opcode = SNP_UNIQUE;
        snoop_job_o.include_owner = owner_other;
        snoop_job_o.include_sharers = 1'b1;
        snoop_job_o.exclude_valid = 1'b1;
        need_comp_ack_o = 1'b1;
        cancel_spec_o = 1'b1;
        write_memory_o = other_holder;
        grant_o = owner_is_requester ? ST_M : ST_E;
      end
      ROW_EVICT_REMOVE: begin
        write_o = 1'b1;
        if (owner_is_requester) begin
          entry_o.body.owner = '0;
          entry_o.tag.state  = ((state == DIR_SD) && !sharers_empty) ? DIR_SC : DIR_I;
        end else begin
          entry_o.body.sharers = remove_requester;
          if ((state == DIR_SC) && rest_empty) begin
            entry_o.tag.state = DIR_I;
          end
        end
      end
      ROW_EVICT_TAKE: begin
        write_o = 1'b1;
        entry_o.body.owner = '0;
        entry_o.tag.state = ((state == DIR_SD) && !sharers_empty) ? DIR_SC : DIR_I;
        rsp_op_o = RSP_COMP_DBID;
        data_src_o = DATA_FROM_REQUESTER;
        write_memory_o = 1'b1;
        strobed_write_o = 1'b1;
      end
      ROW_EVICT_TAKE_MISS: begin
        rsp_op_o = RSP_COMP_DBID;
        data_src_o = DATA_FROM_REQUESTER;
        write_memory_o = 1'b1;
        strobed_write_o = 1'b1;
      end
      ROW_CLEAN_SHARED: begin
        snoop_valid_o = 1'b1;
        snoop_job_o.opcode = SNP_CLEAN_SHARED;
        snoop_job_o.include_owner = 1'b1;
        snoop_job_o.include_sharers = requester_covered && !owner_is_requester;
        snoop_job_o.sharers = requester_alone;
        need_comp_pass_o = 1'b1;
        write_memory_o = 1'b1;
        if (opcode == REQ_READ_ONCE) begin
          data_src_o = DATA_HOME_AFTER_SNOOP;
        end
      end
      ROW_INVALIDATE: begin
        write_o = hit_i;
        entry_o = '0;
        snoop_valid_o = any_holder;
        snoop_job_o.opcode = (opcode == REQ_CLEAN_INVALID) ? SNP_CLEAN_INVALID : SNP_UNIQUE;
        snoop_job_o.include_owner = has_owner;
        snoop_job_o.include_sharers = 1'b1;
        write_memory_o = any_holder;
        if (home_write) begin
          rsp_op_o = RSP_COMP_DBID;
          data_src_o = DATA_FROM_REQUESTER;
          write_memory_o = 1'b1;
          strobed_write_o = !any_holder && (opcode != REQ_ATOMIC);
          cancel_spec_o = (opcode != REQ_ATOMIC);
        end
      end
      ROW_EXCL_FAIL: begin
        rsp_op_o = RSP_EXCL_FAIL;
      end
      ROW_BACKINV_HIT: begin
        bi_hit_o = 1'b1;
      end
      ROW_COMPLETE_SHARED: begin
        write_o = 1'b1;
        entry_o.body.mig = mig_next;
        entry_o.body.mig.mig_grant = 1'b0;
        unique case (owner_kept)
          ST_S: begin
            entry_o.tag.state = DIR_SC;
            entry_o.body.owner = '0;
            entry_o.body.sharers = add_owner;
          end
          ST_I: begin
            entry_o.tag.state  = sharers_empty ? DIR_I : DIR_SC;
            entry_o.body.owner = '0;
          end
          default: begin
          end
        endcase
      end
      ROW_COMPLETE_CLEAN: begin
        write_o = 1'b1;
        entry_o.body.mig = mig_next;
        if (owner_other) begin
          entry_o.body.mig.mig_grant = 1'b0;
        end
        unique case (owner_kept)
          ST_S: begin
            entry_o.tag.state = DIR_SC;
            entry_o.body.owner = '0;
            entry_o.body.sharers = add_owner;
          end
          ST_I: begin
            entry_o.tag.state  = sharers_empty ? DIR_I : DIR_SC;
            entry_o.body.owner = '0;
          end
          default: begin
          end
        endcase
      end
      ROW_COMPLETE_GRANT: begin
        write_o = 1'b1;
        entry_o.body.mig = mig_next;
        entry_o.body.mig.mig_grant = read_shared;
      end
      ROW_STASH_OWN: begin
        // Over a hit the counter stays, and the flags go as for any new owner
        write_o = 1'b1;
        entry_o.tag.state = DIR_UX;
        entry_o.body.owner = op_i.req.stash_tgt;
        entry_o.body.sharers = '0;
        entry_o.body.mig.dirty_read = 1'b0;
        entry_o.body.mig.mig_grant = 1'b0;
        if (!hit_i) begin
          entry_o.body.mig = '0;
        end
        snoop_valid_o = any_holder;
        snoop_job_o.opcode = hit_i ? SNP_UNIQUE : SNP_SHARED;
        snoop_job_o.include_owner = has_owner;
        snoop_job_o.include_sharers = hit_i;
        if (home_write) begin
          rsp_op_o = RSP_COMP_DBID;
          data_src_o = DATA_FROM_REQUESTER;
          cancel_spec_o = (opcode == REQ_WRITE_UNIQUE_FULL);
        end else begin
          write_memory_o = any_holder;
        end
      end
      ROW_STASH_SHARE: begin
        write_o = 1'b1;
        entry_o.tag.state = DIR_SC;
        entry_o.body.owner = '0;
        entry_o.body.sharers = add_owner;
        snoop_valid_o = 1'b1;
        snoop_job_o.opcode = SNP_SHARED;
        snoop_job_o.include_owner = 1'b1;
        snoop_job_o.include_sharers = share_sharers;
        snoop_job_o.sharers = share_targets;
        write_memory_o = 1'b1;
      end
      ROW_STASH_FREE: begin
        write_o = 1'b1;
        entry_o = '0;
      end
      ROW_STASH_ADD: begin
        write_o = 1'b1;
        entry_o.body.sharers = target_added;
      end
      ROW_REPLY: begin
        rsp_err_o = lookup && (opcode > REQ_ATOMIC);
        if (lookup && (opcode == REQ_READ_ONCE)) begin
          data_src_o = DATA_MEMORY;
        end
      end
      default: begin
      end
    endcase

    // The answer of a completion pass follows from the request and the snoop summary
    // alone, because an entry that turned SA meanwhile no longer shows the first pass.
    if (complete) begin
      write_memory_o = op_i.snp.data_to_home;
      if (read_op || unique_op) begin
        data_src_o = op_i.snp.forwarded ? DATA_FORWARD : DATA_HOME_AFTER_SNOOP;
        need_comp_ack_o = 1'b1;
        grant_o = (unique_op || (read_shared && (state == DIR_UX) && owner_is_requester)) ?
                  ST_E : ST_S;
      end else if (opcode == REQ_READ_ONCE) begin
        data_src_o = DATA_HOME_AFTER_SNOOP;
      end
    end

    // A write stash goes to memory only when it is dropped at its offer pass, and then as the
    // plain write would write it. The answer pass of a decline leaves the write to the tracker.
    if (complete && stash) begin
      write_memory_o  = home_write ? stash_drop : (op_i.snp.data_to_home && !op_i.snp.stash_answered);
      strobed_write_o = home_write && stash_drop && op_i.stash_read_err;
    end

    // A dropped StashOnce reads nothing
    if (lookup && stash && !home_write && stash_drop) begin
      cancel_spec_o = 1'b1;
    end

    if (stash_after_snoops) begin
      need_comp_pass_o = 1'b1;
    end

    // Kept out of the row, because the replay decision waits for it
    if (stash_alloc) begin
      alloc_o = 1'b1;
    end

    // Stash offer, one target. The rows leave the opcode zero and the job empty wherever an
    // offer goes, so the offer is ORed in and adds no select to the late opcode.
    if (stash_offer) begin
      snoop_valid_o = 1'b1;
      snoop_job_o.opcode = snp_op_e'(snoop_job_o.opcode | offer_opcode);
      snoop_job_o.include_owner = 1'b1;
      snoop_job_o.owner = op_i.req.stash_tgt;
      snoop_job_o.fwd_agent = '0;
      snoop_job_o.fwd_txn_id = '0;
    end

    // Tag-lost overlay
    if (miss_broadcast) begin
      snoop_valid_o = 1'b1;
      snoop_job_o.opcode = SNP_CLEAN_INVALID;
      snoop_job_o.broadcast = 1'b1;
      snoop_job_o.include_owner = 1'b0;
      snoop_job_o.include_sharers = 1'b0;
      snoop_job_o.exclude_valid = 1'b0;
      write_memory_o = 1'b1;
      strobed_write_o = 1'b0;
      if (data_src_o == DATA_MEMORY) begin
        data_src_o = DATA_HOME_AFTER_SNOOP;
      end
    end

    // Monitors
    if (lookup && (opcode == REQ_READ_EXCL) && (row != ROW_BACKINV_HIT)) begin
      mon_update_valid_o = 1'b1;
      mon_update_o.kind  = MON_ARM;
    end else if (((row == ROW_ALLOC_UNIQUE) || (row == ROW_SHARED_MIGRATE) ||
                  (row == ROW_UNIQUE) || (row == ROW_UPGRADE) ||
                  ((row == ROW_INVALIDATE) && home_write))) begin
      mon_update_valid_o = 1'b1;
      mon_update_o.kind  = MON_CLEAR_LINE;
    end else if (stash_clear_all) begin
      mon_update_valid_o = 1'b1;
      mon_update_o.kind  = MON_CLEAR_ALL;
    end else if (stash_clear_others) begin
      mon_update_valid_o = 1'b1;
      mon_update_o.kind  = MON_CLEAR_LINE;
    end
  end

  assign snoop_requester_o = snoop_valid_o &&
                             (snoop_job_o.broadcast ||
                              (!snoop_job_o.exclude_valid &&
                               ((snoop_job_o.include_owner && owner_is_requester) ||
                                (snoop_job_o.include_sharers && requester_covered))));

  assign mig_grant_o = (row == ROW_SHARED_MIGRATE);
  assign mig_decay_o = wasted_grant && (entry_i.body.mig.counter != '0);

  logic unused_op;

  assign unused_op = ^{op_i.way, op_i.sweep, op_i.sweep_done_ways, op_i.req.offset, op_i.req.qos,
                       op_i.req.atomic_op, op_i.req.atomic_dword, op_i.req.stash_enabled,
                       op_i.snp.count};

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({op_i, hit_i, entry_i, tag_lost_i, mon_armed_i})) begin
      assert (!(alloc_o && hit_i));
      assert (!(bi_hit_o && (write_o || snoop_valid_o)));
      assert (!(snoop_valid_o && snoop_job_o.exclude_valid && snoop_requester_o));

      // Stash
      assert ($onehot0({stash_offer_o, stash_after_snoops_o, stash_drop_o}));
      assert (!stash_offer_o ||
              (snoop_valid_o && snoop_job_o.include_owner && !snoop_job_o.include_sharers &&
               !snoop_job_o.broadcast && !snoop_job_o.exclude_valid &&
               (snoop_job_o.owner == op_i.req.stash_tgt) &&
               (snoop_job_o.opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE})));
      assert (!stash_after_snoops_o || need_comp_pass_o);
      assert (!stash_offer_o || !snoop_requester_o);
      assert (!(stash_drop_o && lookup && !home_write) ||
              !(write_o || alloc_o || snoop_valid_o || mon_update_valid_o));
      assert (!(stash_drop_o && lookup && home_write) ||
              ((row == ROW_INVALIDATE) && !alloc_o && (!write_o || (entry_o.tag.state == DIR_I))));
      assert (!(stash_drop_o && complete) ||
              (!alloc_o && (!write_o || (entry_o.tag.state == DIR_I))));
    end
  end
`endif

endmodule
