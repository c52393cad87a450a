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
  input logic admit_valid_i,  // admitted request of this pipe, offered for this cycle only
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
  logic [NumSources-1:0] cand_present;
  pipe_op_t [NumSources-1:0] cand_op;
  set_fields_t [NumSources-1:0] cand_fields;
  logic [NumSources-1:0] cand_open;
  logic [NumSources-1:0][BanksPerPipe-1:0] cand_banks;
  logic [NumSources-1:0] grant;
  set_fields_t issue_fields;
  logic lookup_waits;
  logic sweep_turn;
  logic [ShareCountW-1:0] share_count_q;

  assign in_valid[SourceHi] = hi_valid_i;
  assign in_valid[SourceSweep] = sweep_valid_i;
  assign in_valid[SourceLo] = lo_valid_i;
  assign in_valid[SourceAdmit] = admit_valid_i;
  assign in_op[SourceHi] = hi_op_i;
  assign in_op[SourceSweep] = sweep_op_i;
  assign in_op[SourceLo] = lo_op_i;
  assign in_op[SourceAdmit] = admit_op_i;

  // HOLD REGISTERS
  // A source is ready whenever its hold register is empty, so ready comes from registers only.
  // An accepted operation that loses the P0 slot waits in the hold register and goes ahead of
  // the next operation of its source. The admitted request has none and is simply not taken.
  assign ready = open_i ? ~held_q : '0;

  assign hi_ready_o = ready[SourceHi];
  assign sweep_ready_o = ready[SourceSweep];
  assign lo_ready_o = ready[SourceLo];

  always_comb begin
    for (int unsigned source = 0; source < NumHeld; source++) begin
      cand_present[source] = held_q[source] || in_valid[source];
      cand_op[source] = held_q[source] ? held_op_q[source] : in_op[source];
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
  assign sweep_turn = ({1'b0, share_count_q} + 1'b1) >= {1'b0, sweep_share_i};
  assign lookup_waits = cand_open[SourceLo] || cand_open[SourceAdmit];

  assign grant[SourceHi] = cand_open[SourceHi];
  assign grant[SourceSweep] = !cand_open[SourceHi] && cand_open[SourceSweep] &&
                              (sweep_turn || !lookup_waits);
  assign grant[SourceLo] = !cand_open[SourceHi] && !grant[SourceSweep] && cand_open[SourceLo];
  assign grant[SourceAdmit] = !cand_open[SourceHi] && !grant[SourceSweep] &&
                              !cand_open[SourceLo] && cand_open[SourceAdmit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_count_q <= '0;
    end else if (grant[SourceSweep]) begin
      share_count_q <= '0;
    end else if (share_count_q != '1) begin
      share_count_q <= share_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned source = 0; source < NumHeld; source++) begin
        if (grant[source]) begin
          held_q[source] <= 1'b0;
        end else if (in_valid[source] && ready[source]) begin
          held_q[source] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < NumHeld; source++) begin
      if (!held_q[source]) begin
        held_op_q[source] <= in_op[source];
      end
    end
  end

  // ISSUE
  always_comb begin
    op_o = cand_op[SourceAdmit];
    if (grant[SourceHi]) begin
      op_o = cand_op[SourceHi];
    end else if (grant[SourceSweep]) begin
      op_o = cand_op[SourceSweep];
    end else if (grant[SourceLo]) begin
      op_o = cand_op[SourceLo];
    end
  end

  assign valid_o = |grant;
  assign admit_o = grant[SourceAdmit];

  // PIN REGISTER COPY
  // The macro pin registers get a copy of the bank check and the priority of their own, and
  // take the bank and row straight from the candidates. The late candidates then reach those
  // registers without the load of the wide op mux. dont_touch keeps synthesis from joining the
  // copy with the original.
  (* dont_touch *) logic [NumSources-1:0] read_open;
  (* dont_touch *) logic [NumSources-1:0] read_grant;

  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      read_open[source] = open_i && cand_present[source] &&
                          !(bank_write_i && (cand_fields[source].bank == bank_i));
    end
  end

  assign read_grant[SourceHi] = read_open[SourceHi];
  assign read_grant[SourceSweep] = !read_open[SourceHi] && read_open[SourceSweep] &&
                                   (sweep_turn || !(read_open[SourceLo] || read_open[SourceAdmit]));
  assign read_grant[SourceLo] = !read_open[SourceHi] && !read_grant[SourceSweep] &&
                                read_open[SourceLo];
  assign read_grant[SourceAdmit] = !read_open[SourceHi] && !read_grant[SourceSweep] &&
                                   !read_open[SourceLo] && read_open[SourceAdmit];

  always_comb begin
    read_banks_o = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      read_banks_o |= read_grant[source] ? cand_banks[source] : '0;
    end
  end

  // ROW OF EACH BANK
  // A bank takes the row of its own highest candidate, without the bank conflict and the
  // grants of other banks, which only decide whether the bank reads at all. Where the bank
  // reads, the winner is that candidate: the issue port goes ahead of the sweep when both
  // aim at the bank and the sweep has no turn, and the admitted request only when nothing
  // else aims at it.
  logic [NumSources-1:0][BanksPerPipe-1:0] aims;

  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      aims[source] = cand_present[source] ? cand_banks[source] : '0;
    end
    for (int unsigned bank = 0; bank < BanksPerPipe; bank++) begin
      if (aims[SourceHi][bank]) begin
        read_rows_o[bank] = cand_fields[SourceHi].row;
      end else if (aims[SourceSweep][bank] &&
                   (sweep_turn || !(aims[SourceLo][bank] || aims[SourceAdmit][bank]))) begin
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

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(held_q & ready)));

  // the admitted request goes only when no other source can
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant[SourceAdmit] |-> in_valid[SourceAdmit] &&
                   !cand_open[SourceHi] && !cand_open[SourceLo]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant[SourceAdmit] && cand_open[SourceSweep] |-> !sweep_turn);

  for (genvar source = 0; source < NumHeld; source++) begin : g_source_checks
    // an accepted operation that loses the slot waits, unchanged, in its hold register
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_valid[source] && ready[source] && !grant[source] |=>
                     held_q[source] && (held_op_q[source] === $past(in_op[source])));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     held_q[source] && !grant[source] |=>
                     held_q[source] && $stable(held_op_q[source]));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     grant[source] |-> held_q[source] || (in_valid[source] && ready[source]));
  end

endmodule
