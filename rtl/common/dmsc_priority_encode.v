// Index of the lowest set request bit, built as a binary tree.
module dmsc_priority_encode #(
    parameter N = 8
) (
    input  [                        N-1:0] request,
    output [((N > 1) ? $clog2(N) : 1)-1:0] index,
    output                                 found
);

  localparam INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam PADDED = 1 << INDEX_W;

  // TREE
  // Nodes are combined in place, since node k of a level reads only slots 2k and 2k+1,
  // which no earlier node of the same level has overwritten.
  reg [PADDED-1:0] node_found;
  reg [INDEX_W-1:0] node_index[0:PADDED-1];
  integer level;
  integer node;

  always @* begin
    node_found = {PADDED{1'b0}};
    node_found[N-1:0] = request;
    for (node = 0; node < PADDED; node = node + 1) begin
      node_index[node] = {INDEX_W{1'b0}};
    end

    for (level = 0; level < INDEX_W; level = level + 1) begin
      for (node = 0; node < (PADDED >> (level + 1)); node = node + 1) begin
        node_index[node] = node_found[2*node] ? node_index[2*node] :
            (node_index[2*node+1] | ({{(INDEX_W - 1) {1'b0}}, 1'b1} << level));
        node_found[node] = node_found[2*node] | node_found[2*node+1];
      end
    end
  end

  assign index = node_index[0];
  assign found = node_found[0];

endmodule
