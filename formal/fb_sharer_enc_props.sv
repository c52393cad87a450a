// Add, remove and expand properties of fb_sharer_enc in the build selected by fb_pkg.
module fb_sharer_enc_props
  import fb_pkg::*;
(
  input logic clk_i,
  input sharer_t sharers_i,
  input agent_t agent_i,
  input agent_t other_i  // any second agent
);

  // INSTANCES
  // The encoder is combinational, so one copy per question is used.
  sharer_t added;
  sharer_t removed;
  logic base_covered;
  logic base_empty;
  agent_mask_t base_expand;
  logic other_covered;
  logic added_covered;
  logic added_other_covered;
  logic removed_covered;
  logic removed_other_covered;

  fb_sharer_enc u_base (
    .sharers_i(sharers_i),
    .agent_i  (agent_i),
    .add_o    (added),
    .remove_o (removed),
    .named_o  (),
    .covered_o(base_covered),
    .empty_o  (base_empty),
    .expand_o (base_expand)
  );

  fb_sharer_enc u_other (
    .sharers_i(sharers_i),
    .agent_i  (other_i),
    .add_o    (),
    .remove_o (),
    .named_o  (),
    .covered_o(other_covered),
    .empty_o  (),
    .expand_o ()
  );

  fb_sharer_enc u_added (
    .sharers_i(added),
    .agent_i  (agent_i),
    .add_o    (),
    .remove_o (),
    .named_o  (),
    .covered_o(added_covered),
    .empty_o  (),
    .expand_o ()
  );

  fb_sharer_enc u_added_other (
    .sharers_i(added),
    .agent_i  (other_i),
    .add_o    (),
    .remove_o (),
    .named_o  (),
    .covered_o(added_other_covered),
    .empty_o  (),
    .expand_o ()
  );

  fb_sharer_enc u_removed (
    .sharers_i(removed),
    .agent_i  (agent_i),
    .add_o    (),
    .remove_o (),
    .named_o  (),
    .covered_o(removed_covered),
    .empty_o  (),
    .expand_o ()
  );

  fb_sharer_enc u_removed_other (
    .sharers_i(removed),
    .agent_i  (other_i),
    .add_o    (),
    .remove_o (),
    .named_o  (),
    .covered_o(removed_other_covered),
    .empty_o  (),
    .expand_o ()
  );

  // REFERENCE DECODE
  logic coarse;
  logic other_held;  // other_i is in the field, decoded here from the format

  if (IsLarge) begin : gen_large
    sharer_large_t field;

    assign field  = sharer_large_t'(sharers_i);
    assign coarse = field.coarse;

    always_comb begin
      other_held = 1'b0;
      if (field.coarse) begin
        other_held = field.payload[other_i[AgentW-1:2]];
      end else begin
        for (int unsigned index = 0; index < NumPointers; index++) begin
          if (field.ptr_valid[index] && field.payload[index*AgentW+:AgentW] == other_i) begin
            other_held = 1'b1;
          end
        end
      end
    end
  end else begin : gen_small
    assign coarse = 1'b0;
    assign other_held = sharers_i[other_i];
  end

  // PROPERTIES
  logic add_covers;
  logic add_keeps;
  logic remove_uncovers;
  logic remove_keeps;
  logic expand_exact;
  logic covered_matches;
  logic empty_matches;

  assign add_covers      = added_covered;
  assign add_keeps       = !other_covered || added_other_covered;
  assign remove_uncovers = coarse || !removed_covered;
  assign remove_keeps    = coarse || other_i == agent_i || !other_covered || removed_other_covered;
  assign expand_exact    = base_expand[other_i] == other_held;
  assign covered_matches = base_covered == base_expand[agent_i];
  assign empty_matches   = base_empty == (base_expand == '0);

`ifdef FORMAL
  always_comb begin
    a_add_covers : assert (add_covers);
    a_add_keeps : assert (add_keeps);
    a_remove_uncovers : assert (remove_uncovers);
    a_remove_keeps : assert (remove_keeps);
    a_expand_exact : assert (expand_exact);
    a_covered_matches : assert (covered_matches);
    a_empty_matches : assert (empty_matches);
  end
`else
  a_add_covers_sva : assert property (@(posedge clk_i) add_covers);
  a_add_keeps_sva : assert property (@(posedge clk_i) other_covered |-> added_other_covered);
  a_remove_uncovers_sva : assert property (@(posedge clk_i) !coarse |-> !removed_covered);
  a_remove_keeps_sva :
  assert property (@(posedge clk_i) !coarse && other_i != agent_i && other_covered |-> removed_other_covered);
  a_expand_exact_sva : assert property (@(posedge clk_i) base_expand[other_i] == other_held);
  a_covered_matches_sva : assert property (@(posedge clk_i) base_covered == base_expand[agent_i]);
  a_empty_matches_sva : assert property (@(posedge clk_i) base_empty == (base_expand == '0));
`endif

endmodule
