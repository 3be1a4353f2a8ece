// Assertions on the snoop job queue and per-host snoop order.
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
    input                                       next_valid_reg,
    input [                          HOSTS-1:0] next_targets_reg,
    input                                       head_sends,
    input [                          HOSTS-1:0] next_send,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_snoop_sent
);

  // QUEUE
  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) job_push |-> queue_ready);

  // SNOOPS
  a_reset_idle :
  assert property (@(posedge clk) rst |=> m_snp_valid == '0);

  a_send_ready :
  assert property (@(posedge clk) disable iff (rst) (m_snp_valid & ~m_snp_ready) == '0);

  a_next_behind_head :
  assert property (@(posedge clk) disable iff (rst) (next_send & head_targets_reg) == '0);

  a_one_job_per_cycle :
  assert property (@(posedge clk) disable iff (rst) head_sends |-> next_send == '0);

  // SLOTS
  a_head_empty_mask :
  assert property (@(posedge clk) disable iff (rst) !head_valid_reg |-> head_targets_reg == '0);

  a_next_empty_mask :
  assert property (@(posedge clk) disable iff (rst) !next_valid_reg |-> next_targets_reg == '0);

  a_next_after_head :
  assert property (@(posedge clk) disable iff (rst) next_valid_reg |-> head_valid_reg);

  // EVENT
  a_event_count :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> int'(event_snoop_sent) == $countones(
      $past(m_snp_valid)
  ));

endmodule

bind dmsc_snoop_engine dmsc_snoop_engine_checker #(.HOSTS(HOSTS)) u_checker (.*);
