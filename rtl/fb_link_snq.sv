// Link snoop queue in two single-port RAM banks, even and odd entries.
module fb_link_snq #(
  parameter type T = logic,
  parameter int unsigned Entries = 112,  // even
  parameter bit UseMacro = 1'b1,  // one 256x128 macro per bank, else the wrapper's flops
  localparam int unsigned CountW = $clog2(Entries + 1)
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic push_i,  // never refused, the sender's credits bound the queue
  input  T push_data_i,

  output logic pop_valid_o,
  input  logic pop_ready_i,
  output T pop_data_o,

  output logic [CountW-1:0] count_o  // entries pushed and not yet popped
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned Rows = Entries / 2;
  localparam int unsigned RamDepth = UseMacro ? 256 : Rows;
  localparam int unsigned RamWidth = UseMacro ? 128 : Width;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned PtrW = $clog2(Entries);
  // Three entries cover the read latency at one pop per cycle. The fourth keeps the read index of
  // the buffer inside its array, so no read of the buffer is undefined.
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Entries - 1);

  function automatic logic [PtrW-1:0] ptr_next(logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  // ==========================================================================
  // POINTERS
  // ==========================================================================

  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] stored_q;  // written and not yet read from the RAM
  logic [CountW-1:0] count_q;
  logic read_pending_q;  // RAM data arrives in this cycle
  logic [OutCountW-1:0] out_count;
  logic read_issue;
  logic out_push;
  logic out_pop;
  logic out_ready;

  // The write always has its bank. A read that meets it waits one cycle, after which the two
  // pointers are on different banks until the queue runs empty.
  assign read_issue = (stored_q != '0) && (read_ptr_q[0] != write_ptr_q[0] || !push_i) &&
                      ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(read_pending_q)
                       < (OutCountW + 1)'(OutDepth));
  assign out_push = read_pending_q;
  assign out_pop = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= ptr_next(write_ptr_q);
      end
      if (read_issue) begin
        read_ptr_q <= ptr_next(read_ptr_q);
      end
      stored_q <= stored_q + CountW'(push_i) - CountW'(read_issue);
      count_q <= count_q + CountW'(push_i) - CountW'(out_pop);
      read_pending_q <= read_issue;
    end
  end

  assign count_o = count_q;

  // ==========================================================================
  // BANKS
  // ==========================================================================

  logic [1:0][RamWidth-1:0] bank_rdata;
  logic [RamWidth-1:0] write_word;
  logic read_bank_q;

  assign write_word = RamWidth'(push_data_i);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic bank_write;
    logic bank_read;
    logic [RamAddrW-1:0] bank_addr;

    assign bank_write = push_i && (write_ptr_q[0] == 1'(b));
    assign bank_read = read_issue && (read_ptr_q[0] == 1'(b));
    assign bank_addr = bank_write ? RamAddrW'(write_ptr_q[PtrW-1:1])
                                  : RamAddrW'(read_ptr_q[PtrW-1:1]);

    fb_ram_sp #(
      .Depth     (RamDepth),
      .Width     (RamWidth),
      .ForceMacro(UseMacro)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (bank_write || bank_read),
      .we_i   (bank_write),
      .addr_i (bank_addr),
      .wdata_i(write_word),
      .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
    end else if (read_issue) begin
      read_bank_q <= read_ptr_q[0];
    end
  end

  // ==========================================================================
  // OUTPUT BUFFER
  // ==========================================================================

  T read_data;

  assign read_data = T'(bank_rdata[read_bank_q][Width-1:0]);

  fb_fifo #(
    .T    (T),
    .Depth(OutDepth)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (out_push),
    .in_ready_o (out_ready),
    .in_data_i  (read_data),
    .out_valid_o(pop_valid_o),
    .out_ready_i(pop_ready_i),
    .out_data_o (pop_data_o)
  );

  // Entries in the output buffer, kept here so that the read decision needs no FIFO internals
  logic [OutCountW-1:0] out_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + OutCountW'(out_push) - OutCountW'(out_pop);
    end
  end

  assign out_count = out_count_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> count_q < CountW'(Entries));

  a_stored_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> stored_q < CountW'(Entries));

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);

  a_count_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q == stored_q + CountW'(read_pending_q) + CountW'(out_count_q));

  a_one_op_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(push_i && read_issue && (write_ptr_q[0] == read_ptr_q[0])));

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_ready_i}));

  if (RamWidth < Width) begin : g_width_check
    $fatal(1, "fb_link_snq: entry of %0d bits does not fit a RAM word of %0d", Width, RamWidth);
  end
  if (RamDepth < Rows) begin : g_depth_check
    $fatal(1, "fb_link_snq: %0d rows per bank do not fit a RAM of %0d", Rows, RamDepth);
  end

endmodule
