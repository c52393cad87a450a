class fb_tests_wclean extends fb_tests_race;
  typedef struct {
    line_t line;
    bit [BeW-1:0] strb[2];
  } axi_write_t;

  typedef struct {
    string name;
    bit owner_in_o;  // the writer holds O beside a sharer, else M alone
    req_op_e op;
    bit stash;
    bit dbid;  // RSP_COMP_DBID expected, else RSP_COMP
    line_state_e after;  // writer's state once the WriteClean is over
  } crossing_t;

  // Agents valid in both builds
  int writer = 1;
  int other = 2;
  int sharer = 3;
  int reader = 4;
  int target = 5;
  int helper = 6;

  axi_write_t axi_log[$];
  line_t aw_pending[$];
  bit [BeW-1:0] w_pending[$];

  // Writer counts at the last mark
  int unsigned comps_mark;
  int unsigned dbids_mark;
  int unsigned clear_mark;
  int unsigned snoops_mark;
  int unsigned errors_mark;
  int unsigned axi_mark;

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_wclean(string name);
    start();
    watch_axi();
    case (name)
      "top_wclean_rows": rows();
      "top_wclean_tag_lost": tag_lost();
      "top_wclean_crossing": crossing();
      "top_wclean_overtake": overtake();
      "top_wclean_offline": offline();
      "top_wclean_kept_tag_lost": kept_tag_lost();
      "top_wclean_malformed": malformed();
      "top_wclean_retry": retry();
      "top_wclean_partial": partial();
      "top_wclean_unexpected": unexpected();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // AXI WRITES
  // AW and W come in the same order, two beats per burst
  task automatic watch_axi();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.awvalid && vif.awready) aw_pending.push_back(paddr_line(vif.awaddr));
        if (vif.wvalid && vif.wready) w_pending.push_back(vif.wstrb);
        while (aw_pending.size() != 0 && w_pending.size() >= 2) begin
          axi_write_t entry;
          entry.line = aw_pending.pop_front();
          entry.strb[0] = w_pending.pop_front();
          entry.strb[1] = w_pending.pop_front();
          axi_log.push_back(entry);
        end
      end
    join_none
  endtask

  function int unsigned axi_writes_of(line_t line, bit nonzero_only);
    int unsigned count = 0;
    for (int idx = int'(axi_mark); idx < axi_log.size(); idx++) begin
      if (axi_log[idx].line == line && (!nonzero_only || axi_log[idx].strb[0] != 0 || axi_log[idx].strb[1] != 0)) count++;
    end
    return count;
  endfunction

  // BOOKKEEPING
  function void mark(int agent);
    fb_agent cache = env.agents[agent];
    comps_mark = cache.wclean_comps;
    dbids_mark = cache.wclean_dbids;
    clear_mark = cache.wclean_clear;
    snoops_mark = cache.wclean_snoops;
    errors_mark = cache.errors;
    axi_mark = axi_log.size();
    snoop_mark();
  endfunction

  // One WriteClean since the mark, answered as expected, with byte enables set or clear
  function void expect_answer(string what, int agent, bit dbid, bit clear = 1'b0);
    fb_agent cache = env.agents[agent];
    int unsigned comps = cache.wclean_comps - comps_mark;
    int unsigned dbids = cache.wclean_dbids - dbids_mark;
    int unsigned cleared = cache.wclean_clear - clear_mark;
    if (cache.errors != errors_mark) tb_fail($sformatf("%s: the WriteClean was refused", what));
    if (dbid && (dbids != 1 || comps != 0)) begin
      tb_fail($sformatf("%s: %0d RSP_COMP_DBID and %0d RSP_COMP, expected RSP_COMP_DBID", what, dbids, comps));
    end
    if (!dbid && (dbids != 0 || comps != 1)) begin
      tb_fail($sformatf("%s: %0d RSP_COMP_DBID and %0d RSP_COMP, expected RSP_COMP", what, dbids, comps));
    end
    if (dbid && cleared != (clear ? 1 : 0)) begin
      tb_fail($sformatf("%s: data sent with byte enables %s, expected %s", what, cleared != 0 ? "clear" : "set",
                        clear ? "clear" : "set"));
    end
  endfunction

  function void expect_refused(string what, int agent);
    fb_agent cache = env.agents[agent];
    expect_true(cache.errors == errors_mark + 1, $sformatf("%s: the WriteClean was not refused", what));
    expect_true(cache.wclean_comps == comps_mark && cache.wclean_dbids == dbids_mark,
                $sformatf("%s: the WriteClean was served", what));
  endfunction

  function void expect_no_snoops(string what);
    int unsigned total = 0;
    foreach (opcode_mark[op]) total += env.fabric.snoops[op] - opcode_mark[op];
    if (total != 0) tb_fail($sformatf("%s: %0d snoops sent", what, total));
  endfunction

  // Memory must hold the line of an agent whose copy is clean
  task automatic expect_memory(int agent, line_t line, string what);
    bit [DataW-1:0] beat;
    env.wait_quiet(20);
    if (!env.agents[agent].holds(line)) tb_fail($sformatf("%s: agent %0d no longer holds line 0x%0h", what, agent, line));
    for (int idx = 0; idx < FlitsPerLine; idx++) begin
      fbm_mem_read(longint'(line), idx, beat);
      if (beat != env.agents[agent].data[line][idx*DataW+:DataW]) begin
        tb_fail($sformatf("%s: memory beat %0d of line 0x%0h differs from the copy of agent %0d", what, idx, line, agent));
      end
    end
  endtask

  task automatic write_clean(int agent, line_t line, string what);
    if (!env.agents[agent].write_clean(line)) tb_fail($sformatf("%s: agent %0d could not send WriteClean", what, agent));
    env.wait_agent(agent);
  endtask

  // Writer in M alone, or in O beside one sharer
  task automatic make_owner(int agent, line_t line, bit in_o);
    make_dirty(agent, line);
    void'(env.agents[agent].store(line));
    if (in_o) begin
      request(sharer, REQ_READ_SHARED, line);
      expect_state(agent, line, ST_O);
    end
  endtask

  // Send a request and wait until its REQ flit has left for the slice
  task automatic send_first(int agent, req_op_e op, line_t line, bit stash, int unsigned stash_tgt, string what);
    int unsigned sent_count = env.fabric.req_sent;
    bit sent;
    line_data_t value = pattern(int'(line[15:0]));
    case (op)
      REQ_READ_SHARED: sent = env.agents[agent].read_shared(line);
      REQ_READ_UNIQUE: sent = env.agents[agent].read_unique(line);
      REQ_UPGRADE: sent = env.agents[agent].upgrade(line);
      REQ_READ_ONCE: sent = env.agents[agent].read_once(line);
      REQ_READ_EXCL: sent = env.agents[agent].read_excl(line);
      REQ_CLEAN_SHARED: sent = env.agents[agent].clean_shared(line);
      REQ_CLEAN_INVALID: sent = env.agents[agent].clean_invalid(line);
      REQ_WRITE_UNIQUE_FULL: begin
        if (stash) sent = env.agents[agent].write_stash(line, 1'b1, value, '1, stash_tgt);
        else sent = env.agents[agent].write_unique(line, 1'b1, value, '1);
      end
      REQ_WRITE_UNIQUE_PTL: sent = env.agents[agent].write_unique(line, 1'b0, value, {4{16'h0ff0}});
      REQ_ATOMIC: sent = env.agents[agent].atomic(line, ATOMIC_ADD, 1'b1, 8, 64'h1_0000_0001);
      REQ_STASH_ONCE_SHARED: sent = env.agents[agent].stash_once(line, 1'b0, stash_tgt);
      REQ_STASH_ONCE_UNIQUE: sent = env.agents[agent].stash_once(line, 1'b1, stash_tgt);
      default: sent = 1'b0;
    endcase
    if (!sent) tb_fail($sformatf("%s: agent %0d could not send %s", what, agent, op.name()));
    while (env.fabric.req_sent == sent_count) env.cycles(1);
  endtask

  // HOME ROWS
  task automatic rows();
    line_t line_ux = make_line(8001, 600);
    line_t line_sd = make_line(8002, 601);
    line_t line_named = make_line(8003, 602);
    line_t line_miss = make_line(8004, 603);
    line_t line_other = make_line(8005, 604);
    line_t line_coarse = make_line(8006, 605);

    // UX with O = R, a store while the WriteClean is open, then a reader finds the writer still the owner
    make_owner(writer, line_ux, 1'b0);
    mark(writer);
    if (!env.agents[writer].write_clean(line_ux)) tb_fail("UX: WriteClean not sent");
    void'(env.agents[writer].store(line_ux));
    env.wait_agent(writer);
    expect_answer("UX, O = R", writer, 1'b1);
    expect_no_snoops("UX, O = R");
    expect_state(writer, line_ux, ST_E);
    expect_memory(writer, line_ux, "UX, O = R");
    expect_true(axi_writes_of(line_ux, 1'b0) == 1, "UX, O = R: the line was not written to memory once");
    snoop_mark();
    request(reader, REQ_READ_SHARED, line_ux);
    expect_snoops("UX, O = R, next reader", SNP_SHARED_FWD, '{writer});
    expect_grant(reader, line_ux, ST_S, 1'b1);
    expect_state(writer, line_ux, ST_S);

    // SD with O = R and two sharers, then the writer is a sharer of an SC entry
    make_owner(writer, line_sd, 1'b1);
    request(reader, REQ_READ_SHARED, line_sd);
    mark(writer);
    write_clean(writer, line_sd, "SD, O = R");
    expect_answer("SD, O = R", writer, 1'b1);
    expect_no_snoops("SD, O = R");
    expect_state(writer, line_sd, ST_S);
    expect_state(sharer, line_sd, ST_S);
    expect_memory(writer, line_sd, "SD, O = R");
    snoop_mark();
    request(target, REQ_READ_SHARED, line_sd);
    expect_no_snoops("SD, O = R, next reader");
    expect_grant(target, line_sd, ST_S, 1'b0);
    snoop_mark();
    request(helper, REQ_READ_UNIQUE, line_sd);
    expect_snoops("SD, O = R, then a ReadUnique", SNP_UNIQUE, '{writer, sharer, reader, target});
    expect_grant(helper, line_sd, ST_E, 1'b0);

    // Stale: R named but not O. A CleanShared turns the O owner into a sharer first.
    make_owner(writer, line_named, 1'b1);
    mark(writer);
    send_first(other, REQ_CLEAN_SHARED, line_named, 1'b0, 0, "R named");
    write_clean(writer, line_named, "R named");
    env.wait_agent(other);
    env.wait_quiet(20);
    expect_answer("R named but not O", writer, 1'b0);
    expect_state(writer, line_named, ST_S);
    expect_true(axi_writes_of(line_named, 1'b0) == 1, "R named but not O: memory was written other than by the snoop data");
    snoop_mark();
    request(helper, REQ_READ_UNIQUE, line_named);
    expect_snoops("R named but not O, then a ReadUnique", SNP_UNIQUE, '{writer, sharer});

    // Stale: miss. A CleanInvalid takes the line first and leaves no entry.
    make_owner(writer, line_miss, 1'b0);
    mark(writer);
    send_first(other, REQ_CLEAN_INVALID, line_miss, 1'b0, 0, "miss");
    write_clean(writer, line_miss, "miss");
    env.wait_agent(other);
    env.wait_quiet(20);
    expect_answer("miss", writer, 1'b0);
    expect_state(writer, line_miss, ST_I);
    expect_true(axi_writes_of(line_miss, 1'b0) == 1, "miss: memory was written other than by the snoop data");
    snoop_mark();
    request(reader, REQ_READ_SHARED, line_miss);
    expect_no_snoops("miss, next reader");
    expect_grant(reader, line_miss, ST_E, 1'b0);

    // Stale: another owner. A ReadUnique takes the line by forward first.
    make_owner(writer, line_other, 1'b0);
    mark(writer);
    send_first(other, REQ_READ_UNIQUE, line_other, 1'b0, 0, "other owner");
    write_clean(writer, line_other, "other owner");
    env.wait_agent(other);
    expect_answer("O not R", writer, 1'b0);
    expect_state(writer, line_other, ST_I);
    expect_state(other, line_other, ST_M);

    // Stale: coarse cover. The owner's sharers overflow the pointers with one in the owner's group, and a CleanShared
    // leaves the owner covered by that group bit.
    if (IsLarge) begin
      int owner = 12;
      make_dirty(owner, line_coarse);
      void'(env.agents[owner].store(line_coarse));
      request(owner + 1, REQ_READ_SHARED, line_coarse);
      for (int idx = 0; idx < 5; idx++) request(32 + 4 * idx, REQ_READ_SHARED, line_coarse);
      expect_state(owner, line_coarse, ST_O);
      mark(owner);
      send_first(52, REQ_CLEAN_SHARED, line_coarse, 1'b0, 0, "coarse cover");
      write_clean(owner, line_coarse, "coarse cover");
      env.wait_agent(52);
      expect_answer("coarse cover", owner, 1'b0);
      expect_state(owner, line_coarse, ST_S);
      snoop_mark();
      request(56, REQ_READ_UNIQUE, line_coarse);
      expect_true(snoops_to_since(owner) == 1 && snoops_to_since(owner + 1) == 1,
                  "coarse cover: the ReadUnique did not snoop the owner and its group neighbour");
      expect_grant(56, line_coarse, ST_E, 1'b0);
    end else begin
      $display("INFO: the Small build has a precise sharer vector, so the coarse-cover row does not apply");
    end
    env.flush_and_check();
  endtask

  // MISS IN A TAG-LOST SET
  // The WriteClean's own lookup finds the uncorrectable tag in one set, and in another set a read of a second line
  // marks the set first. Either way the WriteClean misses, is asked for its data and sends no broadcast.
  task automatic tag_lost();
    line_t line_own = make_line(8101, 610);
    line_t line_marked = make_line(8102, 611);
    line_t line_marker = make_line(8103, 611);
    line_t line_broadcast = make_line(8104, 612);
    int way;
    calibrate();

    make_owner(writer, line_own, 1'b0);
    find_way(line_own, way);
    sf_flip(line_own, way, tag_offset + 3, tag_offset + 17);
    clear_errors();
    mark(writer);
    write_clean(writer, line_own, "own lookup finds the tag error");
    expect_answer("miss in a set whose tag the WriteClean's lookup lost", writer, 1'b1);
    expect_no_snoops("miss in a set whose tag the WriteClean's lookup lost");
    expect_error(ErrEccTagUncorr, "tag error found by the WriteClean");
    expect_state(writer, line_own, ST_E);
    expect_memory(writer, line_own, "tag lost by the WriteClean's lookup");
    snoop_mark();
    request(reader, REQ_READ_SHARED, line_own);
    expect_broadcasts("read after the WriteClean in the tag-lost set", 1);
    expect_grant(reader, line_own, ST_E, 1'b0);
    expect_state(writer, line_own, ST_I);

    make_owner(writer, line_marked, 1'b0);
    find_way(line_marked, way);
    sf_flip(line_marked, way, tag_offset + 5, tag_offset + 21);
    request(other, REQ_READ_SHARED, line_marker);
    mark(writer);
    write_clean(writer, line_marked, "set marked before");
    expect_answer("miss in a set marked tag-lost before", writer, 1'b1);
    expect_no_snoops("miss in a set marked tag-lost before");
    expect_memory(writer, line_marked, "set marked before");

    // A broadcast of another request empties the writer first, so the data goes with every byte enable clear
    make_owner(writer, line_broadcast, 1'b0);
    find_way(line_broadcast, way);
    sf_flip(line_broadcast, way, tag_offset + 7, tag_offset + 23);
    request(other, REQ_READ_SHARED, make_line(8105, 612));
    mark(writer);
    send_first(other, REQ_CLEAN_INVALID, line_broadcast, 1'b0, 0, "broadcast first");
    write_clean(writer, line_broadcast, "broadcast first");
    env.wait_agent(other);
    env.wait_quiet(20);
    expect_answer("miss in a tag-lost set after a broadcast took the line", writer, 1'b1, 1'b1);
    expect_state(writer, line_broadcast, ST_I);
    expect_true(axi_writes_of(line_broadcast, 1'b1) == 1,
                "broadcast first: memory was written other than by the broadcast's snoop data");
    env.flush_and_check();
  endtask

  // CROSSINGS
  // Another agent's request reaches the REQ port first, so its snoop meets the pending WriteClean, and the
  // WriteClean is then served on the entry that request left.
  task automatic crossing();
    crossing_t rounds[$];
    int unsigned round = 0;
    rounds.push_back('{"ReadShared over M", 1'b0, REQ_READ_SHARED, 1'b0, 1'b1, ST_S});
    rounds.push_back('{"ReadShared over O", 1'b1, REQ_READ_SHARED, 1'b0, 1'b1, ST_S});
    rounds.push_back('{"ReadExcl over M", 1'b0, REQ_READ_EXCL, 1'b0, 1'b1, ST_S});
    rounds.push_back('{"ReadUnique over M", 1'b0, REQ_READ_UNIQUE, 1'b0, 1'b0, ST_I});
    rounds.push_back('{"ReadUnique over O", 1'b1, REQ_READ_UNIQUE, 1'b0, 1'b0, ST_I});
    rounds.push_back('{"Upgrade of the sharer over O", 1'b1, REQ_UPGRADE, 1'b0, 1'b0, ST_I});
    rounds.push_back('{"ReadOnce over M", 1'b0, REQ_READ_ONCE, 1'b0, 1'b1, ST_E});
    rounds.push_back('{"ReadOnce over O", 1'b1, REQ_READ_ONCE, 1'b0, 1'b0, ST_S});
    rounds.push_back('{"CleanShared over M", 1'b0, REQ_CLEAN_SHARED, 1'b0, 1'b1, ST_E});
    rounds.push_back('{"CleanShared over O", 1'b1, REQ_CLEAN_SHARED, 1'b0, 1'b0, ST_S});
    rounds.push_back('{"CleanInvalid over M", 1'b0, REQ_CLEAN_INVALID, 1'b0, 1'b0, ST_I});
    rounds.push_back('{"CleanInvalid over O", 1'b1, REQ_CLEAN_INVALID, 1'b0, 1'b0, ST_I});
    rounds.push_back('{"WriteUniqueFull over M", 1'b0, REQ_WRITE_UNIQUE_FULL, 1'b0, 1'b0, ST_I});
    rounds.push_back('{"WriteUniquePtl over O", 1'b1, REQ_WRITE_UNIQUE_PTL, 1'b0, 1'b0, ST_I});
    rounds.push_back('{"Atomic over M", 1'b0, REQ_ATOMIC, 1'b0, 1'b0, ST_I});
    rounds.push_back('{"StashOnceShared to a third agent over M", 1'b0, REQ_STASH_ONCE_SHARED, 1'b1, 1'b0, ST_S});
    rounds.push_back('{"StashOnceUnique to a third agent over M", 1'b0, REQ_STASH_ONCE_UNIQUE, 1'b1, 1'b0, ST_I});
    rounds.push_back('{"write stash to the writer over M", 1'b0, REQ_WRITE_UNIQUE_FULL, 1'b1, 1'b0, ST_I});

    foreach (rounds[idx]) begin
      crossing_round(round, rounds[idx]);
      round++;
    end

    // Migratory grant, SnpUniqueFwdClean to the writer
    set_control(1'b1, 1);
    commit_and_wait(100, "migratory mode on");
    for (int idx = 0; idx < 2; idx++) begin
      line_t line = make_line(8300 + idx, 640 + idx);
      string what = $sformatf("migratory ReadShared, round %0d", idx);
      build_counter(other, writer, line);
      void'(env.agents[writer].store(line));
      mark(writer);
      send_first(reader, REQ_READ_SHARED, line, 1'b0, 0, what);
      write_clean(writer, line, what);
      env.wait_agent(reader);
      expect_true(snoops_since(SNP_UNIQUE_FWD_CLEAN) == 1, {what, ": no SnpUniqueFwdClean"});
      expect_true(env.agents[writer].wclean_snoops == snoops_mark + 1, {what, ": the snoop did not meet the WriteClean"});
      expect_answer(what, writer, 1'b0);
      expect_state(writer, line, ST_I);
      expect_grant(reader, line, ST_E, 1'b1);
    end
    set_control(1'b0, 2);
    commit_and_wait(100, "migratory mode off");
    victim_crossing();
    env.flush_and_check();
  endtask

  // A full set of single-sharer SC entries (ReadExcl misses) and the writer's UX line, so a ReadShared miss in the set must take the writer's line
  // as its victim. The WriteClean follows the miss by 0 to 7 cycles. When the back-invalidation reaches the
  // writer first, the WriteClean waits for it and then misses. When the WriteClean holds the way first, the miss
  // takes an SC line instead.
  task automatic victim_crossing();
    int holder_a = 8;
    int unsigned crossed = 0;
    for (int round = 0; round < 8; round++) begin
      int unsigned set = 770 + round;
      line_t line = make_line(9100 + round, set);
      line_t line_miss = make_line(9120 + round, set);
      string what = $sformatf("victim back-invalidation, WriteClean %0d cycles behind the miss", round);
      for (int idx = 0; idx < int'(SfWays) - 1; idx++) do_request(holder_a, REQ_READ_EXCL, make_line(9200 + 32 * round + idx, set));
      make_owner(writer, line, 1'b0);
      env.wait_quiet(20);
      mark(writer);
      send_first(reader, REQ_READ_SHARED, line_miss, 1'b0, 0, what);
      env.cycles(round);
      write_clean(writer, line, what);
      env.wait_agent(reader);
      env.wait_quiet(20);
      expect_grant(reader, line_miss, ST_E, 1'b0);
      $display("INFO: %s: %0d SnpCleanInvalid, %0d to the writer, %0d met the WriteClean", what,
               snoops_since(SNP_CLEAN_INVALID), snoops_to_since(writer), env.agents[writer].wclean_snoops - snoops_mark);
      if (env.agents[writer].wclean_snoops != snoops_mark) begin
        crossed++;
        expect_true(snoops_to_since(writer) == 1 && snoops_since(SNP_CLEAN_INVALID) >= 1,
                    {what, ": the writer got another snoop than SnpCleanInvalid"});
        expect_answer(what, writer, 1'b0);
        expect_state(writer, line, ST_I);
      end else begin
        expect_answer(what, writer, 1'b1);
        expect_state(writer, line, ST_E);
        expect_memory(writer, line, what);
      end
      env.agents[holder_a].flush_some();
      env.agents[reader].flush_some();
      env.agents[writer].flush_some();
      env.wait_quiet(20);
    end
    $display("INFO: %0d of 8 rounds had the victim back-invalidation meet the pending WriteClean", crossed);
    expect_true(crossed != 0, "no victim back-invalidation met a pending WriteClean");
  endtask

  task automatic crossing_round(int unsigned round, crossing_t spec);
    line_t line = make_line(8200 + round, 620 + round);
    int first = spec.op == REQ_UPGRADE ? sharer : other;
    int unsigned stash_tgt = spec.op == REQ_WRITE_UNIQUE_FULL ? writer : target;
    int unsigned declines = env.agents[writer].stash_forced_declines;
    string what = spec.name;

    make_owner(writer, line, spec.owner_in_o);
    mark(writer);
    send_first(first, spec.op, line, spec.stash, stash_tgt, what);
    write_clean(writer, line, what);
    env.wait_agent(first);
    if (spec.stash) env.wait_agent(target);
    env.wait_quiet(20);
    expect_true(env.agents[writer].wclean_snoops != snoops_mark, {what, ": no snoop met the pending WriteClean"});
    expect_answer(what, writer, spec.dbid, spec.dbid && spec.after == ST_E);
    expect_state(writer, line, spec.after);
    if (spec.after != ST_I) expect_memory(writer, line, what);
    if (spec.stash && stash_tgt == writer) begin
      expect_true(env.agents[writer].stash_forced_declines == declines + 1,
                  {what, ": the offer to the writer was not declined for its pending WriteClean"});
    end
    $display("INFO: %s: %s, writer left in %s", what, spec.dbid ? "RSP_COMP_DBID" : "RSP_COMP", spec.after.name());
  endtask

  // A snoop of a later transaction overtakes the RSP_COMP of a stale WriteClean. RSP credits are withheld and used
  // up by clean evictions, so the RSP_COMP waits in the slice while the ReadUnique behind it snoops the writer.
  task automatic overtake();
    int unsigned overtaken = 0;
    line_t spare[$];
    for (int idx = 0; idx < 40; idx++) begin
      spare.push_back(make_line(8400 + idx, 650 + idx % 8));
      request(helper, REQ_READ_SHARED, spare[idx]);
    end

    for (int round = 0; round < 2; round++) begin
      line_t line = make_line(8450 + round, 660 + round);
      string what = $sformatf("overtaking snoop, round %0d", round);
      make_owner(writer, line, 1'b1);

      // No RSP credit left at the slice
      env.fabric.hold_channel[fb_fabric::ChRsp] = 1'b1;
      env.idle_exempt = 20000;
      while (env.fabric.out_held[fb_fabric::ChRsp] != 0 && spare.size() != 0) begin
        void'(env.agents[helper].evict(spare.pop_front()));
        env.cycles(2);
      end
      expect_true(env.fabric.out_held[fb_fabric::ChRsp] == 0, {what, ": the slice still holds RSP credits"});

      // A ReadOnce leaves the writer in S, so its WriteClean is stale, and a ReadUnique follows it
      mark(writer);
      send_first(other, REQ_READ_ONCE, line, 1'b0, 0, what);
      if (!env.agents[writer].write_clean(line)) tb_fail({what, ": WriteClean not sent"});
      env.wait_agent(other);
      env.cycles(20);
      void'(env.agents[reader].read_unique(line));
      env.cycles(400);
      if (env.agents[writer].write_clean_open(line) && env.agents[writer].wclean_snoops - snoops_mark >= 2) overtaken++;
      $display("INFO: %s: writer %s, %0d snoops met its WriteClean, ReadUnique %s while RSP was held", what,
               env.agents[writer].state_of(line).name(), env.agents[writer].wclean_snoops - snoops_mark,
               env.agents[reader].busy() ? "waiting" : "done");

      env.fabric.hold_channel[fb_fabric::ChRsp] = 1'b0;
      env.idle_exempt = 0;
      env.wait_agent(writer);
      env.wait_agent(reader);
      env.wait_agent(helper);
      expect_answer(what, writer, 1'b0);
      expect_state(writer, line, ST_I);
      expect_grant(reader, line, ST_E, 1'b0);
    end
    $display("INFO: %0d of 2 rounds had the ReadUnique's snoop reach the writer before the RSP_COMP", overtaken);
    env.flush_and_check();
  endtask

  // OFFLINE AGENTS
  task automatic offline();
    int agent = 7;
    line_t line_held = make_line(8501, 670);
    line_t line_live = make_line(8502, SfSets - 3);
    line_t line_after = make_line(8503, 671);
    logic [ApbDataW-1:0] status;
    longint unsigned cycles;

    // Being taken offline: the sweep's snoop of another line is answered 4,000 cycles late
    make_dirty(agent, line_held);
    make_owner(agent, line_live, 1'b0);
    env.agents[agent].snoop_delay = 4000;
    clear_errors();
    go_offline(agent);
    env.cycles(5);
    mark(agent);
    write_clean(agent, line_live, "agent being taken offline");
    reg_read(RegStatus, status);
    expect_true(status[StBusy] && status[StAgentPending],
                $sformatf("STATUS 0x%08h: the offline operation ended before the WriteClean was refused", status));
    expect_refused("agent being taken offline", agent);
    expect_error(ErrReqOffline, "WriteClean of an agent being taken offline", agent);
    expect_state(agent, line_live, ST_M);
    wait_commit(30000, "agent offline", cycles);
    env.agents[agent].snoop_delay = 0;
    expect_state(agent, line_live, ST_I);
    expect_state(agent, line_held, ST_I);

    // Offline. The agent holds nothing now, so the requests are sent for a line in I.
    clear_errors();
    mark(agent);
    if (!env.agents[agent].issue(REQ_WRITE_CLEAN, line_after)) tb_fail("offline: WriteClean not sent");
    env.wait_agent(agent);
    expect_refused("offline agent", agent);
    expect_error(ErrReqOffline, "WriteClean of an offline agent", agent);
    clear_errors();
    mark(agent);
    if (!env.agents[agent].issue(REQ_WRITE_CLEAN, line_after, 0, ATOMIC_ADD, 1'b0, 1'b1, target)) begin
      tb_fail("offline: WriteClean with stash not sent");
    end
    env.wait_agent(agent);
    expect_refused("offline agent, stash set", agent);
    expect_error(ErrReqMalformed, "WriteClean with stash set from an offline agent", agent);

    // Back online, the WriteClean is served
    reg_write(RegCfgOnline0, '1);
    commit_and_wait(200, "agent online");
    fbm_set_online(agent, 1);
    make_owner(agent, line_after, 1'b0);
    mark(agent);
    write_clean(agent, line_after, "agent back online");
    expect_answer("agent back online", agent, 1'b1);
    env.flush_and_check();
  endtask

  // AGENT KEPT IN THE SNOOP SET AFTER A TAG LOSS
  // The lost line sits in the next to last odd set, so the sweep reaches it long after the lookup that finds the
  // error. The agent keeps that line dirty, and its WriteClean is refused while the operation runs and after it.
  task automatic kept_tag_lost();
    int agent = 6;
    line_t line_lost = make_line(8901, SfSets - 3);
    line_t line_probe = make_line(8902, SfSets - 3);
    line_t line_swept = make_line(8903, 750);
    logic [ApbDataW-1:0] status;
    longint unsigned cycles;
    int way;
    calibrate();

    make_owner(agent, line_lost, 1'b0);
    make_dirty(agent, line_swept);
    find_way(line_lost, way);
    clear_errors();
    go_offline(agent);
    sf_flip(line_lost, way, tag_offset + 3, tag_offset + 12);
    request(13, REQ_READ_SHARED, line_probe);
    expect_error(ErrEccTagUncorr, "two tag bits during the offline operation");

    clear_errors();
    mark(agent);
    write_clean(agent, line_lost, "tag lost while the agent is taken offline");
    reg_read(RegStatus, status);
    expect_true(status[StBusy] && status[StAgentPending],
                $sformatf("STATUS 0x%08h: the offline operation ended before the WriteClean was refused", status));
    expect_refused("tag lost while the agent is taken offline", agent);
    expect_error(ErrReqOffline, "WriteClean while the agent is taken offline after a tag loss", agent);
    wait_commit(30000, "offline with a tag lost in flight", cycles);
    expect_state(agent, line_swept, ST_I);
    expect_state(agent, line_lost, ST_M);

    clear_errors();
    mark(agent);
    write_clean(agent, line_lost, "agent kept in the snoop set");
    expect_refused("agent kept in the snoop set", agent);
    expect_error(ErrReqOffline, "WriteClean of an agent kept in the snoop set", agent);
    expect_state(agent, line_lost, ST_M);

    // Its EvictDirty is still served, and a reader finds the line in memory
    mark(agent);
    request(agent, REQ_EVICT_DIRTY, line_lost);
    expect_true(env.agents[agent].errors == errors_mark, "EvictDirty of the agent kept in the snoop set was refused");
    env.wait_quiet(50);
    request(14, REQ_READ_SHARED, line_lost);
    expect_grant(14, line_lost, ST_E, 1'b0);

    reg_write(RegCfgOnline0, '1);
    commit_and_wait(200, "agent online after a tag loss");
    fbm_set_online(agent, 1);
    env.flush_and_check();
  endtask

  // STASH FLAG
  task automatic malformed();
    line_t line = make_line(8601, 680);
    make_owner(writer, line, 1'b0);
    clear_errors();
    mark(writer);
    if (!env.agents[writer].write_clean(line, 1'b1, target)) tb_fail("stash set: WriteClean not sent");
    env.wait_agent(writer);
    expect_refused("WriteClean with stash set", writer);
    expect_error(ErrReqMalformed, "WriteClean with stash set", writer);
    expect_state(writer, line, ST_M);
    env.wait_quiet(20);
    expect_true(axi_writes_of(line, 1'b0) == 0, "WriteClean with stash set wrote memory");
    expect_no_snoops("WriteClean with stash set");

    mark(writer);
    write_clean(writer, line, "stash clear");
    expect_answer("the same WriteClean with stash clear", writer, 1'b1);
    expect_state(writer, line, ST_E);
    expect_memory(writer, line, "stash clear");
    env.flush_and_check();
  endtask

  // RETRY
  // Class 0 keeps six entries, six slow reads fill it, and the WriteClean is retried and resent on its grant
  task automatic retry();
    logic [ApbDataW-1:0] reserve;
    int unsigned fillers = 6;
    int first_filler = 8;
    reserve = {8'((TrkEntries - fillers) / 3), 8'((TrkEntries - fillers) / 3), 8'((TrkEntries - fillers) / 3), 8'(0)};
    reg_write(RegCfgReserve, reserve);
    commit_and_wait(200, "class reservations");
    foreach (env.agents[agent]) env.agents[agent].random_qos = 1'b0;

    for (int round = 0; round < 2; round++) begin
      line_t line = make_line(8700 + round, 690);
      int unsigned retries_before;
      string what = $sformatf("retried WriteClean, round %0d", round);
      make_owner(writer, line, round == 1);
      knobs.mem_lat_min = 400;
      knobs.mem_lat_max = 400;
      for (int idx = 0; idx < int'(fillers); idx++) begin
        if (!env.agents[first_filler + idx].read_shared(make_line(8710 + 8 * round + idx, 700 + idx))) begin
          tb_fail({what, ": filler not sent"});
        end
        env.cycles(2);
      end
      env.cycles(30);
      retries_before = env.agents[writer].retries;
      mark(writer);
      write_clean(writer, line, what);
      for (int idx = 0; idx < int'(fillers); idx++) env.wait_agent(first_filler + idx);
      knobs.mem_lat_min = 100;
      knobs.mem_lat_max = 100;
      expect_true(env.agents[writer].retries == retries_before + 1, {what, ": the WriteClean was not retried"});
      expect_answer(what, writer, 1'b1);
      expect_state(writer, line, round == 1 ? ST_S : ST_E);
      expect_memory(writer, line, what);
    end
    env.flush_and_check();
  endtask

  // EXTRA EVICTION DATA
  // The WriteClean's data carries one flit more with inverted data, a repeat of flit 0 between its two flits or a
  // copy of one flit after both. The extra flit must be dropped as for an EvictDirty, and memory keeps the line.
  task automatic unexpected();
    for (int round = 0; round < 3; round++) begin
      line_t line = make_line(9300 + round, 790 + round);
      bit after = round != 0;
      string what = after ? $sformatf("WriteClean data with flit %0d after both flits", round - 1) :
                            "WriteClean data with flit 0 repeated";
      make_owner(writer, line, round == 2);
      clear_errors();
      env.agents[writer].extra_sent = 0;
      env.agents[writer].arm_extra_flit(DAT_EVICT_DATA, after, round == 2);
      mark(writer);
      write_clean(writer, line, what);
      env.wait_quiet(50);
      expect_true(env.agents[writer].extra_sent == 1, {what, ": the extra flit was not sent"});
      expect_answer(what, writer, 1'b1);
      expect_error(ErrUnexpectedMsg, what, writer);
      expect_memory(writer, line, what);
      clear_errors();
    end
    env.flush_and_check();
  endtask

  // PARTLY WRITTEN LINE
  // The writer sends byte enables only for the words its stores changed, and W must carry exactly those strobes
  task automatic partial();
    for (int round = 0; round < 4; round++) begin
      line_t line = make_line(8800 + round, 720 + round);
      line_be_t be = '0;
      bit [DataW-1:0] beat;
      axi_write_t last;
      string what = $sformatf("partly written line, round %0d", round);
      make_dirty(writer, line);
      for (int idx = 0; idx <= round; idx++) void'(env.agents[writer].store(line));
      if (round == 3) begin
        request(sharer, REQ_READ_SHARED, line);
        expect_state(writer, line, ST_O);
      end
      for (int beat_idx = 0; beat_idx < FlitsPerLine; beat_idx++) begin
        fbm_mem_read(longint'(line), beat_idx, beat);
        for (int byte_idx = 0; byte_idx < BeW; byte_idx++) begin
          if (beat[byte_idx*8+:8] != env.agents[writer].data[line][(beat_idx*DataW)+byte_idx*8+:8]) begin
            be[beat_idx*BeW+byte_idx] = 1'b1;
          end
        end
      end
      expect_true(be != '0, {what, ": the stores changed no byte"});
      env.agents[writer].wclean_be = be;
      env.agents[writer].wclean_be_armed = 1'b1;
      mark(writer);
      write_clean(writer, line, what);
      env.wait_quiet(20);
      expect_answer(what, writer, 1'b1);
      expect_true(axi_writes_of(line, 1'b0) == 1, {what, ": the line was not written to memory once"});
      foreach (axi_log[idx]) if (idx >= int'(axi_mark) && axi_log[idx].line == line) last = axi_log[idx];
      if ({last.strb[1], last.strb[0]} != be) begin
        tb_fail($sformatf("%s: W strobes %h, byte enables %h", what, {last.strb[1], last.strb[0]}, be));
      end
      expect_memory(writer, line, what);
      $display("INFO: %s: byte enables and W strobes %h", what, be);
    end
    env.flush_and_check();
  endtask
endclass
