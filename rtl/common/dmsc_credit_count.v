// Egress credit counter, spent by the sender and returned by the receiver.
module dmsc_credit_count #(
    parameter MAX = 32
) (
    input  clk,
    input  rst,
    input  credit,
    input  spend,
    output available
);

  localparam COUNT_W = $clog2(MAX + 1);
  localparam [COUNT_W-1:0] LIMIT = MAX[COUNT_W-1:0];

  reg  [COUNT_W-1:0] count_reg;
  reg                available_reg;
  reg  [COUNT_W-1:0] count_next;

  // Overflow and spending with no credit are protocol errors. The count saturates at both
  // ends and the checker reports them.
  wire               increment = credit & ~spend & (count_reg != LIMIT);
  wire               decrement = spend & ~credit & available_reg;

  always @* begin
    count_next = count_reg;
    if (increment) begin
      count_next = count_reg + 1'b1;
    end else if (decrement) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg     <= {COUNT_W{1'b0}};
      available_reg <= 1'b0;
    end else begin
      count_reg     <= count_next;
      available_reg <= (count_next != {COUNT_W{1'b0}});
    end
  end

  assign available = available_reg;

endmodule
