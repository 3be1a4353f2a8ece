// Assertions on one credited channel from a port out to its host.
module dmsc_egress_credit_checker #(
    parameter MAX = 32
) (
    input clk,
    input rst,
    input fence,
    input valid,
    input credit
);

  // CREDITS AT THE HOME
  // The port clears its count with the fence as it arrives, as with rst. A message that the
  // port registered in that cycle leaves in the next one, spent from the count held before
  // the fence, so it is checked against that count and not taken from the new one.
  int   held;
  int   held_next;
  logic fenced;  // the fence was up in the last cycle
  logic fenced_credit;  // a credit was left for its message

  assign held_next = held + int'(credit) - int'(valid && !fenced);

  always @(posedge clk) begin
    if (rst || fence) begin
      held <= 0;
    end else begin
      held <= held_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fenced        <= 1'b0;
      fenced_credit <= 1'b0;
    end else begin
      fenced        <= fence;
      fenced_credit <= held_next > 0;
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |=> !valid);

  a_send_with_credit :
  assert property (@(posedge clk) disable iff (rst) valid |-> (fenced ? fenced_credit : held > 0));

  a_credit_bound :
  assert property (@(posedge clk) disable iff (rst) held <= MAX);

endmodule
