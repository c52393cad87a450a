// Far-atomic arithmetic on one 16-byte chunk of a line.
module fb_atomic_alu
  import fb_pkg::*;
(
  input  atomic_op_e op_i,
  input  logic dword_i,  // 64-bit operand when set
  input  logic [3:0] offset_i,  // byte offset inside the chunk
  input  logic [127:0] old_i,  // chunk before the atomic
  input  logic [127:0] operand_i,  // chunk as the operand flit left it
  output logic [127:0] new_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned DwordW = 64;
  localparam int unsigned HighW = DwordW - WordW + 1;  // high half of a compare, with the sign

  // LANE SELECT
  // The operand is naturally aligned, and a compare-swap is aligned to twice its size,
  // so the low offset bits are ignored.
  logic is_cas;
  logic [1:0] word_lane;
  logic dword_lane;
  logic [1:0] swap_word_lane;

  assign is_cas         = op_i == ATOMIC_CAS;
  assign word_lane      = {offset_i[3], offset_i[2] && !is_cas};
  assign dword_lane     = offset_i[3] && !is_cas;
  assign swap_word_lane = {offset_i[3], 1'b1};

  logic [DwordW-1:0] old_value;
  logic [DwordW-1:0] operand;
  logic [DwordW-1:0] swap_value;

  always_comb begin
    if (dword_i) begin
      old_value  = old_i[dword_lane*DwordW+:DwordW];
      operand    = operand_i[dword_lane*DwordW+:DwordW];
      swap_value = operand_i[DwordW+:DwordW];
    end else begin
      old_value  = DwordW'(old_i[word_lane*WordW+:WordW]);
      operand    = DwordW'(operand_i[word_lane*WordW+:WordW]);
      swap_value = DwordW'(operand_i[swap_word_lane*WordW+:WordW]);
    end
  end

  // COMPARE AND ADD
  logic [DwordW:0] old_ext;  // one extra bit carries the sign for signed compares
  logic [DwordW:0] operand_ext;
  logic is_signed;
  logic operand_less;
  logic operand_greater;
  logic equal;
  logic [DwordW-1:0] sum;

  assign is_signed   = (op_i == ATOMIC_SMIN) || (op_i == ATOMIC_SMAX);
  assign old_ext     = dword_i ? {is_signed && old_value[DwordW-1], old_value}
                               : {{(DwordW - WordW + 1){is_signed && old_value[WordW-1]}}, old_value[WordW-1:0]};
  assign operand_ext = dword_i ? {is_signed && operand[DwordW-1], operand}
                               : {{(DwordW - WordW + 1){is_signed && operand[WordW-1]}}, operand[WordW-1:0]};

  // The compare is split at bit 32, so that its two halves run side by side and only their
  // results are combined. The low half compares unsigned.
  logic [HighW-1:0] old_high;
  logic [HighW-1:0] operand_high;
  logic high_less;
  logic high_greater;
  logic high_equal;
  logic low_less;
  logic low_greater;

  assign old_high        = old_ext[DwordW:WordW];
  assign operand_high    = operand_ext[DwordW:WordW];
  assign high_less       = $signed(operand_high) < $signed(old_high);
  assign high_greater    = $signed(operand_high) > $signed(old_high);
  assign high_equal      = operand_high == old_high;
  assign low_less        = operand_ext[WordW-1:0] < old_ext[WordW-1:0];
  assign low_greater     = operand_ext[WordW-1:0] > old_ext[WordW-1:0];
  assign operand_less    = high_less || (high_equal && low_less);
  assign operand_greater = high_greater || (high_equal && low_greater);
  assign equal           = dword_i ? (operand == old_value) : (operand[WordW-1:0] == old_value[WordW-1:0]);
  assign sum             = old_value + operand;

  logic [DwordW-1:0] result;

  always_comb begin
    unique case (op_i)
      ATOMIC_ADD:  result = sum;
      ATOMIC_SWAP: result = operand;
      ATOMIC_CAS:  result = equal ? swap_value : old_value;
      ATOMIC_SMIN, ATOMIC_UMIN: result = operand_less ? operand : old_value;
      ATOMIC_SMAX, ATOMIC_UMAX: result = operand_greater ? operand : old_value;
      default:     result = old_value;
    endcase
  end

  // MERGE
  always_comb begin
    new_o = old_i;
    if (dword_i) begin
      new_o[dword_lane*DwordW+:DwordW] = result;
    end else begin
      new_o[word_lane*WordW+:WordW] = result[WordW-1:0];
    end
  end

  logic unused_offset;

  assign unused_offset = ^offset_i[1:0];

endmodule
