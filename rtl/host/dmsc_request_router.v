// Request router with round-robin arbiters, a demand queue and a prefetch register per slice.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_request_router #(
    parameter HOSTS   = `DMSC_CFG_HOSTS,
    parameter SLICES  = `DMSC_CFG_SLICES,
    parameter CLASSES = `DMSC_CFG_CLASSES
) (
    input clk,
    input rst,

    input [  HOSTS-1:0] host_enable,
    input [  HOSTS-1:0] prefetch_enable,
    input [CLASSES-1:0] class_throttle,

    // HOST OFFERS, BIT OR FIELD host * SLICES + slice
    input  [               HOSTS*SLICES-1:0] s_req_valid,
    output [               HOSTS*SLICES-1:0] s_req_ready,
    input  [HOSTS*SLICES*`DMSC_REQ_OP_W-1:0] s_req_op,
    input  [   HOSTS*SLICES*`DMSC_RID_W-1:0] s_req_rid,
    input  [    HOSTS*SLICES*`DMSC_LA_W-1:0] s_req_la,
    input  [ HOSTS*SLICES*`DMSC_CLASS_W-1:0] s_req_class,

    // PREFETCH OFFERS, VALID AND READY BIT host * SLICES + slice
    input  [       HOSTS*SLICES-1:0] s_pf_valid,
    output [       HOSTS*SLICES-1:0] s_pf_ready,
    input  [   HOSTS*`DMSC_LA_W-1:0] s_pf_la,
    input  [HOSTS*`DMSC_CLASS_W-1:0] s_pf_class,
    output [             SLICES-1:0] pf_drop,

    // HOSTS WITH A DEMAND REQUEST QUEUED HERE
    output [HOSTS-1:0] host_held,

    // SLICE REQUEST INPUTS
    output [                SLICES-1:0] m_req_valid,
    input  [                SLICES-1:0] m_req_ready,
    output [SLICES*`DMSC_HOST_ID_W-1:0] m_req_host,
    output [ SLICES*`DMSC_REQ_OP_W-1:0] m_req_op,
    output [                SLICES-1:0] m_req_prefetch,  // m_req_op is the prefetch code
    output [    SLICES*`DMSC_RID_W-1:0] m_req_rid,
    output [     SLICES*`DMSC_LA_W-1:0] m_req_la,
    output [  SLICES*`DMSC_CLASS_W-1:0] m_req_class
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam PAYLOAD_W = `DMSC_REQ_OP_W + `DMSC_RID_W + `DMSC_LA_W + `DMSC_CLASS_W;
  localparam CLASS_LSB = `DMSC_REQ_OP_W + `DMSC_RID_W + `DMSC_LA_W;
  localparam PF_PAYLOAD_W = `DMSC_CLASS_W + `DMSC_LA_W;
  localparam CLASS_SLOTS = `DMSC_CLASS_MAX;
  localparam AGE_W = 4;
  localparam integer LAST_AGE_COUNT = `DMSC_PF_AGE - 1;
  localparam [AGE_W-1:0] LAST_AGE = LAST_AGE_COUNT[AGE_W-1:0];

  // PREFETCH PERMISSIONS
  // The throttles are padded to the index width, so an entry's class selects a bit without a
  // range check.
  wire [      HOSTS-1:0] prefetch_allowed = host_enable & prefetch_enable;
  reg  [CLASS_SLOTS-1:0] throttled;

  always @* begin
    throttled = {CLASS_SLOTS{1'b0}};
    throttled[CLASSES-1:0] = class_throttle;
  end

  // Disabled hosts keep their requests queued until they are enabled again.
  wire [HOSTS-1:0] host_taken[0:SLICES-1];
  wire [HOSTS-1:0] slice_holds[0:SLICES-1];
  wire [HOSTS-1:0] pf_taken[0:SLICES-1];

  genvar slice;
  genvar host;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [    HOSTS-1:0] request;
      wire [    HOSTS-1:0] grant;
      wire [   HOST_W-1:0] grant_index;
      wire                 grant_valid;
      wire [PAYLOAD_W-1:0] payload_select     [0:HOSTS];
      reg                  head_valid_reg;
      reg  [   HOST_W-1:0] head_host_reg;
      reg  [PAYLOAD_W-1:0] head_payload_reg;
      reg                  second_valid_reg;
      reg  [   HOST_W-1:0] second_host_reg;
      reg  [PAYLOAD_W-1:0] second_payload_reg;

      // REQUESTERS
      for (host = 0; host < HOSTS; host = host + 1) begin : g_request
        assign request[host] = s_req_valid[host*SLICES+slice] & host_enable[host];
      end

      // ARBITRATION
      // A load needs only a free second entry, which is a register. The second entry covers
      // the cycle after the slice takes the head, so the queue refills without a bubble.
      wire queue_ready = ~second_valid_reg;
      wire load = grant_valid & queue_ready;
      wire pop = head_valid_reg & m_req_ready[slice];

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
        localparam OFFER = host * SLICES + slice;
        assign payload_select[host+1] = payload_select[host] | ({PAYLOAD_W{grant[host]}} & {
            s_req_class[OFFER*`DMSC_CLASS_W+:`DMSC_CLASS_W],
            s_req_la[OFFER*`DMSC_LA_W+:`DMSC_LA_W],
            s_req_rid[OFFER*`DMSC_RID_W+:`DMSC_RID_W],
            s_req_op[OFFER*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W]
        });
      end

      // SLICE QUEUE
      // A load goes to the head when the head is free or leaving with no second entry behind
      // it, and to the second entry otherwise.
      wire head_from_second = pop & second_valid_reg;
      wire head_from_load = load & (~head_valid_reg | (pop & ~second_valid_reg));
      wire second_from_load = load & ~head_from_load;

      always @(posedge clk) begin
        if (rst) begin
          head_valid_reg   <= 1'b0;
          second_valid_reg <= 1'b0;
        end else begin
          head_valid_reg   <= (head_valid_reg & ~pop) | head_from_second | head_from_load;
          second_valid_reg <= (second_valid_reg & ~pop) | second_from_load;
        end
      end

      always @(posedge clk) begin
        if (head_from_second) begin
          head_host_reg    <= second_host_reg;
          head_payload_reg <= second_payload_reg;
        end else if (head_from_load) begin
          head_host_reg    <= grant_index;
          head_payload_reg <= payload_select[HOSTS];
        end
      end

      always @(posedge clk) begin
        if (second_from_load) begin
          second_host_reg    <= grant_index;
          second_payload_reg <= payload_select[HOSTS];
        end
      end

      // PREFETCH ARBITRATION
      wire [HOSTS-1:0] pf_request;
      wire [HOSTS-1:0] pf_grant;
      wire [HOST_W-1:0] pf_grant_index;
      wire pf_grant_valid;
      wire [PF_PAYLOAD_W-1:0] pf_select[0:HOSTS];
      reg pf_valid_reg;
      reg [HOST_W-1:0] pf_host_reg;
      reg [HOSTS-1:0] pf_host_onehot_reg;
      reg [`DMSC_LA_W-1:0] pf_la_reg;
      reg [`DMSC_CLASS_W-1:0] pf_class_reg;
      reg [AGE_W-1:0] pf_age_reg;

      for (host = 0; host < HOSTS; host = host + 1) begin : g_pf_request
        assign pf_request[host] = s_pf_valid[host*SLICES+slice];
      end

      // PREFETCH REGISTER
      // The entry is held back from the slice in a cycle in which it drops for its host or
      // class, and demand always goes first. The register refills in the cycle it empties.
      // The host's permission is read through a one-hot copy of the host, which spares the
      // request valid a select over every host.
      wire pf_host_allowed = |(pf_host_onehot_reg & prefetch_allowed);
      wire pf_stop = pf_valid_reg & (~pf_host_allowed | throttled[pf_class_reg]);
      wire pf_offer = pf_valid_reg & ~pf_stop;
      wire pf_take = pf_offer & ~head_valid_reg & m_req_ready[slice];
      wire pf_aged = pf_offer & ~pf_take & (pf_age_reg == LAST_AGE);
      wire pf_load = pf_grant_valid & (~pf_valid_reg | pf_take | pf_stop | pf_aged);

      dmsc_rr_arbiter #(
          .N(HOSTS)
      ) u_pf_arbiter (
          .clk        (clk),
          .rst        (rst),
          .request    (pf_request),
          .advance    (pf_load),
          .grant      (pf_grant),
          .grant_index(pf_grant_index),
          .grant_valid(pf_grant_valid)
      );

      assign pf_taken[slice] = pf_load ? pf_grant : {HOSTS{1'b0}};
      assign pf_drop[slice] = pf_stop | pf_aged;

      assign pf_select[0] = {PF_PAYLOAD_W{1'b0}};
      for (host = 0; host < HOSTS; host = host + 1) begin : g_pf_select
        wire [PF_PAYLOAD_W-1:0] offer = {
          s_pf_class[host*`DMSC_CLASS_W+:`DMSC_CLASS_W], s_pf_la[host*`DMSC_LA_W+:`DMSC_LA_W]
        };
        assign pf_select[host+1] = pf_select[host] | ({PF_PAYLOAD_W{pf_grant[host]}} & offer);
      end

      always @(posedge clk) begin
        if (rst) begin
          pf_valid_reg <= 1'b0;
        end else begin
          pf_valid_reg <= pf_load | (pf_valid_reg & ~pf_take & ~pf_stop & ~pf_aged);
        end
      end

      always @(posedge clk) begin
        if (pf_load) begin
          pf_host_reg <= pf_grant_index;
          pf_host_onehot_reg <= pf_grant;
          {pf_class_reg, pf_la_reg} <= pf_select[HOSTS];
        end
      end

      always @(posedge clk) begin
        if (rst || pf_load) begin
          pf_age_reg <= {AGE_W{1'b0}};
        end else if (pf_valid_reg) begin
          pf_age_reg <= pf_age_reg + 1'b1;
        end
      end

      // SLICE INPUT
      // The demand head's valid, a register, steers the select, so demand takes no extra cycle.
      wire [HOST_W-1:0] request_host = head_valid_reg ? head_host_reg : pf_host_reg;

      assign m_req_valid[slice] = head_valid_reg | pf_offer;

      // The slice's tracker budget and allocation read this bit, not a decode of m_req_op,
      // because every op bit drives the op register of each tracker entry.
      assign m_req_prefetch[slice] = ~head_valid_reg |
          (head_payload_reg[0+:`DMSC_REQ_OP_W] == `DMSC_REQ_PREFETCH);

      // A removal waits until neither entry holds a request of its host.
      for (host = 0; host < HOSTS; host = host + 1) begin : g_held
        localparam [HOST_W-1:0] HOST_ID = host;
        assign slice_holds[slice][host] = (head_valid_reg & (head_host_reg == HOST_ID)) |
            (second_valid_reg & (second_host_reg == HOST_ID));
      end

      if (HOST_W < `DMSC_HOST_ID_W) begin : g_host_pad
        assign m_req_host[slice*`DMSC_HOST_ID_W+:`DMSC_HOST_ID_W] = {
          {(`DMSC_HOST_ID_W - HOST_W) {1'b0}}, request_host
        };
      end else begin : g_host_full
        assign m_req_host[slice*`DMSC_HOST_ID_W+:`DMSC_HOST_ID_W] = request_host;
      end
      assign m_req_op[slice*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W] = head_valid_reg ?
          head_payload_reg[0+:`DMSC_REQ_OP_W] : `DMSC_REQ_PREFETCH;
      assign m_req_rid[slice*`DMSC_RID_W+:`DMSC_RID_W] = head_valid_reg ?
          head_payload_reg[`DMSC_REQ_OP_W+:`DMSC_RID_W] : {`DMSC_RID_W{1'b0}};
      assign m_req_la[slice*`DMSC_LA_W+:`DMSC_LA_W] = head_valid_reg ?
          head_payload_reg[`DMSC_REQ_OP_W+`DMSC_RID_W+:`DMSC_LA_W] : pf_la_reg;
      assign m_req_class[slice*`DMSC_CLASS_W+:`DMSC_CLASS_W] = head_valid_reg ?
          head_payload_reg[CLASS_LSB+:`DMSC_CLASS_W] : pf_class_reg;
    end

    // HOST READY AND HOSTS HELD
    for (host = 0; host < HOSTS; host = host + 1) begin : g_host
      wire [SLICES-1:0] held;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice_bit
        assign s_req_ready[host*SLICES+slice] = host_taken[slice][host];
        assign s_pf_ready[host*SLICES+slice] = pf_taken[slice][host];
        assign held[slice] = slice_holds[slice][host];
      end
      assign host_held[host] = |held;
    end
  endgenerate

endmodule
