// Two-level round-robin arbiter over the tracker entries, built on parallel prefix trees.
module fb_trk_arb #(
  parameter int unsigned N = 4,
  parameter int unsigned Groups = 4  // must divide N
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic [N-1:0] req_i,
  output logic [N-1:0] gnt_o,  // one-hot
  input  logic advance_i  // the grant was taken
);

  localparam int unsigned Size = N / Groups;

  // Ones above the lowest set bit. The tree is written out level by level, and each group is kept
  // small, because synthesis builds a wide search as a chain through every bit.
  function automatic logic [Size-1:0] above_first(logic [Size-1:0] value);
    logic [Size-1:0] prefix;
    prefix = value;
    for (int level = 0; level < $clog2(Size); level++) begin
      prefix = prefix | (prefix << (1 << level));
    end
    return prefix << 1;
  endfunction

  function automatic logic [Groups-1:0] group_above_first(logic [Groups-1:0] value);
    logic [Groups-1:0] prefix;
    prefix = value;
    for (int level = 0; level < $clog2(Groups); level++) begin
      prefix = prefix | (prefix << (1 << level));
    end
    return prefix << 1;
  endfunction

  logic [Groups-1:0] group_req;
  logic [Groups-1:0] group_pick;
  logic [Groups-1:0][Size-1:0] member_gnt;

  // WITHIN EACH GROUP
  for (genvar g = 0; g < Groups; g++) begin : g_group
    logic [Size-1:0] req;
    logic [Size-1:0] mask_q;  // members above the last winner of the group
    logic [Size-1:0] masked_req;
    logic [Size-1:0] masked_above;
    logic [Size-1:0] plain_above;
    logic masked_any;

    assign req = req_i[g*Size+:Size];
    assign masked_req = req & mask_q;
    assign masked_above = above_first(masked_req);
    assign plain_above = above_first(req);
    assign masked_any = |masked_req;
    assign member_gnt[g] = masked_any ? (masked_req & ~masked_above) : (req & ~plain_above);
    assign group_req[g] = |req;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q <= '1;
      end else if (advance_i && group_pick[g]) begin
        mask_q <= masked_any ? masked_above : plain_above;
      end
    end

    assign gnt_o[g*Size+:Size] = group_pick[g] ? member_gnt[g] : '0;
  end

  // BETWEEN GROUPS
  logic [Groups-1:0] group_mask_q;  // groups above the last winning group
  logic [Groups-1:0] group_masked;
  logic [Groups-1:0] group_masked_above;
  logic [Groups-1:0] group_plain_above;
  logic group_masked_any;

  assign group_masked = group_req & group_mask_q;
  assign group_masked_above = group_above_first(group_masked);
  assign group_plain_above = group_above_first(group_req);
  assign group_masked_any = |group_masked;
  assign group_pick = group_masked_any ? (group_masked & ~group_masked_above) :
      (group_req & ~group_plain_above);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_mask_q <= '1;
    end else if (advance_i && (|group_req)) begin
      group_mask_q <= group_masked_any ? group_masked_above : group_plain_above;
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> (|gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(group_pick));

endmodule
