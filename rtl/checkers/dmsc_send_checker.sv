// Assertions on the send scheduler's queues and output handshakes.
`include "dmsc_defs.vh"
module dmsc_send_checker (
    input                       clk,
    input                       rst,
    input                       data_push,
    input                       data_queue_ready,
    input                       read_pending_reg,
    input                       bypass_go,
    input                       m_dat_valid,
    input                       m_dat_ready,
    input [`DMSC_HOST_ID_W-1:0] m_dat_host,
    input [    `DMSC_RID_W-1:0] m_dat_rid,
    input                       m_rsp_valid,
    input                       m_rsp_ready,
    input [`DMSC_HOST_ID_W-1:0] m_rsp_host,
    input [`DMSC_RSPO_OP_W-1:0] m_rsp_op
);

  // QUEUES
  a_data_space :
  assert property (@(posedge clk) disable iff (rst) data_push |-> data_queue_ready);

  a_bypass_alone :
  assert property (@(posedge clk) disable iff (rst) !(read_pending_reg && bypass_go));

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

bind dmsc_send dmsc_send_checker u_checker (.*);
