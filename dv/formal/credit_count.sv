// Proof harness for the egress credit counter against a receiver that returns what it got.
module credit_count_proof #(
    parameter MAX = 3
) (
    input clk,
    input rst,
    input credit,
    input spend
);

  localparam COUNT_W = $clog2(MAX + 1) + 1;

  wire available;

  dmsc_credit_count #(
      .MAX(MAX)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .credit   (credit),
      .spend    (spend),
      .available(available)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // RECEIVER
  // The receiver starts with every credit and returns only those it holds. The sender
  // spends only while a credit is available.
  reg  [COUNT_W-1:0] receiver;
  reg  [COUNT_W-1:0] held;
  wire               spent = spend & available;

  always @(posedge clk) begin
    if (rst) begin
      receiver <= MAX[COUNT_W-1:0];
      held     <= {COUNT_W{1'b0}};
    end else begin
      receiver <= receiver + {{(COUNT_W - 1) {1'b0}}, spent} - {{(COUNT_W - 1) {1'b0}}, credit};
      held     <= held + {{(COUNT_W - 1) {1'b0}}, credit} - {{(COUNT_W - 1) {1'b0}}, spent};
    end
  end

  always @* begin
    if (started && !rst) begin
      assume (!credit || receiver != 0);
      assume (!spend || available);
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started && !rst) begin
      a_count : assert (u_dut.count_reg == held[COUNT_W-2:0] && held <= MAX);
      a_available : assert (available == (held != 0));
    end
  end

endmodule
