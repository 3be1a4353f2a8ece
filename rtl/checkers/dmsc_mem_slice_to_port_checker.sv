// Assertions on the slice-to-port routing, handshakes and the port hash.
`include "dmsc_defs.vh"

module dmsc_mem_slice_to_port_checker #(
    parameter SLICES = 8,
    parameter MEM_PORTS = 8,
    parameter PAYLOAD_W = 8
) (
    input                                  clk,
    input                                  rst,
    input [                 MEM_PORTS-1:0] m_valid,
    input [                 MEM_PORTS-1:0] m_ready,
    input [MEM_PORTS*`DMSC_SLICE_ID_W-1:0] m_slice,
    input [      MEM_PORTS*`DMSC_LA_W-1:0] m_la,
    input [       MEM_PORTS*PAYLOAD_W-1:0] m_payload
);

  function automatic int port_of(logic [`DMSC_LA_W-1:0] la);
    logic [15:0] fold;
    logic [15:0] swapped;
    fold = la[15:0] ^ la[31:16] ^ {6'b0, la[41:32]};
    swapped = {fold[7:0], fold[15:8]};
    return int'((longint'(swapped) * MEM_PORTS) >>> 16);
  endfunction

  genvar port;
  generate
    for (port = 0; port < MEM_PORTS; port = port + 1) begin : g_port
      wire [`DMSC_LA_W-1:0] la = m_la[port*`DMSC_LA_W+:`DMSC_LA_W];

      a_stable :
      assert property (@(posedge clk) disable iff (rst) m_valid[port] && !m_ready[port] |=>
          m_valid[port] && $stable(
          {
            m_slice[port*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W],
            la,
            m_payload[port*PAYLOAD_W+:PAYLOAD_W]
          }
      ));

      a_hashed_port :
      assert property (@(posedge clk) disable iff (rst) m_valid[port] |-> port_of(la) == port);

      a_slice_in_range :
      assert property (@(posedge clk) disable iff (rst) m_valid[port] |->
          int'(m_slice[port*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W]) < SLICES);
    end
  endgenerate

  a_reset_idle :
  assert property (@(posedge clk) rst |=> m_valid == '0);

endmodule

bind dmsc_mem_slice_to_port dmsc_mem_slice_to_port_checker #(
    .SLICES(SLICES),
    .MEM_PORTS(MEM_PORTS),
    .PAYLOAD_W(PAYLOAD_W)
) u_checker (.*);
