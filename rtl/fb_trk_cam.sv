// Line and set compares of the tracker against admissions, victims and releases.
module fb_trk_cam
  import fb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // Tracker entries
  input  logic [TrkEntries-1:0] entry_valid_i,
  input  logic [TrkEntries-1:0] entry_tail_i,
  input  logic [TrkEntries-1:0] entry_first_done_i,
  input  logic [TrkEntries-1:0] entry_holds_i,  // first pass hit or allocated its way
  input  line_t [TrkEntries-1:0] entry_line_i,
  input  way_t [TrkEntries-1:0] entry_way_i,

  // Admission compare
  input  line_t admit_line_i,
  input  logic [BiEntries-1:0] bi_line_valid_i,
  input  line_t [BiEntries-1:0] bi_line_i,
  input  logic [NumPipes-1:0] p5_victim_valid_i,
  input  line_t [NumPipes-1:0] p5_victim_line_i,
  output logic [TrkEntries-1:0] admit_tail_o,  // tail of the new line
  output logic [TrkEntries-1:0] admit_match_o,  // every entry of the new line
  output logic admit_bi_o,  // line under back-invalidation or just victimized
  output logic admit_victim_o,  // line sent to back-invalidation in this cycle

  // Victim compare at P5, a cycle after the victim choice
  input  logic [NumPipes-1:0] victim_query_valid_i,
  input  line_t [NumPipes-1:0] victim_query_line_i,
  output logic [TrkEntries-1:0] victim_hit_o,

  // Back-invalidation release and sweep progress
  input  logic bi_release_valid_i,
  input  line_t bi_release_line_i,
  output logic [TrkEntries-1:0] bi_release_hit_o,
  input  logic [NumPipes-1:0] sweep_passed_valid_i,
  input  set_t [NumPipes-1:0] sweep_passed_set_i,
  output logic [TrkEntries-1:0] sweep_passed_hit_o,
  input  logic [NumPipes-1:0] sweep_flag_valid_i,
  input  way_mask_t [NumPipes-1:0] sweep_flag_ways_i,  // in set sweep_passed_set_i
  output logic [TrkEntries-1:0] sweep_flag_hit_o,

  // Busy ways
  input  set_t [NumPipes-1:0] busy_query_set_i,  // answered in the next cycle
  output way_mask_t [NumPipes-1:0] busy_ways_o
);

  // ADMISSION
  logic admit_released;
  logic [BiEntries-1:0] bi_hit;
  logic [NumPipes-1:0] p5_hit;

  assign admit_released = bi_release_valid_i && (bi_release_line_i == admit_line_i);

  always_comb begin
    for (int i = 0; i < TrkEntries; i++) begin
      admit_match_o[i] = entry_valid_i[i] && (entry_line_i[i] == admit_line_i);
      admit_tail_o[i] = admit_match_o[i] && entry_tail_i[i];
    end
    for (int b = 0; b < BiEntries; b++) begin
      bi_hit[b] = bi_line_valid_i[b] && (bi_line_i[b] == admit_line_i);
    end
    for (int p = 0; p < NumPipes; p++) begin
      p5_hit[p] = p5_victim_valid_i[p] && (p5_victim_line_i[p] == admit_line_i);
    end
  end

  // A back-invalidation entry that frees in this cycle no longer holds the new request.
  assign admit_bi_o = ((|bi_hit) || (|p5_hit)) && !admit_released;

  always_comb begin
    admit_victim_o = 1'b0;
    for (int p = 0; p < NumPipes; p++) begin
      admit_victim_o |= victim_query_valid_i[p] && (victim_query_line_i[p] == admit_line_i);
    end
  end

  // VICTIM COMPARE
  always_comb begin
    for (int i = 0; i < TrkEntries; i++) begin
      victim_hit_o[i] = 1'b0;
      for (int p = 0; p < NumPipes; p++) begin
        victim_hit_o[i] |= victim_query_valid_i[p] && (victim_query_line_i[p] == entry_line_i[i]);
      end
      victim_hit_o[i] = victim_hit_o[i] && entry_valid_i[i] && !entry_first_done_i[i];
    end
  end

  // RELEASES AND SWEEP
  always_comb begin
    for (int i = 0; i < TrkEntries; i++) begin
      bi_release_hit_o[i] = bi_release_valid_i && entry_valid_i[i] &&
          (bi_release_line_i == entry_line_i[i]);
      sweep_passed_hit_o[i] = 1'b0;
      sweep_flag_hit_o[i] = 1'b0;
      for (int p = 0; p < NumPipes; p++) begin
        if (sweep_passed_valid_i[p] && (sweep_passed_set_i[p] == line_set(entry_line_i[i]))) begin
          sweep_passed_hit_o[i] = 1'b1;
          sweep_flag_hit_o[i] |= sweep_flag_valid_i[p] && sweep_flag_ways_i[p][entry_way_i[i]];
        end
      end
      sweep_passed_hit_o[i] = sweep_passed_hit_o[i] && entry_valid_i[i];
      sweep_flag_hit_o[i] = sweep_flag_hit_o[i] && entry_valid_i[i] && entry_holds_i[i];
    end
  end

  // BUSY WAYS
  // The pipe names the set a cycle before it takes the answer, so the set compare is registered.
  // An entry allocated in between cannot hold a way yet, so the answer matches the entries as they
  // are when it is taken.
  logic [NumPipes-1:0][TrkEntries-1:0] busy_match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_match_q <= '0;
    end else begin
      for (int p = 0; p < NumPipes; p++) begin
        for (int i = 0; i < TrkEntries; i++) begin
          busy_match_q[p][i] <= (line_set(entry_line_i[i]) == busy_query_set_i[p]);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPipes; p++) begin
      busy_ways_o[p] = '0;
      for (int i = 0; i < TrkEntries; i++) begin
        if (entry_valid_i[i] && entry_holds_i[i] && busy_match_q[p][i]) begin
          busy_ways_o[p][entry_way_i[i]] = 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  // Held off in reset, where the entries may still hold their power-up values
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(admit_tail_o));

endmodule
