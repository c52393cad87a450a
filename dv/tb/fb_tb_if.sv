interface fb_tb_if (
  input logic clk
);
  import fb_pkg::*;

  logic rst_n;

  // AGENT CHANNELS
  logic req_valid;
  fb_req_flit_t req_flit;
  logic req_credit;

  logic snp_valid;
  fb_snp_flit_t snp_flit;
  logic snp_credit;

  logic rsp_out_valid;
  fb_rsp_flit_t rsp_out_flit;
  logic rsp_out_credit;

  logic rsp_in_valid;
  fb_rsp_flit_t rsp_in_flit;
  logic rsp_in_credit;

  logic dat_in_valid;
  fb_dat_flit_t dat_in_flit;
  logic dat_in_credit;

  logic dat_out_valid;
  fb_dat_flit_t dat_out_flit;
  logic dat_out_credit;

  // LINK PORT
  logic lreq_valid;
  fb_req_flit_t lreq_flit;
  logic lreq_credit;

  logic lsnp_valid;
  fb_snp_flit_t lsnp_flit;
  logic lsnp_credit;

  logic lrsp_out_valid;
  fb_rsp_flit_t lrsp_out_flit;
  logic lrsp_out_credit;

  logic lrsp_in_valid;
  fb_rsp_flit_t lrsp_in_flit;
  logic lrsp_in_credit;

  logic ldat_out_valid;
  fb_dat_flit_t ldat_out_flit;
  logic ldat_out_credit;

  logic ldat_in_valid;
  fb_dat_flit_t ldat_in_flit;
  logic ldat_in_credit;

  logic link_ready_out;  // this slice initialized
  logic link_ready_in;  // remote home initialized

  // AXI4
  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // APB4
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;

  // WAY POWER AND INTERRUPT
  way_mask_t way_drained;
  way_mask_t way_power_good;
  logic irq;
endinterface
