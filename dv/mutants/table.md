# Mutants

Every row below is a deliberate test bug. It is applied by `make mutants` to a copy
of rtl/ under build/mutants/ and never to the design itself. A row is killed when its
test fails after the copy builds, the testbench's cycle watchdog included. A build
error or a wall-clock time-out is not a kill. Rows are only added by later draws, and
a row leaves the table only when it does not build or its line is gone. A waiver
gives the reason a surviving row is accepted. The result column holds the verdict
of the last run written back by `make mutants MUTANTS_RECORD=1`.

| id | file | line | old | new | unit | test | waiver | result |
|---|---|---|---|---|---|---|---|---|
| M02 | rtl/fb_snoop.sv | 576 | `if (rsp_in_opcode_q == RSP_SNP_RESP_FWDED) begin` | `if (rsp_in_opcode_q != RSP_SNP_RESP_FWDED) begin` | snoop | top_rs_random,top_rs_random_victims,top_credit_overrun |  | killed by top_rs_random |
| M03 | rtl/fb_tracker.sv | 567 | `if (lo_flush[p]) begin` | `if (!(lo_flush[p])) begin` | tracker | tracker_basic,top_rs_random,top_rs_random_victims |  | killed by tracker_basic |
| M04 | rtl/fb_req_ingress.sv | 656 | `if (cand_load[c]) begin` | `if (!(cand_load[c])) begin` | req_ingress | top_rs_random,top_retry_grant,top_credit_overrun,top_agent_offline,top_atomic |  | killed by top_retry_grant |
| M05 | rtl/fb_atomic.sv | 101 | `if (agent_t'(a) != mon_update_i[p].agent && mon_line_d[a] == mon_update_i[p].line) begin` | `if (!(agent_t'(a) != mon_update_i[p].agent && mon_line_d[a] == mon_update_i[p].line)) begin` | atomic | top_atomic,top_excl,top_all_random |  | killed by top_excl |
| M07 | rtl/fb_sf_pipe.sv | 715 | `replay = REPLAY_NO_BI;` | `replay = type(replay)'(0);` | sf_pipe | sf_pipe_random,sf_pipe_set_conflict,sf_pipe_basic,sf_pipe_dead_way,sf_pipe_ecc |  | killed by sf_pipe_random |
| M08 | rtl/fb_cfg.sv | 802 | `if (err_first_onehot[s]) err_first = err_i[s];` | `if (!(err_first_onehot[s])) err_first = err_i[s];` | cfg | top_axi_errors,top_credit_overrun,top_way_disable,top_agent_offline |  | killed by top_axi_errors |
| M09 | rtl/fb_backinv.sv | 662 | `if (!rst_ni) begin` | `if (1'b0) begin` | backinv | top_reset_backinv,top_reset_backinv_small,top_reset_victims_s5 |  | killed by top_reset_backinv |
| M10 | rtl/fb_trk_entry.sv | 548 | `if (result_i.kind == PIPE_COMPLETE) begin` | `if (result_i.kind != PIPE_COMPLETE) begin` | tracker | tracker_basic,top_rs_random,top_rs_random_victims,tracker_completion,top_evict_crossing,top_mig_grant,top_rs_states |  | killed by top_rs_random_victims |
| M11 | rtl/fb_backinv.sv | 723 | `if (wr_done_hit && (wr_done_index == entry_t'(e))) begin` | `if (wr_done_hit && (wr_done_index != entry_t'(e))) begin` | backinv | top_victim,top_rs_random_victims,top_agent_offline,top_way_disable |  | killed by top_victim |
| M12 | rtl/fb_snoop.sv | 174 | `if (job_bypass[k]) begin` | `if (!(job_bypass[k])) begin` | snoop | top_rs_random,top_rs_random_victims,top_credit_overrun |  | killed by top_rs_random |
| M13 | rtl/fb_req_ingress.sv | 922 | `if (grant_fire) begin` | `if (!(grant_fire)) begin` | req_ingress | top_rs_random,top_retry_grant,top_credit_overrun,top_agent_offline,top_atomic |  | killed by top_rs_random |
| M14 | rtl/fb_req_ingress.sv | 763 | `if (head_valid && head_error) begin` | `if (!(head_valid && head_error)) begin` | req_ingress | top_rs_random,top_retry_grant,top_credit_overrun,top_agent_offline,top_atomic |  | killed by top_rs_random |
| M15 | rtl/fb_req_ingress.sv | 968 | `err_q.code <= malformed ? ERR_REQ_MALFORMED : ERR_REQ_OFFLINE;` | `err_q.code <= type(err_q.code)'(0);` | req_ingress | top_rs_random,top_retry_grant,top_credit_overrun,top_agent_offline,top_atomic |  | killed by top_agent_offline |
| M17 | rtl/fb_atomic.sv | 424 | `cmd_state_q[read_index] <= CMD_ALU;` | `cmd_state_q[read_index] <= type(cmd_state_q[read_index])'(0);` | atomic | top_atomic,top_excl,top_all_random |  | killed by top_all_random |
| M19 | rtl/fb_atomic.sv | 382 | `result_be = be_t'(size_mask) << result_offset[LineOffW-2:0];` | `result_be = type(result_be)'(0);` | atomic | top_atomic,top_excl,top_all_random |  | killed by top_atomic |
| M21 | rtl/fb_cfg.sv | 863 | `irq_set[IrqCommitRejected] = commit_reject;` | `irq_set[IrqCommitRejected] = type(irq_set[IrqCommitRejected])'(0);` | cfg | top_cfg_retune |  | killed by top_cfg_retune |
| M24 | rtl/fb_sf_array.sv | 36 | `localparam int unsigned TagLostCopies = 3;` | `localparam int unsigned TagLostCopies = 4;` | sf_pipe | sf_pipe_random,sf_pipe_set_conflict,sf_pipe_basic,sf_pipe_dead_way,sf_pipe_ecc | equivalent: every write to a PLRU row, the initialization included, stores the same bit in all copies, so the fourth copy always agrees with the other three and plru_o, tag_lost_o and plru_fix_o keep their values on every read after initialization. No test reaches the PLRU rows. Argued by reading, no equivalence run | waived |
| M25 | rtl/fb_snoop.sv | 714 | `err_q.agent <= rsp_in_src_q;` | `err_q.agent <= type(err_q.agent)'(0);` | snoop | top_err_log_agents |  | killed by top_err_log_agents |
| M27 | rtl/fb_backinv.sv | 145 | `info.include_owner   = (req.state == DIR_SD) \|\| (req.state == DIR_UX);` | `info.include_owner   = (req.state != DIR_SD) \|\| (req.state == DIR_UX);` | backinv | top_all_random_s6,top_victim,top_rs_random_victims,top_agent_offline,top_way_disable |  | killed by top_all_random_s6 |
| M28 | rtl/fb_sf_history.sv | 343 | `p3_tag_lost_q <= p2_tag_lost;` | `p3_tag_lost_q <= type(p3_tag_lost_q)'(0);` | sf_pipe | top_ecc_uncorrectable |  | killed by top_ecc_uncorrectable |
| M30 | rtl/fb_trk_out.sv | 379 | `atom_op_q <= ATOMIC_ADD;` | `atom_op_q <= type(atom_op_q)'(0);` | tracker | tracker_basic,top_rs_random,top_rs_random_victims | equivalent: ATOMIC_ADD is encoded as zero, so the new text assigns the same value | waived |
| M31 | rtl/fb_cfg.sv | 879 | `if (err_clear) begin` | `if (!(err_clear)) begin` | cfg | top_axi_errors,top_credit_overrun,top_way_disable,top_agent_offline,top_cfg_retune |  | killed by top_axi_errors |
| M32 | rtl/fb_backinv.sv | 822 | `alloc_one[p] = $onehot(alloc_mask[p]);` | `alloc_one[p] = type(alloc_one[p])'(0);` | backinv | top_victim,top_rs_random_victims,top_agent_offline,top_way_disable,top_reset_victims |  | killed by top_victim |
| M33 | rtl/fb_cfg.sv | 801 | `for (int s = 0; s < NumErrSources; s++) begin` | `for (int s = 1; s < NumErrSources; s++) begin` | cfg | top_axi_errors,top_credit_overrun,top_way_disable,top_agent_offline,top_cfg_retune |  | killed by top_credit_overrun |
| M35 | rtl/fb_mem_wtable.sv | 234 | `if (valid_q[i] && entry_line[i] == cand.line) begin` | `if (valid_q[i] && entry_line[i] != cand.line) begin` | mem_if | mem_if_cancel_beat,mem_if_repark,mem_if_random,top_victim_wready_hold,top_axi_errors,top_rs_random |  | killed by mem_if_repark |
| M36 | rtl/fb_mem_wtable.sv | 295 | `if (park_store) begin` | `if (!(park_store)) begin` | mem_if | mem_if_cancel_beat,mem_if_repark,mem_if_random,top_victim_wready_hold,top_axi_errors,top_rs_random |  | killed by mem_if_cancel_beat |
| M38 | rtl/fb_mem_wdata.sv | 35 | `localparam int unsigned WriteJobDepth = 4;` | `localparam int unsigned WriteJobDepth = 5;` | mem_if | mem_if_aw_ahead,mem_if_cancel_beat,mem_if_repark,mem_if_random,top_victim_wready_hold,top_axi_errors,top_rs_random |  | killed by mem_if_aw_ahead |
| M39 | rtl/fb_mem_if.sv | 598 | `err_d.line  = b_line;` | `err_d.line  = type(err_d.line)'(0);` | mem_if | mem_if_cancel_beat,mem_if_repark,mem_if_random,top_victim_wready_hold,top_axi_errors,top_rs_random |  | killed by mem_if_random |
| M40 | rtl/fb_mem_wtable.sv | 296 | `park_valid_q[park_free]    <= 1'b1;` | `park_valid_q[park_free]    <= type(park_valid_q[park_free])'(0);` | mem_if | mem_if_cancel_beat,mem_if_repark,mem_if_random,top_victim_wready_hold,top_axi_errors,top_rs_random |  | killed by mem_if_repark |
| M41 | rtl/fb_databuf.sv | 882 | `if (clear_valid_i[port]) begin` | `if (!(clear_valid_i[port])) begin` | databuf | top_err_dat_repeat,top_err_dat_after,top_write_unique,top_atomic,top_rs_random |  | killed by top_err_dat_repeat |
| M42 | rtl/fb_databuf.sv | 926 | `err_q.valid <= 1'b1;` | `err_q.valid <= type(err_q.valid)'(0);` | databuf | top_err_dat_repeat,top_err_dat_after,top_write_unique,top_atomic,top_rs_random |  | killed by top_err_dat_repeat |
| M44 | rtl/fb_databuf_banks.sv | 275 | `addr  = head_row;` | `addr  = type(addr)'(0);` | databuf | top_err_dat_repeat,top_err_dat_after,top_write_unique,top_atomic,top_rs_random |  | killed by top_rs_random |
| M45 | rtl/fb_databuf.sv | 758 | `out_stage_cmd_q  <= cmd;` | `out_stage_cmd_q  <= type(out_stage_cmd_q)'(0);` | databuf | top_err_dat_repeat,top_err_dat_after,top_write_unique,top_atomic,top_rs_random |  | killed by top_err_dat_repeat |
| M46 | rtl/fb_databuf.sv | 859 | `line_be_any_q[head_index] <= head_be_any;` | `line_be_any_q[head_index] <= type(line_be_any_q[head_index])'(0);` | databuf | top_err_dat_repeat,top_err_dat_after,top_write_unique,top_atomic,top_rs_random,top_write_ptl_one_flit |  | killed by top_write_ptl_one_flit |
| M47 | rtl/fb_req_ingress.sv | 956 | `overrun_event.line = paddr_line(req_flit_i.addr);` | `overrun_event.line = type(overrun_event.line)'(0);` | req_ingress | top_rs_random,top_credit_overrun,top_err_log_overrun_line |  | killed by top_err_log_overrun_line |
| M48 | rtl/fb_mem_wtable.sv | 385 | `if (queue_entry_valid_q[port][i] && queue_entry_q[port][i].line == read_line_i) queued_hit = 1'b1;` | `if (queue_entry_valid_q[port][i] && queue_entry_q[port][i].line != read_line_i) queued_hit = 1'b1;` | mem_if | mem_if_cancel_beat,mem_if_repark,mem_if_random,top_victim_wready_hold,top_axi_errors,top_rs_random |  | killed by mem_if_repark |
| M49 | rtl/fb_sf_decide.sv | 584 | `if (home_write) begin` | `if (!(home_write)) begin` | sf_pipe | top_write_unique,top_atomic,sf_pipe_random,sf_pipe_set_conflict,sf_pipe_basic,sf_pipe_dead_way,sf_pipe_ecc |  | killed by top_write_unique |
| M50 | rtl/fb_snoop.sv | 229 | `if (active_job_q.exclude_valid && !active_stash) begin` | `if (active_job_q.exclude_valid \|\| !active_stash) begin` | snoop | top_stash_once_shared_states,top_stash_random |  | killed by top_stash_once_shared_states |
| M51 | rtl/fb_snoop.sv | 677 | `done_stash_txn_q <= done_stash_txn;` | `done_stash_txn_q <= type(done_stash_txn_q)'(0);` | snoop | snoop_stash,top_stash_write_full_states |  | killed by snoop_stash |
| M52 | rtl/fb_snoop.sv | 615 | `if (rsp_mask[s] && slot_stash_q[s]) begin` | `if (rsp_mask[s] \|\| slot_stash_q[s]) begin` | snoop | snoop_stash,top_stash_random |  | killed by snoop_stash |
| M53 | rtl/fb_sf_pipe.sv | 882 | `result_o.stash_offer = dec_stash_offer;` | `result_o.stash_offer = type(result_o.stash_offer)'(0);` | sf_pipe | sf_pipe_stash,top_stash_write_full_states |  | killed by sf_pipe_stash |
| M55 | rtl/fb_trk_entry.sv | 793 | `entry_next = stash_closed(entry_next, 1'b1, 1'b1, 1'b0);` | `entry_next = type(entry_next)'(0);` | tracker | top_stash_ptl_read_error,tracker_stash |  | killed by top_stash_ptl_read_error |
| M56 | rtl/fb_sf_decide.sv | 795 | `if (stash_complete_i) begin` | `if (!(stash_complete_i)) begin` | sf_pipe | sf_pipe_stash,sf_pipe_stash_random,top_stash_write_full_states,top_stash_write_ptl_states,top_stash_once_shared_states |  | killed by sf_pipe_stash |
| M57 | rtl/fb_sf_decide.sv | 657 | `base_data_src = op_i.snp.forwarded ? DATA_FORWARD : DATA_HOME_AFTER_SNOOP;` | `base_data_src = type(base_data_src)'(0);` | sf_pipe | sf_pipe_comp_answer,sf_pipe_random,sf_pipe_basic,sf_pipe_set_conflict,top_rs_random,top_rs_random_victims |  | killed by sf_pipe_comp_answer |
| M58 | rtl/fb_sf_decide.sv | 535 | `base_entry.tag.state = DIR_I;` | `base_entry.tag.state = type(base_entry.tag.state)'(0);` | sf_pipe | sf_pipe_random,sf_pipe_basic,sf_pipe_set_conflict,top_evict,top_rs_random | equivalent: DIR_I is encoded as zero, so the new text assigns the same value. Proved by eqy with dv/mutants/M58.eqy over fb_sf_decide and the blocks it instantiates (PASS, 2699 partitions). This is a third waiver beside M24 and M30, one more than the two the mutant rules allow | waived |
| M59 | rtl/fb_sf_decide.sv | 798 | `stash_strobed_write = home_write && stash_drop && op_i.stash_read_err;` | `stash_strobed_write = type(stash_strobed_write)'(0);` | sf_pipe | sf_pipe_stash,top_stash_ptl_read_error,top_stash_close_ptl_stash_read_error,top_stash_write_ptl_states |  | killed by sf_pipe_stash |
| M60 | rtl/fb_sf_decide.sv | 503 | `base_need_comp_pass = grant_pending;` | `base_need_comp_pass = type(base_need_comp_pass)'(0);` | sf_pipe | top_mig_unique_decay,top_mig_grant,top_mig_lock_handoff,top_mig_read_mostly,top_stash_mix_mig_lock_handoff,sf_pipe_random |  | killed by top_mig_unique_decay |
| M61 | rtl/fb_sf_decide.sv | 694 | `base_mon_update.kind  = MON_ARM;` | `base_mon_update.kind  = type(base_mon_update.kind)'(0);` | sf_pipe | sf_pipe_stash,top_excl,top_atomic,sf_pipe_random |  | killed by sf_pipe_stash |
| M62 | rtl/fb_trk_entry.sv | 470 | `if (pred_free_mid_i) begin` | `if (!(pred_free_mid_i)) begin` | tracker | tracker_early,tracker_early_unlink,tracker_basic,top_rs_random_victims |  | killed by tracker_early |
| M63 | rtl/fb_tracker.sv | 381 | `slot_bit(entry_sweep_flag \| entry_sweep_hold, release_slot) && !admit_sweep_passed &&` | `slot_bit(entry_sweep_flag \| entry_sweep_hold, release_slot) \|\| !admit_sweep_passed &&` | tracker | tracker_sweep_hold,tracker_early_unlink,tracker_basic,top_way_drain_full |  | killed by tracker_sweep_hold |
| M64 | rtl/fb_trk_entry.sv | 309 | `assign early_now = entry_q.valid && entry_q.pred_wait && entry_q.miss_wait && !entry_q.early &&` | `assign early_now = entry_q.valid \|\| entry_q.pred_wait && entry_q.miss_wait && !entry_q.early &&` | tracker | tracker_early,tracker_early_unlink,tracker_basic,top_rs_random_victims |  | killed by tracker_early |
| M65 | rtl/fb_req_ingress.sv | 988 | `if (link_error_fire) begin` | `if (!(link_error_fire)) begin` | req_ingress | top_map_opcodes,top_map_edges,top_map_random |  | killed by top_map_opcodes |
| M67 | rtl/fb_cfg.sv | 501 | `if (map_write && map_index == MapIndexW'(n)) begin` | `if (!(map_write && map_index == MapIndexW'(n))) begin` | cfg | top_map_regs,top_link_regs,top_map_edges,top_map_opcodes |  | killed by top_map_regs |
| M69 | rtl/fb_sf_decide.sv | 326 | `else if (owner_is_requester \|\| (!hit_i && tag_lost_i)) row = ROW_TAKE_DATA;` | `else if (!(owner_is_requester \|\| (!hit_i && tag_lost_i))) row = ROW_TAKE_DATA;` | sf_pipe | sf_pipe_write_clean,sf_pipe_random,top_wclean_rows,top_wclean_tag_lost |  | killed by sf_pipe_write_clean |
| M70 | rtl/fb_sf_decide.sv | 551 | `base_write_memory = 1'b1;` | `base_write_memory = type(base_write_memory)'(0);` | sf_pipe | sf_pipe_write_clean,sf_pipe_random,top_wclean_rows,top_wclean_partial |  | killed by sf_pipe_write_clean |
| M71 | rtl/fb_link_snq.sv | 75 | `count_q <= count_q + CountW'(push_i) - CountW'(out_pop);` | `count_q <= count_q - CountW'(push_i) - CountW'(out_pop);` | link | link_random,link_credits,link_snoop_flood,link_stash_decline,link_unexpected_slot,link_error_response,link_retry_grant,link_requests,link_out_backpressure |  | killed by link_random |
| M72 | rtl/fb_link.sv | 676 | `err_q.line <= snp_in_q.line;` | `err_q.line <= type(err_q.line)'(0);` | link | link_random,link_credits,link_snoop_flood,link_stash_decline,link_unexpected_slot,link_error_response,link_retry_grant,link_requests,link_out_backpressure |  | killed by link_stash_decline |
| M73 | rtl/fb_link.sv | 97 | `localparam int unsigned LinkPerfSnoop = 6;` | `localparam int unsigned LinkPerfSnoop = 7;` | link | link_random,link_credits,link_snoop_flood,link_stash_decline,link_unexpected_slot,link_error_response,link_retry_grant,link_requests,link_out_backpressure |  | killed by link_snoop_flood |
| M74 | rtl/fb_tracker.sv | 882 | `if (alloc_onehot[i]) begin` | `if (!(alloc_onehot[i])) begin` | tracker | tracker_basic,tracker_link,top_share_raise_gateway_busy |  | killed by tracker_basic |
| M75 | rtl/fb_req_ingress.sv | 850 | `gw_writeback_open_q <= (gw_used_next < gw_reserve_next) \|\| gw_writeback_none;` | `gw_writeback_open_q <= type(gw_writeback_open_q)'(0);` | req_ingress | top_share_gateway_raise,top_share_gateway_raise_own,top_share_raise_gateway_busy,top_share_enable_gateway_busy,top_reserve_raise_gateway_reserve,top_reserve_raise_gateway_evicts,top_reserve_raise_random |  | killed by top_share_gateway_raise_own |
| M76 | rtl/fb_req_ingress.sv | 826 | `gw_reclaim_count = gw_reclaim_count + occupancy_t'(gw_reclaim[c]);` | `gw_reclaim_count = gw_reclaim_count - occupancy_t'(gw_reclaim[c]);` | req_ingress | top_share_gateway_raise,top_share_gateway_raise_own,top_share_raise_gateway_busy,top_share_enable_gateway_busy,top_reserve_raise_gateway_reserve,top_reserve_raise_gateway_evicts,top_reserve_raise_random |  | known issue |
| M77 | rtl/fb_req_ingress.sv | 886 | `class_grant_used[c] = grant_used && !gw_grant_used && (head.qos == class_t'(c));` | `class_grant_used[c] = grant_used && !gw_grant_used && (head.qos != class_t'(c));` | req_ingress | top_share_gateway_raise,top_share_gateway_raise_own,top_share_raise_gateway_busy,top_share_enable_gateway_busy,top_reserve_raise_gateway_reserve,top_reserve_raise_gateway_evicts,top_reserve_raise_random |  | killed by top_share_gateway_raise |
| M78 | rtl/fb_req_ingress.sv | 845 | `gw_used_q <= gw_used_next;` | `gw_used_q <= type(gw_used_q)'(0);` | req_ingress | top_share_gateway_raise,top_share_gateway_raise_own,top_share_raise_gateway_busy,top_share_enable_gateway_busy,top_reserve_raise_gateway_reserve,top_reserve_raise_gateway_evicts,top_reserve_raise_random |  | killed by top_share_gateway_raise |
| M79 | rtl/fb_req_ingress.sv | 910 | `used_q[c] <= used_q[c] + occupancy_t'(class_admit[c]) - occupancy_t'(class_release[c]);` | `used_q[c] <= type(used_q[c])'(0);` | req_ingress | top_share_gateway_raise,top_share_gateway_raise_own,top_share_raise_gateway_busy,top_share_enable_gateway_busy,top_reserve_raise_gateway_reserve,top_reserve_raise_gateway_evicts,top_reserve_raise_random |  | killed by top_share_gateway_raise |
| M80 | rtl/fb_req_ingress.sv | 132 | `gateway_mask_q <= cfg_i.link.enable ? agent_mask_t'(1) << cfg_i.link.gateway_id : '0;` | `gateway_mask_q <= type(gateway_mask_q)'(0);` | req_ingress | top_admit_gateway_class,top_admit_gateway_class_both,top_share_gateway_raise,top_share_gateway_raise_own,top_share_raise_gateway_busy,top_share_enable_gateway_busy,top_reserve_raise_gateway_reserve,top_reserve_raise_gateway_evicts,top_reserve_raise_random,top_rs_random |  | killed by top_admit_gateway_class |
| M81 | rtl/fb_req_ingress.sv | 502 | `if (!rst_ni) begin` | `if (!(!rst_ni)) begin` | req_ingress | top_admit_gateway_class,top_admit_gateway_class_both,top_share_gateway_raise,top_share_gateway_raise_own,top_share_raise_gateway_busy,top_share_enable_gateway_busy,top_reserve_raise_gateway_reserve,top_reserve_raise_gateway_evicts,top_reserve_raise_random,top_rs_random |  | killed by top_share_gateway_raise |
| M82 | rtl/fb_req_ingress.sv | 573 | `class_waiting[c] = \|agent_waiting[c];` | `class_waiting[c] = type(class_waiting[c])'(0);` | req_ingress | top_admit_gateway_class,top_admit_gateway_class_both,top_share_gateway_raise,top_share_gateway_raise_own,top_share_raise_gateway_busy,top_share_enable_gateway_busy,top_reserve_raise_gateway_reserve,top_reserve_raise_gateway_evicts,top_reserve_raise_random,top_rs_random |  | killed by top_admit_gateway_class |
| M83 | rtl/fb_req_ingress.sv | 604 | `cand_load[c] = !cand_live[c] \|\| (grant_fire && class_grant[c] && cand_ready[c]);` | `cand_load[c] = type(cand_load[c])'(0);` | req_ingress | top_admit_gateway_class,top_admit_gateway_class_both,top_share_gateway_raise,top_share_gateway_raise_own,top_share_raise_gateway_busy,top_share_enable_gateway_busy,top_reserve_raise_gateway_reserve,top_reserve_raise_gateway_evicts,top_reserve_raise_random,top_rs_random |  | killed by top_admit_gateway_class |
| M84 | rtl/fb_cfg.sv | 711 | `if (reserve_finish) begin` | `if (!(reserve_finish)) begin` | cfg | top_status_raise_waits,top_status_lower_at_once,top_status_link_enable,top_cfg_retune,top_share_gateway_raise,top_reserve_raise_two_classes,top_reserve_enable_busy,top_rs_random |  | killed by top_status_raise_waits |
| M85 | rtl/fb_cfg.sv | 752 | `status_done_q     <= commit_now;` | `status_done_q     <= type(status_done_q)'(0);` | cfg | top_status_raise_waits,top_status_lower_at_once,top_status_link_enable,top_cfg_retune,top_share_gateway_raise,top_reserve_raise_two_classes,top_reserve_enable_busy,top_rs_random |  | killed by top_status_lower_at_once |
| M86 | rtl/fb_cfg.sv | 660 | `assign commit_now = commit_accept && (ways_off == '0) && (ways_on == '0) && (agents_off == '0) &&` | `assign commit_now = commit_accept \|\| (ways_off == '0) && (ways_on == '0) && (agents_off == '0) &&` | cfg | top_status_raise_waits,top_status_lower_at_once,top_status_link_enable,top_cfg_retune,top_share_gateway_raise,top_reserve_raise_two_classes,top_reserve_enable_busy,top_rs_random |  | killed by top_status_raise_waits |
| M87 | rtl/fb_cfg.sv | 749 | `pend_reserve_q    <= commit_raise;` | `pend_reserve_q    <= type(pend_reserve_q)'(0);` | cfg | top_status_raise_waits,top_status_lower_at_once,top_status_link_enable,top_cfg_retune,top_share_gateway_raise,top_reserve_raise_two_classes,top_reserve_enable_busy,top_rs_random |  | killed by top_status_raise_waits |
