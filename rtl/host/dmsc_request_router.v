// Request router: round-robin over hosts at each slice, one request per slice per cycle.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_request_router #(
    parameter HOSTS  = `DMSC_CFG_HOSTS,
    parameter SLICES = `DMSC_CFG_SLICES
) (
    input clk,
    input rst,

    input [HOSTS-1:0] host_enable,

    // HEADS OF THE HOST REQUEST QUEUES
    input  [                 HOSTS-1:0] s_req_valid,
    output [                 HOSTS-1:0] s_req_ready,
    input  [HOSTS*`DMSC_SLICE_ID_W-1:0] s_req_slice,
    input  [  HOSTS*`DMSC_REQ_OP_W-1:0] s_req_op,
    input  [     HOSTS*`DMSC_RID_W-1:0] s_req_rid,
    input  [      HOSTS*`DMSC_LA_W-1:0] s_req_la,

    // SLICE REQUEST INPUTS
    output [                SLICES-1:0] m_req_valid,
    input  [                SLICES-1:0] m_req_ready,
    output [SLICES*`DMSC_HOST_ID_W-1:0] m_req_host,
    output [ SLICES*`DMSC_REQ_OP_W-1:0] m_req_op,
    output [    SLICES*`DMSC_RID_W-1:0] m_req_rid,
    output [     SLICES*`DMSC_LA_W-1:0] m_req_la
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam PAYLOAD_W = `DMSC_REQ_OP_W + `DMSC_RID_W + `DMSC_LA_W;

  // Disabled hosts keep their requests queued until they are enabled again.
  wire [HOSTS-1:0] host_taken[0:SLICES-1];

  genvar slice;
  genvar host;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam [`DMSC_SLICE_ID_W-1:0] SLICE_ID = slice;
      wire [    HOSTS-1:0] request;
      wire [    HOSTS-1:0] grant;
      wire [   HOST_W-1:0] grant_index;
      wire                 grant_valid;
      wire [PAYLOAD_W-1:0] payload_select[0:HOSTS];
      reg                  valid_reg;
      reg  [   HOST_W-1:0] host_reg;
      reg  [PAYLOAD_W-1:0] payload_reg;

      // REQUESTERS
      for (host = 0; host < HOSTS; host = host + 1) begin : g_request
        assign request[host] = s_req_valid[host] & host_enable[host] &
            (s_req_slice[host*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W] == SLICE_ID);
      end

      // ARBITRATION
      // The output register loads whenever it is empty or being taken, so one request can
      // move every cycle.
      wire load = grant_valid & (~valid_reg | m_req_ready[slice]);

      dmsc_rr_arbiter #(
          .N(HOSTS)
      ) u_arbiter (
          .clk        (clk),
          .rst        (rst),
          .request    (request),
          .advance    (load),
          .grant      (grant),
          .grant_index(grant_index),
          .grant_valid(grant_valid)
      );

      assign host_taken[slice] = load ? grant : {HOSTS{1'b0}};

      // PAYLOAD SELECT
      assign payload_select[0] = {PAYLOAD_W{1'b0}};
      for (host = 0; host < HOSTS; host = host + 1) begin : g_select
        assign payload_select[host+1] = payload_select[host] | ({PAYLOAD_W{grant[host]}} & {
            s_req_la[host*`DMSC_LA_W+:`DMSC_LA_W],
            s_req_rid[host*`DMSC_RID_W+:`DMSC_RID_W],
            s_req_op[host*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W]
        });
      end

      // OUTPUT REGISTER
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else if (load) begin
          valid_reg <= 1'b1;
        end else if (m_req_ready[slice]) begin
          valid_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (load) begin
          host_reg    <= grant_index;
          payload_reg <= payload_select[HOSTS];
        end
      end

      assign m_req_valid[slice] = valid_reg;
      if (HOST_W < `DMSC_HOST_ID_W) begin : g_host_pad
        assign m_req_host[slice*`DMSC_HOST_ID_W+:`DMSC_HOST_ID_W] = {
          {(`DMSC_HOST_ID_W - HOST_W) {1'b0}}, host_reg
        };
      end else begin : g_host_full
        assign m_req_host[slice*`DMSC_HOST_ID_W+:`DMSC_HOST_ID_W] = host_reg;
      end
      assign m_req_op[slice*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W] = payload_reg[0+:`DMSC_REQ_OP_W];
      assign m_req_rid[slice*`DMSC_RID_W+:`DMSC_RID_W] = payload_reg[`DMSC_REQ_OP_W+:`DMSC_RID_W];
      assign m_req_la[slice*`DMSC_LA_W+:`DMSC_LA_W] =
          payload_reg[`DMSC_REQ_OP_W+`DMSC_RID_W+:`DMSC_LA_W];
    end

    // HOST READY
    // A head requests exactly one slice, so at most one slice can take it.
    for (host = 0; host < HOSTS; host = host + 1) begin : g_ready
      wire [SLICES-1:0] taken;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_taken
        assign taken[slice] = host_taken[slice][host];
      end
      assign s_req_ready[host] = |taken;
    end
  endgenerate

endmodule
