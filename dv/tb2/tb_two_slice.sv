module tb_two_slice;
  import fb_pkg::*;
  import fb_tb_pkg::*;
  import fb_two_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  fb_tb_if bus_a (.clk(clk));
  fb_tb_if bus_b (.clk(clk));
  fb_link_if link_a (.clk(clk));
  fb_link_if link_b (.clk(clk));

  assign link_a.ready_in = link_b.ready_out;
  assign link_b.ready_in = link_a.ready_out;

  // SLICES
`define FB_TWO_SLICE(inst, bus, link) \
  fb_home_slice inst ( \
    .clk_i(clk), \
    .rst_ni(bus.rst_n), \
    .req_valid_i(bus.req_valid), \
    .req_flit_i(bus.req_flit), \
    .req_credit_o(bus.req_credit), \
    .snp_valid_o(bus.snp_valid), \
    .snp_flit_o(bus.snp_flit), \
    .snp_credit_i(bus.snp_credit), \
    .rsp_out_valid_o(bus.rsp_out_valid), \
    .rsp_out_flit_o(bus.rsp_out_flit), \
    .rsp_out_credit_i(bus.rsp_out_credit), \
    .rsp_in_valid_i(bus.rsp_in_valid), \
    .rsp_in_flit_i(bus.rsp_in_flit), \
    .rsp_in_credit_o(bus.rsp_in_credit), \
    .dat_in_valid_i(bus.dat_in_valid), \
    .dat_in_flit_i(bus.dat_in_flit), \
    .dat_in_credit_o(bus.dat_in_credit), \
    .dat_out_valid_o(bus.dat_out_valid), \
    .dat_out_flit_o(bus.dat_out_flit), \
    .dat_out_credit_i(bus.dat_out_credit), \
    .lreq_valid_o(link.lreq_valid), \
    .lreq_flit_o(link.lreq_flit), \
    .lreq_credit_i(link.lreq_credit), \
    .lsnp_valid_i(link.lsnp_valid), \
    .lsnp_flit_i(link.lsnp_flit), \
    .lsnp_credit_o(link.lsnp_credit), \
    .lrsp_out_valid_o(link.lrsp_out_valid), \
    .lrsp_out_flit_o(link.lrsp_out_flit), \
    .lrsp_out_credit_i(link.lrsp_out_credit), \
    .lrsp_in_valid_i(link.lrsp_in_valid), \
    .lrsp_in_flit_i(link.lrsp_in_flit), \
    .lrsp_in_credit_o(link.lrsp_in_credit), \
    .ldat_out_valid_o(link.ldat_out_valid), \
    .ldat_out_flit_o(link.ldat_out_flit), \
    .ldat_out_credit_i(link.ldat_out_credit), \
    .ldat_in_valid_i(link.ldat_in_valid), \
    .ldat_in_flit_i(link.ldat_in_flit), \
    .ldat_in_credit_o(link.ldat_in_credit), \
    .link_ready_o(link.ready_out), \
    .link_ready_i(link.ready_in), \
    .m_axi_awid_o(bus.awid), \
    .m_axi_awaddr_o(bus.awaddr), \
    .m_axi_awlen_o(bus.awlen), \
    .m_axi_awsize_o(bus.awsize), \
    .m_axi_awburst_o(bus.awburst), \
    .m_axi_awlock_o(bus.awlock), \
    .m_axi_awcache_o(bus.awcache), \
    .m_axi_awprot_o(bus.awprot), \
    .m_axi_awqos_o(bus.awqos), \
    .m_axi_awvalid_o(bus.awvalid), \
    .m_axi_awready_i(bus.awready), \
    .m_axi_wdata_o(bus.wdata), \
    .m_axi_wstrb_o(bus.wstrb), \
    .m_axi_wlast_o(bus.wlast), \
    .m_axi_wvalid_o(bus.wvalid), \
    .m_axi_wready_i(bus.wready), \
    .m_axi_bid_i(bus.bid), \
    .m_axi_bresp_i(bus.bresp), \
    .m_axi_bvalid_i(bus.bvalid), \
    .m_axi_bready_o(bus.bready), \
    .m_axi_arid_o(bus.arid), \
    .m_axi_araddr_o(bus.araddr), \
    .m_axi_arlen_o(bus.arlen), \
    .m_axi_arsize_o(bus.arsize), \
    .m_axi_arburst_o(bus.arburst), \
    .m_axi_arlock_o(bus.arlock), \
    .m_axi_arcache_o(bus.arcache), \
    .m_axi_arprot_o(bus.arprot), \
    .m_axi_arqos_o(bus.arqos), \
    .m_axi_arvalid_o(bus.arvalid), \
    .m_axi_arready_i(bus.arready), \
    .m_axi_rid_i(bus.rid), \
    .m_axi_rdata_i(bus.rdata), \
    .m_axi_rresp_i(bus.rresp), \
    .m_axi_rlast_i(bus.rlast), \
    .m_axi_rvalid_i(bus.rvalid), \
    .m_axi_rready_o(bus.rready), \
    .psel_i(bus.psel), \
    .penable_i(bus.penable), \
    .pwrite_i(bus.pwrite), \
    .paddr_i(bus.paddr), \
    .pwdata_i(bus.pwdata), \
    .pstrb_i(bus.pstrb), \
    .pprot_i(bus.pprot), \
    .prdata_o(bus.prdata), \
    .pready_o(bus.pready), \
    .pslverr_o(bus.pslverr), \
    .way_drained_o(bus.way_drained), \
    .way_power_good_i(bus.way_power_good), \
    .irq_o(bus.irq) \
  );

  `FB_TWO_SLICE(dut_a, bus_a, link_a)
  `FB_TWO_SLICE(dut_b, bus_b, link_b)
`undef FB_TWO_SLICE

  // The link ports are on link_a and link_b, which fb_link_checks checks
  fb_tb_checks #(.LinkOnBus(1'b0)) checks_a (.bus(bus_a));
  fb_tb_checks #(.LinkOnBus(1'b0)) checks_b (.bus(bus_b));
  fb_link_checks #(.Name("link A")) link_checks_a (
    .link(link_a),
    .rst_n(bus_a.rst_n)
  );
  fb_link_checks #(.Name("link B")) link_checks_b (
    .link(link_b),
    .rst_n(bus_b.rst_n)
  );

  // TEST
  fb_knobs knobs;
  fb_two_sys sys;
  fb_two_tests tests;

  initial begin
    bus_a.rst_n = 1'b1;
    bus_b.rst_n = 1'b1;
    bus_a.way_power_good = '1;
    bus_b.way_power_good = '1;

    knobs = new();
    knobs.read_plusargs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "two_random";
    fb_rand::seed(knobs.seed);
    fbm_init(int'(knobs.agents), int'(NumAgents), int'(knobs.verbose));
    $display("INFO: test %s seed %0d, %s build, two slices", test_name, knobs.seed, IsLarge ? "Large" : "Small");

    sys = new(bus_a, bus_b, link_a, link_b, knobs);
    tests = new(sys);
    fork
      sys.run();
    join_none

    // Both slices go into reset with a falling edge before the first clock edge
    #1;
    bus_a.rst_n = 1'b0;
    bus_b.rst_n = 1'b0;
    repeat (10) @(negedge clk);
    bus_a.rst_n = 1'b1;
    bus_b.rst_n = 1'b1;

    tests.run(test_name);

    if (soft_errors != 0) tb_fail($sformatf("%0d port rule errors, first: %s", soft_errors, first_soft_error));
    if (fbm_errors() != 0) tb_fail({"line model: ", fbm_first_error()});
    $display("TEST PASSED: %s (%0d cycles)", test_name, now);
    $finish;
  end
endmodule
