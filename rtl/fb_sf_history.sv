// SF pipe set from P3 to P7: entry bypasses, tag compare, the update at P4 and the write history.
module fb_sf_history
  import fb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // P2 read
  input set_t p2_set_i,
  input line_t p2_line_i,
  input logic p2_lookup_i,
  input dir_entry_t [SfWays-1:0] p2_entries_i,
  input way_mask_t p2_fix_i,
  input way_mask_t p2_corrected_i,
  input way_mask_t p2_tag_err_i,
  input way_mask_t p2_body_err_i,
  input plru_t p2_plru_i,
  input logic p2_tag_lost_i,
  input logic p2_plru_fix_i,
  input logic [BiEntries-1:0] bi_line_valid_i,  // lines under back-invalidation
  input line_t [BiEntries-1:0] bi_line_i,

  // P3 operation
  input set_t p3_set_i,
  input line_t p3_line_i,
  input way_mask_t p3_live_i,
  input way_mask_t p3_alloc_i,
  input way_mask_t p3_busy_i,

  // P3 set and hits, for the stash view
  output dir_entry_t [SfWays-1:0] p3_entries_o,
  output way_mask_t p3_hit_o,
  output logic p3_tag_lost_o,  // the set's mark or a tag error in the operation's own read
  output dir_entry_t p3_hit_entry_o,

  // P4 set and ways
  output dir_entry_t [SfWays-1:0] p4_entries_o,
  output plru_t p4_plru_o,
  output way_mask_t p4_corrected_o,
  output way_mask_t p4_tag_err_o,
  output way_mask_t p4_body_err_o,
  output way_mask_t p4_hit_o,
  output dir_entry_t p4_hit_entry_o,  // hit entry of the P3 view
  output way_mask_t p4_invalid_o,  // victim candidates
  output way_mask_t p4_unique_o,
  output way_mask_t p4_other_o,
  output way_mask_t p4_blocked_o,
  output logic p4_lost_o,

  // P4 operation and its decision
  input logic p4_valid_i,
  input set_t p4_set_i,
  input plru_t p4_plru_next_i,  // after the update
  input logic tracker_op_i,
  input logic act_i,
  input logic hit_i,
  input way_t hit_way_i,
  input logic dec_write_i,
  input logic dec_bi_hit_i,
  input dir_entry_t dec_entry_i,
  input logic victim_found_i,
  input way_t victim_way_i,
  input logic sweep_op_i,
  input way_mask_t sweep_change_i,
  input dir_entry_t sweep_entry_i,
  input way_mask_t sweep_move_to_i,
  input dir_entry_t sweep_move_entry_i,
  input logic sweep_bi_valid_i,
  input way_t sweep_bi_way_i,
  input logic uncorr_bi_i,
  input way_mask_t uncorr_pick_i,
  input logic p4_bi_valid_i,
  input tag_t p4_bi_tag_i,
  input logic p5_bi_valid_i,
  input line_t p5_bi_line_i,

  // P4 result
  output way_mask_t p4_write_o,
  output logic p4_tag_lost_next_o,

  // P5 write of the bank
  output logic p5_write_o,
  output logic [BankW-1:0] p5_bank_o,
  output set_t p5_set_o,
  output way_mask_t p5_ways_o,
  output dir_entry_t [SfWays-1:0] p5_entries_o,
  output logic p5_plru_write_o,
  output plru_t p5_plru_o,
  output logic p5_tag_lost_o
);

  typedef dir_entry_t [SfWays-1:0] set_entries_t;

  // ==========================================================================
  // P4 SET UPDATE
  // ==========================================================================

  set_entries_t p4_entries_q;
  plru_t p4_plru_q;
  logic p4_tag_lost_q;
  logic p4_plru_fix_q;
  way_mask_t p4_fix_q;
  way_mask_t p4_corrected_q;
  way_mask_t p4_tag_err_q;
  way_mask_t p4_body_err_q;
  way_mask_t p4_hit_q;
  way_mask_t p4_invalid_q;
  way_mask_t p4_unique_q;
  way_mask_t p4_other_q;
  way_mask_t p4_blocked_q;
  logic p4_lost_q;

  set_entries_t p4_entries;  // end-of-cycle result
  way_mask_t p4_change;
  way_mask_t p4_write;
  way_mask_t p4_touch;
  logic p4_tag_lost;
  logic p4_plru_write;

  always_comb begin
    way_t write_way;
    p4_entries = p4_entries_q;
    p4_change  = p4_tag_err_q | p4_body_err_q;
    write_way  = hit_i ? hit_way_i : victim_way_i;

    if (act_i && dec_write_i && (hit_i || victim_found_i)) begin
      p4_entries[write_way] = dec_entry_i;
      p4_change[write_way]  = 1'b1;
    end

    if (act_i && dec_bi_hit_i) begin
      p4_entries[hit_way_i] = '0;
      p4_change[hit_way_i]  = 1'b1;
    end

    // A move writes its free way with the entry and the drained way I
    if (sweep_op_i) begin
      for (int unsigned way = 0; way < SfWays; way++) begin
        if (sweep_move_to_i[way]) begin
          p4_entries[way] = sweep_move_entry_i;
        end else if (sweep_change_i[way]) begin
          p4_entries[way] = (sweep_bi_valid_i && (sweep_bi_way_i == way_t'(way))) ? sweep_entry_i : '0;
        end
      end
      p4_change = p4_change | sweep_change_i;
    end

    if (uncorr_bi_i) begin
      for (int unsigned way = 0; way < SfWays; way++) begin
        if (uncorr_pick_i[way]) begin
          p4_entries[way] = '0;
        end
      end
    end
  end

  assign p4_tag_lost = p4_tag_lost_q || (|p4_tag_err_q);
  assign p4_write = p4_valid_i ? (p4_change | p4_fix_q) : '0;
  assign p4_touch = p4_change | (tracker_op_i ? p4_hit_q : '0);
  assign p4_plru_write = p4_valid_i && ((p4_plru_next_i != p4_plru_q) ||
                                        (p4_tag_lost != p4_tag_lost_q) || p4_plru_fix_q);

  assign p4_write_o = p4_write;
  assign p4_tag_lost_next_o = p4_tag_lost;

  // ==========================================================================
  // P5 WRITE, P6 AND P7 HISTORY
  // ==========================================================================

  logic p5_valid_q;
  set_t p5_set_q;
  set_entries_t p5_entries_q;
  plru_t p5_plru_q;
  logic p5_tag_lost_q;
  way_mask_t p5_write_q;
  way_mask_t p5_touch_q;
  logic p5_plru_write_q;

  logic p6_valid_q;
  set_t p6_set_q;
  set_entries_t p6_entries_q;
  plru_t p6_plru_q;
  logic p6_tag_lost_q;
  way_mask_t p6_touch_q;
  logic p6_bi_valid_q;
  tag_t p6_bi_tag_q;

  logic p7_valid_q;
  set_t p7_set_q;
  set_entries_t p7_entries_q;
  plru_t p7_plru_q;
  logic p7_tag_lost_q;

  // P5 loads the pin registers and the macro writes at the end of P6. P6 and P7 hold the
  // result for the P3-entry bypass until the read of a younger operation can see the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q      <= 1'b0;
      p5_write_q      <= '0;
      p5_plru_write_q <= 1'b0;
      p6_valid_q      <= 1'b0;
      p6_bi_valid_q   <= 1'b0;
      p7_valid_q      <= 1'b0;
    end else begin
      p5_valid_q      <= p4_valid_i;
      p5_write_q      <= p4_write;
      p5_plru_write_q <= p4_plru_write;
      p6_valid_q      <= p5_valid_q;
      p6_bi_valid_q   <= p5_bi_valid_i;
      p7_valid_q      <= p6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p5_set_q      <= p4_set_i;
    p5_entries_q  <= p4_entries;
    p5_plru_q     <= p4_plru_next_i;
    p5_tag_lost_q <= p4_tag_lost;
    p5_touch_q    <= p4_touch;
    p6_set_q      <= p5_set_q;
    p6_entries_q  <= p5_entries_q;
    p6_plru_q     <= p5_plru_q;
    p6_tag_lost_q <= p5_tag_lost_q;
    p6_touch_q    <= p5_touch_q;
    p6_bi_tag_q   <= line_tag(p5_bi_line_i);
    p7_set_q      <= p6_set_q;
    p7_entries_q  <= p6_entries_q;
    p7_plru_q     <= p6_plru_q;
    p7_tag_lost_q <= p6_tag_lost_q;
  end

  assign p5_write_o = p5_valid_q && ((|p5_write_q) || p5_plru_write_q);
  assign p5_bank_o = p5_set_q[BankW:1];
  assign p5_set_o = p5_set_q;
  assign p5_ways_o = p5_write_q;
  assign p5_entries_o = p5_entries_q;
  assign p5_plru_write_o = p5_plru_write_q;
  assign p5_plru_o = p5_plru_q;
  assign p5_tag_lost_o = p5_tag_lost_q;

  // ==========================================================================
  // P3 ENTRY BYPASS
  // ==========================================================================

  set_entries_t p2_entries;
  way_mask_t p2_fix;
  way_mask_t p2_corrected;
  way_mask_t p2_tag_err;
  way_mask_t p2_body_err;
  plru_t p2_plru;
  logic p2_tag_lost;
  logic p2_plru_fix;

  assign p2_entries   = p2_entries_i;
  assign p2_fix       = p2_fix_i;
  assign p2_corrected = p2_corrected_i;
  assign p2_tag_err   = p2_tag_err_i;
  assign p2_body_err  = p2_body_err_i;
  assign p2_plru      = p2_plru_i;
  assign p2_tag_lost  = p2_tag_lost_i;
  assign p2_plru_fix  = p2_plru_fix_i;

  logic p2_same4;
  logic p2_same5;
  logic p2_same6;
  logic p2_same7;
  logic p2_lost4;
  logic p2_lost5;
  logic p2_lost6;
  logic p2_under_bi;
  tag_t p2_tag;

  assign p2_tag   = line_tag(p2_line_i);
  assign p2_same4 = p4_valid_i && (p4_set_i == p2_set_i);
  assign p2_same5 = p5_valid_q && (p5_set_q == p2_set_i);
  assign p2_same6 = p6_valid_q && (p6_set_q == p2_set_i);
  assign p2_same7 = p7_valid_q && (p7_set_q == p2_set_i);
  assign p2_lost4 = p2_same4 && p4_bi_valid_i && (p4_bi_tag_i == p2_tag);
  assign p2_lost5 = p2_same5 && p5_bi_valid_i && (line_tag(p5_bi_line_i) == p2_tag);
  assign p2_lost6 = p2_same6 && p6_bi_valid_q && (p6_bi_tag_q == p2_tag);

  // A lookup that reaches the pipe after its line left for a back-invalidation replays, because
  // a tracker entry admitted in the cycle of the victim choice may already have issued it.
  always_comb begin
    p2_under_bi = 1'b0;
    for (int entry = 0; entry < BiEntries; entry++) begin
      p2_under_bi |= bi_line_valid_i[entry] && (bi_line_i[entry] == p2_line_i);
    end
    p2_under_bi = p2_under_bi && p2_lookup_i;
  end

  set_entries_t p3_entries_q;
  plru_t p3_plru_q;
  logic p3_tag_lost_q;
  logic p3_plru_fix_q;
  way_mask_t p3_fix_q;
  way_mask_t p3_corrected_q;
  way_mask_t p3_tag_err_q;
  way_mask_t p3_body_err_q;
  way_mask_t p3_held_q;
  logic p3_lost_q;

  always_ff @(posedge clk_i) begin
    p3_held_q <= (p2_same4 ? p4_touch : '0) | (p2_same5 ? p5_touch_q : '0) |
                 (p2_same6 ? p6_touch_q : '0);
    p3_lost_q <= p2_lost4 || p2_lost5 || p2_lost6 || p2_under_bi;

    // The youngest older operation on the set supplies the whole set, and it has
    // already corrected and reported what this read found.
    if (p2_same4 || p2_same5 || p2_same6 || p2_same7) begin
      p3_fix_q       <= '0;
      p3_corrected_q <= '0;
      p3_tag_err_q   <= '0;
      p3_body_err_q  <= '0;
      p3_plru_fix_q  <= 1'b0;
    end else begin
      p3_fix_q       <= p2_fix;
      p3_corrected_q <= p2_corrected;
      p3_tag_err_q   <= p2_tag_err;
      p3_body_err_q  <= p2_body_err;
      p3_plru_fix_q  <= p2_plru_fix;
    end

    if (p2_same4) begin
      p3_entries_q  <= p4_entries;
      p3_plru_q     <= p4_plru_next_i;
      p3_tag_lost_q <= p4_tag_lost;
    end else if (p2_same5) begin
      p3_entries_q  <= p5_entries_q;
      p3_plru_q     <= p5_plru_q;
      p3_tag_lost_q <= p5_tag_lost_q;
    end else if (p2_same6) begin
      p3_entries_q  <= p6_entries_q;
      p3_plru_q     <= p6_plru_q;
      p3_tag_lost_q <= p6_tag_lost_q;
    end else if (p2_same7) begin
      p3_entries_q  <= p7_entries_q;
      p3_plru_q     <= p7_plru_q;
      p3_tag_lost_q <= p7_tag_lost_q;
    end else begin
      p3_entries_q  <= p2_entries;
      p3_plru_q     <= p2_plru;
      p3_tag_lost_q <= p2_tag_lost;
    end
  end

  // ==========================================================================
  // P3 TAG COMPARE
  // ==========================================================================

  tag_t p3_tag;
  way_mask_t p3_hit;

  assign p3_entries_o = p3_entries_q;
  assign p3_hit_o = p3_hit;
  assign p3_tag_lost_o = p3_tag_lost_q || (|p3_tag_err_q);
  way_mask_t p3_invalid;
  way_mask_t p3_unique;
  way_mask_t p3_other;

  assign p3_tag = line_tag(p3_line_i);

  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      dir_state_e state;
      state = p3_entries_q[way].tag.state;
      p3_hit[way] = p3_live_i[way] && (state != DIR_I) && (p3_entries_q[way].tag.tag == p3_tag);
      p3_invalid[way] = p3_alloc_i[way] && (state == DIR_I);
      p3_unique[way] = p3_alloc_i[way] && (state == DIR_UX);
      p3_other[way] = p3_alloc_i[way] &&
                      ((state == DIR_SC) || (state == DIR_SCU) || (state == DIR_SD) ||
                       (state == DIR_SA));
    end
  end

  // ==========================================================================
  // P4 ENTRY BYPASS
  // ==========================================================================

  logic p3_same4;
  way_mask_t p3_ahead_touch;
  way_mask_t p3_ahead_change;
  way_mask_t p3_blocked;
  way_mask_t p3_rehit;

  assign p3_same4 = p4_valid_i && (p4_set_i == p3_set_i);
  assign p3_ahead_touch = p3_same4 ? p4_touch : '0;
  assign p3_ahead_change = p3_same4 ? p4_change : '0;

  // Victim candidates leave out busy ways and every way an older operation on the set touched
  assign p3_blocked = p3_busy_i | p3_held_q | p3_ahead_touch;

  // Ways that the operation one cycle ahead rewrites are compared again on its result.
  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      p3_rehit[way] = p3_ahead_change[way] ?
                      (p3_live_i[way] && (p4_entries[way].tag.state != DIR_I) &&
                       (p4_entries[way].tag.tag == p3_tag)) :
                      p3_hit[way];
    end
  end

  // The hit entry is taken from the P3 view, ahead of the P4-entry bypass. The operation one
  // cycle ahead only moves a tracker operation's hit entry with its content, or sends it to a
  // back-invalidation that replays the operation, so the P3 content is the P4 content, and the
  // 16-way select leaves the P4 decision.
  dir_entry_t p3_hit_entry;

  always_comb begin
    p3_hit_entry = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      p3_hit_entry |= p3_hit[way] ? p3_entries_q[way] : '0;
    end
  end

  dir_entry_t p4_hit_entry_q;

  assign p3_hit_entry_o = p3_hit_entry;

  always_ff @(posedge clk_i) begin
    p4_hit_entry_q <= p3_hit_entry;
    p4_hit_q     <= p3_rehit;
    p4_invalid_q <= p3_invalid & ~p3_blocked;
    p4_unique_q  <= p3_unique & ~p3_blocked;
    p4_other_q   <= p3_other & ~p3_blocked;
    p4_blocked_q <= p3_blocked;
    p4_lost_q    <= p3_lost_q || (p3_same4 && p4_bi_valid_i && (p4_bi_tag_i == p3_tag));
    if (p3_same4) begin
      p4_entries_q   <= p4_entries;
      p4_plru_q      <= p4_plru_next_i;
      p4_tag_lost_q  <= p4_tag_lost;
      p4_fix_q       <= '0;
      p4_corrected_q <= '0;
      p4_tag_err_q   <= '0;
      p4_body_err_q  <= '0;
      p4_plru_fix_q  <= 1'b0;
    end else begin
      p4_entries_q   <= p3_entries_q;
      p4_plru_q      <= p3_plru_q;
      p4_tag_lost_q  <= p3_tag_lost_q;
      p4_fix_q       <= p3_fix_q;
      p4_corrected_q <= p3_corrected_q;
      p4_tag_err_q   <= p3_tag_err_q;
      p4_body_err_q  <= p3_body_err_q;
      p4_plru_fix_q  <= p3_plru_fix_q;
    end
  end

  assign p4_entries_o   = p4_entries_q;
  assign p4_plru_o      = p4_plru_q;
  assign p4_corrected_o = p4_corrected_q;
  assign p4_tag_err_o   = p4_tag_err_q;
  assign p4_body_err_o  = p4_body_err_q;
  assign p4_hit_o       = p4_hit_q;
  assign p4_hit_entry_o = p4_hit_entry_q;
  assign p4_invalid_o   = p4_invalid_q;
  assign p4_unique_o    = p4_unique_q;
  assign p4_other_o     = p4_other_q;
  assign p4_blocked_o   = p4_blocked_q;
  assign p4_lost_o      = p4_lost_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni) p5_write_o |-> p5_valid_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) p6_bi_valid_q |-> p6_valid_q);

endmodule
