// Error event and performance events of one SF pipe, registered after P4.
module fb_sf_report
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Operation in P4
  input logic valid_i,
  input set_t set_i,
  input dir_entry_t [SfWays-1:0] entries_i,
  input way_mask_t corrected_i,
  input way_mask_t body_err_i,
  input way_mask_t tag_err_i,
  input logic lookup_hit_i,
  input logic lookup_miss_i,
  input logic replay_i,
  input logic mig_grant_i,
  input logic mig_decay_i,
  input logic drain_moved_i,
  input logic drain_bi_i,
  input logic backinv_i,  // back-invalidation request chosen
  input logic atomic_i,  // first pass of a far atomic
  input logic stash_offer_i,  // stash offer sent to fb_snoop
  input logic stash_drop_i,  // stash dropped at this pass
  input logic stash_drop_remote_i,  // the same drop, because the line is remote

  output err_event_t err_o,
  output perf_vec_t perf_o,
  output logic [WayW:0] ecc_corrected_o  // ways corrected, for ECC_CORRECTED and its counter
);

  err_event_t err;
  perf_vec_t perf;
  logic [WayW:0] corrected_count;
  err_event_t err_q;
  perf_vec_t perf_q;
  logic [WayW:0] corrected_count_q;

  // ERROR EVENT
  // Each way with an error is one event, of its most severe kind. The lowest way of the most
  // severe kind is reported, and the other ways go to the overflow count as further events.
  way_mask_t err_ways;
  logic [WayW:0] err_way_count;

  assign err_ways = corrected_i | body_err_i | tag_err_i;

  always_comb begin
    err_way_count = '0;
    for (int way = 0; way < SfWays; way++) begin
      err_way_count = err_way_count + (WayW + 1)'(err_ways[way]);
    end
  end

  always_comb begin
    err = '0;
    err.set = set_i;
    if (valid_i && (|err_ways)) begin
      err.extra = ErrExtraW'(err_way_count - 1'b1);
    end
    if (valid_i) begin
      for (int way = SfWays - 1; way >= 0; way--) begin
        if (corrected_i[way]) begin
          err.valid = 1'b1;
          err.code  = ERR_ECC_CORRECTED;
          err.way   = way_t'(way);
          err.line  = {entries_i[way].tag.tag, set_i};
        end
      end
      for (int way = SfWays - 1; way >= 0; way--) begin
        if (body_err_i[way]) begin
          err.valid = 1'b1;
          err.code  = ERR_ECC_BODY_UNCORR;
          err.irq   = 1'b1;
          err.way   = way_t'(way);
          err.line  = {entries_i[way].tag.tag, set_i};
        end
      end
      for (int way = SfWays - 1; way >= 0; way--) begin
        if (tag_err_i[way]) begin
          err.valid = 1'b1;
          err.code  = ERR_ECC_TAG_UNCORR;
          err.fatal = 1'b1;
          err.irq   = 1'b1;
          err.way   = way_t'(way);
          err.line  = '0;
        end
      end
    end
  end

  // PERFORMANCE EVENTS
  always_comb begin
    perf = '0;
    perf[PERF_SF_HIT] = lookup_hit_i;
    perf[PERF_SF_MISS] = lookup_miss_i;
    perf[PERF_REPLAY] = replay_i;
    perf[PERF_MIG_GRANT] = mig_grant_i;
    perf[PERF_MIG_DECAY] = mig_decay_i;
    perf[PERF_ECC_CORRECTED] = valid_i && (|corrected_i);
    perf[PERF_DRAIN_MOVED] = drain_moved_i;
    perf[PERF_DRAIN_BACKINV] = drain_bi_i;
    perf[PERF_BACKINV] = backinv_i;
    perf[PERF_ATOMIC] = atomic_i;
    perf[PERF_STASH_OFFER] = stash_offer_i;
    perf[PERF_STASH_DROP] = stash_drop_i;
    perf[PERF_STASH_DROP_REMOTE] = stash_drop_remote_i;
  end

  // CORRECTED WAYS
  // One lookup can correct every way of its set, and each corrected way counts once.
  always_comb begin
    corrected_count = '0;
    for (int way = 0; way < SfWays; way++) begin
      corrected_count = corrected_count + (WayW + 1)'(corrected_i[way]);
    end
    if (!valid_i) begin
      corrected_count = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q             <= '0;
      perf_q            <= '0;
      corrected_count_q <= '0;
    end else begin
      err_q             <= err;
      perf_q            <= perf;
      corrected_count_q <= corrected_count;
    end
  end

  assign err_o           = err_q;
  assign perf_o          = perf_q;
  assign ecc_corrected_o = corrected_count_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |-> (perf == '0));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   perf[PERF_ECC_CORRECTED] == (corrected_count != '0));

  assert property (@(posedge clk_i) disable iff (!rst_ni) err.valid == (valid_i && (|err_ways)));

  // A pass offers a stash or drops it, never both
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stash_offer_i && stash_drop_i));

endmodule
