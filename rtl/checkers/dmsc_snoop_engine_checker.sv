// Assertions on the snoop job queue and per-host snoop order.
`include "dmsc_defs.vh"
module dmsc_snoop_engine_checker #(
    parameter HOSTS = 4
) (
    input                                       clk,
    input                                       rst,
    input                                       job_push,
    input                                       queue_ready,
    input [                          HOSTS-1:0] m_snp_valid,
    input [                          HOSTS-1:0] m_snp_ready,
    input                                       head_valid_reg,
    input [                          HOSTS-1:0] head_targets_reg,
    input [                          HOSTS-1:0] head_send,
    input                                       m_snp_op,
    input [                     `DMSC_LA_W-1:0] m_snp_la,
    input                                       head_broadcast_reg,
    input                                       head_back_invalidate_reg,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_snoop_sent,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_broadcast_sent,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_back_invalidate_sent
);

  // QUEUE
  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) job_push |-> queue_ready);

  // SNOOPS
  a_reset_idle :
  assert property (@(posedge clk) rst |=> m_snp_valid == '0);

  a_offer_held :
  assert property (@(posedge clk) disable iff (rst) ((m_snp_valid & ~m_snp_ready) != '0) |=>
      ((m_snp_valid & $past(
      m_snp_valid & ~m_snp_ready
  )) == $past(
      m_snp_valid & ~m_snp_ready
  )));

  a_payload_held :
  assert property (@(posedge clk) disable iff (rst) ((m_snp_valid & ~m_snp_ready) != '0) |=>
      (m_snp_op == $past(
      m_snp_op
  )) && (m_snp_la == $past(
      m_snp_la
  )));

  // SLOT
  a_head_empty_mask :
  assert property (@(posedge clk) disable iff (rst) !head_valid_reg |-> head_targets_reg == '0);

  // EVENT
  a_event_count :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> int'(event_snoop_sent) == $countones(
      $past(head_send)
  ));

  a_event_broadcast_count :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> int'(event_broadcast_sent) == ($past(
      head_broadcast_reg
  ) ? $countones(
      $past(head_send)
  ) : 0));

  a_event_back_invalidate_count :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> int'(event_back_invalidate_sent) == ($past(
      head_back_invalidate_reg
  ) ? $countones(
      $past(head_send)
  ) : 0));

endmodule

bind dmsc_snoop_engine dmsc_snoop_engine_checker #(.HOSTS(HOSTS)) u_checker (.*);
