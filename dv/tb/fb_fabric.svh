class fb_fabric;
  localparam int ChSnp = 0;
  localparam int ChRsp = 1;
  localparam int ChDat = 2;

  typedef struct {
    longint unsigned due;
    fb_dat_flit_t flit;
  } forward_t;

  virtual fb_tb_if vif;
  fb_knobs knobs;
  fb_agent agents[NumAgents];

  // INPUT CHANNELS OF THE SLICE
  fb_req_flit_t req_queue[$];
  fb_rsp_flit_t rsp_queue[$];
  fb_dat_flit_t dat_queue[$];
  int req_credits = 0;
  int rsp_credits = 0;
  int dat_credits = 0;

  // OUTPUT CHANNELS OF THE SLICE
  int out_held[3];  // credits the slice holds now
  longint unsigned out_due[3][$];  // credit returns scheduled
  bit hold_out_credits = 1'b0;  // tests withhold every return while set
  bit hold_channel[3] = '{1'b0, 1'b0, 1'b0};  // withhold the returns of one channel
  bit hold_req = 1'b0;  // REQ flits wait in the queue while set

  forward_t forwards[$];

  // Slow snoop answers wait here until their cycle
  typedef struct {
    longint unsigned due;
    fb_rsp_flit_t flit;
  } late_rsp_t;
  typedef struct {
    longint unsigned due;
    fb_dat_flit_t flit;
  } late_dat_t;
  late_rsp_t late_rsp[$];
  late_dat_t late_dat[$];

  // Flits sent with no credit, for the overrun test
  fb_req_flit_t overrun_req[$];
  fb_rsp_flit_t overrun_rsp[$];
  fb_dat_flit_t overrun_dat[$];
  bit overrun_together = 1'b0;  // the heads of the three overrun queues go out in one cycle

  // STATISTICS
  int unsigned snoops[16];
  int unsigned req_sent = 0;
  int unsigned flits_out = 0;
  int unsigned rsp_out_count = 0;
  int unsigned dat_out_flits = 0;
  int unsigned snp_to[NumAgents];
  longint unsigned last_activity = 0;
  longint unsigned last_req_cycle = 0;
  longint unsigned first_credit_cycle = 0;
  longint unsigned first_snp_cycle = 0;
  bit watch_snp = 1'b0;

  // Snoops of each slot not yet answered on RSP in or DAT in. A stash offer must find none of its slot open.
  int unsigned snoops_unanswered[NumSlots];
  int unsigned stash_offers_out = 0;

  function new(virtual fb_tb_if vif, fb_knobs knobs);
    this.vif = vif;
    this.knobs = knobs;
  endfunction

  function void clear();
    req_queue.delete();
    rsp_queue.delete();
    dat_queue.delete();
    forwards.delete();
    late_rsp.delete();
    late_dat.delete();
    overrun_req.delete();
    overrun_rsp.delete();
    overrun_dat.delete();
    req_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    for (int ch = 0; ch < 3; ch++) begin
      out_held[ch] = 0;
      out_due[ch].delete();
    end
    foreach (snoops_unanswered[slot]) snoops_unanswered[slot] = 0;
  endfunction

  function void snoop_answered(slot_t slot);
    if (int'(slot) < int'(NumSlots) && snoops_unanswered[slot] != 0) snoops_unanswered[slot]--;
  endfunction

  // Credits are handed to the slice one per cycle after reset
  function void start_credits();
    for (int ch = 0; ch < 3; ch++) begin
      for (int idx = 0; idx < int'(knobs.out_credits); idx++) out_due[ch].push_back(now + 1 + longint'(idx));
    end
  endfunction

  function void send_req(fb_req_flit_t flit);
    req_queue.push_back(flit);
  endfunction

  function void send_rsp(fb_rsp_flit_t flit);
    rsp_queue.push_back(flit);
  endfunction

  function void send_dat(fb_dat_flit_t flit);
    dat_queue.push_back(flit);
  endfunction

  function void send_rsp_late(fb_rsp_flit_t flit, longint unsigned due);
    late_rsp.push_back('{due: due, flit: flit});
  endfunction

  function void send_dat_late(fb_dat_flit_t flit, longint unsigned due);
    late_dat.push_back('{due: due, flit: flit});
  endfunction

  function void release_late();
    for (int idx = 0; idx < late_rsp.size(); idx++) begin
      if (late_rsp[idx].due <= now) begin
        rsp_queue.push_back(late_rsp[idx].flit);
        late_rsp.delete(idx);
        idx--;
      end
    end
    for (int idx = 0; idx < late_dat.size(); idx++) begin
      if (late_dat[idx].due <= now) begin
        dat_queue.push_back(late_dat[idx].flit);
        late_dat.delete(idx);
        idx--;
      end
    end
  endfunction

  function int unsigned messages_out();
    return snoops.sum() + rsp_out_count + dat_out_flits / 2;
  endfunction

  function void forward(fb_dat_flit_t flit);
    forward_t entry;
    entry.due = now + 1 + longint'(fb_rand::below(knobs.fwd_delay + 1));
    if (forwards.size() != 0 && forwards[$].due > entry.due) entry.due = forwards[$].due;
    entry.flit = flit;
    forwards.push_back(entry);
  endfunction

  function void env_snoop_seen(fb_snp_flit_t snp);
    snoops[snp.opcode]++;
  endfunction

  function bit idle();
    return req_queue.size() == 0 && rsp_queue.size() == 0 && dat_queue.size() == 0 && forwards.size() == 0 &&
        late_rsp.size() == 0 && late_dat.size() == 0;
  endfunction

  // DRIVE
  function void drive_idle();
    vif.req_valid = 1'b0;
    vif.rsp_in_valid = 1'b0;
    vif.dat_in_valid = 1'b0;
    vif.snp_credit = 1'b0;
    vif.rsp_out_credit = 1'b0;
    vif.dat_out_credit = 1'b0;
  endfunction

  function bit held_back();
    return knobs.in_bp_pct != 0 && fb_rand::percent(knobs.in_bp_pct);
  endfunction

  function bit credit_due(int ch);
    if (hold_out_credits || hold_channel[ch]) return 1'b0;
    for (int idx = 0; idx < out_due[ch].size(); idx++) begin
      if (out_due[ch][idx] <= now) begin
        out_due[ch].delete(idx);
        out_held[ch]++;
        if (out_held[ch] > int'(OutCreditMax)) tb_fail($sformatf("fabric handed more than %0d credits", OutCreditMax));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void drive();
    fb_req_flit_t req;
    drive_idle();
    release_late();

    // A flit with no credit goes out alone in its cycle and is never handed to the model
    if (overrun_together && (overrun_req.size() != 0 || overrun_rsp.size() != 0 || overrun_dat.size() != 0)) begin
      if (overrun_req.size() != 0) begin
        vif.req_valid = 1'b1;
        vif.req_flit = overrun_req.pop_front();
      end
      if (overrun_rsp.size() != 0) begin
        vif.rsp_in_valid = 1'b1;
        vif.rsp_in_flit = overrun_rsp.pop_front();
      end
      if (overrun_dat.size() != 0) begin
        vif.dat_in_valid = 1'b1;
        vif.dat_in_flit = overrun_dat.pop_front();
      end
      last_activity = now;
      return;
    end
    if (overrun_req.size() != 0 || overrun_rsp.size() != 0 || overrun_dat.size() != 0) begin
      if (overrun_req.size() != 0) begin
        vif.req_valid = 1'b1;
        vif.req_flit = overrun_req.pop_front();
      end else if (overrun_rsp.size() != 0) begin
        vif.rsp_in_valid = 1'b1;
        vif.rsp_in_flit = overrun_rsp.pop_front();
      end else begin
        vif.dat_in_valid = 1'b1;
        vif.dat_in_flit = overrun_dat.pop_front();
      end
      last_activity = now;
      return;
    end

    if (req_queue.size() != 0 && req_credits > 0 && !hold_req && !held_back()) begin
      req = req_queue.pop_front();
      req_credits--;
      vif.req_valid = 1'b1;
      vif.req_flit = req;
      model_check(fbm_req(int'(req.src), int'(req.opcode), longint'(paddr_line(req.addr)), int'(req.txn_id),
                          int'(req.qos), int'(req.allow_retry), int'(req.atomic_op), int'(req.atomic_dword),
                          int'(req.addr[LineOffW-1:0]), int'(req.stash), int'(req.stash_tgt)));
      req_sent++;
      last_req_cycle = now;
      if (knobs.verbose != 0) $display("%0d REQ %s src %0d txn %0d line 0x%0h qos %0d retry %0d stash %0d/%0d", now,
                                     req.opcode.name(), req.src, req.txn_id, paddr_line(req.addr), req.qos,
                                     req.allow_retry, req.stash, req.stash_tgt);
      last_activity = now;
    end
    if (rsp_queue.size() != 0 && rsp_credits > 0 && !held_back()) begin
      rsp_credits--;
      vif.rsp_in_valid = 1'b1;
      vif.rsp_in_flit = rsp_queue.pop_front();
      if (vif.rsp_in_flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) snoop_answered(vif.rsp_in_flit.slot);
      if (knobs.verbose != 0) $display("%0d RSPIN %s src %0d slot %0d state %s fwd %s", now, vif.rsp_in_flit.opcode.name(),
                                     vif.rsp_in_flit.src, vif.rsp_in_flit.slot, vif.rsp_in_flit.state.name(),
                                     vif.rsp_in_flit.fwd_state.name());
      last_activity = now;
    end
    if (dat_queue.size() != 0 && dat_credits > 0 && !held_back()) begin
      dat_credits--;
      vif.dat_in_valid = 1'b1;
      vif.dat_in_flit = dat_queue.pop_front();
      if (vif.dat_in_flit.opcode == DAT_SNP_RESP_DATA && vif.dat_in_flit.flit_idx) snoop_answered(vif.dat_in_flit.slot);
      if (knobs.verbose != 0) $display("%0d DATIN %s src %0d slot %0d idx %0d state %s fwd %s be %0h", now,
                                     vif.dat_in_flit.opcode.name(), vif.dat_in_flit.src, vif.dat_in_flit.slot,
                                     vif.dat_in_flit.flit_idx, vif.dat_in_flit.state.name(),
                                     vif.dat_in_flit.fwd_state.name(), vif.dat_in_flit.be);
      last_activity = now;
    end
    vif.snp_credit = credit_due(ChSnp);
    vif.rsp_out_credit = credit_due(ChRsp);
    vif.dat_out_credit = credit_due(ChDat);
  endfunction

  // SAMPLE
  function void take_output(int ch);
    longint unsigned delay;
    out_held[ch]--;
    if (out_held[ch] < 0) tb_fail($sformatf("slice sent a flit on output channel %0d without a credit", ch));
    delay = 1 + longint'(fb_rand::below(knobs.out_credit_delay + 1));
    if (knobs.out_bp_pct != 0 && fb_rand::percent(knobs.out_bp_pct)) delay += longint'(fb_rand::range(10, 60));
    out_due[ch].push_back(now + delay);
    flits_out++;
    last_activity = now;
  endfunction

  function void check_agent(agent_t agent, string what);
    if (int'(agent) >= int'(knobs.agents)) tb_fail($sformatf("%s to agent %0d, which is not in the test", what, agent));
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

    // Slice outputs, sunk by the agents at once
    if (vif.snp_valid) begin
      snp = vif.snp_flit;
      take_output(ChSnp);
      if (watch_snp && first_snp_cycle == 0) first_snp_cycle = now;
      if (knobs.verbose != 0) $display("%0d SNP %s tgt %0d slot %0d line 0x%0h fwd %0d/%0d", now, snp.opcode.name(), snp.tgt,
                                     snp.slot, snp.line, snp.fwd_agent, snp.fwd_txn_id);
      check_agent(snp.tgt, "snoop");
      snp_to[snp.tgt]++;
      if (snp.opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE}) begin
        stash_offers_out++;
        if (int'(snp.slot) < int'(NumSlots) && snoops_unanswered[snp.slot] != 0) begin
          tb_fail($sformatf("stash offer of slot %0d to agent %0d line 0x%0h left with %0d snoop answers of the slot still out",
                            snp.slot, snp.tgt, snp.line, snoops_unanswered[snp.slot]));
        end
      end else if (int'(snp.slot) < int'(NumSlots)) begin
        snoops_unanswered[snp.slot]++;
      end
      agents[snp.tgt].recv_snp(snp);
    end
    if (vif.rsp_out_valid) begin
      rsp = vif.rsp_out_flit;
      take_output(ChRsp);
      rsp_out_count++;
      if (knobs.verbose != 0) $display("%0d RSPOUT %s tgt %0d txn %0d slot %0d state %s err %0d qos %0d", now,
                                     rsp.opcode.name(), rsp.tgt, rsp.txn_id, rsp.slot, rsp.state.name(), rsp.err, rsp.qos);
      check_agent(rsp.tgt, "response");
      agents[rsp.tgt].recv_rsp(rsp);
    end
    if (vif.dat_out_valid) begin
      dat = vif.dat_out_flit;
      take_output(ChDat);
      dat_out_flits++;
      if (knobs.verbose != 0) $display("%0d DATOUT %s tgt %0d txn %0d slot %0d idx %0d state %s err %0d be %0h data %0h", now,
                                     dat.opcode.name(), dat.tgt, dat.txn_id, dat.slot, dat.flit_idx, dat.state.name(), dat.err,
                                     dat.be, dat.data[127:0]);
      check_agent(dat.tgt, "data");
      agents[dat.tgt].recv_dat(dat, 1'b0);
    end

    // Owner-to-requester data of direct transfer
    while (forwards.size() != 0 && forwards[0].due <= now) begin
      dat = forwards[0].flit;
      void'(forwards.pop_front());
      if (knobs.verbose != 0) $display("%0d FWD src %0d tgt %0d txn %0d idx %0d state %s", now, dat.src, dat.tgt, dat.txn_id,
                                     dat.flit_idx, dat.state.name());
      check_agent(dat.tgt, "forwarded data");
      agents[dat.tgt].recv_dat(dat, 1'b1);
    end
  endfunction
endclass
