module tb_atomic_alu;
  import fb_pkg::*;

  localparam int unsigned RandomRounds = 20000;

  atomic_op_e op;
  logic dword;
  logic [3:0] offset;
  logic [127:0] old_chunk;
  logic [127:0] operand_chunk;
  logic [127:0] new_chunk;

  fb_atomic_alu dut (
    .op_i     (op),
    .dword_i  (dword),
    .offset_i (offset),
    .old_i    (old_chunk),
    .operand_i(operand_chunk),
    .new_o    (new_chunk)
  );

  // REFERENCE
  // Works on bytes in little-endian order, as the operand sits in the line.
  function automatic logic [63:0] get_value(logic [127:0] chunk, int unsigned at,
                                            int unsigned size);
    logic [63:0] value = '0;
    for (int unsigned b = 0; b < size; b++) value[b*8+:8] = chunk[(at+b)*8+:8];
    return value;
  endfunction

  function automatic logic [127:0] put_value(logic [127:0] chunk, int unsigned at,
                                             int unsigned size, logic [63:0] value);
    for (int unsigned b = 0; b < size; b++) chunk[(at+b)*8+:8] = value[b*8+:8];
    return chunk;
  endfunction

  function automatic longint to_signed(logic [63:0] value, int unsigned size);
    return (size == 4) ? longint'($signed(value[31:0])) : longint'($signed(value));
  endfunction

  function automatic logic [127:0] reference(atomic_op_e kind, bit wide, int unsigned at,
                                             logic [127:0] old_bytes, logic [127:0] operand_bytes);
    int unsigned size = wide ? 8 : 4;
    logic [63:0] mask = wide ? '1 : 64'hFFFF_FFFF;
    logic [63:0] old_value = get_value(old_bytes, at, size);
    logic [63:0] operand = get_value(operand_bytes, at, size);
    logic [63:0] swap = get_value(operand_bytes, at + size, size);
    logic [63:0] result;
    case (kind)
      ATOMIC_ADD: result = (old_value + operand) & mask;
      ATOMIC_SWAP: result = operand;
      ATOMIC_CAS: result = (old_value == operand) ? swap : old_value;
      ATOMIC_SMIN:
      result = (to_signed(operand, size) < to_signed(old_value, size)) ? operand : old_value;
      ATOMIC_SMAX:
      result = (to_signed(operand, size) > to_signed(old_value, size)) ? operand : old_value;
      ATOMIC_UMIN: result = (operand < old_value) ? operand : old_value;
      ATOMIC_UMAX: result = (operand > old_value) ? operand : old_value;
      default: result = old_value;
    endcase
    return put_value(old_bytes, at, size, result);
  endfunction

  // STIMULUS
  int unsigned checks = 0;
  int unsigned failures = 0;

  task automatic apply(atomic_op_e kind, bit wide, int unsigned at, logic [127:0] old_bytes,
                       logic [127:0] operand_bytes);
    logic [127:0] expected;
    op            = kind;
    dword         = wide;
    offset        = 4'(at);
    old_chunk     = old_bytes;
    operand_chunk = operand_bytes;
    #1;
    expected = reference(kind, wide, at, old_bytes, operand_bytes);
    checks++;
    if (new_chunk !== expected) begin
      failures++;
      if (failures <= 10) begin
        $display("MISMATCH op %s dword %0d offset %0d old %h operand %h got %h expected %h",
                 kind.name(), wide, at, old_bytes, operand_bytes, new_chunk, expected);
      end
    end
  endtask

  function automatic int unsigned aligned_offset(atomic_op_e kind, bit wide);
    int unsigned size = wide ? 8 : 4;
    int unsigned align = (kind == ATOMIC_CAS) ? 2 * size : size;
    return $urandom_range(0, 16 / align - 1) * align;
  endfunction

  function automatic logic [127:0] random_chunk();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Corner values, each used as old value and as operand
  logic [63:0] corners[10] = '{
      64'h0,
      64'h1,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h0000_0000_7FFF_FFFF,
      64'h0000_0000_8000_0000,
      64'h0000_0000_FFFF_FFFF,
      64'hFFFF_FFFF_0000_0000,
      64'h0000_0001_0000_0000
  };

  initial begin
    automatic
    atomic_op_e
    kinds[7] = '{
        ATOMIC_ADD,
        ATOMIC_SWAP,
        ATOMIC_CAS,
        ATOMIC_SMIN,
        ATOMIC_SMAX,
        ATOMIC_UMIN,
        ATOMIC_UMAX
    };

    // Directed corners at every aligned offset, with random bytes around the operand
    foreach (kinds[k]) begin
      for (int wide = 0; wide < 2; wide++) begin
        automatic int unsigned size = wide ? 8 : 4;
        automatic int unsigned align = (kinds[k] == ATOMIC_CAS) ? 2 * size : size;
        for (int unsigned at = 0; at < 16; at += align) begin
          foreach (corners[a]) begin
            foreach (corners[b]) begin
              automatic logic [127:0] old_bytes = put_value(random_chunk(), at, size, corners[a]);
              automatic
              logic [127:0]
              operand_bytes = put_value(
                  random_chunk(), at, size, corners[b]
              );
              apply(kinds[k], wide[0], at, old_bytes, operand_bytes);
              // Compare-swap hit: compare value equal to the old value
              if (kinds[k] == ATOMIC_CAS) begin
                operand_bytes = put_value(operand_bytes, at, size, get_value(old_bytes, at, size));
                apply(kinds[k], wide[0], at, old_bytes, operand_bytes);
              end
            end
          end
        end
      end
    end

    // Random operations on fixed seeds
    for (int unsigned round = 0; round < RandomRounds; round++) begin
      automatic atomic_op_e kind = kinds[$urandom_range(0, 6)];
      automatic bit wide = 1'($urandom_range(0, 1));
      automatic int unsigned at = aligned_offset(kind, wide);
      automatic logic [127:0] old_bytes = random_chunk();
      automatic logic [127:0] operand_bytes = random_chunk();
      // Half the compare-swaps compare equal, and some values differ only in the sign bit
      if (kind == ATOMIC_CAS && $urandom_range(0, 1) == 1) begin
        operand_bytes =
            put_value(operand_bytes, at, wide ? 8 : 4, get_value(old_bytes, at, wide ? 8 : 4));
      end
      if ($urandom_range(0, 7) == 0) begin
        automatic int unsigned size = wide ? 8 : 4;
        operand_bytes = put_value(operand_bytes, at, size,
                                  get_value(old_bytes, at, size) ^ (64'h80 << ((size - 1) * 8)));
      end
      apply(kind, wide, at, old_bytes, operand_bytes);
    end

    $display("atomic ALU: %0d checks, %0d mismatches", checks, failures);
    if (failures == 0) $display("PASS");
    else $error("atomic ALU: %0d mismatches", failures);
    $finish;
  end

endmodule
