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
    input [2:0] victim_tokens_reg,
    input       token_release,
    input       token_release_reg,
    input       pick_pf,
    input       s_cont_valid,
    input       s_maint_valid,
    input       s_new_valid,
    input       new_staged
);

  localparam VICTIM_TOKENS = (VICTIM_LINES < 5) ? VICTIM_LINES : 5;

  // RESOURCES
  a_issue_after_init :
  assert property (@(posedge clk) disable iff (rst) issue |-> init_done);

  // A prefetch issues only in a cycle that no other source offers.
  a_prefetch_idle_cycle :
  assert property (@(posedge clk) disable iff (rst) pick_pf |->
      !s_cont_valid && !s_maint_valid && !s_new_valid && !new_staged);

  a_reserve_available :
  assert property (@(posedge clk) disable iff (rst) victim_reserve |-> victim_available);

  a_tokens_bounded :
  assert property (@(posedge clk) disable iff (rst) int'(victim_tokens_reg) +
      int'(token_release_reg) <= VICTIM_TOKENS);

  // The pool with the registered release counts as the pool that took the release at P3.
  int free_tokens;

  always_ff @(posedge clk) begin
    if (rst) begin
      free_tokens <= 0;
    end else begin
      free_tokens <= free_tokens + int'(victim_reserve) + int'(token_release) - int'(issue);
    end
  end

  a_tokens_in_time :
  assert property (@(posedge clk) disable iff (rst) free_tokens ==
      int'(victim_tokens_reg) + int'(token_release_reg));

endmodule

bind dmsc_tag_issue dmsc_tag_issue_checker #(.VICTIM_LINES(VICTIM_LINES)) u_checker (.*);
