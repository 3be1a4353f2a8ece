// Index of the first set request bit at or after a start position, wrapping round to bit 0.
module dmsc_rotate_encode #(
    parameter N = 8
) (
    input  [                        N-1:0] request,
    input  [((N > 1) ? $clog2(N) : 1)-1:0] start,    // below N
    output [((N > 1) ? $clog2(N) : 1)-1:0] index,
    output                                 found
);

  localparam INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam [INDEX_W:0] PADDED_LAST = (1 << INDEX_W) - 1;
  localparam [INDEX_W:0] COUNT = N[INDEX_W:0];

  // SPLIT AT THE START
  // The bits from the start upward are encoded beside the whole request, so no rotator or
  // adder sits ahead of the encoders.
  reg     [N-1:0] upper_mask;
  integer         position;

  always @* begin
    for (position = 0; position < N; position = position + 1) begin
      upper_mask[position] = ({1'b0, position[INDEX_W-1:0]} >= {1'b0, start});
    end
  end

  wire [INDEX_W-1:0] upper_index;
  wire upper_found;
  wire [INDEX_W-1:0] any_index;

  dmsc_priority_encode #(
      .N(N)
  ) u_upper_encode (
      .request(request & upper_mask),
      .index  (upper_index),
      .found  (upper_found)
  );

  dmsc_priority_encode #(
      .N(N)
  ) u_any_encode (
      .request(request),
      .index  (any_index),
      .found  (found)
  );

  // EMPTY REQUEST
  // With no bit set, the index is the encoder's all-ones offset counted on from the start,
  // which is what a rotate, encode and rotate-back search returns.
  wire [  INDEX_W:0] empty_sum = PADDED_LAST + {1'b0, start};
  wire [INDEX_W-1:0] empty_wrapped = empty_sum[INDEX_W-1:0] - COUNT[INDEX_W-1:0];
  wire [INDEX_W-1:0] empty_index = (empty_sum >= COUNT) ? empty_wrapped : empty_sum[INDEX_W-1:0];

  assign index = upper_found ? upper_index : found ? any_index : empty_index;

endmodule
