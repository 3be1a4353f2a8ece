// Proof harness for the rotated search: equal to rotating the request, encoding it and moving the index back.
module rotate_encode_proof #(
    parameter N = 8
) (
    input [                        N-1:0] request,
    input [((N > 1) ? $clog2(N) : 1)-1:0] start
);

  localparam INDEX_W = (N > 1) ? $clog2(N) : 1;

  wire [INDEX_W-1:0] index;
  wire found;

  dmsc_rotate_encode #(
      .N(N)
  ) u_dut (
      .request(request),
      .start  (start),
      .index  (index),
      .found  (found)
  );

  // REFERENCE
  // The lowest set bit of the request rotated down by the start, counted back from the start.
  // An empty request gives the all-ones offset, as the priority encoder does.
  reg     [INDEX_W-1:0] offset;
  reg                   any;
  integer               step;

  always @* begin
    offset = {INDEX_W{1'b1}};
    any = 1'b0;
    for (step = N - 1; step >= 0; step = step - 1) begin
      if (request[(start+step)%N]) begin
        offset = step[INDEX_W-1:0];
        any = 1'b1;
      end
    end
  end

  wire [INDEX_W:0] sum = {1'b0, offset} + {1'b0, start};
  wire [INDEX_W:0] expected = (sum >= N) ? sum - N : sum;

  always @* begin
    assume (start < N);
    assert (found == any);
    assert (index == expected[INDEX_W-1:0]);
    if (found) assert (request[index]);
  end

endmodule
