// Ingress credit return: initial credits after enable, then one per freed entry.
module dmsc_credit_return #(
    parameter CREDITS = 8
) (
    input  clk,
    input  rst,
    input  enable,
    input  free,
    output credit
);

  localparam COUNT_W = $clog2(CREDITS + 1);
  localparam [COUNT_W-1:0] INITIAL = CREDITS[COUNT_W-1:0];

  reg  [COUNT_W-1:0] pending_reg;  // credits owed beyond this cycle's free
  reg                credit_reg;

  // A free in a cycle that sends anyway leaves the count unchanged, so the count never
  // rises above its initial value and cannot overflow.
  wire               send = enable & ((pending_reg != {COUNT_W{1'b0}}) | free);

  // Dropping enable reloads the initial credits for the next enable.
  always @(posedge clk) begin
    if (rst || !enable) begin
      pending_reg <= INITIAL;
    end else if (send && !free) begin
      pending_reg <= pending_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= 1'b0;
    end else begin
      credit_reg <= send;
    end
  end

  // The register clears only at the edge that samples rst, so the output is masked while
  // rst is high.
  assign credit = credit_reg & ~rst;

endmodule
