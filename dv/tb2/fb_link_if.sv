interface fb_link_if (
  input logic clk
);
  import fb_pkg::*;

  // LINK OUTPUTS OF THE SLICE
  logic lreq_valid;
  fb_req_flit_t lreq_flit;
  logic lreq_credit;

  logic lrsp_out_valid;
  fb_rsp_flit_t lrsp_out_flit;
  logic lrsp_out_credit;

  logic ldat_out_valid;
  fb_dat_flit_t ldat_out_flit;
  logic ldat_out_credit;

  // LINK INPUTS OF THE SLICE
  logic lsnp_valid;
  fb_snp_flit_t lsnp_flit;
  logic lsnp_credit;

  logic lrsp_in_valid;
  fb_rsp_flit_t lrsp_in_flit;
  logic lrsp_in_credit;

  logic ldat_in_valid;
  fb_dat_flit_t ldat_in_flit;
  logic ldat_in_credit;

  // READY HANDSHAKE
  logic ready_out;
  logic ready_in;
endinterface
