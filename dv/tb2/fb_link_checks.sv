module fb_link_checks
  import fb_pkg::*;
  import fb_tb_pkg::tb_error;
#(
  parameter string Name = "link"
) (
  fb_link_if link,
  input logic rst_n
);
  logic both_ready;
  assign both_ready = link.ready_out && link.ready_in;

  // RESET AND READY
  bit clocked_in_reset = 1'b0;
  always @(posedge link.clk) if (!rst_n) clocked_in_reset <= 1'b1;

  assert property (@(posedge link.clk) !rst_n && clocked_in_reset |->
                   !(link.lreq_valid || link.lrsp_out_valid || link.ldat_out_valid || link.lsnp_credit ||
                     link.lrsp_in_credit || link.ldat_in_credit || link.ready_out))
  else tb_error($sformatf("%s: link port active during reset", Name));

  assert property (@(posedge link.clk) disable iff (!rst_n)
                   !$isunknown({link.lreq_valid, link.lrsp_out_valid, link.ldat_out_valid, link.lsnp_credit,
                                link.lrsp_in_credit, link.ldat_in_credit, link.ready_out}))
  else tb_error($sformatf("%s: link control output unknown after reset", Name));

  // No link input returns a credit before both slices are ready. Output credits count from reset, so a link
  // request may leave earlier and wait in the fabric.
  assert property (@(posedge link.clk) disable iff (!rst_n)
                   link.lsnp_credit || link.lrsp_in_credit || link.ldat_in_credit |-> both_ready)
  else tb_error($sformatf("%s: link input credit returned before both slices were ready", Name));

  // Once up, ready stays up until reset
  assert property (@(posedge link.clk) disable iff (!rst_n) link.ready_out |=> link.ready_out)
  else tb_error($sformatf("%s: link_ready_o fell without a reset", Name));
endmodule
