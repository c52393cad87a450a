// Unit test of the SECDED encoder and decoder at every tabulated width.
module secded_width_check #(
  parameter int unsigned DataW = 24,
  parameter int unsigned Words = 20
) (
  output logic done_o,
  output int   errors_o
);

  localparam int unsigned CheckW = fb_pkg::secded_check_w(DataW);
  localparam int unsigned CodeW = DataW + CheckW;

  logic [DataW-1:0] data;
  logic [CodeW-1:0] code;
  logic [CodeW-1:0] received;
  logic [DataW-1:0] decoded;
  logic [CheckW-1:0] syndrome;
  logic single;
  logic double;

  fb_secded_enc #(
    .DataW(DataW)
  ) u_enc (
    .data_i(data),
    .code_o(code)
  );

  fb_secded_dec #(
    .DataW(DataW)
  ) u_dec (
    .code_i    (received),
    .data_o    (decoded),
    .syndrome_o(syndrome),
    .single_o  (single),
    .double_o  (double)
  );

  // Check bits from the Hsiao matrix: check bit r is the parity of the data bits whose column has r
  function automatic logic [CheckW-1:0] expected_check(logic [DataW-1:0] value);
    fb_secded_pkg::secded_cols_t cols;
    logic [CheckW-1:0] check;
    cols  = fb_secded_pkg::secded_cols(DataW);
    check = '0;
    for (int unsigned row = 0; row < CheckW; row++) begin
      for (int unsigned column = 0; column < DataW; column++) begin
        check[row] ^= value[column] & cols[column][row];
      end
    end
    return check;
  endfunction

  function automatic logic [DataW-1:0] random_word();
    logic [95:0] bits;
    bits = {$urandom(), $urandom(), $urandom()};
    return bits[DataW-1:0];
  endfunction

  task automatic fail(string what);
    errors_o++;
    $error("DataW %0d data %h code %h: %s", DataW, data, received, what);
  endtask

  // MATRIX SHAPE
  task automatic check_matrix();
    fb_secded_pkg::secded_cols_t cols;
    cols = fb_secded_pkg::secded_cols(DataW);
    if (!fb_secded_pkg::secded_supported(DataW)) fail("width not tabulated");
    for (int unsigned column = 0; column < DataW; column++) begin
      if ($countones(cols[column]) < 3 || $countones(cols[column]) % 2 == 0) begin
        fail($sformatf("column %0d is not odd weight of three or more", column));
      end
      if ((cols[column] >> CheckW) != 0) fail($sformatf("column %0d wider than the check", column));
      for (int unsigned other = 0; other < column; other++) begin
        if (cols[column] == cols[other])
          fail($sformatf("columns %0d and %0d equal", other, column));
      end
    end
  endtask

  // ONE WORD
  task automatic check_word(logic [DataW-1:0] value);
    data = value;
    #1;
    if (code[DataW-1:0] !== value) fail("data bits not passed through");
    if (code[CodeW-1:DataW] !== expected_check(value)) fail("check bits differ from the matrix");

    // Clean codeword
    received = code;
    #1;
    if (decoded !== value || syndrome !== '0 || single || double) fail("clean word not clean");

    // Every single flip
    for (int unsigned first = 0; first < CodeW; first++) begin
      received = code ^ (CodeW'(1) << first);
      #1;
      if (decoded !== value) fail($sformatf("flip %0d not corrected", first));
      if (!single || double) fail($sformatf("flip %0d flags %b %b", first, single, double));
    end

    // Every double flip
    for (int unsigned first = 0; first < CodeW; first++) begin
      for (int unsigned second = first + 1; second < CodeW; second++) begin
        received = code ^ (CodeW'(1) << first) ^ (CodeW'(1) << second);
        #1;
        if (single || !double)
          fail($sformatf("flips %0d %0d flags %b %b", first, second, single, double));
      end
    end
  endtask

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    data     = '0;
    received = '0;
    check_matrix();
    check_word('0);
    check_word('1);
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      check_word(DataW'(1) << bit_index);
    end
    for (int unsigned word = 0; word < Words; word++) begin
      check_word(random_word());
    end
    $display("width %0d done at %0t, %0d errors", DataW, $time, errors_o);
    done_o = 1'b1;
  end

endmodule

module tb_secded;

  localparam int NumWidths = 3;
  localparam int unsigned Widths[NumWidths] = '{24, 34, 39};

  logic [NumWidths-1:0] done;
  int errors[NumWidths];

  for (genvar index = 0; index < NumWidths; index++) begin : gen_width
    secded_width_check #(
      .DataW(Widths[index])
    ) u_check (
      .done_o  (done[index]),
      .errors_o(errors[index])
    );
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("PASS");
    end else begin
      $error("%0d mismatches", total);
    end
    $finish;
  end

endmodule
