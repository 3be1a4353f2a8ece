// One 48-bit event counter summed over the slices, one add per cycle.
module dmsc_event_counter #(
    parameter SLICES  = 8,
    parameter EVENT_W = 1
) (
    input                       clk,
    input                       rst,
    input                       clear,
    input  [SLICES*EVENT_W-1:0] events,
    output [              47:0] count
);

  localparam SUM_W = $clog2(SLICES * ((1 << EVENT_W) - 1) + 1);

  // The adder tree takes a cycle of its own, so the slices' pulses are registered first.
  // A clear drops what is in the adder and the sum, and keeps what arrives with it.

  // EVENT REGISTER
  reg [SLICES*EVENT_W-1:0] events_reg;

  always @(posedge clk) begin
    if (rst) begin
      events_reg <= {(SLICES * EVENT_W) {1'b0}};
    end else begin
      events_reg <= events;
    end
  end

  // SUM OVER SLICES
  wire [SUM_W-1:0] sum;
  reg  [SUM_W-1:0] sum_reg;

  dmsc_sum_tree #(
      .COUNT  (SLICES),
      .INPUT_W(EVENT_W),
      .SUM_W  (SUM_W)
  ) u_sum (
      .values(events_reg),
      .sum   (sum)
  );

  always @(posedge clk) begin
    if (rst || clear) begin
      sum_reg <= {SUM_W{1'b0}};
    end else begin
      sum_reg <= sum;
    end
  end

  // ACCUMULATE
  reg [47:0] count_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      count_reg <= 48'd0;
    end else begin
      count_reg <= count_reg + {{(48 - SUM_W) {1'b0}}, sum_reg};
    end
  end

  assign count = count_reg;

endmodule
