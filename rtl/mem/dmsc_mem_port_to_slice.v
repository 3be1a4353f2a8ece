// Routes memory port returns to slices by the slice index, round-robin at each slice.
`include "dmsc_defs.vh"

module dmsc_mem_port_to_slice #(
    parameter MEM_PORTS = 8,
    parameter SLICES = 8,
    parameter PAYLOAD_W = 8
) (
    input clk,
    input rst,

    // PORT SIDE
    input  [                 MEM_PORTS-1:0] s_valid,
    output [                 MEM_PORTS-1:0] s_ready,
    input  [MEM_PORTS*`DMSC_SLICE_ID_W-1:0] s_slice,
    input  [       MEM_PORTS*PAYLOAD_W-1:0] s_payload,

    // SLICE SIDE
    output [          SLICES-1:0] m_valid,
    input  [          SLICES-1:0] m_ready,
    output [SLICES*PAYLOAD_W-1:0] m_payload
);

  localparam PORT_W = (MEM_PORTS > 1) ? $clog2(MEM_PORTS) : 1;

  genvar slice;
  genvar port;

  // SLICE ARBITRATION
  wire [SLICES*MEM_PORTS-1:0] taken;  // bit slice*MEM_PORTS+port, return handed over

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire    [MEM_PORTS-1:0] request;
      wire    [MEM_PORTS-1:0] grant;
      /* verilator lint_off UNUSEDSIGNAL */
      wire    [   PORT_W-1:0] grant_index;  // the payload is selected by the one-hot grant
      /* verilator lint_on UNUSEDSIGNAL */
      wire                    grant_valid;
      wire                    output_ready;
      reg     [PAYLOAD_W-1:0] selected_payload;
      integer                 candidate;

      for (port = 0; port < MEM_PORTS; port = port + 1) begin : g_request
        assign request[port] = s_valid[port] &
            (s_slice[port*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W] == slice);
      end

      dmsc_rr_arbiter #(
          .N(MEM_PORTS)
      ) u_arbiter (
          .clk        (clk),
          .rst        (rst),
          .request    (request),
          .advance    (output_ready),
          .grant      (grant),
          .grant_index(grant_index),
          .grant_valid(grant_valid)
      );

      always @* begin
        selected_payload = {PAYLOAD_W{1'b0}};
        for (candidate = 0; candidate < MEM_PORTS; candidate = candidate + 1) begin
          selected_payload = selected_payload |
              ({PAYLOAD_W{grant[candidate]}} & s_payload[candidate*PAYLOAD_W+:PAYLOAD_W]);
        end
      end

      // OUTPUT STAGE
      dmsc_skid #(
          .WIDTH(PAYLOAD_W)
      ) u_output (
          .clk    (clk),
          .rst    (rst),
          .s_valid(grant_valid),
          .s_ready(output_ready),
          .s_data (selected_payload),
          .m_valid(m_valid[slice]),
          .m_ready(m_ready[slice]),
          .m_data (m_payload[slice*PAYLOAD_W+:PAYLOAD_W])
      );

      assign taken[slice*MEM_PORTS+:MEM_PORTS] = grant & {MEM_PORTS{output_ready}};
    end
  endgenerate

  // READY BACK TO THE PORTS
  generate
    for (port = 0; port < MEM_PORTS; port = port + 1) begin : g_ready
      wire [SLICES-1:0] taken_by_slice;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_column
        assign taken_by_slice[slice] = taken[slice*MEM_PORTS+port];
      end
      assign s_ready[port] = |taken_by_slice & ~rst;
    end
  endgenerate

endmodule
