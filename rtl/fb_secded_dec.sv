// Hsiao SECDED decoder: corrects one bit, flags two.
module fb_secded_dec #(
  parameter  int unsigned DataW  = 34,
  localparam int unsigned CheckW = fb_pkg::secded_check_w(DataW),
  localparam int unsigned CodeW  = DataW + CheckW
) (
  input logic [CodeW-1:0] code_i,
  output logic [DataW-1:0] data_o,
  output logic [CheckW-1:0] syndrome_o,
  output logic single_o,  // one bit flipped and corrected
  output logic double_o  // uncorrectable
);

  localparam fb_secded_pkg::secded_cols_t Cols = fb_secded_pkg::secded_cols(DataW);

  if (!fb_secded_pkg::secded_supported(DataW)) begin : gen_unsupported
    $fatal(1, "fb_secded_dec: no check matrix for DataW %0d, rerun scripts/gen_secded.py", DataW);
  end

  logic [DataW-1:0] data;
  logic [CheckW-1:0] check;
  logic [CheckW-1:0] syndrome;
  logic [DataW-1:0] flip;
  logic check_bit_error;

  assign data  = code_i[DataW-1:0];
  assign check = code_i[CodeW-1:DataW];

  // Syndrome
  always_comb begin
    syndrome = check;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      if (data[bit_index]) begin
        syndrome ^= Cols[bit_index][CheckW-1:0];
      end
    end
  end

  // Locate a single error
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      flip[bit_index] = (syndrome == Cols[bit_index][CheckW-1:0]);
    end
  end

  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  // An odd syndrome that matches no column comes from three or more flips, so it is
  // reported as uncorrectable rather than trusted as a single error.
  assign data_o          = data ^ flip;
  assign syndrome_o      = syndrome;
  assign single_o        = |flip || check_bit_error;
  assign double_o        = |syndrome && !single_o;

  // ASSERTIONS
  // X checks would trip synthesis, so these sit outside it
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(code_i)) begin
      assert final (!(single_o && double_o));
      assert final ($onehot0(flip));
    end
  end
`endif

endmodule
