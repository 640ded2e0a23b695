// =============================================================================
// pbl_lowest_set.sv
// Index of the lowest set bit by a binary tree
// =============================================================================

module pbl_lowest_set #(
    parameter int N     = 4,
    parameter int IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic [    N-1:0] i_vec,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  localparam int TREE_N = 1 << IDX_W;

  logic [TREE_N-1:0] leaf;

  assign leaf = TREE_N'(i_vec);

  // One short expression per node keeps the simulation model small
  for (genvar level = 1; level <= IDX_W; level++) begin : g_level
    localparam int NODES = TREE_N >> level;

    logic             valid[NODES];
    logic [IDX_W-1:0] index[NODES];

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 1) begin : g_pair
        assign valid[node] = leaf[2*node] || leaf[2*node+1];
        assign index[node] = leaf[2*node] ? '0 : IDX_W'(1);
      end else begin : g_join
        assign valid[node] = g_level[level-1].valid[2*node] || g_level[level-1].valid[2*node+1];
        assign index[node] = g_level[level-1].valid[2*node] ? g_level[level-1].index[2*node] :
            (g_level[level-1].index[2*node+1] | (IDX_W'(1) << (level - 1)));
      end
    end
  end

  assign o_valid = g_level[IDX_W].valid[0];
  assign o_idx   = o_valid ? g_level[IDX_W].index[0] : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    a_width : assert (N <= TREE_N && IDX_W >= 1);
  end
`endif

endmodule
