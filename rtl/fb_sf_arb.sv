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

  logic hi_open;
  logic sweep_open;
  logic lo_open;
  logic sweep_turn;
  logic [ShareCountW-1:0] share_count_q;

  typedef struct packed {
    logic [BankRowW-1:0] row;
    logic [BankW-1:0] bank;
    logic parity;
  } set_fields_t;

  set_fields_t hi_fields;
  set_fields_t sweep_fields;
  set_fields_t lo_fields;

  assign hi_fields = set_fields_t'(line_set(hi_op_i.req.line));
  assign sweep_fields = set_fields_t'(line_set(sweep_op_i.req.line));
  assign lo_fields = set_fields_t'(line_set(lo_op_i.req.line));

  // BANK CONFLICT
  assign hi_open = open_i && !(bank_write_i && (hi_fields.bank == bank_i));
  assign sweep_open = open_i && !(bank_write_i && (sweep_fields.bank == bank_i));
  assign lo_open = open_i && !(bank_write_i && (lo_fields.bank == bank_i));

  // PRIORITY
  // The sweep goes ahead of waiting lookups once sweep_share cycles have passed
  // since its last slot, so a share of 0 or 1 lets it win every time.
  assign sweep_turn = ({1'b0, share_count_q} + 1'b1) >= {1'b0, sweep_share_i};

  assign hi_ready_o = hi_valid_i && hi_open;
  assign sweep_ready_o = !hi_ready_o && sweep_valid_i && sweep_open &&
                         (sweep_turn || !(lo_valid_i && lo_open));
  assign lo_ready_o = !hi_ready_o && !sweep_ready_o && lo_valid_i && lo_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_count_q <= '0;
    end else if (sweep_ready_o) begin
      share_count_q <= '0;
    end else if (share_count_q != '1) begin
      share_count_q <= share_count_q + 1'b1;
    end
  end

  always_comb begin
    op_o = lo_op_i;
    if (hi_ready_o) begin
      op_o = hi_op_i;
    end else if (sweep_ready_o) begin
      op_o = sweep_op_i;
    end
  end

  assign valid_o = hi_ready_o || sweep_ready_o || lo_ready_o;

  logic unused_fields;

  assign unused_fields = ^{hi_fields.row, hi_fields.parity, sweep_fields.row, sweep_fields.parity,
                           lo_fields.row, lo_fields.parity};

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hi_ready_o, sweep_ready_o, lo_ready_o}
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !open_i |-> !(hi_ready_o || sweep_ready_o || lo_ready_o));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(hi_ready_o && !hi_valid_i) && !(sweep_ready_o && !sweep_valid_i) &&
                   !(lo_ready_o && !lo_valid_i));

endmodule
