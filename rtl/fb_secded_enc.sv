// Hsiao SECDED encoder, check bits above the data bits.
module fb_secded_enc #(
  parameter  int unsigned DataW  = 34,
  localparam int unsigned CheckW = fb_pkg::secded_check_w(DataW),
  localparam int unsigned CodeW  = DataW + CheckW
) (
  input  logic [DataW-1:0] data_i,
  output logic [CodeW-1:0] code_o
);

  localparam fb_secded_pkg::secded_cols_t Cols = fb_secded_pkg::secded_cols(DataW);

  if (!fb_secded_pkg::secded_supported(DataW)) begin : gen_unsupported
    $fatal(1, "fb_secded_enc: no check matrix for DataW %0d, rerun scripts/gen_secded.py", DataW);
  end

  logic [CheckW-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      if (data_i[bit_index]) begin
        check ^= Cols[bit_index][CheckW-1:0];
      end
    end
  end

  assign code_o = {check, data_i};

endmodule
