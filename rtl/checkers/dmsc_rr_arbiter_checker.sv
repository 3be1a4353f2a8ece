// Assertions on the round-robin arbiter grant.
module dmsc_rr_arbiter_checker #(
    parameter N = 4
) (
    input                                 clk,
    input                                 rst,
    input [                        N-1:0] request,
    input                                 advance,
    input [                        N-1:0] grant,
    input [((N > 1) ? $clog2(N) : 1)-1:0] grant_index,
    input                                 grant_valid
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst) (grant & ~request) == '0);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst) grant_valid == (request != '0));

  a_grant_whenever_requested :
  assert property (@(posedge clk) disable iff (rst) (request != '0) |-> (grant != '0));

  a_grant_index :
  assert property (@(posedge clk) disable iff (rst) grant_valid |-> grant[grant_index]);

  // An advanced grant moves priority past its winner, so a held request on the same
  // requester cannot win again while another requester is waiting.
  a_rotate :
  assert property (@(posedge clk) disable iff (rst)
      advance && grant_valid && (request & ~grant) != '0
      |=> (request != $past(
      request
  )) || (grant != $past(
      grant
  )));

endmodule

bind dmsc_rr_arbiter dmsc_rr_arbiter_checker #(.N(N)) u_checker (.*);
