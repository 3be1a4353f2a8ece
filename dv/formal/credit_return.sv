// Proof harness for the ingress credit return against a sender that fills only credited entries.
module credit_return_proof #(
    parameter CREDITS = 3
) (
    input clk,
    input rst,
    input enable,
    input free
);

  localparam OWED_W = $clog2(CREDITS + 1) + 2;

  wire credit;

  dmsc_credit_return #(
      .CREDITS(CREDITS)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .enable(enable),
      .free  (free),
      .credit(credit)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // OWED CREDITS
  // Credits owed since reset or since enable last dropped, the initial ones included. An
  // entry is freed only while enabled and only after its credit was sent.
  reg [OWED_W-1:0] owed;
  reg              was_enabled;

  always @(posedge clk) begin
    if (rst || !enable) begin
      owed <= CREDITS[OWED_W-1:0];
    end else begin
      owed <= owed + {{(OWED_W - 1) {1'b0}}, free} - {{(OWED_W - 1) {1'b0}}, credit};
    end
    was_enabled <= enable & ~rst;
  end

  always @* begin
    if (started && !rst) begin
      assume (!free || (enable && owed < CREDITS));
    end
  end

  // PROPERTIES
  // A credit is sent in every cycle in which one is owed, so none is held back and the
  // count cannot drop below zero.
  always @(posedge clk) begin
    if (started && !rst) begin
      a_in_range : assert (owed <= CREDITS);
      a_within_owed : assert (!credit || owed != 0);
      a_prompt : assert (!(was_enabled && owed != 0) || credit);
      a_quiet_disabled : assert (was_enabled || !credit);
    end
    if (rst) begin
      a_quiet_in_reset : assert (!credit);
    end
  end

endmodule
