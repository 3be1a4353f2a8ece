// Assertions on the miss queue and the blocked-read side list.
module dmsc_mem_req_read_issue_checker #(
    parameter BLOCKED_READS = 8
) (
    input                     clk,
    input                     rst,
    input                     s_miss_valid,
    input                     queue_ready,
    input                     candidate_issue,
    input                     candidate_park,
    input                     lookup_blocked,
    input                     park_room,
    input [BLOCKED_READS-1:0] blocked_valid_reg,
    input [BLOCKED_READS-1:0] blocked_ready_reg
);

  a_miss_queue_room :
  assert property (@(posedge clk) disable iff (rst) s_miss_valid |-> queue_ready);

  a_issue_unblocked :
  assert property (@(posedge clk) disable iff (rst) candidate_issue |-> !lookup_blocked);

  a_park_room :
  assert property (@(posedge clk) disable iff (rst) candidate_park |-> park_room);

  a_ready_valid :
  assert property (@(posedge clk) disable iff (rst) (blocked_ready_reg & ~blocked_valid_reg) == '0);

endmodule

bind dmsc_mem_req_read_issue dmsc_mem_req_read_issue_checker #(
    .BLOCKED_READS(BLOCKED_READS)
) u_checker (.*);
