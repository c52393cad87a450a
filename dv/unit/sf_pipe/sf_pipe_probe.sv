package sf_probe_pkg;

  typedef enum int {
    PROBE_READ,
    PROBE_WRITE,
    PROBE_FLIP
  } probe_op_e;

  typedef struct {
    int unsigned id;
    int unsigned row;
    longint unsigned cycle;
  } write_note_t;

  // Every macro access after reset, by the cycle at whose end the macro samples it
  typedef struct {
    int unsigned id;
    int unsigned row;
    longint unsigned cycle;
    logic write;
    logic plru;
  } access_note_t;

  localparam int unsigned PlruIdBase = 1000;

  int unsigned count;  // way macros
  int unsigned plru_count;
  longint unsigned cycle;  // kept by the testbench
  write_note_t writes[$];  // way macro writes
  access_note_t accesses[$];

  // One request at a time, served by the probe with that id
  probe_op_e request_op;
  int unsigned request_id;
  int unsigned request_row;
  logic [127:0] request_value;
  logic [127:0] reply_value;
  bit request_busy;
  event request;

  function automatic int unsigned register_probe();
    return count++;
  endfunction

  function automatic int unsigned register_plru_probe();
    return PlruIdBase + plru_count++;
  endfunction

  function automatic void note_access(int unsigned id, int unsigned row, logic write);
    access_note_t note;
    note.id = id;
    note.row = row;
    note.cycle = cycle;
    note.write = write;
    note.plru = (id >= PlruIdBase);
    accesses.push_back(note);
    if (write && id < PlruIdBase) begin
      write_note_t written;
      written.id = id;
      written.row = row;
      written.cycle = cycle;
      writes.push_back(written);
    end
  endfunction

  task automatic access(probe_op_e op, int unsigned id, int unsigned row, inout logic [127:0] value);
    request_op = op;
    request_id = id;
    request_row = row;
    request_value = value;
    request_busy = 1'b1;
    ->request;
    wait (!request_busy);
    value = reply_value;
  endtask

endpackage

module sf_ram_probe (
  input logic clk,
  input logic ce_in,
  input logic we_in,
  input logic [7:0] addr_in
);
  int unsigned id;

  initial id = sf_probe_pkg::register_probe();

  always @(posedge clk) begin
    if (ce_in === 1'b1) sf_probe_pkg::note_access(id, int'(addr_in), we_in === 1'b1);
  end

  always @(sf_probe_pkg::request) begin
    if (sf_probe_pkg::request_id == id) begin
      case (sf_probe_pkg::request_op)
        sf_probe_pkg::PROBE_READ: ;
        sf_probe_pkg::PROBE_WRITE:
          fakeram_256x128.mem[sf_probe_pkg::request_row] = sf_probe_pkg::request_value;
        default:
          fakeram_256x128.mem[sf_probe_pkg::request_row] =
              fakeram_256x128.mem[sf_probe_pkg::request_row] ^ sf_probe_pkg::request_value;
      endcase
      sf_probe_pkg::reply_value = fakeram_256x128.mem[sf_probe_pkg::request_row];
      sf_probe_pkg::request_busy = 1'b0;
    end
  end
endmodule

// The PLRU macro holds the PLRU state and the tag-lost mark of a bank
module sf_plru_probe (
  input logic clk,
  input logic ce_in,
  input logic we_in,
  input logic [7:0] addr_in
);
  int unsigned id;

  initial id = sf_probe_pkg::register_plru_probe();

  always @(posedge clk) begin
    if (ce_in === 1'b1) sf_probe_pkg::note_access(id, int'(addr_in), we_in === 1'b1);
  end

  always @(sf_probe_pkg::request) begin
    if (sf_probe_pkg::request_id == id) begin
      if (sf_probe_pkg::request_op == sf_probe_pkg::PROBE_WRITE)
        fakeram7_256x32.mem[sf_probe_pkg::request_row] = sf_probe_pkg::request_value[31:0];
      sf_probe_pkg::reply_value = 128'(fakeram7_256x32.mem[sf_probe_pkg::request_row]);
      sf_probe_pkg::request_busy = 1'b0;
    end
  end
endmodule

bind fakeram_256x128 sf_ram_probe u_sf_probe (
  .clk(clk),
  .ce_in(ce_in),
  .we_in(we_in),
  .addr_in(addr_in)
);

bind fakeram7_256x32 sf_plru_probe u_sf_plru_probe (
  .clk(clk),
  .ce_in(ce_in),
  .we_in(we_in),
  .addr_in(addr_in)
);
