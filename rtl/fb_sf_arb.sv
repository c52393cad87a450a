// P0 choice among the four operation sources of one SF pipe.
module fb_sf_arb
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [3:0] sweep_share_i,
  input logic open_i,  // no initialization write left to reach a macro
  input logic bank_write_i,  // P5 loads the pin registers of bank_i in this cycle
  input logic [BankW-1:0] bank_i,

  input logic hi_valid_i,
  input pipe_op_t hi_op_i,
  output logic hi_ready_o,
  input logic sweep_valid_i,
  input pipe_op_t sweep_op_i,
  output logic sweep_ready_o,
  input logic lo_valid_i,
  input pipe_op_t lo_op_i,
  output logic lo_ready_o,
  input logic admit_valid_i,  // a request is admitted in this cycle, late
  input logic admit_ok_i,  // and it is of this pipe and the tracker has an entry for it
  input pipe_op_t admit_op_i,

  output logic valid_o,
  output pipe_op_t op_o,
  output logic admit_o,  // the admitted request won
  output logic [BanksPerPipe-1:0] read_banks_o,  // bank read by op_o, one-hot
  output logic [BanksPerPipe-1:0][BankRowW-1:0] read_rows_o  // row for each bank that reads
);

  localparam int unsigned ShareCountW = 4;
  localparam int unsigned NumSources = 4;
  localparam int unsigned NumHeld = 3;  // sources with a hold register
  localparam int unsigned SourceHi = 0;
  localparam int unsigned SourceSweep = 1;
  localparam int unsigned SourceLo = 2;
  localparam int unsigned SourceAdmit = 3;
  // The issue ports of the tracker leave logic, so their operations are captured at the border
  // and reach the choice one cycle later, from the hold register only. The sweep leaves a register
  // of the sweep engine and is chosen in the cycle it is offered.
  localparam logic [NumHeld-1:0] Captured = 3'b101;

  typedef struct packed {
    logic [BankRowW-1:0] row;
    logic [BankW-1:0] bank;
    logic parity;
  } set_fields_t;

  logic [NumSources-1:0] in_valid;
  pipe_op_t [NumSources-1:0] in_op;
  logic [NumHeld-1:0] ready;
  logic [NumHeld-1:0] held_q;  // accepted, not yet issued
  pipe_op_t [NumHeld-1:0] held_op_q;
  logic [NumHeld-1:0] next_q;  // a captured source's second operation, behind held_q
  pipe_op_t [NumHeld-1:0] next_op_q;
  logic [NumHeld-1:0] accept;
  logic [NumSources-1:0] cand_present;
  pipe_op_t [NumSources-1:0] cand_op;
  set_fields_t [NumSources-1:0] cand_fields;
  logic [NumSources-1:0] cand_open;
  logic [NumSources-1:0][BanksPerPipe-1:0] cand_banks;
  logic [NumSources-1:0] grant;
  set_fields_t issue_fields;
  logic sweep_turn;
  logic [ShareCountW-1:0] share_count_q;
  logic admit_open;  // the admitted request could take P0, were it valid
  logic admit_wins;  // and it would win
  (* dont_touch *) logic admit_take;  // it is valid and takes P0
  logic sweep_first;  // the sweep's grant, were no request admitted

  assign in_valid[SourceHi] = hi_valid_i;
  assign in_valid[SourceSweep] = sweep_valid_i;
  assign in_valid[SourceLo] = lo_valid_i;
  assign in_valid[SourceAdmit] = admit_valid_i && admit_ok_i;
  assign in_op[SourceHi] = hi_op_i;
  assign in_op[SourceSweep] = sweep_op_i;
  assign in_op[SourceLo] = lo_op_i;
  assign in_op[SourceAdmit] = admit_op_i;

  // HOLD REGISTERS
  // Ready comes from registers only. The sweep is ready whenever its hold register is empty. An
  // accepted sweep operation that loses the P0 slot waits in the hold register and goes ahead of
  // the next one. A captured source (the issue ports) is ready while its second register is
  // empty: its operation goes to the hold register, or behind it when that one waits, and only
  // the hold register is a candidate, so a source that wins every cycle still sends one operation
  // a cycle. The admitted request has no register and is simply not taken.
  assign ready = open_i ? ((Captured & ~next_q) | (~Captured & ~held_q)) : '0;
  assign accept = in_valid[NumHeld-1:0] & ready;

  assign hi_ready_o = ready[SourceHi];
  assign sweep_ready_o = ready[SourceSweep];
  assign lo_ready_o = ready[SourceLo];

  always_comb begin
    for (int unsigned source = 0; source < NumHeld; source++) begin
      if (Captured[source]) begin
        cand_present[source] = held_q[source];
        cand_op[source] = held_op_q[source];
      end else begin
        cand_present[source] = held_q[source] || in_valid[source];
        cand_op[source] = held_q[source] ? held_op_q[source] : in_op[source];
      end
    end
    cand_present[SourceAdmit] = in_valid[SourceAdmit];
    cand_op[SourceAdmit] = in_op[SourceAdmit];
  end

  // BANK CONFLICT
  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      cand_fields[source] = set_fields_t'(line_set(cand_op[source].req.line));
      cand_banks[source] = '0;
      cand_banks[source][cand_fields[source].bank] = 1'b1;
      cand_open[source] = open_i && cand_present[source] &&
                          !(bank_write_i && (cand_fields[source].bank == bank_i));
    end
  end

  // PRIORITY
  // The sweep goes ahead of waiting lookups once sweep_share cycles have passed
  // since its last slot, so a share of 0 or 1 lets it win every time. The admitted
  // request counts as a waiting lookup.
  // Its valid comes late from the ingress, so the choice is made without it and the valid only
  // selects at the end: the admitted request takes P0 where it would win, and the sweep, which
  // alone it can put off, then waits.
  assign sweep_turn = ({1'b0, share_count_q} + 1'b1) >= {1'b0, sweep_share_i};
  assign admit_open = admit_ok_i && open_i &&
                      !(bank_write_i && (cand_fields[SourceAdmit].bank == bank_i));
  assign admit_wins = admit_open && !cand_open[SourceHi] && !cand_open[SourceLo] &&
                      !(cand_open[SourceSweep] && sweep_turn);
  assign admit_take = admit_valid_i && admit_wins;
  assign sweep_first = !cand_open[SourceHi] && cand_open[SourceSweep] &&
                       (sweep_turn || !cand_open[SourceLo]);

  assign grant[SourceHi] = cand_open[SourceHi];
  assign grant[SourceSweep] = sweep_first && !admit_take;
  assign grant[SourceLo] = !cand_open[SourceHi] && !sweep_first && cand_open[SourceLo];
  assign grant[SourceAdmit] = admit_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_count_q <= '0;
    end else if (grant[SourceSweep]) begin
      share_count_q <= '0;
    end else if (share_count_q != '1) begin
      share_count_q <= share_count_q + 1'b1;
    end
  end

  // A captured source's hold register takes the operation behind it when it is granted, else
  // the accepted operation, and the second register takes an accepted operation while the hold
  // register waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      next_q <= '0;
    end else begin
      for (int unsigned source = 0; source < NumHeld; source++) begin
        if (Captured[source]) begin
          if (grant[source] || !held_q[source]) begin
            held_q[source] <= next_q[source] || accept[source];
            next_q[source] <= 1'b0;
          end else if (accept[source]) begin
            next_q[source] <= 1'b1;
          end
        end else begin
          next_q[source] <= 1'b0;
          if (grant[source]) begin
            held_q[source] <= 1'b0;
          end else if (accept[source]) begin
            held_q[source] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < NumHeld; source++) begin
      if (Captured[source]) begin
        if (grant[source] || !held_q[source]) begin
          held_op_q[source] <= next_q[source] ? next_op_q[source] : in_op[source];
        end
        if (!next_q[source]) begin
          next_op_q[source] <= in_op[source];
        end
      end else if (!held_q[source]) begin
        held_op_q[source] <= in_op[source];
      end
    end
  end

  // ISSUE
  // The choice without the admitted request, then the admitted request over it
  pipe_op_t first_op;

  always_comb begin
    first_op = cand_op[SourceAdmit];
    if (grant[SourceHi]) begin
      first_op = cand_op[SourceHi];
    end else if (sweep_first) begin
      first_op = cand_op[SourceSweep];
    end else if (grant[SourceLo]) begin
      first_op = cand_op[SourceLo];
    end
  end

  assign op_o = admit_take ? cand_op[SourceAdmit] : first_op;
  assign valid_o = grant[SourceHi] || sweep_first || grant[SourceLo] || admit_take;
  assign admit_o = admit_take;

  // PIN REGISTER COPY
  // The macro pin registers get a copy of the bank check and the priority of their own, and
  // take the bank and row straight from the candidates. The late candidates then reach those
  // registers without the load of the wide op mux. dont_touch keeps synthesis from joining the
  // copy with the original.
  (* dont_touch *) logic [NumSources-1:0] read_open;
  (* dont_touch *) logic [NumSources-1:0] read_grant;
  (* dont_touch *) logic read_admit_wins;
  logic read_sweep_first;
  logic [BanksPerPipe-1:0] first_banks;

  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      read_open[source] = open_i && !(bank_write_i && (cand_fields[source].bank == bank_i));
    end
    for (int unsigned source = 0; source < NumHeld; source++) begin
      read_open[source] = read_open[source] && cand_present[source];
    end
    read_open[SourceAdmit] = read_open[SourceAdmit] && admit_ok_i;
  end

  assign read_admit_wins = read_open[SourceAdmit] && !read_open[SourceHi] && !read_open[SourceLo] &&
                           !(read_open[SourceSweep] && sweep_turn);
  assign read_sweep_first = !read_open[SourceHi] && read_open[SourceSweep] &&
                            (sweep_turn || !read_open[SourceLo]);
  assign read_grant[SourceHi] = read_open[SourceHi];
  assign read_grant[SourceSweep] = read_sweep_first && !(admit_valid_i && read_admit_wins);
  assign read_grant[SourceLo] = !read_open[SourceHi] && !read_sweep_first && read_open[SourceLo];
  assign read_grant[SourceAdmit] = admit_valid_i && read_admit_wins;

  always_comb begin
    first_banks = '0;
    for (int unsigned source = 0; source < NumHeld; source++) begin
      if (source == SourceSweep) begin
        first_banks |= read_sweep_first ? cand_banks[source] : '0;
      end else begin
        first_banks |= read_grant[source] ? cand_banks[source] : '0;
      end
    end
  end

  assign read_banks_o = (admit_valid_i && read_admit_wins) ? cand_banks[SourceAdmit] : first_banks;

  // ROW OF EACH BANK
  // A bank takes the row of its own highest candidate, without the bank conflict and the
  // grants of other banks, which only decide whether the bank reads at all. Where the bank
  // reads, the winner is that candidate: the issue port goes ahead of the sweep when both
  // aim at the bank and the sweep has no turn, and the admitted request only when nothing
  // else aims at it.
  // The admitted request's valid only decides between it and a sweep without its turn.
  logic [NumSources-1:0][BanksPerPipe-1:0] aims;
  logic [BanksPerPipe-1:0] sweep_yields;

  always_comb begin
    for (int unsigned source = 0; source < NumHeld; source++) begin
      aims[source] = cand_present[source] ? cand_banks[source] : '0;
    end
    aims[SourceAdmit] = admit_ok_i ? cand_banks[SourceAdmit] : '0;
    for (int unsigned bank = 0; bank < BanksPerPipe; bank++) begin
      sweep_yields[bank] = admit_valid_i && aims[SourceAdmit][bank] && !sweep_turn &&
                           !aims[SourceHi][bank] && !aims[SourceLo][bank];
      if (aims[SourceHi][bank]) begin
        read_rows_o[bank] = cand_fields[SourceHi].row;
      end else if (aims[SourceSweep][bank] && (sweep_turn || !aims[SourceLo][bank]) &&
                   !sweep_yields[bank]) begin
        read_rows_o[bank] = cand_fields[SourceSweep].row;
      end else if (aims[SourceLo][bank]) begin
        read_rows_o[bank] = cand_fields[SourceLo].row;
      end else begin
        read_rows_o[bank] = cand_fields[SourceAdmit].row;
      end
    end
  end

  assign issue_fields = set_fields_t'(line_set(op_o.req.line));

  logic unused_fields;

  always_comb begin
    unused_fields = issue_fields.parity;
    for (int unsigned source = 0; source < NumSources; source++) begin
      unused_fields ^= cand_fields[source].parity;
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_grant == grant);

  // the pin registers get the set of the op that goes to PA
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o |-> $onehot(read_banks_o) && read_banks_o[issue_fields.bank] &&
                   (read_rows_o[issue_fields.bank] == issue_fields.row));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> (read_banks_o == '0));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_i |-> !(|grant) && !(|ready));


  // the admitted request goes only when no other source can
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant[SourceAdmit] |-> in_valid[SourceAdmit] &&
                   !cand_open[SourceHi] && !cand_open[SourceLo]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant[SourceAdmit] && cand_open[SourceSweep] |-> !sweep_turn);

  // the sweep waits for a valid admitted request only without its turn and with no lookup open
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant[SourceSweep] == (!cand_open[SourceHi] && cand_open[SourceSweep] &&
                                          (sweep_turn || !(cand_open[SourceLo] ||
                                                           cand_open[SourceAdmit]))));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant[SourceAdmit] == (!cand_open[SourceHi] && !grant[SourceSweep] &&
                                          !cand_open[SourceLo] && cand_open[SourceAdmit]));

  for (genvar source = 0; source < NumHeld; source++) begin : g_source_checks
    if (Captured[source]) begin : g_captured
      // an accepted operation goes to the hold register, or behind it while that one waits
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       accept[source] && (grant[source] || !held_q[source]) && !next_q[source] |=>
                       held_q[source] && (held_op_q[source] === $past(in_op[source])));

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       accept[source] && held_q[source] && !grant[source] |=>
                       next_q[source] && (next_op_q[source] === $past(in_op[source])));

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       next_q[source] && grant[source] |=>
                       held_q[source] && (held_op_q[source] === $past(next_op_q[source])));

      assert property (@(posedge clk_i) disable iff (!rst_ni) next_q[source] |-> held_q[source]);

      assert property (@(posedge clk_i) disable iff (!rst_ni) !(next_q[source] && ready[source]));

      assert property (@(posedge clk_i) disable iff (!rst_ni) grant[source] |-> held_q[source]);
    end else begin : g_direct
      // an accepted operation that loses the slot waits, unchanged, in its hold register
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       in_valid[source] && ready[source] && !grant[source] |=>
                       held_q[source] && (held_op_q[source] === $past(in_op[source])));

      assert property (@(posedge clk_i) disable iff (!rst_ni) !(held_q[source] && ready[source]));

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       grant[source] |-> held_q[source] || (in_valid[source] && ready[source]));
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     held_q[source] && !grant[source] |=>
                     held_q[source] && $stable(held_op_q[source]));
  end

endmodule
