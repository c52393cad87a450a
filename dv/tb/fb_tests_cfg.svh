`include "fb_tests_mutants.svh"
`include "fb_tests_mutants2.svh"

class fb_tests_cfg extends fb_tests_mutants2;
  localparam logic [ApbAddrW-1:0] RegBlockId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCfgLink = 12'h0C0;
  localparam logic [ApbAddrW-1:0] RegActLink = 12'h0C4;
  localparam logic [ApbAddrW-1:0] RegLinkStatus = 12'h0C8;
  localparam logic [ApbAddrW-1:0] RegMapBase0 = 12'h200;  // CFG_MAP_BASEn at +8n, CFG_MAP_SIZEn at +8n+4
  localparam logic [ApbDataW-1:0] BlockIdValue = 32'h4642_0004;
  localparam logic [ApbDataW-1:0] LinkReset = 32'h0400_0000;

  // SF row layout found at run time, the tag field offset and bits that only the body codeword uses
  int tag_offset = -1;
  int body_bits[$];

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    case (name)
      "top_way_disable": way_disable();
      "top_way_enable": way_enable();
      "top_agent_offline": agent_offline();
      "top_cfg_retune": cfg_retune();
      "top_retry_grant": retry_grant();
      "top_ecc_correctable": ecc_correctable();
      "top_ecc_uncorrectable": ecc_uncorrectable();
      "top_axi_errors": axi_errors();
      "top_credit_overrun": credit_overrun();
      "top_link_regs": link_regs();
      default: super.run(name);
    endcase
  endtask

  // SF MACRO BACKDOOR
  task automatic sf_access(bit write, line_t line, int way, logic [SfRowW-1:0] wdata, output logic [SfRowW-1:0] rdata);
    set_t set = line_set(line);
    sf_write = write;
    sf_pipe_sel = int'(set[0]);
    sf_bank_sel = int'(set[2:1]);
    sf_row_sel = int'(set[10:3]);
    sf_way_sel = way;
    sf_wdata = wdata;
    sf_hits = 0;
    ->sf_poke;
    wait (sf_hits != 0);
    rdata = sf_rdata;
  endtask

  task automatic sf_read(line_t line, int way, output logic [SfRowW-1:0] rdata);
    sf_access(1'b0, line, way, '0, rdata);
  endtask

  task automatic sf_flip(line_t line, int way, int bit_a, int bit_b = -1);
    logic [SfRowW-1:0] row;
    logic [SfRowW-1:0] unused;
    sf_read(line, way, row);
    row[bit_a] = ~row[bit_a];
    if (bit_b >= 0) row[bit_b] = ~row[bit_b];
    sf_access(1'b1, line, way, row, unused);
  endtask

  // The way whose row holds the line's tag with a state other than I
  task automatic find_way(line_t line, output int way);
    logic [SfRowW-1:0] row;
    way = -1;
    for (int idx = 0; idx < int'(SfWays); idx++) begin
      sf_read(line, idx, row);
      if (row[tag_offset+:TagW] === line_tag(line) && row[tag_offset-3+:3] !== 3'b000) way = idx;
    end
    if (way < 0) tb_fail($sformatf("line 0x%0h not found in any way of its SF set", line));
  endtask

  // Ways other than skip_way whose row holds the line's tag with a state other than I
  task automatic count_copies(line_t line, int skip_way, output int unsigned copies);
    logic [SfRowW-1:0] row;
    copies = 0;
    for (int way = 0; way < int'(SfWays); way++) begin
      if (way == skip_way) continue;
      sf_read(line, way, row);
      if (row[tag_offset+:TagW] === line_tag(line) && row[tag_offset-3+:3] !== 3'b000) copies++;
    end
  endtask

  // Copy of every SF row, taken in one step without advancing time
  task automatic sf_snapshot();
    sf_copies = 0;
    ->sf_dump;
    wait (sf_copies == int'(NumPipes * BanksPerPipe * SfWays));
  endtask

  function logic [SfRowW-1:0] image_row(line_t line, int way);
    set_t set = line_set(line);
    return sf_image[set[0]][set[2:1]][way][set[10:3]];
  endfunction

  function bit image_holds(line_t line, int way);
    logic [SfRowW-1:0] row = image_row(line, way);
    return row[tag_offset+:TagW] === line_tag(line) && row[tag_offset-3+:3] !== 3'b000;
  endfunction

  // As find_way and count_copies, on the last snapshot
  function int image_way(line_t line);
    int way = -1;
    for (int idx = 0; idx < int'(SfWays); idx++) begin
      if (image_holds(line, idx)) way = idx;
    end
    return way;
  endfunction

  function int unsigned image_copies(line_t line, int skip_way);
    int unsigned copies = 0;
    for (int way = 0; way < int'(SfWays); way++) begin
      if (way != skip_way && image_holds(line, way)) copies++;
    end
    return copies;
  endfunction

  // Allocate a line with a distinctive tag, find the tag in the row, then change only the owner and keep the bits
  // that moved as body bits
  task automatic calibrate();
    logic [SfRowW-1:0] rows_old[SfWays];
    logic [SfRowW-1:0] rows_new[SfWays];
    line_t line = make_line(31'h2b5a_c3e1, 1500);
    int way = -1;

    for (int idx = 0; idx < int'(SfWays); idx++) sf_read(line, idx, rows_old[idx]);
    make_dirty(8, line);
    for (int idx = 0; idx < int'(SfWays); idx++) begin
      sf_read(line, idx, rows_new[idx]);
      if (rows_new[idx] !== rows_old[idx]) way = idx;
    end
    if (way < 0) tb_fail("calibration: no SF row changed when a line was allocated");
    for (int offset = 3; offset + int'(TagW) <= int'(SfRowW); offset++) begin
      if (rows_new[way][offset+:TagW] === line_tag(line)) tag_offset = offset;
    end
    if (tag_offset < 0) tb_fail("calibration: the tag was not found in the SF row");

    request(7, REQ_READ_UNIQUE, line);
    sf_read(line, way, rows_old[way]);
    for (int idx = 0; idx < int'(SfRowW); idx++) begin
      if (rows_old[way][idx] !== rows_new[way][idx] && (idx < tag_offset - 3 || idx >= tag_offset + int'(TagW))) begin
        body_bits.push_back(idx);
      end
    end
    if (body_bits.size() < 2) tb_fail("calibration: fewer than two body bits changed with the owner");
    $display("INFO: SF row layout: tag at bit %0d, %0d body bits seen, way %0d of the calibration line", tag_offset,
             body_bits.size(), way);
    request(7, REQ_EVICT_DIRTY, line);
  endtask

  // RANDOM TRAFFIC AROUND A TEST
  function void start_background(int first, int last, int unsigned line_count, int unsigned rate, int unsigned set_base);
    line_t lines[$];
    for (int idx = 0; idx < int'(line_count); idx++) lines.push_back(make_line(900 + idx / 64, set_base + idx % 64));
    for (int agent = first; agent <= last && agent < int'(knobs.agents); agent++) begin
      env.agents[agent].lines = lines;
      env.agents[agent].mode = fb_agent::MODE_RANDOM;
      env.agents[agent].ops_left = 1000000;
      env.agents[agent].rate_permille = rate;
      env.agents[agent].max_outstanding = 2;
    end
  endfunction

  function int unsigned grants_of(int first, int last);
    int unsigned sum = 0;
    for (int agent = first; agent <= last && agent < int'(knobs.agents); agent++) sum += env.agents[agent].grants;
    return sum;
  endfunction

  function void fill_set(int unsigned tag_base, int unsigned set, ref line_t lines[$]);
    lines.delete();
    for (int idx = 0; idx < int'(SfWays); idx++) lines.push_back(make_line(tag_base + idx, set));
  endfunction

  // WAY DISABLE
  task automatic way_disable();
    int way = 5;
    line_t upgrade_lines[$];
    line_t lock_lines[$];
    int unsigned warmup = 1500;
    int unsigned window = 3000;
    int unsigned grants_before;
    real base_rate;
    real disable_rate;
    real pct;
    longint unsigned cycles;
    longint unsigned begin_cycle;
    logic [ApbDataW-1:0] status;
    bit accepted;
    int group = int'(knobs.agents) / 8;  // 8 agents in the Large build, 2 in the Small build
    int background_last = 4 * group - 1;
    int upgrader = 4 * group;
    int sharer = 5 * group;
    int locker = 6 * group;
    start();

    // Shared lines and contended lines in every way
    fill_set(1000, 700, upgrade_lines);
    foreach (upgrade_lines[idx]) begin
      request(upgrader + idx % group, REQ_READ_SHARED, upgrade_lines[idx]);
      request(sharer + idx % group, REQ_READ_SHARED, upgrade_lines[idx]);
    end
    fill_set(1100, 701, lock_lines);
    foreach (lock_lines[idx]) request(locker + idx % group, REQ_READ_SHARED, lock_lines[idx]);
    for (int agent = locker; agent < locker + group; agent++) begin
      env.agents[agent].lines = lock_lines;
      env.agents[agent].mode = fb_agent::MODE_RANDOM;
      env.agents[agent].ops_left = 1000000;
      env.agents[agent].rate_permille = 300;
      env.agents[agent].max_outstanding = 1;
    end

    // Undisturbed rate
    start_background(0, background_last, 512, 100, 1200);
    env.cycles(warmup);
    grants_before = grants_of(0, background_last);
    env.cycles(window);
    base_rate = real'(grants_of(0, background_last) - grants_before) / real'(window);

    // Disable with upgrades in flight
    foreach (upgrade_lines[idx]) void'(env.agents[upgrader + idx % group].upgrade(upgrade_lines[idx]));
    reg_write(RegCfgWayEnable, ~(32'h1 << way) & ((32'h1 << SfWays) - 1));
    grants_before = grants_of(0, background_last);
    begin_cycle = now;
    commit_expect(1'b1, "way disable");
    commit(accepted);
    expect_true(!accepted, "second commit accepted while a way disable was in flight");
    reg_read(RegStatus, status);
    expect_true(status[8] && status[StBusy], $sformatf("second commit: STATUS 0x%08h lacks BUSY or reject cause busy",
                                                      status));
    wait_commit(20000, "way disable", cycles);
    cycles = now - begin_cycle;
    disable_rate = real'(grants_of(0, background_last) - grants_before) / real'(cycles);
    pct = base_rate > 0.0 ? 100.0 * disable_rate / base_rate : 0.0;
    $display("INFO: undisturbed %0.4f grants per cycle, %0.4f while the way drained", base_rate, disable_rate);
    $display("FIGURE way_disable_cycles %0d", cycles);
    $display("FIGURE way_disable_throughput_pct %0.1f", pct);

    expect_reg(RegWayDrained, 32'h1 << way, 32'h1 << way, "WAY_DRAINED after the disable");
    expect_reg(RegWayState, (32'h1 << way) | (32'h1 << (16 + way)), 32'h0, "WAY_STATE after the disable");
    expect_true(vif.way_drained[way], "way_drained_o not set for the drained way");
    foreach (upgrade_lines[idx]) env.wait_agent(upgrader + idx % group);
    env.flush_and_check();
    env.report();
    expect_true(cycles <= 6000, $sformatf("way disable took %0d cycles, above the 6,000-cycle target", cycles));
    expect_true(pct >= 70.0, $sformatf("traffic kept %0.1f%% of its undisturbed rate, below the 70%% target", pct));
  endtask

  // WAY ENABLE
  task automatic way_enable();
    int way = 3;
    line_t lines[$];
    logic [SfRowW-1:0] unused;
    logic [SfRowW-1:0] noise;
    longint unsigned cycles;
    int unsigned backinv_before;
    bit accepted;
    start();
    clear_errors();

    start_background(0, 15, 256, 100, 1300);
    reg_write(RegCfgWayEnable, ~(32'h1 << way) & ((32'h1 << SfWays) - 1));
    commit_and_wait(20000, "way disable");
    expect_true(vif.way_drained[way], "way_drained_o not set for the drained way");

    // Power off and noise
    vif.way_power_good[way] = 1'b0;
    for (int set = 0; set < int'(SfSets); set++) begin
      for (int word = 0; word < int'(SfRowW) / 64; word++) noise[word*64+:64] = fb_rand::next();
      sf_access(1'b1, make_line(0, set), way, noise, unused);
    end
    env.cycles(2000);
    expect_no_error("traffic beside a drained way full of noise");
    expect_reg(RegEccCorrected, '1, '0, "ECC_CORRECTED beside a drained way");

    // Enable while power-good is low
    reg_write(RegCfgWayEnable, (32'h1 << SfWays) - 1);
    commit_expect(1'b1, "way enable");
    env.cycles(2);
    expect_true(!vif.way_drained[way], "way_drained_o still set after the enable commit");
    expect_reg(RegWayDrained, 32'h1 << way, 32'h0, "WAY_DRAINED after the enable commit");
    env.cycles(3000);
    expect_reg(RegStatus, (32'h1 << StBusy) | (32'h1 << StWayPending), (32'h1 << StBusy) | (32'h1 << StWayPending),
               "STATUS while power-good is low");
    expect_reg(RegWayState, (32'h1 << way) | (32'h1 << (16 + way)), 32'h0, "WAY_STATE while power-good is low");
    commit(accepted);
    expect_true(!accepted, "commit accepted while a way enable waits for power-good");
    vif.way_power_good[way] = 1'b1;
    wait_commit(20000, "way enable", cycles);
    $display("INFO: way enable finished %0d cycles after power-good", cycles);
    expect_reg(RegWayState, (32'h1 << way) | (32'h1 << (16 + way)), (32'h1 << way) | (32'h1 << (16 + way)),
               "WAY_STATE after the enable");
    expect_no_error("way enable over noise");

    // Enabled way allocates
    fill_set(1400, 1900, lines);
    backinv_before = env.fabric.snoops[SNP_CLEAN_INVALID];
    foreach (lines[idx]) request(16 + idx % 16, REQ_READ_SHARED, lines[idx]);
    expect_true(env.fabric.snoops[SNP_CLEAN_INVALID] == backinv_before,
                "filling one set after the enable took a victim, so the enabled way did not allocate");
    env.flush_and_check();
  endtask

  // AGENT OFFLINE
  task automatic agent_offline();
    int target = 5;
    line_t line_dirty = make_line(1500, 400);
    line_t line_coarse = make_line(1501, 401);
    line_t line_monitor = make_line(1502, 402);
    line_t line_evict = make_line(1503, 403);
    line_t line_flight = make_line(1504, 404);
    line_t line_refused = make_line(1505, 405);
    int unsigned errors_before;
    int unsigned snoops_after;
    longint unsigned cycles;
    logic [ApbDataW-1:0] status;
    start();
    clear_errors();

    make_dirty(target, line_dirty);
    for (int agent = 2; agent <= 9; agent++) request(agent, REQ_READ_SHARED, line_coarse);
    do_request(target, REQ_READ_EXCL, line_monitor);
    make_dirty(target, line_evict);

    // A read of the agent is in flight at the commit and installs its line after it
    knobs.mem_lat_min = 600;
    knobs.mem_lat_max = 600;
    void'(env.agents[target].read_unique(line_flight));
    env.cycles(20);
    reg_write(RegCfgOnline0, ~(32'h1 << target));
    fbm_set_online(target, 0);
    commit_expect(1'b1, "agent offline");
    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;

    // Requests during the operation
    errors_before = env.agents[target].errors;
    void'(env.agents[target].evict(line_evict));
    void'(env.agents[target].read_shared(line_refused));
    reg_read(RegStatus, status);
    expect_true(status[StAgentPending] && status[StBusy], $sformatf("STATUS 0x%08h during the offline operation", status));
    wait_commit(30000, "agent offline", cycles);
    $display("INFO: agent offline finished in %0d cycles", cycles);
    env.wait_agent(target);
    expect_true(env.agents[target].errors == errors_before + 1, "offline agent's ReadShared was not refused");
    expect_true(env.agents[target].state.num() == 0 && env.agents[target].evict_buf.num() == 0,
                $sformatf("offline agent still holds %0d lines", env.agents[target].state.num()));
    expect_error(ErrReqOffline, "request of an offline agent", target);
    expect_reg(RegErrLine0, '1, line_refused[31:0], "ERR_LINE0 of the refused request");
    expect_reg(RegErrLine1, 32'h3ff, 32'(line_refused[LineW-1:32]), "ERR_LINE1 of the refused request");
    expect_reg(RegErrLocation, 32'h0000_07ff, 32'(line_set(line_refused)), "ERR_LOCATION set of the refused request");
    expect_reg(RegActOnline0, 32'h1 << target, 32'h0, "ACT_AGENT_ONLINE0 after the offline commit");

    // Nobody snoops the agent once the operation is done
    snoops_after = env.fabric.snp_to[target];
    request(10, REQ_READ_UNIQUE, line_dirty);
    request(11, REQ_READ_UNIQUE, line_coarse);
    request(12, REQ_READ_UNIQUE, line_flight);
    request(13, REQ_READ_UNIQUE, line_monitor);
    expect_true(env.fabric.snp_to[target] == snoops_after, "an offline agent was snooped after its sweep finished");

    // Back online
    reg_write(RegCfgOnline0, '1);
    commit_and_wait(100, "agent online");
    fbm_set_online(target, 1);
    do_request(target, REQ_STORE_EXCL, line_monitor);
    expect_true(env.agents[target].excl_fail == 1, "StoreExcl succeeded with a monitor armed before the agent went offline");
    request(target, REQ_READ_SHARED, line_dirty);
    env.flush_and_check();
  endtask

  // RETUNING UNDER TRAFFIC
  task automatic cfg_retune();
    logic [ApbDataW-1:0] control;
    logic [ApbDataW-1:0] reserve;
    logic [ApbDataW-1:0] value;
    bit accepted;
    start();
    reg_write(RegIrqEnable, 32'h6);
    start_random(knobs.ops);
    for (int agent = 0; agent < int'(knobs.agents); agent++) env.agents[agent].mode = fb_agent::MODE_MIXED;

    for (int round = 0; round < 8; round++) begin
      env.cycles(400);
      control = 32'h0000_0301;
      control[1] = round[0];
      control[5:4] = 2'(1 + round % 3);
      reserve = {8'(round % 4), 8'(2 * (round % 3)), 8'(round), 8'(3)};
      reg_write(RegCfgControl, control);
      clear_errors();
      commit_reservations(reserve, $sformatf("retune round %0d", round));
      expect_reg(RegActControl, 32'h0000_0f33, control, "ACT_CONTROL after the commit");
      expect_reg(RegIrqStatus, 32'h2, 32'h2, "IRQ_STATUS COMMIT_DONE");
      expect_true(vif.irq, "irq_o low with COMMIT_DONE set and enabled");
    end

    // Invalid configurations are refused with their causes and change nothing
    reg_read(RegActControl, control);
    reg_read(RegActReserve, reserve);
    reg_write(RegCfgControl, control & ~32'h30);
    commit(accepted);
    expect_true(!accepted, "threshold 0 accepted");
    expect_reg(RegStatus, 32'h0000_0f08, 32'h0000_0808, "STATUS after a threshold 0 commit");
    reg_write(RegCfgControl, control);
    reg_write(RegCfgReserve, {4{8'(TrkEntries / 4 + 1)}});
    commit(accepted);
    expect_true(!accepted, "reservations above the tracker size accepted");
    expect_reg(RegStatus, 32'h0000_0f08, 32'h0000_0408, "STATUS after an oversized reservation commit");
    reg_write(RegCfgReserve, reserve);
    reg_write(RegCfgWayEnable, 32'h0);
    commit(accepted);
    expect_true(!accepted, "a commit with no way enabled accepted");
    expect_reg(RegStatus, 32'h0000_0f08, 32'h0000_0208, "STATUS after a no-way commit");
    expect_reg(RegIrqStatus, 32'h4, 32'h4, "IRQ_STATUS COMMIT_REJECTED");
    reg_write(RegCfgWayEnable, (32'h1 << SfWays) - 1);
    expect_reg(RegActControl, '1, control, "ACT_CONTROL after refused commits");
    expect_reg(RegActReserve, '1, reserve, "ACT_RESERVE after refused commits");
    reg_read(RegActWayEnable, value);
    expect_true(value == (32'h1 << SfWays) - 1, "ACT_WAY_ENABLE changed by a refused commit");

    while (!random_done()) env.cycles(100);
    env.flush_and_check();
    env.report();
  endtask

  // RETRY AND CREDIT GRANTS
  task automatic retry_grant();
    int unsigned retries = 0;
    longint unsigned wait_max = 0;
    logic [ApbDataW-1:0] reserve;
    start();

    // Classes 1 to 3 keep all but six entries, and every agent asks in class 0
    reserve = {8'((TrkEntries - 6) / 3), 8'((TrkEntries - 6) / 3), 8'((TrkEntries - 6) / 3), 8'(0)};
    reg_write(RegCfgReserve, reserve);
    commit_and_wait(200, "class reservations");
    start_random(knobs.ops);
    for (int agent = 0; agent < int'(knobs.agents); agent++) begin
      env.agents[agent].random_qos = 1'b0;
      env.agents[agent].rate_permille = 400;
      env.agents[agent].max_outstanding = 4;
    end
    while (!random_done()) env.cycles(100);
    env.flush_and_check();
    foreach (env.agents[agent]) begin
      retries += env.agents[agent].retries;
      if (env.agents[agent].retry_wait_max > wait_max) wait_max = env.agents[agent].retry_wait_max;
    end
    $display("INFO: %0d requests retried, longest wait for a credit grant %0d cycles", retries, wait_max);
    env.report();
    expect_true(retries > 0, "no request was retried, so the test did not reach the reservation limit");
  endtask

  // ECC
  task automatic ecc_correctable();
    line_t line_tag_err = make_line(1600, 500);
    line_t line_body_err = make_line(1601, 501);
    line_t lines[$];
    logic [ApbDataW-1:0] value;
    logic [SfRowW-1:0] rows[SfWays];
    logic [SfRowW-1:0] row;
    int way;
    start();
    calibrate();
    clear_errors();
    reg_write(RegEccCorrected, 0);
    reg_write(RegIrqEnable, 32'h1);

    // One tag bit
    make_dirty(0, line_tag_err);
    find_way(line_tag_err, way);
    sf_flip(line_tag_err, way, tag_offset + 2);
    request(1, REQ_READ_SHARED, line_tag_err);
    expect_grant(1, line_tag_err, ST_S, 1'b1);
    expect_reg(RegEccCorrected, '1, 1, "ECC_CORRECTED after one tag bit");
    expect_error(ErrEccCorrected, "single tag bit");
    expect_reg(RegErrStatus, 32'h2, 32'h0, "ERR_STATUS FATAL for a corrected error");
    expect_reg(RegErrLocation, 32'h000f_07ff, {12'h0, 4'(way), 5'h0, line_set(line_tag_err)}, "ERR_LOCATION");
    expect_reg(RegIrqStatus, 32'h1, 32'h0, "IRQ_STATUS ERROR after a corrected error");
    request(2, REQ_READ_SHARED, line_tag_err);
    expect_reg(RegEccCorrected, '1, 1, "ECC_CORRECTED after a second lookup of a corrected entry");

    // One body bit
    make_dirty(3, line_body_err);
    find_way(line_body_err, way);
    sf_flip(line_body_err, way, body_bits[0]);
    request(4, REQ_READ_SHARED, line_body_err);
    expect_grant(4, line_body_err, ST_S, 1'b1);
    expect_reg(RegEccCorrected, '1, 2, "ECC_CORRECTED after one body bit");

    // One bit in every way of a full set. The first lookup reads every way, so it must correct each of them in
    // place and count each one, and the later lookups find nothing left to count.
    fill_set(1700, 502, lines);
    foreach (lines[idx]) make_dirty(8 + idx % 16, lines[idx]);
    find_way(lines[0], way);
    for (int idx = 0; idx < int'(SfWays); idx++) begin
      sf_read(lines[0], idx, rows[idx]);
      sf_flip(lines[0], idx, fb_rand::percent(50) ? tag_offset + int'(fb_rand::below(TagW)) :
                                                    body_bits[fb_rand::below(body_bits.size())]);
    end
    request(24, REQ_READ_SHARED, lines[0]);
    reg_read(RegEccCorrected, value);
    expect_true(value == 2 + SfWays, $sformatf("ECC_CORRECTED is %0d after one lookup over %0d corrected ways, expected %0d",
                                               value, SfWays, 2 + SfWays));
    for (int idx = 0; idx < int'(SfWays); idx++) begin
      sf_read(lines[0], idx, row);
      if (idx != way && row !== rows[idx]) tb_fail($sformatf("way %0d of set 502 was not corrected in place", idx));
    end
    for (int idx = 1; idx < lines.size(); idx++) request(24 + idx % 16, REQ_READ_SHARED, lines[idx]);
    reg_read(RegEccCorrected, value);
    expect_true(value == 2 + SfWays, $sformatf("ECC_CORRECTED is %0d after lookups of corrected ways, expected %0d",
                                               value, 2 + SfWays));
    reg_read(RegPerf0 + 4 * PerfEccCorrected, value);
    expect_true(value == 2 + SfWays, $sformatf("PERF15 counts %0d corrected errors, expected %0d", value, 2 + SfWays));
    expect_true(!vif.irq, "irq_o raised by corrected errors");
    env.flush_and_check();
  endtask

  task automatic ecc_uncorrectable();
    line_t line_idle = make_line(1800, 510);
    line_t line_busy = make_line(1801, 511);
    line_t line_busy_other = make_line(1802, 511);
    line_t line_tag = make_line(1803, 512);
    line_t line_tag_evict = make_line(1804, 512);
    line_t line_tag_upgrade = make_line(1805, 512);
    int unsigned broadcast_before;
    int way;
    int way_evict;
    int way_upgrade;
    start();
    calibrate();
    reg_write(RegIrqEnable, 32'h1);

    // Two body bits on an idle dirty entry
    clear_errors();
    make_dirty(0, line_idle);
    find_way(line_idle, way);
    sf_flip(line_idle, way, body_bits[0], body_bits[1]);
    broadcast_before = env.fabric.snoops[SNP_CLEAN_INVALID];
    request(1, REQ_READ_SHARED, line_idle);
    expect_grant(1, line_idle, ST_E, 1'b0);
    expect_state(0, line_idle, ST_I);
    expect_true(env.fabric.snoops[SNP_CLEAN_INVALID] - broadcast_before >= knobs.agents,
                $sformatf("body error broadcast reached %0d agents", env.fabric.snoops[SNP_CLEAN_INVALID] -
                          broadcast_before));
    expect_error(ErrEccBodyUncorr, "two body bits");
    expect_reg(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS ERROR after an uncorrectable error");
    env.cycles(2);
    expect_true(vif.irq, "irq_o low after an uncorrectable error with the interrupt enabled");

    // Two body bits on a busy entry
    clear_errors();
    make_dirty(2, line_busy);
    find_way(line_busy, way);
    env.agents[2].snoop_delay = 600;
    void'(env.agents[3].read_shared(line_busy));
    env.cycles(100);
    sf_flip(line_busy, way, body_bits[0], body_bits[1]);
    void'(env.agents[4].read_shared(line_busy));
    request(5, REQ_READ_SHARED, line_busy_other);
    env.wait_agent(3);
    env.wait_agent(4);
    env.agents[2].snoop_delay = 0;
    env.wait_quiet(50);
    expect_error(ErrEccBodyUncorr, "two body bits on a busy entry");
    expect_grant(4, line_busy, ST_E, 1'b0);
    expect_state(2, line_busy, ST_I);
    expect_state(3, line_busy, ST_I);

    // Two tag bits on dirty lines
    clear_errors();
    make_dirty(8, line_tag);
    make_dirty(9, line_tag_evict);
    make_dirty(12, line_tag_upgrade);
    request(13, REQ_READ_SHARED, line_tag_upgrade);
    find_way(line_tag, way);
    find_way(line_tag_evict, way_evict);
    find_way(line_tag_upgrade, way_upgrade);
    sf_flip(line_tag, way, tag_offset + 4, tag_offset + 9);
    sf_flip(line_tag_evict, way_evict, tag_offset + 1, tag_offset + 20);
    sf_flip(line_tag_upgrade, way_upgrade, tag_offset + 2, tag_offset + 11);
    request(10, REQ_READ_SHARED, line_tag);
    expect_grant(10, line_tag, ST_E, 1'b0);
    expect_state(8, line_tag, ST_I);
    expect_error(ErrEccTagUncorr, "two tag bits");
    expect_reg(RegErrStatus, 32'h2, 32'h2, "ERR_STATUS FATAL for a tag error");
    expect_reg(RegErrLocation, 32'h0000_07ff, {21'h0, line_set(line_tag)}, "ERR_LOCATION set of the tag error");
    request(9, REQ_EVICT_DIRTY, line_tag_evict);
    request(11, REQ_READ_SHARED, line_tag_evict);
    expect_grant(11, line_tag_evict, ST_E, 1'b0);

    // Upgrade of a dirty owner whose entry was lost
    request(12, REQ_UPGRADE, line_tag_upgrade);
    expect_with_data(12, line_tag_upgrade, 1'b1, "Upgrade of an owner in a tag-lost set");
    expect_state(13, line_tag_upgrade, ST_I);
    env.flush_and_check();
  endtask

  // AXI ERRORS
  task automatic axi_errors();
    line_t line_read = make_line(2000, 520);
    line_t line_write = make_line(2001, 521);
    line_t line_atomic = make_line(2002, 522);
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] line_low;
    int unsigned writes_before;
    start();
    reg_write(RegIrqEnable, 32'h1);
    clear_errors();

    // Read error
    env.mem.rd_err_next = 1;
    request(0, REQ_READ_SHARED, line_read);
    expect_grant(0, line_read, ST_E, 1'b0);
    expect_true(env.agents[0].last_grant_err[line_read], "memory read error not flagged on the data");
    expect_error(ErrAxiRead, "RRESP error");
    reg_read(RegErrLine0, line_low);
    expect_true(line_low == line_read[31:0], $sformatf("ERR_LINE0 0x%08h, expected 0x%08h", line_low, line_read[31:0]));
    expect_reg(RegErrLine1, 32'h3ff, 32'(line_read[LineW-1:32]), "ERR_LINE1");
    expect_reg(RegIrqStatus, 32'h1, 32'h0, "IRQ_STATUS after a read error");
    expect_true(!vif.irq, "irq_o raised by a read error");

    // Write error
    clear_errors();
    make_dirty(1, line_write);
    env.mem.wr_err_next = 1;
    request(1, REQ_EVICT_DIRTY, line_write);
    env.wait_quiet(50);
    expect_error(ErrAxiWrite, "BRESP error");
    expect_reg(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS after a write error");
    expect_true(vif.irq, "irq_o low after a write error");
    reg_write(RegIrqStatus, 32'h1);
    env.cycles(2);
    expect_true(!vif.irq, "irq_o still high after IRQ_STATUS was cleared");

    // Log overflow
    clear_errors();
    env.mem.rd_err_next = 2;
    request(2, REQ_READ_SHARED, make_line(2003, 523));
    request(3, REQ_READ_SHARED, make_line(2004, 524));
    reg_read(RegErrStatus, value);
    expect_true(value[0] && value[7:4] == 4'(ErrAxiRead) && value[31:16] == 16'd1,
                $sformatf("ERR_STATUS 0x%08h after two read errors, expected code %0d and overflow 1", value,
                          ErrAxiRead));

    // Atomic over a read error
    // With no snoop data the operation is not applied and the line is not written
    env.mem.rd_err_next = 1;
    writes_before = env.mem.writes_done;
    do_atomic(4, line_atomic, ATOMIC_ADD, 1'b1, 0, 64'd7);
    env.wait_quiet(20);
    expect_true(env.agents[4].last_atomic_err, "memory read error not flagged on the atomic result");
    expect_true(env.mem.writes_done == writes_before,
                $sformatf("%0d memory writes after an atomic over a failed read, expected none",
                          env.mem.writes_done - writes_before));
    env.flush_and_check();
  endtask

  // CREDIT OVERRUN
  task automatic credit_overrun();
    fb_req_flit_t req;
    fb_rsp_flit_t rsp;
    fb_dat_flit_t dat;
    line_t line = make_line(2100, 530);

    // During SF initialization no input credit is out, so each of these is an overrun
    overrun_test = 1'b1;
    env.cycles(40);
    req = '0;
    req.opcode = REQ_READ_SHARED;
    req.src = agent_t'(2);
    req.txn_id = 8'd200;
    req.addr = {line, {LineOffW{1'b0}}};
    req.allow_retry = 1'b1;
    env.fabric.overrun_req.push_back(req);
    rsp = '0;
    rsp.opcode = RSP_COMP_ACK;
    rsp.src = agent_t'(2);
    rsp.slot = slot_t'(3);
    env.fabric.overrun_rsp.push_back(rsp);
    dat = '0;
    dat.opcode = DAT_SNP_RESP_DATA;
    dat.src = agent_t'(2);
    dat.slot = slot_t'(3);
    dat.be = '1;
    env.fabric.overrun_dat.push_back(dat);
    env.cycles(10);
    start();

    expect_error(ErrCreditOverrun, "flits sent with no credit", 2);
    expect_reg(RegErrStatus, 32'hffff_0000, 32'h0002_0000, "ERR_STATUS overflow after three overruns");
    expect_reg(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS ERROR after an overrun");

    // Normal traffic afterwards
    request(2, REQ_READ_SHARED, line);
    expect_grant(2, line, ST_E, 1'b0);
    request(3, REQ_READ_SHARED, line);
    env.flush_and_check();
  endtask

  // LINK AND MAP REGISTERS
  // Register behaviour of this map version only. No request is sent, so the map is free to hold any range.
  task automatic link_regs();
    logic [ApbDataW-1:0] agent_bits = IsLarge ? 32'h3f : 32'h0f;
    logic [ApbDataW-1:0] link_bits = 32'h1f00_0001 | (agent_bits << 16) | (agent_bits << 8);
    logic [ApbDataW-1:0] link_value = 32'h1009_0500;  // agent 5, gateway 9, reserve 16
    logic [ApbDataW-1:0] version_id = 32'h4642_0004;
    logic [ApbDataW-1:0] base[NumMapRanges];
    logic [ApbDataW-1:0] size[NumMapRanges];
    logic [ApbDataW-1:0] value;
    logic [ApbAddrW-1:0] unmapped[$];
    bit err;
    start();
    while (!env.remote.ready) env.cycles(1);
    env.cycles(2);

    // Reset values, with both link sides ready
    expect_reg(RegBlockId, '1, version_id, "ID of register map version 4");
    expect_reg(RegCfgLink, '1, LinkReset, "CFG_LINK after reset");
    expect_reg(RegActLink, '1, LinkReset, "ACT_LINK after reset");
    expect_reg(RegLinkStatus, '1, 32'h6, "LINK_STATUS after reset (READY and REMOTE_READY, not LOCKED)");
    for (int n = 0; n < NumMapRanges; n++) begin
      expect_reg(RegMapBase0 + 8 * n, '1, '0, $sformatf("CFG_MAP_BASE%0d after reset", n));
      expect_reg(RegMapBase0 + 8 * n + 4, '1, '0, $sformatf("CFG_MAP_SIZE%0d after reset", n));
    end

    // CFG_LINK keeps every field, ENABLE included, and ACT_LINK follows only at the commit
    reg_write(RegCfgLink, '1);
    expect_reg(RegCfgLink, '1, link_bits, "CFG_LINK after writing ones");
    reg_write(RegCfgLink, link_value);
    expect_reg(RegCfgLink, '1, link_value, "CFG_LINK after a write");
    expect_reg(RegActLink, '1, LinkReset, "ACT_LINK before the commit");

    // Map registers read the written value before and after a commit that leaves the link disabled
    for (int n = 0; n < NumMapRanges; n++) begin
      base[n] = 32'hf000_0000 | (32'(n) << 24) | 32'(16 * n + 3);
      size[n] = ((n % 2) == 1 ? 32'hf000_0000 : 32'h7000_0000) | 32'(n);
      reg_write(RegMapBase0 + 8 * n, base[n]);
      reg_write(RegMapBase0 + 8 * n + 4, size[n]);
    end
    for (int n = 0; n < NumMapRanges; n++) begin
      expect_reg(RegMapBase0 + 8 * n, '1, base[n] & 32'h0fff_ffff, $sformatf("CFG_MAP_BASE%0d before the commit", n));
      expect_reg(RegMapBase0 + 8 * n + 4, '1, size[n] & 32'h8fff_ffff,
                 $sformatf("CFG_MAP_SIZE%0d before the commit", n));
    end
    commit_and_wait(200, "link and map commit, link disabled");
    expect_reg(RegActLink, '1, link_value, "ACT_LINK after the commit");
    expect_reg(RegLinkStatus, '1, 32'h6, "LINK_STATUS after a commit that leaves the link disabled");
    for (int n = 0; n < NumMapRanges; n++) begin
      expect_reg(RegMapBase0 + 8 * n, '1, base[n] & 32'h0fff_ffff, $sformatf("CFG_MAP_BASE%0d after the commit", n));
      expect_reg(RegMapBase0 + 8 * n + 4, '1, size[n] & 32'h8fff_ffff,
                 $sformatf("CFG_MAP_SIZE%0d after the commit", n));
    end

    // Read-only registers answer PSLVERR on a write and keep their value
    env.apb.write(RegActLink, 32'h0, err);
    expect_true(err, "write to ACT_LINK did not answer PSLVERR");
    env.apb.write(RegLinkStatus, 32'h7, err);
    expect_true(err, "write to LINK_STATUS did not answer PSLVERR");
    expect_reg(RegActLink, '1, link_value, "ACT_LINK after a write");
    expect_reg(RegLinkStatus, '1, 32'h6, "LINK_STATUS after a write");

    // Offsets outside the map. PERF22 to PERF30 are registers now.
    unmapped = '{12'h0B0, 12'h0CC, 12'h0FC, 12'h17C, 12'h1FC, 12'h202, 12'h206, 12'h240};
    foreach (unmapped[idx]) begin
      env.apb.read(unmapped[idx], value, err);
      expect_true(err, $sformatf("read of 0x%03h did not answer PSLVERR", unmapped[idx]));
      env.apb.write(unmapped[idx], '1, err);
      expect_true(err, $sformatf("write to 0x%03h did not answer PSLVERR", unmapped[idx]));
    end
    for (int n = 22; n <= 30; n++) begin
      env.apb.read(12'h100 + 12'(4 * n), value, err);
      expect_true(!err, $sformatf("read of PERF%0d answered PSLVERR", n));
    end
    expect_reg(RegMapBase0, '1, base[0] & 32'h0fff_ffff, "CFG_MAP_BASE0 after a misaligned write");
    expect_reg(RegMapBase0 + 4, '1, size[0] & 32'h8fff_ffff, "CFG_MAP_SIZE0 after a misaligned write");

    // Commits that enable the link with a bad gateway reserve or an empty enabled range are rejected
    reg_write(RegCfgLink, (link_value & ~32'h1f00_0000) | 32'h0100_0001);
    link_reject(1'b1, 1'b0, "gateway reserve 1");
    reg_write(RegCfgLink, (link_value & ~32'h1f00_0000) | 32'h1100_0001);
    link_reject(1'b1, 1'b0, "gateway reserve 17");
    reg_write(RegCfgLink, link_value | 32'h1);
    reg_write(RegMapBase0 + 4, 32'h8000_0000);
    link_reject(1'b1, 1'b0, "enabled map range of size 0");
    reg_write(RegMapBase0 + 4, size[0]);

    // The reservations count the four link-snoop entries and the gateway reserve once the link is enabled
    reg_write(RegCfgReserve, 32'(TrkEntries - 4 - 16 + 1));
    link_reject(1'b0, 1'b1, "class reservations, link-snoop entries and gateway reserve above the tracker");
    reg_write(RegCfgReserve, 32'(TrkEntries - 4 - 16));
    expect_reg(RegActLink, '1, link_value, "ACT_LINK after rejected commits");
    expect_reg(RegLinkStatus, '1, 32'h6, "LINK_STATUS after rejected commits");

    // The commit that enables the link locks CFG_LINK and the map
    commit_and_wait(200, "link enable");
    expect_reg(RegStatus, 32'h0000_4000, 32'h0, "STATUS.REJECT_LINK after an accepted commit");
    expect_reg(RegActLink, '1, link_value | 32'h1, "ACT_LINK after the link enable");
    expect_reg(RegLinkStatus, '1, 32'h7, "LINK_STATUS after the link enable");
    env.apb.write(RegCfgLink, 32'h0, err);
    expect_true(err, "write to CFG_LINK while LOCKED did not answer PSLVERR");
    expect_reg(RegCfgLink, '1, link_value | 32'h1, "CFG_LINK after a write while LOCKED");
    for (int n = 0; n < NumMapRanges; n++) begin
      env.apb.write(RegMapBase0 + 8 * n, 32'h0, err);
      expect_true(err, $sformatf("write to CFG_MAP_BASE%0d while LOCKED did not answer PSLVERR", n));
      env.apb.write(RegMapBase0 + 8 * n + 4, 32'h0, err);
      expect_true(err, $sformatf("write to CFG_MAP_SIZE%0d while LOCKED did not answer PSLVERR", n));
      expect_reg(RegMapBase0 + 8 * n, '1, base[n] & 32'h0fff_ffff, $sformatf("CFG_MAP_BASE%0d while LOCKED", n));
      expect_reg(RegMapBase0 + 8 * n + 4, '1, size[n] & 32'h8fff_ffff, $sformatf("CFG_MAP_SIZE%0d while LOCKED", n));
    end
    commit_and_wait(200, "commit while LOCKED");
    expect_reg(RegActLink, '1, link_value | 32'h1, "ACT_LINK after a commit while LOCKED");
    expect_reg(RegLinkStatus, '1, 32'h7, "LINK_STATUS after a commit while LOCKED");
    env.flush_and_check();
  endtask

  // A commit that must be rejected, for REJECT_LINK or for the reservation sum
  task automatic link_reject(bit link_cause, bit reserve_cause, string what);
    logic [ApbDataW-1:0] status;
    bit accepted;
    commit(accepted);
    if (accepted) tb_fail($sformatf("%s: commit that enables the link accepted", what));
    reg_read(RegStatus, status);
    if (status[14] != link_cause || status[10] != reserve_cause) begin
      tb_fail($sformatf("%s: STATUS 0x%08h, expected REJECT_LINK %0d and REJECT_CAUSE[10] %0d", what, status, link_cause,
                        reserve_cause));
    end
  endtask
endclass
