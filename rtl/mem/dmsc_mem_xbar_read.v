// Memory read crossbar, slice reads to memory ports and read returns back to the slices.
`include "dmsc_defs.vh"

module dmsc_mem_xbar_read #(
    parameter SLICES = 8,
    parameter MEM_PORTS = 8
) (
    input clk,
    input rst,

    // SLICE READS
    input  [                SLICES-1:0] s_slice_rd_valid,
    output [                SLICES-1:0] s_slice_rd_ready,
    input  [     SLICES*`DMSC_LA_W-1:0] s_slice_rd_la,
    input  [SLICES*`DMSC_MEM_TAG_W-1:0] s_slice_rd_tag,
    input  [                SLICES-1:0] s_slice_rd_prefetch,

    // PORT READS
    output [                 MEM_PORTS-1:0] m_port_rd_valid,
    input  [                 MEM_PORTS-1:0] m_port_rd_ready,
    output [MEM_PORTS*`DMSC_SLICE_ID_W-1:0] m_port_rd_slice,
    output [ MEM_PORTS*`DMSC_MEM_TAG_W-1:0] m_port_rd_tag,
    output [      MEM_PORTS*`DMSC_LA_W-1:0] m_port_rd_la,
    output [                 MEM_PORTS-1:0] m_port_rd_prefetch,

    // PORT RETURNS
    input  [                 MEM_PORTS-1:0] s_port_ret_valid,
    output [                 MEM_PORTS-1:0] s_port_ret_ready,
    input  [MEM_PORTS*`DMSC_SLICE_ID_W-1:0] s_port_ret_slice,
    input  [ MEM_PORTS*`DMSC_MEM_TAG_W-1:0] s_port_ret_tag,
    input  [    MEM_PORTS*`DMSC_LINE_W-1:0] s_port_ret_data,
    input  [MEM_PORTS*`DMSC_LINE_WORDS-1:0] s_port_ret_poison,
    input  [                 MEM_PORTS-1:0] s_port_ret_error,

    // SLICE RETURNS
    output [                 SLICES-1:0] m_slice_ret_valid,
    input  [                 SLICES-1:0] m_slice_ret_ready,
    output [ SLICES*`DMSC_MEM_TAG_W-1:0] m_slice_ret_tag,
    output [    SLICES*`DMSC_LINE_W-1:0] m_slice_ret_data,
    output [SLICES*`DMSC_LINE_WORDS-1:0] m_slice_ret_poison,
    output [                 SLICES-1:0] m_slice_ret_error
);

  localparam TAG_W = `DMSC_MEM_TAG_W;
  localparam REQUEST_W = 1 + TAG_W;  // prefetch flag and tag
  localparam RETURN_W = TAG_W + `DMSC_LINE_W + `DMSC_LINE_WORDS + 1;

  genvar index;

  // REQUESTS
  wire [   SLICES*REQUEST_W-1:0] slice_request;
  wire [MEM_PORTS*REQUEST_W-1:0] port_request;

  generate
    for (index = 0; index < SLICES; index = index + 1) begin : g_slice_request
      assign slice_request[index*REQUEST_W+:REQUEST_W] = {
        s_slice_rd_prefetch[index], s_slice_rd_tag[index*TAG_W+:TAG_W]
      };
    end

    for (index = 0; index < MEM_PORTS; index = index + 1) begin : g_port_request
      assign {m_port_rd_prefetch[index], m_port_rd_tag[index*TAG_W+:TAG_W]} =
          port_request[index*REQUEST_W+:REQUEST_W];
    end
  endgenerate

  dmsc_mem_slice_to_port #(
      .SLICES   (SLICES),
      .MEM_PORTS(MEM_PORTS),
      .PAYLOAD_W(REQUEST_W)
  ) u_request (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (s_slice_rd_valid),
      .s_ready  (s_slice_rd_ready),
      .s_la     (s_slice_rd_la),
      .s_payload(slice_request),
      .m_valid  (m_port_rd_valid),
      .m_ready  (m_port_rd_ready),
      .m_slice  (m_port_rd_slice),
      .m_la     (m_port_rd_la),
      .m_payload(port_request)
  );

  // RETURNS
  wire [MEM_PORTS*RETURN_W-1:0] port_return;
  wire [   SLICES*RETURN_W-1:0] slice_return;

  generate
    for (index = 0; index < MEM_PORTS; index = index + 1) begin : g_port
      assign port_return[index*RETURN_W+:RETURN_W] = {
        s_port_ret_tag[index*TAG_W+:TAG_W],
        s_port_ret_data[index*`DMSC_LINE_W+:`DMSC_LINE_W],
        s_port_ret_poison[index*`DMSC_LINE_WORDS+:`DMSC_LINE_WORDS],
        s_port_ret_error[index]
      };
    end

    for (index = 0; index < SLICES; index = index + 1) begin : g_slice
      assign {
        m_slice_ret_tag[index*TAG_W+:TAG_W],
        m_slice_ret_data[index*`DMSC_LINE_W+:`DMSC_LINE_W],
        m_slice_ret_poison[index*`DMSC_LINE_WORDS+:`DMSC_LINE_WORDS],
        m_slice_ret_error[index]
      } = slice_return[index*RETURN_W+:RETURN_W];
    end
  endgenerate

  dmsc_mem_port_to_slice #(
      .MEM_PORTS(MEM_PORTS),
      .SLICES   (SLICES),
      .PAYLOAD_W(RETURN_W)
  ) u_return (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (s_port_ret_valid),
      .s_ready  (s_port_ret_ready),
      .s_slice  (s_port_ret_slice),
      .s_payload(port_return),
      .m_valid  (m_slice_ret_valid),
      .m_ready  (m_slice_ret_ready),
      .m_payload(slice_return)
  );

endmodule
