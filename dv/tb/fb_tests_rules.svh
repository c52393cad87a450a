class fb_tests_rules extends fb_tests_link;
  localparam int unsigned PerfStashDropped = 21;

  typedef struct {
    longint unsigned cycle;
    fb_snp_flit_t flit;
  } snp_seen_t;

  typedef struct {
    longint unsigned cycle;
    fb_rsp_flit_t flit;
  } rsp_seen_t;

  // What the port watcher saw
  snp_seen_t snp_seen[$];
  rsp_seen_t rsp_seen[$];
  line_t aw_lines[$];  // AW handshakes in order
  longint unsigned aw_cycles[$];
  longint unsigned w_cycles[$];  // W handshakes in order
  fb_dat_flit_t ldat_seen[$];

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_rules(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    watch_ports();
    case (name)
      "top_rule_clean_shared_order": clean_order(1'b0);
      "top_rule_clean_invalid_order": clean_order(1'b1);
      "top_rule_mig_fwd_m": mig_fwd_m();
      "top_rule_mig_kept_o": mig_kept_o();
      "top_rule_snp_fwd_fields": snp_fwd_fields();
      "top_rule_stash_remote_full": stash_remote(1'b1);
      "top_rule_stash_remote_ptl": stash_remote(1'b0);
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // PORT WATCHER
  task automatic watch_ports();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (!vif.rst_n) continue;
        if (vif.snp_valid) snp_seen.push_back('{cycle: now, flit: vif.snp_flit});
        if (vif.rsp_out_valid) rsp_seen.push_back('{cycle: now, flit: vif.rsp_out_flit});
        if (vif.awvalid && vif.awready) begin
          aw_lines.push_back(paddr_line(vif.awaddr));
          aw_cycles.push_back(now);
        end
        if (vif.wvalid && vif.wready) w_cycles.push_back(now);
        if (vif.ldat_out_valid) ldat_seen.push_back(vif.ldat_out_flit);
      end
    join_none
  endtask

  static function bit is_forwarding(snp_op_e op);
    return op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN};
  endfunction

  function string snoop_text(int unsigned mark);
    string text = "";
    for (int idx = int'(mark); idx < snp_seen.size(); idx++) begin
      text = {text, $sformatf(" %s to %0d (fwd %0d/%0d, cycle %0d)", snp_seen[idx].flit.opcode.name(),
                              snp_seen[idx].flit.tgt, snp_seen[idx].flit.fwd_agent, snp_seen[idx].flit.fwd_txn_id,
                              snp_seen[idx].cycle)};
    end
    return text == "" ? " none" : text;
  endfunction

  // Exactly the snoops listed, in any order, left since the mark
  function void expect_snoops(int unsigned mark, snp_op_e op, int targets[$], string what);
    int left[$] = targets;
    bit match = 1'b1;
    for (int idx = int'(mark); idx < snp_seen.size(); idx++) begin
      int found[$] = left.find_first_index(item) with (item == int'(snp_seen[idx].flit.tgt));
      if (snp_seen[idx].flit.opcode != op || found.size() == 0) match = 1'b0;
      else left.delete(found[0]);
    end
    if (!match || left.size() != 0) begin
      tb_fail($sformatf("%s: snoops sent:%s, expected %s to %p", what, snoop_text(mark), op.name(), targets));
    end
  endfunction

  function longint unsigned comp_cycle(int agent, txn_t txn, int unsigned mark);
    for (int idx = int'(mark); idx < rsp_seen.size(); idx++) begin
      if (rsp_seen[idx].flit.opcode == RSP_COMP && int'(rsp_seen[idx].flit.tgt) == agent &&
          rsp_seen[idx].flit.txn_id == txn) return rsp_seen[idx].cycle;
    end
    return 0;
  endfunction

  // CLEANSHARED AND CLEANINVALID AFTER THE MEMORY WRITE OF THE COLLECTED DATA
  // WREADY is held low for 300 cycles from the request, so the memory write of agent 0's dirty data is accepted
  // long after its snoop response is in.
  task automatic clean_order(bit invalid);
    line_t line = make_line(700, 40);
    string what = invalid ? "CleanInvalid" : "CleanShared";
    line_data_t dirty;
    txn_t txn;
    int unsigned aw_mark;
    int unsigned rsp_mark;
    int write_idx = -1;
    longint unsigned comp_at;
    longint unsigned second_beat;
    bit sent;
    start();
    env.knobs.mem_lat_min = 150;
    env.knobs.mem_lat_max = 150;

    request(0, REQ_READ_UNIQUE, line);
    expect_grant(0, line, ST_E, 1'b0);
    expect_state(0, line, ST_M);
    dirty = env.agents[0].data[line];
    env.wait_quiet(30);

    aw_mark = aw_lines.size();
    rsp_mark = rsp_seen.size();
    env.mem.hold_wready = 1'b1;
    sent = invalid ? env.agents[1].clean_invalid(line) : env.agents[1].clean_shared(line);
    if (!sent) tb_fail($sformatf("agent 1 could not send %s", what));
    txn = env.agents[1].line_txn[line];
    env.cycles(300);
    env.mem.hold_wready = 1'b0;
    env.wait_agent(1);
    env.wait_quiet(50);

    comp_at = comp_cycle(1, txn, rsp_mark);
    expect_true(comp_at != 0, $sformatf("%s: agent 1 got no RSP_COMP", what));
    for (int idx = int'(aw_mark); idx < aw_lines.size(); idx++) begin
      if (aw_lines[idx] == line && write_idx < 0) write_idx = idx;
    end
    if (write_idx < 0) tb_fail($sformatf("%s: no memory write of agent 0's dirty data (RSP_COMP at cycle %0d)", what, comp_at));
    if (w_cycles.size() < 2 * write_idx + 2) begin
      tb_fail($sformatf("%s: the memory write of line 0x%0h has %0d W beats accepted", what, line,
                        w_cycles.size() - 2 * write_idx));
    end
    second_beat = w_cycles[2*write_idx+1];
    $display("INFO: %s: AW at cycle %0d, W beats accepted at %0d and %0d, RSP_COMP to agent 1 at %0d", what,
             aw_cycles[write_idx], w_cycles[2*write_idx], second_beat, comp_at);
    expect_true(comp_at > second_beat, $sformatf(
                "%s: RSP_COMP to agent 1 left at cycle %0d, before the second W beat of the write of the collected data (AW at %0d, beats at %0d and %0d)",
                what, comp_at, aw_cycles[write_idx], w_cycles[2*write_idx], second_beat));
    expect_true(memory_of(line) == dirty, $sformatf("%s: memory does not hold agent 0's data", what));
    expect_state(0, line, invalid ? ST_I : ST_E);

    env.flush_and_check();
  endtask

  // MIGRATORY GRANTEE FOUND DIRTY
  task automatic mig_setup(line_t line, output logic [ApbDataW-1:0] grants, output logic [ApbDataW-1:0] decays);
    int unsigned mark;
    start();
    set_control(1'b1, 1);
    commit_and_wait(100, "migratory mode on");
    reg_read(RegPerf0 + 4 * PerfMigGrant, grants);
    reg_read(RegPerf0 + 4 * PerfMigDecay, decays);

    // Counter 1 from a dirty read and an Upgrade, then agent 2 gets the migratory grant and writes
    build_counter(0, 1, line);
    mark = snp_seen.size();
    request(2, REQ_READ_SHARED, line);
    expect_snoops(mark, SNP_UNIQUE_FWD_CLEAN, '{1}, "agent 2 ReadShared at counter 1");
    expect_grant(2, line, ST_E, 1'b1);
    expect_true(env.agents[2].store(line), "agent 2 could not write its migratory grant");
  endtask

  task automatic expect_perf(int unsigned counter, logic [ApbDataW-1:0] base, int unsigned want, string what);
    logic [ApbDataW-1:0] value;
    reg_read(RegPerf0 + 4 * counter, value);
    expect_true(value - base == want, $sformatf("%s: PERF%0d rose by %0d, expected %0d", what, counter, value - base,
                                                  want));
  endtask

  task automatic show_perf(logic [ApbDataW-1:0] grants, logic [ApbDataW-1:0] decays);
    logic [ApbDataW-1:0] grants_now;
    logic [ApbDataW-1:0] decays_now;
    reg_read(RegPerf0 + 4 * PerfMigGrant, grants_now);
    reg_read(RegPerf0 + 4 * PerfMigDecay, decays_now);
    $display("INFO: since migratory mode went on, PERF11 rose by %0d and PERF12 by %0d", grants_now - grants,
             decays_now - decays);
  endtask

  // The grantee forwards M on SNP_UNIQUE_FWD, so it was dirty and the counter stays at 1
  task automatic mig_fwd_m();
    line_t line = make_line(710, 44);
    logic [ApbDataW-1:0] grants;
    logic [ApbDataW-1:0] decays;
    int unsigned mark;
    mig_setup(line, grants, decays);

    mark = snp_seen.size();
    request(3, REQ_READ_UNIQUE, line);
    expect_snoops(mark, SNP_UNIQUE_FWD, '{2}, "agent 3 ReadUnique of the grantee's line");
    expect_grant(3, line, ST_M, 1'b1);
    expect_state(2, line, ST_I);

    env.wait_quiet(30);
    show_perf(grants, decays);
    mark = snp_seen.size();
    request(4, REQ_READ_SHARED, line);
    expect_snoops(mark, SNP_UNIQUE_FWD_CLEAN, '{3}, "agent 4 ReadShared after a grantee that forwarded M");
    expect_grant(4, line, ST_E, 1'b1);
    expect_perf(PerfMigDecay, decays, 0, "grantee forwarded M");
    expect_perf(PerfMigGrant, grants, 2, "grantee forwarded M");
    env.flush_and_check();
  endtask

  // The grantee keeps O on the SNP_SHARED_FWD of a ReadExcl, which the migratory grant never serves
  task automatic mig_kept_o();
    line_t line = make_line(712, 46);
    logic [ApbDataW-1:0] grants;
    logic [ApbDataW-1:0] decays;
    int unsigned mark;
    mig_setup(line, grants, decays);

    mark = snp_seen.size();
    do_request(3, REQ_READ_EXCL, line);
    expect_snoops(mark, SNP_SHARED_FWD, '{2}, "agent 3 ReadExcl of the grantee's line");
    expect_grant(3, line, ST_S, 1'b1);
    expect_state(2, line, ST_O);
    env.wait_quiet(30);
    show_perf(grants, decays);

    // SD with owner 2 and sharer 3 at counter 1
    mark = snp_seen.size();
    request(4, REQ_READ_SHARED, line);
    expect_snoops(mark, SNP_UNIQUE, '{2, 3}, "agent 4 ReadShared after a grantee that kept O");
    expect_grant(4, line, ST_E, 1'b0);
    expect_perf(PerfMigDecay, decays, 0, "grantee kept O");
    expect_perf(PerfMigGrant, grants, 2, "grantee kept O");
    env.flush_and_check();
  endtask

  // FORWARD FIELDS OF SNP FLITS
  task automatic snp_fwd_fields();
    line_t line_x = make_line(720, 50);
    line_t line_y = make_line(721, 51);
    line_t line_z = make_line(722, 52);
    line_t line_s = make_line(723, 53);
    line_t line_w = make_line(724, 54);
    int unsigned bad = 0;
    int unsigned plain = 0;
    int first_bad = -1;
    int unsigned seen[snp_op_e];
    snp_op_e wanted[] = '{SNP_SHARED_FWD, SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_CLEAN_SHARED, SNP_SHARED, SNP_STASH_SHARED,
                          SNP_STASH_UNIQUE};
    start();
    foreach (env.agents[idx]) env.agents[idx].next_txn = 17 + idx;

    // SC with agents 0 and 1, then a ReadUnique snoops both
    request(0, REQ_READ_SHARED, line_x);
    request(1, REQ_READ_SHARED, line_x);
    expect_state(0, line_x, ST_S);
    request(2, REQ_READ_UNIQUE, line_x);
    do_request(3, REQ_CLEAN_INVALID, line_x);

    // SNP_CLEAN_SHARED from CleanShared and ReadOnce
    make_dirty(4, line_y);
    do_request(5, REQ_CLEAN_SHARED, line_y);
    do_request(6, REQ_READ_ONCE, line_y);

    // SNP_SHARED from a ReadExcl of the owner
    make_dirty(7, line_z);
    do_request(7, REQ_READ_EXCL, line_z);

    // SNP_SHARED and SNP_STASH_SHARED from a StashOnceShared, SNP_STASH_UNIQUE from a write stash
    make_dirty(10, line_s);
    if (!env.agents[11].stash_once(line_s, 1'b0, 12)) tb_fail("agent 11 could not send StashOnceShared");
    env.wait_agent(11);
    if (!env.agents[8].write_stash(line_w, 1'b1, pattern(5), '1, 9)) tb_fail("agent 8 could not send the write stash");
    env.wait_agent(8);
    env.wait_quiet(30);

    foreach (snp_seen[idx]) begin
      snp_op_e op = snp_seen[idx].flit.opcode;
      seen[op] = seen.exists(op) ? seen[op] + 1 : 1;
      if (is_forwarding(op)) continue;
      plain++;
      if (snp_seen[idx].flit.fwd_agent == '0 && snp_seen[idx].flit.fwd_txn_id == '0) continue;
      $display("INFO: %s to agent %0d line 0x%0h at cycle %0d carries fwd_agent %0d fwd_txn_id %0d",
               op.name(), snp_seen[idx].flit.tgt, snp_seen[idx].flit.line, snp_seen[idx].cycle,
               snp_seen[idx].flit.fwd_agent, snp_seen[idx].flit.fwd_txn_id);
      if (first_bad < 0) first_bad = idx;
      bad++;
    end
    foreach (seen[op]) $display("INFO: %0d %s", seen[op], op.name());
    if (bad != 0) begin
      tb_fail($sformatf("%0d of %0d non-forwarding snoops carry forward fields, first %s to agent %0d with %0d/%0d",
                        bad, plain, snp_seen[first_bad].flit.opcode.name(), snp_seen[first_bad].flit.tgt,
                        snp_seen[first_bad].flit.fwd_agent, snp_seen[first_bad].flit.fwd_txn_id));
    end
    foreach (wanted[idx]) expect_true(seen.exists(wanted[idx]), $sformatf("no %s went out", wanted[idx].name()));
    env.flush_and_check();
  endtask

  // WRITE STASH OF A REMOTE LINE
  // The stash is dropped at the first pass and the write goes to the remote home as the plain write.
  task automatic stash_remote(bit full);
    line_t line = remote_line(140, 112);
    req_op_e op = full ? REQ_WRITE_UNIQUE_FULL : REQ_WRITE_UNIQUE_PTL;
    line_data_t value = pattern(31);
    line_be_t be = full ? '1 : {32'h00ff_f00f, 32'hf0f0_0ff0};
    line_data_t old_value;
    line_data_t want;
    logic [ApbDataW-1:0] drops;
    int unsigned mark;
    int unsigned snp_mark;
    int unsigned ldat_mark;
    int unsigned writes;
    int unsigned flits = 0;
    link_setup();
    reg_read(RegPerf0 + 4 * PerfStashDropped, drops);

    old_value = env.remote.mem_line(line);
    for (int idx = 0; idx < 2 * BeW; idx++) want[idx*8+:8] = be[idx] ? value[idx*8+:8] : old_value[idx*8+:8];
    mark = link_mark();
    snp_mark = snp_seen.size();
    ldat_mark = ldat_seen.size();
    writes = env.agents[8].writes;
    if (!env.agents[8].write_stash(line, full, value, be, 9)) tb_fail("agent 8 could not send the write stash");
    env.wait_agent(8);
    env.wait_quiet(50);

    expect_true(env.agents[8].writes == writes + 1, "agent 8 got no RSP_COMP_DBID for its write stash");
    expect_link(line, op, mark, "write stash of a remote line");
    for (int idx = int'(ldat_mark); idx < ldat_seen.size(); idx++) begin
      fb_dat_flit_t flit = ldat_seen[idx];
      bit [DataW-1:0] sent = value[flit.flit_idx*DataW+:DataW];
      if (flit.opcode != DAT_WRITE_DATA) continue;
      flits++;
      expect_true(flit.be == be[flit.flit_idx*BeW+:BeW], $sformatf("LDAT write data flit %0d: byte enables %0h, written %0h",
                                                                  flit.flit_idx, flit.be, be[flit.flit_idx*BeW+:BeW]));
      for (int lane = 0; lane < BeW; lane++) begin
        if (flit.be[lane] && flit.data[lane*8+:8] != sent[lane*8+:8]) begin
          tb_fail($sformatf("LDAT write data flit %0d: byte %0d is 0x%02h, written 0x%02h", flit.flit_idx, lane,
                            flit.data[lane*8+:8], sent[lane*8+:8]));
        end
      end
    end
    expect_true(flits == 2, $sformatf("%0d DAT_WRITE_DATA flits on LDAT, expected 2", flits));
    expect_true(env.remote.mem_line(line) == want, "remote memory does not hold the written line");
    for (int idx = int'(snp_mark); idx < snp_seen.size(); idx++) begin
      expect_true(int'(snp_seen[idx].flit.tgt) != 9, $sformatf("%s went to stash target 9",
                                                               snp_seen[idx].flit.opcode.name()));
    end
    expect_true(env.agents[9].stash_offers == 0, "stash target 9 was offered the remote line");
    expect_perf(PerfStashDropped, drops, 1, "write stash of a remote line");
    env.flush_and_check();
  endtask
endclass
