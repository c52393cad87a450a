class fb_tests_move extends fb_tests_race;
  localparam int unsigned PerfDrainMoved = 16;
  localparam int unsigned PerfDrainBackinv = 17;

  typedef logic [SfRowW-1:0] set_rows_t[SfWays];

  string late_failures[$];  // checks that let the test run on, reported at its end

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_move(string name);
    case (name)
      "top_drain_move_busy_race": busy_race();
      "top_drain_move_offline": move_offline();
      "top_drain_move_ecc": move_ecc();
      "top_drain_move_counters": move_counters();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // HELPERS
  function logic [ApbDataW-1:0] every_way();
    return (32'h1 << SfWays) - 1;
  endfunction

  function bit row_valid(logic [SfRowW-1:0] row);
    return row[tag_offset-3+:3] !== 3'b000;
  endfunction

  function bit row_holds(logic [SfRowW-1:0] row, line_t line);
    return row_valid(row) && row[tag_offset+:TagW] === line_tag(line);
  endfunction

  task automatic read_set(int unsigned set, output set_rows_t rows);
    for (int way = 0; way < int'(SfWays); way++) sf_read(make_line(0, set), way, rows[way]);
  endtask

  // Way holding the line, or -1
  function int way_of(set_rows_t rows, line_t line);
    for (int way = 0; way < int'(SfWays); way++) begin
      if (row_holds(rows[way], line)) return way;
    end
    return -1;
  endfunction

  task automatic perf_clear();
    reg_write(RegPerf0 + 12'(4 * PerfDrainMoved), 32'h0);
    reg_write(RegPerf0 + 12'(4 * PerfDrainBackinv), 32'h0);
  endtask

  task automatic perf_drain(output int unsigned moved, output int unsigned backinv);
    logic [ApbDataW-1:0] value;
    reg_read(RegPerf0 + 12'(4 * PerfDrainMoved), value);
    moved = value;
    reg_read(RegPerf0 + 12'(4 * PerfDrainBackinv), value);
    backinv = value;
  endtask

  // Valid entries of a way, and how many of them sit in sets with no other free way
  task automatic scan_way(int way, output int unsigned valid, output int unsigned in_full);
    valid = 0;
    in_full = 0;
    sf_snapshot();
    for (int unsigned set = 0; set < SfSets; set++) begin
      int unsigned count = 0;
      if (!row_valid(image_row(make_line(0, set), way))) continue;
      valid++;
      for (int other = 0; other < int'(SfWays); other++) count += row_valid(image_row(make_line(0, set), other));
      if (count == SfWays) in_full++;
    end
  endtask

  function int unsigned snoops_total_since();
    int unsigned total = 0;
    foreach (opcode_mark[op]) total += env.fabric.snoops[op] - opcode_mark[op];
    return total;
  endfunction

  task automatic drain(int way, string what);
    longint unsigned cycles;
    reg_write(RegCfgWayEnable, every_way() & ~(32'h1 << way));
    commit_expect(1'b1, what);
    wait_commit(30000, what, cycles);
    $display("INFO: %s done in %0d cycles", what, cycles);
    expect_reg(RegWayDrained, 32'h1 << way, 32'h1 << way, {what, ": WAY_DRAINED"});
    expect_true(vif.way_drained[way], {what, ": way_drained_o not set"});
  endtask

  task automatic enable_every_way(string what);
    reg_write(RegCfgWayEnable, every_way());
    commit_and_wait(30000, what);
    expect_reg(RegWayState, '1, (every_way() << 16) | every_way(), {what, ": WAY_STATE"});
  endtask

  task automatic expect_left_way(line_t line, int way, string what);
    int found;
    find_way(line, found);
    expect_true(found != way, $sformatf("%s: line 0x%0h is still in the drained way %0d", what, line, way));
  endtask

  task automatic expect_counts(int unsigned want_moved, int unsigned want_backinv, string what, bit late = 1'b0);
    int unsigned moved;
    int unsigned backinv;
    perf_drain(moved, backinv);
    $display("INFO: %s: PERF16 DRAIN_MOVED %0d, PERF17 DRAIN_BACKINV %0d", what, moved, backinv);
    if (moved != want_moved || backinv != want_backinv) begin
      string why = $sformatf("%s: PERF16 %0d and PERF17 %0d, expected %0d and %0d", what, moved, backinv, want_moved,
                             want_backinv);
      if (!late) tb_fail(why);
      $display("ERROR: %s (cycle %0d)", why, now);
      late_failures.push_back(why);
    end
  endtask

  function void expect_late(bit condition, string why);
    if (condition) return;
    $display("ERROR: %s (cycle %0d)", why, now);
    late_failures.push_back(why);
  endfunction

  function void report_late_failures();
    if (late_failures.size() != 0) tb_fail($sformatf("%0d checks failed, first: %s", late_failures.size(),
                                                     late_failures[0]));
  endfunction

  // Issue all, then wait for all
  task automatic read_all(int agents[$], line_t lines[$], bit unique_read);
    foreach (lines[idx]) begin
      bit sent = unique_read ? env.agents[agents[idx]].read_unique(lines[idx]) :
                               env.agents[agents[idx]].read_shared(lines[idx]);
      if (!sent) tb_fail($sformatf("agent %0d could not read line 0x%0h", agents[idx], lines[idx]));
    end
    foreach (agents[idx]) env.wait_agent(agents[idx]);
  endtask

  // BUSY ENTRY MEETING THE SWEEP
  // The holder answers late, so the racing transaction holds the way for a while. A witness line in the same way of
  // the sets two below and two above in the same pipe shows when the sweep passed, because both move. Every round
  // uses the same sets and empties them at its end, so only the delay between the commit and the request changes
  // where the sweep meets the lookup.
  task automatic busy_race();
    req_op_e kinds[2] = '{REQ_READ_UNIQUE, REQ_READ_SHARED};
    int lowest = 4;
    int highest = 17;
    int unsigned round = 0;
    int unsigned behind[2];
    int unsigned moved_first[2];
    int unsigned served_first[2];
    void'($value$plusargs("race_lowest=%d", lowest));
    void'($value$plusargs("race_highest=%d", highest));
    start();
    calibrate();
    clear_errors();

    foreach (kinds[kind]) begin
      bit offsets_seen[int];
      behind[kind] = 0;
      moved_first[kind] = 0;
      served_first[kind] = 0;
      for (int delay = lowest; delay <= highest; delay++) begin
        int offset;
        bit first;
        race_move_round(round, kinds[kind], delay, offset, first);
        if (first) moved_first[kind]++;
        else served_first[kind]++;
        if (offset >= 1 && offset <= 4) begin
          offsets_seen[offset] = 1'b1;
          behind[kind]++;
        end
        round++;
      end
      $display("INFO: %s: the move came first in %0d rounds and the transaction in %0d, %0d rounds with the sweep 1 to 4 cycles behind",
               kinds[kind].name(), moved_first[kind], served_first[kind], behind[kind]);
      for (int offset = 1; offset <= 4; offset++) begin
        expect_true(offsets_seen.exists(offset), $sformatf("%s: no round had the sweep %0d cycles behind the lookup",
                                                           kinds[kind].name(), offset));
      end
      expect_true(moved_first[kind] != 0 && served_first[kind] != 0,
                  $sformatf("%s: the delays did not straddle the sweep", kinds[kind].name()));
    end
    expect_no_error("drain races");
    env.flush_and_check();
  endtask

  task automatic race_move_round(int unsigned round, req_op_e kind, int delay, output int offset, output bit first);
    int unsigned set = 16;
    int holder = 0;
    int racer = 1;
    int auditor = 2;
    int witness = 3;
    line_t line = make_line(7000 + round, set);
    line_t below = make_line(7000 + round, set - 2);
    line_t above = make_line(7000 + round, set + 2);
    line_t lines[$];
    int fillers[$];
    set_rows_t rows;
    logic [SfRowW-1:0] start_row;
    logic [SfRowW-1:0] row;
    int way;
    int way_below;
    int way_above;
    int unsigned valid;
    int unsigned in_full;
    longint unsigned commit_cycle = 0;
    longint unsigned req_cycle = 0;
    longint t_txn = -1;
    longint t_move = -1;
    longint t_below = -1;
    longint t_above = -1;
    logic [ApbDataW-1:0] status;
    longint unsigned cycles;
    string what;

    // Placement
    make_dirty(holder, line);
    void'(env.agents[holder].store(line));
    request(witness, REQ_READ_SHARED, below);
    request(witness, REQ_READ_SHARED, above);
    find_way(line, way);
    find_way(below, way_below);
    find_way(above, way_above);
    sf_read(line, way, start_row);
    scan_way(way, valid, in_full);
    perf_clear();
    reg_write(RegCfgWayEnable, every_way() & ~(32'h1 << way));
    env.agents[holder].snoop_delay = 40;
    env.wait_quiet(20);
    snoop_mark();

    // Race
    fork
      begin
        if (delay < 0) env.cycles(-delay);
        commit_cycle = now;
        reg_write(RegCommit, 32'h1);
      end
      begin
        if (delay > 0) env.cycles(delay);
        if (!race_issue(racer, kind, line)) tb_fail($sformatf("round %0d: racing request not issued", round));
        req_sent(req_cycle);
      end
      begin
        longint unsigned watch_end = now + 400;
        while (now < watch_end) begin
          env.cycles(1);
          #2;
          read_set(set, rows);
          foreach (rows[idx]) begin
            if (t_txn < 0 && row_holds(rows[idx], line) && rows[idx] !== start_row) t_txn = longint'(now);
          end
          if (t_move < 0 && !row_holds(rows[way], line)) t_move = longint'(now);
          sf_read(below, way_below, row);
          if (t_below < 0 && !row_holds(row, below)) t_below = longint'(now);
          sf_read(above, way_above, row);
          if (t_above < 0 && !row_holds(row, above)) t_above = longint'(now);
        end
      end
    join
    reg_read(RegStatus, status);
    expect_true(!status[StRejected], $sformatf("round %0d: way %0d disable rejected (STATUS 0x%08h)", round, way, status));
    wait_commit(30000, $sformatf("round %0d drain", round), cycles);
    env.wait_agent(racer);
    env.agents[holder].snoop_delay = 0;

    // The sweep wrote this set between the two witnesses, in a cycle that the lookup did not take. With two such
    // cycles left the offset stays unknown.
    offset = -100;
    if (way_below == way && way_above == way && t_below >= 0 && t_above >= 0 && t_txn >= 0) begin
      longint candidates[$];
      for (longint cycle = t_below + 1; cycle < t_above; cycle++) begin
        if (cycle != t_txn) candidates.push_back(cycle);
      end
      if (candidates.size() == 1) offset = int'(candidates[0] - t_txn);
    end
    first = t_move >= 0 && (t_txn < 0 || t_move <= t_txn);
    what = $sformatf("round %0d, %s sent %0d cycles after the commit write began", round, kind.name(),
                     int'(longint'(req_cycle) - longint'(commit_cycle)));
    $display("INFO: %s: lookup written at %0d, witnesses moved at %0d and %0d, entry left way %0d at %0d, offset %0d, %s",
             what, t_txn, t_below, t_above, way, t_move, offset,
             first ? "moved first" : "transaction first");

    // Outcome
    if (kind == REQ_READ_UNIQUE) begin
      expect_grant(racer, line, ST_M, 1'b1);
      expect_state(holder, line, ST_I);
    end else begin
      expect_grant(racer, line, ST_S, 1'b1);
      expect_state(holder, line, ST_O);
    end
    expect_state(witness, below, ST_E);
    expect_state(witness, above, ST_E);
    expect_true(snoops_to_since(holder) == 1, $sformatf("%s: the holder got %0d snoops", what, snoops_to_since(holder)));
    expect_true(snoops_to_since(witness) == 0, $sformatf("%s: the witness was snooped", what));
    expect_true(snoops_total_since() == 1, $sformatf("%s: %0d snoops, expected the one forward", what,
                                                     snoops_total_since()));
    expect_left_way(line, way, what);
    expect_left_way(below, way, what);
    expect_left_way(above, way, what);
    expect_counts(valid - in_full, in_full, what);

    // The line and a full set afterwards, with the drained way still disabled
    lines.push_back(line);
    for (int idx = 0; idx < int'(SfWays); idx++) begin
      lines.push_back(make_line(7200 + 32 * round + idx, set));
      fillers.push_back(4 + idx);
    end
    request(auditor, REQ_READ_UNIQUE, line);
    void'(env.agents[auditor].store(line));
    read_all(fillers, lines[1:$], 1'b1);
    expect_single_copies(what, lines);
    request(racer, REQ_READ_SHARED, line);
    request(auditor, REQ_READ_UNIQUE, line);
    expect_single_copies(what, lines);
    foreach (fillers[idx]) env.agents[fillers[idx]].flush_some();
    for (int agent = 0; agent < 4; agent++) env.agents[agent].flush_some();
    env.wait_quiet(20);
    enable_every_way($sformatf("round %0d, way %0d enabled again", round, way));
  endtask

  // DRAIN AND OFFLINE IN ONE COMMIT
  task automatic move_offline();
    int target = 5;
    line_t only_dirty = make_line(7500, 40);
    line_t only_clean = make_line(7501, 42);
    line_t shared_line = make_line(7502, 44);
    line_t owned_line = make_line(7503, 46);
    line_t other_dirty = make_line(7504, 48);
    line_t other_shared = make_line(7505, 50);
    line_t lines[$];
    line_t target_lines[$];
    int way;
    int unsigned valid;
    int unsigned in_full;
    int unsigned moved;
    int unsigned backinv;
    longint unsigned cycles;
    start();
    calibrate();
    clear_errors();

    make_dirty(target, only_dirty);
    void'(env.agents[target].store(only_dirty));
    request(target, REQ_READ_SHARED, only_clean);
    request(6, REQ_READ_SHARED, shared_line);
    request(target, REQ_READ_SHARED, shared_line);
    make_dirty(target, owned_line);
    void'(env.agents[target].store(owned_line));
    request(7, REQ_READ_SHARED, owned_line);
    make_dirty(8, other_dirty);
    void'(env.agents[8].store(other_dirty));
    request(9, REQ_READ_SHARED, other_shared);
    request(6, REQ_READ_SHARED, other_shared);
    lines = '{only_dirty, only_clean, shared_line, owned_line, other_dirty, other_shared};
    target_lines = '{only_dirty, only_clean, shared_line, owned_line};
    expect_state(target, only_clean, ST_E);
    expect_state(target, shared_line, ST_S);
    expect_state(target, owned_line, ST_O);

    find_way(only_dirty, way);
    foreach (lines[idx]) begin
      int found;
      find_way(lines[idx], found);
      expect_true(found == way, $sformatf("line 0x%0h was placed in way %0d, not way %0d", lines[idx], found, way));
    end
    scan_way(way, valid, in_full);
    expect_true(in_full == 0, $sformatf("%0d entries of way %0d sit in full sets", in_full, way));

    // One commit
    perf_clear();
    snoop_mark();
    reg_write(RegCfgWayEnable, every_way() & ~(32'h1 << way));
    reg_write(RegCfgOnline0, ~(32'h1 << target));
    fbm_set_online(target, 0);
    commit_expect(1'b1, "way disable with an agent offline");
    wait_commit(30000, "way disable with an agent offline", cycles);
    fbm_offline_done(target);
    $display("INFO: drain and offline done in %0d cycles", cycles);

    expect_true(env.agents[target].state.num() == 0 && env.agents[target].evict_buf.num() == 0,
                $sformatf("offline agent still holds %0d lines", env.agents[target].state.num()));
    expect_true(snoops_since(SNP_CLEAN_INVALID) == target_lines.size() && snoops_total_since() == target_lines.size(),
                $sformatf("%0d snoops (%0d SnpCleanInvalid), expected one SnpCleanInvalid for each of the agent's %0d lines",
                          snoops_total_since(), snoops_since(SNP_CLEAN_INVALID), target_lines.size()));
    expect_true(snoops_to_since(target) == target_lines.size(),
                $sformatf("offline agent got %0d snoops for %0d lines", snoops_to_since(target), target_lines.size()));
    expect_state(6, shared_line, ST_S);
    expect_state(7, owned_line, ST_S);
    expect_state(8, other_dirty, ST_M);
    expect_state(9, other_shared, ST_S);
    expect_state(6, other_shared, ST_S);
    expect_reg(RegWayDrained, 32'h1 << way, 32'h1 << way, "WAY_DRAINED after the drain");
    expect_reg(RegActOnline0, 32'h1 << target, 32'h0, "ACT_AGENT_ONLINE0 after the offline commit");
    foreach (lines[idx]) begin
      if (env.agents[target].state_of(lines[idx]) == ST_I && fbm_holders(longint'(lines[idx])) != 0) begin
        expect_left_way(lines[idx], way, "drain with an agent offline");
      end
    end
    perf_drain(moved, backinv);
    $display("INFO: %0d valid entries in way %0d at the commit, PERF16 %0d, PERF17 %0d", valid, way, moved, backinv);
    expect_true(moved == valid && backinv == 0,
                $sformatf("PERF16 %0d and PERF17 %0d, expected %0d moves in sets with free ways", moved, backinv, valid));
    expect_no_error("drain with an agent offline");

    // Nobody snoops the agent now
    snoop_mark();
    request(10, REQ_READ_UNIQUE, only_dirty);
    request(11, REQ_READ_UNIQUE, shared_line);
    request(12, REQ_READ_UNIQUE, owned_line);
    request(13, REQ_READ_SHARED, other_dirty);
    request(13, REQ_READ_SHARED, other_shared);
    request(14, REQ_READ_SHARED, only_clean);
    expect_true(snoops_to_since(target) == 0, "the offline agent was snooped after the operation");
    expect_state(8, other_dirty, ST_O);

    // Back online
    reg_write(RegCfgOnline0, '1);
    commit_and_wait(1000, "agent online");
    fbm_set_online(target, 1);
    foreach (lines[idx]) request(target, REQ_READ_SHARED, lines[idx]);
    enable_every_way("drained way enabled again");
    env.flush_and_check();
  endtask

  // ECC IN THE DRAINING WAY
  task automatic move_ecc();
    line_t owned_line = make_line(7600, 60);
    line_t tag_line = make_line(7601, 62);
    line_t plain_line = make_line(7602, 64);
    line_t lost_body = make_line(7603, 66);
    line_t bystander = make_line(7604, 68);
    line_t lost_tag_set = make_line(7605, 70);
    line_t miss_line = make_line(7606, 70);
    logic [ApbDataW-1:0] value;
    set_rows_t rows;
    int way;
    int found;
    int free_way;
    int unsigned valid;
    int unsigned in_full;
    start();
    calibrate();
    clear_errors();
    reg_write(RegIrqEnable, 32'h1);

    // Corrected body and tag bits: the entries move with their holders
    make_dirty(0, owned_line);
    void'(env.agents[0].store(owned_line));
    request(1, REQ_READ_SHARED, owned_line);
    make_dirty(3, tag_line);
    void'(env.agents[3].store(tag_line));
    request(4, REQ_READ_SHARED, plain_line);
    find_way(owned_line, way);
    find_way(tag_line, found);
    expect_true(found == way, "corrected-error lines were placed in two ways");
    sf_flip(owned_line, way, body_bits[0]);
    sf_flip(tag_line, way, tag_offset + 3);
    scan_way(way, valid, in_full);
    reg_write(RegEccCorrected, 0);
    reg_write(RegPerf0 + 12'(4 * PerfEccCorrected), 0);
    perf_clear();
    snoop_mark();
    drain(way, "drain over corrected errors");
    expect_true(snoops_total_since() == 0, $sformatf("a drain of movable entries sent %0d snoops", snoops_total_since()));
    expect_left_way(owned_line, way, "corrected body");
    expect_left_way(tag_line, way, "corrected tag");
    expect_counts(valid, 0, "drain over corrected errors");
    expect_reg(RegEccCorrected, '1, 2, "ECC_CORRECTED after a drain over two corrected entries");
    expect_error(ErrEccCorrected, "corrected errors in the draining way");
    expect_reg(RegErrStatus, 32'h2, 32'h0, "ERR_STATUS FATAL after corrected errors");
    expect_reg(RegIrqStatus, 32'h1, 32'h0, "IRQ_STATUS ERROR after corrected errors");
    expect_state(0, owned_line, ST_O);
    expect_state(1, owned_line, ST_S);
    expect_state(3, tag_line, ST_M);

    // The moved entries still name their holders
    snoop_mark();
    request(2, REQ_READ_UNIQUE, owned_line);
    expect_grant(2, owned_line, ST_E, 1'b0);
    expect_snoops("ReadUnique of the moved SD line", SNP_UNIQUE, '{0, 1});
    snoop_mark();
    request(5, REQ_READ_SHARED, tag_line);
    expect_grant(5, tag_line, ST_S, 1'b1);
    expect_snoops("ReadShared of the moved line whose tag was corrected", SNP_SHARED_FWD, '{3});
    enable_every_way("way enabled after the corrected errors");

    // Uncorrectable body: broadcast, the dirty data kept
    clear_errors();
    make_dirty(6, lost_body);
    void'(env.agents[6].store(lost_body));
    request(7, REQ_READ_SHARED, bystander);
    find_way(lost_body, way);
    find_way(bystander, found);
    expect_true(found == way, "body-error lines were placed in two ways");
    sf_flip(lost_body, way, body_bits[0], body_bits[1]);
    scan_way(way, valid, in_full);
    perf_clear();
    snoop_mark();
    drain(way, "drain over an uncorrectable body");
    expect_true(snoops_since(SNP_CLEAN_INVALID) >= knobs.agents && snoops_total_since() == snoops_since(SNP_CLEAN_INVALID),
                $sformatf("body error in the draining way: %0d SnpCleanInvalid of %0d snoops, expected a broadcast",
                          snoops_since(SNP_CLEAN_INVALID), snoops_total_since()));
    expect_state(6, lost_body, ST_I);
    expect_state(7, bystander, ST_E);
    expect_left_way(bystander, way, "beside an uncorrectable body");
    // The drain itself finds the lost body, so its broadcast counts as a drain back-invalidation
    expect_counts(valid - 1, 1, "drain over an uncorrectable body", 1'b1);
    expect_error(ErrEccBodyUncorr, "uncorrectable body in the draining way");
    expect_reg(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS ERROR after an uncorrectable body");
    env.cycles(2);
    expect_true(vif.irq, "irq_o low after an uncorrectable body error");
    request(8, REQ_READ_SHARED, lost_body);
    expect_grant(8, lost_body, ST_E, 1'b0);
    enable_every_way("way enabled after the uncorrectable body");

    // Uncorrectable tag in the lowest free way: the entry goes to the next one
    clear_errors();
    make_dirty(9, lost_tag_set);
    void'(env.agents[9].store(lost_tag_set));
    find_way(lost_tag_set, way);
    read_set(line_set(lost_tag_set), rows);
    free_way = -1;
    for (int idx = int'(SfWays) - 1; idx >= 0; idx--) begin
      if (idx != way && !row_valid(rows[idx])) free_way = idx;
    end
    expect_true(free_way >= 0, "no free way in the tag-error set");
    sf_flip(lost_tag_set, free_way, tag_offset + 4, tag_offset + 9);
    scan_way(way, valid, in_full);
    perf_clear();
    snoop_mark();
    drain(way, "drain over a tag error in a free way");
    expect_true(snoops_total_since() == 0, $sformatf("drain over a tag error sent %0d snoops", snoops_total_since()));
    find_way(lost_tag_set, found);
    expect_late(found != way && found != free_way,
                $sformatf("the moved entry sits in way %0d (drained way %0d, way with the tag error %0d)", found, way,
                          free_way));
    expect_counts(valid, 0, "drain over a tag error in a free way");
    expect_error(ErrEccTagUncorr, "tag error in a free way of the draining set");
    expect_reg(RegErrStatus, 32'h2, 32'h2, "ERR_STATUS FATAL after a tag error");
    expect_reg(RegErrLocation, 32'h0000_07ff, {21'h0, line_set(lost_tag_set)}, "ERR_LOCATION set of the tag error");
    expect_reg(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS ERROR after a tag error");
    expect_state(9, lost_tag_set, ST_M);

    // The holder is snooped in the entry's new way, and a miss in the tag-lost set broadcasts
    snoop_mark();
    request(10, REQ_READ_UNIQUE, lost_tag_set);
    expect_grant(10, lost_tag_set, ST_M, 1'b1);
    expect_snoops("ReadUnique of the entry moved past the tag error", SNP_UNIQUE_FWD, '{9});
    snoop_mark();
    request(11, REQ_READ_SHARED, miss_line);
    expect_true(snoops_since(SNP_CLEAN_INVALID) >= knobs.agents,
                $sformatf("miss in the tag-lost set sent %0d SnpCleanInvalid", snoops_since(SNP_CLEAN_INVALID)));
    expect_grant(11, miss_line, ST_E, 1'b0);
    reg_read(RegEccCorrected, value);
    $display("INFO: ECC_CORRECTED reads %0d at the end", value);
    enable_every_way("way enabled after the tag error");
    env.flush_and_check();
    report_late_failures();
  endtask

  // DRAIN COUNTERS
  task automatic move_counters();
    int unsigned free_sets = 24;
    int unsigned full_sets = 24;
    int first_holder = int'(SfWays);  // holders of the lines that move, never fill agents
    line_t moving[$];
    line_t filling[$];
    line_state_e moving_states[$];
    int way;
    int fill_way;
    int unsigned valid;
    int unsigned in_full;
    int unsigned moved;
    int unsigned backinv;
    int unsigned want_snoops[NumAgents];
    int unsigned held_snoops;
    longint unsigned cycles;
    logic [ApbDataW-1:0] status;
    start();
    calibrate();
    clear_errors();

    // Lines alone in their sets, clean, dirty, shared and owned
    for (int unsigned idx = 0; idx < free_sets; idx++) begin
      line_t line = make_line(7700, 100 + 2 * idx);
      int first = first_holder + int'(idx % 8);
      int second = first_holder + int'((idx + 1) % 8);
      moving.push_back(line);
      case (idx % 4)
        0: request(first, REQ_READ_SHARED, line);
        1: begin
          make_dirty(first, line);
          void'(env.agents[first].store(line));
        end
        2: begin
          request(first, REQ_READ_SHARED, line);
          request(second, REQ_READ_SHARED, line);
        end
        default: begin
          make_dirty(first, line);
          void'(env.agents[first].store(line));
          request(second, REQ_READ_SHARED, line);
        end
      endcase
    end
    find_way(moving[0], way);
    foreach (moving[idx]) begin
      int found;
      find_way(moving[idx], found);
      expect_true(found == way, $sformatf("line 0x%0h was placed in way %0d, not way %0d", moving[idx], found, way));
    end
    foreach (moving[idx]) begin
      for (int agent = first_holder; agent < first_holder + 8; agent++) begin
        moving_states.push_back(env.agents[agent].state_of(moving[idx]));
      end
    end

    // Drain of a way whose sets all have free ways
    scan_way(way, valid, in_full);
    expect_true(in_full == 0, $sformatf("%0d entries of way %0d sit in full sets", in_full, way));
    perf_clear();
    snoop_mark();
    drain(way, "drain into free ways");
    expect_counts(valid, 0, "drain into free ways");
    expect_true(snoops_total_since() == 0, $sformatf("a drain that moved every entry sent %0d snoops",
                                                     snoops_total_since()));
    foreach (moving[idx]) begin
      expect_left_way(moving[idx], way, "drain into free ways");
      for (int agent = first_holder; agent < first_holder + 8; agent++) begin
        expect_true(env.agents[agent].state_of(moving[idx]) == moving_states[8 * idx + agent - first_holder],
                    $sformatf("agent %0d changed its state of moved line 0x%0h", agent, moving[idx]));
      end
    end
    enable_every_way("way enabled after the moves");

    // Full sets of dirty lines, one fill agent for each way
    for (int unsigned set_idx = 0; set_idx < full_sets; set_idx++) begin
      int agents[$];
      line_t lines[$];
      for (int idx = 0; idx < int'(SfWays); idx++) begin
        agents.push_back(idx);
        lines.push_back(make_line(7800 + idx, 400 + 2 * set_idx));
      end
      read_all(agents, lines, 1'b1);
      foreach (lines[idx]) void'(env.agents[agents[idx]].store(lines[idx]));
      filling = {filling, lines};
    end

    // The drained way holds entries only in the full sets
    fill_way = -1;
    for (int candidate = int'(SfWays) - 1; candidate >= 0 && fill_way < 0; candidate--) begin
      scan_way(candidate, valid, in_full);
      if (valid != 0 && valid == in_full) fill_way = candidate;
    end
    expect_true(fill_way >= 0, "no way holds entries only in full sets");
    foreach (want_snoops[agent]) want_snoops[agent] = 0;
    for (int unsigned set_idx = 0; set_idx < full_sets; set_idx++) begin
      logic [SfRowW-1:0] row;
      sf_read(make_line(0, 400 + 2 * set_idx), fill_way, row);
      foreach (filling[idx]) begin
        if (line_set(filling[idx]) == set_t'(400 + 2 * set_idx) && row_holds(row, filling[idx])) begin
          for (int agent = 0; agent < int'(knobs.agents); agent++) begin
            if (env.agents[agent].holds(filling[idx])) want_snoops[agent]++;
          end
        end
      end
    end
    $display("INFO: way %0d holds %0d entries, all in full sets", fill_way, valid);

    // Drain with W held, so back-invalidations keep their entries
    perf_clear();
    snoop_mark();
    env.mem.hold_wready = 1'b1;
    env.idle_exempt = 8000;
    reg_write(RegCfgWayEnable, every_way() & ~(32'h1 << fill_way));
    commit_expect(1'b1, "drain of full sets");
    expect_not_done(3000, "drain of full sets with W held");
    held_snoops = snoops_since(SNP_CLEAN_INVALID);
    perf_drain(moved, backinv);
    $display("INFO: with W held, %0d SnpCleanInvalid sent and PERF17 at %0d", held_snoops, backinv);
    expect_true(backinv <= BiEntries && held_snoops <= BiEntries,
                $sformatf("%0d back-invalidations counted and %0d snoops sent with W held and %0d entries", backinv,
                          held_snoops, BiEntries));
    expect_true(backinv < valid, "every back-invalidation started with W held");
    env.mem.hold_wready = 1'b0;
    wait_commit(30000, "drain of full sets", cycles);
    env.idle_exempt = 0;
    expect_counts(0, valid, "drain of full sets");
    expect_reg(RegWayDrained, 32'h1 << fill_way, 32'h1 << fill_way, "WAY_DRAINED after the drain of full sets");
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      expect_true(snoops_to_since(agent) == want_snoops[agent],
                  $sformatf("drain of full sets: agent %0d got %0d snoops, expected %0d", agent, snoops_to_since(agent),
                            want_snoops[agent]));
    end
    expect_true(snoops_total_since() == snoops_since(SNP_CLEAN_INVALID), "drain of full sets sent other snoops");
    expect_no_error("drain counters");

    // Moved lines answer for their holders
    foreach (moving[idx]) request(first_holder + 8 + int'(idx % 4) < int'(knobs.agents) ?
                                      first_holder + 8 + int'(idx % 4) : 2 + int'(idx % 4), REQ_READ_UNIQUE,
                                  moving[idx]);
    enable_every_way("way enabled after the full sets");
    env.flush_and_check();
  endtask
endclass
