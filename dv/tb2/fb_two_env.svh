typedef class fb_link_bridge;
typedef class fb_two_sys;

// AGENT OF ONE SOCKET
// Mixed traffic can keep the requests that a proxy forwards to the remote home (WriteUnique, CleanShared,
// CleanInvalid, Atomic) to lines of the agent's own slice, so that the other request types run on remote lines
// while the forwarded ones are tested apart.
class fb_two_agent extends fb_agent;
  int slice;
  bit forwarded_home_only = 1'b0;

  function new(int id, fb_fabric fabric, fb_knobs knobs, int slice);
    super.new(id, fabric, knobs);
    this.slice = slice;
  endfunction

  function void step();
    if (mode == MODE_MIXED && forwarded_home_only) step_mixed_home();
    else super.step();
  endfunction

  function void step_mixed_home();
    line_t line;
    int unsigned pick;
    line_data_t value;
    line_be_t be;
    if (ops_left == 0 || pending.num() >= max_outstanding) return;
    if (fb_rand::below(1000) >= rate_permille) return;
    pick = fb_rand::below(100);
    if (pick < 55) begin
      step_random_forced();
      return;
    end
    line = lines[fb_rand::below(lines.size())];
    if (line_txn.exists(line)) return;
    ops_left--;
    for (int idx = 0; idx < 8; idx++) value[idx*64+:64] = {16'(id), 16'hc0de, 32'(fb_rand::next())};
    be = {fb_rand::next(), fb_rand::next()};
    if (pick < 62) begin
      if (!state.exists(line)) void'(read_once(line));
    end else if (pick >= 78 && pick < 88) begin
      if (excl_in_flight()) return;
      if (excl_tried && !line_txn.exists(excl_line) && fb_rand::percent(60)) void'(store_excl(excl_line));
      else void'(read_excl(line));
    end else if (fb_two_sys::home_of(line) != slice) begin
      return;
    end else if (pick < 68) begin
      if (!state.exists(line)) void'(write_unique(line, fb_rand::percent(50), value, be));
    end else if (pick < 73) begin
      void'(clean_shared(line));
    end else if (pick < 78) begin
      void'(clean_invalid(line));
    end else if (knobs.mixed_atomics) begin
      void'(atomic(line, atomic_op_e'(fb_rand::below(7)), fb_rand::percent(50), 16 * fb_rand::below(4),
                   fb_rand::next(), fb_rand::next()));
    end
  endfunction
endclass

// FABRIC OF ONE SLICE
// Flits to the gateway agent leave for the link port of the other slice instead of an agent model.
class fb_two_fabric extends fb_fabric;
  int gateway;
  fb_link_bridge bridge;  // carries the flits to the link port of the other slice
  int unsigned gateway_snoops = 0;
  int unsigned gateway_rsps = 0;
  int unsigned gateway_dats = 0;

  function new(virtual fb_tb_if vif, fb_knobs knobs, int gateway);
    super.new(vif, knobs);
    this.gateway = gateway;
  endfunction

  function void sample();
    fb_snp_flit_t snp;
    fb_rsp_flit_t rsp;
    fb_dat_flit_t dat;

    // Input credits returned by the slice
    if (vif.req_credit) begin
      req_credits++;
      if (first_credit_cycle == 0) first_credit_cycle = now;
      if (req_credits > int'(ReqCredits)) tb_fail("slice returned more REQ credits than it has buffers");
    end
    if (vif.rsp_in_credit) begin
      rsp_credits++;
      if (rsp_credits > int'(RspInCredits)) tb_fail("slice returned more RSP credits than it has buffers");
    end
    if (vif.dat_in_credit) begin
      dat_credits++;
      if (dat_credits > int'(DatInCredits)) tb_fail("slice returned more DAT credits than it has buffers");
    end

    // Slice outputs
    if (vif.snp_valid) begin
      snp = vif.snp_flit;
      take_output(ChSnp);
      if (knobs.verbose != 0) $display("%0d SNP %s tgt %0d slot %0d line 0x%0h fwd %0d/%0d", now, snp.opcode.name(), snp.tgt,
                                     snp.slot, snp.line, snp.fwd_agent, snp.fwd_txn_id);
      check_agent(snp.tgt, "snoop");
      snp_to[snp.tgt]++;
      if (!(snp.opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE}) && int'(snp.slot) < int'(NumSlots)) begin
        snoops_unanswered[snp.slot]++;
      end
      if (int'(snp.tgt) == gateway) begin
        gateway_snoops++;
        snoops[snp.opcode]++;
        bridge.from_home_snp(snp);
      end else begin
        agents[snp.tgt].recv_snp(snp);
      end
    end
    if (vif.rsp_out_valid) begin
      rsp = vif.rsp_out_flit;
      take_output(ChRsp);
      rsp_out_count++;
      if (knobs.verbose != 0) $display("%0d RSPOUT %s tgt %0d txn %0d slot %0d state %s err %0d qos %0d", now,
                                     rsp.opcode.name(), rsp.tgt, rsp.txn_id, rsp.slot, rsp.state.name(), rsp.err, rsp.qos);
      check_agent(rsp.tgt, "response");
      if (int'(rsp.tgt) == gateway) begin
        gateway_rsps++;
        bridge.from_home_rsp(rsp);
      end else begin
        agents[rsp.tgt].recv_rsp(rsp);
      end
    end
    if (vif.dat_out_valid) begin
      dat = vif.dat_out_flit;
      take_output(ChDat);
      dat_out_flits++;
      if (knobs.verbose != 0) $display("%0d DATOUT %s tgt %0d txn %0d slot %0d idx %0d state %s err %0d be %0h", now,
                                     dat.opcode.name(), dat.tgt, dat.txn_id, dat.slot, dat.flit_idx, dat.state.name(),
                                     dat.err, dat.be);
      check_agent(dat.tgt, "data");
      if (int'(dat.tgt) == gateway) begin
        gateway_dats++;
        bridge.from_home_dat(dat);
      end else begin
        agents[dat.tgt].recv_dat(dat, 1'b0);
      end
    end

    // Owner-to-requester data, also from an owner of this socket to the proxy of the other
    while (forwards.size() != 0 && forwards[0].due <= now) begin
      dat = forwards[0].flit;
      void'(forwards.pop_front());
      if (knobs.verbose != 0) $display("%0d FWD src %0d tgt %0d txn %0d idx %0d state %s", now, dat.src, dat.tgt, dat.txn_id,
                                     dat.flit_idx, dat.state.name());
      check_agent(dat.tgt, "forwarded data");
      if (int'(dat.tgt) == gateway) begin
        gateway_dats++;
        bridge.from_home_dat(dat);
      end else begin
        agents[dat.tgt].recv_dat(dat, 1'b1);
      end
    end
  endfunction
endclass

// LINK OF ONE SLICE
// Drives the link inputs of the proxy slice with what the remote home sends to its gateway agent, and hands the
// proxy's link outputs to the fabric of the remote home as flits of that gateway agent.
class fb_link_bridge;
  localparam int ChReq = 0;
  localparam int ChRsp = 1;
  localparam int ChDat = 2;
  localparam int LsnpDepth = NumSlots;  // the remote home's tracker and back-invalidation entries

  virtual fb_link_if lif;
  fb_knobs knobs;
  string name;
  int link_id;  // link agent id of the proxy, the gateway id at the remote home
  fb_fabric home_fabric;
  int unsigned bp_pct = 0;  // cycles a ready link input flit is held back

  // Link inputs of the proxy
  fb_snp_flit_t snp_queue[$];
  fb_rsp_flit_t rsp_queue[$];
  fb_dat_flit_t dat_queue[$];
  int snp_credits = 0;
  int rsp_credits = 0;
  int dat_credits = 0;

  // Link outputs of the proxy
  int out_held[3];
  longint unsigned out_due[3][$];
  bit in_reset = 1'b1;

  // Statistics and checks
  int snoops_open = 0;  // snoops of the remote home to the gateway not yet answered on the link
  int snoops_open_max = 0;
  int unsigned lreq_of[16];
  int unsigned lsnp_count = 0;
  int unsigned lrsp_in_count = 0;
  int unsigned ldat_in_flits = 0;
  int unsigned lrsp_out_count = 0;
  int unsigned ldat_out_flits = 0;
  int unsigned forwards_out = 0;
  int unsigned retries_in = 0;
  longint unsigned last_activity = 0;
  longint unsigned first_lreq_cycle = 0;
  longint unsigned first_input_credit_cycle = 0;

  function new(string name, virtual fb_link_if lif, fb_knobs knobs, int link_id, fb_fabric home_fabric);
    this.name = name;
    this.lif = lif;
    this.knobs = knobs;
    this.link_id = link_id;
    this.home_fabric = home_fabric;
    bp_pct = knobs.in_bp_pct;
  endfunction

  function void clear();
    snp_queue.delete();
    rsp_queue.delete();
    dat_queue.delete();
    snp_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    snoops_open = 0;
    for (int ch = 0; ch < 3; ch++) begin
      out_held[ch] = 0;
      out_due[ch].delete();
    end
    first_lreq_cycle = 0;
    first_input_credit_cycle = 0;
  endfunction

  function bit idle();
    return snp_queue.size() == 0 && rsp_queue.size() == 0 && dat_queue.size() == 0;
  endfunction

  // With nothing in flight every credit of the link inputs is back with the sender
  function void check_credits_home();
    if (snp_credits != LsnpDepth || rsp_credits != int'(RspInCredits) || dat_credits != int'(DatInCredits)) begin
      tb_error($sformatf("%s: link input credits at rest are LSNP %0d, LRSP in %0d, LDAT in %0d, expected %0d, %0d, %0d",
                         name, snp_credits, rsp_credits, dat_credits, LsnpDepth, RspInCredits, DatInCredits));
    end
  endfunction

  // FROM THE REMOTE HOME
  function void from_home_snp(fb_snp_flit_t snp);
    snp_queue.push_back(snp);
    if (!(snp.opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE})) snoops_open++;
    if (snoops_open > snoops_open_max) snoops_open_max = snoops_open;
    if (snoops_open > LsnpDepth) begin
      tb_error($sformatf("%s: %0d snoops to the gateway open, more than the %0d of the LSNP queue", name, snoops_open,
                         LsnpDepth));
    end
    last_activity = now;
  endfunction

  function void from_home_rsp(fb_rsp_flit_t rsp);
    rsp_queue.push_back(rsp);
    if (rsp.opcode == RSP_RETRY_ACK) retries_in++;
    last_activity = now;
  endfunction

  function void from_home_dat(fb_dat_flit_t dat);
    dat_queue.push_back(dat);
    last_activity = now;
  endfunction

  // DRIVE
  function void drive_idle();
    lif.lsnp_valid = 1'b0;
    lif.lsnp_flit = '0;
    lif.lrsp_in_valid = 1'b0;
    lif.lrsp_in_flit = '0;
    lif.ldat_in_valid = 1'b0;
    lif.ldat_in_flit = '0;
    lif.lreq_credit = 1'b0;
    lif.lrsp_out_credit = 1'b0;
    lif.ldat_out_credit = 1'b0;
  endfunction

  // Output credits are handed one per cycle from the first cycle after the proxy's reset
  function void start_credits();
    for (int ch = 0; ch < 3; ch++) begin
      for (int idx = 0; idx < int'(knobs.out_credits); idx++) out_due[ch].push_back(now + 1 + longint'(idx));
    end
  endfunction

  function bit held_back();
    return bp_pct != 0 && fb_rand::percent(bp_pct);
  endfunction

  function bit credit_due(int ch);
    for (int idx = 0; idx < out_due[ch].size(); idx++) begin
      if (out_due[ch][idx] <= now) begin
        out_due[ch].delete(idx);
        out_held[ch]++;
        if (out_held[ch] > int'(OutCreditMax)) tb_fail($sformatf("%s: more than %0d link credits", name, OutCreditMax));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void step_drive(bit proxy_reset);
    drive_idle();
    if (proxy_reset) begin
      if (!in_reset) clear();
      in_reset = 1'b1;
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      start_credits();
    end

    if (snp_queue.size() != 0 && snp_credits > 0 && !held_back()) begin
      snp_credits--;
      lif.lsnp_valid = 1'b1;
      lif.lsnp_flit = snp_queue.pop_front();
      lsnp_count++;
      if (knobs.verbose != 0) $display("%0d %s LSNP %s slot %0d line 0x%0h fwd %0d/%0d", now, name,
                                     lif.lsnp_flit.opcode.name(), lif.lsnp_flit.slot, lif.lsnp_flit.line,
                                     lif.lsnp_flit.fwd_agent, lif.lsnp_flit.fwd_txn_id);
      last_activity = now;
    end
    if (rsp_queue.size() != 0 && rsp_credits > 0 && !held_back()) begin
      rsp_credits--;
      lif.lrsp_in_valid = 1'b1;
      lif.lrsp_in_flit = rsp_queue.pop_front();
      lrsp_in_count++;
      if (knobs.verbose != 0) $display("%0d %s LRSPIN %s txn %0d slot %0d state %s err %0d", now, name,
                                     lif.lrsp_in_flit.opcode.name(), lif.lrsp_in_flit.txn_id, lif.lrsp_in_flit.slot,
                                     lif.lrsp_in_flit.state.name(), lif.lrsp_in_flit.err);
      last_activity = now;
    end
    if (dat_queue.size() != 0 && dat_credits > 0 && !held_back()) begin
      dat_credits--;
      lif.ldat_in_valid = 1'b1;
      lif.ldat_in_flit = dat_queue.pop_front();
      ldat_in_flits++;
      if (knobs.verbose != 0) $display("%0d %s LDATIN %s src %0d txn %0d slot %0d idx %0d state %s", now, name,
                                     lif.ldat_in_flit.opcode.name(), lif.ldat_in_flit.src, lif.ldat_in_flit.txn_id,
                                     lif.ldat_in_flit.slot, lif.ldat_in_flit.flit_idx, lif.ldat_in_flit.state.name());
      last_activity = now;
    end
    lif.lreq_credit = credit_due(ChReq);
    lif.lrsp_out_credit = credit_due(ChRsp);
    lif.ldat_out_credit = credit_due(ChDat);
  endfunction

  // SAMPLE
  function void take_output(int ch);
    longint unsigned delay;
    out_held[ch]--;
    if (out_held[ch] < 0) tb_fail($sformatf("%s: link output channel %0d sent a flit without a credit", name, ch));
    delay = 1 + longint'(fb_rand::below(knobs.out_credit_delay + 1));
    if (knobs.out_bp_pct != 0 && fb_rand::percent(knobs.out_bp_pct)) delay += longint'(fb_rand::range(10, 60));
    out_due[ch].push_back(now + delay);
    last_activity = now;
  endfunction

  function void check_src(agent_t src, string what);
    if (int'(src) != link_id) tb_error($sformatf("%s: %s with src %0d, not the link agent id %0d", name, what, src, link_id));
  endfunction

  function void sample();
    fb_req_flit_t req;
    fb_rsp_flit_t rsp;
    fb_dat_flit_t dat;
    if (in_reset) return;

    if (lif.lsnp_credit) begin
      snp_credits++;
      if (first_input_credit_cycle == 0) first_input_credit_cycle = now;
      if (snp_credits > LsnpDepth) tb_fail($sformatf("%s: more than %0d LSNP credits returned", name, LsnpDepth));
    end
    if (lif.lrsp_in_credit) begin
      rsp_credits++;
      if (first_input_credit_cycle == 0) first_input_credit_cycle = now;
      if (rsp_credits > int'(RspInCredits)) tb_fail($sformatf("%s: more than %0d LRSP in credits", name, RspInCredits));
    end
    if (lif.ldat_in_credit) begin
      dat_credits++;
      if (first_input_credit_cycle == 0) first_input_credit_cycle = now;
      if (dat_credits > int'(DatInCredits)) tb_fail($sformatf("%s: more than %0d LDAT in credits", name, DatInCredits));
    end

    if (lif.lreq_valid) begin
      req = lif.lreq_flit;
      take_output(ChReq);
      check_src(req.src, "link request");
      lreq_of[req.opcode]++;
      if (first_lreq_cycle == 0) first_lreq_cycle = now;
      if (knobs.verbose != 0) $display("%0d %s LREQ %s txn %0d line 0x%0h qos %0d retry %0d", now, name, req.opcode.name(),
                                     req.txn_id, paddr_line(req.addr), req.qos, req.allow_retry);
      home_fabric.send_req(req);
    end
    if (lif.lrsp_out_valid) begin
      rsp = lif.lrsp_out_flit;
      take_output(ChRsp);
      check_src(rsp.src, "link response");
      lrsp_out_count++;
      if (rsp.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) snoops_open--;
      if (knobs.verbose != 0) $display("%0d %s LRSPOUT %s txn %0d slot %0d state %s fwd %s", now, name, rsp.opcode.name(),
                                     rsp.txn_id, rsp.slot, rsp.state.name(), rsp.fwd_state.name());
      home_fabric.send_rsp(rsp);
    end
    if (lif.ldat_out_valid) begin
      dat = lif.ldat_out_flit;
      take_output(ChDat);
      check_src(dat.src, "link data");
      ldat_out_flits++;
      if (dat.opcode == DAT_SNP_RESP_DATA && dat.flit_idx) snoops_open--;
      if (knobs.verbose != 0) $display("%0d %s LDATOUT %s tgt %0d txn %0d slot %0d idx %0d state %s be %0h", now, name,
                                     dat.opcode.name(), dat.tgt, dat.txn_id, dat.slot, dat.flit_idx, dat.state.name(),
                                     dat.be);
      // A forward goes to the requester of the other socket, everything else to its home
      if (dat.opcode == DAT_COMP_DATA) begin
        if (dat.flit_idx) forwards_out++;
        home_fabric.forward(dat);
      end else begin
        home_fabric.send_dat(dat);
      end
    end
  endfunction
endclass

// ONE SLICE WITH ITS AGENTS, FABRIC, MEMORY AND APB
// The system loop steps both slices in one process, so the base class's own loop is not used.
class fb_slice_env extends fb_env;
  int slice;
  fb_two_fabric tfabric;
  fb_two_agent two_agents[NumAgents];

  function new(int slice, virtual fb_tb_if vif, fb_knobs knobs, int gateway);
    super.new(vif, knobs);
    this.slice = slice;
    tfabric = new(vif, knobs, gateway);
    fabric = tfabric;
    foreach (agents[idx]) begin
      two_agents[idx] = new(idx, tfabric, knobs, slice);
      agents[idx] = two_agents[idx];
      tfabric.agents[idx] = two_agents[idx];
      // Stores of the two sockets never write the same value
      agents[idx].store_seq = longint'(slice) << 40;
    end
  endfunction

  // Returns 1 while the slice is in reset
  function bit cycle_drive();
    if (!vif.rst_n) begin
      if (!in_reset) enter_reset();
      fabric.drive_idle();
      mem.drive_idle();
      return 1'b1;
    end
    if (in_reset) leave_reset();
    tfabric.drive();
    mem.drive();
    return 1'b0;
  endfunction

  function void cycle_sample();
    tfabric.sample();
    mem.sample();
    foreach (two_agents[idx]) begin
      if (idx < int'(knobs.agents)) two_agents[idx].step();
    end
  endfunction

  function int unsigned busy_agents();
    int unsigned count = 0;
    foreach (agents[idx]) count += agents[idx].busy();
    return count;
  endfunction
endclass

// TWO SLICES BACK TO BACK
class fb_two_sys;
  // Registers
  localparam logic [ApbAddrW-1:0] RegCommit = 12'h030;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h034;
  localparam logic [ApbAddrW-1:0] RegCfgLink = 12'h0C0;
  localparam logic [ApbAddrW-1:0] RegLinkStatus = 12'h0C8;
  localparam logic [ApbAddrW-1:0] RegMapBase0 = 12'h200;
  localparam logic [ApbAddrW-1:0] RegMapSize0 = 12'h204;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h080;

  // Each slice is home of four 1 MiB units, and its map makes the other's units remote
  localparam longint unsigned UnitShift = 14;
  localparam longint unsigned HomeUnits = 4;
  localparam longint unsigned UnitA = 64'h100;
  localparam longint unsigned UnitB = 64'h200;

  virtual fb_tb_if vif[2];
  virtual fb_link_if lif[2];
  fb_knobs knobs;
  fb_slice_env env[2];
  fb_link_bridge bridge[2];  // link port of slice n, whose remote home is the other slice
  int gateway[2];  // gateway agent at each slice, the link agent id of the other
  int unsigned gw_reserve = 4;
  bit in_reset[2] = '{1'b1, 1'b1};
  longint unsigned last_progress = 0;
  longint unsigned ready_cycle[2] = '{0, 0};  // link_ready_o of each slice last rose

  function new(virtual fb_tb_if vif_a, virtual fb_tb_if vif_b, virtual fb_link_if lif_a, virtual fb_link_if lif_b,
               fb_knobs knobs);
    vif[0] = vif_a;
    vif[1] = vif_b;
    lif[0] = lif_a;
    lif[1] = lif_b;
    this.knobs = knobs;
    gateway[0] = int'(NumAgents) - 1;
    gateway[1] = int'(NumAgents) - 2;
    for (int slice = 0; slice < 2; slice++) env[slice] = new(slice, vif[slice], knobs, gateway[slice]);
    for (int slice = 0; slice < 2; slice++) begin
      bridge[slice] = new(slice == 0 ? "link A" : "link B", lif[slice], knobs, gateway[1-slice], env[1-slice].fabric);
      env[1-slice].tfabric.bridge = bridge[slice];
      two_gateway(slice, gateway[slice]);
      two_home(slice, longint'(home_unit(slice)), longint'(HomeUnits));
    end
    void'($value$plusargs("gw_reserve=%d", gw_reserve));
  endfunction

  static function longint unsigned home_unit(int home);
    return home == 0 ? UnitA : UnitB;
  endfunction

  static function int home_of(line_t line);
    longint unsigned unit = longint'(line) >> UnitShift;
    return unit >= UnitB && unit < UnitB + HomeUnits ? 1 : 0;
  endfunction

  static function line_t line_of(int home, int unsigned tag, int unsigned set);
    longint unsigned unit = home_unit(home) + longint'(tag / 8) % HomeUnits;
    return line_t'((unit << UnitShift) + (longint'(tag % 8) << SetW) + longint'(set % SfSets));
  endfunction

  // MAIN LOOP
  // Inputs change at the falling edge, outputs are read one time unit later
  task run();
    for (int slice = 0; slice < 2; slice++) begin
      env[slice].fabric.drive_idle();
      env[slice].mem.drive_idle();
      env[slice].apb.drive_idle();
      bridge[slice].drive_idle();
    end
    forever begin
      @(negedge vif[0].clk);
      now++;
      for (int slice = 0; slice < 2; slice++) begin
        two_select(slice);
        in_reset[slice] = env[slice].cycle_drive();
        if (lif[slice].ready_out && ready_cycle[slice] == 0) ready_cycle[slice] = now;
        if (in_reset[slice]) ready_cycle[slice] = 0;
      end
      for (int slice = 0; slice < 2; slice++) bridge[slice].step_drive(in_reset[slice]);
      #1;
      for (int slice = 0; slice < 2; slice++) begin
        if (in_reset[slice]) continue;
        two_select(slice);
        env[slice].cycle_sample();
      end
      for (int slice = 0; slice < 2; slice++) bridge[slice].sample();
      watchdog();
    end
  endtask

  function bit quiet();
    return env[0].quiet() && env[1].quiet() && bridge[0].idle() && bridge[1].idle();
  endfunction

  function longint unsigned last_activity();
    longint unsigned last = 0;
    for (int slice = 0; slice < 2; slice++) begin
      if (env[slice].fabric.last_activity > last) last = env[slice].fabric.last_activity;
      if (env[slice].mem.last_activity > last) last = env[slice].mem.last_activity;
      if (bridge[slice].last_activity > last) last = bridge[slice].last_activity;
    end
    return last;
  endfunction

  function void watchdog();
    longint unsigned last = last_activity();
    if (last > last_progress) last_progress = last;
    if (in_reset[0] || in_reset[1]) last_progress = now;
    if (now > knobs.max_cycles) begin
      dump();
      tb_fail($sformatf("watchdog: cycle bound %0d reached", knobs.max_cycles));
    end
    if (!quiet() && now - last_progress > longint'(knobs.idle_limit)) begin
      dump();
      tb_fail($sformatf("watchdog: no progress for %0d cycles with requests outstanding", knobs.idle_limit));
    end
  endfunction

  function void dump();
    for (int slice = 0; slice < 2; slice++) begin
      $display("STATE: slice %s: %0d agents busy, REQ queue %0d, REQ credits %0d; %s: LSNP queue %0d credits %0d, LRSP in queue %0d credits %0d, LDAT in queue %0d credits %0d, snoops open %0d",
               slice == 0 ? "A" : "B", env[slice].busy_agents(), env[slice].fabric.req_queue.size(),
               env[slice].fabric.req_credits, bridge[slice].name, bridge[slice].snp_queue.size(),
               bridge[slice].snp_credits, bridge[slice].rsp_queue.size(), bridge[slice].rsp_credits,
               bridge[slice].dat_queue.size(), bridge[slice].dat_credits, bridge[slice].snoops_open);
      foreach (env[slice].agents[idx]) begin
        foreach (env[slice].agents[idx].pending[txn]) begin
          $display("STATE: slice %s agent %0d txn %0d %s line 0x%0h retried %0d since %0d", slice == 0 ? "A" : "B", idx,
                   txn, env[slice].agents[idx].pending[txn].op.name(), env[slice].agents[idx].pending[txn].line,
                   env[slice].agents[idx].pending[txn].retried, env[slice].agents[idx].pending[txn].sent);
          break;
        end
      end
    end
  endfunction

  // WAITS
  task automatic cycles(int count);
    repeat (count) @(negedge vif[0].clk);
  endtask

  task automatic wait_credits();
    while (in_reset[0] || in_reset[1] || env[0].fabric.req_credits < int'(ReqCredits) ||
           env[1].fabric.req_credits < int'(ReqCredits)) begin
      @(negedge vif[0].clk);
    end
  endtask

  task automatic wait_quiet(int settle = 300);
    int calm = 0;
    while (calm < settle) begin
      @(negedge vif[0].clk);
      #2;
      if (quiet() && now - last_activity() > 1) calm++;
      else calm = 0;
    end
  endtask

  task automatic wait_agent(int slice, int agent);
    while (env[slice].agents[agent].busy()) @(negedge vif[0].clk);
  endtask

  // Every agent of both sockets gives up its lines, then each memory must hold the current value of its lines
  task automatic flush_and_check();
    int rounds = 0;
    bit held;
    for (int slice = 0; slice < 2; slice++) begin
      foreach (env[slice].agents[idx]) begin
        env[slice].agents[idx].mode = fb_agent::MODE_IDLE;
        env[slice].agents[idx].ops_left = 0;
      end
    end
    do begin
      for (int slice = 0; slice < 2; slice++) begin
        two_select(slice);
        foreach (env[slice].agents[idx]) env[slice].agents[idx].flush_some();
      end
      @(negedge vif[0].clk);
      rounds++;
      held = env[0].any_lines_held() || env[1].any_lines_held();
    end while (held && rounds < 200000);
    wait_quiet();
    if (fbm_final() != 0) tb_fail({"final memory images: ", fbm_first_error()});
    for (int slice = 0; slice < 2; slice++) bridge[slice].check_credits_home();
  endtask

  // CONFIGURATION
  task automatic reg_write(int slice, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] value);
    bit err;
    env[slice].apb.write(addr, value, err);
    if (err) tb_fail($sformatf("slice %s: APB write of 0x%08h to 0x%03h failed", slice == 0 ? "A" : "B", value, addr));
  endtask

  task automatic reg_read(int slice, logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] value);
    bit err;
    env[slice].apb.read(addr, value, err);
    if (err) tb_fail($sformatf("slice %s: APB read of 0x%03h failed", slice == 0 ? "A" : "B", addr));
  endtask

  function logic [ApbDataW-1:0] link_value(int slice, bit enable);
    return ApbDataW'(enable) | (ApbDataW'(gateway[1-slice]) << 8) | (ApbDataW'(gateway[slice]) << 16) |
        (ApbDataW'(gw_reserve) << 24);
  endfunction

  // Map range 0 holds the other slice's unit, the link agent id is the gateway id there, and the commit enables
  // the link, which locks these settings
  task automatic configure(int slice);
    logic [ApbDataW-1:0] status;
    int polls = 0;
    reg_write(slice, RegMapBase0, ApbDataW'(home_unit(1 - slice)));
    reg_write(slice, RegMapSize0, {1'b1, 31'(HomeUnits)});
    reg_write(slice, RegCfgLink, link_value(slice, 1'b1));
    reg_write(slice, RegCommit, 32'h1);
    do begin
      reg_read(slice, RegStatus, status);
      polls++;
    end while (status[1] && polls < 1000);
    if (status[1] || status[3]) begin
      tb_fail($sformatf("slice %s: link commit not accepted, STATUS 0x%08h", slice == 0 ? "A" : "B", status));
    end
    reg_read(slice, RegLinkStatus, status);
    if (!status[0]) tb_fail($sformatf("slice %s: LINK_STATUS 0x%08h not locked after the commit", slice == 0 ? "A" : "B",
                                      status));
  endtask

  task automatic configure_both();
    fork
      configure(0);
      configure(1);
    join
  endtask

  // RESULTS
  function void report();
    for (int slice = 0; slice < 2; slice++) begin
      $display("STATS: slice %s: requests %0d, AXI reads %0d, AXI writes %0d, snoops to the gateway %0d",
               slice == 0 ? "A" : "B", env[slice].fabric.req_sent, env[slice].mem.reads_done, env[slice].mem.writes_done,
               env[slice].tfabric.gateway_snoops);
      $display("STATS: %s: LREQ ReadShared %0d ReadUnique %0d Upgrade %0d ReadOnce %0d EvictClean %0d EvictDirty %0d WriteClean %0d WriteUnique %0d/%0d CleanShared %0d CleanInvalid %0d Atomic %0d, LSNP %0d (most open %0d), LRSP in %0d, retries %0d, forwards out %0d",
               bridge[slice].name, bridge[slice].lreq_of[REQ_READ_SHARED], bridge[slice].lreq_of[REQ_READ_UNIQUE],
               bridge[slice].lreq_of[REQ_UPGRADE], bridge[slice].lreq_of[REQ_READ_ONCE],
               bridge[slice].lreq_of[REQ_EVICT_CLEAN], bridge[slice].lreq_of[REQ_EVICT_DIRTY],
               bridge[slice].lreq_of[REQ_WRITE_CLEAN], bridge[slice].lreq_of[REQ_WRITE_UNIQUE_FULL],
               bridge[slice].lreq_of[REQ_WRITE_UNIQUE_PTL], bridge[slice].lreq_of[REQ_CLEAN_SHARED],
               bridge[slice].lreq_of[REQ_CLEAN_INVALID], bridge[slice].lreq_of[REQ_ATOMIC], bridge[slice].lsnp_count,
               bridge[slice].snoops_open_max, bridge[slice].lrsp_in_count, bridge[slice].retries_in,
               bridge[slice].forwards_out);
    end
    $display("STATS: remote grants %0d, stores %0d, local retries %0d, StoreExcl failures %0d, error responses %0d",
             two_count(4), two_count(6), two_count(2), two_count(3), two_count(1));
  endfunction
endclass
