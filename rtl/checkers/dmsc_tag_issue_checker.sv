// Assertions on the tag pipeline's issue and its victim buffer tokens.
module dmsc_tag_issue_checker #(
    parameter VICTIM_LINES = 16
) (
    input       clk,
    input       rst,
    input       init_done,
    input       issue,
    input       victim_available,
    input       victim_reserve,
    input [2:0] victim_tokens_reg
);

  localparam VICTIM_TOKENS = (VICTIM_LINES < 5) ? VICTIM_LINES : 5;

  // RESOURCES
  a_issue_after_init :
  assert property (@(posedge clk) disable iff (rst) issue |-> init_done);

  a_reserve_available :
  assert property (@(posedge clk) disable iff (rst) victim_reserve |-> victim_available);

  a_tokens_bounded :
  assert property (@(posedge clk) disable iff (rst) int'(victim_tokens_reg) <= VICTIM_TOKENS);

endmodule

bind dmsc_tag_issue dmsc_tag_issue_checker #(.VICTIM_LINES(VICTIM_LINES)) u_checker (.*);
