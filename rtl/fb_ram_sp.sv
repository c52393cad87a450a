// Single-port RAM wrapper: PDK macro or flop array.
module fb_ram_sp #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 32,
  parameter bit ForceMacro = 1'b0,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input logic clk_i,
  input logic ce_i,
  input logic we_i,
  input logic [AddrW-1:0] addr_i,
  input logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o  // valid the cycle after a read
);

  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = ForceMacro || (Depth * Width > FlopLimitBits);

  if (UseMacro) begin : gen_macro
    if (Depth == 256 && Width == 128) begin : gen_256x128
      fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (Depth == 256 && Width == 32) begin : gen_256x32
      fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (Depth == 64 && Width == 256) begin : gen_64x256
      fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else begin : gen_no_macro
      $fatal(1, "fb_ram_sp: no macro for %0d x %0d", Depth, Width);
    end
  end else begin : gen_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    // Storage and read register are not reset, as in a macro
    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) ce_i |-> !$isunknown({we_i, addr_i}));
  assert property (@(posedge clk_i) ce_i |-> 32'(addr_i) < Depth);

endmodule
