// Lowest set bit of a request vector, found by a tree of two-input nodes.
module kh_first_set #(
    parameter int N = 128,
    localparam int INDEX_W = N > 1 ? $clog2(N) : 1
) (
    input  logic [      N-1:0] i_req,
    output logic               o_valid,
    output logic [INDEX_W-1:0] o_index
);

  localparam int LEAVES = 1 << INDEX_W;

  // Node k has children 2k and 2k + 1, and leaf i sits at LEAVES + i
  logic               node_any  [1:2*LEAVES-1];
  logic [INDEX_W-1:0] node_index[1:2*LEAVES-1];

  always_comb begin
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      node_any[LEAVES+leaf]   = leaf < N ? i_req[leaf] : 1'b0;
      node_index[LEAVES+leaf] = INDEX_W'(leaf);
    end
    for (int node = LEAVES - 1; node >= 1; node--) begin
      node_any[node] = node_any[2*node] || node_any[2*node+1];
      // An empty node reports its lowest leaf, so no request gives index 0
      node_index[node] = node_any[2*node] || !node_any[2*node+1] ?
          node_index[2*node] : node_index[2*node+1];
    end
  end

  assign o_valid = node_any[1];
  assign o_index = node_index[1];

  // ASSERTIONS
  always_comb begin
    a_first_lowest :
    assert (!o_valid || (i_req[o_index] && (i_req & ((N'(1) << o_index) - 1'b1)) == '0));
  end

endmodule
