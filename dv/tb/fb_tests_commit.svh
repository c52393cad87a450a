class fb_tests_commit extends fb_tests_reserve;
  localparam int unsigned StReservePending = 7;
  localparam int unsigned StRejectBusy = 8;
  localparam int unsigned StRejectReserve = 10;
  localparam logic [ApbDataW-1:0] IrqCommitDone = 32'h2;
  localparam logic [ApbDataW-1:0] IrqCommitRejected = 32'h4;

  // BOUNDS OF THE CHECKS
  localparam int unsigned StatusLag = 20;  // cycles STATUS may trail the backing of a raise
  localparam int unsigned CommitWindow = 8;  // cycles after a commit write in which no retry is judged
  localparam int unsigned DecisionSlack = 40;  // cycles a grant or admission may trail the retry it explains
  localparam int unsigned ReleaseSlack = 32;  // quiet cycles on its line before a closed transaction frees
  localparam int unsigned WriteWait = 2000;  // cycles a memory write owed by a line is awaited on AW
  localparam int unsigned HistoryDepth = 4096;
  localparam int unsigned PollInterval = 50;
  localparam int unsigned FreezeMax = 600;
  localparam int unsigned MinReserve = 2;  // a class without entries of its own may starve
  localparam int unsigned WriteTag = 32'h600;

  // Transaction phases seen at the ports
  localparam int PhaseOpen = 0;
  localparam int PhaseRetried = 1;
  localparam int PhaseClosed = 2;  // answered at the ports, entry possibly not yet free

  typedef struct {
    int agent;
    int txn;
    int qos;
    req_op_e op;
    line_t line;
    bit gateway;
    bit remote;
    int phase;
    longint unsigned sent;  // REQ flit of the current send
    bit dbid;
    bit data_in;
    bit ack_due;
    bit ack_in;
    line_be_t be_in;
    longint unsigned quiet_from;
  } track_t;

  // Port tracker
  track_t tracked[int];
  int key_serial[int];
  int next_serial = 0;
  int grants_unused[NumAgents][NumClasses];
  line_t read_lines[int][$];  // AR lines by ID
  int reads_open[line_t];
  line_t write_lines[$];  // AW lines in order, popped by WLAST
  int writes_ahead = 0;
  int writes_open[line_t];
  int writes_owed[line_t];
  longint unsigned owed_since[line_t];
  int unsigned owed_dropped = 0;
  longint unsigned owed_longest = 0;
  line_t snoop_line[int];
  int snoops_open[line_t];

  // Counts of every cycle
  int open_count[NumClasses];  // non-gateway transactions that may hold an entry, with unused grants
  int held_count[NumClasses];  // non-gateway transactions that surely hold an entry
  int held_gateway = 0;
  int history[HistoryDepth][NumClasses];
  longint unsigned history_from = 0;

  // Configuration as committed
  bit link_on = 1'b0;
  int unsigned active[NumClasses];
  bit raised[NumClasses];  // raised by the last accepted commit
  int unsigned backed[NumClasses];  // reservation known to be backed
  longint unsigned backed_since[NumClasses];
  longint unsigned commit_writes[$];
  bit raise_open = 1'b0;  // an accepted raise not yet shown complete
  longint unsigned raise_cycle = 0;
  int raise_waits_for[$];  // serials open at the raise
  longint unsigned raise_closed = 0;  // all of them freed

  // Proof that a raise lacks entries, kept over an APB transfer
  bit proof_all = 1'b0;
  int proof_class = -1;
  int proof_avail = 0;

  // Judged retries
  typedef struct {
    int agent;
    int txn;
    int qos;
    longint unsigned sent;
    longint unsigned retried;
    string gateway;  // gateway requests of the class waiting at the retry
  } retry_t;
  retry_t retry_queue[$];
  int unsigned judged = 0;
  int unsigned skipped_commit = 0;
  int unsigned skipped_backing = 0;
  int unsigned skipped_old = 0;
  int closest = 1000;  // fewest entries open past the reservation at a judged retry

  // Stimulus
  bit frozen = 1'b0;
  bit squeezing = 1'b0;  // the gateway holds the data of its writes
  bit writers_run = 1'b0;
  int unsigned writes_sent = 0;
  int unsigned commits_accepted = 0;
  int unsigned commits_rejected = 0;
  int unsigned proofs_at_commit = 0;
  int unsigned proofs_at_status = 0;
  int unsigned oversized_sent = 0;
  int unsigned raises_done = 0;
  longint unsigned thawed = 0;  // cycles with held data released
  longint unsigned retry_thawed[int];
  longint unsigned retry_seen[int];
  longint unsigned thawed_wait_max = 0;
  longint unsigned grant_thawed[NumAgents][NumClasses];
  longint unsigned raise_longest = 0;
  line_t local_lines[$];
  line_t remote_lines[$];
  int unsigned base[NumClasses];

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_commit(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    watch_responses();
    case (name)
      "top_commit_reserve_random", "top_commit_reserve_random_link": commit_random();
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  // PORT TRACKER
  function bit is_gateway(int agent);
    return link_on && agent == gateway_id;
  endfunction

  function bit needs_ack(req_op_e op);
    return op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_EXCL, REQ_UPGRADE, REQ_STORE_EXCL};
  endfunction

  function int find(int agent, int txn);
    int key = agent * 256 + txn;
    if (!key_serial.exists(key) || !tracked.exists(key_serial[key])) return -1;
    return key_serial[key];
  endfunction

  function void close_track(int serial);
    if (tracked[serial].phase == PhaseClosed) return;
    tracked[serial].phase = PhaseClosed;
    tracked[serial].quiet_from = now;
  endfunction

  function void owe_write(line_t line);
    if (fbm_link_remote(longint'(line)) != 0) return;
    if (!writes_owed.exists(line) || writes_owed[line] == 0) owed_since[line] = now;
    writes_owed[line] = writes_owed.exists(line) ? writes_owed[line] + 1 : 1;
  endfunction

  function bit line_busy(line_t line, bit remote);
    if (reads_open.exists(line) && reads_open[line] != 0) return 1'b1;
    if (writes_open.exists(line) && writes_open[line] != 0) return 1'b1;
    if (writes_owed.exists(line) && writes_owed[line] != 0) return 1'b1;
    if (snoops_open.exists(line) && snoops_open[line] != 0) return 1'b1;
    if (remote) begin
      if (env.remote.link_open.exists(line)) return 1'b1;
      if (env.remote.queues.exists(line) && env.remote.queues[line].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void take_request();
    fb_req_flit_t req = vif.req_flit;
    int agent = int'(req.src);
    int key = agent * 256 + int'(req.txn_id);
    int serial;
    if (req.allow_retry) begin
      serial = find(agent, int'(req.txn_id));
      if (serial >= 0 && tracked[serial].phase != PhaseClosed) begin
        tb_fail($sformatf("agent %0d txn %0d sent anew while the port tracker holds it open since cycle %0d", agent,
                          req.txn_id, tracked[serial].sent));
      end
      serial = next_serial++;
      tracked[serial] = '{agent: agent, txn: int'(req.txn_id), qos: int'(req.qos), op: req.opcode,
                          line: paddr_line(req.addr), gateway: is_gateway(agent),
                          remote: fbm_link_remote(longint'(paddr_line(req.addr))) != 0, phase: PhaseOpen, sent: now,
                          dbid: 1'b0, data_in: 1'b0, ack_due: 1'b0, ack_in: 1'b0, be_in: '0, quiet_from: 0};
      key_serial[key] = serial;
      return;
    end
    serial = find(agent, int'(req.txn_id));
    if (serial < 0 || tracked[serial].phase != PhaseRetried) begin
      tb_fail($sformatf("agent %0d txn %0d resent without a retry seen at the ports", agent, req.txn_id));
      return;
    end
    tracked[serial].phase = PhaseOpen;
    tracked[serial].sent = now;
    if (grants_unused[agent][req.qos] > 0) grants_unused[agent][req.qos]--;
  endfunction

  function void take_response();
    fb_rsp_flit_t rsp = vif.rsp_out_flit;
    int serial;
    if (rsp.opcode == RSP_CREDIT_GRANT) begin
      grants_unused[rsp.tgt][rsp.qos]++;
      grant_thawed[rsp.tgt][rsp.qos] = thawed;
      return;
    end
    serial = find(int'(rsp.tgt), int'(rsp.txn_id));
    if (serial < 0 || tracked[serial].phase == PhaseClosed) return;
    if (rsp.err) begin
      if (tracked[serial].dbid || tracked[serial].ack_due) close_track(serial);
      else tracked.delete(serial);
      return;
    end
    case (rsp.opcode)
      RSP_RETRY_ACK: begin
        tracked[serial].phase = PhaseRetried;
        if (!tracked[serial].gateway) begin
          retry_queue.push_back('{agent: tracked[serial].agent, txn: tracked[serial].txn, qos: tracked[serial].qos,
                                  sent: tracked[serial].sent, retried: now,
                                  gateway: gateway_waits(tracked[serial].qos)});
        end
      end
      RSP_COMP_DBID: tracked[serial].dbid = 1'b1;
      RSP_COMP: begin
        if (tracked[serial].op inside {REQ_UPGRADE, REQ_STORE_EXCL}) tracked[serial].ack_due = 1'b1;
        else close_track(serial);
      end
      RSP_EXCL_FAIL: close_track(serial);
      default: ;
    endcase
  endfunction

  function void take_home_data();
    fb_dat_flit_t dat = vif.dat_out_flit;
    int serial = find(int'(dat.tgt), int'(dat.txn_id));
    if (serial < 0 || tracked[serial].phase == PhaseClosed) return;
    if (dat.opcode == DAT_COMP_DATA) begin
      if (needs_ack(tracked[serial].op)) tracked[serial].ack_due = 1'b1;
      else if (dat.flit_idx == 1'b1) close_track(serial);
    end else if (dat.opcode == DAT_ATOMIC_RESULT && dat.flit_idx == 1'b1) begin
      close_track(serial);
    end
  endfunction

  function void take_snoop();
    fb_snp_flit_t snp = vif.snp_flit;
    int key = int'(snp.tgt) * int'(NumSlots) + int'(snp.slot);
    if (snp.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN}) begin
      int serial = find(int'(snp.fwd_agent), int'(snp.fwd_txn_id));
      if (serial >= 0 && needs_ack(tracked[serial].op)) tracked[serial].ack_due = 1'b1;
    end
    if (snoop_line.exists(key)) snoops_open[snoop_line[key]]--;
    snoop_line[key] = snp.line;
    snoops_open[snp.line] = snoops_open.exists(snp.line) ? snoops_open[snp.line] + 1 : 1;
  endfunction

  function void snoop_answered(int agent, int slot);
    int key = agent * int'(NumSlots) + slot;
    if (!snoop_line.exists(key)) return;
    snoops_open[snoop_line[key]]--;
    snoop_line.delete(key);
  endfunction

  function void take_agent_response();
    fb_rsp_flit_t rsp = vif.rsp_in_flit;
    int serial;
    if (rsp.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) begin
      snoop_answered(int'(rsp.src), int'(rsp.slot));
      return;
    end
    if (rsp.opcode != RSP_COMP_ACK) return;
    serial = find(int'(rsp.src), int'(rsp.txn_id));
    if (serial < 0 || tracked[serial].phase == PhaseClosed) return;
    tracked[serial].ack_in = 1'b1;
    close_track(serial);
  endfunction

  function void take_agent_data();
    fb_dat_flit_t dat = vif.dat_in_flit;
    int serial;
    if (dat.opcode == DAT_SNP_RESP_DATA) begin
      if (dat.flit_idx == 1'b1 && snoop_line.exists(int'(dat.src) * int'(NumSlots) + int'(dat.slot))) begin
        owe_write(snoop_line[int'(dat.src) * int'(NumSlots) + int'(dat.slot)]);
        snoop_answered(int'(dat.src), int'(dat.slot));
      end
      return;
    end
    if (!(dat.opcode inside {DAT_WRITE_DATA, DAT_EVICT_DATA, DAT_ATOMIC_DATA})) return;
    serial = find(int'(dat.src), int'(dat.txn_id));
    if (serial < 0 || tracked[serial].phase == PhaseClosed) return;
    tracked[serial].data_in = 1'b1;
    tracked[serial].be_in[dat.flit_idx*BeW+:BeW] = dat.be;
    if (dat.flit_idx != 1'b1) return;
    if (tracked[serial].be_in != '0) owe_write(tracked[serial].line);
    if (dat.opcode != DAT_ATOMIC_DATA) close_track(serial);
  endfunction

  function void take_memory();
    line_t line;
    if (vif.arvalid && vif.arready) begin
      line = paddr_line(vif.araddr);
      read_lines[int'(vif.arid)].push_back(line);
      reads_open[line] = reads_open.exists(line) ? reads_open[line] + 1 : 1;
    end
    if (vif.rvalid && vif.rready && vif.rlast && read_lines.exists(int'(vif.rid)) &&
        read_lines[int'(vif.rid)].size() != 0) begin
      line = read_lines[int'(vif.rid)].pop_front();
      reads_open[line]--;
    end
    if (vif.awvalid && vif.awready) begin
      line = paddr_line(vif.awaddr);
      if (writes_owed.exists(line) && writes_owed[line] != 0) begin
        if (now - owed_since[line] > owed_longest) owed_longest = now - owed_since[line];
        writes_owed[line]--;
        owed_since[line] = now;
      end
      if (writes_ahead != 0) begin
        writes_ahead--;
      end else begin
        write_lines.push_back(line);
        writes_open[line] = writes_open.exists(line) ? writes_open[line] + 1 : 1;
      end
    end
    if (vif.wvalid && vif.wready && vif.wlast) begin
      if (write_lines.size() == 0) writes_ahead++;
      else writes_open[write_lines.pop_front()]--;
    end
  endfunction

  // Closed transactions free once their line has been quiet for ReleaseSlack cycles
  function void settle();
    int gone[$];
    line_t stale[$];
    foreach (writes_owed[line]) begin
      if (writes_owed[line] != 0 && now - owed_since[line] > WriteWait) stale.push_back(line);
    end
    foreach (stale[idx]) begin
      owed_dropped += writes_owed[stale[idx]];
      writes_owed[stale[idx]] = 0;
    end
    foreach (tracked[serial]) begin
      if (tracked[serial].phase != PhaseClosed) continue;
      if (line_busy(tracked[serial].line, tracked[serial].remote)) tracked[serial].quiet_from = now;
      else if (now - tracked[serial].quiet_from >= ReleaseSlack) gone.push_back(serial);
    end
    foreach (gone[idx]) tracked.delete(gone[idx]);
  endfunction

  function void count();
    foreach (open_count[qos]) begin
      open_count[qos] = 0;
      held_count[qos] = 0;
    end
    held_gateway = 0;
    foreach (tracked[serial]) begin
      bit held;
      if (tracked[serial].phase == PhaseRetried) continue;
      held = tracked[serial].phase == PhaseOpen &&
             ((tracked[serial].dbid && !tracked[serial].data_in) ||
              (tracked[serial].ack_due && !tracked[serial].ack_in && needs_ack(tracked[serial].op)));
      if (tracked[serial].gateway) begin
        if (held) held_gateway++;
        continue;
      end
      open_count[tracked[serial].qos]++;
      if (held) held_count[tracked[serial].qos]++;
    end
    for (int agent = 0; agent < int'(NumAgents); agent++) begin
      if (is_gateway(agent)) continue;
      foreach (open_count[qos]) open_count[qos] += grants_unused[agent][qos];
    end
    foreach (open_count[qos]) history[now % HistoryDepth][qos] = open_count[qos];
  endfunction

  // Most entries that could back the reservation of a class, from the entries that others surely hold
  function int avail_upper(int qos);
    int avail = int'(TrkEntries);
    if (link_on) avail -= int'(LinkSnoopEntries) + (held_gateway > gw_reserve ? held_gateway : gw_reserve);
    foreach (held_count[other]) if (other != qos) avail -= held_count[other];
    return avail;
  endfunction

  function void prove();
    bit proven = 1'b0;
    foreach (raised[qos]) begin
      int avail;
      if (!raised[qos]) continue;
      avail = avail_upper(qos);
      if (avail < int'(active[qos])) begin
        proven = 1'b1;
        proof_class = qos;
        proof_avail = avail;
      end
    end
    proof_all &= proven;
  endfunction

  // CHECK OF RETRIES
  // A class backed at its reservation must admit a non-gateway request while fewer of its transactions are open
  function bit near_commit(longint unsigned first, longint unsigned last);
    foreach (commit_writes[idx]) begin
      if (commit_writes[idx] <= last && commit_writes[idx] + CommitWindow >= first) return 1'b1;
    end
    return 1'b0;
  endfunction

  function string gateway_waits(int qos);
    int waiting = 0;
    longint unsigned oldest = 0;
    if (!link_on) return "link disabled";
    foreach (tracked[serial]) begin
      if (!tracked[serial].gateway || tracked[serial].qos != qos || tracked[serial].phase != PhaseRetried) continue;
      if (waiting == 0 || tracked[serial].sent < oldest) oldest = tracked[serial].sent;
      waiting++;
    end
    if (waiting == 0) return $sformatf("no gateway request of class %0d waits for a grant", qos);
    return $sformatf("%0d gateway requests of class %0d wait for a grant, the oldest sent at cycle %0d", waiting, qos,
                     oldest);
  endfunction

  function void judge_retries();
    while (retry_queue.size() != 0 && retry_queue[0].retried + DecisionSlack <= now) begin
      retry_t item = retry_queue.pop_front();
      longint unsigned last = item.retried + DecisionSlack;
      int most = 0;
      if (item.sent < history_from || now - item.sent >= HistoryDepth - 1) begin
        skipped_old++;
        continue;
      end
      if (near_commit(item.sent, last)) begin
        skipped_commit++;
        continue;
      end
      if (backed_since[item.qos] > item.sent) begin
        skipped_backing++;
        continue;
      end
      for (longint unsigned cycle = item.sent; cycle <= last; cycle++) begin
        if (history[cycle % HistoryDepth][item.qos] > most) most = history[cycle % HistoryDepth][item.qos];
      end
      judged++;
      if (most - int'(backed[item.qos]) < closest) closest = most - int'(backed[item.qos]);
      if (most < int'(backed[item.qos])) begin
        tb_fail($sformatf("agent %0d txn %0d class %0d: REQ flit at cycle %0d retried at cycle %0d, while class %0d held at most %0d of its %0d reserved entries (backed since cycle %0d) up to cycle %0d, at the retry %s",
                          item.agent, item.txn, item.qos, item.sent, item.retried, item.qos, most, backed[item.qos],
                          backed_since[item.qos], last, item.gateway));
      end
    end
  endfunction

  // RAISE COMPLETION BOUND
  function void follow_raise();
    if (!raise_open || raise_closed != 0) return;
    foreach (raise_waits_for[idx]) if (tracked.exists(raise_waits_for[idx])) return;
    raise_closed = now;
  endfunction

  task automatic watch_ports();
    history_from = now + 1;
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.req_valid) take_request();
        if (vif.rsp_out_valid) take_response();
        if (vif.dat_out_valid) take_home_data();
        if (vif.snp_valid) take_snoop();
        if (vif.rsp_in_valid) take_agent_response();
        if (vif.dat_in_valid) take_agent_data();
        take_memory();
        settle();
        count();
        prove();
        judge_retries();
        follow_raise();
      end
    join_none
  endtask

  // REGISTER ACCESS WITH THE PROOF
  function logic [ApbDataW-1:0] reserve_word(int unsigned values[NumClasses]);
    return reserve_value(values[0], values[1], values[2], values[3]);
  endfunction

  function int unsigned reserve_limit();
    return link_on ? TrkEntries - LinkSnoopEntries - gw_reserve : TrkEntries;
  endfunction

  function int unsigned total(int unsigned values[NumClasses]);
    int unsigned sum = 0;
    foreach (values[qos]) sum += values[qos];
    return sum;
  endfunction

  // The proof flag is cleared by any monitor cycle without a proof, so the transfer waits for the monitor of its
  // last cycle before it is read
  task automatic read_proven(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] value, output bit proven);
    proof_all = 1'b1;
    reg_read(addr, value);
    #3;
    proven = proof_all;
  endtask

  function string status_text(logic [ApbDataW-1:0] status);
    return $sformatf("0x%08h (IDLE %0b BUSY %0b DONE %0b REJECTED %0b RESERVE_PENDING %0b REJECT_CAUSE 0x%0h)", status,
                     status[StIdle], status[StBusy], status[StDone], status[StRejected], status[StReservePending],
                     status[11:8]);
  endfunction

  task automatic poll_status(string what);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] irq;
    longint unsigned started = now;
    bit proven;
    bit complete;
    read_proven(RegStatus, status, proven);
    complete = status[StIdle] && status[StDone] && !status[StBusy];

    // Raise without room
    if (proven) begin
      proofs_at_status++;
      if (complete || !status[StBusy] || !status[StReservePending] || status[StIdle] || status[StDone]) begin
        tb_fail($sformatf("%s: STATUS read at cycle %0d shows %s, while the raise of class %0d to %0d entries could be backed by at most %0d (committed at cycle %0d)",
                          what, started, status_text(status), proof_class, active[proof_class], proof_avail,
                          raise_cycle));
      end
    end
    if (!raise_open) return;

    // Raise complete
    if (complete) begin
      raise_open = 1'b0;
      raises_done++;
      if (now - raise_cycle > raise_longest) raise_longest = now - raise_cycle;
      foreach (active[qos]) begin
        if (raised[qos]) begin
          backed[qos] = active[qos];
          backed_since[qos] = now;
        end
      end
      reg_read(RegIrqStatus, irq);
      if (!irq[1]) tb_fail($sformatf("%s: STATUS %s shows the raise committed at cycle %0d complete, IRQ_STATUS 0x%08h has no COMMIT_DONE",
                                     what, status_text(status), raise_cycle, irq));
      reg_write(RegIrqStatus, IrqCommitDone | IrqCommitRejected);
      return;
    end
    if (raise_closed != 0 && started >= raise_closed + StatusLag) begin
      tb_fail($sformatf("%s: STATUS %s at cycle %0d, the raise committed at cycle %0d is not complete although every transaction open at the commit had freed by cycle %0d",
                        what, status_text(status), started, raise_cycle, raise_closed));
    end
  endtask

  // COMMITS
  task automatic commit_reserve_random(int unsigned values[NumClasses], string what);
    logic [ApbDataW-1:0] word = reserve_word(values);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] act;
    logic [ApbDataW-1:0] unused;
    bit oversized = total(values) > reserve_limit();
    bit lowered_only = 1'b1;
    bit proven;
    bit status_proven;
    bit accepted;
    longint unsigned written;
    int proven_class;
    int proven_avail;
    foreach (values[qos]) if (values[qos] > active[qos]) lowered_only = 1'b0;

    // COMMIT_DONE of an open raise is still to be seen
    reg_write(RegIrqStatus, raise_open ? IrqCommitRejected : IrqCommitDone | IrqCommitRejected);
    reg_write(RegCfgReserve, word);
    proof_all = 1'b1;
    written = now;
    reg_write(RegCommit, 32'h1);
    #3;
    proven = proof_all;
    proven_class = proof_class;
    proven_avail = proof_avail;
    read_proven(RegStatus, status, status_proven);
    reg_read(RegActReserve, act);
    accepted = !status[StRejected];
    if (proven) proofs_at_commit++;
    if (oversized) oversized_sent++;
    $display("INFO: cycle %0d: %s: %0d/%0d/%0d/%0d %s, STATUS %s", written, what, values[0], values[1], values[2],
             values[3], accepted ? "accepted" : "rejected", status_text(status));

    // Rejections
    if (proven && accepted) begin
      tb_fail($sformatf("%s: commit of 0x%08h written at cycle %0d was accepted (STATUS %s), while the raise of class %0d to %0d entries committed at cycle %0d could be backed by at most %0d",
                        what, word, written, status_text(status), proven_class, active[proven_class], raise_cycle,
                        proven_avail));
    end
    if (proven && !status[StRejectBusy]) begin
      tb_fail($sformatf("%s: commit written at cycle %0d during a raise without room was rejected without the busy cause (STATUS %s)",
                        what, written, status_text(status)));
    end
    if (oversized && (accepted || !status[StRejectReserve])) begin
      tb_fail($sformatf("%s: commit of 0x%08h, %0d entries against a limit of %0d, gave STATUS %s", what, word,
                        total(values), reserve_limit(), status_text(status)));
    end
    if (!accepted) begin
      commits_rejected++;
      if (act !== reserve_word(active)) begin
        tb_fail($sformatf("%s: rejected commit at cycle %0d changed ACT_RESERVE from 0x%08h to 0x%08h", what, written,
                          reserve_word(active), act));
      end
      if (status[11:8] == 0 || status[11:8] & 4'b1010) begin
        tb_fail($sformatf("%s: rejected commit at cycle %0d reports STATUS %s", what, written, status_text(status)));
      end
      if (status_proven && !(status[StBusy] && status[StReservePending] && !status[StIdle] && !status[StDone])) begin
        tb_fail($sformatf("%s: STATUS %s after a rejected commit, while a raise still lacks room", what,
                          status_text(status)));
      end
      return;
    end

    // Accepted
    commits_accepted++;
    if (act !== word) tb_fail($sformatf("%s: ACT_RESERVE 0x%08h after the accepted commit of 0x%08h", what, act, word));
    commit_writes.push_back(written);
    while (commit_writes.size() > 64) void'(commit_writes.pop_front());
    foreach (values[qos]) begin
      raised[qos] = values[qos] > active[qos];
      active[qos] = values[qos];
      if (!raised[qos]) begin
        backed[qos] = values[qos];
        backed_since[qos] = written + CommitWindow;
      end
    end
    if (lowered_only) begin
      if (!(status[StIdle] && status[StDone] && !status[StBusy])) begin
        tb_fail($sformatf("%s: commit written at cycle %0d lowers reservations only, STATUS %s at the next read", what,
                          written, status_text(status)));
      end
      raise_open = 1'b0;
      return;
    end
    raise_open = 1'b1;
    raise_cycle = written;
    raise_closed = 0;
    raise_waits_for.delete();
    foreach (tracked[serial]) begin
      if (tracked[serial].phase != PhaseRetried || grants_unused[tracked[serial].agent][tracked[serial].qos] != 0) begin
        raise_waits_for.push_back(serial);
      end
    end
    poll_status({what, ", read again"});
  endtask

  function void random_values(output int unsigned values[NumClasses]);
    int unsigned limit = reserve_limit();
    int unsigned step = IsLarge ? 12 : 6;
    foreach (values[qos]) begin
      int unsigned pick = fb_rand::below(100);
      if (pick < 35) values[qos] = active[qos];
      else if (pick < 70) values[qos] = active[qos] + fb_rand::range(1, step);
      else values[qos] = fb_rand::range(MinReserve, active[qos] > MinReserve ? active[qos] : MinReserve);
    end
    while (total(values) > limit - limit / 3) begin
      int qos = fb_rand::below(NumClasses);
      if (values[qos] > MinReserve) values[qos]--;
    end
  endfunction

  function void oversized_values(output int unsigned values[NumClasses]);
    int unsigned want = reserve_limit() + fb_rand::range(1, 16);
    foreach (values[qos]) values[qos] = MinReserve;
    while (total(values) < want) begin
      int qos = fb_rand::below(NumClasses);
      if (values[qos] < 127) values[qos]++;
    end
  endfunction

  // A raise of one class past what the entries that others surely hold leave free
  function void sharp_values(output int unsigned values[NumClasses], output int qos);
    int unsigned limit = reserve_limit();
    int unsigned room;
    int avail;
    int unsigned want;
    qos = fb_rand::below(NumClasses);
    values = active;
    foreach (values[other]) if (other != qos && fb_rand::percent(50)) values[other] = MinReserve;
    avail = avail_upper(qos);
    want = (avail < 0 ? 0 : avail) + fb_rand::range(1, 4);
    if (want > limit * 2 / 3) want = limit * 2 / 3;
    if (want <= active[qos]) want = active[qos] + 1;
    room = limit - (total(values) - values[qos]);
    if (want > room) begin
      foreach (values[other]) if (other != qos) values[other] = MinReserve;
      room = limit - (total(values) - values[qos]);
    end
    values[qos] = want < room ? want : room;
  endfunction

  task automatic wait_polling(int unsigned cycles);
    longint unsigned deadline = now + cycles;
    while (now < deadline) begin
      env.cycles(int'(fb_rand::range(PollInterval / 2, PollInterval)));
      poll_status("regular read");
    end
  endtask

  function int unsigned held_total();
    int unsigned sum = held_gateway;
    foreach (held_count[qos]) sum += held_count[qos];
    return sum;
  endfunction

  // The data of every write stays held until the tracker is about full, a raise is committed that the held entries
  // cannot back, a second commit is tried, and the data then leaves again
  task automatic sharp_raise(int round);
    int unsigned values[NumClasses];
    int qos;
    longint unsigned deadline = now + FreezeMax;
    frozen = 1'b1;
    while (now < deadline && held_total() + 4 < reserve_limit()) begin
      env.cycles(int'(PollInterval / 2));
      poll_status("filling");
    end
    sharp_values(values, qos);
    $display("INFO: round %0d: %0d entries surely held, class %0d raised to %0d, at most %0d could back it (cycle %0d)",
             round, held_total(), qos, values[qos], avail_upper(qos), now);
    commit_reserve_random(values, $sformatf("round %0d sharp raise", round));
    wait_polling(fb_rand::range(5, 60));
    if (fb_rand::percent(30)) oversized_values(values);
    else random_values(values);
    commit_reserve_random(values, $sformatf("round %0d commit behind the sharp raise", round));
    wait_polling(fb_rand::range(50, 300));
    frozen = 1'b0;

    // Back to the base once the raise is done
    while (raise_open && now < deadline + FreezeMax + 4 * HoldMax) wait_polling(PollInterval);
    commit_reserve_random(base, $sformatf("round %0d back to the base", round));
  endtask

  // The gateway keeps the data of its writes and sends more of them, so it runs out of room and waits for grants
  // while the other agents go on
  task automatic gateway_squeeze(int round);
    fb_agent gateway = env.agents[gateway_id];
    int unsigned keep = gateway.max_outstanding;
    int unsigned values[NumClasses];
    longint unsigned deadline;

    // Wide class reservations leave little to share, so the classes keep room that the gateway runs past
    foreach (values[qos]) values[qos] = fb_rand::range(reserve_limit() / 8, reserve_limit() / 5);
    commit_reserve_random(values, $sformatf("round %0d wide reservations", round));
    squeezing = 1'b1;
    gateway.max_outstanding = OpenEntries;
    wait_polling(fb_rand::range(300, 800));
    $display("INFO: round %0d: the gateway holds %0d writes and has %0d requests waiting for a grant (cycle %0d)", round,
             gateway.held_writes.size(), gateway_waiting(), now);
    gateway.max_outstanding = keep;
    squeezing = 1'b0;
    deadline = now + FreezeMax + 4 * HoldMax;
    while (raise_open && now < deadline) wait_polling(PollInterval);
    commit_reserve_random(base, $sformatf("round %0d back to the base", round));
  endtask

  function int gateway_waiting();
    int count = 0;
    foreach (tracked[serial]) if (tracked[serial].gateway && tracked[serial].phase == PhaseRetried) count++;
    return count;
  endfunction

  // STIMULUS
  task automatic run_writers(int unsigned writes, int unsigned permille, int unsigned gateway_permille);
    writers_run = 1'b1;
    fork
      while (writers_run && writes_sent < writes) begin
        int agent = int'(fb_rand::below(knobs.agents));
        bit gateway = link_on && fb_rand::below(1000) < (squeezing ? 4 * gateway_permille : gateway_permille);
        int gateway_limit = squeezing ? int'(OpenEntries) : int'(OpenEntries) / 4;
        if (gateway) agent = gateway_id;
        if ((gateway || (fb_rand::below(1000) < permille && !is_gateway(agent))) &&
            env.agents[agent].pending.num() < (gateway ? gateway_limit : 4)) begin
          line_t line = make_line(WriteTag + writes_sent / 64, 600 + writes_sent % 64);
          if (env.agents[agent].write_unique(line, 1'b1, pattern(7000 + writes_sent), '1)) writes_sent++;
        end
        env.cycles(1);
      end
    join_none
  endtask

  task automatic run_release_frozen();
    release_run = 1'b1;
    fork
      while (release_run) begin
        if (!frozen) begin
          foreach (env.agents[agent]) begin
            txn_t due[$];
            if (squeezing && is_gateway(agent)) continue;
            foreach (env.agents[agent].held_writes[idx]) begin
              int key = agent * 256 + int'(env.agents[agent].held_writes[idx]);
              if (!release_at.exists(key)) release_at[key] = now + fb_rand::range(HoldMin, HoldMax);
              if (release_at[key] <= now) due.push_back(env.agents[agent].held_writes[idx]);
            end
            foreach (due[idx]) begin
              release_at.delete(agent * 256 + int'(due[idx]));
              release_txn(agent, due[idx]);
            end
          end
        end
        env.cycles(1);
      end
    join_none
  endtask

  // Waits for a grant are counted in cycles with the data released, because a frozen tracker frees nothing. The agent
  // picks which of its retried requests of the class a grant resends, so the wait of an agent and class runs from the
  // later of its oldest waiting retry and its last grant of that class.
  task automatic watch_thawed_retries();
    fork
      forever begin
        env.cycles(1);
        if (!frozen && !squeezing) thawed++;
        if (now % 10 != 0) continue;
        foreach (env.agents[agent]) begin
          foreach (env.agents[agent].retry_since[txn]) begin
            int key = agent * 256 + int'(txn);
            longint unsigned waited;
            if (!env.agents[agent].pending.exists(txn)) continue;
            if (!retry_thawed.exists(key) || retry_seen[key] != env.agents[agent].retry_since[txn]) begin
              retry_seen[key] = env.agents[agent].retry_since[txn];
              retry_thawed[key] = thawed;
            end
            waited = thawed - (retry_thawed[key] > grant_thawed[agent][env.agents[agent].pending[txn].qos] ?
                               retry_thawed[key] : grant_thawed[agent][env.agents[agent].pending[txn].qos]);
            if (waited > thawed_wait_max) thawed_wait_max = waited;
            if (waited > retry_bound) begin
              int qos = int'(env.agents[agent].pending[txn].qos);
              tb_fail($sformatf("agent %0d txn %0d (%s, class %0d) retried at cycle %0d: the agent has had no credit grant of the class for %0d cycles with the data released, class %0d reserves %0d, %0d of its transactions may hold entries, %0d surely do, %0d of its requests wait for a grant",
                                agent, txn, env.agents[agent].pending[txn].op.name(), qos,
                                env.agents[agent].retry_since[txn], retry_bound, qos, active[qos], open_count[qos],
                                held_count[qos], waiting(qos)));
            end
          end
        end
      end
    join_none
  endtask

  function int waiting(int qos);
    int count = 0;
    foreach (tracked[serial]) if (tracked[serial].qos == qos && tracked[serial].phase == PhaseRetried) count++;
    return count;
  endfunction

  function bit traffic_left();
    if (writes_sent < knobs.ops / 2 && writers_run) return 1'b1;
    foreach (env.agents[idx]) if (env.agents[idx].ops_left != 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic commit_random();
    int unsigned link = 0;
    int unsigned write_permille = 150;
    int unsigned gateway_permille = 60;
    int unsigned sharp_pct = 25;
    int unsigned values[NumClasses];
    int unsigned count = knobs.lines;
    int unsigned remote_count;
    int unsigned rounds = 0;
    line_t mixed[$];

    void'($value$plusargs("link=%d", link));
    void'($value$plusargs("write_permille=%d", write_permille));
    void'($value$plusargs("gateway_permille=%d", gateway_permille));
    void'($value$plusargs("sharp_pct=%d", sharp_pct));
    void'($value$plusargs("retry_bound=%d", retry_bound));
    link_id = int'(NumAgents) - 1;
    gateway_id = int'(NumAgents) - 2;
    gw_reserve = GatewayReserve;
    remote_count = link != 0 ? (count * knobs.remote_pct + 99) / 100 : 0;

    // Link first, on an idle tracker
    if (link != 0) link_setup();
    else start();
    link_on = link != 0;
    watch_ports();
    for (int idx = 0; idx < int'(count); idx++) local_lines.push_back(make_line(200 + idx, 500 + idx % 7));
    for (int idx = 0; idx < int'(remote_count); idx++) remote_lines.push_back(remote_line(300 + idx, 500 + idx % 7));
    if (link_on) use_lines(remote_lines);
    mixed = local_lines;
    foreach (remote_lines[idx]) mixed.push_back(remote_lines[idx]);

    // Base reservations
    foreach (base[qos]) base[qos] = fb_rand::range(MinReserve, IsLarge ? 10 : 5);
    commit_reserve_random(base, "base reservations");
    wait_polling(PollInterval);
    if (raise_open) tb_fail("the base reservations of an idle tracker are not complete");

    // Traffic
    foreach (env.agents[idx]) begin
      if (idx >= int'(knobs.agents)) continue;
      env.agents[idx].lines = is_gateway(idx) ? local_lines : mixed;
      env.agents[idx].mode = fb_agent::MODE_MIXED;
      env.agents[idx].ops_left = knobs.ops / knobs.agents + 1;
      env.agents[idx].rate_permille = 300;
      env.agents[idx].max_outstanding = 2;
      env.agents[idx].hold_write_data = 1'b1;
    end
    if (link_on) begin
      env.agents[gateway_id].max_outstanding = OpenEntries / 4;
      env.agents[gateway_id].rate_permille = 1000;
      env.agents[gateway_id].ops_left = 4 * (knobs.ops / knobs.agents + 1);
    end
    run_release_frozen();
    run_writers(knobs.ops / 2, write_permille, gateway_permille);
    watch_thawed_retries();

    // Commits over time
    while (traffic_left()) begin
      int unsigned pick = fb_rand::below(100);
      if (pick < sharp_pct) begin
        sharp_raise(rounds);
      end else if (pick < sharp_pct + 40) begin
        random_values(values);
        commit_reserve_random(values, $sformatf("round %0d", rounds));
      end else if (pick < sharp_pct + 47) begin
        oversized_values(values);
        commit_reserve_random(values, $sformatf("round %0d oversized", rounds));
      end else if (pick < sharp_pct + 67 && link_on) begin
        gateway_squeeze(rounds);
      end
      wait_polling(fb_rand::range(PollInterval, 6 * PollInterval));
      rounds++;
      if (rounds > 4000) tb_fail($sformatf("traffic not done after %0d rounds", rounds));
    end

    // Drain
    writers_run = 1'b0;
    frozen = 1'b0;
    env.flush_and_check();
    env.cycles(int'(ReleaseSlack) + 8);
    poll_status("after the drain");
    if (raise_open) tb_fail($sformatf("the raise committed at cycle %0d is not complete after the drain", raise_cycle));
    for (int step = 0; step < int'(WriteWait + ReleaseSlack) + 8 && tracked.num() != 0; step++) env.cycles(1);
    release_run = 1'b0;
    foreach (tracked[serial]) begin
      tb_fail($sformatf("agent %0d txn %0d (%s, class %0d) sent at cycle %0d never freed at the ports", tracked[serial].agent,
                        tracked[serial].txn, tracked[serial].op.name(), tracked[serial].qos, tracked[serial].sent));
      break;
    end
    $display("INFO: %0d rounds, %0d commits accepted, %0d rejected (%0d oversized), %0d raises complete, the longest %0d cycles",
             rounds, commits_accepted, commits_rejected, oversized_sent, raises_done, raise_longest);
    $display("INFO: raises without room proven at %0d commits and %0d STATUS reads", proofs_at_commit, proofs_at_status);
    $display("INFO: %0d retries of non-gateway requests judged, the closest with %0d entries open past the class reservation, %0d skipped near a commit, %0d before the backing, %0d too old",
             judged, closest, skipped_commit, skipped_backing, skipped_old);
    $display("INFO: %0d writes sent, %0d memory writes owed by a line given up after %0d cycles, the longest wait for an owed AW %0d cycles, %0d retries, the longest wait for a grant %0d cycles with the data released (bound %0d)",
             writes_sent, owed_dropped, WriteWait, owed_longest, total_retries(), thawed_wait_max, retry_bound);
    env.report();
  endtask
endclass
