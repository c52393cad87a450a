// Migratory sharing detector update for one directory entry.
module fb_migratory
  import fb_pkg::*;
(
  input mig_t mig_i,
  input logic enable_i,
  input logic [1:0] threshold_i,
  input logic dirty_read_i,  // ReadShared served by a dirty owner
  input logic upgrade_nonowner_i,  // Upgrade from a sharer that is not the owner
  input logic grant_i,  // migratory exclusive grant given
  input logic wasted_grant_i,  // grantee found clean by another agent's snoop
  output mig_t mig_o,
  output logic migrate_o
);

  localparam logic [1:0] CounterMax = 2'd3;

  // The events of one operation are applied in this order, so an Upgrade consumes
  // the dirty-read flag the entry held before this operation.
  always_comb begin
    mig_o = mig_i;

    if (upgrade_nonowner_i && mig_i.dirty_read) begin
      if (mig_o.counter != CounterMax) begin
        mig_o.counter = mig_o.counter + 2'd1;
      end
      mig_o.dirty_read = 1'b0;
    end

    if (dirty_read_i) begin
      mig_o.dirty_read = 1'b1;
    end

    if (wasted_grant_i) begin
      if (mig_o.counter != '0) begin
        mig_o.counter = mig_o.counter - 2'd1;
      end
      mig_o.mig_grant = 1'b0;
    end

    if (grant_i) begin
      mig_o.mig_grant = 1'b1;
    end
  end

  assign migrate_o = enable_i && (mig_i.counter >= threshold_i);

  // ASSERTIONS
  // X checks would trip synthesis, so these sit outside it
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({mig_i, dirty_read_i, upgrade_nonowner_i, grant_i, wasted_grant_i})) begin
      assert final (mig_o.counter - mig_i.counter inside {2'd0, 2'd1, 2'd3});
    end
  end
`endif

endmodule
