// Single correction and double detection of the SECDED encoder and decoder pair.
module fb_secded_props #(
  parameter int unsigned DataW = 34
) (
  input logic clk_i,
  input logic [DataW-1:0] data_i,
  input logic [5:0] first_i,  // bit positions to flip, ignored past the codeword
  input logic [5:0] second_i
);

  localparam int unsigned CheckW = fb_pkg::secded_check_w(DataW);
  localparam int unsigned CodeW = DataW + CheckW;

  logic [CodeW-1:0] code;
  logic [CodeW-1:0] first_mask;
  logic [CodeW-1:0] second_mask;
  logic first_valid;
  logic second_valid;

  assign first_valid  = 32'(first_i) < CodeW;
  assign second_valid = 32'(second_i) < CodeW && second_i != first_i;
  assign first_mask   = first_valid ? CodeW'(1) << first_i : '0;
  assign second_mask  = second_valid ? CodeW'(1) << second_i : '0;

  fb_secded_enc #(
    .DataW(DataW)
  ) u_enc (
    .data_i(data_i),
    .code_o(code)
  );

  // DECODERS: CLEAN, ONE FLIP, TWO FLIPS
  logic [DataW-1:0] clean_data;
  logic clean_single;
  logic clean_double;
  logic [DataW-1:0] single_data;
  logic single_single;
  logic single_double;
  logic double_single;
  logic double_double;

  fb_secded_dec #(
    .DataW(DataW)
  ) u_clean (
    .code_i    (code),
    .data_o    (clean_data),
    .syndrome_o(),
    .single_o  (clean_single),
    .double_o  (clean_double)
  );

  fb_secded_dec #(
    .DataW(DataW)
  ) u_single (
    .code_i    (code ^ first_mask),
    .data_o    (single_data),
    .syndrome_o(),
    .single_o  (single_single),
    .double_o  (single_double)
  );

  fb_secded_dec #(
    .DataW(DataW)
  ) u_double (
    .code_i    (code ^ first_mask ^ second_mask),
    .data_o    (),
    .syndrome_o(),
    .single_o  (double_single),
    .double_o  (double_double)
  );

  logic clean_ok;
  logic single_ok;
  logic double_ok;

  assign clean_ok  = clean_data == data_i && !clean_single && !clean_double;
  assign single_ok = !first_valid || (single_data == data_i && single_single && !single_double);
  assign double_ok = !(first_valid && second_valid) || (double_double && !double_single);

`ifdef FORMAL
  always_comb begin
    a_clean : assert (clean_ok);
    a_single_corrected : assert (single_ok);
    a_double_flagged : assert (double_ok);
  end
`else
  a_clean_sva : assert property (@(posedge clk_i) clean_ok);
  a_single_corrected_sva :
  assert property (@(posedge clk_i) first_valid |-> single_data == data_i && single_single && !single_double);
  a_double_flagged_sva :
  assert property (@(posedge clk_i) first_valid && second_valid |-> double_double && !double_single);
`endif

endmodule
