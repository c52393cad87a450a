// Checks that the synthesized slice leaves reset with every control output known.
module fb_gate_checks (
  fb_tb_if bus
);
  logic [20:0] control_outputs;
  int unsigned cycles_checked;
  int unsigned cycles_unknown;

  assign control_outputs = {bus.snp_valid, bus.rsp_out_valid, bus.dat_out_valid, bus.req_credit,
                            bus.rsp_in_credit, bus.dat_in_credit, bus.arvalid, bus.awvalid, bus.wvalid,
                            bus.rready, bus.bready, bus.pready, bus.pslverr, bus.irq, bus.lreq_valid,
                            bus.lrsp_out_valid, bus.ldat_out_valid, bus.lsnp_credit, bus.lrsp_in_credit,
                            bus.ldat_in_credit, bus.link_ready_out};

  always @(posedge bus.clk) begin
    if (bus.rst_n === 1'b1) begin
      if ($isunknown(control_outputs) || $isunknown(bus.way_drained)) begin
        if (cycles_unknown < 10) begin
          $error("control output unknown %0d cycles after reset (snp, rsp, dat, credits, ar, aw, w, r, b, pready, pslverr, irq, link valids, link credits, link ready, way_drained: %b, %b)",
                 cycles_checked, control_outputs, bus.way_drained);
        end
        cycles_unknown <= cycles_unknown + 1;
      end
      cycles_checked <= cycles_checked + 1;
    end else begin
      cycles_checked <= 0;
    end
  end

  final begin
    if (cycles_checked == 0) $error("no cycle after reset was checked");
    else if (cycles_unknown != 0) $error("control outputs unknown in %0d of %0d cycles after reset", cycles_unknown, cycles_checked);
    else $display("INFO: control outputs known in each of %0d cycles after reset", cycles_checked);
  end
endmodule

bind tb_top fb_gate_checks u_gate_checks (.bus(bus));
