class fb_tests_lost extends fb_tests_closure;
  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_lost(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    case (name)
      "top_offline_reject_tag_lost": offline_reject_tag_lost();
      "top_offline_tag_lost_in_flight": offline_tag_lost_in_flight();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  task automatic lose_tag(line_t line, int way);
    sf_flip(line, way, tag_offset + 3, tag_offset + 12);
  endtask

  // OFFLINE COMMIT AFTER A TAG LOSS
  task automatic offline_reject_tag_lost();
    int target = 5;
    line_t line_lost = make_line(3500, 730);
    line_t line_probe = make_line(3501, 730);
    line_t line_kept = make_line(3502, 731);
    line_t line_own = make_line(3503, 732);
    logic [ApbDataW-1:0] control;
    int unsigned errors_before;
    int unsigned snoops_before;
    int way;
    bit accepted;
    start();
    calibrate();

    make_dirty(target, line_lost);
    make_dirty(target, line_kept);
    find_way(line_lost, way);
    lose_tag(line_lost, way);
    clear_errors();
    request(10, REQ_READ_SHARED, line_probe);
    expect_error(ErrEccTagUncorr, "two tag bits");
    expect_state(target, line_lost, ST_M);

    // Rejected with REJECT_TAG_LOST alone
    clear_errors();
    reg_write(RegCfgOnline0, ~(32'h1 << target));
    commit(accepted);
    expect_true(!accepted, "offline commit accepted after a tag loss");
    expect_reg(RegStatus, 32'h0000_3f3b, (32'h1 << StRejectTagLost) | (32'h1 << StRejected) | (32'h1 << StIdle),
               "STATUS after an offline commit with a set tag-lost");
    expect_reg(RegIrqStatus, 32'h7, 32'h4, "IRQ_STATUS after an offline commit with a set tag-lost");
    expect_reg(RegActOnline0, 32'h1 << target, 32'h1 << target, "ACT_AGENT_ONLINE0 after the rejected offline commit");
    expect_no_error("rejected offline commit");

    // Rejected together with another cause
    reg_read(RegActControl, control);
    reg_write(RegCfgControl, control & ~32'h30);
    commit(accepted);
    expect_true(!accepted, "offline commit with threshold 0 accepted after a tag loss");
    expect_reg(RegStatus, 32'h0000_3f08, (32'h1 << StRejectTagLost) | 32'h0000_0808,
               "STATUS after an offline commit with threshold 0");

    // Shadow restored
    reg_write(RegCfgControl, control);
    reg_write(RegCfgOnline0, '1);
    commit_and_wait(200, "commit with every agent online after a tag loss");

    // The agent is served and snooped as before
    errors_before = env.agents[target].errors;
    request(target, REQ_READ_SHARED, line_own);
    expect_grant(target, line_own, ST_E, 1'b0);
    expect_true(env.agents[target].errors == errors_before, "a request of the agent was refused");
    snoops_before = env.fabric.snp_to[target];
    request(11, REQ_READ_SHARED, line_kept);
    expect_grant(11, line_kept, ST_S, 1'b1);
    expect_state(target, line_kept, ST_O);
    request(12, REQ_READ_SHARED, line_lost);
    expect_grant(12, line_lost, ST_E, 1'b0);
    expect_state(target, line_lost, ST_I);
    expect_true(env.fabric.snp_to[target] >= snoops_before + 2,
                $sformatf("the agent got %0d snoops for a forwarded read and a tag-lost broadcast",
                          env.fabric.snp_to[target] - snoops_before));
    expect_no_error("requests after the rejected offline commit");
    env.flush_and_check();
  endtask

  // TAG LOSS DURING AN OFFLINE SWEEP
  // The lost lines sit in the next to last odd set, so the sweep of pipe 1 reaches them more than a thousand
  // sweep operations after the commit, long after the lookup that finds the errors.
  task automatic offline_tag_lost_in_flight();
    int target = 6;
    line_t line_read = make_line(3600, 2045);
    line_t line_evict = make_line(3601, 2045);
    line_t line_probe = make_line(3602, 2045);
    line_t line_swept = make_line(3603, 742);
    line_t line_refused = make_line(3604, 743);
    logic [ApbDataW-1:0] status;
    longint unsigned cycles;
    int unsigned errors_before;
    int unsigned snoops_before;
    int way_read;
    int way_evict;
    start();
    calibrate();
    reg_write(RegIrqEnable, 32'h1);

    make_dirty(target, line_read);
    make_dirty(target, line_evict);
    make_dirty(target, line_swept);
    find_way(line_read, way_read);
    find_way(line_evict, way_evict);

    // Offline commit, then both tags lost
    clear_errors();
    go_offline(target);
    lose_tag(line_read, way_read);
    lose_tag(line_evict, way_evict);
    request(13, REQ_READ_SHARED, line_probe);
    expect_error(ErrEccTagUncorr, "two tag bits during the offline operation");
    expect_reg(RegErrLocation, 32'h0000_07ff, 32'(line_set(line_read)), "ERR_LOCATION set of the tag error");
    reg_read(RegStatus, status);
    expect_true(status[StBusy] && status[StAgentPending],
                $sformatf("STATUS 0x%08h, the offline operation ended before the tag loss", status));
    expect_state(target, line_read, ST_M);
    expect_state(target, line_evict, ST_M);

    // Completes as not shown empty
    clear_errors();
    wait_commit(30000, "offline with a tag lost in flight", cycles);
    reg_read(RegStatus, status);
    expect_true(status[StOfflineTagLost] && !status[StRejected],
                $sformatf("STATUS 0x%08h after an offline operation that met a tag loss", status));
    expect_error(ErrOfflineTagLost, "offline operation that met a tag loss", target);
    expect_reg(RegErrStatus, 32'hffff_0002, 32'h0000_0002, "ERR_STATUS FATAL and overflow of the offline event");
    expect_reg(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS ERROR after an offline operation that met a tag loss");
    expect_reg(RegActOnline0, 32'h1 << target, 32'h0, "ACT_AGENT_ONLINE0 after the offline operation");
    expect_state(target, line_swept, ST_I);
    expect_state(target, line_read, ST_M);
    expect_state(target, line_evict, ST_M);

    // Other requests refused
    clear_errors();
    errors_before = env.agents[target].errors;
    request(target, REQ_READ_SHARED, line_refused);
    expect_true(env.agents[target].errors == errors_before + 1, "ReadShared of the offline agent was not refused");
    expect_error(ErrReqOffline, "request of the offline agent", target);

    // A broadcast still reaches the agent
    clear_errors();
    snoops_before = env.fabric.snp_to[target];
    request(14, REQ_READ_SHARED, line_read);
    expect_grant(14, line_read, ST_E, 1'b0);
    expect_state(target, line_read, ST_I);
    expect_true(env.fabric.snp_to[target] > snoops_before, "the tag-lost broadcast did not reach the offline agent");

    // Its EvictDirty is taken and written
    errors_before = env.agents[target].errors;
    request(target, REQ_EVICT_DIRTY, line_evict);
    expect_true(env.agents[target].errors == errors_before, "EvictDirty of the offline agent was refused");
    expect_true(env.agents[target].evict_buf.num() == 0, "the offline agent still holds an eviction buffer");
    env.wait_quiet(50);
    request(15, REQ_READ_SHARED, line_evict);
    expect_grant(15, line_evict, ST_E, 1'b0);
    expect_no_error("broadcast and eviction after the offline operation");

    // Online again, with the set still tag-lost
    reg_write(RegCfgOnline0, '1);
    commit_and_wait(200, "agent online after a tag loss");
    fbm_set_online(target, 1);
    request(target, REQ_READ_SHARED, line_refused);
    expect_grant(target, line_refused, ST_E, 1'b0);
    env.flush_and_check();
  endtask
endclass
