// Assertions on the port-to-slice routing and handshakes.
`include "dmsc_defs.vh"

module dmsc_mem_port_to_slice_checker #(
    parameter MEM_PORTS = 8,
    parameter SLICES = 8,
    parameter PAYLOAD_W = 8
) (
    input                                  clk,
    input                                  rst,
    input [                 MEM_PORTS-1:0] s_valid,
    input [                 MEM_PORTS-1:0] s_ready,
    input [MEM_PORTS*`DMSC_SLICE_ID_W-1:0] s_slice,
    input [                    SLICES-1:0] m_valid,
    input [                    SLICES-1:0] m_ready,
    input [          SLICES*PAYLOAD_W-1:0] m_payload
);

  genvar index;
  generate
    for (index = 0; index < MEM_PORTS; index = index + 1) begin : g_port
      a_slice_in_range :
      assert property (@(posedge clk) disable iff (rst) s_valid[index] |->
          int'(s_slice[index*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W]) < SLICES);

      a_ready_only_when_valid :
      assert property (@(posedge clk) disable iff (rst) s_ready[index] |-> s_valid[index]);
    end

    for (index = 0; index < SLICES; index = index + 1) begin : g_slice
      a_stable :
      assert property (@(posedge clk) disable iff (rst) m_valid[index] && !m_ready[index] |=>
          m_valid[index] && $stable(
          m_payload[index*PAYLOAD_W+:PAYLOAD_W]
      ));
    end
  endgenerate

  a_reset_idle :
  assert property (@(posedge clk) rst |=> m_valid == '0);

endmodule

bind dmsc_mem_port_to_slice dmsc_mem_port_to_slice_checker #(
    .MEM_PORTS(MEM_PORTS),
    .SLICES(SLICES),
    .PAYLOAD_W(PAYLOAD_W)
) u_checker (.*);
