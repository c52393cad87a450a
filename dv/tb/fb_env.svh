class fb_env;
  virtual fb_tb_if vif;
  fb_knobs knobs;
  fb_fabric fabric;
  fb_axi_mem mem;
  fb_apb apb;
  fb_remote_home remote;
  fb_agent agents[NumAgents];

  bit in_reset = 1'b1;
  longint unsigned reset_release = 0;
  longint unsigned last_progress = 0;
  int unsigned idle_exempt = 0;  // cycles the watchdog tolerates a deliberate stall

  function new(virtual fb_tb_if vif, fb_knobs knobs);
    this.vif = vif;
    this.knobs = knobs;
    fabric = new(vif, knobs);
    mem = new(vif, knobs);
    apb = new(vif);
    remote = new(vif, knobs);
    for (int idx = 0; idx < NumAgents; idx++) begin
      agents[idx] = new(idx, fabric, knobs);
      fabric.agents[idx] = agents[idx];
    end
  endfunction

  function bit agents_busy();
    foreach (agents[idx]) begin
      if (agents[idx].busy()) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit quiet();
    return !agents_busy() && fabric.idle() && mem.idle() && remote.idle();
  endfunction

  // MAIN LOOP
  // Inputs change at the falling edge, outputs are read one time unit later.
  task run();
    fabric.drive_idle();
    mem.drive_idle();
    apb.drive_idle();
    remote.drive_idle();
    forever begin
      @(negedge vif.clk);
      now++;
      if (!vif.rst_n) begin
        if (!in_reset) enter_reset();
        fabric.drive_idle();
        mem.drive_idle();
        remote.drive(1'b1);
        continue;
      end
      if (in_reset) leave_reset();

      fabric.drive();
      mem.drive();
      remote.drive(1'b0);
      #1;
      fabric.sample();
      mem.sample();
      remote.sample(1'b0);
      foreach (agents[idx]) begin
        if (idx < int'(knobs.agents)) agents[idx].step();
      end
      watchdog();
    end
  endtask

  function void enter_reset();
    in_reset = 1'b1;
    foreach (agents[idx]) agents[idx].clear();
    fabric.clear();
    mem.reset();
    remote.clear();
    fbm_reset();
  endfunction

  function void leave_reset();
    in_reset = 1'b0;
    reset_release = now;
    last_progress = now;
    fabric.first_credit_cycle = 0;
    fabric.start_credits();
    remote.start(now);
  endfunction

  function void watchdog();
    longint unsigned last;
    last = fabric.last_activity > mem.last_activity ? fabric.last_activity : mem.last_activity;
    if (remote.last_activity > last) last = remote.last_activity;
    if (last > last_progress) last_progress = last;
    if (now > knobs.max_cycles) tb_fail($sformatf("watchdog: cycle bound %0d reached", knobs.max_cycles));
    if (!quiet() && now - last_progress > longint'(knobs.idle_limit + idle_exempt)) begin
      tb_fail($sformatf("watchdog: no progress for %0d cycles with requests outstanding",
                        knobs.idle_limit + idle_exempt));
    end
  endfunction

  // WAITS
  task automatic cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  task automatic wait_credits();
    while (in_reset || fabric.req_credits < int'(ReqCredits)) @(negedge vif.clk);
  endtask

  // Wait until nothing is outstanding and every port has been quiet for a while
  task automatic wait_quiet(int settle = 300);
    int calm = 0;
    while (calm < settle) begin
      @(negedge vif.clk);
      #2;
      if (quiet() && now - fabric.last_activity > 1 && now - mem.last_activity > 1) calm++;
      else calm = 0;
    end
  endtask

  task automatic wait_agent(int agent);
    while (agents[agent].busy()) @(negedge vif.clk);
  endtask

  // Every agent gives up its lines, then memory must hold every line's current value
  task automatic flush_and_check();
    int rounds = 0;
    remote.stop_agents = 1'b1;
    foreach (agents[idx]) begin
      agents[idx].mode = fb_agent::MODE_IDLE;
      agents[idx].ops_left = 0;
    end
    do begin
      foreach (agents[idx]) agents[idx].flush_some();
      @(negedge vif.clk);
      rounds++;
    end while (any_lines_held() && rounds < 200000);
    wait_quiet();
    if (remote.enabled && remote.reclaim() != 0) wait_quiet();
    if (remote.enabled) begin
      remote.finish_test();
      remote.report();
    end
    if (fbm_final() != 0) tb_fail({"final memory image: ", fbm_first_error()});
  endtask

  function bit any_lines_held();
    foreach (agents[idx]) begin
      if (agents[idx].state.num() != 0 || agents[idx].busy()) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void report();
    $display("STATS: requests %0d, flits out %0d, AXI reads %0d, AXI writes %0d", fabric.req_sent, fabric.flits_out,
             mem.reads_done, mem.writes_done);
    $display("STATS: snoops shared %0d unique %0d clean_invalid %0d shared_fwd %0d unique_fwd %0d unique_fwd_clean %0d clean_shared %0d",
             fabric.snoops[SNP_SHARED], fabric.snoops[SNP_UNIQUE], fabric.snoops[SNP_CLEAN_INVALID],
             fabric.snoops[SNP_SHARED_FWD], fabric.snoops[SNP_UNIQUE_FWD], fabric.snoops[SNP_UNIQUE_FWD_CLEAN],
             fabric.snoops[SNP_CLEAN_SHARED]);
    report_write_clean();
  endfunction

  function void report_write_clean();
    int unsigned sent = 0;
    int unsigned comps = 0;
    int unsigned dbids = 0;
    int unsigned cleared = 0;
    int unsigned crossed = 0;
    foreach (agents[idx]) begin
      sent += agents[idx].wclean_sent;
      comps += agents[idx].wclean_comps;
      dbids += agents[idx].wclean_dbids;
      cleared += agents[idx].wclean_clear;
      crossed += agents[idx].wclean_snoops;
    end
    $display("STATS: WriteClean sent %0d, RSP_COMP %0d, RSP_COMP_DBID %0d (byte enables clear %0d), snoops met %0d", sent,
             comps, dbids, cleared, crossed);
  endfunction
endclass
