// Assertions on an event counter, which only grows between clears.
module dmsc_event_counter_checker (
    input        clk,
    input        rst,
    input        clear,
    input [47:0] count
);

  a_monotonic :
  assert property (@(posedge clk) disable iff (rst) !clear |=> count >= $past(count));

  a_cleared :
  assert property (@(posedge clk) disable iff (rst) clear |=> count == '0);

endmodule

bind dmsc_event_counter dmsc_event_counter_checker u_checker (.*);
