class fb_tests_mutants extends fb_tests_req;
  localparam int unsigned ErrUnexpectedMsg = 4;

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "top_err_log_agents": err_log_agents();
      "top_err_log_compack": err_log_compack();
      "top_err_log_overrun_line": err_log_overrun_line();
      "top_err_dat_repeat": err_dat_extra(1'b0);
      "top_err_dat_after": err_dat_extra(1'b1);
      "top_write_ptl_one_flit": write_ptl_one_flit();
      "top_retry_single": retry_single();
      "top_reset_backinv", "top_reset_backinv_small": reset_backinv();
      "top_reset_victims", "top_reset_victims_s5", "top_reset_victims_zeros", "top_reset_victims_ones":
        reset_midtraffic();
      default: super.run(name);
    endcase
  endtask

  // ERROR LOG AGENT FIELD
  task automatic err_log_agents();
    fb_rsp_flit_t rsp;
    fb_dat_flit_t dat;
    dat_op_e request_data_ops[3] = '{DAT_WRITE_DATA, DAT_EVICT_DATA, DAT_ATOMIC_DATA};
    line_t line = make_line(2200, 540);

    // Each overrun is sent alone during SF initialization, so it is the first event in the log
    overrun_test = 1'b1;
    env.cycles(40);
    rsp = '0;
    rsp.opcode = RSP_COMP_ACK;
    rsp.src = agent_t'(6);
    rsp.slot = slot_t'(3);
    env.fabric.overrun_rsp.push_back(rsp);
    env.cycles(5);
    expect_error(ErrCreditOverrun, "RSP flit sent with no credit", 6);
    expect_reg(RegErrStatus, 32'hffff_0000, 32'h0, "ERR_STATUS overflow after one RSP overrun");
    clear_errors();

    dat = '0;
    dat.opcode = DAT_SNP_RESP_DATA;
    dat.src = agent_t'(7);
    dat.slot = slot_t'(4);
    dat.be = '1;
    env.fabric.overrun_dat.push_back(dat);
    env.cycles(5);
    expect_error(ErrCreditOverrun, "DAT flit sent with no credit", 7);
    expect_true(env.fabric.first_credit_cycle == 0, "SF initialization ended before the overrun checks");
    start();
    overrun_test = 1'b0;
    clear_errors();

    // Credited message that no slot expects
    rsp = '0;
    rsp.opcode = RSP_SNP_RESP;
    rsp.src = agent_t'(12);
    rsp.slot = slot_t'(7);
    env.fabric.send_rsp(rsp);
    env.cycles(20);
    expect_error(ErrUnexpectedMsg, "snoop response to an idle slot", 12);
    clear_errors();

    // Request data to slots that sent no RSP_COMP_DBID, one flit of each opcode
    foreach (request_data_ops[k]) begin
      dat = '0;
      dat.opcode = request_data_ops[k];
      dat.src = agent_t'(13 + k);
      dat.slot = slot_t'(8 + k);
      dat.be = '1;
      env.fabric.send_dat(dat);
      env.cycles(20);
      expect_error(ErrUnexpectedMsg, $sformatf("%s to a slot that sent no DBID", request_data_ops[k].name()), 13 + k);
      clear_errors();
    end

    // Normal traffic afterwards
    request(2, REQ_READ_SHARED, line);
    expect_grant(2, line, ST_E, 1'b0);
    request(3, REQ_READ_SHARED, line);
    expect_no_error("traffic after the unexpected messages");
    env.flush_and_check();
  endtask

  task automatic err_log_compack();
    fb_rsp_flit_t rsp;
    start();
    clear_errors();
    rsp = '0;
    rsp.opcode = RSP_COMP_ACK;
    rsp.src = agent_t'(9);
    rsp.slot = slot_t'(5);
    env.fabric.send_rsp(rsp);
    env.cycles(20);
    expect_error(ErrUnexpectedMsg, "CompAck to an idle slot", 9);
    env.flush_and_check();
  endtask

  // ERROR LOG LINE OF A REQ OVERRUN
  task automatic err_log_overrun_line();
    fb_req_flit_t req;
    line_t line = make_line(31'h5a3c_e1b7, 1234);

    // The REQ flit is sent alone during SF initialization, so its event is the first in the log
    overrun_test = 1'b1;
    env.cycles(40);
    req = '0;
    req.opcode = REQ_READ_SHARED;
    req.src = agent_t'(9);
    req.txn_id = 8'd17;
    req.addr = {line, {LineOffW{1'b0}}};
    req.allow_retry = 1'b1;
    env.fabric.overrun_req.push_back(req);
    env.cycles(5);
    expect_error(ErrCreditOverrun, "REQ flit sent with no credit", 9);
    expect_reg(RegErrStatus, 32'hffff_0000, 32'h0, "ERR_STATUS overflow after one REQ overrun");
    expect_reg(RegErrLine0, '1, line[31:0], "ERR_LINE0 of the REQ overrun");
    expect_reg(RegErrLine1, 32'h3ff, 32'(line[LineW-1:32]), "ERR_LINE1 of the REQ overrun");
    expect_reg(RegErrLocation, 32'h0000_07ff, 32'(line_set(line)), "ERR_LOCATION set of the REQ overrun");
    expect_true(env.fabric.first_credit_cycle == 0, "SF initialization ended before the overrun check");
    start();
    overrun_test = 1'b0;
    clear_errors();

    // The dropped request leaves nothing behind
    request(9, REQ_READ_SHARED, line);
    expect_grant(9, line, ST_E, 1'b0);
    expect_no_error("traffic after the REQ overrun");
    env.flush_and_check();
  endtask

  // EXTRA DAT IN FLITS
  // Each message carries one flit more than the line, with inverted data: a repeat of flit 0 between its two
  // flits, or, with after set, a copy of one flit after both. The extra flit must be dropped with one
  // ERR_UNEXPECTED_MSG event for its sender and the interrupt, and the line keeps the data of the two real
  // flits, which the reference model checks at every later grant and in the memory image at the end.
  task automatic err_dat_extra(bit after);
    dat_op_e ops[4] = '{DAT_WRITE_DATA, DAT_EVICT_DATA, DAT_ATOMIC_DATA, DAT_SNP_RESP_DATA};
    int rounds = after ? 3 : 4;  // snoop data after both flits is another case
    start();
    clear_errors();

    for (int round = 0; round < rounds; round++) begin
      line_t line = make_line(2600 + round, 600 + round);
      int sender = 20 + round;
      int reader = 40 + round;
      string what = $sformatf("%s with %s", ops[round].name(), after ? $sformatf("flit %0d after both flits",
                                                                                 round % 2) : "flit 0 repeated");

      case (ops[round])
        DAT_WRITE_DATA: begin
          env.agents[sender].arm_extra_flit(DAT_WRITE_DATA, after, round % 2);
          do_write(sender, line, 1'b1, pattern(round), '1);
        end
        DAT_EVICT_DATA: begin
          make_dirty(sender, line);
          env.agents[sender].arm_extra_flit(DAT_EVICT_DATA, after, round % 2);
          request(sender, REQ_EVICT_DIRTY, line);
        end
        DAT_ATOMIC_DATA: begin
          make_dirty(reader, line);
          env.agents[sender].arm_extra_flit(DAT_ATOMIC_DATA, after, round % 2);
          do_atomic(sender, line, ATOMIC_ADD, 1'b1, 8, 64'h0123_4567_89ab_cdef);
        end
        default: begin
          // A CleanShared takes the dirty owner's data on DAT_SNP_RESP_DATA
          make_dirty(sender, line);
          env.agents[sender].arm_extra_flit(DAT_SNP_RESP_DATA, after, round % 2);
          do_request(reader, REQ_CLEAN_SHARED, line);
        end
      endcase
      env.wait_quiet(50);

      expect_true(env.agents[sender].extra_sent == 1, $sformatf("%s: the extra flit was not sent", what));
      expect_error(ErrUnexpectedMsg, what, sender);
      expect_reg(RegErrStatus, 32'hffff_0000, 32'h0, {what, ": ERR_STATUS overflow count"});
      expect_reg(RegIrqStatus, 32'h1, 32'h1, {what, ": IRQ_STATUS ERROR"});
      clear_errors();

      // The line as the model holds it, read back from the slice
      request(reader + 8, REQ_READ_SHARED, line);
      expect_no_error({what, ", read back"});
    end
    env.flush_and_check();
  endtask

  // PARTIAL WRITE WITH THE BYTES OF ONE FLIT
  // A WriteUniquePtl whose byte enables all sit in one flit, on a miss and over clean sharers, must still
  // reach memory with its strobes. The other flit arrives with every byte enable clear.
  task automatic write_ptl_one_flit();
    line_be_t halves[2] = '{64'h0000_0000_f0f0_00ff, 64'h8001_ff00_0000_0000};
    start();
    for (int round = 0; round < 4; round++) begin
      line_t line = make_line(2700 + round, 640 + round);
      line_be_t be = halves[round % 2];
      if (round >= 2) begin
        request(30 + round, REQ_READ_SHARED, line);
        request(34 + round, REQ_READ_SHARED, line);
      end
      do_write(20 + round, line, 1'b0, pattern(40 + round), be);
      if (round >= 2) begin
        expect_state(30 + round, line, ST_I);
        expect_state(34 + round, line, ST_I);
      end
      request(40 + round, REQ_READ_SHARED, line);
      expect_grant(40 + round, line, ST_E, 1'b0);
    end
    expect_no_error("partial writes of one flit");
    env.flush_and_check();
  endtask

  // ONE RETRIED AGENT AT A TIME
  // Class 0 is left a small pool, six requests with a slow memory fill it, and then one more agent is retried
  // while no other agent waits in the class. Every round must end with a credit grant to that agent.
  task automatic retry_single();
    logic [ApbDataW-1:0] reserve;
    int unsigned fillers = 6;
    int unsigned retried_rounds = 0;
    int order[$] = '{0, 0, 1, 2, 3, 1, 4, 5, 6, 7, 8, 9, 0};
    start();

    reserve = {8'((TrkEntries - fillers) / 3), 8'((TrkEntries - fillers) / 3), 8'((TrkEntries - fillers) / 3), 8'(0)};
    reg_write(RegCfgReserve, reserve);
    commit_and_wait(200, "class reservations");
    foreach (env.agents[agent]) env.agents[agent].random_qos = 1'b0;
    knobs.mem_lat_min = 400;
    knobs.mem_lat_max = 400;

    foreach (order[round]) begin
      int target = order[round];
      int unsigned retries_before = env.agents[target].retries;
      line_t line;

      for (int idx = 0; idx < int'(fillers); idx++) begin
        if (!env.agents[10 + idx].read_shared(make_line(2300 + round, 560 + idx))) begin
          tb_fail($sformatf("round %0d: filler agent %0d could not issue", round, 10 + idx));
        end
        env.cycles(2);
      end
      env.cycles(30);

      line = make_line(2400 + round, 580);
      if (!env.agents[target].read_shared(line)) tb_fail($sformatf("round %0d: agent %0d could not issue", round, target));
      env.wait_agent(target);
      for (int idx = 0; idx < int'(fillers); idx++) env.wait_agent(10 + idx);
      expect_grant(target, line, ST_E, 1'b0);
      if (env.agents[target].retries != retries_before) retried_rounds++;
      env.wait_quiet(50);
    end

    $display("INFO: %0d of %0d rounds retried the single agent", retried_rounds, order.size());
    expect_true(retried_rounds == order.size(), $sformatf("only %0d of %0d rounds retried the single agent",
                                                         retried_rounds, order.size()));
    knobs.mem_lat_min = 100;
    knobs.mem_lat_max = 100;
    env.flush_and_check();
  endtask

  // RESET WITH A BACK-INVALIDATION LIVE
  // The holders of a full SF set answer snoops late, so the reset lands while the back-invalidation of the victim
  // waits for its answer. Every line of the set must be granted again afterwards.
  task automatic reset_backinv();
    int unsigned set = 9;
    int unsigned count = SfWays + 1;
    int unsigned backinv_before;
    int reader = int'(knobs.agents) >= 24 ? 16 : 8;
    int waited = 0;
    line_t line;
    start();
    for (int idx = 0; idx < 8; idx++) begin
      env.agents[idx].capacity = 8;
      env.agents[reader + idx].capacity = 8;
    end

    // Fill the set, then ask for one more line
    for (int idx = 0; idx < int'(SfWays); idx++) request(idx % 8, REQ_READ_UNIQUE, make_line(idx + 1, set));
    for (int idx = 0; idx < 8; idx++) env.agents[idx].snoop_delay = 3000;
    backinv_before = env.fabric.snoops[SNP_CLEAN_INVALID];
    if (!env.agents[reader].read_unique(make_line(count, set))) tb_fail("the request for the extra line was not sent");
    while (env.fabric.snoops[SNP_CLEAN_INVALID] == backinv_before) begin
      if (++waited > 2000) tb_fail("no back-invalidation snoop within 2000 cycles of the extra request");
      env.cycles(1);
    end
    env.cycles(20);

    #3;
    vif.rst_n = 1'b0;
    env.cycles(20);
    vif.rst_n = 1'b1;
    for (int idx = 0; idx < 8; idx++) env.agents[idx].snoop_delay = 0;
    start();

    for (int idx = 0; idx < int'(count); idx++) begin
      line = make_line(idx + 1, set);
      request(reader + idx % 8, REQ_READ_SHARED, line);
      expect_grant(reader + idx % 8, line, ST_E, 1'b0);
    end
    env.flush_and_check();
  endtask

endclass
