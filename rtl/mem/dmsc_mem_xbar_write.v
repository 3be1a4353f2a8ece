// Memory write crossbar, slice writes to memory ports and write responses back to the slices.
`include "dmsc_defs.vh"

module dmsc_mem_xbar_write #(
    parameter SLICES = 8,
    parameter MEM_PORTS = 8
) (
    input clk,
    input rst,

    // SLICE WRITES
    input  [                  SLICES-1:0] s_slice_wr_valid,
    output [                  SLICES-1:0] s_slice_wr_ready,
    input  [       SLICES*`DMSC_LA_W-1:0] s_slice_wr_la,
    input  [  SLICES*`DMSC_MEM_TAG_W-1:0] s_slice_wr_tag,
    input  [     SLICES*`DMSC_LINE_W-1:0] s_slice_wr_data,
    input  [SLICES*`DMSC_LINE_MASK_W-1:0] s_slice_wr_strb,
    input  [ SLICES*`DMSC_LINE_WORDS-1:0] s_slice_wr_poison,

    // PORT WRITES
    output [                  MEM_PORTS-1:0] m_port_wr_valid,
    input  [                  MEM_PORTS-1:0] m_port_wr_ready,
    output [ MEM_PORTS*`DMSC_SLICE_ID_W-1:0] m_port_wr_slice,
    output [  MEM_PORTS*`DMSC_MEM_TAG_W-1:0] m_port_wr_tag,
    output [       MEM_PORTS*`DMSC_LA_W-1:0] m_port_wr_la,
    output [     MEM_PORTS*`DMSC_LINE_W-1:0] m_port_wr_data,
    output [MEM_PORTS*`DMSC_LINE_MASK_W-1:0] m_port_wr_strb,
    output [ MEM_PORTS*`DMSC_LINE_WORDS-1:0] m_port_wr_poison,

    // PORT WRITE RESPONSES
    input  [                 MEM_PORTS-1:0] s_port_resp_valid,
    output [                 MEM_PORTS-1:0] s_port_resp_ready,
    input  [MEM_PORTS*`DMSC_SLICE_ID_W-1:0] s_port_resp_slice,
    input  [ MEM_PORTS*`DMSC_MEM_TAG_W-1:0] s_port_resp_tag,
    input  [                 MEM_PORTS-1:0] s_port_resp_error,

    // SLICE WRITE RESPONSES, ALWAYS SUNK
    output [                SLICES-1:0] m_slice_resp_valid,
    output [SLICES*`DMSC_MEM_TAG_W-1:0] m_slice_resp_tag,
    output [                SLICES-1:0] m_slice_resp_error
);

  localparam TAG_W = `DMSC_MEM_TAG_W;
  localparam WRITE_W = TAG_W + `DMSC_LINE_W + `DMSC_LINE_MASK_W + `DMSC_LINE_WORDS;
  localparam RESPONSE_W = TAG_W + 1;

  genvar index;

  // WRITES
  wire [   SLICES*WRITE_W-1:0] slice_write;
  wire [MEM_PORTS*WRITE_W-1:0] port_write;

  generate
    for (index = 0; index < SLICES; index = index + 1) begin : g_slice_write
      assign slice_write[index*WRITE_W+:WRITE_W] = {
        s_slice_wr_tag[index*TAG_W+:TAG_W],
        s_slice_wr_data[index*`DMSC_LINE_W+:`DMSC_LINE_W],
        s_slice_wr_strb[index*`DMSC_LINE_MASK_W+:`DMSC_LINE_MASK_W],
        s_slice_wr_poison[index*`DMSC_LINE_WORDS+:`DMSC_LINE_WORDS]
      };
    end

    for (index = 0; index < MEM_PORTS; index = index + 1) begin : g_port_write
      assign {
        m_port_wr_tag[index*TAG_W+:TAG_W],
        m_port_wr_data[index*`DMSC_LINE_W+:`DMSC_LINE_W],
        m_port_wr_strb[index*`DMSC_LINE_MASK_W+:`DMSC_LINE_MASK_W],
        m_port_wr_poison[index*`DMSC_LINE_WORDS+:`DMSC_LINE_WORDS]
      } = port_write[index*WRITE_W+:WRITE_W];
    end
  endgenerate

  dmsc_mem_slice_to_port #(
      .SLICES   (SLICES),
      .MEM_PORTS(MEM_PORTS),
      .PAYLOAD_W(WRITE_W)
  ) u_write (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (s_slice_wr_valid),
      .s_ready  (s_slice_wr_ready),
      .s_la     (s_slice_wr_la),
      .s_payload(slice_write),
      .m_valid  (m_port_wr_valid),
      .m_ready  (m_port_wr_ready),
      .m_slice  (m_port_wr_slice),
      .m_la     (m_port_wr_la),
      .m_payload(port_write)
  );

  // RESPONSES
  // The slices sink every response, so the output stage is never stalled.
  wire [MEM_PORTS*RESPONSE_W-1:0] port_response;
  wire [   SLICES*RESPONSE_W-1:0] slice_response;

  generate
    for (index = 0; index < MEM_PORTS; index = index + 1) begin : g_port_response
      assign port_response[index*RESPONSE_W+:RESPONSE_W] = {
        s_port_resp_tag[index*TAG_W+:TAG_W], s_port_resp_error[index]
      };
    end

    for (index = 0; index < SLICES; index = index + 1) begin : g_slice_response
      assign {m_slice_resp_tag[index*TAG_W+:TAG_W], m_slice_resp_error[index]} =
          slice_response[index*RESPONSE_W+:RESPONSE_W];
    end
  endgenerate

  dmsc_mem_port_to_slice #(
      .MEM_PORTS(MEM_PORTS),
      .SLICES   (SLICES),
      .PAYLOAD_W(RESPONSE_W)
  ) u_response (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (s_port_resp_valid),
      .s_ready  (s_port_resp_ready),
      .s_slice  (s_port_resp_slice),
      .s_payload(port_response),
      .m_valid  (m_slice_resp_valid),
      .m_ready  ({SLICES{1'b1}}),
      .m_payload(slice_response)
  );

endmodule
