// Balanced adder tree over equal-width unsigned inputs.
module dmsc_sum_tree #(
    parameter COUNT   = 8,
    parameter INPUT_W = 1,
    parameter SUM_W   = 4
) (
    input  [COUNT*INPUT_W-1:0] values,
    output [        SUM_W-1:0] sum
);

  localparam LEVELS = (COUNT > 1) ? $clog2(COUNT) : 0;
  localparam PADDED = 1 << LEVELS;

  // Nodes are added in place, since node k of a level reads only slots 2k and 2k+1,
  // which no earlier node of the same level has overwritten.
  reg [SUM_W-1:0] node[0:PADDED-1];
  integer level;
  integer index;

  always @* begin
    for (index = 0; index < PADDED; index = index + 1) begin
      node[index] = {SUM_W{1'b0}};
      if (index < COUNT) begin
        node[index][INPUT_W-1:0] = values[index*INPUT_W+:INPUT_W];
      end
    end
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (index = 0; index < (PADDED >> (level + 1)); index = index + 1) begin
        node[index] = node[2*index] + node[2*index+1];
      end
    end
  end

  assign sum = node[0];

endmodule
