class fb_tests_stash_close extends fb_tests_stash;
  int first_filler = 8;  // agents 8 and up hold one shared line each of a filled set
  int unsigned memory_faults = 0;
  string first_memory_fault = "";

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_stash_close(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    case (name)
      "top_stash_close_victim_full": victim_sweep(KIND_WRITE_FULL);
      "top_stash_close_victim_once_shared": victim_sweep(KIND_ONCE_SHARED);
      "top_stash_close_victim_once_unique": victim_sweep(KIND_ONCE_UNIQUE);
      "top_stash_close_ptl_read_error": ptl_read_error_plain();
      "top_stash_close_ptl_stash_read_error": ptl_read_error_stash();
      "top_stash_close_once_read_error": once_read_error();
      "top_stash_close_read_once_error": read_once_error();
      "top_stash_close_atomic_read_error": atomic_read_error();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // MEMORY IMAGE
  function line_data_t memory_of(line_t line);
    line_data_t value;
    bit [DataW-1:0] beat;
    fbm_mem_read(longint'(line), 0, beat);
    value[DataW-1:0] = beat;
    fbm_mem_read(longint'(line), 1, beat);
    value[2*DataW-1:DataW] = beat;
    return value;
  endfunction

  function line_data_t merge_bytes(line_data_t old_value, line_data_t new_value, line_be_t be);
    for (int idx = 0; idx < 2 * BeW; idx++) begin
      if (be[idx]) old_value[idx*8+:8] = new_value[idx*8+:8];
    end
    return old_value;
  endfunction

  // A wrong line is reported and then put right in memory, so that the later rounds start from the expected image
  // and one run shows every case. The test fails at its end.
  function bit expect_memory(string what, line_t line, line_data_t want, line_data_t old_image);
    line_data_t seen = memory_of(line);
    int bad = 0;
    int first = -1;
    int from_read = 0;
    string message;
    if (seen == want) return 1'b1;
    for (int idx = 0; idx < 2 * BeW; idx++) begin
      if (seen[idx*8+:8] == want[idx*8+:8]) continue;
      bad++;
      if (first < 0) first = idx;
      if (seen[idx*8+:8] == ~old_image[idx*8+:8]) from_read++;
    end
    message = $sformatf("%s: memory line 0x%0h differs in %0d bytes, %0d of them hold the failed read's data, byte %0d is 0x%02h, expected 0x%02h",
                        what, line, bad, from_read, first, seen[first*8+:8], want[first*8+:8]);
    $display("ERROR: %s (cycle %0d)", message, now);
    if (memory_faults == 0) first_memory_fault = message;
    memory_faults++;
    fbm_mem_write(longint'(line), 0, want[DataW-1:0], '1);
    fbm_mem_write(longint'(line), 1, want[2*DataW-1:DataW], '1);
    return 1'b0;
  endfunction

  function void expect_no_memory_fault(int rounds);
    if (memory_faults != 0) begin
      tb_fail($sformatf("%0d of %0d rounds left a wrong memory line, first: %s", memory_faults, rounds, first_memory_fault));
    end
  endfunction

  function void fail_reads(line_t line);
    env.mem.fail_lines[line] = 1'b1;
  endfunction

  function void heal_reads(line_t line);
    env.mem.fail_lines.delete(line);
  endfunction

  function int unsigned reads_since();
    return env.mem.ar_count - reads_mark;
  endfunction

  // Owner in E under a UX entry, so a snoop brings no data
  task automatic make_clean_owner(line_t line);
    request(holder_a, REQ_READ_SHARED, line);
    expect_grant(holder_a, line, ST_E, 1'b0);
  endtask

  task automatic expect_read_error_logged(string what);
    if (reads_since() != 0) expect_error(ErrAxiRead, what);
  endtask

  // ONE OFFER PER STASH
  // Every way of the set holds a live entry, and the next miss in the set victimizes the stash's line. In the first
  // half that line is the only UX entry (dirty owner) among shared ones, which the victim rule prefers. In the
  // second every entry is SC and the stash's line, filled first, is the PLRU choice. The stash follows the miss by
  // 0 to 8 cycles. Further rounds put a lead read of another set of the same bank 2 to 7 cycles before the miss,
  // so that its SF write can hold the miss off P0, and the stash follows by 0 to 6.
  //
  // The stash may be served after the victim (a miss once the back-invalidation has freed) or, where its lookup
  // went first, as a hit. Each round accepts either order, told apart by the old holder's snoop, and checks the
  // outcome of that order: one offer, one grant in the stated state, one accept counted.
  typedef struct {
    int unsigned gap;
    int lead;  // cycles from the lead read to the miss, or -1 for none
  } victim_timing_t;

  typedef struct {
    int tgt;
    snp_op_e opcode;
  } snoop_seen_t;

  snoop_seen_t line_snoops[line_t][$];
  int unsigned next_set = 1600;

  task automatic watch_line_snoops();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.snp_valid) line_snoops[vif.snp_flit.line].push_back('{int'(vif.snp_flit.tgt), vif.snp_flit.opcode});
      end
    join_none
  endtask

  function int unsigned snoops_of(line_t line, int tgt, snp_op_e opcode);
    int unsigned count = 0;
    if (!line_snoops.exists(line)) return 0;
    foreach (line_snoops[line][idx]) begin
      if (line_snoops[line][idx].tgt == tgt && line_snoops[line][idx].opcode == opcode) count++;
    end
    return count;
  endfunction

  task automatic victim_sweep(stash_kind_e kind);
    victim_timing_t timings[$];
    int unsigned victim_first = 0;
    int unsigned rounds = 0;
    bit offsets_seen[int];
    string offsets = "";
    int only_gap = -1;

    // +stash_gap=N runs one gap alone
    void'($value$plusargs("stash_gap=%d", only_gap));
    for (int gap = 0; gap <= 8; gap++) timings.push_back('{gap: gap, lead: -1});
    for (int lead = 2; lead <= 7; lead++) begin
      for (int gap = 0; gap <= 6; gap++) timings.push_back('{gap: gap, lead: lead});
    end
    start();
    watch_ports();
    watch_line_snoops();
    answer_mode(target, 1'b1);
    for (int shared = 0; shared < 2; shared++) begin
      foreach (timings[idx]) begin
        int offset;
        bit first;
        if (only_gap >= 0 && timings[idx].gap != only_gap) continue;
        victim_round(kind, timings[idx], shared[0], offset, first);
        offsets_seen[offset] = 1'b1;
        victim_first += first;
        rounds++;
      end
    end
    foreach (offsets_seen[offset]) offsets = {offsets, $sformatf(" %0d", offset)};
    $display("INFO: %s: %0d rounds, the stash followed the miss by%s cycles at the REQ port, and was served after the victim in %0d rounds and as a hit in %0d",
             kind.name(), rounds, offsets, victim_first, rounds - victim_first);
    expect_true(victim_first != 0, "no round had the miss victimize the stash's line first");
    env.flush_and_check();
  endtask

  task automatic victim_round(stash_kind_e kind, victim_timing_t timing, bit shared, output int offset,
                              output bit victim_first);
    int unsigned set = next_set;
    line_t line = make_line(9000 + set, set);
    line_t miss = make_line(9001 + set, set);
    line_t lead = make_line(9002 + set, set + 8);
    line_t fill[$];
    longint unsigned mark_cycle;
    int unsigned grants_before;
    int others[$];
    line_state_e want;
    line_state_e holder_left;
    bit forwarded_after;
    string what;
    next_set += 16;

    // Fill the set
    if (shared) do_request(holder_a, REQ_READ_EXCL, line);
    for (int idx = 0; idx < int'(SfWays) - 1; idx++) begin
      fill.push_back(make_line(9100 + set + idx, set));
      if (!env.agents[first_filler + idx].read_excl(fill[idx])) tb_fail($sformatf("agent %0d could not read", first_filler + idx));
      if (shared) env.wait_agent(first_filler + idx);
    end
    for (int idx = 0; idx < int'(SfWays) - 1; idx++) env.wait_agent(first_filler + idx);
    if (!shared) make_dirty(holder_a, line);
    stash_mark();
    grants_before = env.agents[target].stash_grants;

    // Race. At a gap of 0 the miss and the stash wait in the fabric together and leave in consecutive cycles.
    mark_cycle = now;
    if (timing.lead >= 0) begin
      void'(env.agents[neighbour].read_shared(lead));
      env.cycles(timing.lead);
      #3;
    end
    void'(env.agents[reader].read_shared(miss));
    if (timing.gap > 0) begin
      env.cycles(timing.gap);
      #3;
    end
    if (!send_stash(kind, requester, line, target, pattern(3100 + set))) tb_fail("stash not sent");
    while (!req_cycle.exists(miss) || !req_cycle.exists(line) || req_cycle[line] <= mark_cycle) env.cycles(1);
    offset = int'(longint'(req_cycle[line]) - longint'(req_cycle[miss]));
    what = $sformatf("%s %0d cycles behind the miss that victimizes its %s line (%s)", kind.name(), offset,
                     shared ? "SC" : "dirty UX", timing.lead < 0 ? "no lead read" :
                     $sformatf("lead read %0d cycles ahead", int'(longint'(req_cycle[miss]) - longint'(req_cycle[lead]))));
    env.wait_agent(reader);
    env.wait_agent(requester);
    env.wait_agent(neighbour);
    env.wait_quiet(20);

    // One offer, one grant, counted once
    victim_first = snoops_of(line, holder_a, SNP_CLEAN_INVALID) != 0;
    expect_offer(what, target, line, 1, kind == KIND_ONCE_SHARED ? SNP_STASH_SHARED : SNP_STASH_UNIQUE);
    expect_true(env.agents[target].stash_grants - grants_before == 1,
                $sformatf("%s: %0d stash grants to the target", what, env.agents[target].stash_grants - grants_before));
    if (is_write(kind)) want = ST_M;
    else if (kind == KIND_ONCE_UNIQUE || victim_first) want = ST_E;
    else want = ST_S;
    expect_stash_grant(what, target, line, want);
    expect_stash_counts(what, 1, 1, 0, 0);

    // After the victim, the old holder gets the back-invalidation alone, and the stash misses and takes a victim of
    // its own. As a hit, the stash snoops the holder as the protocol notes say, and the miss takes another victim.
    if (victim_first) begin
      expect_true(snoops_to_since(holder_a) == 1,
                  $sformatf("%s: the old holder got %0d snoops, expected the back-invalidation alone", what,
                            snoops_to_since(holder_a)));
      expect_true(snoops_since(SNP_UNIQUE) == 0 && snoops_since(SNP_SHARED) == 0,
                  $sformatf("%s: %0d SnpUnique and %0d SnpShared after the victim", what, snoops_since(SNP_UNIQUE),
                            snoops_since(SNP_SHARED)));
      expect_true(snoops_since(SNP_CLEAN_INVALID) == 2,
                  $sformatf("%s: %0d SnpCleanInvalid, expected the two victims", what, snoops_since(SNP_CLEAN_INVALID)));
      holder_left = ST_I;
      forwarded_after = 1'b1;
    end else begin
      snp_op_e first_pass = kind == KIND_ONCE_SHARED ? SNP_SHARED : SNP_UNIQUE;
      int unsigned want_snoops = kind == KIND_ONCE_SHARED && shared ? 0 : 1;
      expect_true(snoops_to_since(holder_a) == want_snoops && snoops_of(line, holder_a, first_pass) == want_snoops,
                  $sformatf("%s: the stash was served first, and the old holder got %0d snoops, expected %0d %s", what,
                            snoops_to_since(holder_a), want_snoops, first_pass.name()));
      expect_true(snoops_since(SNP_CLEAN_INVALID) == 1,
                  $sformatf("%s: %0d SnpCleanInvalid, expected the miss's victim alone", what,
                            snoops_since(SNP_CLEAN_INVALID)));
      holder_left = kind == KIND_ONCE_SHARED ? ST_S : ST_I;
      forwarded_after = kind != KIND_ONCE_SHARED;
    end
    expect_true(snoops_total_since() == (victim_first ? 3 : 2 + (kind == KIND_ONCE_SHARED && shared ? 0 : 1)),
                $sformatf("%s: %0d snoops in all", what, snoops_total_since()));
    expect_state(holder_a, line, holder_left);
    expect_grant(reader, miss, ST_E, 1'b0);
    expect_writes(what, !shared);

    // A later reader finds the target as owner, or a shared line
    request(neighbour, REQ_READ_SHARED, line);
    expect_grant(neighbour, line, ST_S, forwarded_after);

    // Clean up
    others = '{holder_a, target, reader, neighbour};
    for (int idx = 0; idx < int'(SfWays) - 1; idx++) others.push_back(first_filler + idx);
    foreach (others[idx]) env.agents[others[idx]].flush_some();
    env.wait_quiet(20);
    $display("INFO: %s: served %s, passed", what, victim_first ? "after the victim" : "as a hit");
  endtask

  // PARTIAL WRITE OVER A FAILED READ
  // Every read of the line answers SLVERR with memory inverted. With no snoop data the write must reach memory with
  // its byte enables as strobes, so every byte it did not enable keeps its old value. Cases rotate over a clean UX
  // owner answering at once, the same owner answering 300 cycles late, and a miss.
  task automatic ptl_read_error_plain();
    start();
    for (int round = 0; round < 9; round++) begin
      int unsigned mode = round % 3;
      line_t line = make_line(9400 + round, 1900 + round);
      line_be_t be = partial_be(round);
      line_data_t value = pattern(3300 + round);
      line_data_t old_image;
      bit ok;
      string what = $sformatf("WriteUniquePtl round %0d over a failed read (%s)", round,
                              mode == 0 ? "clean owner" : mode == 1 ? "clean owner answering late" : "miss");

      if (mode != 2) make_clean_owner(line);
      clear_errors();
      stash_mark();
      old_image = memory_of(line);
      env.agents[holder_a].snoop_delay = mode == 1 ? 300 : 0;
      fail_reads(line);
      do_write(requester, line, 1'b0, value, be);
      env.wait_quiet(20);
      heal_reads(line);
      env.agents[holder_a].snoop_delay = 0;

      expect_true(snoops_since(SNP_UNIQUE) == (mode != 2), $sformatf("%s: %0d SnpUnique", what, snoops_since(SNP_UNIQUE)));
      expect_state(holder_a, line, ST_I);
      expect_writes(what, 1);
      ok = expect_memory(what, line, merge_bytes(old_image, value, be), old_image);
      expect_read_error_logged(what);
      $display("INFO: %s: %0d memory reads, memory %s", what, reads_since(), ok ? "as expected" : "wrong");
      request(reader, REQ_READ_SHARED, line);
      expect_grant(reader, line, ST_E, 1'b0);
      request(reader, REQ_EVICT_CLEAN, line);
    end
    expect_no_memory_fault(9);
    env.flush_and_check();
  endtask

  // The same for a WriteUniquePtl stash: dropped at the offer pass on a miss and over a clean owner, and dropped at
  // its first pass (target is the requester), where it is the plain write
  task automatic ptl_read_error_stash();
    start();
    answer_mode(target, 1'b1);
    for (int round = 0; round < 8; round++) begin
      bit hit = round % 2 == 1;
      bit own = (round / 2) % 2 == 1;
      int to = own ? requester : target;
      line_t line = make_line(9500 + round, 1920 + round);
      line_be_t be = partial_be(round);
      line_data_t value = pattern(3400 + round);
      line_data_t old_image;
      bit ok;
      string what = $sformatf("WriteUniquePtl stash round %0d over a failed read (%s, %s)", round,
                              hit ? "clean owner" : "miss", own ? "target is the requester" : "target accepts");

      if (hit) make_clean_owner(line);
      clear_errors();
      stash_mark();
      old_image = memory_of(line);
      fail_reads(line);
      do_stash(KIND_WRITE_PTL, requester, line, to, value, be);
      heal_reads(line);

      expect_stash_counts(what, 0, 0, 0, 1);
      expect_no_stash_grant(what, to, line);
      expect_true(snoops_since(SNP_UNIQUE) == hit, $sformatf("%s: %0d SnpUnique", what, snoops_since(SNP_UNIQUE)));
      expect_state(holder_a, line, ST_I);
      expect_writes(what, 1);
      ok = expect_memory(what, line, merge_bytes(old_image, value, be), old_image);
      expect_read_error_logged(what);
      $display("INFO: %s: %0d memory reads, memory %s", what, reads_since(), ok ? "as expected" : "wrong");
      request(reader, REQ_READ_SHARED, line);
      expect_grant(reader, line, ST_E, 1'b0);
      request(reader, REQ_EVICT_CLEAN, line);
    end
    expect_no_memory_fault(8);
    env.flush_and_check();
  endtask

  // STASHONCE OVER A FAILED READ
  // The target is granted the state it would get without the error, with err set, and memory is not written. The
  // target drops its copy at once, because its data is the failed read's.
  task automatic once_read_error();
    start();
    answer_mode(target, 1'b1);
    for (int round = 0; round < 4; round++) begin
      stash_kind_e kind = round % 2 == 0 ? KIND_ONCE_SHARED : KIND_ONCE_UNIQUE;
      bit hit = round >= 2;
      line_t line = make_line(9600 + round, 1940 + round);
      line_data_t old_image;
      bit ok;
      line_state_e want;
      string what = $sformatf("%s over a failed read (%s)", kind.name(), hit ? "clean owner" : "miss");

      if (hit) make_clean_owner(line);
      clear_errors();
      stash_mark();
      old_image = memory_of(line);
      fail_reads(line);
      do_stash(kind, requester, line, target);
      heal_reads(line);

      want = kind == KIND_ONCE_SHARED && hit ? ST_S : ST_E;
      expect_offer(what, target, line, 1, kind == KIND_ONCE_SHARED ? SNP_STASH_SHARED : SNP_STASH_UNIQUE);
      expect_stash_counts(what, 1, 1, 0, 0);
      expect_stash_grant(what, target, line, want);
      expect_true(env.agents[target].last_stash_err[line], {what, ": the target's data came without err"});
      expect_writes(what, 0);
      ok = expect_memory(what, line, old_image, old_image);
      expect_read_error_logged(what);
      $display("INFO: %s: %0d memory reads, memory %s", what, reads_since(), ok ? "as expected" : "wrong");
      if (hit) expect_state(holder_a, line, kind == KIND_ONCE_SHARED ? ST_S : ST_I);
      request(target, REQ_EVICT_CLEAN, line);
      env.agents[holder_a].flush_some();
      env.wait_quiet(20);
      request(reader, REQ_READ_SHARED, line);
      expect_grant(reader, line, ST_E, 1'b0);
      request(reader, REQ_EVICT_CLEAN, line);
    end
    expect_no_memory_fault(4);
    env.flush_and_check();
  endtask

  // READONCE AND CLEANSHARED OVER A FAILED READ
  // Neither merges anything, so memory must stay as it was. A ReadOnce gets its data with err.
  task automatic read_once_error();
    start();
    for (int round = 0; round < 4; round++) begin
      bit clean_shared = round >= 2;
      bit hit = round % 2 == 1;
      line_t line = make_line(9700 + round, 1960 + round);
      line_data_t old_image;
      bit ok;
      string what = $sformatf("%s over a failed read (%s)", clean_shared ? "CleanShared" : "ReadOnce",
                              hit ? "clean owner" : "miss");

      if (hit) make_clean_owner(line);
      clear_errors();
      stash_mark();
      old_image = memory_of(line);
      fail_reads(line);
      do_request(reader, clean_shared ? REQ_CLEAN_SHARED : REQ_READ_ONCE, line);
      env.wait_quiet(20);
      heal_reads(line);

      expect_true(snoops_since(SNP_CLEAN_SHARED) == hit, $sformatf("%s: %0d SnpCleanShared", what,
                                                                  snoops_since(SNP_CLEAN_SHARED)));
      if (hit) expect_state(holder_a, line, ST_E);
      if (!clean_shared) begin
        expect_grant(reader, line, ST_I, 1'b0);
        expect_true(env.agents[reader].last_grant_err[line], {what, ": the data came without err"});
      end
      expect_writes(what, 0);
      ok = expect_memory(what, line, old_image, old_image);
      expect_read_error_logged(what);
      $display("INFO: %s: %0d memory reads, memory %s", what, reads_since(), ok ? "as expected" : "wrong");
      env.agents[holder_a].flush_some();
      env.wait_quiet(20);
    end
    expect_no_memory_fault(4);
    env.flush_and_check();
  endtask

  // ATOMIC OVER A FAILED READ
  // Every read of the line answers SLVERR with memory inverted. With no snoop data the atomic must not be applied
  // and the line must not be written at all. A dirty owner's snoop data replaces the failed read, so the operation is
  // applied to that data and the new line is written, with err clear because no data of the failed read was used.
  // Faults are counted per round and the test fails at its end, so that one run shows every case.
  int unsigned round_faults = 0;
  string first_round_fault = "";

  function void expect_round(bit ok, string message);
    if (ok) return;
    $display("ERROR: %s (cycle %0d)", message, now);
    if (round_faults == 0) first_round_fault = message;
    round_faults++;
  endfunction

  function line_data_t atomic_applied(line_data_t old_value, atomic_op_e op, bit dword, int offset, bit [63:0] operand);
    int size = dword ? 8 : 4;
    bit [63:0] mask = dword ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff;
    bit [63:0] value = '0;
    for (int byte_idx = 0; byte_idx < size; byte_idx++) value[byte_idx*8+:8] = old_value[(offset+byte_idx)*8+:8];
    case (op)
      ATOMIC_ADD: value = (value + operand) & mask;
      ATOMIC_SWAP: value = operand & mask;
      default: tb_fail($sformatf("no expected value for atomic op %s", op.name()));
    endcase
    for (int byte_idx = 0; byte_idx < size; byte_idx++) old_value[(offset+byte_idx)*8+:8] = value[byte_idx*8+:8];
    return old_value;
  endfunction

  task automatic atomic_read_error();
    start();
    for (int round = 0; round < 8; round++) begin
      int unsigned mode = round % 4;
      bit swap = round >= 4;
      atomic_op_e op = swap ? ATOMIC_SWAP : ATOMIC_ADD;
      bit dword = !swap;
      int offset = swap ? 36 : 8;
      bit [63:0] operand = swap ? 64'h5a5a_0f0f : 64'h0123_4567_89ab_cdef;
      line_t line = make_line(9800 + round, 1980 + round);
      line_data_t old_image;
      line_data_t want;
      bit ok;
      string what = $sformatf("Atomic %s round %0d over a failed read (%s)", op.name(), round,
                              mode == 0 ? "miss" : mode == 1 ? "clean owner" :
                              mode == 2 ? "clean owner answering late" : "dirty owner");

      if (mode != 0) make_clean_owner(line);
      if (mode == 3) begin
        void'(env.agents[holder_a].store(line));
        void'(env.agents[holder_a].store(line));
      end
      clear_errors();
      stash_mark();
      old_image = memory_of(line);
      want = mode == 3 ? atomic_applied(env.agents[holder_a].data[line], op, dword, offset, operand) : old_image;
      env.agents[holder_a].snoop_delay = mode == 2 ? 300 : 0;
      fail_reads(line);
      do_atomic(reader, line, op, dword, offset, operand);
      env.wait_quiet(20);
      heal_reads(line);
      env.agents[holder_a].snoop_delay = 0;

      expect_true(snoops_since(SNP_UNIQUE) == (mode != 0), $sformatf("%s: %0d SnpUnique", what, snoops_since(SNP_UNIQUE)));
      expect_state(holder_a, line, ST_I);
      if (mode == 3) begin
        expect_round(!env.agents[reader].last_atomic_err,
                     $sformatf("%s: result err %0b after %0d memory reads", what, env.agents[reader].last_atomic_err,
                               reads_since()));
        expect_round(writes_since() != 0, {what, ": the new line was not written"});
      end else begin
        expect_round(reads_since() != 0, {what, ": no memory read of the old line"});
        expect_round(env.agents[reader].last_atomic_err, {what, ": the result came without err"});
        expect_round(writes_since() == 0, $sformatf("%s: %0d memory writes, expected none", what, writes_since()));
      end
      ok = expect_memory(what, line, want, old_image);
      expect_read_error_logged(what);
      $display("INFO: %s: %0d memory reads, %0d writes, memory %s", what, reads_since(), writes_since(),
               ok ? "as expected" : "wrong");
      request(neighbour, REQ_READ_SHARED, line);
      expect_grant(neighbour, line, ST_E, 1'b0);
      request(neighbour, REQ_EVICT_CLEAN, line);
    end
    expect_no_memory_fault(8);
    if (round_faults != 0) tb_fail($sformatf("%0d faults in 8 rounds, first: %s", round_faults, first_round_fault));
    env.flush_and_check();
  endtask
endclass
