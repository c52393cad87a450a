// Counter and flag properties of fb_migratory.
module fb_migratory_props
  import fb_pkg::*;
(
  input logic clk_i,
  input mig_t mig_i,
  input logic enable_i,
  input logic [1:0] threshold_i,
  input logic dirty_read_i,
  input logic upgrade_nonowner_i,
  input logic grant_i,
  input logic wasted_grant_i
);

  mig_t mig;
  logic migrate;

  fb_migratory dut (
    .mig_i             (mig_i),
    .enable_i          (enable_i),
    .threshold_i       (threshold_i),
    .dirty_read_i      (dirty_read_i),
    .upgrade_nonowner_i(upgrade_nonowner_i),
    .grant_i           (grant_i),
    .wasted_grant_i    (wasted_grant_i),
    .mig_o             (mig),
    .migrate_o         (migrate)
  );

  // REFERENCE UPDATE
  // An Upgrade counts only against the flag held before this operation.
  logic count_up;
  logic [2:0] raised;
  logic [2:0] expected;

  assign count_up = upgrade_nonowner_i && mig_i.dirty_read;
  assign raised   = (count_up && mig_i.counter != 2'd3) ? 3'(mig_i.counter) + 3'd1 : 3'(mig_i.counter);
  assign expected = (wasted_grant_i && raised != 3'd0) ? raised - 3'd1 : raised;

  logic no_wrap_high;
  logic no_wrap_low;
  logic counter_matches;
  logic dirty_matches;
  logic grant_matches;
  logic migrate_matches;

  assign no_wrap_high    = !(mig_i.counter == 2'd3 && !wasted_grant_i && mig.counter != 2'd3);
  assign no_wrap_low     = !(mig_i.counter == 2'd0 && !count_up && mig.counter != 2'd0);
  assign counter_matches = 3'(mig.counter) == expected;
  assign dirty_matches   = mig.dirty_read == (dirty_read_i || (mig_i.dirty_read && !upgrade_nonowner_i));
  assign grant_matches   = mig.mig_grant == (grant_i || (mig_i.mig_grant && !wasted_grant_i));
  assign migrate_matches = migrate == (enable_i && mig_i.counter >= threshold_i);

`ifdef FORMAL
  always_comb begin
    a_no_wrap_high : assert (no_wrap_high);
    a_no_wrap_low : assert (no_wrap_low);
    a_counter : assert (counter_matches);
    a_dirty_read : assert (dirty_matches);
    a_grant_flag : assert (grant_matches);
    a_migrate : assert (migrate_matches);
  end
`else
  a_no_wrap_high_sva :
  assert property (@(posedge clk_i) mig_i.counter == 2'd3 && !wasted_grant_i |-> mig.counter == 2'd3);
  a_no_wrap_low_sva :
  assert property (@(posedge clk_i) mig_i.counter == 2'd0 && !count_up |-> mig.counter == 2'd0);
  a_counter_sva : assert property (@(posedge clk_i) 3'(mig.counter) == expected);
  a_dirty_read_sva : assert property (@(posedge clk_i) dirty_matches);
  a_grant_flag_sva : assert property (@(posedge clk_i) grant_matches);
  a_migrate_sva : assert property (@(posedge clk_i) migrate_matches);
`endif

endmodule
