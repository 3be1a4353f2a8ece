// One-hot decode of an index, all zero while valid is low.
module dmsc_decode #(
    parameter N = 8
) (
    input                                  valid,
    input  [((N > 1) ? $clog2(N) : 1)-1:0] index,
    output [                        N-1:0] select
);

  localparam INDEX_W = (N > 1) ? $clog2(N) : 1;

  // Each bit is its own compare gated by valid, so an unknown index with valid low
  // decodes to zero instead of an unknown vector.
  genvar position;
  generate
    for (position = 0; position < N; position = position + 1) begin : g_select
      assign select[position] = valid & ({{(32 - INDEX_W) {1'b0}}, index} == position);
    end
  endgenerate

endmodule
