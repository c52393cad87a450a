// P0 choice among the three operation sources of one SF pipe.
module fb_sf_arb
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [3:0] sweep_share_i,
  input logic open_i,  // initialization done
  input logic bank_write_i,  // P5 writes bank_i in this cycle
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

  output logic valid_o,
  output pipe_op_t op_o
);

  localparam int unsigned ShareCountW = 4;
  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceHi = 0;
  localparam int unsigned SourceSweep = 1;
  localparam int unsigned SourceLo = 2;

  typedef struct packed {
    logic [BankRowW-1:0] row;
    logic [BankW-1:0] bank;
    logic parity;
  } set_fields_t;

  logic [NumSources-1:0] in_valid;
  pipe_op_t [NumSources-1:0] in_op;
  logic [NumSources-1:0] ready;
  logic [NumSources-1:0] held_q;  // accepted, not yet issued
  pipe_op_t [NumSources-1:0] held_op_q;
  pipe_op_t [NumSources-1:0] cand_op;
  set_fields_t [NumSources-1:0] cand_fields;
  logic [NumSources-1:0] cand_open;
  logic [NumSources-1:0] grant;
  logic sweep_turn;
  logic [ShareCountW-1:0] share_count_q;

  assign in_valid[SourceHi] = hi_valid_i;
  assign in_valid[SourceSweep] = sweep_valid_i;
  assign in_valid[SourceLo] = lo_valid_i;
  assign in_op[SourceHi] = hi_op_i;
  assign in_op[SourceSweep] = sweep_op_i;
  assign in_op[SourceLo] = lo_op_i;

  // HOLD REGISTERS
  // A source is ready whenever its hold register is empty, so ready comes from registers only.
  // An accepted operation that loses the P0 slot waits in the hold register and goes ahead of
  // the next operation of its source.
  assign ready = open_i ? ~held_q : '0;

  assign hi_ready_o = ready[SourceHi];
  assign sweep_ready_o = ready[SourceSweep];
  assign lo_ready_o = ready[SourceLo];

  // BANK CONFLICT
  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      cand_op[source] = held_q[source] ? held_op_q[source] : in_op[source];
      cand_fields[source] = set_fields_t'(line_set(cand_op[source].req.line));
      cand_open[source] = open_i && (held_q[source] || in_valid[source]) &&
                          !(bank_write_i && (cand_fields[source].bank == bank_i));
    end
  end

  // PRIORITY
  // The sweep goes ahead of waiting lookups once sweep_share cycles have passed
  // since its last slot, so a share of 0 or 1 lets it win every time.
  assign sweep_turn = ({1'b0, share_count_q} + 1'b1) >= {1'b0, sweep_share_i};

  assign grant[SourceHi] = cand_open[SourceHi];
  assign grant[SourceSweep] = !cand_open[SourceHi] && cand_open[SourceSweep] &&
                              (sweep_turn || !cand_open[SourceLo]);
  assign grant[SourceLo] = !cand_open[SourceHi] && !grant[SourceSweep] && cand_open[SourceLo];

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
      for (int unsigned source = 0; source < NumSources; source++) begin
        if (grant[source]) begin
          held_q[source] <= 1'b0;
        end else if (in_valid[source] && ready[source]) begin
          held_q[source] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (!held_q[source]) begin
        held_op_q[source] <= in_op[source];
      end
    end
  end

  // ISSUE
  always_comb begin
    op_o = cand_op[SourceLo];
    if (grant[SourceHi]) begin
      op_o = cand_op[SourceHi];
    end else if (grant[SourceSweep]) begin
      op_o = cand_op[SourceSweep];
    end
  end

  assign valid_o = |grant;

  logic unused_fields;

  always_comb begin
    unused_fields = 1'b0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      unused_fields ^= ^{cand_fields[source].row, cand_fields[source].parity};
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_i |-> !(|grant) && !(|ready));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(held_q & ready)));

  for (genvar source = 0; source < NumSources; source++) begin : g_source_checks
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
