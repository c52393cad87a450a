// Snoop-filter macros of one pipe with their initialization, SECDED decode and encode.
module fb_sf_array
  import fb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  // P0 read
  input logic read_valid_i,
  input set_t read_set_i,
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

  // P5 write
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

  typedef logic [BankW-1:0] bank_t;
  typedef logic [BankRowW-1:0] row_t;
  typedef logic [RowCodeW-1:0] row_code_t;

  typedef struct packed {
    row_t  row;
    bank_t bank;
    logic  parity;
  } set_fields_t;

  set_fields_t read_fields;
  set_fields_t write_fields;
  bank_t read_bank_q;
  row_code_t [SfWays-1:0] code_q;
  logic [PlruUsedW-1:0] plru_row_q;
  row_code_t [SfWays-1:0] write_code;

  assign read_fields  = set_fields_t'(read_set_i);
  assign write_fields = set_fields_t'(write_set_i);

  // ==========================================================================
  // INITIALIZATION
  // ==========================================================================

  logic init_done_q;
  row_t init_row_q;
  logic [DirTagCodeW-1:0] init_tag_code;
  logic [DirBodyCodeW-1:0] init_body_code;
  logic [SfRowW-1:0] init_row_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == '1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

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

  assign init_row_word = SfRowW'({init_body_code, init_tag_code});

  // ==========================================================================
  // MACROS
  // ==========================================================================

  logic [BanksPerPipe-1:0][SfWays-1:0][SfRowW-1:0] way_rdata;
  logic [BanksPerPipe-1:0][PlruRowW-1:0] plru_rdata;
  logic [BanksPerPipe-1:0] bank_read;
  logic [BanksPerPipe-1:0] bank_write;

  for (genvar bank = 0; bank < BanksPerPipe; bank++) begin : g_bank
    logic plru_ce;
    logic plru_we;
    row_t plru_addr;
    logic [PlruRowW-1:0] plru_wdata;

    assign bank_read[bank]  = read_valid_i && (read_fields.bank == bank_t'(bank));
    assign bank_write[bank] = write_valid_i && (write_fields.bank == bank_t'(bank));

    for (genvar way = 0; way < SfWays; way++) begin : g_way
      logic ce;
      logic we;
      row_t addr;
      logic [SfRowW-1:0] wdata;

      always_comb begin
        ce = bank_read[bank] && read_ways_i[way];
        we = 1'b0;
        addr = read_fields.row;
        wdata = SfRowW'(write_code[way]);
        if (!init_done_q) begin
          ce = 1'b1;
          we = 1'b1;
          addr = init_row_q;
          wdata = init_row_word;
        end else if (bank_write[bank]) begin
          ce   = write_ways_i[way];
          we   = 1'b1;
          addr = write_fields.row;
        end
      end

      fb_ram_sp #(
        .Depth     (SetsPerBank),
        .Width     (SfRowW),
        .ForceMacro(1'b1)
      ) u_way_ram (
        .clk_i  (clk_i),
        .ce_i   (ce),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(way_rdata[bank][way])
      );
    end

    always_comb begin
      plru_ce = bank_read[bank];
      plru_we = 1'b0;
      plru_addr = read_fields.row;
      plru_wdata = PlruRowW'({{TagLostCopies{tag_lost_i}}, plru_i});
      if (!init_done_q) begin
        plru_ce = 1'b1;
        plru_we = 1'b1;
        plru_addr = init_row_q;
        plru_wdata = '0;
      end else if (bank_write[bank]) begin
        plru_ce   = write_plru_i;
        plru_we   = 1'b1;
        plru_addr = write_fields.row;
      end
    end

    fb_ram_sp #(
      .Depth     (SetsPerBank),
      .Width     (PlruRowW),
      .ForceMacro(1'b1)
    ) u_plru_ram (
      .clk_i  (clk_i),
      .ce_i   (plru_ce),
      .we_i   (plru_we),
      .addr_i (plru_addr),
      .wdata_i(plru_wdata),
      .rdata_o(plru_rdata[bank])
    );
  end

  // ==========================================================================
  // P1 READ REGISTER
  // ==========================================================================

  logic read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid_i;
    end
  end

  // The macro output arrives late in P1, so the bank's rows are registered before decode.
  always_ff @(posedge clk_i) begin
    read_bank_q <= read_fields.bank;
    if (read_valid_q) begin
      for (int unsigned way = 0; way < SfWays; way++) begin
        code_q[way] <= way_rdata[read_bank_q][way][RowCodeW-1:0];
      end
      plru_row_q <= plru_rdata[read_bank_q][PlruUsedW-1:0];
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

  assign unused_bits = ^{way_rdata, plru_rdata, read_fields.parity, write_fields.parity};

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(bank_read & bank_write)));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_q |-> !read_valid_i);

endmodule
