module fb_tb_checks
  import fb_pkg::*;
  import fb_tb_pkg::tb_error;
  import fb_tb_pkg::overrun_test;
#(
  parameter bit LinkOnBus = 1'b1  // the link port is wired to bus, not to a link interface of its own
) (
  fb_tb_if bus
);
  localparam int unsigned InitCycles = 256;

  // CREDIT COUNTS
  int snp_avail;
  int rsp_avail;
  int dat_avail;
  int req_given;
  int rsp_in_given;
  int dat_in_given;
  int unsigned since_reset;

  always_ff @(posedge bus.clk or negedge bus.rst_n) begin
    if (!bus.rst_n) begin
      snp_avail <= 0;
      rsp_avail <= 0;
      dat_avail <= 0;
      req_given <= 0;
      rsp_in_given <= 0;
      dat_in_given <= 0;
      since_reset <= 0;
    end else begin
      snp_avail <= snp_avail + int'(bus.snp_credit) - int'(bus.snp_valid);
      rsp_avail <= rsp_avail + int'(bus.rsp_out_credit) - int'(bus.rsp_out_valid);
      dat_avail <= dat_avail + int'(bus.dat_out_credit) - int'(bus.dat_out_valid);
      req_given <= req_given + int'(bus.req_credit) - int'(bus.req_valid);
      rsp_in_given <= rsp_in_given + int'(bus.rsp_in_credit) - int'(bus.rsp_in_valid);
      dat_in_given <= dat_in_given + int'(bus.dat_in_credit) - int'(bus.dat_in_valid);
      if (since_reset < InitCycles) since_reset <= since_reset + 1;
    end
  end

  // RESET AND INITIALIZATION
  // In a two-state simulator an internal reset net can start low and never fall, so the flops behind it take their
  // reset only at the first clock edge. The power-up check starts at the second edge in reset for that reason.
  bit clocked_in_reset = 1'b0;
  always @(posedge bus.clk) if (!bus.rst_n) clocked_in_reset <= 1'b1;

  property quiet_in_reset;
    @(posedge bus.clk) !bus.rst_n && clocked_in_reset |->
        !(bus.snp_valid || bus.rsp_out_valid || bus.dat_out_valid || bus.req_credit || bus.rsp_in_credit ||
          bus.dat_in_credit || bus.arvalid || bus.awvalid || bus.wvalid);
  endproperty
  assert property (quiet_in_reset)
  else tb_error("slice offered or accepted a transfer during reset");

  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) since_reset < InitCycles |-> !bus.req_credit)
  else tb_error("REQ credit returned before SF initialization could finish");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) since_reset < InitCycles |-> !bus.rsp_in_credit)
  else tb_error("RSP credit returned before SF initialization could finish");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) since_reset < InitCycles |-> !bus.dat_in_credit)
  else tb_error("DAT credit returned before SF initialization could finish");

  logic [10:0] control_outputs;
  assign control_outputs = {bus.snp_valid, bus.rsp_out_valid, bus.dat_out_valid, bus.req_credit, bus.rsp_in_credit,
                            bus.dat_in_credit, bus.arvalid, bus.awvalid, bus.wvalid, bus.rready, bus.bready};

  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(control_outputs))
  else tb_error($sformatf("control output unknown after reset (snp, rsp, dat, credits, ar, aw, w, r, b: %b)",
                         control_outputs));

  if (LinkOnBus) begin : g_link_outputs
    logic [6:0] link_outputs;
    assign link_outputs = {bus.lreq_valid, bus.lrsp_out_valid, bus.ldat_out_valid, bus.lsnp_credit,
                           bus.lrsp_in_credit, bus.ldat_in_credit, bus.link_ready_out};

    assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(link_outputs))
    else tb_error($sformatf("link output unknown after reset (lreq, lrsp, ldat valids, credits, ready: %b)",
                           link_outputs));
  end

  // AGENT CHANNEL CREDITS
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) bus.snp_valid |-> snp_avail > 0)
  else tb_error("SNP flit sent without a credit");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) bus.rsp_out_valid |-> rsp_avail > 0)
  else tb_error("RSP flit sent without a credit");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) bus.dat_out_valid |-> dat_avail > 0)
  else tb_error("DAT flit sent without a credit");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || overrun_test) bus.req_valid |-> req_given > 0)
  else tb_error("testbench sent a REQ flit without a credit");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || overrun_test) bus.rsp_in_valid |-> rsp_in_given > 0)
  else tb_error("testbench sent an RSP flit without a credit");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || overrun_test) bus.dat_in_valid |-> dat_in_given > 0)
  else tb_error("testbench sent a DAT flit without a credit");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || overrun_test) req_given <= int'(ReqCredits))
  else tb_error("more REQ credits outstanding than the slice has buffers");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || overrun_test) rsp_in_given <= int'(RspInCredits))
  else tb_error("more RSP credits outstanding than the slice has buffers");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || overrun_test) dat_in_given <= int'(DatInCredits))
  else tb_error("more DAT credits outstanding than the slice has buffers");

  // AXI HANDSHAKES
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
                   bus.arvalid && !bus.arready |=> bus.arvalid &&
                   $stable({bus.arid, bus.araddr, bus.arlen, bus.arsize, bus.arburst, bus.arlock, bus.arcache,
                            bus.arprot, bus.arqos}))
  else tb_error("AR changed before ARREADY");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
                   bus.awvalid && !bus.awready |=> bus.awvalid &&
                   $stable({bus.awid, bus.awaddr, bus.awlen, bus.awsize, bus.awburst, bus.awlock, bus.awcache,
                            bus.awprot, bus.awqos}))
  else tb_error("AW changed before AWREADY");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
                   bus.wvalid && !bus.wready |=> bus.wvalid && $stable({bus.wdata, bus.wstrb, bus.wlast}))
  else tb_error("W changed before WREADY");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
                   bus.rvalid && !bus.rready |=> bus.rvalid && $stable({bus.rid, bus.rdata, bus.rresp, bus.rlast}))
  else tb_error("memory model changed R before RREADY");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
                   bus.bvalid && !bus.bready |=> bus.bvalid && $stable({bus.bid, bus.bresp}))
  else tb_error("memory model changed B before BREADY");

  // SNOOP FIELDS
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
                   bus.snp_valid && !(bus.snp_flit.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN})
                   |-> bus.snp_flit.fwd_agent == '0 && bus.snp_flit.fwd_txn_id == '0)
  else begin
    fb_snp_flit_t flit;
    flit = $sampled(bus.snp_flit);
    tb_error($sformatf("%s to agent %0d line 0x%0h carries fwd_agent %0d and fwd_txn_id %0d", flit.opcode.name(), flit.tgt,
                       flit.line, flit.fwd_agent, flit.fwd_txn_id));
  end

  // APB
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
                   bus.psel && bus.penable |-> !$isunknown({bus.pready, bus.pslverr}))
  else tb_error("APB PREADY or PSLVERR unknown in the access phase");
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
                   bus.psel && !bus.penable |=> bus.psel && bus.penable)
  else tb_error("APB setup phase not followed by an access phase");
endmodule
