module tb_snoop;
  import fb_pkg::*;

  localparam int unsigned MaxErrors = 40;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint now = 0;

  always #5 clk_i = ~clk_i;
  always @(posedge clk_i) now <= now + 1;

  // DUT PORTS
  logic init_done_i;
  agent_mask_t agent_snoopable_i;
  logic [2:0] job_valid_i;
  snoop_job_t [2:0] job_i;
  logic snp_valid_o;
  fb_snp_flit_t snp_flit_o;
  logic snp_credit_i;
  logic rsp_valid_i;
  fb_rsp_flit_t rsp_flit_i;
  logic rsp_credit_o;
  logic dat_arrival_valid_i;
  dat_arrival_t dat_arrival_i;
  logic done_valid_o;
  slot_t done_slot_o;
  snp_summary_t done_summary_o;
  txn_t done_stash_txn_o;
  logic comp_ack_valid_o;
  slot_t comp_ack_slot_o;
  agent_t comp_ack_src_o;
  logic [NumSlots-1:0] dat_expect_o;
  err_event_t err_o;
  perf_vec_t perf_o;

  fb_snoop #(
    .snp_flit_t(fb_snp_flit_t),
    .rsp_flit_t(fb_rsp_flit_t)
  ) u_dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (init_done_i),
    .agent_snoopable_i  (agent_snoopable_i),
    .job_valid_i        (job_valid_i),
    .job_i              (job_i),
    .snp_valid_o        (snp_valid_o),
    .snp_flit_o         (snp_flit_o),
    .snp_credit_i       (snp_credit_i),
    .rsp_valid_i        (rsp_valid_i),
    .rsp_flit_i         (rsp_flit_i),
    .rsp_credit_o       (rsp_credit_o),
    .dat_arrival_valid_i(dat_arrival_valid_i),
    .dat_arrival_i      (dat_arrival_i),
    .done_valid_o       (done_valid_o),
    .done_slot_o        (done_slot_o),
    .done_summary_o     (done_summary_o),
    .done_stash_txn_o   (done_stash_txn_o),
    .comp_ack_valid_o   (comp_ack_valid_o),
    .comp_ack_slot_o    (comp_ack_slot_o),
    .comp_ack_src_o     (comp_ack_src_o),
    .dat_expect_o       (dat_expect_o),
    .err_o              (err_o),
    .perf_o             (perf_o)
  );

  // TEST CONTROL
  string test_name;
  string label;
  int unsigned seed;
  int unsigned errors = 0;
  string first_error = "";
  string case_name = "";

  function automatic void fail(string message);
    errors++;
    if (first_error == "") first_error = message;
    $display("ERROR cycle %0d: %s: %s", now, case_name, message);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %s: %0d errors, first: %s", label, errors, first_error);
      $fatal(1, "stopping after %0d errors", errors);
    end
  endfunction

  function automatic void check(logic ok, string what);
    if (!ok) fail(what);
  endfunction

  // OUTPUTS SEEN
  fb_snp_flit_t snoops[$];
  slot_t done_slots[$];
  snp_summary_t done_summaries[$];
  txn_t done_txns[$];
  slot_t ack_slots[$];
  agent_t ack_srcs[$];
  err_event_t errs[$];
  int unsigned accepts = 0;
  int unsigned declines = 0;
  int unsigned rsp_credits = 0;  // RSP in credits held by the bench

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (snp_valid_o) snoops.push_back(snp_flit_o);
      if (done_valid_o) begin
        done_slots.push_back(done_slot_o);
        done_summaries.push_back(done_summary_o);
        done_txns.push_back(done_stash_txn_o);
      end
      if (comp_ack_valid_o) begin
        ack_slots.push_back(comp_ack_slot_o);
        ack_srcs.push_back(comp_ack_src_o);
      end
      if (err_o.valid) errs.push_back(err_o);
      if (perf_o[PERF_STASH_ACCEPT]) accepts++;
      if (perf_o[PERF_STASH_DECLINE]) declines++;
      if (rsp_credit_o) rsp_credits++;
    end
  end

  function automatic void clear_seen();
    snoops = {};
    done_slots = {};
    done_summaries = {};
    done_txns = {};
    ack_slots = {};
    ack_srcs = {};
    errs = {};
    accepts = 0;
    declines = 0;
  endfunction

  // DRIVE
  // Inputs are set between two falling edges and cleared after the rising edge between them. Every
  // SNP flit gets its credit back in the next cycle.
  task automatic cycles(int unsigned count);
    repeat (count) begin
      @(negedge clk_i);
      job_valid_i = '0;
      job_i = '0;
      rsp_valid_i = 1'b0;
      rsp_flit_i = '0;
      dat_arrival_valid_i = 1'b0;
      dat_arrival_i = '0;
      snp_credit_i = snp_valid_o;
    end
  endtask

  function automatic snoop_job_t offer(snp_op_e opcode, slot_t slot, line_t line, agent_t target);
    snoop_job_t job = '0;
    job.slot = slot;
    job.line = line;
    job.opcode = opcode;
    job.include_owner = 1'b1;
    job.owner = target;
    job.fwd_agent = agent_t'(3);
    job.fwd_txn_id = txn_t'(17);
    return job;
  endfunction

  task automatic send_job(int source, snoop_job_t job);
    job_valid_i[source] = 1'b1;
    job_i[source] = job;
    cycles(1);
  endtask

  // Sets up an RSP flit for the next edge, on a credit the bench holds
  task automatic put_rsp(rsp_op_e opcode, agent_t src, slot_t slot, int txn);
    while (rsp_credits == 0) cycles(1);
    rsp_credits--;
    rsp_valid_i = 1'b1;
    rsp_flit_i = '0;
    rsp_flit_i.opcode = opcode;
    rsp_flit_i.src = src;
    rsp_flit_i.slot = slot;
    rsp_flit_i.txn_id = txn_t'(txn);
    rsp_flit_i.state = ST_M;  // ignored on a stash answer
  endtask

  task automatic send_rsp(rsp_op_e opcode, agent_t src, slot_t slot, int txn);
    put_rsp(opcode, src, slot, txn);
    cycles(1);
  endtask

  // Second flit of a snoop response with data, for the next edge
  function automatic void put_snoop_data(agent_t src, slot_t slot);
    dat_arrival_valid_i = 1'b1;
    dat_arrival_i = '0;
    dat_arrival_i.slot = slot;
    dat_arrival_i.opcode = DAT_SNP_RESP_DATA;
    dat_arrival_i.src = src;
    dat_arrival_i.flit_idx = 1'b1;
    dat_arrival_i.last = 1'b1;
    dat_arrival_i.state = ST_I;
    dat_arrival_i.fwd_state = ST_I;
  endfunction

  function automatic snoop_job_t plain_job(slot_t slot, line_t line, agent_t target);
    snoop_job_t job = '0;
    job.slot = slot;
    job.line = line;
    job.opcode = SNP_SHARED;
    job.include_owner = 1'b1;
    job.owner = target;
    return job;
  endfunction

  function automatic void expect_snoop(snp_op_e opcode, agent_t target, slot_t slot, line_t line);
    check(snoops.size() == 1, $sformatf("%0d SNP flits, expected one", snoops.size()));
    if (snoops.size() == 0) return;
    check(snoops[0].opcode == opcode && snoops[0].tgt == target && snoops[0].slot == slot &&
          snoops[0].line == line && snoops[0].fwd_agent == '0 && snoops[0].fwd_txn_id == '0,
          $sformatf("SNP %s to %0d slot %0d fwd %0d/%0d, expected %s to %0d slot %0d with zero fwd fields",
                    snoops[0].opcode.name(), snoops[0].tgt, snoops[0].slot, snoops[0].fwd_agent,
                    snoops[0].fwd_txn_id, opcode.name(), target, slot));
    snoops = {};
  endfunction

  function automatic void expect_done(slot_t slot, logic answered, logic accept, int txn);
    check(done_slots.size() == 1, $sformatf("%0d done reports, expected one", done_slots.size()));
    if (done_slots.size() == 0) return;
    check(done_slots[0] == slot && done_summaries[0].stash_answered == answered &&
          done_summaries[0].stash_accept == accept && (!accept || done_txns[0] == txn_t'(txn)),
          $sformatf("done slot %0d answered %0b accept %0b id %0d, expected slot %0d answered %0b accept %0b id %0d",
                    done_slots[0], done_summaries[0].stash_answered, done_summaries[0].stash_accept,
                    done_txns[0], slot, answered, accept, txn));
    check(!done_summaries[0].data_to_home && !done_summaries[0].forwarded &&
          !done_summaries[0].dirty && !done_summaries[0].dirty_data,
          "stash answer reported as data, a forward or a dirty owner");
    done_slots = {};
    done_summaries = {};
    done_txns = {};
  endfunction

  function automatic void expect_unexpected(agent_t src);
    check(errs.size() == 1, $sformatf("%0d error events, expected one", errs.size()));
    if (errs.size() == 0) return;
    check(errs[0].code == ERR_UNEXPECTED_MSG && errs[0].agent == src,
          $sformatf("error %s agent %0d, expected ERR_UNEXPECTED_MSG from %0d", errs[0].code.name(),
                    errs[0].agent, src));
    errs = {};
  endfunction

  // CASES
  // Offers go to their target alone, whatever else the job names, and carry no requester. The
  // answer counts as the job's response and reports the id of the accept.
  task automatic case_accept();
    line_t line = line_t'(42'h123_4567);
    snoop_job_t job = offer(SNP_STASH_UNIQUE, slot_t'(5), line, agent_t'(9));
    case_name = "accept";
    job.include_sharers = 1'b1;
    job.sharers = '1;
    send_job(0, job);
    cycles(4);
    expect_snoop(SNP_STASH_UNIQUE, agent_t'(9), slot_t'(5), line);
    check(!dat_expect_o[5], "stash slot expects snoop data");

    send_rsp(RSP_SNP_RESP, agent_t'(9), slot_t'(5), 0);
    cycles(4);
    expect_unexpected(agent_t'(9));
    check(done_slots.size() == 0, "a snoop response completed the offer");

    send_rsp(RSP_STASH_ACCEPT, agent_t'(9), slot_t'(5), 8'h5a);
    cycles(6);
    expect_done(slot_t'(5), 1'b1, 1'b1, 8'h5a);
    check(accepts == 1 && declines == 0, $sformatf("%0d accepts and %0d declines counted", accepts,
                                                   declines));
    check(errs.size() == 0, "accept logged as an error");

    send_rsp(RSP_STASH_ACCEPT, agent_t'(9), slot_t'(5), 8'h5b);
    cycles(4);
    expect_unexpected(agent_t'(9));

    send_rsp(RSP_COMP_ACK, agent_t'(9), slot_t'(5), 8'h5a);
    cycles(4);
    check(ack_slots.size() == 1 && ack_slots[0] == slot_t'(5) && ack_srcs[0] == agent_t'(9),
          "target's CompAck not passed on by slot");
    check(errs.size() == 0, "CompAck logged as an error");
    clear_seen();
  endtask

  task automatic case_decline();
    line_t line = line_t'(42'h123_4568);
    case_name = "decline";
    send_job(1, offer(SNP_STASH_SHARED, slot_t'(6), line, agent_t'(4)));
    cycles(4);
    expect_snoop(SNP_STASH_SHARED, agent_t'(4), slot_t'(6), line);
    send_rsp(RSP_STASH_DECLINE, agent_t'(4), slot_t'(6), 0);
    cycles(6);
    expect_done(slot_t'(6), 1'b1, 1'b0, 0);
    check(accepts == 0 && declines == 1, $sformatf("%0d accepts and %0d declines counted", accepts,
                                                   declines));
    check(errs.size() == 0, "decline logged as an error");
    clear_seen();
  endtask

  // An offer to an agent that cannot be snooped is declined inside, without a flit
  task automatic case_internal_decline();
    line_t line = line_t'(42'h123_4569);
    case_name = "internal decline";
    agent_snoopable_i[7] = 1'b0;
    send_job(0, offer(SNP_STASH_UNIQUE, slot_t'(8), line, agent_t'(7)));
    cycles(6);
    check(snoops.size() == 0, "offer sent to an agent that cannot be snooped");
    expect_done(slot_t'(8), 1'b1, 1'b0, 0);
    check(declines == 1, $sformatf("%0d declines counted", declines));
    check(errs.size() == 0, "internal decline logged as an error");
    agent_snoopable_i[7] = 1'b1;
    clear_seen();
  endtask

  // A stash answer to a slot with a plain snoop job, and one to an idle slot, are unexpected
  task automatic case_stray_answer();
    line_t line = line_t'(42'h123_456a);
    snoop_job_t job = '0;
    case_name = "stray answer";
    job.slot = slot_t'(10);
    job.line = line;
    job.opcode = SNP_SHARED;
    job.include_owner = 1'b1;
    job.owner = agent_t'(2);
    send_job(0, job);
    cycles(4);
    check(snoops.size() == 1 && snoops[0].opcode == SNP_SHARED, "plain snoop not sent");
    snoops = {};
    check(dat_expect_o[10], "plain snoop slot does not expect snoop data");
    send_rsp(RSP_STASH_DECLINE, agent_t'(2), slot_t'(10), 0);
    cycles(4);
    expect_unexpected(agent_t'(2));
    send_rsp(RSP_STASH_ACCEPT, agent_t'(2), slot_t'(11), 1);
    cycles(4);
    expect_unexpected(agent_t'(2));
    send_rsp(RSP_SNP_RESP, agent_t'(2), slot_t'(10), 0);
    cycles(6);
    expect_done(slot_t'(10), 1'b0, 1'b0, 0);
    check(accepts == 0 && declines == 0, "stray answers counted");
    clear_seen();
  endtask

  // An accept whose slot waits behind other reports keeps its own id, whatever ids the responses
  // that arrive in the meantime carry. Slots 21 to 24 finish together with the offer in slot 30
  // (a response and a data flit each cycle), so that slot 30 reports after them.
  task automatic case_accept_waits();
    int stash_report = -1;
    int other_reports = 0;
    case_name = "accept waits to report";

    // Slot 20 reports last before the case
    send_job(0, plain_job(slot_t'(20), line_t'(42'h0ab_0020), agent_t'(2)));
    cycles(4);
    check(snoops.size() == 1, "plain snoop of slot 20 not sent");
    send_rsp(RSP_SNP_RESP, agent_t'(2), slot_t'(20), 8'h20);
    cycles(6);
    check(done_slots.size() == 1 && done_slots[0] == slot_t'(20), "slot 20 did not report");
    clear_seen();

    for (int slot = 21; slot <= 24; slot++) begin
      send_job(slot % 3, plain_job(slot_t'(slot), line_t'(42'h0ab_0000 + slot), agent_t'(slot - 19)));
    end
    send_job(0, offer(SNP_STASH_UNIQUE, slot_t'(30), line_t'(42'h0ab_0030), agent_t'(9)));
    cycles(8);
    check(snoops.size() == 5, $sformatf("%0d SNP flits, expected five", snoops.size()));
    check(dat_expect_o[21] && dat_expect_o[23], "plain snoop slots do not expect snoop data");
    snoops = {};

    put_rsp(RSP_STASH_ACCEPT, agent_t'(9), slot_t'(30), 8'h5a);
    put_snoop_data(agent_t'(2), slot_t'(21));
    cycles(1);
    put_rsp(RSP_SNP_RESP, agent_t'(3), slot_t'(22), 8'h22);
    put_snoop_data(agent_t'(4), slot_t'(23));
    cycles(1);
    put_rsp(RSP_SNP_RESP, agent_t'(5), slot_t'(24), 8'h24);
    cycles(12);

    check(done_slots.size() == 5, $sformatf("%0d done reports, expected five", done_slots.size()));
    foreach (done_slots[index]) begin
      if (done_slots[index] == slot_t'(30)) begin
        stash_report = index;
        check(done_summaries[index].stash_answered && done_summaries[index].stash_accept &&
              done_txns[index] == txn_t'(8'h5a),
              $sformatf("slot 30 answered %0b accept %0b id %0h, expected an accept with id 5a",
                        done_summaries[index].stash_answered, done_summaries[index].stash_accept,
                        done_txns[index]));
      end else if (done_slots[index] >= slot_t'(21) && done_slots[index] <= slot_t'(24)) begin
        other_reports++;
      end else begin
        fail($sformatf("report for slot %0d, which has no job", done_slots[index]));
      end
    end
    check(stash_report >= 0, "slot 30 did not report");
    check(other_reports == 4, $sformatf("%0d reports of slots 21 to 24, expected four", other_reports));
    check(stash_report != 0, "testbench: slot 30 reported first, so no response arrived while it waited");
    check(accepts == 1 && declines == 0, $sformatf("%0d accepts and %0d declines counted", accepts,
                                                   declines));
    check(errs.size() == 0, "a response of the case logged as an error");
    clear_seen();
  endtask

  // One precise sharer in either build's sharer field
  function automatic sharer_t one_sharer(agent_t agent);
    sharer_large_t pointers;
    if (!IsLarge) return sharer_t'(1) << agent;
    pointers = '0;
    pointers.ptr_valid[0] = 1'b1;
    pointers.payload[5:0] = 6'(agent);
    return sharer_t'(pointers);
  endfunction

  // Two precise sharers in either build's sharer field
  function automatic sharer_t two_sharers(agent_t first, agent_t second);
    sharer_large_t pointers;
    if (!IsLarge) return (sharer_t'(1) << first) | (sharer_t'(1) << second);
    pointers = '0;
    pointers.ptr_valid[1:0] = 2'b11;
    pointers.payload[5:0] = 6'(first);
    pointers.payload[11:6] = 6'(second);
    return sharer_t'(pointers);
  endfunction

  // Local snoops of a link snoop: the job names no requester and excludes nobody, so every holder
  // is snooped, agent 0 too, and the flits carry no forward fields
  task automatic case_link_job();
    line_t line = line_t'(42'h2a5_0011);
    slot_t slot = slot_t'(TrkEntries - 2);
    snoop_job_t job = '0;
    int unsigned got_owner = 0;
    int unsigned got_sharer = 0;
    case_name = "link snoop job";
    job.slot = slot;
    job.line = line;
    job.opcode = SNP_UNIQUE;
    job.include_owner = 1'b1;
    job.owner = agent_t'(0);
    job.include_sharers = 1'b1;
    job.sharers = one_sharer(agent_t'(6));
    send_job(1, job);
    cycles(6);
    check(snoops.size() == 2, $sformatf("%0d SNP flits, expected 2", snoops.size()));
    foreach (snoops[k]) begin
      check(snoops[k].opcode == SNP_UNIQUE && snoops[k].slot == slot && snoops[k].line == line &&
            snoops[k].fwd_agent == '0 && snoops[k].fwd_txn_id == '0,
            $sformatf("SNP flit %0d of the link snoop job", k));
      if (snoops[k].tgt == agent_t'(0)) got_owner++;
      if (snoops[k].tgt == agent_t'(6)) got_sharer++;
    end
    check(got_owner == 1 && got_sharer == 1, "owner and sharer not each snooped once");
    snoops = {};
    check(dat_expect_o[slot], "link snoop slot does not expect snoop data");

    // The owner answers with dirty data, the sharer without
    put_rsp(RSP_SNP_RESP, agent_t'(6), slot, 0);
    rsp_flit_i.state = ST_I;
    cycles(1);
    put_snoop_data(agent_t'(0), slot);
    dat_arrival_i.be_any = 1'b1;
    cycles(6);
    check(done_slots.size() == 1 && done_slots[0] == slot, "link snoop job not done");
    if (done_summaries.size() == 1) begin
      check(done_summaries[0].count == (AgentW + 1)'(2) && done_summaries[0].data_to_home &&
            done_summaries[0].dirty && !done_summaries[0].forwarded &&
            done_summaries[0].owner_kept == ST_I,
            $sformatf("summary %p", done_summaries[0]));
    end
    check(errs.size() == 0 && ack_slots.size() == 0, "event or CompAck on the link snoop job");
    clear_seen();

    // SNP_SHARED to the owner alone, which keeps S
    job = '0;
    job.slot = slot;
    job.line = line;
    job.opcode = SNP_SHARED;
    job.include_owner = 1'b1;
    job.owner = agent_t'(5);
    send_job(0, job);
    cycles(5);
    expect_snoop(SNP_SHARED, agent_t'(5), slot, line);
    put_rsp(RSP_SNP_RESP, agent_t'(5), slot, 0);
    rsp_flit_i.state = ST_S;
    cycles(6);
    check(done_summaries.size() == 1 && done_summaries[0].count == (AgentW + 1)'(1) &&
          done_summaries[0].owner_kept == ST_S && !done_summaries[0].data_to_home,
          "SNP_SHARED of a link snoop job not summarized");
    clear_seen();

    // No holder that can be snooped: done at once, with nothing counted
    agent_snoopable_i[5] = 1'b0;
    send_job(0, job);
    cycles(6);
    check(snoops.size() == 0 && done_slots.size() == 1 && done_summaries[0].count == '0,
          "job without a snoopable holder not done at once");
    agent_snoopable_i[5] = 1'b1;
    clear_seen();
  endtask

  // The owner is dirty when it sends data to the home, forwards M or keeps O. Only snoop data
  // with a byte enable counts as a line in the slot.
  task automatic answer_case(string name, slot_t slot, snp_op_e opcode, logic with_data,
                             rsp_op_e rsp_opcode, line_state_e kept, line_state_e passed,
                             logic be_any, logic dirty, logic dirty_data);
    line_t line = line_t'(42'h3c0_0000) + line_t'(slot);
    snoop_job_t job = plain_job(slot, line, agent_t'(4));
    case_name = name;
    job.opcode = opcode;
    job.fwd_agent = agent_t'(2);
    job.fwd_txn_id = txn_t'(8'h41);
    send_job(0, job);
    cycles(4);
    check(snoops.size() == 1 && snoops[0].opcode == opcode && snoops[0].tgt == agent_t'(4),
          "snoop of the owner not sent");
    snoops = {};

    if (with_data) begin
      put_snoop_data(agent_t'(4), slot);
      dat_arrival_i.state = kept;
      dat_arrival_i.fwd_state = passed;
      dat_arrival_i.be_any = be_any;
    end else begin
      put_rsp(rsp_opcode, agent_t'(4), slot, 0);
      rsp_flit_i.state = kept;
      rsp_flit_i.fwd_state = passed;
    end
    cycles(6);

    check(done_slots.size() == 1 && done_slots[0] == slot, "snoop job not done");
    if (done_summaries.size() == 1) begin
      check(done_summaries[0].dirty == dirty && done_summaries[0].dirty_data == dirty_data &&
            done_summaries[0].data_to_home == with_data && done_summaries[0].owner_kept == kept &&
            done_summaries[0].count == (AgentW + 1)'(1),
            $sformatf({"summary dirty %0b dirty_data %0b data %0b kept %s count %0d, ",
                       "expected %0b %0b %0b %s 1"},
                      done_summaries[0].dirty, done_summaries[0].dirty_data,
                      done_summaries[0].data_to_home, done_summaries[0].owner_kept.name(),
                      done_summaries[0].count, dirty, dirty_data, with_data, kept.name()));
    end
    check(errs.size() == 0, "answer logged as an error");
    clear_seen();
  endtask

  task automatic case_dirty();
    snoop_job_t job;
    answer_case("unique forward of M", slot_t'(40), SNP_UNIQUE_FWD, 1'b0, RSP_SNP_RESP_FWDED,
                ST_I, ST_M, 1'b0, 1'b1, 1'b0);
    answer_case("unique forward of E", slot_t'(41), SNP_UNIQUE_FWD, 1'b0, RSP_SNP_RESP_FWDED,
                ST_I, ST_E, 1'b0, 1'b0, 1'b0);
    answer_case("shared forward keeping O", slot_t'(42), SNP_SHARED_FWD, 1'b0, RSP_SNP_RESP_FWDED,
                ST_O, ST_S, 1'b0, 1'b1, 1'b0);
    answer_case("shared forward keeping S", slot_t'(43), SNP_SHARED_FWD, 1'b0, RSP_SNP_RESP_FWDED,
                ST_S, ST_S, 1'b0, 1'b0, 1'b0);
    answer_case("clean unique forward with data", slot_t'(44), SNP_UNIQUE_FWD_CLEAN, 1'b1,
                RSP_SNP_RESP, ST_I, ST_E, 1'b1, 1'b1, 1'b1);
    answer_case("snoop data with clear byte enables", slot_t'(45), SNP_UNIQUE, 1'b1, RSP_SNP_RESP,
                ST_I, ST_I, 1'b0, 1'b1, 1'b0);
    answer_case("response keeping O", slot_t'(46), SNP_SHARED, 1'b0, RSP_SNP_RESP, ST_O, ST_I,
                1'b0, 1'b1, 1'b0);
    answer_case("forwarded state of a plain response", slot_t'(47), SNP_UNIQUE, 1'b0, RSP_SNP_RESP,
                ST_I, ST_M, 1'b0, 1'b0, 1'b0);
    answer_case("clean invalidation", slot_t'(48), SNP_CLEAN_INVALID, 1'b0, RSP_SNP_RESP, ST_I,
                ST_I, 1'b0, 1'b0, 1'b0);

    // The state fields of a stash answer are ignored
    case_name = "stash answer keeping O";
    job = offer(SNP_STASH_SHARED, slot_t'(12), line_t'(42'h3c1_0000), agent_t'(5));
    send_job(1, job);
    cycles(4);
    expect_snoop(SNP_STASH_SHARED, agent_t'(5), slot_t'(12), line_t'(42'h3c1_0000));
    put_rsp(RSP_STASH_ACCEPT, agent_t'(5), slot_t'(12), 8'h61);
    rsp_flit_i.state = ST_O;
    rsp_flit_i.fwd_state = ST_M;
    cycles(6);
    expect_done(slot_t'(12), 1'b1, 1'b1, 8'h61);
    clear_seen();
  endtask

  // Only the owner's flit of a forwarding job names the requester. Every other flit, of the same
  // job or of a job with a plain opcode that carries the requester, has both fields zero.
  task automatic case_fwd_fields();
    snp_op_e plain_ops[4] = '{SNP_SHARED, SNP_CLEAN_SHARED, SNP_UNIQUE, SNP_CLEAN_INVALID};
    snp_op_e forward_ops[3] = '{SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN};
    snp_op_e plain;
    snoop_job_t job;
    int unsigned slot = 50;

    foreach (plain_ops[k]) begin
      case_name = $sformatf("%s with a requester", plain_ops[k].name());
      job = plain_job(slot_t'(slot), line_t'(42'h3d0_0000) + line_t'(slot), agent_t'(3));
      job.opcode = plain_ops[k];
      job.include_sharers = 1'b1;
      job.sharers = two_sharers(agent_t'(1), agent_t'(6));
      job.fwd_agent = agent_t'(2);
      job.fwd_txn_id = txn_t'(8'h77);
      send_job(k % 3, job);
      cycles(6);
      check(snoops.size() == 3, $sformatf("%0d SNP flits, expected 3", snoops.size()));
      foreach (snoops[n]) begin
        check(snoops[n].opcode == plain_ops[k] && snoops[n].slot == slot_t'(slot) &&
              snoops[n].fwd_agent == '0 && snoops[n].fwd_txn_id == '0,
              $sformatf("SNP %s to %0d fwd %0d/%0d, expected %s with zero fwd fields",
                        snoops[n].opcode.name(), snoops[n].tgt, snoops[n].fwd_agent,
                        snoops[n].fwd_txn_id, plain_ops[k].name()));
      end
      clear_seen();
      slot++;
    end

    foreach (forward_ops[k]) begin
      case_name = $sformatf("%s with sharers", forward_ops[k].name());
      plain = forward_ops[k] == SNP_SHARED_FWD ? SNP_SHARED : SNP_UNIQUE;
      job = plain_job(slot_t'(slot), line_t'(42'h3d0_0000) + line_t'(slot), agent_t'(3));
      job.opcode = forward_ops[k];
      job.include_sharers = 1'b1;
      job.sharers = two_sharers(agent_t'(1), agent_t'(6));
      job.fwd_agent = agent_t'(2);
      job.fwd_txn_id = txn_t'(8'h78);
      send_job(k % 3, job);
      cycles(6);
      check(snoops.size() == 3, $sformatf("%0d SNP flits, expected 3", snoops.size()));
      foreach (snoops[n]) begin
        if (snoops[n].tgt == agent_t'(3)) begin
          check(snoops[n].opcode == forward_ops[k] && snoops[n].fwd_agent == agent_t'(2) &&
                snoops[n].fwd_txn_id == txn_t'(8'h78),
                $sformatf("owner's SNP %s fwd %0d/%0d, expected %s fwd 2/120",
                          snoops[n].opcode.name(), snoops[n].fwd_agent, snoops[n].fwd_txn_id,
                          forward_ops[k].name()));
        end else begin
          check(snoops[n].opcode == plain && snoops[n].fwd_agent == '0 &&
                snoops[n].fwd_txn_id == '0,
                $sformatf("sharer %0d SNP %s fwd %0d/%0d, expected %s with zero fwd fields",
                          snoops[n].tgt, snoops[n].opcode.name(), snoops[n].fwd_agent,
                          snoops[n].fwd_txn_id, plain.name()));
        end
      end
      clear_seen();
      slot++;
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "snoop_stash";
    if (!$value$plusargs("label=%s", label)) label = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    init_done_i = 1'b0;
    agent_snoopable_i = '1;
    job_valid_i = '0;
    job_i = '0;
    snp_credit_i = 1'b0;
    rsp_valid_i = 1'b0;
    rsp_flit_i = '0;
    dat_arrival_valid_i = 1'b0;
    dat_arrival_i = '0;

    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    init_done_i = 1'b1;
    snp_credit_i = 1'b1;
    repeat (OutCreditMax - 1) @(negedge clk_i);
    cycles(RspInCredits + 4);
    clear_seen();

    case (test_name)
      "snoop_stash": begin
        case_accept();
        case_decline();
        case_internal_decline();
        case_stray_answer();
        case_accept_waits();
      end
      "snoop_link_job": case_link_job();
      "snoop_dirty": case_dirty();
      "snoop_fwd_fields": case_fwd_fields();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("TEST PASSED: %s", label);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %0d errors, first: %s", label, errors, first_error);
      $fatal(1, "test failed");
    end
  end

  // Cycle watchdog
  always @(posedge clk_i) begin
    if (now > 5000) begin
      $display("TEST FAILED: %s: cycle watchdog at %0d cycles, first error: %s", label, now,
               first_error);
      $fatal(1, "cycle watchdog");
    end
  end

endmodule
