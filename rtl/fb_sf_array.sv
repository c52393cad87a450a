// Snoop-filter macros of one pipe with their pin registers, initialization, SECDED decode and encode.
module fb_sf_array
  import fb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic open_o,  // no initialization write left to reach a macro

  // P0 read, into the pin registers
  input logic [BanksPerPipe-1:0] read_banks_i,  // one-hot, or none
  input logic [BanksPerPipe-1:0][BankRowW-1:0] read_rows_i,  // row of each bank, used where read
  input way_mask_t read_ways_i,

  // P2 decoded set
  input way_mask_t live_i,  // live and read at P0
  output dir_entry_t [SfWays-1:0] entries_o,
  output way_mask_t fix_o,  // way needs a write back
  output way_mask_t corrected_o,
  output way_mask_t tag_err_o,
  output way_mask_t body_err_o,
  output plru_t plru_o,
  output logic tag_lost_o,
  output logic plru_fix_o,

  // P5 write, encoded into the pin registers
  input logic write_valid_i,
  input set_t write_set_i,
  input way_mask_t write_ways_i,
  input dir_entry_t [SfWays-1:0] write_entries_i,
  input logic write_plru_i,
  input plru_t plru_i,
  input logic tag_lost_i
);

  localparam int unsigned RowCodeW = DirTagCodeW + DirBodyCodeW;
  localparam int unsigned TagLostCopies = 3;
  localparam int unsigned PlruUsedW = PlruW + TagLostCopies;
  localparam int unsigned GroupWays = 4;  // ways per copy of the address and write enable
  localparam int unsigned NumGroups = SfWays / GroupWays;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [BankRowW-1:0] row_t;
  typedef logic [RowCodeW-1:0] row_code_t;

  typedef struct packed {
    row_t  row;
    bank_t bank;
    logic  parity;
  } set_fields_t;

  if (SfWays % GroupWays != 0) begin : gen_bad_groups
    $fatal(1, "fb_sf_array: %0d ways do not split into groups of %0d", SfWays, GroupWays);
  end

  logic read_valid;
  bank_t read_bank;
  set_fields_t write_fields;
  row_code_t [SfWays-1:0] code_q;
  logic [PlruUsedW-1:0] plru_row_q;
  row_code_t [SfWays-1:0] write_code;

  assign write_fields = set_fields_t'(write_set_i);
  assign read_valid   = |read_banks_i;

  always_comb begin
    read_bank = '0;
    for (int unsigned bank = 0; bank < BanksPerPipe; bank++) begin
      read_bank |= read_banks_i[bank] ? bank_t'(bank) : '0;
    end
  end

  // ==========================================================================
  // INITIALIZATION
  // ==========================================================================

  logic init_done_q;
  logic open_q;
  row_t init_row_q;
  logic [DirTagCodeW-1:0] init_tag_code;
  logic [DirBodyCodeW-1:0] init_body_code;
  row_code_t init_code;

  // The last initialization write still sits in the pin registers in the cycle in which
  // init_done_q rises, so the pipe opens one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      open_q      <= 1'b0;
      init_row_q  <= '0;
    end else begin
      open_q <= init_done_q;
      if (!init_done_q) begin
        init_row_q <= init_row_q + 1'b1;
        if (init_row_q == '1) begin
          init_done_q <= 1'b1;
        end
      end
    end
  end

  assign open_o = open_q;

  fb_secded_enc #(
    .DataW(DirTagDataW)
  ) u_init_tag_enc (
    .data_i('0),
    .code_o(init_tag_code)
  );

  fb_secded_enc #(
    .DataW(DirBodyDataW)
  ) u_init_body_enc (
    .data_i('0),
    .code_o(init_body_code)
  );

  assign init_code = {init_body_code, init_tag_code};

  // ==========================================================================
  // PIN REGISTERS AND MACROS
  // ==========================================================================

  // Every macro pin is driven straight from a register, which takes the initialization, else the
  // P5 write, else the P0 read. The address and write enable are copied per bank and per group of
  // four ways to keep the load of each register small, and the copies carry keep so that
  // synthesis does not join them again. The write data is kept per way and shared by the banks.
  logic [BanksPerPipe-1:0][SfWays-1:0][SfRowW-1:0] way_rdata;
  logic [BanksPerPipe-1:0][PlruRowW-1:0] plru_rdata;
  logic [BanksPerPipe-1:0] bank_read;
  logic [BanksPerPipe-1:0] bank_write;
  logic load_wdata;

  row_code_t [SfWays-1:0] wdata_q;
  logic [PlruUsedW-1:0] plru_wdata_q;

  // Write data
  assign load_wdata = !init_done_q || write_valid_i;

  always_ff @(posedge clk_i) begin
    if (load_wdata) begin
      for (int unsigned way = 0; way < SfWays; way++) begin
        wdata_q[way] <= init_done_q ? write_code[way] : init_code;
      end
      plru_wdata_q <= init_done_q ? {{TagLostCopies{tag_lost_i}}, plru_i} : '0;
    end
  end

  for (genvar bank = 0; bank < BanksPerPipe; bank++) begin : g_bank
    way_mask_t ce_q;
    (* keep *) logic [NumGroups-1:0] we_q;
    (* keep *) row_t [NumGroups-1:0] addr_q;
    logic plru_ce_q;
    (* keep *) logic plru_we_q;
    (* keep *) row_t plru_addr_q;
    row_t row;

    assign bank_read[bank]  = read_banks_i[bank];
    assign bank_write[bank] = write_valid_i && (write_fields.bank == bank_t'(bank));

    // Control
    // P0 never reads the bank that P5 writes, so the read and the write simply add up here and
    // the late read passes two gates.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ce_q      <= '0;
        we_q      <= '0;
        plru_ce_q <= 1'b0;
        plru_we_q <= 1'b0;
      end else if (!init_done_q) begin
        ce_q      <= '1;
        we_q      <= '1;
        plru_ce_q <= 1'b1;
        plru_we_q <= 1'b1;
      end else begin
        ce_q      <= (bank_write[bank] ? write_ways_i : '0) | (bank_read[bank] ? read_ways_i : '0);
        we_q      <= {NumGroups{bank_write[bank]}};
        plru_ce_q <= (bank_write[bank] && write_plru_i) || bank_read[bank];
        plru_we_q <= bank_write[bank];
      end
    end

    // Address, the read row last because it arrives last
    always_comb begin
      row = read_rows_i[bank];
      if (!init_done_q) begin
        row = init_row_q;
      end else if (bank_write[bank]) begin
        row = write_fields.row;
      end
    end

    always_ff @(posedge clk_i) begin
      addr_q      <= {NumGroups{row}};
      plru_addr_q <= row;
    end

    for (genvar way = 0; way < SfWays; way++) begin : g_way
      localparam int unsigned Group = way / GroupWays;

      fb_ram_sp #(
        .Depth     (SetsPerBank),
        .Width     (SfRowW),
        .ForceMacro(1'b1)
      ) u_way_ram (
        .clk_i  (clk_i),
        .ce_i   (ce_q[way]),
        .we_i   (we_q[Group]),
        .addr_i (addr_q[Group]),
        .wdata_i(SfRowW'(wdata_q[way])),
        .rdata_o(way_rdata[bank][way])
      );
    end

    fb_ram_sp #(
      .Depth     (SetsPerBank),
      .Width     (PlruRowW),
      .ForceMacro(1'b1)
    ) u_plru_ram (
      .clk_i  (clk_i),
      .ce_i   (plru_ce_q),
      .we_i   (plru_we_q),
      .addr_i (plru_addr_q),
      .wdata_i(PlruRowW'(plru_wdata_q)),
      .rdata_o(plru_rdata[bank])
    );
  end

  // ==========================================================================
  // P1 READ REGISTER
  // ==========================================================================

  // The macro samples the pin registers at the end of PA and its output arrives late in P1,
  // so the bank's rows are registered before decode.
  logic pa_read_q;
  logic p1_read_q;
  bank_t pa_bank_q;
  bank_t p1_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pa_read_q <= 1'b0;
      p1_read_q <= 1'b0;
    end else begin
      pa_read_q <= read_valid;
      p1_read_q <= pa_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pa_bank_q <= read_bank;
    p1_bank_q <= pa_bank_q;
    if (p1_read_q) begin
      for (int unsigned way = 0; way < SfWays; way++) begin
        code_q[way] <= way_rdata[p1_bank_q][way][RowCodeW-1:0];
      end
      plru_row_q <= plru_rdata[p1_bank_q][PlruUsedW-1:0];
    end
  end

  // ==========================================================================
  // P2 SECDED DECODE
  // ==========================================================================

  for (genvar way = 0; way < SfWays; way++) begin : g_decode
    dir_tag_t tag_data;
    dir_body_t body_data;
    logic tag_single;
    logic tag_double;
    logic body_single;
    logic body_double;
    logic [DirTagCheckW-1:0] tag_syndrome;
    logic [DirBodyCheckW-1:0] body_syndrome;
    logic unused_syndrome;
    row_code_t live_code;

    fb_secded_dec #(
      .DataW(DirTagDataW)
    ) u_tag_dec (
      .code_i    (live_code[DirTagCodeW-1:0]),
      .data_o    (tag_data),
      .syndrome_o(tag_syndrome),
      .single_o  (tag_single),
      .double_o  (tag_double)
    );

    fb_secded_dec #(
      .DataW(DirBodyDataW)
    ) u_body_dec (
      .code_i    (live_code[RowCodeW-1:DirTagCodeW]),
      .data_o    (body_data),
      .syndrome_o(body_syndrome),
      .single_o  (body_single),
      .double_o  (body_double)
    );

    assign unused_syndrome = ^{tag_syndrome, body_syndrome};
    assign live_code = live_i[way] ? code_q[way] : '0;

    // A lost tag frees the way. A lost body leaves a trusted tag, so a valid entry
    // becomes shared-by-all and an invalid one is rewritten clean.
    always_comb begin
      entries_o[way] = '0;
      if (live_i[way] && !tag_double) begin
        entries_o[way].tag  = tag_data;
        entries_o[way].body = body_data;
        if (body_double) begin
          entries_o[way].body = '0;
          if (tag_data.state != DIR_I) begin
            entries_o[way].tag.state = DIR_SA;
          end
        end
      end
    end

    assign fix_o[way] = live_i[way] && (tag_single || tag_double || body_single || body_double);
    assign corrected_o[way] = live_i[way] && (tag_single || body_single) &&
                              !tag_double && !body_double;
    assign tag_err_o[way] = live_i[way] && tag_double;
    assign body_err_o[way] = live_i[way] && !tag_double && body_double && (tag_data.state != DIR_I);
  end

  // PLRU state and tag-lost vote
  always_comb begin
    logic [TagLostCopies-1:0] copies;
    copies = plru_row_q[PlruW+:TagLostCopies];
    plru_o = plru_row_q[PlruW-1:0];
    tag_lost_o = (copies[0] && copies[1]) || (copies[0] && copies[2]) || (copies[1] && copies[2]);
    plru_fix_o = !((copies == '0) || (copies == '1));
  end

  // ==========================================================================
  // P5 ENCODE
  // ==========================================================================

  for (genvar way = 0; way < SfWays; way++) begin : g_encode
    logic [ DirTagCodeW-1:0] tag_code;
    logic [DirBodyCodeW-1:0] body_code;

    fb_secded_enc #(
      .DataW(DirTagDataW)
    ) u_tag_enc (
      .data_i(write_entries_i[way].tag),
      .code_o(tag_code)
    );

    fb_secded_enc #(
      .DataW(DirBodyDataW)
    ) u_body_enc (
      .data_i(write_entries_i[way].body),
      .code_o(body_code)
    );

    assign write_code[way] = {body_code, tag_code};
  end

  // ==========================================================================
  // UNUSED AND ASSERTIONS
  // ==========================================================================

  logic unused_bits;

  assign unused_bits = ^{way_rdata, plru_rdata, write_fields.parity};

  // no read and write of one bank's pin registers in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(bank_read & bank_write)));

  // initialization finished before the first read or write
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (read_valid || write_valid_i) |-> open_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(read_banks_i));

  for (genvar bank = 0; bank < BanksPerPipe; bank++) begin : g_bank_checks
    // the copies of one bank always agree
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (g_bank[bank].we_q == '0) || (g_bank[bank].we_q == '1));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (|g_bank[bank].ce_q || g_bank[bank].plru_ce_q) |->
                     (g_bank[bank].addr_q == {NumGroups{g_bank[bank].plru_addr_q}}));

    // a read reaches a macro only after every initialization write
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ((|g_bank[bank].ce_q) && !g_bank[bank].we_q[0]) ||
                     (g_bank[bank].plru_ce_q && !g_bank[bank].plru_we_q) |-> open_q);
  end

endmodule
