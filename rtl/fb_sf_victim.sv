// Snoop-filter victim choice and tree pseudo-LRU update for one set.
module fb_sf_victim
  import fb_pkg::*;
(
  input way_mask_t invalid_i,  // free ways that may allocate
  input way_mask_t unique_i,  // valid UX ways that may be victimized
  input way_mask_t other_i,  // remaining valid ways that may be victimized
  input plru_t plru_i,
  output logic found_o,
  output way_t way_o,
  output way_mask_t pick_o,  // one-hot form of way_o
  output logic way_invalid_o,  // chosen way holds no entry, no back-invalidation

  input  logic  touch_hit_i,
  input  way_t  hit_way_i,
  input  logic  touch_victim_i,
  output plru_t plru_o
);

  localparam int unsigned Levels = WayW;
  localparam int unsigned Nodes = 2 * SfWays - 1;

  way_mask_t free_first;
  way_mask_t valid_candidates;
  logic [Nodes-1:0] reachable;
  logic [PlruW-1:0] go_right;
  way_mask_t plru_pick;
  way_mask_t pick;
  way_t touch_way;

  // FREE WAY FIRST
  assign free_first = invalid_i & ~(invalid_i - 1'b1);

  // PLRU WALK
  assign valid_candidates = (|unique_i) ? unique_i : other_i;

  // Each node knows whether its subtree holds a candidate, so the walk never
  // descends into an empty half and stays a fixed tree of muxes.
  always_comb begin
    reachable = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      reachable[PlruW+way] = valid_candidates[way];
    end
    for (int node = PlruW - 1; node >= 0; node--) begin
      reachable[node] = reachable[2*node+1] | reachable[2*node+2];
    end
  end

  always_comb begin
    for (int unsigned node = 0; node < PlruW; node++) begin
      go_right[node] = reachable[2*node+2] & (plru_i[node] | ~reachable[2*node+1]);
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      int unsigned node;
      logic on_path;
      node = 0;
      on_path = 1'b1;
      for (int level = Levels - 1; level >= 0; level--) begin
        if (way[level]) begin
          on_path = on_path & go_right[node];
          node = 2 * node + 2;
        end else begin
          on_path = on_path & ~go_right[node];
          node = 2 * node + 1;
        end
      end
      plru_pick[way] = on_path & valid_candidates[way];
    end
  end

  // CHOICE
  assign pick = (|invalid_i) ? free_first : plru_pick;
  assign found_o = |pick;
  assign way_invalid_o = |invalid_i;

  assign pick_o = pick;

  always_comb begin
    way_o = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      way_o |= pick[way] ? way_t'(way) : '0;
    end
  end

  // PLRU UPDATE
  assign touch_way = touch_hit_i ? hit_way_i : way_o;

  // Every node on the touched path is pointed at the other half.
  always_comb begin
    int unsigned node;
    plru_o = plru_i;
    node   = 0;
    if (touch_hit_i || (touch_victim_i && found_o)) begin
      for (int level = Levels - 1; level >= 0; level--) begin
        plru_o[node] = ~touch_way[level];
        node = touch_way[level] ? 2 * node + 2 : 2 * node + 1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  way_mask_t allowed;

  assign allowed = invalid_i | unique_i | other_i;

  // Checked only on known inputs, so the unknown start-up state raises nothing.
  always_comb begin
    if (!$isunknown({invalid_i, unique_i, other_i, plru_i})) begin
      assert ($onehot0(pick));
      assert (!found_o || allowed[way_o]);
    end
  end
`endif

endmodule
