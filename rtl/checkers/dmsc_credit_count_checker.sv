// Assertions on the egress credit protocol.
module dmsc_credit_count_checker #(
    parameter MAX = 32
) (
    input clk,
    input rst,
    input credit,
    input spend,
    input available
);

  // REFERENCE COUNT
  int count;

  always @(posedge clk) begin
    if (rst) begin
      count <= 0;
    end else begin
      count <= count + int'(credit) - int'(spend && available);
    end
  end

  // PROTOCOL
  a_spend_available :
  assert property (@(posedge clk) disable iff (rst) spend |-> available);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) credit && !spend |-> count < MAX);

  a_count_range :
  assert property (@(posedge clk) disable iff (rst) count >= 0 && count <= MAX);

  a_available_count :
  assert property (@(posedge clk) disable iff (rst) available == (count != 0));

endmodule

bind dmsc_credit_count dmsc_credit_count_checker #(.MAX(MAX)) u_checker (.*);
