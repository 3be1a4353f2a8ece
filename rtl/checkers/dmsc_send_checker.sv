// Assertions on the send scheduler's queues and output handshakes.
`include "dmsc_defs.vh"
module dmsc_send_checker #(
    parameter HOSTS     = 4,
    parameter TRACKERS  = 64,
    parameter HOST_W    = 2,
    parameter COUNT_W   = 3,
    parameter LEVEL_W   = 3,
    parameter TRACKER_W = 6
) (
    input                        clk,
    input                        rst,
    input                        data_push,
    input                        data_queue_ready,
    input                        read_pending_reg,
    input                        bypass_go,
    input                        fill_go,
    input                        m_dat_valid,
    input                        m_dat_ready,
    input [ `DMSC_HOST_ID_W-1:0] m_dat_host,
    input [     `DMSC_RID_W-1:0] m_dat_rid,
    input                        m_rsp_valid,
    input                        m_rsp_ready,
    input [ `DMSC_HOST_ID_W-1:0] m_rsp_host,
    input [ `DMSC_RSPO_OP_W-1:0] m_rsp_op,
    input [   HOSTS*COUNT_W-1:0] host_lines_reg,
    input [         LEVEL_W-1:0] data_level,
    input                        data_delivered,
    input [          HOST_W-1:0] data_host,
    input                        lb_grant,
    input [       TRACKER_W-1:0] lb_index,
    input [        TRACKERS-1:0] tracker_open_reg,
    input [          HOST_W-1:0] read_host,
    input                        rsp_push,
    input                        rsp_queue_ready,
    input                        rsp_pick_valid_reg,
    input [       TRACKER_W-1:0] rsp_pick_reg,
    input [        TRACKERS-1:0] rsp_pick_onehot_reg,
    input [        TRACKERS-1:0] tracker_poison,
    input [       TRACKER_W-1:0] data_tracker,
    input [`DMSC_LINE_WORDS-1:0] m_dat_poison,
    input [    `DMSC_LINE_W-1:0] m_dat_data,
    input                        event_poison_read
);

  // QUEUES
  a_data_space :
  assert property (@(posedge clk) disable iff (rst) data_push |-> data_queue_ready);

  a_bypass_alone :
  assert property (@(posedge clk) disable iff (rst) !(read_pending_reg && bypass_go));

  a_fill_alone :
  assert property (@(posedge clk) disable iff (rst) fill_go |-> !read_pending_reg && !bypass_go);

  // PER-HOST ADMISSION
  // Every line read or bypassed and not yet taken is counted against exactly one host.
  function automatic int lines_counted(input logic [HOSTS*COUNT_W-1:0] lines);
    int total = 0;
    for (int host = 0; host < HOSTS; host++) total += int'(lines[host*COUNT_W+:COUNT_W]);
    return total;
  endfunction

  // A returning line buffer read is counted at the end of its cycle.
  a_lines_counted :
  assert property (@(posedge clk) disable iff (rst) lines_counted(
      host_lines_reg
  ) == int'(data_level));

  a_taken_was_counted :
  assert property (@(posedge clk) disable iff (rst) data_delivered |->
      host_lines_reg[data_host*COUNT_W+:COUNT_W] != '0 ||
      (read_pending_reg && read_host == data_host));

  a_read_admitted :
  assert property (@(posedge clk) disable iff (rst) lb_grant |-> tracker_open_reg[lb_index]);

  // RESPONSE QUEUE
  a_response_space :
  assert property (@(posedge clk) disable iff (rst) rsp_push |-> rsp_queue_ready);

  // The arbiter's mask of the last pick is the registered index in one-hot form.
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (rst) rsp_pick_onehot_reg ==
      (rsp_pick_valid_reg ? TRACKERS'(1) << rsp_pick_reg : '0));

  // LOST LINES
  // A line whose dirty data never arrived is sent zero and poisoned in every word, and counts
  // as a poisoned read.
  a_lost_line_zero :
  assert property (@(posedge clk) disable iff (rst) m_dat_valid && tracker_poison[data_tracker] |->
      m_dat_poison == '1 && m_dat_data == '0);

  a_lost_line_counted :
  assert property (@(posedge clk) disable iff (rst) m_dat_valid && m_dat_ready &&
      tracker_poison[data_tracker] |-> event_poison_read);

  // HANDSHAKES
  a_data_held :
  assert property (@(posedge clk) disable iff (rst) m_dat_valid && !m_dat_ready |=>
      m_dat_valid && $stable(
      m_dat_host
  ) && $stable(
      m_dat_rid
  ));

  a_response_held :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid && !m_rsp_ready |=>
      m_rsp_valid && $stable(
      m_rsp_host
  ) && $stable(
      m_rsp_op
  ));

endmodule

bind dmsc_send dmsc_send_checker #(
    .HOSTS    (HOSTS),
    .TRACKERS (TRACKERS),
    .HOST_W   (HOST_W),
    .COUNT_W  (COUNT_W),
    .LEVEL_W  (LEVEL_W),
    .TRACKER_W(TRACKER_W)
) u_checker (.*);
