`default_nettype none
// esk_first_set: lowest-set-bit finder.
//
// Function: valid_o is high when any bit of in_i is set; idx_o is the index of the lowest set
// bit and onehot_o has only that bit set. With no bit set, idx_o and onehot_o are zero.
// Structure: the input is padded with zeros to a power of two and reduced by a balanced tree of
// two-input nodes; a node keeps the lower child's index when the lower child has a set bit, and
// prefixes the upper child's index with a one otherwise. The one-hot output is decoded from the
// index. Depth grows with log2(Width): one 2:1 multiplexer level per tree level plus the decoder.
// Latency: combinational, no clock.
// Handshakes: none.
module esk_first_set #(
    parameter  int unsigned Width = 64,
    // Derived, do not override: index width, at least one bit.
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    // Input vector
    input  logic [Width-1:0] in_i,
    // Result
    output logic             valid_o,
    output logic [ IdxW-1:0] idx_o,
    output logic [Width-1:0] onehot_o
);

  // Number of tree levels and the padded input width.
  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 0;
  localparam int unsigned PadW = 1 << Levels;

  logic [PadW-1:0] in_pad;
  logic            tree_valid;
  logic [IdxW-1:0] tree_idx;

  if (PadW > Width) begin : gen_pad
    assign in_pad = {{(PadW - Width) {1'b0}}, in_i};
  end else begin : gen_no_pad
    assign in_pad = in_i;
  end

  if (Levels == 0) begin : gen_single
    assign tree_valid = in_pad[0];
    assign tree_idx   = '0;
  end else begin : gen_tree
    // Level l has PadW >> (l + 1) nodes, each with an index of l + 1 bits.
    for (genvar l = 0; l < Levels; l++) begin : gen_level
      localparam int unsigned Nodes = PadW >> (l + 1);
      logic [Nodes-1:0]      node_valid;
      logic [Nodes-1:0][l:0] node_idx;
      for (genvar n = 0; n < Nodes; n++) begin : gen_node
        if (l == 0) begin : gen_leaf_pair
          assign node_valid[n] = in_pad[2*n] | in_pad[2*n+1];
          assign node_idx[n]   = ~in_pad[2*n];
        end else begin : gen_inner
          logic         lower_valid;
          logic         upper_valid;
          logic [l-1:0] lower_idx;
          logic [l-1:0] upper_idx;
          assign lower_valid   = gen_level[l-1].node_valid[2*n];
          assign upper_valid   = gen_level[l-1].node_valid[2*n+1];
          assign lower_idx     = gen_level[l-1].node_idx[2*n];
          assign upper_idx     = gen_level[l-1].node_idx[2*n+1];
          assign node_valid[n] = lower_valid | upper_valid;
          assign node_idx[n]   = lower_valid ? {1'b0, lower_idx} : {1'b1, upper_idx};
        end
      end
    end
    assign tree_valid = gen_level[Levels-1].node_valid[0];
    assign tree_idx   = gen_level[Levels-1].node_idx[0];
  end

  assign valid_o = tree_valid;
  // With no bit set the tree index points at the top padding bit; force it to zero.
  assign idx_o   = tree_valid ? tree_idx : '0;

  for (genvar i = 0; i < Width; i++) begin : gen_onehot
    assign onehot_o[i] = tree_valid && (tree_idx == IdxW'(i));
  end

  initial begin : p_param_check
    if (Width < 1) begin
      $fatal(1, "esk_first_set %m: Width must be at least 1");
    end
  end

`ifndef SYNTHESIS
  // Combinational checks (final deferred assertions in simulation).
`ifndef ESK_FORMAL
  always_comb begin : p_assert
    if (!$isunknown(in_i)) begin
      a_onehot0 : assert final ($onehot0(onehot_o));
      a_valid : assert final (valid_o == (in_i != '0));
      a_onehot_in_input : assert final ((onehot_o & ~in_i) == '0);
      a_lowest : assert final (((onehot_o - Width'(1)) & in_i) == '0);
      a_idx_matches_onehot : assert final (!valid_o || onehot_o[idx_o]);
    end
  end
`else
  // The same checks for the formal flow, without the system functions it does not support.
  always_comb begin : p_assert_fv
    a_fv_onehot0 : assert ((onehot_o & (onehot_o - Width'(1))) == '0);
    a_fv_valid : assert (valid_o == (in_i != '0));
    a_fv_onehot_in_input : assert ((onehot_o & ~in_i) == '0);
    a_fv_lowest : assert (((onehot_o - Width'(1)) & in_i) == '0);
    a_fv_idx_matches_onehot : assert (!valid_o || onehot_o[idx_o]);
  end
`endif
`endif

endmodule
`default_nettype wire
