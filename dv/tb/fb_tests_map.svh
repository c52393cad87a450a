class fb_tests_map extends fb_tests_closure;
  // LINK AND MAP REGISTERS
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCfgLink = 12'h0C0;
  localparam logic [ApbAddrW-1:0] RegActLink = 12'h0C4;
  localparam logic [ApbAddrW-1:0] RegLinkStatus = 12'h0C8;
  localparam logic [ApbAddrW-1:0] RegMapBase0 = 12'h200;
  localparam logic [ApbAddrW-1:0] RegPerf22 = 12'h158;
  localparam logic [ApbAddrW-1:0] RegPerf30 = 12'h178;

  localparam logic [ApbDataW-1:0] IdValue = 32'h4642_0004;
  localparam logic [ApbDataW-1:0] LinkReady = 32'h0000_0006;  // LINK_STATUS with both sides ready, not locked
  localparam logic [ApbDataW-1:0] LinkReset = 32'h0400_0000;
  localparam logic [ApbDataW-1:0] LinkFields = IsLarge ? 32'h1F3F_3F00 : 32'h1F0F_0F00;
  localparam logic [ApbDataW-1:0] MapBaseFields = 32'h0FFF_FFFF;
  localparam logic [ApbDataW-1:0] MapSizeFields = 32'h8FFF_FFFF;
  localparam int unsigned StRejectLink = 14;

  localparam int unsigned ErrLinkDisabled = 11;
  localparam int unsigned UnitShift = 14;  // line address bits below a 1 MiB unit
  localparam longint unsigned TopUnit = 64'h0FFF_FFFF;

  // What the watchers saw
  longint unsigned req_cycle[line_t];  // cycle of the last REQ flit of the line
  int unsigned snoops_of[line_t];
  int unsigned axi_of[line_t];  // AR and AW handshakes
  longint unsigned commit_cycle = 0;  // completion cycle of the last COMMIT write
  int unsigned refusals_seen = 0;

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_map(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    watch();
    case (name)
      "top_map_regs": map_regs();
      "top_map_edges": map_edges();
      "top_map_opcodes": map_opcodes();
      "top_map_unchanged": map_unchanged();
      "top_map_commit_timing": map_commit_timing();
      "top_map_order": map_order();
      "top_map_retry": map_retry();
      "top_map_random": map_random(1'b0);
      "top_map_random_retry": map_random(1'b1);
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // WATCHERS
  task automatic watch();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.req_valid) req_cycle[paddr_line(vif.req_flit.addr)] = now;
        if (vif.snp_valid) snoops_of[vif.snp_flit.line] = snoops_of.exists(vif.snp_flit.line) ?
            snoops_of[vif.snp_flit.line] + 1 : 1;
        if (vif.arvalid && vif.arready) count_axi(paddr_line(vif.araddr));
        if (vif.awvalid && vif.awready) count_axi(paddr_line(vif.awaddr));
        if (vif.psel && vif.penable && vif.pready && vif.pwrite && vif.paddr == RegCommit) commit_cycle = now;
      end
    join_none
  endtask

  function void count_axi(line_t line);
    axi_of[line] = axi_of.exists(line) ? axi_of[line] + 1 : 1;
  endfunction

  function int unsigned snoops_on(line_t line);
    return snoops_of.exists(line) ? snoops_of[line] : 0;
  endfunction

  function int unsigned axi_on(line_t line);
    return axi_of.exists(line) ? axi_of[line] : 0;
  endfunction

  function line_data_t memory_of(line_t line);
    line_data_t value;
    bit [DataW-1:0] beat;
    fbm_mem_read(longint'(line), 0, beat);
    value[DataW-1:0] = beat;
    fbm_mem_read(longint'(line), 1, beat);
    value[2*DataW-1:DataW] = beat;
    return value;
  endfunction

  // ADDRESSES
  static function line_t unit_line(longint unsigned unit, longint unsigned offset);
    return line_t'((unit << UnitShift) + offset);
  endfunction

  static function line_t last_line(longint unsigned unit);
    return line_t'(((unit + 1) << UnitShift) - 1);
  endfunction

  function logic [ApbAddrW-1:0] base_reg(int range);
    return RegMapBase0 + ApbAddrW'(8 * range);
  endfunction

  function logic [ApbAddrW-1:0] size_reg(int range);
    return RegMapBase0 + ApbAddrW'(8 * range + 4);
  endfunction

  // MAP SETTINGS
  task automatic set_range(int range, longint unsigned base, longint unsigned size, bit enable);
    reg_write(base_reg(range), ApbDataW'(base));
    reg_write(size_reg(range), {enable, 3'b000, 28'(size)});
    fbm_map_range(range, longint'(base), longint'(size), int'(enable));
  endtask

  task automatic clear_map();
    for (int range = 0; range < int'(NumMapRanges); range++) set_range(range, 0, 0, 1'b0);
  endtask

  // The model lets either map apply from just before the commit write until four cycles after it. The tests that
  // need the exact boundary judge each request by the cycle of its REQ flit. A commit that raises a reservation, or
  // enables the link while one is set, is waited for as a raise, and with raise_waits it must still be waiting.
  task automatic commit_map(string what, bit raise = 1'b0, bit raise_waits = 1'b0);
    longint unsigned cycles;
    if (raise) clear_commit_done();
    fbm_map_commit();
    if (raise) raise_commit(what);
    else commit_expect(1'b1, what);
    env.cycles(4);
    fbm_map_settle();
    if (!raise) wait_commit(400, what, cycles);
    else if (raise_waits) expect_raise_waiting(what);
    else wait_raise(what);
  endtask

  // REQ flits wait until every REQ buffer of the slice is free, so that each request is taken clearly before or
  // after the commit
  task automatic commit_map_held(string what);
    longint unsigned limit = now + 20000;
    env.fabric.hold_req = 1'b1;
    while (env.fabric.req_credits < int'(ReqCredits)) begin
      if (now > limit) tb_fail($sformatf("%s: REQ buffers not free within 20,000 cycles", what));
      env.cycles(1);
    end
    env.cycles(4);
    commit_map(what);
    env.fabric.hold_req = 1'b0;
  endtask

  // APB WITH BYTE STROBES
  task automatic write_strobed(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] value, logic [3:0] strobe,
                               output bit err);
    int waits = 0;
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = 1'b1;
    vif.paddr = addr;
    vif.pwdata = value;
    vif.pstrb = strobe;
    vif.pprot = '0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    #1;
    while (!vif.pready) begin
      if (++waits > 16) tb_fail($sformatf("APB write to 0x%0h got no PREADY", addr));
      @(negedge vif.clk);
      #1;
    end
    err = vif.pslverr;
    @(negedge vif.clk);
    env.apb.drive_idle();
  endtask

  task automatic expect_slverr(bit write, logic [ApbAddrW-1:0] addr, string what);
    logic [ApbDataW-1:0] value;
    bit err;
    if (write) env.apb.write(addr, 32'hFFFF_FFFF, err);
    else env.apb.read(addr, value, err);
    if (!err) tb_fail($sformatf("%s: APB %s of 0x%03h completed without PSLVERR", what, write ? "write" : "read", addr));
  endtask

  // ERROR LOG
  task automatic expect_link_error(int agent, line_t line, string what);
    logic [ApbDataW-1:0] value;
    reg_read(RegErrStatus, value);
    if (!value[0]) tb_fail($sformatf("%s: no error logged (ERR_STATUS 0x%08h)", what, value));
    if (value[7:4] != 4'(ErrLinkDisabled)) begin
      tb_fail($sformatf("%s: error code %0d logged, expected LINK_DISABLED (%0d)", what, value[7:4], ErrLinkDisabled));
    end
    if (value[1]) tb_fail($sformatf("%s: LINK_DISABLED logged as fatal", what));
    if (value[15:8] != 8'(agent)) begin
      tb_fail($sformatf("%s: error logged for agent %0d, expected %0d", what, value[15:8], agent));
    end
    if (value[31:16] != 0) tb_fail($sformatf("%s: overflow count %0d after one refusal", what, value[31:16]));
    expect_reg(RegErrLine0, '1, line[31:0], {what, ": ERR_LINE0"});
    expect_reg(RegErrLine1, '1, {22'h0, line[41:32]}, {what, ": ERR_LINE1"});
    expect_reg(RegErrLocation, '1, {21'h0, line_set(line)}, {what, ": ERR_LOCATION"});
    expect_reg(RegIrqStatus, 32'h1, 32'h1, {what, ": IRQ_STATUS.ERROR"});
  endtask

  task automatic expect_code(int unsigned code, int agent, string what);
    logic [ApbDataW-1:0] value;
    reg_read(RegErrStatus, value);
    if (!value[0]) tb_fail($sformatf("%s: no error logged (ERR_STATUS 0x%08h)", what, value));
    if (value[7:4] != 4'(code) || value[15:8] != 8'(agent)) begin
      tb_fail($sformatf("%s: code %0d for agent %0d logged, expected code %0d for agent %0d", what, value[7:4],
                        value[15:8], code, agent));
    end
  endtask

  // REQUESTS
  // Sends one request of any opcode, a write stash when stash_tgt is not negative. The agent model supplies the
  // data and its own rules, so an Upgrade, an eviction or a WriteClean needs the line held.
  function bit send(int agent, req_op_e op, line_t line, int stash_tgt = -1);
    fb_agent cache = env.agents[agent];
    line_data_t value = pattern(agent * 64 + int'(op));
    case (op)
      REQ_READ_SHARED: return cache.read_shared(line);
      REQ_READ_UNIQUE: return cache.read_unique(line);
      REQ_UPGRADE: return cache.upgrade(line);
      REQ_EVICT_CLEAN, REQ_EVICT_DIRTY: return cache.evict(line);
      REQ_READ_ONCE: return cache.read_once(line);
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: begin
        if (stash_tgt >= 0) begin
          return cache.write_stash(line, op == REQ_WRITE_UNIQUE_FULL, value, {2{32'h0F0F_3C3C}}, stash_tgt);
        end
        return cache.write_unique(line, op == REQ_WRITE_UNIQUE_FULL, value, {2{32'h0F0F_3C3C}});
      end
      REQ_CLEAN_SHARED: return cache.clean_shared(line);
      REQ_CLEAN_INVALID: return cache.clean_invalid(line);
      REQ_READ_EXCL: return cache.read_excl(line);
      REQ_STORE_EXCL: return cache.store_excl(line);
      REQ_ATOMIC: return cache.atomic(line, ATOMIC_ADD, 1'b1, 8, 64'd5);
      REQ_STASH_ONCE_SHARED: return cache.stash_once(line, 1'b0, stash_tgt < 0 ? 0 : stash_tgt);
      REQ_STASH_ONCE_UNIQUE: return cache.stash_once(line, 1'b1, stash_tgt < 0 ? 0 : stash_tgt);
      default: return cache.issue(op, line);
    endcase
  endfunction

  // The request must get RSP_COMP with err, the log LINK_DISABLED with the agent and the line, and nobody may be
  // snooped or memory touched for the line
  task automatic expect_refused(int agent, req_op_e op, line_t line, string what, int stash_tgt = -1);
    int unsigned errors = env.agents[agent].errors;
    int unsigned grants = env.agents[agent].grants;
    int unsigned snoops = snoops_on(line);
    int unsigned axi = axi_on(line);
    clear_errors();
    if (!send(agent, op, line, stash_tgt)) tb_fail($sformatf("%s: agent %0d could not send %s", what, agent, op.name()));
    env.wait_agent(agent);
    expect_true(env.agents[agent].errors == errors + 1,
                $sformatf("%s: %s of agent %0d line 0x%0h was not refused", what, op.name(), agent, line));
    expect_true(env.agents[agent].grants == grants, $sformatf("%s: %s was granted", what, op.name()));
    expect_link_error(agent, line, what);
    env.cycles(20);
    expect_true(snoops_on(line) == snoops, $sformatf("%s: %0d snoops of the line", what, snoops_on(line) - snoops));
    expect_true(axi_on(line) == axi, $sformatf("%s: %0d AXI transfers of the line", what, axi_on(line) - axi));
    refusals_seen++;
  endtask

  task automatic wait_line(int agent, line_t line);
    while (env.agents[agent].line_txn.exists(line)) env.cycles(1);
  endtask

  task automatic expect_served(int agent, line_t line, string what);
    int unsigned errors = env.agents[agent].errors;
    int unsigned grants = env.agents[agent].grants;
    clear_errors();
    if (!env.agents[agent].read_shared(line)) tb_fail($sformatf("%s: agent %0d could not send ReadShared", what, agent));
    env.wait_agent(agent);
    expect_true(env.agents[agent].errors == errors && env.agents[agent].grants == grants + 1,
                $sformatf("%s: ReadShared of agent %0d line 0x%0h was not served", what, agent, line));
    expect_no_error(what);
  endtask

  task automatic probe(int agent, line_t line, bit remote, string what);
    string full = $sformatf("%s, line 0x%0h", what, line);
    expect_true(fbm_map_remote(longint'(line)) == int'(remote), {full, ": the model's map disagrees with the test"});
    if (remote) expect_refused(agent, REQ_READ_SHARED, line, full);
    else expect_served(agent, line, full);
  endtask

  // The tag codeword sits in the low bits of the row, the state below the tag
  task automatic entry_way(line_t line, output int way, output logic [SfRowW-1:0] found);
    logic [SfRowW-1:0] row;
    dir_tag_t tag;
    way = -1;
    found = '0;
    for (int idx = 0; idx < int'(SfWays); idx++) begin
      sf_read(line, idx, row);
      tag = dir_tag_t'(row[DirTagDataW-1:0]);
      if (tag.tag === line_tag(line) && tag.state !== DIR_I) begin
        way = idx;
        found = row;
      end
    end
  endtask

  // REGISTERS
  task automatic map_regs();
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] link;
    int unsigned reserve_values[4] = '{0, 1, 17, 31};
    bit err;
    start();
    while (!env.remote.ready) env.cycles(1);
    env.cycles(2);

    // Reset values
    expect_reg(RegId, '1, IdValue, "ID");
    expect_reg(RegCfgLink, '1, LinkReset, "CFG_LINK after reset");
    expect_reg(RegActLink, '1, LinkReset, "ACT_LINK after reset");
    expect_reg(RegLinkStatus, '1, LinkReady, "LINK_STATUS after reset");
    for (int range = 0; range < int'(NumMapRanges); range++) begin
      expect_reg(base_reg(range), '1, '0, $sformatf("CFG_MAP_BASE%0d after reset", range));
      expect_reg(size_reg(range), '1, '0, $sformatf("CFG_MAP_SIZE%0d after reset", range));
    end

    // Write masks
    reg_write(RegCfgLink, '1);
    expect_reg(RegCfgLink, '1, LinkFields | 32'h1, "CFG_LINK after writing all ones");
    expect_reg(RegActLink, '1, LinkReset, "ACT_LINK before a commit");
    for (int range = 0; range < int'(NumMapRanges); range++) begin
      reg_write(base_reg(range), '1);
      reg_write(size_reg(range), '1);
      expect_reg(base_reg(range), '1, MapBaseFields, $sformatf("CFG_MAP_BASE%0d after writing all ones", range));
      expect_reg(size_reg(range), '1, MapSizeFields, $sformatf("CFG_MAP_SIZE%0d after writing all ones", range));
      reg_write(base_reg(range), 32'h0000_0000);
      reg_write(size_reg(range), 32'h0000_0000);
      expect_reg(base_reg(range), '1, '0, $sformatf("CFG_MAP_BASE%0d after writing 0", range));
    end

    // Byte strobes
    write_strobed(RegCfgLink, 32'h0000_0000, 4'b0100, err);
    expect_true(!err, "strobed CFG_LINK write answered PSLVERR");
    expect_reg(RegCfgLink, '1, (LinkFields | 32'h1) & 32'hFF00_FFFF, "CFG_LINK after clearing byte 2 only");
    write_strobed(RegCfgLink, 32'h0000_0000, 4'b0001, err);
    expect_reg(RegCfgLink, '1, LinkFields & 32'hFF00_FFFF, "CFG_LINK after clearing byte 0 only");
    write_strobed(base_reg(3), 32'h1234_5678, 4'b1010, err);
    expect_true(!err, "strobed CFG_MAP_BASE3 write answered PSLVERR");
    expect_reg(base_reg(3), '1, 32'h0200_5600, "CFG_MAP_BASE3 after a write of bytes 1 and 3");
    write_strobed(size_reg(5), 32'h8765_4321, 4'b1001, err);
    expect_reg(size_reg(5), '1, 32'h8700_0021, "CFG_MAP_SIZE5 after a write of bytes 0 and 3");
    reg_write(base_reg(3), '0);
    reg_write(size_reg(5), '0);

    // Read-only and absent offsets
    reg_write(RegCfgLink, LinkReset);
    expect_slverr(1'b1, RegActLink, "ACT_LINK is read only");
    expect_slverr(1'b1, RegLinkStatus, "LINK_STATUS is read only");
    expect_reg(RegActLink, '1, LinkReset, "ACT_LINK after a refused write");
    expect_reg(RegLinkStatus, '1, LinkReady, "LINK_STATUS after a refused write");
    for (logic [ApbAddrW-1:0] addr = RegPerf22; addr <= RegPerf30; addr += 4) begin
      env.apb.read(addr, value, err);
      expect_true(!err, $sformatf("read of link counter 0x%03h answered PSLVERR", addr));
      env.apb.write(addr, '0, err);
      expect_true(!err, $sformatf("write of link counter 0x%03h answered PSLVERR", addr));
    end
    expect_slverr(1'b0, 12'h0CC, "no register after LINK_STATUS");
    expect_slverr(1'b0, 12'h1FC, "no register below CFG_MAP_BASE0");
    expect_slverr(1'b0, 12'h240, "no register after CFG_MAP_SIZE7");
    expect_slverr(1'b1, 12'h0C2, "misaligned CFG_LINK write");
    expect_reg(RegCfgLink, '1, LinkReset, "CFG_LINK after a misaligned write");

    // Commits. The link stays disabled, so neither the reserve range, an empty enabled range nor the gateway's share
    // of the tracker can reject one.
    link = (32'(IsLarge ? 37 : 11) << 8) | (32'(IsLarge ? 52 : 6) << 16) | (32'd16 << 24);
    reg_write(RegCfgLink, link);
    expect_reg(RegActLink, '1, LinkReset, "ACT_LINK before the commit");
    commit_map("link fields");
    expect_reg(RegActLink, '1, link & ~32'h1, "ACT_LINK after the commit");
    expect_reg(RegCfgLink, '1, link & ~32'h1, "CFG_LINK after the commit");
    expect_reg(RegLinkStatus, '1, LinkReady, "LINK_STATUS after a commit with the link disabled");
    expect_reg(RegStatus, 32'h1 << StRejectLink, '0, "STATUS.REJECT_LINK");

    foreach (reserve_values[idx]) begin
      link = 32'(reserve_values[idx]) << 24;
      reg_write(RegCfgLink, link);
      commit_map($sformatf("GW_RESERVE %0d with the link disabled", reserve_values[idx]));
      expect_reg(RegActLink, '1, link & ~32'h1, $sformatf("ACT_LINK with GW_RESERVE %0d", reserve_values[idx]));
    end

    set_range(2, 64'h123, 0, 1'b1);
    commit_map("enabled map range of size 0 with the link disabled");
    expect_reg(base_reg(2), '1, 32'h123, "CFG_MAP_BASE2 after the commit");
    expect_reg(size_reg(2), '1, 32'h8000_0000, "CFG_MAP_SIZE2 after the commit");

    reg_write(RegCfgLink, 32'd16 << 24);
    reg_write(RegCfgReserve, {4{8'(TrkEntries / 4)}});
    commit_map("class reservations of every entry and GW_RESERVE 16 with the link disabled");
    expect_reg(RegLinkStatus, '1, LinkReady, "LINK_STATUS after every commit");

    // Nothing is locked, so every setting can go back
    reg_write(RegCfgReserve, '0);
    reg_write(RegCfgLink, LinkReset);
    clear_map();
    commit_map("defaults again");
    expect_reg(RegActLink, '1, LinkReset, "ACT_LINK back at its reset value");
    expect_reg(size_reg(2), '1, '0, "CFG_MAP_SIZE2 back at 0");
    env.flush_and_check();
  endtask

  // RANGE EDGES
  task automatic map_edges();
    longint unsigned base = 64'h012_3456;
    line_t first_line;
    start();
    clear_errors();

    // A range written but not committed acts on nothing
    set_range(0, base, 3, 1'b1);
    expect_served(15, unit_line(base, 9), "range written and not committed");

    // Edges of range 0, three units
    commit_map("range 0");
    probe(1, unit_line(base, 0), 1'b1, "first line of range 0");
    probe(2, unit_line(base + 1, 64'h1234), 1'b1, "line inside range 0");
    probe(3, last_line(base + 2), 1'b1, "last line of range 0");
    probe(4, unit_line(base + 3, 0), 1'b0, "first line after range 0");
    probe(5, last_line(base - 1), 1'b0, "last line before range 0");

    // Base 0 and the top unit of the address space
    set_range(1, 0, 1, 1'b1);
    set_range(7, TopUnit, 1, 1'b1);
    commit_map("ranges at base 0 and at the top");
    probe(1, line_t'(0), 1'b1, "line 0");
    probe(2, last_line(0), 1'b1, "last line of unit 0");
    probe(3, unit_line(1, 0), 1'b0, "first line of unit 1");
    probe(4, unit_line(TopUnit, 0), 1'b1, "first line of the top unit");
    probe(5, line_t'('1), 1'b1, "top line of the address space");
    probe(6, last_line(TopUnit - 1), 1'b0, "last line below the top unit");

    // A range whose end lies past the top holds the top and nothing at the bottom
    set_range(1, 0, 0, 1'b0);
    set_range(7, TopUnit - 1, 4, 1'b1);
    commit_map("range running past the top");
    probe(7, last_line(TopUnit - 2), 1'b0, "line below a range running past the top");
    probe(8, unit_line(TopUnit - 1, 7), 1'b1, "first unit of a range running past the top");
    probe(9, line_t'('1) - 1, 1'b1, "top unit under a range running past the top");
    probe(10, unit_line(0, 5), 1'b0, "unit 0 under a range running past the top");
    probe(11, unit_line(1, 5), 1'b0, "unit 1 under a range running past the top");

    // Overlapping ranges
    set_range(3, 64'h200, 64'h10, 1'b1);
    set_range(4, 64'h208, 64'h10, 1'b1);
    commit_map("overlapping ranges 3 and 4");
    probe(1, last_line(64'h1FF), 1'b0, "below range 3");
    probe(2, unit_line(64'h200, 0), 1'b1, "first line of range 3");
    probe(3, unit_line(64'h20A, 99), 1'b1, "line in ranges 3 and 4");
    probe(4, last_line(64'h20F), 1'b1, "last line of range 3, inside range 4");
    probe(5, last_line(64'h217), 1'b1, "last line of range 4");
    probe(6, unit_line(64'h218, 0), 1'b0, "first line after range 4");
    set_range(3, 64'h200, 64'h10, 1'b0);
    commit_map("range 3 disabled");
    probe(7, unit_line(64'h200, 1), 1'b0, "first unit of disabled range 3");
    probe(8, last_line(64'h207), 1'b0, "last line of range 3 outside range 4");
    probe(9, unit_line(64'h208, 1), 1'b1, "first line of range 4 with range 3 disabled");

    // An enabled range of size 0 and a disabled range hold nothing
    set_range(5, 64'h300, 0, 1'b1);
    set_range(6, 64'h400, 64'h8, 1'b0);
    commit_map("empty and disabled ranges");
    probe(1, unit_line(64'h300, 0), 1'b0, "base of an enabled range of size 0");
    probe(2, last_line(64'h2FF), 1'b0, "below an enabled range of size 0");
    probe(3, unit_line(64'h400, 0), 1'b0, "base of a disabled range");
    probe(4, last_line(64'h407), 1'b0, "last line of a disabled range");

    // Taking range 0 out makes its lines local again
    set_range(0, base, 3, 1'b0);
    commit_map("range 0 disabled");
    first_line = unit_line(base, 0);
    probe(12, first_line, 1'b0, "first line of range 0 after it was disabled");
    probe(13, last_line(base + 2), 1'b0, "last line of range 0 after it was disabled");
    env.flush_and_check();
  endtask

  // EVERY OPCODE
  task automatic map_opcodes();
    longint unsigned unit = 64'h5A5;
    req_op_e plain[11] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
                           REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_READ_EXCL, REQ_ATOMIC, REQ_STASH_ONCE_SHARED,
                           REQ_STASH_ONCE_UNIQUE};
    line_t line_shared = unit_line(unit, 1);
    line_t line_clean = unit_line(unit, 2);
    line_t line_dirty = unit_line(unit, 3);
    line_t line_write_clean = unit_line(unit, 4);
    line_t line_excl = unit_line(unit, 5);
    line_t line;
    line_state_e excl_state;
    start();
    reg_write(RegIrqEnable, 32'h1);

    // Holders made while the lines are local
    request(1, REQ_READ_SHARED, line_shared);
    request(2, REQ_READ_SHARED, line_shared);
    request(3, REQ_READ_SHARED, line_clean);
    make_dirty(4, line_dirty);
    make_dirty(5, line_write_clean);
    do_request(6, REQ_READ_EXCL, line_excl);
    excl_state = env.agents[6].state_of(line_excl);
    set_range(0, unit, 1, 1'b1);
    commit_map("remote unit");
    clear_errors();
    expect_true(!vif.irq, "irq_o high before any refusal");
    reg_write(RegPerf0, '0);
    reg_write(RegPerf0 + 4, '0);

    foreach (plain[idx]) begin
      line = unit_line(unit, 64'h100 + idx);
      expect_refused(7, plain[idx], line, $sformatf("%s of a remote line", plain[idx].name()),
                     plain[idx] inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE} ? 8 : -1);
      expect_true(vif.irq, $sformatf("%s: irq_o low with IRQ_STATUS.ERROR set and enabled", plain[idx].name()));
    end
    expect_refused(7, REQ_WRITE_UNIQUE_FULL, unit_line(unit, 64'h200), "WriteUniqueFull stash of a remote line", 8);
    expect_refused(7, REQ_WRITE_UNIQUE_PTL, unit_line(unit, 64'h201), "WriteUniquePtl stash of a remote line", 8);
    expect_true(env.agents[8].stash_offers == 0, "the stash target was offered a remote line");
    for (int idx = 0; idx < 4; idx++) begin
      expect_reg(RegPerf0 + ApbAddrW'(4 * (18 + idx)), '1, '0,
                 $sformatf("PERF%0d after refused stash requests", 18 + idx));
    end

    expect_refused(1, REQ_UPGRADE, line_shared, "Upgrade of a remote line");
    expect_state(1, line_shared, ST_S);
    expect_state(2, line_shared, ST_S);
    expect_refused(6, REQ_STORE_EXCL, line_excl, "StoreExcl of a remote line");
    expect_state(6, line_excl, excl_state);
    expect_refused(3, REQ_EVICT_CLEAN, line_clean, "EvictClean of a remote line");
    expect_refused(4, REQ_EVICT_DIRTY, line_dirty, "EvictDirty of a remote line");
    $display("INFO: %0d requests of 15 opcodes refused on remote lines, each logged alone", refusals_seen);
    expect_reg(RegPerf0, '1, '0, "PERF0 (REQ_ACCEPTED) after refusals only");
    expect_reg(RegPerf0 + 4, '1, '0, "PERF1 (RETRY) after refusals only");

    // The interrupt follows IRQ_STATUS
    reg_write(RegIrqStatus, 32'h1);
    env.cycles(2);
    expect_true(!vif.irq, "irq_o still high after IRQ_STATUS.ERROR was cleared");
    expect_refused(7, REQ_READ_SHARED, unit_line(unit, 64'h300), "ReadShared after IRQ_STATUS was cleared");
    reg_write(RegIrqEnable, 32'h0);
    env.cycles(2);
    expect_true(!vif.irq, "irq_o high with IRQ_ENABLE clear");
    reg_write(RegIrqEnable, 32'h1);
    env.cycles(2);
    expect_true(vif.irq, "irq_o low after IRQ_ENABLE.ERROR was set again");

    // WriteClean last, so that a failure here leaves every other opcode checked
    expect_refused(5, REQ_WRITE_CLEAN, line_write_clean, "WriteClean of a remote line");
    expect_state(5, line_write_clean, ST_M);
    clear_errors();
    env.flush_and_check();
  endtask

  // NOTHING CHANGED BY A REFUSAL
  task automatic map_unchanged();
    longint unsigned unit = 64'h3C1;
    line_t line = unit_line(unit, 64'h0A1);
    line_t shared = unit_line(unit, 64'h0A2);
    line_t monitored = unit_line(unit, 64'h0A3);
    int way_line;
    int way_shared;
    logic [SfRowW-1:0] row_line;
    logic [SfRowW-1:0] row_shared;
    logic [SfRowW-1:0] row;
    line_t neighbours[4];
    req_op_e ops[8] = '{REQ_READ_UNIQUE, REQ_READ_SHARED, REQ_CLEAN_INVALID, REQ_CLEAN_SHARED, REQ_READ_ONCE,
                        REQ_WRITE_UNIQUE_FULL, REQ_ATOMIC, REQ_STASH_ONCE_UNIQUE};
    line_data_t held;
    line_data_t memory;
    int unsigned errors;
    int unsigned snoops_line;
    int unsigned snoops_shared;
    int unsigned axi_line;
    int unsigned axi_shared;
    start();

    // Lines beside the remote unit, and one in the SF set of the held line
    neighbours[0] = last_line(unit - 1);
    neighbours[1] = unit_line(unit + 1, 0);
    neighbours[2] = unit_line(unit + 2, 64'h0A1);
    neighbours[3] = unit_line(unit - 5, 64'h8A1);
    expect_true(line_set(neighbours[2]) == line_set(line) && line_set(neighbours[3]) == line_set(line),
                "the neighbours are not in the held line's set");

    make_dirty(1, line);
    held = env.agents[1].data[line];
    request(2, REQ_READ_SHARED, shared);
    request(3, REQ_READ_SHARED, shared);
    do_request(8, REQ_READ_EXCL, monitored);
    env.wait_quiet(20);
    memory = memory_of(line);
    set_range(0, unit, 1, 1'b1);
    commit_map("remote unit over held lines");
    snoops_line = snoops_on(line);
    snoops_shared = snoops_on(shared);
    axi_line = axi_on(line);
    axi_shared = axi_on(shared);
    entry_way(line, way_line, row_line);
    entry_way(shared, way_shared, row_shared);
    expect_true(way_line >= 0 && way_shared >= 0, "no SF entry for the held lines");

    // Each refusal is followed at once by a request of a local neighbour
    foreach (ops[idx]) begin
      int neighbour_agent = 10 + idx % 4;
      line_t local_line = neighbours[idx % 4];
      bit neighbour_held = env.agents[neighbour_agent].holds(local_line);
      errors = env.agents[4].errors;
      clear_errors();
      if (!send(4, ops[idx], line, ops[idx] == REQ_STASH_ONCE_UNIQUE ? 2 : -1)) tb_fail("not sent");
      if (!neighbour_held) void'(env.agents[neighbour_agent].read_unique(local_line));
      else void'(env.agents[neighbour_agent].evict(local_line));
      env.wait_agent(4);
      env.wait_agent(neighbour_agent);
      expect_true(env.agents[4].errors == errors + 1,
                  $sformatf("%s of the held remote line was not refused", ops[idx].name()));
      expect_true(env.agents[neighbour_agent].errors == 0,
                  $sformatf("neighbour 0x%0h refused beside a remote line", local_line));
      expect_link_error(4, line, $sformatf("%s beside a local request", ops[idx].name()));
      expect_true(snoops_on(line) == snoops_line && snoops_on(shared) == snoops_shared,
                  $sformatf("%s: a holder was snooped", ops[idx].name()));
      expect_state(1, line, ST_M);
      expect_true(env.agents[1].data[line] == held, "the dirty holder's data changed");
      expect_state(2, shared, ST_S);
      expect_state(3, shared, ST_S);
    end
    expect_refused(5, REQ_READ_UNIQUE, shared, "ReadUnique of a shared remote line");
    expect_refused(5, REQ_READ_UNIQUE, monitored, "ReadUnique of a remote line under an armed monitor");
    expect_refused(9, REQ_WRITE_UNIQUE_FULL, monitored, "WriteUniqueFull of a remote line under an armed monitor");
    sf_read(line, way_line, row);
    expect_true(row === row_line, $sformatf("SF entry of the held line changed from 0x%032h to 0x%032h", row_line, row));
    sf_read(shared, way_shared, row);
    expect_true(row === row_shared,
                $sformatf("SF entry of the shared line changed from 0x%032h to 0x%032h", row_shared, row));
    env.wait_quiet(20);
    expect_true(axi_on(line) == axi_line && axi_on(shared) == axi_shared, "memory was read or written for a remote line");
    expect_true(memory_of(line) == memory, "memory of the held remote line changed");

    // Once the unit is local again, the copies are as they were
    set_range(0, unit, 1, 1'b0);
    commit_map("unit local again");
    request(6, REQ_READ_SHARED, line);
    expect_grant(6, line, ST_S, 1'b1);
    expect_state(1, line, ST_O);
    request(7, REQ_READ_UNIQUE, shared);
    expect_state(2, shared, ST_I);
    expect_state(3, shared, ST_I);
    do_request(8, REQ_STORE_EXCL, monitored);
    expect_true(env.agents[8].excl_ok == 1, "the monitor armed before the refusals did not hold");
    env.flush_and_check();
  endtask

  // COMMIT TIMING
  // One request a cycle, from four cycles before the commit write begins to well after it. A request whose REQ flit
  // is taken after the completion cycle of the COMMIT write must see the new map, and one taken in that cycle or
  // earlier may see either.
  task automatic timing_round(int round, longint unsigned unit, bit to_remote, ref int either_old, ref int either_new);
    int agents = int'(knobs.agents);
    line_t lines[10];
    int senders[10];
    longint unsigned begin_cycle;
    string what = $sformatf("round %0d (%s)", round, to_remote ? "to remote" : "to local");

    env.wait_quiet(20);
    clear_errors();
    foreach (lines[idx]) begin
      lines[idx] = unit_line(unit, 64'h40 * round + idx);
      senders[idx] = (round * 10 + idx) % agents;
    end
    set_range(1, unit, 1, to_remote);
    fbm_map_commit();
    begin_cycle = now;
    fork
      begin
        env.cycles(round % 4);
        reg_write(RegCommit, 32'h1);
      end
      begin
        foreach (lines[idx]) begin
          @(negedge vif.clk);
          if (!env.agents[senders[idx]].read_shared(lines[idx])) tb_fail($sformatf("%s: request %0d not sent", what, idx));
        end
      end
    join
    foreach (senders[idx]) env.wait_agent(senders[idx]);
    fbm_map_settle();
    expect_true(commit_cycle > begin_cycle, {what, ": the COMMIT write was not seen"});

    foreach (lines[idx]) begin
      longint offset = longint'(req_cycle[lines[idx]]) - longint'(commit_cycle);
      bit refused = !env.agents[senders[idx]].holds(lines[idx]);
      bit new_map = refused == to_remote;
      $display("INFO: %s: REQ flit %0d cycles after the commit completed, %s map", what, offset, new_map ? "new" : "old");
      if (offset > 0 && !new_map) begin
        tb_fail($sformatf("%s: a ReadShared of line 0x%0h taken %0d cycles after the commit saw the old map", what,
                          lines[idx], offset));
      end
      if (offset <= 0) begin
        if (new_map) either_new++;
        else either_old++;
      end
    end
  endtask

  task automatic map_commit_timing();
    int either_old = 0;
    int either_new = 0;
    start();
    for (int round = 0; round < 8; round++) begin
      timing_round(round, 64'h7100 + 64'(round / 2), round % 2 == 0, either_old, either_new);
    end
    $display("INFO: requests taken in the commit cycle or earlier: %0d saw the old map, %0d the new one", either_old,
             either_new);
    clear_map();
    commit_map("map cleared");
    clear_errors();
    env.flush_and_check();
  endtask

  // REFUSAL ORDER
  task automatic map_order();
    longint unsigned unit = 64'h2B0;
    int slow = 8;
    int going = 9;
    int gone = 10;
    line_t held = unit_line(unit, 64'h7F1);
    int unsigned errors;
    longint unsigned cycles;
    start();
    request(going, REQ_READ_SHARED, held);
    set_range(0, unit, 1, 1'b1);
    commit_map("remote unit");

    // Malformed before remote
    clear_errors();
    void'(env.agents[1].atomic(unit_line(unit, 1), ATOMIC_ADD, 1'b1, 4, 64'd1));
    env.wait_agent(1);
    expect_code(ErrReqMalformed, 1, "misaligned atomic of a remote line");
    clear_errors();
    void'(env.agents[1].issue(REQ_STASH_ONCE_SHARED, unit_line(unit, 2), 0, ATOMIC_ADD, 1'b0, 1'b0, 3));
    env.wait_agent(1);
    expect_code(ErrReqMalformed, 1, "StashOnce without the stash flag on a remote line");
    clear_errors();
    void'(env.agents[1].issue(REQ_READ_SHARED, unit_line(unit, 3), 0, ATOMIC_ADD, 1'b0, 1'b1, 3));
    env.wait_agent(1);
    expect_code(ErrReqMalformed, 1, "ReadShared with the stash flag on a remote line");
    expect_true(env.agents[1].errors == 3, "a malformed request of a remote line was served");

    // Agent offline before remote. A slow ReadShared miss can install a line, so the offline sweep of agent going
    // waits for it, and the agent's evictions are still taken meanwhile.
    reg_write(RegCfgOnline0, ~((32'h1 << going) | (32'h1 << gone)));
    knobs.mem_lat_min = 3000;
    knobs.mem_lat_max = 3000;
    if (!env.agents[going].read_shared(make_line(4400, 77))) tb_fail("slow ReadShared not sent");
    env.cycles(10);
    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;
    fbm_set_online(going, 0);
    fbm_set_online(gone, 0);
    clear_errors();
    commit_expect(1'b1, "agents offline");

    errors = env.agents[going].errors;
    void'(env.agents[going].read_shared(unit_line(unit, 4)));
    wait_line(going, unit_line(unit, 4));
    expect_code(ErrReqOffline, going, "ReadShared of a remote line from an agent going offline");
    clear_errors();
    void'(env.agents[going].evict(held));
    wait_line(going, held);
    expect_true(env.agents[going].errors == errors + 2, "requests of the agent going offline were not refused");
    expect_link_error(going, held, "EvictClean of a remote line while its agent's offline operation runs");
    clear_errors();
    void'(env.agents[going].atomic(unit_line(unit, 5), ATOMIC_SWAP, 1'b0, 2, 64'd1));
    wait_line(going, unit_line(unit, 5));
    expect_code(ErrReqMalformed, going, "misaligned atomic of a remote line from an agent going offline");
    wait_commit(20000, "agents offline", cycles);
    fbm_offline_done(going);
    fbm_offline_done(gone);

    clear_errors();
    errors = env.agents[gone].errors;
    void'(env.agents[gone].read_unique(unit_line(unit, 6)));
    env.wait_agent(gone);
    expect_code(ErrReqOffline, gone, "ReadUnique of a remote line from an offline agent");
    clear_errors();
    void'(env.agents[gone].issue(REQ_CLEAN_SHARED, unit_line(unit, 7), 0, ATOMIC_ADD, 1'b0, 1'b1, 2));
    env.wait_agent(gone);
    expect_code(ErrReqMalformed, gone, "CleanShared with the stash flag on a remote line from an offline agent");
    expect_true(env.agents[gone].errors == errors + 2, "requests of the offline agent were not refused");

    // A local line of an offline agent is still refused as offline, and a remote one of an online agent as remote
    clear_errors();
    void'(env.agents[gone].read_shared(make_line(4401, 78)));
    env.wait_agent(gone);
    expect_code(ErrReqOffline, gone, "ReadShared of a local line from an offline agent");
    expect_refused(slow, REQ_READ_SHARED, unit_line(unit, 8), "ReadShared of a remote line from an online agent");

    reg_write(RegCfgOnline0, '1);
    fbm_set_online(going, 1);
    fbm_set_online(gone, 1);
    commit_map("agents online");
    clear_errors();
    env.flush_and_check();
  endtask

  // RETRIED REQUEST RESENT TO A REMOTE LINE
  // Classes 1 to 3 keep all but six entries, and six slow ReadOnce misses of class 0 fill the rest.
  task automatic map_retry();
    longint unsigned unit = 64'h6D2;
    int retried = 9;
    int late = 10;
    line_t line = unit_line(unit, 64'h155);
    line_t line_late = unit_line(unit, 64'h156);
    logic [ApbDataW-1:0] reserve;
    int unsigned errors;
    int guard = 0;
    start();
    reserve = {8'((TrkEntries - 6) / 3), 8'((TrkEntries - 6) / 3), 8'((TrkEntries - 6) / 3), 8'(0)};
    reg_write(RegCfgReserve, reserve);
    commit_and_wait(200, "class reservations");
    foreach (env.agents[agent]) env.agents[agent].random_qos = 1'b0;
    for (int idx = 0; idx < 6; idx++) issue_filler(2 + idx, make_line(4500 + idx, 90 + idx), 2500);
    env.agents[retried].hold_grants = 1'b1;
    void'(env.agents[retried].read_shared(line));
    env.cycles(40);
    expect_true(env.agents[retried].retries == 1, "the ReadShared was not retried with class 0 full");

    // The line turns remote while the request waits for its grant
    set_range(0, unit, 1, 1'b1);
    commit_map("remote unit under a retried request");

    // A first send of a remote line while the class is full may be retried or refused at once
    clear_errors();
    env.agents[late].hold_grants = 1'b0;
    void'(env.agents[late].read_shared(line_late));
    env.cycles(40);
    $display("INFO: a ReadShared of a remote line sent while class 0 was full was %s",
             env.agents[late].retries != 0 ? "retried" : (env.agents[late].errors != 0 ? "refused at once" : "still open"));

    while (env.agents[retried].grants_held[0] == 0) begin
      env.cycles(1);
      if (++guard > 6000) tb_fail("no credit grant came after the class-0 fillers ended");
    end
    env.wait_agent(late);
    expect_true(env.agents[late].errors == 1, "the remote ReadShared sent while class 0 was full was not refused");
    clear_errors();
    errors = env.agents[retried].errors;
    env.agents[retried].use_grant(0);
    env.wait_agent(retried);
    expect_true(env.agents[retried].errors == errors + 1, "the resend of a line turned remote was not refused");
    expect_link_error(retried, line, "resend of a retried request whose line turned remote");
    expect_true(env.agents[retried].grants == 0, "the resend was granted");

    // The refused resend used its grant, so class 0 has its six entries again
    env.wait_quiet(20);
    for (int idx = 0; idx < 6; idx++) void'(env.agents[11 + idx % 5].read_shared(make_line(4510 + idx, 100 + idx)));
    env.wait_quiet(20);
    for (int agent = 11; agent < 16; agent++) begin
      expect_true(env.agents[agent].retries == 0, $sformatf("agent %0d retried with six class-0 entries free", agent));
    end
    reg_write(RegCfgReserve, '0);
    clear_map();
    commit_map("defaults");
    clear_errors();
    env.flush_and_check();
  endtask

  // RANDOM TRAFFIC OVER A QUARTER OF REMOTE LINES
  // 32 lines in eight units and four SF sets. Units 0x40 and 0x41 are remote through overlapping ranges beside an
  // empty and a disabled range, and halfway through the ops units 0x46 and 0x47 take their place, while agents may
  // hold lines there. Every request is judged by the model, and the log must count every refusal. With retries,
  // class 0 is left six entries and takes every request, so that many requests are resent on credit grants.
  task automatic expect_refusal_count(int unsigned model_base, string what);
    logic [ApbDataW-1:0] value;
    int unsigned logged;
    int unsigned counted = int'(fbm_map_refusals()) - model_base;
    reg_read(RegErrStatus, value);
    logged = value[0] ? 1 + int'(value[31:16]) : 0;
    $display("INFO: %s: %0d remote refusals in the model, %0d events in the error log", what, counted, logged);
    expect_true(logged == counted, $sformatf("%s: %0d events logged for %0d remote refusals", what, logged, counted));
    if (counted != 0) expect_true(value[7:4] == 4'(ErrLinkDisabled), $sformatf("%s: code %0d logged", what, value[7:4]));
  endtask

  task automatic map_random(bit retries);
    line_t lines[$];
    int unsigned model_base;
    int unsigned first_phase;
    int unsigned remote_lines = 0;
    int unsigned retried = 0;
    start();
    if (retries) begin
      reg_write(RegCfgReserve, {8'((TrkEntries - 6) / 3), 8'((TrkEntries - 6) / 3), 8'((TrkEntries - 6) / 3), 8'(0)});
      commit_and_wait(200, "class reservations");
    end
    for (int idx = 0; idx < 32; idx++) begin
      lines.push_back(unit_line(64'h40 + 64'(idx % 8), 64'((idx / 8) << SetW) + 64'(600 + idx % 4)));
    end
    set_range(0, 64'h40, 1, 1'b1);
    set_range(1, 64'h41, 1, 1'b1);
    set_range(2, 64'h40, 2, 1'b1);
    set_range(3, 64'h42, 0, 1'b1);
    set_range(4, 64'h43, 4, 1'b0);
    commit_map("first map");
    foreach (lines[idx]) remote_lines += fbm_map_remote(longint'(lines[idx]));
    expect_true(remote_lines == 8, $sformatf("%0d of 32 lines remote", remote_lines));
    clear_errors();
    model_base = int'(fbm_map_refusals());

    start_random(knobs.ops);
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      env.agents[agent].lines = lines;
      env.agents[agent].mode = fb_agent::MODE_MIXED;
      if (retries) begin
        env.agents[agent].random_qos = 1'b0;
        env.agents[agent].rate_permille = 400;
        env.agents[agent].max_outstanding = 4;
      end
    end
    while (!half_done()) env.cycles(50);
    first_phase = int'(fbm_map_refusals()) - model_base;

    set_range(0, 64'h40, 1, 1'b0);
    set_range(1, 64'h41, 1, 1'b0);
    set_range(2, 64'h40, 2, 1'b0);
    set_range(5, 64'h46, 2, 1'b1);
    commit_map_held("second map");
    while (!random_done()) env.cycles(100);
    env.wait_quiet();
    $display("INFO: %0d remote refusals before the second map, %0d after it", first_phase,
             int'(fbm_map_refusals()) - model_base - first_phase);
    expect_true(first_phase != 0 && int'(fbm_map_refusals()) - model_base > first_phase,
                "a phase of the traffic had no remote refusal");
    expect_refusal_count(model_base, "after the traffic");
    env.flush_and_check();
    expect_refusal_count(model_base, "after the flush");
    foreach (env.agents[agent]) retried += env.agents[agent].retries;
    $display("INFO: %0d requests retried, %0d resends refused as remote", retried, fbm_map_resend_refusals());
    if (retries) begin
      expect_true(retried != 0, "no request was retried, so the test did not reach the class limit");
      expect_true(fbm_map_resend_refusals() != 0, "no resend was refused as remote");
    end
    env.report();
  endtask

  function bit half_done();
    int unsigned left = 0;
    for (int agent = 0; agent < int'(knobs.agents); agent++) left += env.agents[agent].ops_left;
    return left <= knobs.ops / 2;
  endfunction
endclass
