// Assertions on one credited channel from a host into its port.
module dmsc_ingress_credit_checker #(
    parameter CREDITS = 8
) (
    input                         clk,
    input                         rst,
    input                         init_done,
    input                         enable,
    input                         valid,
    input                         accept,
    input                         credit,
    input [$clog2(CREDITS+1)-1:0] level
);

  // CREDITS AT THE HOST
  int held;

  always @(posedge clk) begin
    if (rst || !enable) begin
      held <= 0;
    end else begin
      held <= held + int'(credit) - int'(accept);
    end
  end

  // RETURN
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !credit ##1 !credit);

  a_credit_after_init :
  assert property (@(posedge clk) disable iff (rst) credit |-> $past(init_done));

  a_returned_bound :
  assert property (@(posedge clk) disable iff (rst) held + int'(level) <= CREDITS);

  // ACCEPTANCE
  a_send_with_credit :
  assert property (@(posedge clk) disable iff (rst) valid |-> held > 0);

  a_accept_needs_init :
  assert property (@(posedge clk) accept |-> !rst && init_done && valid);

  a_held_bound :
  assert property (@(posedge clk) disable iff (rst) int'(level) <= CREDITS);

endmodule
