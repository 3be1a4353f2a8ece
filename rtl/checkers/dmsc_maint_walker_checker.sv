// Assertions on the maintenance walker's scans, actions, queue and trackers.
`include "dmsc_defs.vh"
module dmsc_maint_walker_checker #(
    parameter TRACKERS       = 64,
    parameter MAINT_TRACKERS = 4,
    parameter SET_LSB        = 3,
    parameter COUNT_W        = 12
) (
    input                        clk,
    input                        rst,
    input                        m_op_valid,
    input                        m_op_ready,
    input                        m_op_scan,
    input [$clog2(TRACKERS)-1:0] m_op_tracker,
    input [      `DMSC_LA_W-1:0] m_op_la,
    input                        walk_scan,
    input [         COUNT_W-1:0] set_reg,
    input [         COUNT_W-1:0] set_count,
    input                        push,
    input                        queue_in_ready,
    input                        queue_out_valid,
    input                        head_retry,
    input                        way_found,
    input [                 2:0] flight_reg,
    input [  MAINT_TRACKERS-1:0] maint_free,
    input                        m_alloc_valid,
    input [$clog2(TRACKERS)-1:0] m_alloc_index,
    input                        walk_start,
    input                        walk_done
);

  localparam MAINT_BASE = TRACKERS - MAINT_TRACKERS;
  localparam [`DMSC_LA_W-1:0] SET_FIELD = ((`DMSC_LA_W'(1) << COUNT_W) - 1) << SET_LSB;

  // WALK BOUND
  a_scan_in_walk :
  assert property (@(posedge clk) disable iff (rst) walk_scan |-> set_reg < set_count);

  // A scan names its set in the set field and nothing else.
  a_scan_set_only :
  assert property (@(posedge clk) disable iff (rst) m_op_valid && m_op_scan |->
      (m_op_la & ~SET_FIELD) == '0);

  // QUEUE
  a_result_room :
  assert property (@(posedge clk) disable iff (rst) push |-> queue_in_ready);

  a_flight_bound :
  assert property (@(posedge clk) disable iff (rst) flight_reg <= 3'd4);

  // The arm takes a head that is not a retry without its way encode.
  a_head_has_way :
  assert property (@(posedge clk) disable iff (rst) queue_out_valid && !head_retry |-> way_found);

  // ACTIONS
  a_action_held :
  assert property (@(posedge clk) disable iff (rst) m_op_valid && !m_op_scan && !m_op_ready |=>
      m_op_valid && !m_op_scan && m_op_tracker == $past(
      m_op_tracker
  ) && m_op_la == $past(
      m_op_la
  ));

  a_action_tracker_pool :
  assert property (@(posedge clk) disable iff (rst) m_op_valid && !m_op_scan |->
      int'(m_op_tracker) >= MAINT_BASE);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) m_alloc_valid |->
      int'(m_alloc_index) >= MAINT_BASE && maint_free[int'(m_alloc_index)-MAINT_BASE]);

  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (rst) m_alloc_valid |=>
      !(m_alloc_valid && m_alloc_index == $past(
      m_alloc_index
  )));

  // DONE
  a_done_idle :
  assert property (@(posedge clk) disable iff (rst) walk_done && !walk_start |-> !m_op_valid);

endmodule

bind dmsc_maint_walker dmsc_maint_walker_checker #(
    .TRACKERS      (TRACKERS),
    .MAINT_TRACKERS(MAINT_TRACKERS),
    .SET_LSB       (SET_LSB),
    .COUNT_W       (COUNT_W)
) u_checker (.*);
