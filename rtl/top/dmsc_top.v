// Memory-side cache and home agent: host ports, slices, memory ports and registers.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_top #(
    parameter HOSTS = `DMSC_CFG_HOSTS,
    parameter POINTERS = `DMSC_CFG_POINTERS,
    parameter SLICES = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS = `DMSC_CFG_TRACKERS,
    parameter EVICT_TRACKERS = `DMSC_CFG_EVICT_TRACKERS,
    parameter MAINT_TRACKERS = `DMSC_CFG_MAINT_TRACKERS,
    parameter MEM_PORTS = `DMSC_CFG_MEM_PORTS,
    parameter TAG_BANKS = `DMSC_CFG_TAG_BANKS,
    parameter VICTIM_LINES = `DMSC_CFG_VICTIM_LINES,
    parameter WRITE_TABLE = `DMSC_CFG_WRITE_TABLE,
    parameter FAILED_TABLE = `DMSC_CFG_FAILED_TABLE,
    parameter AXI_READS = `DMSC_CFG_AXI_READS,
    parameter AXI_WRITES = `DMSC_CFG_AXI_WRITES,
    parameter REQ_CREDITS = `DMSC_CFG_REQ_CREDITS,
    parameter RSP_CREDITS = `DMSC_CFG_RSP_CREDITS,
    parameter DAT_CREDITS = `DMSC_CFG_DAT_CREDITS,
    parameter EGRESS_CREDIT_MAX = `DMSC_CFG_EGRESS_CREDIT_MAX,
    parameter SNOOP_TABLE = `DMSC_CFG_SNOOP_TABLE,
    parameter CLASSES = `DMSC_CFG_CLASSES,
    parameter PREFETCH_STREAMS = `DMSC_CFG_PREFETCH_STREAMS,
    parameter PREFETCH_TRACKERS = `DMSC_CFG_PREFETCH_TRACKERS
) (
    input clk,
    input rst,

    // HOST INGRESS
    input  [             HOSTS-1:0] s_req_valid,
    input  [ HOSTS*`DMSC_REQ_W-1:0] s_req_msg,
    output [             HOSTS-1:0] s_req_credit,
    input  [             HOSTS-1:0] s_rsp_valid,
    input  [HOSTS*`DMSC_RSPI_W-1:0] s_rsp_msg,
    output [             HOSTS-1:0] s_rsp_credit,
    input  [             HOSTS-1:0] s_dat_valid,
    input  [HOSTS*`DMSC_DATI_W-1:0] s_dat_msg,
    output [             HOSTS-1:0] s_dat_credit,

    // HOST EGRESS
    output [             HOSTS-1:0] m_snp_valid,
    output [ HOSTS*`DMSC_SNP_W-1:0] m_snp_msg,
    input  [             HOSTS-1:0] m_snp_credit,
    output [             HOSTS-1:0] m_rsp_valid,
    output [HOSTS*`DMSC_RSPO_W-1:0] m_rsp_msg,
    input  [             HOSTS-1:0] m_rsp_credit,
    output [             HOSTS-1:0] m_dat_valid,
    output [HOSTS*`DMSC_DATO_W-1:0] m_dat_msg,
    input  [             HOSTS-1:0] m_dat_credit,

    // AXI WRITE ADDRESS
    output [               MEM_PORTS-1:0] m_axi_awvalid,
    input  [               MEM_PORTS-1:0] m_axi_awready,
    output [MEM_PORTS*`DMSC_AXI_ID_W-1:0] m_axi_awid,
    output [  MEM_PORTS*`DMSC_ADDR_W-1:0] m_axi_awaddr,
    output [             MEM_PORTS*8-1:0] m_axi_awlen,
    output [             MEM_PORTS*3-1:0] m_axi_awsize,
    output [             MEM_PORTS*2-1:0] m_axi_awburst,

    // AXI WRITE DATA
    output [                 MEM_PORTS-1:0] m_axi_wvalid,
    input  [                 MEM_PORTS-1:0] m_axi_wready,
    output [MEM_PORTS*`DMSC_AXI_DATA_W-1:0] m_axi_wdata,
    output [MEM_PORTS*`DMSC_AXI_STRB_W-1:0] m_axi_wstrb,
    output [                 MEM_PORTS-1:0] m_axi_wlast,
    output [MEM_PORTS*`DMSC_AXI_USER_W-1:0] m_axi_wuser,

    // AXI WRITE RESPONSE
    input  [               MEM_PORTS-1:0] m_axi_bvalid,
    output [               MEM_PORTS-1:0] m_axi_bready,
    input  [MEM_PORTS*`DMSC_AXI_ID_W-1:0] m_axi_bid,
    input  [             MEM_PORTS*2-1:0] m_axi_bresp,

    // AXI READ ADDRESS
    output [               MEM_PORTS-1:0] m_axi_arvalid,
    input  [               MEM_PORTS-1:0] m_axi_arready,
    output [MEM_PORTS*`DMSC_AXI_ID_W-1:0] m_axi_arid,
    output [  MEM_PORTS*`DMSC_ADDR_W-1:0] m_axi_araddr,
    output [             MEM_PORTS*8-1:0] m_axi_arlen,
    output [             MEM_PORTS*3-1:0] m_axi_arsize,
    output [             MEM_PORTS*2-1:0] m_axi_arburst,

    // AXI READ DATA
    input  [                 MEM_PORTS-1:0] m_axi_rvalid,
    output [                 MEM_PORTS-1:0] m_axi_rready,
    input  [  MEM_PORTS*`DMSC_AXI_ID_W-1:0] m_axi_rid,
    input  [MEM_PORTS*`DMSC_AXI_DATA_W-1:0] m_axi_rdata,
    input  [               MEM_PORTS*2-1:0] m_axi_rresp,
    input  [                 MEM_PORTS-1:0] m_axi_rlast,
    input  [MEM_PORTS*`DMSC_AXI_USER_W-1:0] m_axi_ruser,

    // APB
    input                         s_apb_psel,
    input                         s_apb_penable,
    input                         s_apb_pwrite,
    input  [`DMSC_APB_ADDR_W-1:0] s_apb_paddr,
    input  [`DMSC_APB_DATA_W-1:0] s_apb_pwdata,
    input  [                 3:0] s_apb_pstrb,
    input  [                 2:0] s_apb_pprot,
    output                        s_apb_pready,
    output [`DMSC_APB_DATA_W-1:0] s_apb_prdata,
    output                        s_apb_pslverr,

    output irq
);

  // MESSAGE WIDTHS BETWEEN PORTS AND SLICES
  localparam ACK_W = `DMSC_HOST_ID_W + `DMSC_TRACKER_ID_W;
  localparam SNPRSP_W = `DMSC_HOST_ID_W + `DMSC_TRACKER_ID_W + 3;
  localparam WDAT_W = `DMSC_HOST_ID_W + `DMSC_TRACKER_ID_W + 2 + `DMSC_BEAT_WORDS +
      `DMSC_BEAT_MASK_W + `DMSC_BEAT_W;
  localparam LINE_W = `DMSC_RID_W + `DMSC_HOME_ID_W + `DMSC_STATE_W + `DMSC_LINE_WORDS +
      `DMSC_LINE_W;

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam EVENT_COUNT_W = HOST_W + 1;
  localparam CHANNELS = `DMSC_ERROR_CHANNELS;  // error reports per slice
  localparam SLICE_ERRORS = SLICES * CHANNELS;

  // SLICE STATUS AND CONFIGURATION
  wire [                     SLICES-1:0] slice_init_done;
  wire                                   init_done = &slice_init_done;
  wire [                      HOSTS-1:0] host_enable;
  wire [                      HOSTS-1:0] host_enable_next;

  // ROUTER SIDE OF THE HOST PORTS
  wire [               HOSTS*SLICES-1:0] route_valid;
  wire [               HOSTS*SLICES-1:0] route_ready;
  wire [HOSTS*SLICES*`DMSC_REQ_OP_W-1:0] route_op;
  wire [   HOSTS*SLICES*`DMSC_RID_W-1:0] route_rid;
  wire [    HOSTS*SLICES*`DMSC_LA_W-1:0] route_la;
  wire [ HOSTS*SLICES*`DMSC_CLASS_W-1:0] route_class;

  // ROUTER TO SLICES
  wire [                     SLICES-1:0] slice_req_valid;
  wire [                     SLICES-1:0] slice_req_ready;
  wire [     SLICES*`DMSC_HOST_ID_W-1:0] slice_req_host;
  wire [      SLICES*`DMSC_REQ_OP_W-1:0] slice_req_op;
  wire [                     SLICES-1:0] slice_req_prefetch;
  wire [         SLICES*`DMSC_RID_W-1:0] slice_req_rid;
  wire [          SLICES*`DMSC_LA_W-1:0] slice_req_la;
  wire [       SLICES*`DMSC_CLASS_W-1:0] slice_req_class;

  // HOST PORTS TO SLICES
  wire [                      HOSTS-1:0] ack_valid;
  wire [                      HOSTS-1:0] ack_ready;
  wire [     HOSTS*`DMSC_SLICE_ID_W-1:0] ack_slice;
  wire [                HOSTS*ACK_W-1:0] ack_payload;
  wire [                     SLICES-1:0] slice_ack_valid;
  wire [               SLICES*ACK_W-1:0] slice_ack_payload;

  wire [                      HOSTS-1:0] snprsp_valid;
  wire [                      HOSTS-1:0] snprsp_ready;
  wire [     HOSTS*`DMSC_SLICE_ID_W-1:0] snprsp_slice;
  wire [             HOSTS*SNPRSP_W-1:0] snprsp_payload;
  wire [                     SLICES-1:0] slice_snprsp_valid;
  wire [            SLICES*SNPRSP_W-1:0] slice_snprsp_payload;

  wire [                      HOSTS-1:0] wdat_valid;
  wire [                      HOSTS-1:0] wdat_ready;
  wire [     HOSTS*`DMSC_SLICE_ID_W-1:0] wdat_slice;
  wire [               HOSTS*WDAT_W-1:0] wdat_payload;
  wire [                     SLICES-1:0] slice_wdat_valid;
  wire [                     SLICES-1:0] slice_wdat_ready;
  wire [              SLICES*WDAT_W-1:0] slice_wdat_payload;

  // SLICES TO HOST PORTS
  wire [               SLICES*HOSTS-1:0] snoop_offer_valid;
  wire [               SLICES*HOSTS-1:0] snoop_offer_ready;
  wire [         SLICES*`DMSC_SNP_W-1:0] snoop_offer_msg;
  wire [                      HOSTS-1:0] snoop_valid;
  wire [                      HOSTS-1:0] snoop_ready;
  wire [          HOSTS*`DMSC_SNP_W-1:0] snoop_msg;

  wire [                     SLICES-1:0] comp_offer_valid;
  wire [                     SLICES-1:0] comp_offer_ready;
  wire [     SLICES*`DMSC_HOST_ID_W-1:0] comp_offer_host;
  wire [        SLICES*`DMSC_RSPO_W-1:0] comp_offer_msg;
  wire [                      HOSTS-1:0] comp_valid;
  wire [                      HOSTS-1:0] comp_ready;
  wire [         HOSTS*`DMSC_RSPO_W-1:0] comp_msg;

  wire [                     SLICES-1:0] line_offer_valid;
  wire [                     SLICES-1:0] line_offer_ready;
  wire [     SLICES*`DMSC_HOST_ID_W-1:0] line_offer_host;
  wire [              SLICES*LINE_W-1:0] line_offer_payload;
  wire [                      HOSTS-1:0] line_valid;
  wire [                      HOSTS-1:0] line_space;
  wire [                      HOSTS-1:0] line_ready;
  wire [               HOSTS*LINE_W-1:0] line_payload;

  // SLICES TO MEMORY
  wire [                     SLICES-1:0] mrd_valid;
  wire [                     SLICES-1:0] mrd_ready;
  wire [          SLICES*`DMSC_LA_W-1:0] mrd_la;
  wire [     SLICES*`DMSC_MEM_TAG_W-1:0] mrd_tag;
  wire [                     SLICES-1:0] mrd_prefetch;
  wire [                     SLICES-1:0] mrd_ret_valid;
  wire [                     SLICES-1:0] mrd_ret_ready;
  wire [     SLICES*`DMSC_MEM_TAG_W-1:0] mrd_ret_tag;
  wire [        SLICES*`DMSC_LINE_W-1:0] mrd_ret_data;
  wire [    SLICES*`DMSC_LINE_WORDS-1:0] mrd_ret_poison;
  wire [                     SLICES-1:0] mrd_ret_error;

  wire [                     SLICES-1:0] mwr_valid;
  wire [                     SLICES-1:0] mwr_ready;
  wire [          SLICES*`DMSC_LA_W-1:0] mwr_la;
  wire [     SLICES*`DMSC_MEM_TAG_W-1:0] mwr_tag;
  wire [        SLICES*`DMSC_LINE_W-1:0] mwr_data;
  wire [   SLICES*`DMSC_LINE_MASK_W-1:0] mwr_strb;
  wire [    SLICES*`DMSC_LINE_WORDS-1:0] mwr_poison;
  wire [                     SLICES-1:0] mwr_resp_valid;
  wire [     SLICES*`DMSC_MEM_TAG_W-1:0] mwr_resp_tag;
  wire [                     SLICES-1:0] mwr_resp_error;

  // CROSSBARS TO MEMORY PORTS
  wire [                  MEM_PORTS-1:0] port_rd_valid;
  wire [                  MEM_PORTS-1:0] port_rd_ready;
  wire [ MEM_PORTS*`DMSC_SLICE_ID_W-1:0] port_rd_slice;
  wire [  MEM_PORTS*`DMSC_MEM_TAG_W-1:0] port_rd_tag;
  wire [       MEM_PORTS*`DMSC_LA_W-1:0] port_rd_la;
  wire [                  MEM_PORTS-1:0] port_rd_prefetch;
  wire [                  MEM_PORTS-1:0] port_ret_valid;
  wire [                  MEM_PORTS-1:0] port_ret_ready;
  wire [ MEM_PORTS*`DMSC_SLICE_ID_W-1:0] port_ret_slice;
  wire [  MEM_PORTS*`DMSC_MEM_TAG_W-1:0] port_ret_tag;
  wire [     MEM_PORTS*`DMSC_LINE_W-1:0] port_ret_data;
  wire [ MEM_PORTS*`DMSC_LINE_WORDS-1:0] port_ret_poison;
  wire [                  MEM_PORTS-1:0] port_ret_error;

  wire [                  MEM_PORTS-1:0] port_wr_valid;
  wire [                  MEM_PORTS-1:0] port_wr_ready;
  wire [ MEM_PORTS*`DMSC_SLICE_ID_W-1:0] port_wr_slice;
  wire [  MEM_PORTS*`DMSC_MEM_TAG_W-1:0] port_wr_tag;
  wire [       MEM_PORTS*`DMSC_LA_W-1:0] port_wr_la;
  wire [     MEM_PORTS*`DMSC_LINE_W-1:0] port_wr_data;
  wire [MEM_PORTS*`DMSC_LINE_MASK_W-1:0] port_wr_strb;
  wire [ MEM_PORTS*`DMSC_LINE_WORDS-1:0] port_wr_poison;
  wire [                  MEM_PORTS-1:0] port_resp_valid;
  wire [                  MEM_PORTS-1:0] port_resp_ready;
  wire [ MEM_PORTS*`DMSC_SLICE_ID_W-1:0] port_resp_slice;
  wire [  MEM_PORTS*`DMSC_MEM_TAG_W-1:0] port_resp_tag;
  wire [                  MEM_PORTS-1:0] port_resp_error;

  // CLASSES AND BANDWIDTH REGULATION
  wire [        HOSTS*`DMSC_CLASS_W-1:0] host_class;
  wire [         CLASSES*CACHE_WAYS-1:0] class_way_mask;
  wire [                    CLASSES-1:0] bw_enable;
  wire [    CLASSES*`DMSC_BW_RATE_W-1:0] bw_rate;
  wire [   CLASSES*`DMSC_BW_BURST_W-1:0] bw_burst;
  wire [                    CLASSES-1:0] class_throttle;
  wire [                 CLASSES*48-1:0] class_lines;
  wire                                   class_counter_clear;
  wire [                     SLICES-1:0] charge_valid;
  wire [       SLICES*`DMSC_CLASS_W-1:0] charge_class;
  wire [SLICES*`DMSC_CHARGE_LINES_W-1:0] charge_lines;
  reg  [                      HOSTS-1:0] host_throttle_reg;

  // PREFETCH SETTINGS, OFFERS AND EVENTS
  wire [                      HOSTS-1:0] prefetch_enable;
  wire [          `DMSC_PF_REGION_W-1:0] pf_region;
  wire                                   pf_region_write;
  wire [          `DMSC_PF_DEGREE_W-1:0] pf_degree;
  wire [        `DMSC_PF_DISTANCE_W-1:0] pf_distance;
  wire [               HOSTS*SLICES-1:0] pf_offer_valid;
  wire [               HOSTS*SLICES-1:0] pf_offer_ready;
  wire [           HOSTS*`DMSC_LA_W-1:0] pf_offer_la;
  wire [        HOSTS*`DMSC_CLASS_W-1:0] pf_offer_class;
  wire [                      HOSTS-1:0] pf_issued;
  wire [      HOSTS*`DMSC_PF_DROP_W-1:0] pf_drop_port;
  wire [                     SLICES-1:0] pf_drop_router;
  wire [                   SLICES*2-1:0] pf_drop_slice;
  wire [                   SLICES*2-1:0] pf_drop_order;
  wire [                     SLICES-1:0] pf_drop_outcome;
  wire [                   SLICES*2-1:0] pf_filled;
  wire [                     SLICES-1:0] pf_useful;
  wire [                     SLICES-1:0] pf_unused;

  // MAINTENANCE
  wire                                   release_failed;
  wire [                      HOSTS-1:0] maint_fence;
  wire [                      HOSTS-1:0] port_fence;
  wire [                      HOSTS-1:0] port_drained;
  wire [                      HOSTS-1:0] router_holds;
  wire                                   close_valid;
  wire [            `DMSC_HOST_ID_W-1:0] close_host;
  wire [           `DMSC_MAINT_OP_W-1:0] walk_op;
  wire [            `DMSC_HOST_ID_W-1:0] walk_host;
  wire [                 `DMSC_LA_W-1:0] walk_start_la;
  wire [                 `DMSC_LA_W-1:0] walk_end_la;
  wire                                   walk_start;
  wire                                   walk_cache;
  wire [                     SLICES-1:0] walk_done;
  wire                                   drain_start;
  wire [                     SLICES-1:0] drain_done;

  // EVENTS AND ERRORS
  wire [                     SLICES-1:0] event_hit;
  wire [                     SLICES-1:0] event_miss;
  wire [       SLICES*EVENT_COUNT_W-1:0] event_snoop;
  wire [       SLICES*EVENT_COUNT_W-1:0] event_broadcast;
  wire [       SLICES*EVENT_COUNT_W-1:0] event_back_invalidate;
  wire [                     SLICES-1:0] event_evict;
  wire [                     SLICES-1:0] event_poison_read;
  wire [               SLICE_ERRORS-1:0] slice_error_valid;
  wire [             SLICE_ERRORS*4-1:0] slice_error_type;
  wire [    SLICE_ERRORS*`DMSC_LA_W-1:0] slice_error_la;
  wire [             SLICE_ERRORS*8-1:0] slice_error_syndrome;
  wire [            SLICE_ERRORS*16-1:0] slice_error_set;
  wire [             SLICE_ERRORS*4-1:0] slice_error_way;
  wire [                      HOSTS-1:0] host_error_valid;
  wire [                    HOSTS*4-1:0] host_error_cause;
  wire [  HOSTS*`DMSC_HOST_ERRORS_W-1:0] host_error_count;
  wire [           HOSTS*`DMSC_LA_W-1:0] host_error_la;
  wire [                  MEM_PORTS-1:0] port_error_read;
  wire [                  MEM_PORTS-1:0] port_error_write;
  wire [       MEM_PORTS*`DMSC_LA_W-1:0] port_error_la;
  wire [                  MEM_PORTS-1:0] port_error_prefetch;

  // HOST PORTS
  genvar host;
  genvar class_index;
  generate
    for (host = 0; host < HOSTS; host = host + 1) begin : g_host
      localparam [`DMSC_HOST_ID_W-1:0] HOST_ID = host;

      wire [`DMSC_TRACKER_ID_W-1:0] ack_tracker;
      wire [`DMSC_TRACKER_ID_W-1:0] snprsp_tracker;
      wire                          snprsp_shared;
      wire                          snprsp_data;
      wire                          snprsp_removed;
      wire [`DMSC_TRACKER_ID_W-1:0] wdat_tracker;
      wire                          wdat_beat;
      wire                          wdat_kind;
      wire [  `DMSC_BEAT_WORDS-1:0] wdat_poison;
      wire [ `DMSC_BEAT_MASK_W-1:0] wdat_mask;
      wire [      `DMSC_BEAT_W-1:0] wdat_data;
      wire [            LINE_W-1:0] line = line_payload[host*LINE_W+:LINE_W];
      wire [     `DMSC_CLASS_W-1:0] class_of_host = host_class[host*`DMSC_CLASS_W+:`DMSC_CLASS_W];

      // THROTTLE OF THE HOST'S CLASS
      // The class field never holds a value of CLASSES or more, so one class always matches.
      wire [           CLASSES-1:0] class_match;

      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_match
        localparam [`DMSC_CLASS_W-1:0] CLASS_ID = class_index;
        assign class_match[class_index] = (class_of_host == CLASS_ID);
      end

      always @(posedge clk) begin
        if (rst) begin
          host_throttle_reg[host] <= 1'b0;
        end else begin
          host_throttle_reg[host] <= |(class_match & class_throttle);
        end
      end

      dmsc_host_port #(
          .SLICES           (SLICES),
          .REQ_CREDITS      (REQ_CREDITS),
          .RSP_CREDITS      (RSP_CREDITS),
          .DAT_CREDITS      (DAT_CREDITS),
          .EGRESS_CREDIT_MAX(EGRESS_CREDIT_MAX),
          .SNOOP_TABLE      (SNOOP_TABLE),
          .PREFETCH_STREAMS (PREFETCH_STREAMS)
      ) u_host_port (
          .clk             (clk),
          .rst             (rst),
          .init_done       (init_done),
          .fence           (port_fence[host]),
          .host_class      (class_of_host),
          .throttle        (host_throttle_reg[host]),
          .host_enable     (host_enable[host]),
          .prefetch_enable (prefetch_enable[host]),
          .pf_region       (pf_region),
          .pf_region_write (pf_region_write),
          .pf_degree       (pf_degree),
          .pf_distance     (pf_distance),
          .m_pf_valid      (pf_offer_valid[host*SLICES+:SLICES]),
          .m_pf_ready      (pf_offer_ready[host*SLICES+:SLICES]),
          .m_pf_la         (pf_offer_la[host*`DMSC_LA_W+:`DMSC_LA_W]),
          .m_pf_class      (pf_offer_class[host*`DMSC_CLASS_W+:`DMSC_CLASS_W]),
          .pf_issued       (pf_issued[host]),
          .pf_dropped      (pf_drop_port[host*`DMSC_PF_DROP_W+:`DMSC_PF_DROP_W]),
          .s_req_valid     (s_req_valid[host]),
          .s_req_msg       (s_req_msg[host*`DMSC_REQ_W+:`DMSC_REQ_W]),
          .s_req_credit    (s_req_credit[host]),
          .s_rsp_valid     (s_rsp_valid[host]),
          .s_rsp_msg       (s_rsp_msg[host*`DMSC_RSPI_W+:`DMSC_RSPI_W]),
          .s_rsp_credit    (s_rsp_credit[host]),
          .s_dat_valid     (s_dat_valid[host]),
          .s_dat_msg       (s_dat_msg[host*`DMSC_DATI_W+:`DMSC_DATI_W]),
          .s_dat_credit    (s_dat_credit[host]),
          .m_snp_valid     (m_snp_valid[host]),
          .m_snp_msg       (m_snp_msg[host*`DMSC_SNP_W+:`DMSC_SNP_W]),
          .m_snp_credit    (m_snp_credit[host]),
          .m_rsp_valid     (m_rsp_valid[host]),
          .m_rsp_msg       (m_rsp_msg[host*`DMSC_RSPO_W+:`DMSC_RSPO_W]),
          .m_rsp_credit    (m_rsp_credit[host]),
          .m_dat_valid     (m_dat_valid[host]),
          .m_dat_msg       (m_dat_msg[host*`DMSC_DATO_W+:`DMSC_DATO_W]),
          .m_dat_credit    (m_dat_credit[host]),
          .m_route_valid   (route_valid[host*SLICES+:SLICES]),
          .m_route_ready   (route_ready[host*SLICES+:SLICES]),
          .m_route_op      (route_op[host*SLICES*`DMSC_REQ_OP_W+:SLICES*`DMSC_REQ_OP_W]),
          .m_route_rid     (route_rid[host*SLICES*`DMSC_RID_W+:SLICES*`DMSC_RID_W]),
          .m_route_la      (route_la[host*SLICES*`DMSC_LA_W+:SLICES*`DMSC_LA_W]),
          .m_route_class   (route_class[host*SLICES*`DMSC_CLASS_W+:SLICES*`DMSC_CLASS_W]),
          .m_ack_valid     (ack_valid[host]),
          .m_ack_ready     (ack_ready[host]),
          .m_ack_slice     (ack_slice[host*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W]),
          .m_ack_tracker   (ack_tracker),
          .m_snprsp_valid  (snprsp_valid[host]),
          .m_snprsp_ready  (snprsp_ready[host]),
          .m_snprsp_slice  (snprsp_slice[host*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W]),
          .m_snprsp_tracker(snprsp_tracker),
          .m_snprsp_shared (snprsp_shared),
          .m_snprsp_data   (snprsp_data),
          .m_snprsp_removed(snprsp_removed),
          .m_wdat_valid    (wdat_valid[host]),
          .m_wdat_ready    (wdat_ready[host]),
          .m_wdat_slice    (wdat_slice[host*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W]),
          .m_wdat_tracker  (wdat_tracker),
          .m_wdat_beat     (wdat_beat),
          .m_wdat_kind     (wdat_kind),
          .m_wdat_poison   (wdat_poison),
          .m_wdat_mask     (wdat_mask),
          .m_wdat_data     (wdat_data),
          .s_snoop_valid   (snoop_valid[host]),
          .s_snoop_ready   (snoop_ready[host]),
          .s_snoop_msg     (snoop_msg[host*`DMSC_SNP_W+:`DMSC_SNP_W]),
          .s_comp_valid    (comp_valid[host]),
          .s_comp_ready    (comp_ready[host]),
          .s_comp_msg      (comp_msg[host*`DMSC_RSPO_W+:`DMSC_RSPO_W]),
          .s_line_valid    (line_valid[host]),
          .s_line_ready    (line_ready[host]),
          .s_line_rid      (line[0+:`DMSC_RID_W]),
          .s_line_home     (line[`DMSC_RID_W+:`DMSC_HOME_ID_W]),
          .s_line_state    (line[`DMSC_RID_W+`DMSC_HOME_ID_W+:`DMSC_STATE_W]),
          .s_line_poison   (line[LINE_W-`DMSC_LINE_W-`DMSC_LINE_WORDS+:`DMSC_LINE_WORDS]),
          .s_line_data     (line[LINE_W-`DMSC_LINE_W+:`DMSC_LINE_W]),
          .line_space      (line_space[host]),
          .error_valid     (host_error_valid[host]),
          .error_cause     (host_error_cause[host*4+:4]),
          .error_count     (host_error_count[host*`DMSC_HOST_ERRORS_W+:`DMSC_HOST_ERRORS_W]),
          .ingress_drained (port_drained[host]),
          .error_la        (host_error_la[host*`DMSC_LA_W+:`DMSC_LA_W])
      );

      assign ack_payload[host*ACK_W+:ACK_W] = {ack_tracker, HOST_ID};
      assign snprsp_payload[host*SNPRSP_W+:SNPRSP_W] = {
        snprsp_removed, snprsp_data, snprsp_shared, snprsp_tracker, HOST_ID
      };

      // A port is fenced from the removal's start, and stays fenced while its host is off.
      assign port_fence[host] = maint_fence[host] | ~host_enable[host];
      assign wdat_payload[host*WDAT_W+:WDAT_W] = {
        wdat_data, wdat_mask, wdat_poison, wdat_kind, wdat_beat, wdat_tracker, HOST_ID
      };
    end
  endgenerate

  // REQUEST ROUTER
  dmsc_request_router #(
      .HOSTS  (HOSTS),
      .SLICES (SLICES),
      .CLASSES(CLASSES)
  ) u_request_router (
      .clk            (clk),
      .rst            (rst),
      .host_enable    (host_enable),
      .prefetch_enable(prefetch_enable),
      .class_throttle (class_throttle),
      .s_pf_valid     (pf_offer_valid),
      .s_pf_ready     (pf_offer_ready),
      .s_pf_la        (pf_offer_la),
      .s_pf_class     (pf_offer_class),
      .pf_drop        (pf_drop_router),
      .s_req_valid    (route_valid),
      .s_req_ready    (route_ready),
      .s_req_op       (route_op),
      .s_req_rid      (route_rid),
      .s_req_la       (route_la),
      .s_req_class    (route_class),
      .host_held      (router_holds),
      .m_req_valid    (slice_req_valid),
      .m_req_ready    (slice_req_ready),
      .m_req_host     (slice_req_host),
      .m_req_op       (slice_req_op),
      .m_req_prefetch (slice_req_prefetch),
      .m_req_rid      (slice_req_rid),
      .m_req_la       (slice_req_la),
      .m_req_class    (slice_req_class)
  );

  // HOST TO SLICE CROSSBARS
  // Slices always take CompAck and snoop responses, so those outputs never stall.
  dmsc_routed_xbar #(
      .INPUTS    (HOSTS),
      .OUTPUTS   (SLICES),
      .WIDTH     (ACK_W),
      .DEST_W    (`DMSC_SLICE_ID_W),
      .OUTPUT_REG(1)
  ) u_ack_xbar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(ack_valid),
      .s_ready(ack_ready),
      .s_dest (ack_slice),
      .s_data (ack_payload),
      .m_valid(slice_ack_valid),
      .m_ready({SLICES{1'b1}}),
      .m_data (slice_ack_payload)
  );

  dmsc_routed_xbar #(
      .INPUTS    (HOSTS),
      .OUTPUTS   (SLICES),
      .WIDTH     (SNPRSP_W),
      .DEST_W    (`DMSC_SLICE_ID_W),
      .OUTPUT_REG(1)
  ) u_snprsp_xbar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(snprsp_valid),
      .s_ready(snprsp_ready),
      .s_dest (snprsp_slice),
      .s_data (snprsp_payload),
      .m_valid(slice_snprsp_valid),
      .m_ready({SLICES{1'b1}}),
      .m_data (slice_snprsp_payload)
  );

  dmsc_routed_xbar #(
      .INPUTS    (HOSTS),
      .OUTPUTS   (SLICES),
      .WIDTH     (WDAT_W),
      .DEST_W    (`DMSC_SLICE_ID_W),
      .OUTPUT_REG(1)
  ) u_wdat_xbar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wdat_valid),
      .s_ready(wdat_ready),
      .s_dest (wdat_slice),
      .s_data (wdat_payload),
      .m_valid(slice_wdat_valid),
      .m_ready(slice_wdat_ready),
      .m_data (slice_wdat_payload)
  );

  // SLICE TO HOST CROSSBARS
  // These write straight into the host port egress queues. Line data moves a cycle after its
  // handshake, from a register at each slice input, so the line buffer read, the crossbar's
  // arbitration and the host port's beat select fall in different cycles.
  dmsc_channel_xbar #(
      .INPUTS    (SLICES),
      .OUTPUTS   (HOSTS),
      .WIDTH     (`DMSC_SNP_W),
      .OUTPUT_REG(0),
      .INPUT_SLOT(0)
  ) u_snoop_xbar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(snoop_offer_valid),
      .s_ready(snoop_offer_ready),
      .s_data (snoop_offer_msg),
      .m_valid(snoop_valid),
      .m_ready(snoop_ready),
      .m_data (snoop_msg)
  );

  dmsc_routed_xbar #(
      .INPUTS    (SLICES),
      .OUTPUTS   (HOSTS),
      .WIDTH     (`DMSC_RSPO_W),
      .DEST_W    (`DMSC_HOST_ID_W),
      .OUTPUT_REG(0)
  ) u_comp_xbar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(comp_offer_valid),
      .s_ready(comp_offer_ready),
      .s_dest (comp_offer_host),
      .s_data (comp_offer_msg),
      .m_valid(comp_valid),
      .m_ready(comp_ready),
      .m_data (comp_msg)
  );

  dmsc_routed_xbar #(
      .INPUTS    (SLICES),
      .OUTPUTS   (HOSTS),
      .WIDTH     (LINE_W),
      .DEST_W    (`DMSC_HOST_ID_W),
      .OUTPUT_REG(0),
      .DATA_LAG  (1)
  ) u_line_xbar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(line_offer_valid),
      .s_ready(line_offer_ready),
      .s_dest (line_offer_host),
      .s_data (line_offer_payload),
      .m_valid(line_valid),
      .m_ready(line_ready),
      .m_data (line_payload)
  );

  // SLICES
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam [`DMSC_SLICE_ID_W-1:0] SLICE_ID = slice;

      wire [ACK_W-1:0] ack = slice_ack_payload[slice*ACK_W+:ACK_W];
      wire [SNPRSP_W-1:0] snprsp = slice_snprsp_payload[slice*SNPRSP_W+:SNPRSP_W];
      wire [WDAT_W-1:0] wdat = slice_wdat_payload[slice*WDAT_W+:WDAT_W];
      wire snoop_op;
      wire [`DMSC_TRACKER_ID_W-1:0] snoop_tracker;
      wire [`DMSC_LA_W-1:0] snoop_la;
      wire [`DMSC_RSPO_OP_W-1:0] comp_op;
      wire [`DMSC_RID_W-1:0] comp_rid;
      wire [`DMSC_TRACKER_ID_W-1:0] comp_tracker;
      wire [`DMSC_RID_W-1:0] line_rid;
      wire [`DMSC_TRACKER_ID_W-1:0] line_tracker;
      wire [`DMSC_STATE_W-1:0] line_state;
      wire [`DMSC_LINE_WORDS-1:0] line_poison;
      wire [`DMSC_LINE_W-1:0] line_data;
      localparam [`DMSC_SLICE_ID_W-1:0] SLICE_NUMBER = slice;

      dmsc_slice #(
          .HOSTS         (HOSTS),
          .POINTERS      (POINTERS),
          .SLICES        (SLICES),
          .CACHE_WAYS    (CACHE_WAYS),
          .CACHE_SETS    (CACHE_SETS),
          .DIR_WAYS      (DIR_WAYS),
          .DIR_SETS      (DIR_SETS),
          .TRACKERS      (TRACKERS),
          .EVICT_TRACKERS(EVICT_TRACKERS),
          .MAINT_TRACKERS(MAINT_TRACKERS),
          .TAG_BANKS     (TAG_BANKS),
          .VICTIM_LINES  (VICTIM_LINES),
          .WRITE_TABLE   (WRITE_TABLE),
          .FAILED_TABLE  (FAILED_TABLE),
          .CLASSES       (CLASSES)
      ) u_slice (
          .clk                  (clk),
          .rst                  (rst),
          .slice_index          (SLICE_NUMBER),
          .s_req_valid          (slice_req_valid[slice]),
          .s_req_ready          (slice_req_ready[slice]),
          .s_req_host           (slice_req_host[slice*`DMSC_HOST_ID_W+:`DMSC_HOST_ID_W]),
          .s_req_op             (slice_req_op[slice*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W]),
          .s_req_prefetch       (slice_req_prefetch[slice]),
          .s_req_rid            (slice_req_rid[slice*`DMSC_RID_W+:`DMSC_RID_W]),
          .s_req_la             (slice_req_la[slice*`DMSC_LA_W+:`DMSC_LA_W]),
          .s_req_class          (slice_req_class[slice*`DMSC_CLASS_W+:`DMSC_CLASS_W]),
          .class_way_mask       (class_way_mask),
          .charge_valid         (charge_valid[slice]),
          .charge_class         (charge_class[slice*`DMSC_CLASS_W+:`DMSC_CLASS_W]),
          .charge_lines         (charge_lines[slice*`DMSC_CHARGE_LINES_W+:`DMSC_CHARGE_LINES_W]),
          .s_ack_valid          (slice_ack_valid[slice]),
          .s_ack_host           (ack[0+:`DMSC_HOST_ID_W]),
          .s_ack_tracker        (ack[`DMSC_HOST_ID_W+:`DMSC_TRACKER_ID_W]),
          .s_snprsp_valid       (slice_snprsp_valid[slice]),
          .s_snprsp_host        (snprsp[0+:`DMSC_HOST_ID_W]),
          .s_snprsp_tracker     (snprsp[`DMSC_HOST_ID_W+:`DMSC_TRACKER_ID_W]),
          .s_snprsp_shared      (snprsp[SNPRSP_W-3]),
          .s_snprsp_data        (snprsp[SNPRSP_W-2]),
          .s_snprsp_removed     (snprsp[SNPRSP_W-1]),
          .s_dat_valid          (slice_wdat_valid[slice]),
          .s_dat_ready          (slice_wdat_ready[slice]),
          .s_dat_host           (wdat[0+:`DMSC_HOST_ID_W]),
          .s_dat_tracker        (wdat[`DMSC_HOST_ID_W+:`DMSC_TRACKER_ID_W]),
          .s_dat_beat           (wdat[`DMSC_HOST_ID_W+`DMSC_TRACKER_ID_W]),
          .s_dat_kind           (wdat[`DMSC_HOST_ID_W+`DMSC_TRACKER_ID_W+1]),
          .s_dat_poison         (wdat[`DMSC_HOST_ID_W+`DMSC_TRACKER_ID_W+2+:`DMSC_BEAT_WORDS]),
          .s_dat_mask           (wdat[WDAT_W-`DMSC_BEAT_W-`DMSC_BEAT_MASK_W+:`DMSC_BEAT_MASK_W]),
          .s_dat_data           (wdat[WDAT_W-`DMSC_BEAT_W+:`DMSC_BEAT_W]),
          .m_snp_valid          (snoop_offer_valid[slice*HOSTS+:HOSTS]),
          .m_snp_ready          (snoop_offer_ready[slice*HOSTS+:HOSTS]),
          .m_snp_op             (snoop_op),
          .m_snp_tracker        (snoop_tracker),
          .m_snp_la             (snoop_la),
          .m_rsp_valid          (comp_offer_valid[slice]),
          .m_rsp_ready          (comp_offer_ready[slice]),
          .m_rsp_host           (comp_offer_host[slice*`DMSC_HOST_ID_W+:`DMSC_HOST_ID_W]),
          .m_rsp_op             (comp_op),
          .m_rsp_rid            (comp_rid),
          .m_rsp_tracker        (comp_tracker),
          .host_line_space      (line_space),
          .m_dat_valid          (line_offer_valid[slice]),
          .m_dat_ready          (line_offer_ready[slice]),
          .m_dat_host           (line_offer_host[slice*`DMSC_HOST_ID_W+:`DMSC_HOST_ID_W]),
          .m_dat_rid            (line_rid),
          .m_dat_tracker        (line_tracker),
          .m_dat_state          (line_state),
          .m_dat_poison         (line_poison),
          .m_dat_data           (line_data),
          .m_mrd_valid          (mrd_valid[slice]),
          .m_mrd_ready          (mrd_ready[slice]),
          .m_mrd_la             (mrd_la[slice*`DMSC_LA_W+:`DMSC_LA_W]),
          .m_mrd_tag            (mrd_tag[slice*`DMSC_MEM_TAG_W+:`DMSC_MEM_TAG_W]),
          .m_mrd_prefetch       (mrd_prefetch[slice]),
          .s_mrd_valid          (mrd_ret_valid[slice]),
          .s_mrd_ready          (mrd_ret_ready[slice]),
          .s_mrd_tag            (mrd_ret_tag[slice*`DMSC_MEM_TAG_W+:`DMSC_MEM_TAG_W]),
          .s_mrd_data           (mrd_ret_data[slice*`DMSC_LINE_W+:`DMSC_LINE_W]),
          .s_mrd_poison         (mrd_ret_poison[slice*`DMSC_LINE_WORDS+:`DMSC_LINE_WORDS]),
          .s_mrd_error          (mrd_ret_error[slice]),
          .m_mwr_valid          (mwr_valid[slice]),
          .m_mwr_ready          (mwr_ready[slice]),
          .m_mwr_la             (mwr_la[slice*`DMSC_LA_W+:`DMSC_LA_W]),
          .m_mwr_tag            (mwr_tag[slice*`DMSC_MEM_TAG_W+:`DMSC_MEM_TAG_W]),
          .m_mwr_data           (mwr_data[slice*`DMSC_LINE_W+:`DMSC_LINE_W]),
          .m_mwr_strb           (mwr_strb[slice*`DMSC_LINE_MASK_W+:`DMSC_LINE_MASK_W]),
          .m_mwr_poison         (mwr_poison[slice*`DMSC_LINE_WORDS+:`DMSC_LINE_WORDS]),
          .s_mwr_valid          (mwr_resp_valid[slice]),
          .s_mwr_tag            (mwr_resp_tag[slice*`DMSC_MEM_TAG_W+:`DMSC_MEM_TAG_W]),
          .s_mwr_error          (mwr_resp_error[slice]),
          .host_enable_next     (host_enable_next),
          .init_done            (slice_init_done[slice]),
          .release_failed       (release_failed),
          .maint_op             (walk_op),
          .maint_host           (walk_host),
          .maint_start_la       (walk_start_la),
          .maint_end_la         (walk_end_la),
          .walk_start           (walk_start),
          .walk_cache           (walk_cache),
          .walk_done            (walk_done[slice]),
          .drain_start          (drain_start),
          .drain_done           (drain_done[slice]),
          .close_valid          (close_valid),
          .close_host           (close_host),
          .event_hit            (event_hit[slice]),
          .event_miss           (event_miss[slice]),
          .event_snoop          (event_snoop[slice*EVENT_COUNT_W+:EVENT_COUNT_W]),
          .event_broadcast      (event_broadcast[slice*EVENT_COUNT_W+:EVENT_COUNT_W]),
          .event_back_invalidate(event_back_invalidate[slice*EVENT_COUNT_W+:EVENT_COUNT_W]),
          .event_evict          (event_evict[slice]),
          .event_poison_read    (event_poison_read[slice]),
          .pf_drop_slice        (pf_drop_slice[slice*2+:2]),
          .pf_drop_order        (pf_drop_order[slice*2+:2]),
          .pf_filled            (pf_filled[slice*2+:2]),
          .pf_drop_outcome      (pf_drop_outcome[slice]),
          .pf_useful            (pf_useful[slice]),
          .pf_unused            (pf_unused[slice]),
          .error_valid          (slice_error_valid[slice*CHANNELS+:CHANNELS]),
          .error_type           (slice_error_type[slice*CHANNELS*4+:CHANNELS*4]),
          .error_la             (slice_error_la[slice*CHANNELS*42+:CHANNELS*42]),
          .error_syndrome       (slice_error_syndrome[slice*CHANNELS*8+:CHANNELS*8]),
          .error_set            (slice_error_set[slice*CHANNELS*16+:CHANNELS*16]),
          .error_way            (slice_error_way[slice*CHANNELS*4+:CHANNELS*4])
      );

      // Each slice fills in its own index as the slice field of the home ID.
      assign snoop_offer_msg[slice*`DMSC_SNP_W+:`DMSC_SNP_W] = {
        snoop_la, SLICE_ID, snoop_tracker, snoop_op
      };
      assign comp_offer_msg[slice*`DMSC_RSPO_W+:`DMSC_RSPO_W] = {
        SLICE_ID, comp_tracker, comp_rid, comp_op
      };
      assign line_offer_payload[slice*LINE_W+:LINE_W] = {
        line_data, line_poison, line_state, SLICE_ID, line_tracker, line_rid
      };
    end
  endgenerate

  // MEMORY CROSSBARS
  dmsc_mem_xbar_read #(
      .SLICES   (SLICES),
      .MEM_PORTS(MEM_PORTS)
  ) u_mem_xbar_read (
      .clk                (clk),
      .rst                (rst),
      .s_slice_rd_valid   (mrd_valid),
      .s_slice_rd_ready   (mrd_ready),
      .s_slice_rd_la      (mrd_la),
      .s_slice_rd_tag     (mrd_tag),
      .s_slice_rd_prefetch(mrd_prefetch),
      .m_port_rd_valid    (port_rd_valid),
      .m_port_rd_ready    (port_rd_ready),
      .m_port_rd_slice    (port_rd_slice),
      .m_port_rd_tag      (port_rd_tag),
      .m_port_rd_la       (port_rd_la),
      .m_port_rd_prefetch (port_rd_prefetch),
      .s_port_ret_valid   (port_ret_valid),
      .s_port_ret_ready   (port_ret_ready),
      .s_port_ret_slice   (port_ret_slice),
      .s_port_ret_tag     (port_ret_tag),
      .s_port_ret_data    (port_ret_data),
      .s_port_ret_poison  (port_ret_poison),
      .s_port_ret_error   (port_ret_error),
      .m_slice_ret_valid  (mrd_ret_valid),
      .m_slice_ret_ready  (mrd_ret_ready),
      .m_slice_ret_tag    (mrd_ret_tag),
      .m_slice_ret_data   (mrd_ret_data),
      .m_slice_ret_poison (mrd_ret_poison),
      .m_slice_ret_error  (mrd_ret_error)
  );

  dmsc_mem_xbar_write #(
      .SLICES   (SLICES),
      .MEM_PORTS(MEM_PORTS)
  ) u_mem_xbar_write (
      .clk               (clk),
      .rst               (rst),
      .s_slice_wr_valid  (mwr_valid),
      .s_slice_wr_ready  (mwr_ready),
      .s_slice_wr_la     (mwr_la),
      .s_slice_wr_tag    (mwr_tag),
      .s_slice_wr_data   (mwr_data),
      .s_slice_wr_strb   (mwr_strb),
      .s_slice_wr_poison (mwr_poison),
      .m_port_wr_valid   (port_wr_valid),
      .m_port_wr_ready   (port_wr_ready),
      .m_port_wr_slice   (port_wr_slice),
      .m_port_wr_tag     (port_wr_tag),
      .m_port_wr_la      (port_wr_la),
      .m_port_wr_data    (port_wr_data),
      .m_port_wr_strb    (port_wr_strb),
      .m_port_wr_poison  (port_wr_poison),
      .s_port_resp_valid (port_resp_valid),
      .s_port_resp_ready (port_resp_ready),
      .s_port_resp_slice (port_resp_slice),
      .s_port_resp_tag   (port_resp_tag),
      .s_port_resp_error (port_resp_error),
      .m_slice_resp_valid(mwr_resp_valid),
      .m_slice_resp_tag  (mwr_resp_tag),
      .m_slice_resp_error(mwr_resp_error)
  );

  // MEMORY PORTS
  genvar port;
  generate
    for (port = 0; port < MEM_PORTS; port = port + 1) begin : g_port
      dmsc_axi_master #(
          .SLICES    (SLICES),
          .AXI_READS (AXI_READS),
          .AXI_WRITES(AXI_WRITES)
      ) u_axi_master (
          .clk           (clk),
          .rst           (rst),
          .s_rd_valid    (port_rd_valid[port]),
          .s_rd_ready    (port_rd_ready[port]),
          .s_rd_slice    (port_rd_slice[port*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W]),
          .s_rd_tag      (port_rd_tag[port*`DMSC_MEM_TAG_W+:`DMSC_MEM_TAG_W]),
          .s_rd_la       (port_rd_la[port*`DMSC_LA_W+:`DMSC_LA_W]),
          .s_rd_prefetch (port_rd_prefetch[port]),
          .m_rd_valid    (port_ret_valid[port]),
          .m_rd_ready    (port_ret_ready[port]),
          .m_rd_slice    (port_ret_slice[port*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W]),
          .m_rd_tag      (port_ret_tag[port*`DMSC_MEM_TAG_W+:`DMSC_MEM_TAG_W]),
          .m_rd_data     (port_ret_data[port*`DMSC_LINE_W+:`DMSC_LINE_W]),
          .m_rd_poison   (port_ret_poison[port*`DMSC_LINE_WORDS+:`DMSC_LINE_WORDS]),
          .m_rd_error    (port_ret_error[port]),
          .s_wr_valid    (port_wr_valid[port]),
          .s_wr_ready    (port_wr_ready[port]),
          .s_wr_slice    (port_wr_slice[port*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W]),
          .s_wr_tag      (port_wr_tag[port*`DMSC_MEM_TAG_W+:`DMSC_MEM_TAG_W]),
          .s_wr_la       (port_wr_la[port*`DMSC_LA_W+:`DMSC_LA_W]),
          .s_wr_data     (port_wr_data[port*`DMSC_LINE_W+:`DMSC_LINE_W]),
          .s_wr_strb     (port_wr_strb[port*`DMSC_LINE_MASK_W+:`DMSC_LINE_MASK_W]),
          .s_wr_poison   (port_wr_poison[port*`DMSC_LINE_WORDS+:`DMSC_LINE_WORDS]),
          .m_wresp_valid (port_resp_valid[port]),
          .m_wresp_ready (port_resp_ready[port]),
          .m_wresp_slice (port_resp_slice[port*`DMSC_SLICE_ID_W+:`DMSC_SLICE_ID_W]),
          .m_wresp_tag   (port_resp_tag[port*`DMSC_MEM_TAG_W+:`DMSC_MEM_TAG_W]),
          .m_wresp_error (port_resp_error[port]),
          .m_axi_awvalid (m_axi_awvalid[port]),
          .m_axi_awready (m_axi_awready[port]),
          .m_axi_awid    (m_axi_awid[port*`DMSC_AXI_ID_W+:`DMSC_AXI_ID_W]),
          .m_axi_awaddr  (m_axi_awaddr[port*`DMSC_ADDR_W+:`DMSC_ADDR_W]),
          .m_axi_awlen   (m_axi_awlen[port*8+:8]),
          .m_axi_awsize  (m_axi_awsize[port*3+:3]),
          .m_axi_awburst (m_axi_awburst[port*2+:2]),
          .m_axi_wvalid  (m_axi_wvalid[port]),
          .m_axi_wready  (m_axi_wready[port]),
          .m_axi_wdata   (m_axi_wdata[port*`DMSC_AXI_DATA_W+:`DMSC_AXI_DATA_W]),
          .m_axi_wstrb   (m_axi_wstrb[port*`DMSC_AXI_STRB_W+:`DMSC_AXI_STRB_W]),
          .m_axi_wlast   (m_axi_wlast[port]),
          .m_axi_wuser   (m_axi_wuser[port*`DMSC_AXI_USER_W+:`DMSC_AXI_USER_W]),
          .m_axi_bvalid  (m_axi_bvalid[port]),
          .m_axi_bready  (m_axi_bready[port]),
          .m_axi_bid     (m_axi_bid[port*`DMSC_AXI_ID_W+:`DMSC_AXI_ID_W]),
          .m_axi_bresp   (m_axi_bresp[port*2+:2]),
          .m_axi_arvalid (m_axi_arvalid[port]),
          .m_axi_arready (m_axi_arready[port]),
          .m_axi_arid    (m_axi_arid[port*`DMSC_AXI_ID_W+:`DMSC_AXI_ID_W]),
          .m_axi_araddr  (m_axi_araddr[port*`DMSC_ADDR_W+:`DMSC_ADDR_W]),
          .m_axi_arlen   (m_axi_arlen[port*8+:8]),
          .m_axi_arsize  (m_axi_arsize[port*3+:3]),
          .m_axi_arburst (m_axi_arburst[port*2+:2]),
          .m_axi_rvalid  (m_axi_rvalid[port]),
          .m_axi_rready  (m_axi_rready[port]),
          .m_axi_rid     (m_axi_rid[port*`DMSC_AXI_ID_W+:`DMSC_AXI_ID_W]),
          .m_axi_rdata   (m_axi_rdata[port*`DMSC_AXI_DATA_W+:`DMSC_AXI_DATA_W]),
          .m_axi_rresp   (m_axi_rresp[port*2+:2]),
          .m_axi_rlast   (m_axi_rlast[port]),
          .m_axi_ruser   (m_axi_ruser[port*`DMSC_AXI_USER_W+:`DMSC_AXI_USER_W]),
          .error_read    (port_error_read[port]),
          .error_write   (port_error_write[port]),
          .error_la      (port_error_la[port*`DMSC_LA_W+:`DMSC_LA_W]),
          .error_prefetch(port_error_prefetch[port])
      );
    end
  endgenerate

  // MAINTENANCE ENGINE
  wire                        maint_start;
  wire [`DMSC_MAINT_OP_W-1:0] maint_op;
  wire [`DMSC_APB_DATA_W-1:0] scrub_interval;
  wire                        scrub_interval_write;
  wire [ `DMSC_HOST_ID_W-1:0] maint_host;
  wire [      `DMSC_LA_W-1:0] maint_start_la;
  wire [      `DMSC_LA_W-1:0] maint_end_la;
  wire                        maint_busy;
  wire                        maint_done;
  wire                        maint_error;

  dmsc_maint #(
      .HOSTS (HOSTS),
      .SLICES(SLICES)
  ) u_maint (
      .clk                 (clk),
      .rst                 (rst),
      .maint_start         (maint_start),
      .maint_op            (maint_op),
      .maint_host          (maint_host),
      .maint_start_la      (maint_start_la),
      .maint_end_la        (maint_end_la),
      .maint_busy          (maint_busy),
      .maint_done          (maint_done),
      .maint_error         (maint_error),
      .scrub_interval      (scrub_interval),
      .scrub_interval_write(scrub_interval_write),
      .write_error         (|port_error_write),
      .fence               (maint_fence),
      .port_drained        (port_drained),
      .router_holds        (router_holds),
      .close_valid         (close_valid),
      .close_host          (close_host),
      .release_failed      (release_failed),
      .walk_op             (walk_op),
      .walk_host           (walk_host),
      .walk_start_la       (walk_start_la),
      .walk_end_la         (walk_end_la),
      .walk_start          (walk_start),
      .walk_cache          (walk_cache),
      .walk_done           (walk_done),
      .drain_start         (drain_start),
      .drain_done          (drain_done)
  );

  // BANDWIDTH REGULATOR
  // A charge leaves its slice's register, is summed and counted in the regulator's two
  // register stages, and reaches the port through the host's throttle register.
  dmsc_bandwidth_regulator #(
      .SLICES (SLICES),
      .CLASSES(CLASSES)
  ) u_bandwidth_regulator (
      .clk          (clk),
      .rst          (rst),
      .charge_valid (charge_valid),
      .charge_class (charge_class),
      .charge_lines (charge_lines),
      .bw_enable    (bw_enable),
      .bw_rate      (bw_rate),
      .bw_burst     (bw_burst),
      .counter_clear(class_counter_clear),
      .throttle     (class_throttle),
      .class_lines  (class_lines)
  );

  // REGISTERS
  dmsc_regs #(
      .HOSTS            (HOSTS),
      .POINTERS         (POINTERS),
      .SLICES           (SLICES),
      .CACHE_WAYS       (CACHE_WAYS),
      .CACHE_SETS       (CACHE_SETS),
      .DIR_WAYS         (DIR_WAYS),
      .DIR_SETS         (DIR_SETS),
      .TRACKERS         (TRACKERS),
      .EVICT_TRACKERS   (EVICT_TRACKERS),
      .MAINT_TRACKERS   (MAINT_TRACKERS),
      .MEM_PORTS        (MEM_PORTS),
      .CLASSES          (CLASSES),
      .PREFETCH_STREAMS (PREFETCH_STREAMS),
      .PREFETCH_TRACKERS(PREFETCH_TRACKERS)
  ) u_regs (
      .clk                  (clk),
      .rst                  (rst),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pprot          (s_apb_pprot),
      .s_apb_pready         (s_apb_pready),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pslverr        (s_apb_pslverr),
      .irq                  (irq),
      .host_enable          (host_enable),
      .host_enable_next     (host_enable_next),
      .scrub_interval       (scrub_interval),
      .scrub_interval_write (scrub_interval_write),
      .init_done            (slice_init_done),
      .maint_start          (maint_start),
      .maint_op             (maint_op),
      .maint_host           (maint_host),
      .maint_start_la       (maint_start_la),
      .maint_end_la         (maint_end_la),
      .maint_busy           (maint_busy),
      .maint_done           (maint_done),
      .maint_error          (maint_error),
      .maint_fence          (maint_fence),
      .event_hit            (event_hit),
      .event_miss           (event_miss),
      .event_snoop          (event_snoop),
      .event_broadcast      (event_broadcast),
      .event_back_invalidate(event_back_invalidate),
      .event_evict          (event_evict),
      .event_poison_read    (event_poison_read),
      .error_valid          (slice_error_valid),
      .error_type           (slice_error_type),
      .error_la             (slice_error_la),
      .error_syndrome       (slice_error_syndrome),
      .error_set            (slice_error_set),
      .error_way            (slice_error_way),
      .mem_error_read       (port_error_read),
      .mem_error_write      (port_error_write),
      .mem_error_la         (port_error_la),
      .mem_error_prefetch   (port_error_prefetch),
      .host_error_valid     (host_error_valid),
      .host_error_cause     (host_error_cause),
      .host_error_count     (host_error_count),
      .host_error_la        (host_error_la),
      .host_class           (host_class),
      .class_way_mask       (class_way_mask),
      .bw_enable            (bw_enable),
      .bw_rate              (bw_rate),
      .bw_burst             (bw_burst),
      .class_lines          (class_lines),
      .class_counter_clear  (class_counter_clear),
      .prefetch_enable      (prefetch_enable),
      .pf_region            (pf_region),
      .pf_region_write      (pf_region_write),
      .pf_degree            (pf_degree),
      .pf_distance          (pf_distance),
      .pf_issued            (pf_issued),
      .pf_drop_port         (pf_drop_port),
      .pf_drop_router       (pf_drop_router),
      .pf_drop_slice        (pf_drop_slice),
      .pf_drop_order        (pf_drop_order),
      .pf_drop_outcome      (pf_drop_outcome),
      .pf_filled            (pf_filled),
      .pf_useful            (pf_useful),
      .pf_unused            (pf_unused)
  );

endmodule
