// Assertions on one credited channel from a port out to its host.
module dmsc_egress_credit_checker #(
    parameter MAX = 32
) (
    input clk,
    input rst,
    input valid,
    input credit
);

  // CREDITS AT THE HOME
  int held;

  always @(posedge clk) begin
    if (rst) begin
      held <= 0;
    end else begin
      held <= held + int'(credit) - int'(valid);
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |=> !valid);

  a_send_with_credit :
  assert property (@(posedge clk) disable iff (rst) valid |-> held > 0);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (rst) held <= MAX);

endmodule
