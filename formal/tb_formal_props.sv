// Random stimulus for the property wrappers, so that their concurrent assertions run in simulation.
module tb_formal_props;
  import fb_pkg::*;

  localparam int unsigned Cycles = 6000;
  localparam int unsigned ResetAgain = 3000;  // second reset, in mid-traffic

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;

  always #5 clk_i = ~clk_i;

  // CLOCK AND RESET
  initial begin
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    wait (cycle == ResetAgain);
    @(posedge clk_i);
    rst_ni <= 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    wait (cycle == Cycles);
    $display("TEST PASSED: formal_props");
    $finish;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // FIFO AND ARBITER
  logic fifo_in_valid;
  logic [3:0] fifo_in_data;
  logic fifo_out_ready;
  logic fifo_pick;
  logic [3:0] arb_req;
  logic arb_take;
  logic arb_advance;

  // The arbiter is only advanced on a grant
  assign arb_advance = arb_take && (|u_arb.gnt);

  fb_fifo_props u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (fifo_in_valid),
    .in_data_i  (fifo_in_data),
    .out_ready_i(fifo_out_ready),
    .pick_i     (fifo_pick)
  );

  fb_rr_arb_props u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arb_req),
    .advance_i(arb_advance)
  );

  // LINK SNOOP QUEUE
  logic snq_push;
  logic [3:0] snq_data;
  logic snq_ready;
  logic snq_pick;

  fb_link_snq_props u_link_snq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (snq_push),
    .push_data_i(snq_data),
    .pop_ready_i(snq_ready),
    .pick_i     (snq_pick)
  );

  // COMBINATIONAL UNITS
  sharer_t sharers;
  agent_t agent;
  agent_t other;
  mig_t mig;
  logic mig_enable;
  logic [1:0] mig_threshold;
  logic [3:0] mig_events;
  logic [38:0] secded_data;
  logic [5:0] secded_first;
  logic [5:0] secded_second;

  fb_sharer_enc_props u_sharer (
    .clk_i     (clk_i),
    .sharers_i (sharers),
    .agent_i   (agent),
    .other_i   (other)
  );

  fb_migratory_props u_migratory (
    .clk_i             (clk_i),
    .mig_i             (mig),
    .enable_i          (mig_enable),
    .threshold_i       (mig_threshold),
    .dirty_read_i      (mig_events[0]),
    .upgrade_nonowner_i(mig_events[1]),
    .grant_i           (mig_events[2]),
    .wasted_grant_i    (mig_events[3])
  );

  fb_secded_props #(
    .DataW(24)
  ) u_secded_24 (
    .clk_i   (clk_i),
    .data_i  (secded_data[23:0]),
    .first_i (secded_first),
    .second_i(secded_second)
  );

  fb_secded_props #(
    .DataW(34)
  ) u_secded_34 (
    .clk_i   (clk_i),
    .data_i  (secded_data[33:0]),
    .first_i (secded_first),
    .second_i(secded_second)
  );

  fb_secded_props #(
    .DataW(39)
  ) u_secded_39 (
    .clk_i   (clk_i),
    .data_i  (secded_data),
    .first_i (secded_first),
    .second_i(secded_second)
  );

  // RSP OUT
  logic trk_valid;
  logic ing_valid;
  fb_rsp_flit_t trk_flit;
  fb_rsp_flit_t ing_flit;
  logic rsp_credit;

  fb_trk_rsp_props u_trk_rsp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .trk_valid_i (trk_valid),
    .trk_flit_i  (trk_flit),
    .ing_valid_i (ing_valid),
    .ing_flit_i  (ing_flit),
    .rsp_credit_i(rsp_credit)
  );

  // SNP OUT
  // One job per fresh slot from the first source, so that every job is legal.
  logic init_done;
  logic [2:0] job_valid;
  snoop_job_t [2:0] job;
  logic snp_credit;
  int unsigned next_slot;

  fb_snoop_props u_snoop (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (init_done),
    .agent_snoopable_i  ('1),
    .job_valid_i        (job_valid),
    .job_i              (job),
    .snp_credit_i       (snp_credit),
    .rsp_valid_i        (1'b0),
    .rsp_flit_i         ('0),
    .dat_arrival_valid_i(1'b0),
    .dat_arrival_i      ('0)
  );

  // DAT OUT
  logic send_valid;
  dat_send_t send;
  logic dat_credit;

  fb_databuf_props u_databuf (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done),
    .snoop_expect_i    ('0),
    .write_expect_i    ('0),
    .evict_expect_i    ('0),
    .atomic_expect_i   ('0),
    .dat_in_valid_i    (1'b0),
    .dat_in_flit_i     ('0),
    .dat_out_credit_i  (dat_credit),
    .clear_valid_i     ('0),
    .clear_slot_i      ('0),
    .send_valid_i      (send_valid),
    .send_i            (send),
    .mem_wr_valid_i    (1'b0),
    .mem_wr_slot_i     ('0),
    .mem_wr_beat_i     (1'b0),
    .mem_wr_data_i     ('0),
    .mem_rd_valid_i    (1'b0),
    .mem_rd_slot_i     ('0),
    .mem_rd_beat_i     (1'b0),
    .atom_rd_valid_i   (1'b0),
    .atom_rd_slot_i    ('0),
    .atom_rd_flit_i    (1'b0),
    .atom_wr_valid_i   (1'b0),
    .atom_wr_slot_i    ('0),
    .atom_wr_flit_i    (1'b0),
    .atom_wr_data_i    ('0),
    .atom_result_data_i('0),
    .atom_result_be_i  ('0)
  );

  // WRITE TABLE
  // Lines come from a set of four, so that writes and reads meet on one line.
  logic [1:0] wr_valid;
  mem_write_t [1:0] wr;
  logic job_ready;
  line_t read_line;
  logic aw_ready;
  logic b_valid;
  logic [WriteTableW-1:0] b_index;
  line_t watch_line;
  logic [WriteTableW-1:0] issued[$];

  fb_mem_wtable_props u_wtable (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_valid_i  (wr_valid),
    .wr_i        (wr),
    .job_ready_i (job_ready),
    .read_line_i (read_line),
    .read_issue_i(1'b0),
    .aw_ready_i  (aw_ready),
    .b_valid_i   (b_valid),
    .b_index_i   (b_index),
    .watch_line_i(watch_line)
  );

  // FABRIC CREDITS
  // Each channel's fabric holds OutCreditMax credits and gets one back per flit it takes.
  int unsigned rsp_owed;
  int unsigned snp_owed;
  int unsigned dat_owed;

  // Inputs are known from time zero, because the combinational wrappers check at every edge
  initial begin
    watch_line = line_t'($urandom_range(3));
    {fifo_in_valid, fifo_in_data, fifo_out_ready, fifo_pick, arb_req, arb_take} = '0;
    {snq_push, snq_data, snq_ready, snq_pick} = '0;
    {sharers, agent, other, mig, mig_enable, mig_threshold, mig_events} = '0;
    {secded_data, secded_first, secded_second} = '0;
    {trk_valid, ing_valid, trk_flit, ing_flit} = '0;
    {wr_valid, wr, job_ready, read_line, aw_ready, b_valid, b_index} = '0;
    {job_valid, job, send_valid, send, init_done} = '0;
    {rsp_credit, snp_credit, dat_credit} = '0;
  end

  // STIMULUS
  always @(posedge clk_i) begin
    fifo_in_valid  <= chance(60);
    fifo_in_data   <= 4'($urandom);
    fifo_out_ready <= chance(50);
    fifo_pick      <= chance(10);
    arb_req        <= 4'($urandom);
    arb_take       <= chance(70);
    snq_push       <= chance(60);
    snq_data       <= 4'($urandom);
    snq_ready      <= chance(50);
    snq_pick       <= chance(10);

    sharers       <= sharer_t'({$urandom, $urandom});
    agent         <= agent_t'($urandom);
    other         <= chance(30) ? agent_t'($urandom) : agent;
    mig           <= mig_t'($urandom);
    mig_enable    <= chance(50);
    mig_threshold <= 2'($urandom);
    mig_events    <= 4'($urandom);
    secded_data   <= 39'({$urandom, $urandom});
    secded_first  <= 6'($urandom);
    secded_second <= 6'($urandom);

    trk_valid <= chance(50);
    trk_flit  <= fb_rsp_flit_t'({$urandom, $urandom, $urandom, $urandom});

    // The ingress holds a refused flit, as fb_trk_rsp expects of it
    if (!(ing_valid && !u_trk_rsp.ing_ready)) begin
      ing_valid <= chance(50);
      ing_flit  <= fb_rsp_flit_t'({$urandom, $urandom, $urandom, $urandom});
    end

    wr_valid  <= 2'($urandom);
    wr[0]     <= '{slot: slot_t'($urandom_range(NumSlots - 1)), line: line_t'($urandom_range(3)),
                   strobed: 1'($urandom)};
    wr[1]     <= '{slot: slot_t'($urandom_range(NumSlots - 1)), line: line_t'($urandom_range(3)),
                   strobed: 1'($urandom)};
    job_ready <= chance(80);
    read_line <= line_t'($urandom_range(3));
    aw_ready  <= chance(60);
  end

  // Credit returns and fabric bookkeeping
  always @(posedge clk_i) begin
    logic rsp_give;
    logic snp_give;
    logic dat_give;
    rsp_give = (rsp_owed != 0) && chance(40);
    snp_give = (snp_owed != 0) && chance(40);
    dat_give = (dat_owed != 0) && chance(40);
    if (!rst_ni) begin
      rsp_owed   <= OutCreditMax;
      snp_owed   <= OutCreditMax;
      dat_owed   <= OutCreditMax;
      rsp_credit <= 1'b0;
      snp_credit <= 1'b0;
      dat_credit <= 1'b0;
    end else begin
      rsp_credit <= rsp_give;
      snp_credit <= snp_give;
      dat_credit <= dat_give;
      rsp_owed <= rsp_owed - int'(rsp_give) + int'(u_trk_rsp.rsp_valid);
      snp_owed <= snp_owed - int'(snp_give) + int'(u_snoop.snp_valid);
      dat_owed <= dat_owed - int'(dat_give) + int'(u_databuf.dat_out_valid_o);
    end
  end

  // Snoop jobs and data sends
  always @(posedge clk_i) begin
    job_valid  <= '0;
    send_valid <= 1'b0;
    if (!rst_ni) begin
      next_slot <= 0;
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
      if (next_slot < NumSlots && chance(10)) begin
        job_valid[0]          <= 1'b1;
        job[0]                <= '0;
        job[0].slot           <= slot_t'(next_slot);
        job[0].line           <= line_t'($urandom);
        job[0].opcode         <= snp_op_e'($urandom_range(4));
        job[0].broadcast      <= chance(10);
        job[0].include_owner  <= 1'b1;
        job[0].include_sharers <= chance(50);
        job[0].owner          <= agent_t'($urandom);
        job[0].sharers        <= sharer_t'($urandom);
        next_slot             <= next_slot + 1;
      end
      if (chance(30)) begin
        send_valid <= 1'b1;
        send       <= '0;
        send.slot  <= slot_t'($urandom_range(NumSlots - 1));
        send.tgt   <= agent_t'($urandom);
      end
    end
  end

  // Memory side of the write table: B for a random accepted write
  always @(posedge clk_i) begin
    b_valid <= 1'b0;
    if (!rst_ni) begin
      issued.delete();
    end else begin
      if (u_wtable.aw_valid && aw_ready) begin
        issued.push_back(u_wtable.aw_index);
      end
      if (issued.size() != 0 && chance(20)) begin
        int unsigned pick;
        pick = $urandom_range(issued.size() - 1);
        b_valid <= 1'b1;
        b_index <= issued[pick];
        issued.delete(pick);
      end
    end
  end

endmodule
