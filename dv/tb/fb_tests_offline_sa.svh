class fb_tests_offline_sa extends fb_tests_cases;
  typedef struct {
    int tgt;
    snp_op_e opcode;
    longint unsigned cycle;
  } snoop_seen_t;

  snoop_seen_t line_snoops[line_t][$];

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_offline_sa(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    case (name)
      "top_offline_sa_entry": offline_sa_entry();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // SNOOPS PER LINE
  task automatic watch_line_snoops();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.snp_valid) begin
          line_snoops[vif.snp_flit.line].push_back('{int'(vif.snp_flit.tgt), vif.snp_flit.opcode, now});
        end
      end
    join_none
  endtask

  function int unsigned snoops_of_line(line_t line);
    return line_snoops.exists(line) ? line_snoops[line].size() : 0;
  endfunction

  // Snoops of the line with this opcode to tgt from index first of its log on
  function int unsigned snoops_to(line_t line, int tgt, snp_op_e opcode, int unsigned first);
    int unsigned count = 0;
    if (!line_snoops.exists(line)) return 0;
    for (int idx = int'(first); idx < line_snoops[line].size(); idx++) begin
      if (line_snoops[line][idx].tgt == tgt && line_snoops[line][idx].opcode == opcode) count++;
    end
    return count;
  endfunction

  // SF ENTRY ENCODING
  // Check bit r of a codeword is the parity of the data bits whose Hsiao column holds r. The row holds the tag
  // codeword in its low bits and the body codeword above it, each with its data below its check bits.
  function automatic logic [7:0] check_bits(int unsigned width, logic [63:0] value);
    fb_secded_pkg::secded_cols_t cols = fb_secded_pkg::secded_cols(width);
    logic [7:0] check = '0;
    for (int unsigned row = 0; row < secded_check_w(width); row++) begin
      for (int unsigned column = 0; column < width; column++) check[row] ^= value[column] & cols[column][row];
    end
    return check;
  endfunction

  function automatic logic [SfRowW-1:0] encode_entry(logic [SfRowW-1:0] row, dir_tag_t tag, dir_body_t body);
    logic [7:0] tag_check = check_bits(DirTagDataW, 64'(tag));
    logic [7:0] body_check = check_bits(DirBodyDataW, 64'(body));
    row[DirTagDataW-1:0] = tag;
    row[DirTagDataW+:DirTagCheckW] = tag_check[DirTagCheckW-1:0];
    row[DirTagCodeW+:DirBodyDataW] = body;
    row[DirTagCodeW+DirBodyDataW+:DirBodyCheckW] = body_check[DirBodyCheckW-1:0];
    return row;
  endfunction

  function automatic dir_tag_t row_tag(logic [SfRowW-1:0] row);
    return dir_tag_t'(row[DirTagDataW-1:0]);
  endfunction

  function automatic dir_body_t row_body(logic [SfRowW-1:0] row);
    return dir_body_t'(row[DirTagCodeW+:DirBodyDataW]);
  endfunction

  // Way and row of the line's valid entry, or -1
  task automatic entry_of(line_t line, output int way, output logic [SfRowW-1:0] found);
    logic [SfRowW-1:0] row;
    way = -1;
    found = '0;
    for (int idx = 0; idx < int'(SfWays); idx++) begin
      sf_read(line, idx, row);
      if (row_tag(row).tag === line_tag(line) && row_tag(row).state !== DIR_I) begin
        way = idx;
        found = row;
      end
    end
  endtask

  // MEMORY
  function line_data_t memory_of(line_t line);
    line_data_t value;
    bit [DataW-1:0] beat;
    fbm_mem_read(longint'(line), 0, beat);
    value[DataW-1:0] = beat;
    fbm_mem_read(longint'(line), 1, beat);
    value[2*DataW-1:DataW] = beat;
    return value;
  endfunction

  // Both W beats of a write of the line carry the value with every strobe set
  function bit write_holds(fb_axi_mem::write_t write, line_t line, line_data_t value);
    return write.line == line && write.beat[0].strb == '1 && write.beat[1].strb == '1 &&
        write.beat[0].data == value[DataW-1:0] && write.beat[1].data == value[2*DataW-1:DataW];
  endfunction

  // The value is in memory, or a write of it has had its W beats taken and waits for its B response
  function bit memory_has(line_t line, line_data_t value);
    if (memory_of(line) == value) return 1'b1;
    if (env.mem.b_active && write_holds(env.mem.b_cur, line, value)) return 1'b1;
    foreach (env.mem.writes[idx]) begin
      if (write_holds(env.mem.writes[idx], line, value)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // OFFLINE SWEEP OVER AN SA ENTRY
  task automatic offline_sa_entry();
    int target = 5;
    int reader = 6;
    int sharer = 7;
    line_t line = make_line(7700, 610);
    line_t other = make_line(7701, 611);
    line_data_t stored;
    logic [SfRowW-1:0] row;
    logic [SfRowW-1:0] sa_row;
    logic [SfRowW-1:0] readback;
    dir_body_t body;
    int way;
    int unsigned mark;
    int unsigned other_mark;
    int unsigned missing = 0;
    int first_missing = -1;
    int unsigned reads_before;
    longint unsigned commit_cycle;
    longint unsigned cycles;
    start();
    watch_line_snoops();
    clear_errors();

    // Lines of the two agents
    make_dirty(target, line);
    void'(env.agents[target].store(line));
    void'(env.agents[target].store(line));
    request(reader, REQ_READ_SHARED, other);
    request(sharer, REQ_READ_SHARED, other);
    expect_state(reader, other, ST_S);
    expect_state(sharer, other, ST_S);
    env.wait_quiet(50);
    stored = env.agents[target].data[line];
    expect_true(memory_of(line) != stored, "the stored data of the dirty line is already in memory");

    // The entry as the pipe wrote it, checked against the layout of the architecture notes
    entry_of(line, way, row);
    expect_true(way >= 0, $sformatf("line 0x%0h not found in any way of its SF set", line));
    body = row_body(row);
    expect_true(row_tag(row).state === DIR_UX && body.owner === agent_t'(target) &&
                    encode_entry(row, row_tag(row), body) === row,
                $sformatf("SF row 0x%032h of line 0x%0h, way %0d, is not a UX entry of owner %0d in the expected layout",
                          row, line, way, target));

    // SA with both codewords valid, so that no read finds an error and nothing broadcasts before the sweep
    sa_row = encode_entry(row, '{tag: line_tag(line), state: DIR_SA}, '0);
    sf_access(1'b1, line, way, sa_row, readback);
    expect_true(readback === sa_row, "the SA entry did not read back from the SF backdoor");
    $display("INFO: line 0x%0h way %0d rewritten from 0x%032h to the SA entry 0x%032h", line, way, row, sa_row);
    mark = snoops_of_line(line);
    other_mark = snoops_of_line(other);
    env.cycles(50);

    // Offline commit
    reg_write(RegCfgOnline0, ~(32'h1 << target));
    fbm_set_online(target, 0);
    expect_true(snoops_of_line(line) == mark, "a snoop of the SA line left before the offline commit");
    commit_cycle = now;
    commit_expect(1'b1, "agent offline over an SA entry");
    wait_commit(30000, "agent offline over an SA entry", cycles);
    fbm_offline_done(target);
    $display("INFO: offline operation done %0d cycles after the commit, %0d snoops of line 0x%0h since the SA write",
             now - commit_cycle, snoops_of_line(line) - mark, line);

    // The sweep took the SA entry by a broadcast, the offline agent included
    expect_true(snoops_to(line, target, SNP_CLEAN_INVALID, mark) != 0,
                $sformatf("agent %0d got no SnpCleanInvalid for line 0x%0h of the SA entry before its offline operation completed (it holds %s)",
                          target, line, env.agents[target].state_of(line).name()));
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      if (snoops_to(line, agent, SNP_CLEAN_INVALID, mark) == 0) begin
        missing++;
        if (first_missing < 0) first_missing = agent;
      end
    end
    expect_true(missing == 0, $sformatf("the SnpCleanInvalid of the SA entry missed %0d of %0d agents, first agent %0d",
                                        missing, knobs.agents, first_missing));

    // Nothing left with the agent, and its data written
    expect_true(env.agents[target].state.num() == 0 && env.agents[target].evict_buf.num() == 0,
                $sformatf("offline agent still holds %0d lines", env.agents[target].state.num()));
    expect_true(fbm_holders(longint'(line)) == 0,
                $sformatf("the reference model has %0d holders of line 0x%0h", fbm_holders(longint'(line)), line));
    expect_true(memory_has(line, stored),
                $sformatf("the offline agent's dirty data of line 0x%0h had not reached memory when STATUS showed done", line));
    expect_reg(RegActOnline0, 32'h1 << target, 32'h0, "ACT_AGENT_ONLINE0 after the offline commit");
    expect_no_error("agent offline over an SA entry");

    // The other set is left alone
    expect_state(reader, other, ST_S);
    expect_state(sharer, other, ST_S);
    expect_true(snoops_of_line(other) == other_mark,
                $sformatf("%0d snoops of line 0x%0h, which does not cover the offline agent",
                          snoops_of_line(other) - other_mark, other));

    // A later read misses and gets the data from memory
    env.wait_quiet(50);
    expect_true(memory_of(line) == stored, $sformatf("memory line 0x%0h does not hold the offline agent's data", line));
    entry_of(line, way, row);
    if (way >= 0) $display("INFO: line 0x%0h still has an entry in way %0d after the sweep, row 0x%032h", line, way, row);
    mark = snoops_of_line(line);
    reads_before = env.mem.reads_done;
    request(reader, REQ_READ_SHARED, line);
    expect_grant(reader, line, ST_E, 1'b0);
    expect_true(env.agents[reader].data[line] == stored, "the reader did not get the offline agent's data");
    expect_true(snoops_of_line(line) == mark, $sformatf("the read after the sweep sent %0d snoops",
                                                        snoops_of_line(line) - mark));
    expect_true(env.mem.reads_done > reads_before, "the read after the sweep did not read memory");
    env.flush_and_check();
  endtask
endclass
