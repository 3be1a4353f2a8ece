// Assertions on the ingress credit return.
module dmsc_credit_return_checker #(
    parameter CREDITS = 8
) (
    input clk,
    input rst,
    input enable,
    input free,
    input credit
);

  // OWED CREDITS
  // Credits still owed since reset or since enable last dropped, the initial ones
  // included.
  int   owed;
  logic was_enabled;

  always @(posedge clk) begin
    if (rst || !enable) begin
      owed <= CREDITS;
    end else begin
      owed <= owed + int'(free) - int'(credit);
    end
    was_enabled <= enable && !rst;
  end

  // PROTOCOL
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !credit ##1 !credit);

  a_quiet_disabled :
  assert property (@(posedge clk) disable iff (rst) !enable |=> !credit);

  a_within_owed :
  assert property (@(posedge clk) disable iff (rst) credit |-> owed > 0);

  // A credit goes out in every cycle in which one is owed, so none is held back.
  a_prompt :
  assert property (@(posedge clk) disable iff (rst) was_enabled && owed > 0 |-> credit);

  a_owed_bound :
  assert property (@(posedge clk) disable iff (rst) owed <= CREDITS);

endmodule

bind dmsc_credit_return dmsc_credit_return_checker #(.CREDITS(CREDITS)) u_checker (.*);
