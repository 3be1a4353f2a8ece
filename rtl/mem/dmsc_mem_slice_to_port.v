// Routes slice requests to memory ports by the port hash, round-robin at each port.
`include "dmsc_defs.vh"

module dmsc_mem_slice_to_port #(
    parameter SLICES = 8,
    parameter MEM_PORTS = 8,
    parameter PAYLOAD_W = 8
) (
    input clk,
    input rst,

    // SLICE SIDE
    input  [           SLICES-1:0] s_valid,
    output [           SLICES-1:0] s_ready,
    input  [SLICES*`DMSC_LA_W-1:0] s_la,
    input  [ SLICES*PAYLOAD_W-1:0] s_payload,

    // PORT SIDE
    output [                 MEM_PORTS-1:0] m_valid,
    input  [                 MEM_PORTS-1:0] m_ready,
    output [MEM_PORTS*`DMSC_SLICE_ID_W-1:0] m_slice,
    output [      MEM_PORTS*`DMSC_LA_W-1:0] m_la,
    output [       MEM_PORTS*PAYLOAD_W-1:0] m_payload
);

  localparam PORT_W = (MEM_PORTS > 1) ? $clog2(MEM_PORTS) : 1;
  localparam SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam ENTRY_W = `DMSC_LA_W + PAYLOAD_W;

  genvar slice;
  genvar port;

  // INPUT STAGE
  // The hash is registered with the request, so arbitration starts from flops.
  wire [SLICES-1:0] staged_valid;
  wire [SLICES-1:0] staged_ready;
  wire [SLICES*PORT_W-1:0] staged_port;
  wire [SLICES*ENTRY_W-1:0] staged_entry;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_input
      wire [PORT_W-1:0] port_of_request;
      wire              input_space;

      dmsc_mem_port_hash #(
          .MEM_PORTS(MEM_PORTS)
      ) u_hash (
          .la  (s_la[slice*`DMSC_LA_W+:`DMSC_LA_W]),
          .port(port_of_request)
      );

      dmsc_skid #(
          .WIDTH(PORT_W + ENTRY_W)
      ) u_input (
          .clk(clk),
          .rst(rst),
          .s_valid(s_valid[slice]),
          .s_ready(input_space),
          .s_data({
            port_of_request,
            s_la[slice*`DMSC_LA_W+:`DMSC_LA_W],
            s_payload[slice*PAYLOAD_W+:PAYLOAD_W]
          }),
          .m_valid(staged_valid[slice]),
          .m_ready(staged_ready[slice]),
          .m_data({staged_port[slice*PORT_W+:PORT_W], staged_entry[slice*ENTRY_W+:ENTRY_W]})
      );

      assign s_ready[slice] = input_space & ~rst;
    end
  endgenerate

  // PORT ARBITRATION
  wire [MEM_PORTS*SLICES-1:0] taken;  // bit port*SLICES+slice, request handed over

  generate
    for (port = 0; port < MEM_PORTS; port = port + 1) begin : g_port
      wire    [ SLICES-1:0] request;
      wire    [ SLICES-1:0] arbiter_request;
      wire    [ SLICES-1:0] grant;
      wire    [SLICE_W-1:0] grant_index;
      wire                  grant_valid;
      reg     [ SLICES-1:0] held_grant_reg;
      reg                   held_reg;
      reg     [ENTRY_W-1:0] selected_entry;
      integer               candidate;

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_request
        assign request[slice] = staged_valid[slice] & (staged_port[slice*PORT_W+:PORT_W] == port);
      end

      // A stalled winner is presented alone, so the output holds still until it is taken.
      assign arbiter_request = held_reg ? held_grant_reg : request;

      dmsc_rr_arbiter #(
          .N(SLICES)
      ) u_arbiter (
          .clk        (clk),
          .rst        (rst),
          .request    (arbiter_request),
          .advance    (m_ready[port]),
          .grant      (grant),
          .grant_index(grant_index),
          .grant_valid(grant_valid)
      );

      always @(posedge clk) begin
        if (rst) begin
          held_reg       <= 1'b0;
          held_grant_reg <= {SLICES{1'b0}};
        end else begin
          held_reg       <= grant_valid & ~m_ready[port];
          held_grant_reg <= grant;
        end
      end

      always @* begin
        selected_entry = {ENTRY_W{1'b0}};
        for (candidate = 0; candidate < SLICES; candidate = candidate + 1) begin
          selected_entry = selected_entry |
              ({ENTRY_W{grant[candidate]}} & staged_entry[candidate*ENTRY_W+:ENTRY_W]);
        end
      end

      assign m_valid[port] = grant_valid;
      assign m_slice[port*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W] = {
        {(`DMSC_SLICE_ID_W - SLICE_W) {1'b0}}, grant_index
      };
      assign {m_la[port*`DMSC_LA_W+:`DMSC_LA_W], m_payload[port*PAYLOAD_W+:PAYLOAD_W]} =
          selected_entry;
      assign taken[port*SLICES+:SLICES] = grant & {SLICES{m_ready[port]}};
    end
  endgenerate

  // READY BACK TO THE SLICES
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_ready
      wire [MEM_PORTS-1:0] taken_by_port;
      for (port = 0; port < MEM_PORTS; port = port + 1) begin : g_column
        assign taken_by_port[port] = taken[port*SLICES+slice];
      end
      assign staged_ready[slice] = |taken_by_port;
    end
  endgenerate

endmodule
