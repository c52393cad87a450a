// Line banks of the data buffer, with their arbitration and request buffers.
module fb_databuf_banks
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // AXI R data, never refused
  input logic  r_valid_i,
  input slot_t r_slot_i,
  input logic  r_beat_i,
  input data_t r_data_i,

  // LDAT in write, whole flits
  input  logic  link_req_i,
  input  slot_t link_slot_i,
  input  logic  link_flit_i,
  input  data_t link_wdata_i,
  output logic  link_gnt_o,

  // DAT in write, or the read of a partial write
  input  logic  in_req_i,
  input  logic  in_write_i,
  input  slot_t head_slot_i,
  input  logic  head_flit_i,
  input  data_t in_wdata_i,
  output logic  in_gnt_o,
  output data_t in_rdata_o,  // the cycle after a read grant, while the head stays

  // DAT out reads
  input  logic  out_req_i,
  input  slot_t out_slot_i,
  input  logic  out_flit_i,
  output logic  out_gnt_o,
  output data_t out_rdata_o,  // the cycle after the grant

  // Memory write data
  input  logic  mem_rd_valid_i,
  input  slot_t mem_rd_slot_i,
  input  logic  mem_rd_beat_i,
  output logic  mem_rd_ready_o,
  output logic  mem_rd_data_valid_o,
  output data_t mem_rd_data_o,
  output logic  w_gnt_o,
  output slot_t w_slot_o,  // head of the W queue
  output logic  w_flit_o,

  // Far-atomic access
  input  logic  atom_rd_valid_i,
  input  slot_t atom_rd_slot_i,
  input  logic  atom_rd_flit_i,
  output logic  atom_rd_ready_o,
  output logic  atom_rd_data_valid_o,
  output data_t atom_rd_data_o,
  input  logic  atom_wr_valid_i,
  input  slot_t atom_wr_slot_i,
  input  logic  atom_wr_flit_i,
  input  data_t atom_wr_data_i,
  output logic  atom_wr_ready_o
);

  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankRows = 64;
  localparam int unsigned RowW = 6;
  localparam int unsigned WriteDataDepth = 2;

  typedef logic [1:0] bank_t;
  typedef logic [RowW-1:0] row_t;

  typedef struct packed {
    slot_t slot;
    logic  flit;
  } bank_read_t;

  // ==========================================================================
  // BANK AND ROW OF EACH ACCESS
  // ==========================================================================

  // Bank by slot bit 0 and flit index, row by the other slot bits
  bank_t r_bank;
  bank_t link_bank;
  bank_t head_bank;
  row_t head_row;
  bank_t out_bank;
  row_t out_row;
  data_t [NumBanks-1:0] bank_rdata;

  assign r_bank    = {r_slot_i[0], r_beat_i};
  assign link_bank = {link_slot_i[0], link_flit_i};
  assign head_bank = {head_slot_i[0], head_flit_i};
  assign head_row  = head_slot_i[SlotW-1:1];
  assign out_bank  = {out_slot_i[0], out_flit_i};
  assign out_row   = out_slot_i[SlotW-1:1];

  // ==========================================================================
  // REQUEST BUFFERS
  // ==========================================================================

  // The memory write data and atomic ports take their requests into buffers, so that their
  // readies come from the buffer state alone and the bank arbitration starts from registers.
  logic w_queue_valid;
  logic w_queue_push;
  logic w_queue_pop;
  bank_read_t w_queue_in;
  bank_read_t w_queue;
  logic w_valid;
  bank_read_t w_req;

  // Two entries keep one write data flit a cycle
  assign w_queue_in.slot = mem_rd_slot_i;
  assign w_queue_in.flit = mem_rd_beat_i;

  fb_fifo #(
    .T    (bank_read_t),
    .Depth(WriteDataDepth)
  ) u_w_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (w_queue_push),
    .in_ready_o (mem_rd_ready_o),
    .in_data_i  (w_queue_in),
    .out_valid_o(w_queue_valid),
    .out_ready_i(w_queue_pop),
    .out_data_o (w_queue)
  );

  assign w_valid  = w_queue_valid;
  assign w_req    = w_queue;
  assign w_slot_o = w_req.slot;
  assign w_flit_o = w_req.flit;

  // One entry each, because the atomic unit has one read and one write up at a time
  logic atom_rd_held_q;
  bank_read_t atom_rd_req;
  logic atom_rd_valid;
  logic atom_wr_held_q;
  bank_read_t atom_wr_req;
  data_t atom_wr_data;
  logic atom_wr_valid;

  assign atom_rd_ready_o = !atom_rd_held_q;
  assign atom_rd_valid   = atom_rd_held_q;
  assign atom_wr_ready_o = !atom_wr_held_q;
  assign atom_wr_valid   = atom_wr_held_q;

  // ==========================================================================
  // BANK ARBITRATION
  // ==========================================================================

  // Order: AXI R, LDAT in, DAT in, atomic write, atomic read, then DAT out and AXI W, which take
  // turns when they meet on one bank so that neither stream stalls for long. AXI R and LDAT in
  // never hold the same line, because remote lines are never read from memory.
  bank_t atom_wr_bank;
  bank_t atom_rd_bank;
  bank_t w_bank;
  logic [NumBanks-1:0] r_use;
  logic [NumBanks-1:0] link_use;
  logic [NumBanks-1:0] in_use;
  logic [NumBanks-1:0] atom_wr_use;
  logic [NumBanks-1:0] atom_rd_use;
  logic [NumBanks-1:0] out_use;
  logic [NumBanks-1:0] w_use;
  logic [NumBanks-1:0] taken;
  logic link_gnt;
  logic in_gnt;
  logic atom_wr_gnt;
  logic atom_rd_gnt;
  logic out_gnt;
  logic w_gnt;
  logic out_free;
  logic w_free;
  logic stream_conflict;
  logic prefer_w_q;

  assign atom_wr_bank = {atom_wr_req.slot[0], atom_wr_req.flit};
  assign atom_rd_bank = {atom_rd_req.slot[0], atom_rd_req.flit};
  assign w_bank = {w_req.slot[0], w_req.flit};

  // LDAT in yields to AXI R alone, and DAT in to both
  assign link_gnt = link_req_i && !(r_valid_i && (r_bank == link_bank));
  assign in_gnt = in_req_i && !(r_valid_i && (r_bank == head_bank))
                  && !(link_gnt && (link_bank == head_bank));

  always_comb begin
    r_use = '0;
    link_use = '0;
    in_use = '0;
    atom_wr_use = '0;
    atom_rd_use = '0;
    out_use = '0;
    w_use = '0;

    r_use[r_bank] = r_valid_i;
    link_use[link_bank] = link_gnt;
    in_use[head_bank] = in_gnt;
    taken = r_use | link_use | in_use;

    atom_wr_gnt = atom_wr_valid && !taken[atom_wr_bank];
    atom_wr_use[atom_wr_bank] = atom_wr_gnt;
    taken |= atom_wr_use;

    atom_rd_gnt = atom_rd_valid && !taken[atom_rd_bank];
    atom_rd_use[atom_rd_bank] = atom_rd_gnt;
    taken |= atom_rd_use;

    out_free = out_req_i && !taken[out_bank];
    w_free = w_valid && !taken[w_bank];
    stream_conflict = out_free && w_free && (out_bank == w_bank);
    out_gnt = out_free && !(stream_conflict && prefer_w_q);
    w_gnt = w_free && !(stream_conflict && !prefer_w_q);
    out_use[out_bank] = out_gnt;
    w_use[w_bank] = w_gnt;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_w_q <= 1'b0;
    end else if (stream_conflict) begin
      prefer_w_q <= !prefer_w_q;
    end
  end

  assign link_gnt_o = link_gnt;
  assign in_gnt_o  = in_gnt;
  assign out_gnt_o = out_gnt;
  assign w_gnt_o   = w_gnt;

  // Request buffer updates
  assign w_queue_push = mem_rd_valid_i && mem_rd_ready_o;
  assign w_queue_pop  = w_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atom_rd_held_q <= 1'b0;
      atom_wr_held_q <= 1'b0;
    end else begin
      atom_rd_held_q <= atom_rd_held_q ? !atom_rd_gnt : atom_rd_valid_i;
      atom_wr_held_q <= atom_wr_held_q ? !atom_wr_gnt : atom_wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (atom_rd_valid_i && atom_rd_ready_o) begin
      atom_rd_req.slot <= atom_rd_slot_i;
      atom_rd_req.flit <= atom_rd_flit_i;
    end
    if (atom_wr_valid_i && atom_wr_ready_o) begin
      atom_wr_req.slot <= atom_wr_slot_i;
      atom_wr_req.flit <= atom_wr_flit_i;
      atom_wr_data     <= atom_wr_data_i;
    end
  end

  // ==========================================================================
  // BANKS
  // ==========================================================================

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic  ce;
    logic  we;
    row_t  addr;
    data_t wdata;

    always_comb begin
      ce = r_use[bank] || link_use[bank] || in_use[bank] || atom_wr_use[bank] || atom_rd_use[bank]
          || out_use[bank] || w_use[bank];
      we = r_use[bank] || link_use[bank] || (in_use[bank] && in_write_i) || atom_wr_use[bank];
      if (r_use[bank]) begin
        addr  = r_slot_i[SlotW-1:1];
        wdata = r_data_i;
      end else if (link_use[bank]) begin
        addr  = link_slot_i[SlotW-1:1];
        wdata = link_wdata_i;
      end else if (in_use[bank]) begin
        addr  = head_row;
        wdata = in_wdata_i;
      end else if (atom_wr_use[bank]) begin
        addr  = atom_wr_req.slot[SlotW-1:1];
        wdata = atom_wr_data;
      end else begin
        wdata = atom_wr_data;
        if (atom_rd_use[bank]) begin
          addr = atom_rd_req.slot[SlotW-1:1];
        end else if (out_use[bank]) begin
          addr = out_row;
        end else begin
          addr = w_req.slot[SlotW-1:1];
        end
      end
    end

    fb_ram_sp #(
      .Depth     (BankRows),
      .Width     (DataW),
      .ForceMacro(1'b1)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(bank_rdata[bank])
    );
  end

  // ==========================================================================
  // READ DATA
  // ==========================================================================

  bank_t out_stage_bank_q;
  logic w_stage_valid_q;
  bank_t w_stage_bank_q;
  logic atom_stage_valid_q;
  bank_t atom_stage_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_stage_valid_q <= 1'b0;
      atom_stage_valid_q <= 1'b0;
    end else begin
      w_stage_valid_q <= w_gnt;
      atom_stage_valid_q <= atom_rd_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_gnt) begin
      out_stage_bank_q <= out_bank;
    end
    if (w_gnt) begin
      w_stage_bank_q <= w_bank;
    end
    if (atom_rd_gnt) begin
      atom_stage_bank_q <= atom_rd_bank;
    end
  end

  // The head of DAT in stays in place from its read grant to its write, so its bank needs no stage
  assign in_rdata_o  = bank_rdata[head_bank];
  assign out_rdata_o = bank_rdata[out_stage_bank_q];

  assign mem_rd_data_valid_o = w_stage_valid_q;
  assign mem_rd_data_o = bank_rdata[w_stage_bank_q];

  assign atom_rd_data_valid_o = atom_stage_valid_q;
  assign atom_rd_data_o = bank_rdata[atom_stage_bank_q];

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {
          r_use[bank],
          link_use[bank],
          in_use[bank],
          atom_wr_use[bank],
          atom_rd_use[bank],
          out_use[bank],
          w_use[bank]
        }
    ));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid |-> 32'(w_req.slot) < NumSlots);

  // Request buffers: a held request stays until its grant, and nothing ahead of it in the bank
  // order writes its flit while it waits
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      atom_rd_held_q && !atom_rd_gnt |=> atom_rd_held_q && $stable(atom_rd_req));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      atom_wr_held_q && !atom_wr_gnt |=> atom_wr_held_q && $stable(atom_wr_req));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      atom_wr_held_q && r_valid_i |-> !(r_slot_i == atom_wr_req.slot && r_beat_i == atom_wr_req.flit));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      atom_wr_held_q && in_gnt && in_write_i
      |-> !(head_slot_i == atom_wr_req.slot && head_flit_i == atom_wr_req.flit));

endmodule
