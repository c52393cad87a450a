// Exhaustive unit test of the migratory detector update.
module tb_migratory;
  import fb_pkg::*;

  mig_t mig_in;
  logic enable;
  logic [1:0] threshold;
  logic dirty_read;
  logic upgrade_nonowner;
  logic grant;
  logic wasted_grant;
  mig_t mig_out;
  logic migrate;
  int errors;
  int cases;

  fb_migratory u_dut (
    .mig_i             (mig_in),
    .enable_i          (enable),
    .threshold_i       (threshold),
    .dirty_read_i      (dirty_read),
    .upgrade_nonowner_i(upgrade_nonowner),
    .grant_i           (grant),
    .wasted_grant_i    (wasted_grant),
    .mig_o             (mig_out),
    .migrate_o         (migrate)
  );

  // REFERENCE
  // Events of one operation act in a fixed order: an Upgrade sees the dirty-read flag the
  // entry held before the operation, and a grant in the same operation as a decay stays set.
  function automatic mig_t expected(mig_t state, logic read_event, logic upgrade_event,
                                    logic grant_event, logic wasted_event);
    int   counter;
    mig_t next;
    next    = state;
    counter = int'(state.counter);
    if (upgrade_event && state.dirty_read) begin
      counter = (counter < 3) ? counter + 1 : 3;
      next.dirty_read = 1'b0;
    end
    if (read_event) next.dirty_read = 1'b1;
    if (wasted_event) begin
      counter = (counter > 0) ? counter - 1 : 0;
      next.mig_grant = 1'b0;
    end
    if (grant_event) next.mig_grant = 1'b1;
    next.counter = 2'(counter);
    return next;
  endfunction

  initial begin
    mig_t want;
    errors = 0;
    cases  = 0;
    for (int unsigned state = 0; state < 16; state++) begin
      for (int unsigned mode = 0; mode < 8; mode++) begin
        for (int unsigned events = 0; events < 16; events++) begin
          mig_in = mig_t'(state);
          {enable, threshold} = 3'(mode);
          {dirty_read, upgrade_nonowner, grant, wasted_grant} = 4'(events);
          #1;
          cases++;
          want = expected(mig_in, dirty_read, upgrade_nonowner, grant, wasted_grant);
          if (mig_out !== want) begin
            errors++;
            $error("state %b events %b: mig %b, expected %b", mig_in, events, mig_out, want);
          end
          if (migrate !== (enable && int'(mig_in.counter) >= int'(threshold))) begin
            errors++;
            $error("state %b enable %b threshold %0d: migrate %b", mig_in, enable, threshold,
                   migrate);
          end
        end
      end
    end

    // A read-then-upgrade sequence reaches the threshold and a wasted grant decays it
    mig_in = '0;
    {enable, threshold} = {1'b1, 2'd2};
    {upgrade_nonowner, grant, wasted_grant} = '0;
    for (int round = 0; round < 2; round++) begin
      dirty_read = 1'b1;
      #1 mig_in = mig_out;
      dirty_read = 1'b0;
      upgrade_nonowner = 1'b1;
      #1 mig_in = mig_out;
      upgrade_nonowner = 1'b0;
    end
    #1;
    if (!migrate || mig_in.counter != 2'd2) begin
      errors++;
      $error("two read-upgrade rounds did not reach threshold 2");
    end
    wasted_grant = 1'b1;
    #1 mig_in = mig_out;
    wasted_grant = 1'b0;
    #1;
    if (migrate) begin
      errors++;
      $error("a wasted grant did not take the counter below the threshold");
    end

    if (errors == 0 && cases == 2048) begin
      $display("PASS");
    end else begin
      $error("%0d mismatches in %0d cases", errors, cases);
    end
    $finish;
  end

endmodule
