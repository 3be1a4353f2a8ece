// One host port with credited ingress and egress queues and its table of snoops at the host.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_host_port #(
    parameter SLICES = `DMSC_CFG_SLICES,
    parameter REQ_CREDITS = `DMSC_CFG_REQ_CREDITS,
    parameter RSP_CREDITS = `DMSC_CFG_RSP_CREDITS,
    parameter DAT_CREDITS = `DMSC_CFG_DAT_CREDITS,
    parameter EGRESS_CREDIT_MAX = `DMSC_CFG_EGRESS_CREDIT_MAX,
    parameter SNOOP_TABLE = `DMSC_CFG_SNOOP_TABLE,
    parameter PREFETCH_STREAMS = `DMSC_CFG_PREFETCH_STREAMS,
    parameter SNOOP_QUEUE = 2,
    parameter RESPONSE_QUEUE = 2,
    parameter LINE_QUEUE = 4
) (
    input clk,
    input rst,
    input init_done,
    input fence,

    // CLASS AND BANDWIDTH THROTTLE
    input [`DMSC_CLASS_W-1:0] host_class,
    input                     throttle,

    // PREFETCH SETTINGS, UNUSED IN A BUILD WITHOUT A DETECTOR
    /* verilator lint_off UNUSEDSIGNAL */
    input                           host_enable,
    input                           prefetch_enable,
    input [  `DMSC_PF_REGION_W-1:0] pf_region,
    input                           pf_region_write,
    input [  `DMSC_PF_DEGREE_W-1:0] pf_degree,
    input [`DMSC_PF_DISTANCE_W-1:0] pf_distance,
    /* verilator lint_on UNUSEDSIGNAL */

    // HOST INGRESS
    input                     s_req_valid,
    input  [ `DMSC_REQ_W-1:0] s_req_msg,
    output                    s_req_credit,
    input                     s_rsp_valid,
    input  [`DMSC_RSPI_W-1:0] s_rsp_msg,
    output                    s_rsp_credit,
    input                     s_dat_valid,
    input  [`DMSC_DATI_W-1:0] s_dat_msg,
    output                    s_dat_credit,

    // HOST EGRESS
    output                    m_snp_valid,
    output [ `DMSC_SNP_W-1:0] m_snp_msg,
    input                     m_snp_credit,
    output                    m_rsp_valid,
    output [`DMSC_RSPO_W-1:0] m_rsp_msg,
    input                     m_rsp_credit,
    output                    m_dat_valid,
    output [`DMSC_DATO_W-1:0] m_dat_msg,
    input                     m_dat_credit,

    // REQUESTS TO THE ROUTER, ONE OFFER PER SLICE
    output [               SLICES-1:0] m_route_valid,
    input  [               SLICES-1:0] m_route_ready,
    output [SLICES*`DMSC_REQ_OP_W-1:0] m_route_op,
    output [   SLICES*`DMSC_RID_W-1:0] m_route_rid,
    output [    SLICES*`DMSC_LA_W-1:0] m_route_la,
    output [ SLICES*`DMSC_CLASS_W-1:0] m_route_class,

    // PREFETCHES TO THE ROUTER, ONE OFFER AT A TIME
    output [         SLICES-1:0] m_pf_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [         SLICES-1:0] m_pf_ready,  // unused in a build without a detector
    /* verilator lint_on UNUSEDSIGNAL */
    output [     `DMSC_LA_W-1:0] m_pf_la,
    output [  `DMSC_CLASS_W-1:0] m_pf_class,
    output                       pf_issued,
    output [`DMSC_PF_DROP_W-1:0] pf_dropped,

    // COMPLETION ACKNOWLEDGEMENTS TO THE SLICES
    output                          m_ack_valid,
    input                           m_ack_ready,
    output [  `DMSC_SLICE_ID_W-1:0] m_ack_slice,
    output [`DMSC_TRACKER_ID_W-1:0] m_ack_tracker,

    // SNOOP RESPONSES TO THE SLICES
    output                          m_snprsp_valid,
    input                           m_snprsp_ready,
    output [  `DMSC_SLICE_ID_W-1:0] m_snprsp_slice,
    output [`DMSC_TRACKER_ID_W-1:0] m_snprsp_tracker,
    output                          m_snprsp_shared,
    output                          m_snprsp_data,
    output                          m_snprsp_removed,

    // HOST DATA TO THE SLICES
    output                          m_wdat_valid,
    input                           m_wdat_ready,
    output [  `DMSC_SLICE_ID_W-1:0] m_wdat_slice,
    output [`DMSC_TRACKER_ID_W-1:0] m_wdat_tracker,
    output                          m_wdat_beat,
    output                          m_wdat_kind,
    output [  `DMSC_BEAT_WORDS-1:0] m_wdat_poison,
    output [ `DMSC_BEAT_MASK_W-1:0] m_wdat_mask,
    output [      `DMSC_BEAT_W-1:0] m_wdat_data,

    // SNOOPS FROM THE SLICES
    input                    s_snoop_valid,
    output                   s_snoop_ready,
    input  [`DMSC_SNP_W-1:0] s_snoop_msg,

    // RESPONSES FROM THE SLICES
    input                     s_comp_valid,
    output                    s_comp_ready,
    input  [`DMSC_RSPO_W-1:0] s_comp_msg,

    // READ LINES FROM THE SLICES
    input                         s_line_valid,
    output                        s_line_ready,
    input  [     `DMSC_RID_W-1:0] s_line_rid,
    input  [ `DMSC_HOME_ID_W-1:0] s_line_home,
    input  [   `DMSC_STATE_W-1:0] s_line_state,
    input  [`DMSC_LINE_WORDS-1:0] s_line_poison,
    input  [    `DMSC_LINE_W-1:0] s_line_data,
    output                        line_space,

    // HOST REMOVAL
    output ingress_drained,

    // PROTOCOL ERRORS
    output                           error_valid,
    output [                    3:0] error_cause,
    output [`DMSC_HOST_ERRORS_W-1:0] error_count,
    output [         `DMSC_LA_W-1:0] error_la
);

  localparam REQ_HELD_W = $clog2(REQ_CREDITS + 1);
  localparam RSP_HELD_W = $clog2(RSP_CREDITS + 1);
  localparam DAT_HELD_W = $clog2(DAT_CREDITS + 1);
  localparam TABLE_INDEX_W = (SNOOP_TABLE > 1) ? $clog2(SNOOP_TABLE) : 1;
  localparam [`DMSC_SLICE_ID_W:0] SLICE_LIMIT = SLICES[`DMSC_SLICE_ID_W:0];
  localparam LINE_LEVEL_W = $clog2(LINE_QUEUE + 1);
  localparam LINE_ENTRY_W = `DMSC_RID_W + `DMSC_HOME_ID_W + `DMSC_STATE_W + `DMSC_LINE_WORDS +
      `DMSC_LINE_W;

  // Error causes, logged as the syndrome of a host protocol error
  localparam [3:0] CAUSE_NONE = 4'd0;
  localparam [3:0] CAUSE_REQUEST_OP = 4'd1;
  localparam [3:0] CAUSE_RESPONSE_HOME = 4'd2;
  localparam [3:0] CAUSE_RESPONSE_OP = 4'd3;
  localparam [3:0] CAUSE_SNOOP_RESPONSE = 4'd4;
  localparam [3:0] CAUSE_DATA_HOME = 4'd5;
  localparam [3:0] CAUSE_NO_CREDIT = 4'd6;

  // FENCE
  // The fence is registered here because it comes from the register block across the die. The
  // port therefore starts and stops dropping one cycle after its host enable falls or rises.
  reg fence_reg;

  always @(posedge clk) begin
    if (rst) begin
      fence_reg <= 1'b0;
    end else begin
      fence_reg <= fence;
    end
  end

  // CREDIT RETURN
  // Credits start only once every slice has cleared its arrays, and a fenced port returns
  // none, so its host cannot send.
  wire credit_enable = init_done & ~fence_reg;
  wire req_free;
  wire rsp_free;
  wire dat_free;

  dmsc_credit_return #(
      .CREDITS(REQ_CREDITS)
  ) u_req_credit (
      .clk   (clk),
      .rst   (rst),
      .enable(credit_enable),
      .free  (req_free),
      .credit(s_req_credit)
  );

  dmsc_credit_return #(
      .CREDITS(RSP_CREDITS)
  ) u_rsp_credit (
      .clk   (clk),
      .rst   (rst),
      .enable(credit_enable),
      .free  (rsp_free),
      .credit(s_rsp_credit)
  );

  dmsc_credit_return #(
      .CREDITS(DAT_CREDITS)
  ) u_dat_credit (
      .clk   (clk),
      .rst   (rst),
      .enable(credit_enable),
      .free  (dat_free),
      .credit(s_dat_credit)
  );

  // CREDITS HELD BY THE HOST
  // A message that arrives while the host holds no credit is logged and dropped, so the
  // queues can never overflow. Nothing is taken while rst is high, because a host may still
  // send in the first cycle of a reset that reaches it at the same edge.
  reg [REQ_HELD_W-1:0] req_held_reg;
  reg [RSP_HELD_W-1:0] rsp_held_reg;
  reg [DAT_HELD_W-1:0] dat_held_reg;
  wire req_queue_ready;
  wire rsp_queue_ready;
  wire dat_queue_ready;

  wire req_accept = s_req_valid & (req_held_reg != {REQ_HELD_W{1'b0}}) & req_queue_ready & ~rst;
  wire rsp_accept = s_rsp_valid & (rsp_held_reg != {RSP_HELD_W{1'b0}}) & rsp_queue_ready & ~rst;
  wire dat_accept = s_dat_valid & (dat_held_reg != {DAT_HELD_W{1'b0}}) & dat_queue_ready & ~rst;
  // A removed host may keep sending, and its messages are dropped without a report.
  wire no_credit = ~fence_reg & ((s_req_valid & ~req_accept) | (s_rsp_valid & ~rsp_accept) |
      (s_dat_valid & ~dat_accept));

  always @(posedge clk) begin
    if (rst || !credit_enable) begin
      req_held_reg <= {REQ_HELD_W{1'b0}};
      rsp_held_reg <= {RSP_HELD_W{1'b0}};
      dat_held_reg <= {DAT_HELD_W{1'b0}};
    end else begin
      if (s_req_credit && !req_accept) begin
        req_held_reg <= req_held_reg + 1'b1;
      end else if (!s_req_credit && req_accept) begin
        req_held_reg <= req_held_reg - 1'b1;
      end
      if (s_rsp_credit && !rsp_accept) begin
        rsp_held_reg <= rsp_held_reg + 1'b1;
      end else if (!s_rsp_credit && rsp_accept) begin
        rsp_held_reg <= rsp_held_reg - 1'b1;
      end
      if (s_dat_credit && !dat_accept) begin
        dat_held_reg <= dat_held_reg + 1'b1;
      end else if (!s_dat_credit && dat_accept) begin
        dat_held_reg <= dat_held_reg - 1'b1;
      end
    end
  end

  // HOST CLASS
  reg [`DMSC_CLASS_W-1:0] class_reg;

  always @(posedge clk) begin
    if (rst) begin
      class_reg <= {`DMSC_CLASS_W{1'b0}};
    end else begin
      class_reg <= host_class;
    end
  end

  // REQUEST INGRESS
  // The slice hash and the opcode check are taken on the way in, so the router's cycle holds
  // only the offer select and the arbitration.
  wire [  `DMSC_REQ_OP_W-1:0] req_op_in = s_req_msg[`DMSC_REQ_OP_LSB+:`DMSC_REQ_OP_W];
  wire                        req_illegal_in = (req_op_in > `DMSC_REQ_CLEAN_EVICT);
  wire [`DMSC_SLICE_ID_W-1:0] req_slice_in;

  dmsc_slice_hash #(
      .SLICES(SLICES)
  ) u_slice_hash (
      .la   (s_req_msg[`DMSC_REQ_LA_LSB+:`DMSC_LA_W]),
      .slice(req_slice_in)
  );

  wire                             req_head_valid;
  wire                             req_head_illegal;
  // verilator lint_off UNUSEDSIGNAL
  wire [          `DMSC_REQ_W-1:0] req_head;  // the opcode of an illegal head is not logged
  // verilator lint_on UNUSEDSIGNAL
  wire                             req_head_drop;
  wire [               SLICES-1:0] req_offer_valid;
  wire [   SLICES*`DMSC_REQ_W-1:0] req_offer;
  wire [$clog2(REQ_CREDITS+1)-1:0] req_freed;
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(REQ_CREDITS+1)-1:0] req_level;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  dmsc_request_window #(
      .SLICES(SLICES),
      .DEPTH (REQ_CREDITS)
  ) u_req_window (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (req_accept),
      .s_ready     (req_queue_ready),
      .s_illegal   (req_illegal_in),
      .s_slice     (req_slice_in),
      .s_msg       (s_req_msg),
      .head_valid  (req_head_valid),
      .head_illegal(req_head_illegal),
      .head_msg    (req_head),
      .head_drop   (req_head_drop),
      .offer_valid (req_offer_valid),
      .offer_msg   (req_offer),
      .offer_taken (m_route_valid & m_route_ready),
      .freed       (req_freed),
      .level       (req_level)
  );

  wire [`DMSC_RID_W-1:0] req_head_rid = req_head[`DMSC_REQ_RID_LSB+:`DMSC_RID_W];
  wire [ `DMSC_LA_W-1:0] req_head_la = req_head[`DMSC_REQ_LA_LSB+:`DMSC_LA_W];

  // OFFER GATE
  // An illegal oldest request holds back every offer until its error answer is queued. The
  // throttle holds back only new offers. An offer the router has not taken stays up until it
  // is taken, because a withdrawn offer could starve this host under a throttle that keeps
  // rising at the router's turn.
  reg  [     SLICES-1:0] offer_held_reg;
  wire                   req_offer_open = ~(req_head_valid & req_head_illegal) & ~fence_reg;

  assign m_route_valid = req_offer_valid & {SLICES{req_offer_open}} &
      ({SLICES{~throttle}} | offer_held_reg);

  always @(posedge clk) begin
    if (rst) begin
      offer_held_reg <= {SLICES{1'b0}};
    end else begin
      offer_held_reg <= m_route_valid & ~m_route_ready;
    end
  end

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_offer
      wire [  `DMSC_REQ_W-1:0] offer = req_offer[slice*`DMSC_REQ_W+:`DMSC_REQ_W];

      // CLASS OF THE OFFER
      // A request takes the host's class when it is first offered and keeps it while the offer
      // waits, so the throttle that gates an offer is always that of the class it carries.
      reg  [`DMSC_CLASS_W-1:0] offer_class_reg;

      always @(posedge clk) begin
        if (m_route_valid[slice] && !offer_held_reg[slice]) begin
          offer_class_reg <= class_reg;
        end
      end

      assign m_route_class[slice*`DMSC_CLASS_W+:`DMSC_CLASS_W] = offer_held_reg[slice] ?
          offer_class_reg : class_reg;
      assign m_route_op[slice*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W] =
          offer[`DMSC_REQ_OP_LSB+:`DMSC_REQ_OP_W];
      assign m_route_rid[slice*`DMSC_RID_W+:`DMSC_RID_W] = offer[`DMSC_REQ_RID_LSB+:`DMSC_RID_W];
      assign m_route_la[slice*`DMSC_LA_W+:`DMSC_LA_W] = offer[`DMSC_REQ_LA_LSB+:`DMSC_LA_W];
    end
  endgenerate

  // STRIDE DETECTOR
  // The detector sees every request the port accepts, before the window, and takes the class
  // on the same delay as the demand offers.
  generate
    if (PREFETCH_STREAMS > 0) begin : g_prefetcher
      dmsc_prefetcher #(
          .STREAMS(PREFETCH_STREAMS),
          .SLICES (SLICES)
      ) u_prefetcher (
          .clk            (clk),
          .rst            (rst),
          .prefetch_enable(prefetch_enable),
          .host_enable    (host_enable),
          .fence          (fence_reg),
          .region_code    (pf_region),
          .region_write   (pf_region_write),
          .degree         (pf_degree),
          .distance       (pf_distance),
          .host_class     (class_reg),
          .throttle       (throttle),
          .s_train_valid  (req_accept),
          .s_train_op     (req_op_in),
          .s_train_la     (s_req_msg[`DMSC_REQ_LA_LSB+:`DMSC_LA_W]),
          .m_pf_valid     (m_pf_valid),
          .m_pf_ready     (m_pf_ready),
          .m_pf_la        (m_pf_la),
          .m_pf_class     (m_pf_class),
          .issued         (pf_issued),
          .dropped        (pf_dropped)
      );
    end else begin : g_no_prefetcher
      assign m_pf_valid = {SLICES{1'b0}};
      assign m_pf_la    = {`DMSC_LA_W{1'b0}};
      assign m_pf_class = {`DMSC_CLASS_W{1'b0}};
      assign pf_issued  = 1'b0;
      assign pf_dropped = {`DMSC_PF_DROP_W{1'b0}};
    end
  endgenerate

  // A fenced port drops its queued requests.
  wire error_request = req_head_valid & req_head_illegal & ~fence_reg;
  wire error_response_taken;

  assign req_head_drop = error_response_taken | (req_head_valid & fence_reg);

  // FREED SLOTS
  // Several slices can take requests in one cycle, and credits go back one per cycle, so the
  // freed slots wait here for their credits.
  reg  [REQ_HELD_W-1:0] req_unreturned_reg;
  wire [REQ_HELD_W-1:0] req_unreturned = req_unreturned_reg + req_freed;

  assign req_free = (req_unreturned != {REQ_HELD_W{1'b0}});

  always @(posedge clk) begin
    if (rst || !credit_enable) begin
      req_unreturned_reg <= {REQ_HELD_W{1'b0}};
    end else begin
      req_unreturned_reg <= req_unreturned - {{(REQ_HELD_W - 1) {1'b0}}, req_free};
    end
  end

  // RESPONSE INGRESS
  // Responses leave through a two-entry head stage that holds each one with its opcode and
  // slice decoded. The queue pops on the stage's registered room alone, so the routing ready
  // and the fence reach the stage and not the queue's pointers. A response that finds the
  // queue empty goes straight into the stage, so it reaches the slices in the cycle after it
  // arrives, as it would from the queue.
  localparam RSP_ACK_BIT = `DMSC_RSPI_W;
  localparam RSP_SNOOP_BIT = `DMSC_RSPI_W + 1;
  localparam RSP_KNOWN_BIT = `DMSC_RSPI_W + 2;
  localparam RSP_ENTRY_W = `DMSC_RSPI_W + 3;

  wire                             rsp_queue_valid;
  wire                             rsp_queue_pop;
  wire [         `DMSC_RSPI_W-1:0] rsp_queue_head;
  wire [           RSP_HELD_W-1:0] rsp_queue_level;
  wire                             rsp_head_ready;
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(RSP_CREDITS+1)-1:0] rsp_level;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  reg                              rsp_head_valid_reg;
  reg                              rsp_second_valid_reg;
  reg  [          RSP_ENTRY_W-1:0] rsp_head_reg;
  reg  [          RSP_ENTRY_W-1:0] rsp_second_reg;

  wire                             rsp_stage_room = ~rsp_second_valid_reg;
  wire                             rsp_bypass = rsp_accept & ~rsp_queue_valid & rsp_stage_room;

  assign rsp_queue_pop = rsp_queue_valid & rsp_stage_room;

  dmsc_fifo #(
      .WIDTH(`DMSC_RSPI_W),
      .DEPTH(RSP_CREDITS)
  ) u_rsp_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rsp_accept & ~rsp_bypass),
      .s_ready(rsp_queue_ready),
      .s_data (s_rsp_msg),
      .m_valid(rsp_queue_valid),
      .m_ready(rsp_queue_pop),
      .m_data (rsp_queue_head),
      .level  (rsp_queue_level)
  );

  assign rsp_level = rsp_queue_level + {{(RSP_HELD_W - 1) {1'b0}}, rsp_head_valid_reg} +
      {{(RSP_HELD_W - 1) {1'b0}}, rsp_second_valid_reg};

  // Stage entry decode
  wire [`DMSC_RSPI_W-1:0] rsp_arrival = rsp_queue_valid ? rsp_queue_head : s_rsp_msg;
  wire [`DMSC_RSPI_OP_W-1:0] rsp_arrival_op = rsp_arrival[`DMSC_RSPI_OP_LSB+:`DMSC_RSPI_OP_W];
  wire [`DMSC_SLICE_ID_W-1:0] rsp_arrival_slice =
      rsp_arrival[`DMSC_RSPI_HOME_LSB+`DMSC_HOME_SLICE_LSB+:`DMSC_SLICE_ID_W];
  wire [RSP_ENTRY_W-1:0] rsp_arrival_entry = {
    ({1'b0, rsp_arrival_slice} < SLICE_LIMIT),
    (rsp_arrival_op == `DMSC_RSPI_SNP_RESP),
    (rsp_arrival_op == `DMSC_RSPI_COMP_ACK),
    rsp_arrival
  };

  // Head stage
  // The head is refilled from the second entry first, and an arrival takes the first free
  // entry after this cycle's pop. The second entry takes every arrival behind a valid head,
  // also one that goes to the head, so the ready reaches the head's enables and the valid flags
  // but not the second entry.
  wire rsp_load = rsp_queue_pop | rsp_bypass;
  wire rsp_pop = rsp_head_valid_reg & rsp_head_ready;

  always @(posedge clk) begin
    if (rst) begin
      rsp_head_valid_reg   <= 1'b0;
      rsp_second_valid_reg <= 1'b0;
    end else begin
      rsp_head_valid_reg   <= rsp_load | rsp_second_valid_reg | (rsp_head_valid_reg & ~rsp_pop);
      rsp_second_valid_reg <= rsp_head_valid_reg & ~rsp_pop & (rsp_second_valid_reg | rsp_load);
    end
  end

  wire [RSP_ENTRY_W-1:0] rsp_head_next = rsp_second_valid_reg ? rsp_second_reg : rsp_arrival_entry;

  always @(posedge clk) begin
    if (rsp_pop || (rsp_load && !rsp_head_valid_reg)) begin
      rsp_head_reg <= rsp_head_next;
    end
    if (rsp_load && rsp_head_valid_reg) begin
      rsp_second_reg <= rsp_arrival_entry;
    end
  end

  wire rsp_head_valid = rsp_head_valid_reg;
  // verilator lint_off UNUSEDSIGNAL
  wire [`DMSC_RSPI_W-1:0] rsp_head = rsp_head_reg[`DMSC_RSPI_W-1:0];  // opcode decoded on entry
  // verilator lint_on UNUSEDSIGNAL
  wire [`DMSC_HOME_ID_W-1:0] rsp_head_home = rsp_head[`DMSC_RSPI_HOME_LSB+:`DMSC_HOME_ID_W];
  wire [`DMSC_SLICE_ID_W-1:0] rsp_head_slice =
      rsp_head_home[`DMSC_HOME_SLICE_LSB+:`DMSC_SLICE_ID_W];
  wire rsp_slice_known = rsp_head_reg[RSP_KNOWN_BIT];
  wire rsp_is_ack = rsp_head_reg[RSP_ACK_BIT];
  wire rsp_is_snoop = rsp_head_reg[RSP_SNOOP_BIT];

  // SNOOP TABLE
  reg [SNOOP_TABLE-1:0] table_valid_reg;
  reg [`DMSC_HOME_ID_W-1:0] table_home_reg[0:SNOOP_TABLE-1];
  wire [SNOOP_TABLE-1:0] table_match;
  wire [SNOOP_TABLE-1:0] table_allocate;
  wire [SNOOP_TABLE-1:0] table_release;
  wire [TABLE_INDEX_W-1:0] table_free_index;
  wire table_free_found;

  genvar entry;
  generate
    for (entry = 0; entry < SNOOP_TABLE; entry = entry + 1) begin : g_table_match
      assign table_match[entry] = table_valid_reg[entry] & (table_home_reg[entry] == rsp_head_home);
    end
  endgenerate

  dmsc_priority_encode #(
      .N(SNOOP_TABLE)
  ) u_table_free (
      .request(~table_valid_reg),
      .index  (table_free_index),
      .found  (table_free_found)
  );

  wire                     snoop_owed = |table_match;

  // REMOVED ANSWERS
  // A fenced port answers for its host. A snoop still queued here is answered at once. A
  // snoop already at the host is answered once the response queue is empty, so a real
  // answer that arrived before the fence is never overtaken.
  wire                     snoop_head_valid;
  wire [  `DMSC_SNP_W-1:0] snoop_head;
  wire [TABLE_INDEX_W-1:0] owed_index;
  wire                     owed_found;

  dmsc_priority_encode #(
      .N(SNOOP_TABLE)
  ) u_table_owed (
      .request(table_valid_reg),
      .index  (owed_index),
      .found  (owed_found)
  );

  // An answer offered to a busy slice is held until taken. A snoop reaching the empty queue
  // would otherwise replace an offered answer from the table before the slice took it.
  reg removed_wait_reg;  // a removed answer is offered and not yet taken
  reg removed_from_table_reg;  // the offered answer is for a snoop at the host
  wire removed_free = ~rsp_head_valid & ~removed_wait_reg;
  wire removed_queue = fence_reg & (removed_wait_reg ? ~removed_from_table_reg :
      removed_free & snoop_head_valid);
  wire removed_table = fence_reg & (removed_wait_reg ? removed_from_table_reg :
      removed_free & ~snoop_head_valid & owed_found);
  wire removed_answer = removed_queue | removed_table;
  wire [`DMSC_HOME_ID_W-1:0] removed_home = removed_queue ?
      snoop_head[`DMSC_SNP_HOME_LSB+:`DMSC_HOME_ID_W] : table_home_reg[owed_index];
  wire [`DMSC_HOME_ID_W-1:0] answer_home = removed_answer ? removed_home : rsp_head_home;

  assign m_ack_valid = rsp_head_valid & rsp_is_ack & rsp_slice_known;
  assign m_ack_slice = rsp_head_slice;
  assign m_ack_tracker = rsp_head_home[`DMSC_HOME_TRACKER_LSB+:`DMSC_TRACKER_ID_W];

  assign m_snprsp_valid   = (rsp_head_valid & rsp_is_snoop & rsp_slice_known & snoop_owed) |
      removed_answer;
  assign m_snprsp_slice = answer_home[`DMSC_HOME_SLICE_LSB+:`DMSC_SLICE_ID_W];
  assign m_snprsp_tracker = answer_home[`DMSC_HOME_TRACKER_LSB+:`DMSC_TRACKER_ID_W];
  assign m_snprsp_shared = rsp_head[`DMSC_RSPI_STATE_BIT] & ~removed_answer;
  assign m_snprsp_data = rsp_head[`DMSC_RSPI_DATA_BIT] & ~removed_answer;
  assign m_snprsp_removed = removed_answer;

  always @(posedge clk) begin
    if (rst || !fence_reg) begin
      removed_wait_reg       <= 1'b0;
      removed_from_table_reg <= 1'b0;
    end else begin
      removed_wait_reg       <= removed_answer & ~m_snprsp_ready;
      removed_from_table_reg <= removed_table;
    end
  end

  wire rsp_ack_taken = m_ack_valid & m_ack_ready;
  wire rsp_snoop_taken = m_snprsp_valid & m_snprsp_ready & ~removed_answer;
  wire removed_taken = removed_answer & m_snprsp_ready;
  wire rsp_drop = rsp_head_valid & ~m_ack_valid & ~m_snprsp_valid;

  assign rsp_head_ready = rsp_ack_taken | rsp_snoop_taken | rsp_drop;
  assign rsp_free = rsp_head_valid & rsp_head_ready;

  // Only the lowest matching entry is released, in case a home ID was sent twice.
  assign table_release = rsp_snoop_taken ? (table_match & (~table_match + 1'b1)) :
      (removed_taken & removed_table) ? ({{(SNOOP_TABLE - 1) {1'b0}}, 1'b1} << owed_index) :
      {SNOOP_TABLE{1'b0}};

  // DATA INGRESS
  wire                             dat_head_valid;
  wire                             dat_head_ready;
  wire [         `DMSC_DATI_W-1:0] dat_head;
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(DAT_CREDITS+1)-1:0] dat_level;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  dmsc_fifo #(
      .WIDTH(`DMSC_DATI_W),
      .DEPTH(DAT_CREDITS)
  ) u_dat_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(dat_accept),
      .s_ready(dat_queue_ready),
      .s_data (s_dat_msg),
      .m_valid(dat_head_valid),
      .m_ready(dat_head_ready),
      .m_data (dat_head),
      .level  (dat_level)
  );

  wire [`DMSC_HOME_ID_W-1:0] dat_head_home = dat_head[`DMSC_DATI_HOME_LSB+:`DMSC_HOME_ID_W];
  wire [`DMSC_SLICE_ID_W-1:0] dat_head_slice =
      dat_head_home[`DMSC_HOME_SLICE_LSB+:`DMSC_SLICE_ID_W];
  wire dat_slice_known = ({1'b0, dat_head_slice} < SLICE_LIMIT);

  assign m_wdat_valid   = dat_head_valid & dat_slice_known;
  assign m_wdat_slice   = dat_head_slice;
  assign m_wdat_tracker = dat_head_home[`DMSC_HOME_TRACKER_LSB+:`DMSC_TRACKER_ID_W];
  assign m_wdat_beat    = dat_head[`DMSC_DATI_BEAT_BIT];
  assign m_wdat_kind    = dat_head[`DMSC_DATI_KIND_BIT];
  assign m_wdat_poison  = dat_head[`DMSC_DATI_POISON_LSB+:`DMSC_BEAT_WORDS];
  assign m_wdat_mask    = dat_head[`DMSC_DATI_MASK_LSB+:`DMSC_BEAT_MASK_W];
  assign m_wdat_data    = dat_head[`DMSC_DATI_DATA_LSB+:`DMSC_BEAT_W];

  wire dat_drop = dat_head_valid & ~dat_slice_known;

  assign dat_head_ready = (m_wdat_valid & m_wdat_ready) | dat_drop;
  assign dat_free = dat_head_valid & dat_head_ready;

  // EGRESS CREDITS
  // A fenced port holds no egress credit, and its next host returns its initial credits.
  // The counts take the fence as it arrives, one cycle ahead of the senders, so a credit
  // returned in the first cycle of a new host is kept and nothing is sent on a cleared count.
  wire                             egress_reset = rst | fence;

  // SNOOP EGRESS
  wire                             snoop_head_ready;
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(SNOOP_QUEUE+1)-1:0] snoop_level;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  wire                             snoop_credit_available;
  wire                             snoop_direct;
  wire                             snoop_sent;
  wire [          `DMSC_SNP_W-1:0] snoop_sent_msg;
  reg                              snp_valid_reg;
  reg  [          `DMSC_SNP_W-1:0] snp_msg_reg;

  dmsc_fifo #(
      .WIDTH(`DMSC_SNP_W),
      .DEPTH(SNOOP_QUEUE)
  ) u_snoop_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_snoop_valid & ~snoop_direct),
      .s_ready(s_snoop_ready),
      .s_data (s_snoop_msg),
      .m_valid(snoop_head_valid),
      .m_ready(snoop_head_ready),
      .m_data (snoop_head),
      .level  (snoop_level)
  );

  dmsc_credit_count #(
      .MAX(EGRESS_CREDIT_MAX)
  ) u_snp_credit (
      .clk      (clk),
      .rst      (egress_reset),
      .credit   (m_snp_credit),
      .spend    (snoop_sent),
      .available(snoop_credit_available)
  );

  // A snoop leaves only with a free table entry, so every snoop at the host can be answered.
  // With the queue empty, a snoop from the slices goes straight to the output register. A
  // fenced port sends nothing and answers its queued snoops itself.
  wire snoop_from_queue = ~fence_reg & snoop_head_valid & table_free_found & snoop_credit_available;

  assign snoop_head_ready = snoop_from_queue | (removed_queue & m_snprsp_ready);
  assign snoop_direct = ~fence_reg & ~snoop_head_valid & s_snoop_valid & table_free_found &
      snoop_credit_available;
  assign snoop_sent = snoop_from_queue | snoop_direct;
  assign snoop_sent_msg = snoop_head_valid ? snoop_head : s_snoop_msg;

  generate
    for (entry = 0; entry < SNOOP_TABLE; entry = entry + 1) begin : g_table_entry
      assign table_allocate[entry] = snoop_sent & (table_free_index == entry);

      always @(posedge clk) begin
        if (rst) begin
          table_valid_reg[entry] <= 1'b0;
        end else if (table_allocate[entry]) begin
          table_valid_reg[entry] <= 1'b1;
        end else if (table_release[entry]) begin
          table_valid_reg[entry] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (table_allocate[entry]) begin
          table_home_reg[entry] <= snoop_sent_msg[`DMSC_SNP_HOME_LSB+:`DMSC_HOME_ID_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      snp_valid_reg <= 1'b0;
    end else begin
      snp_valid_reg <= snoop_sent;
    end
  end

  always @(posedge clk) begin
    if (snoop_sent) begin
      snp_msg_reg <= snoop_sent_msg;
    end
  end

  assign m_snp_valid = snp_valid_reg;
  assign m_snp_msg   = snp_msg_reg;

  // RESPONSE EGRESS
  // Error answers to illegal requests share the queue with slice responses and alternate
  // with them, so neither side can hold the other off.
  wire comp_queue_ready;
  wire comp_head_valid;
  wire comp_head_ready;
  wire [`DMSC_RSPO_W-1:0] comp_head;
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(RESPONSE_QUEUE+1)-1:0] comp_level;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  wire comp_credit_available;
  reg error_first_reg;
  reg rsp_valid_reg;
  reg [`DMSC_RSPO_W-1:0] rsp_msg_reg;
  reg [`DMSC_RSPO_W-1:0] error_response;

  wire error_response_chosen = error_request & (error_first_reg | ~s_comp_valid);

  assign error_response_taken = error_response_chosen & comp_queue_ready;
  assign s_comp_ready = comp_queue_ready & ~(error_request & error_first_reg);

  always @* begin
    error_response = {`DMSC_RSPO_W{1'b0}};
    error_response[`DMSC_RSPO_OP_LSB+:`DMSC_RSPO_OP_W] = `DMSC_RSPO_ERROR;
    error_response[`DMSC_RSPO_RID_LSB+:`DMSC_RID_W] = req_head_rid;
  end

  always @(posedge clk) begin
    if (rst) begin
      error_first_reg <= 1'b0;
    end else if (error_response_taken) begin
      error_first_reg <= 1'b0;
    end else if (error_request && s_comp_valid && s_comp_ready) begin
      error_first_reg <= 1'b1;
    end
  end

  dmsc_fifo #(
      .WIDTH(`DMSC_RSPO_W),
      .DEPTH(RESPONSE_QUEUE)
  ) u_comp_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(error_response_chosen | s_comp_valid),
      .s_ready(comp_queue_ready),
      .s_data (error_response_chosen ? error_response : s_comp_msg),
      .m_valid(comp_head_valid),
      .m_ready(comp_head_ready),
      .m_data (comp_head),
      .level  (comp_level)
  );

  dmsc_credit_count #(
      .MAX(EGRESS_CREDIT_MAX)
  ) u_rsp_credit_count (
      .clk      (clk),
      .rst      (egress_reset),
      .credit   (m_rsp_credit),
      .spend    (comp_head_ready),
      .available(comp_credit_available)
  );

  // A fenced port drops what it would send. The slice treats the dropped read data as
  // acknowledged and the dropped WriteGrant as cancelled when it closes the host's waits.
  assign comp_head_ready = comp_head_valid & (comp_credit_available | fence_reg);

  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= comp_head_ready & ~fence_reg;
    end
  end

  always @(posedge clk) begin
    if (comp_head_ready) begin
      rsp_msg_reg <= comp_head;
    end
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_msg   = rsp_msg_reg;

  // DATA EGRESS
  // A line's data arrives one cycle after its handshake, from the crossbar's input registers.
  // A line leaves as beat 0 then beat 1, each on its own credit, and nothing else uses the data
  // channel between them. When nothing is queued or arriving, beat 0 of a line taken now is
  // driven from the crossbar in the next cycle, because the crossbar's input register stands in
  // for the output register on that beat.
  wire line_head_valid;
  wire line_head_ready;
  wire [LINE_ENTRY_W-1:0] line_head;
  wire [LINE_LEVEL_W-1:0] line_level;
  wire line_credit_available;
  // verilator lint_off UNUSEDSIGNAL
  wire line_queue_ready;  // the ready to the slices counts the arriving line itself
  // verilator lint_on UNUSEDSIGNAL
  reg line_arrive_reg;  // the data of last cycle's line is on s_line_* now
  reg direct_reg;  // the output shows beat 0 of the arriving line
  reg beat_reg;
  reg dat_valid_reg;
  reg [`DMSC_DATO_W-1:0] dat_msg_reg;
  reg [`DMSC_DATO_W-1:0] beat_msg;
  reg [`DMSC_DATO_W-1:0] direct_msg;

  wire [LINE_LEVEL_W:0] line_used = {1'b0, line_level} + {{LINE_LEVEL_W{1'b0}}, line_arrive_reg};
  wire line_take = s_line_valid & s_line_ready;
  wire line_direct = ~fence_reg & ~line_head_valid & ~line_arrive_reg & ~beat_reg & line_take &
      line_credit_available;

  // BEAT SOURCE
  // The queue head goes first. An arriving line that finds the queue empty is sent from the
  // crossbar, and is queued only while it still has a beat to send.
  wire arrive_current = line_arrive_reg & ~line_head_valid;
  wire line_current_valid = line_head_valid | arrive_current;
  wire beat_from_line = line_current_valid & (line_credit_available | fence_reg);
  wire beat_send = beat_from_line | line_direct;
  wire [LINE_ENTRY_W-1:0] line_in = {
    s_line_data, s_line_poison, s_line_state, s_line_home, s_line_rid
  };
  wire [LINE_ENTRY_W-1:0] line_sent = line_head_valid ? line_head : line_in;
  wire arrive_done = arrive_current & beat_from_line & beat_reg;

  assign s_line_ready = (line_used < LINE_QUEUE);

  dmsc_fifo #(
      .WIDTH(LINE_ENTRY_W),
      .DEPTH(LINE_QUEUE)
  ) u_line_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(line_arrive_reg & ~arrive_done),
      .s_ready(line_queue_ready),
      .s_data (line_in),
      .m_valid(line_head_valid),
      .m_ready(line_head_ready),
      .m_data (line_head),
      .level  (line_level)
  );

  dmsc_credit_count #(
      .MAX(EGRESS_CREDIT_MAX)
  ) u_dat_credit_count (
      .clk      (clk),
      .rst      (egress_reset),
      .credit   (m_dat_credit),
      .spend    (beat_send),
      .available(line_credit_available)
  );

  // Slices read a line for this host only while two or more slots are free, which leaves room
  // for the lines already read when the level rises.
  localparam [LINE_LEVEL_W:0] SPACE_LEVEL = LINE_QUEUE - 2;

  assign line_space = (line_used <= SPACE_LEVEL);

  localparam LINE_HOME_LSB = `DMSC_RID_W;
  localparam LINE_STATE_LSB = LINE_HOME_LSB + `DMSC_HOME_ID_W;
  localparam LINE_POISON_LSB = LINE_STATE_LSB + `DMSC_STATE_W;
  localparam LINE_DATA_LSB = LINE_POISON_LSB + `DMSC_LINE_WORDS;

  // A fenced port pops every line it drops. A line left queued would hold the slices' reads
  // for this host until it is enabled again, and then reach a host that never asked for it.
  assign line_head_ready = line_head_valid & (line_credit_available | fence_reg) & beat_reg;

  function [`DMSC_DATO_W-1:0] beat_of;
    input [LINE_ENTRY_W-1:0] line;
    input beat;
    begin
      beat_of = {`DMSC_DATO_W{1'b0}};
      beat_of[`DMSC_DATO_RID_LSB+:`DMSC_RID_W] = line[0+:`DMSC_RID_W];
      beat_of[`DMSC_DATO_HOME_LSB+:`DMSC_HOME_ID_W] = line[LINE_HOME_LSB+:`DMSC_HOME_ID_W];
      beat_of[`DMSC_DATO_BEAT_BIT] = beat;
      beat_of[`DMSC_DATO_STATE_LSB+:`DMSC_STATE_W] = line[LINE_STATE_LSB+:`DMSC_STATE_W];
      if (beat) begin
        beat_of[`DMSC_DATO_POISON_LSB+:`DMSC_BEAT_WORDS] =
            line[LINE_POISON_LSB+`DMSC_BEAT_WORDS+:`DMSC_BEAT_WORDS];
        beat_of[`DMSC_DATO_DATA_LSB+:`DMSC_BEAT_W] = line[LINE_DATA_LSB+`DMSC_BEAT_W+:`DMSC_BEAT_W];
      end else begin
        beat_of[`DMSC_DATO_POISON_LSB+:`DMSC_BEAT_WORDS] = line[LINE_POISON_LSB+:`DMSC_BEAT_WORDS];
        beat_of[`DMSC_DATO_DATA_LSB+:`DMSC_BEAT_W] = line[LINE_DATA_LSB+:`DMSC_BEAT_W];
      end
    end
  endfunction

  always @* begin
    beat_msg   = beat_of(line_sent, beat_reg);
    direct_msg = beat_of(line_in, 1'b0);
  end

  always @(posedge clk) begin
    if (rst) begin
      line_arrive_reg <= 1'b0;
      direct_reg      <= 1'b0;
      beat_reg        <= 1'b0;
      dat_valid_reg   <= 1'b0;
    end else begin
      line_arrive_reg <= line_take;
      direct_reg      <= line_direct;
      dat_valid_reg   <= beat_send & ~fence_reg;
      if (beat_send) begin
        beat_reg <= ~beat_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_from_line) begin
      dat_msg_reg <= beat_msg;
    end
  end

  assign m_dat_valid = dat_valid_reg;
  assign m_dat_msg   = direct_reg ? direct_msg : dat_msg_reg;

  // PROTOCOL ERRORS
  // Each channel raises at most one cause a cycle, so up to four errors meet. They are
  // reported together in the next cycle as the lowest cause and the number of causes.
  localparam CAUSES = 6;

  reg                            error_valid_reg;
  reg  [                    3:0] error_cause_reg;
  reg  [`DMSC_HOST_ERRORS_W-1:0] error_count_reg;
  reg  [         `DMSC_LA_W-1:0] error_la_reg;
  reg  [                    3:0] error_cause_next;
  reg  [`DMSC_HOST_ERRORS_W-1:0] error_count_next;
  wire [               CAUSES:1] error_event;

  assign error_event[CAUSE_REQUEST_OP] = error_response_taken;
  assign error_event[CAUSE_RESPONSE_HOME] = rsp_head_valid & ~rsp_slice_known;
  assign error_event[CAUSE_RESPONSE_OP] = rsp_head_valid & rsp_slice_known & ~rsp_is_ack &
      ~rsp_is_snoop;
  assign error_event[CAUSE_SNOOP_RESPONSE] = rsp_head_valid & rsp_slice_known & rsp_is_snoop &
      ~snoop_owed;
  assign error_event[CAUSE_DATA_HOME] = dat_drop;
  assign error_event[CAUSE_NO_CREDIT] = no_credit;

  integer cause;
  always @* begin
    error_cause_next = CAUSE_NONE;
    error_count_next = {`DMSC_HOST_ERRORS_W{1'b0}};
    for (cause = CAUSES; cause >= 1; cause = cause - 1) begin
      if (error_event[cause]) begin
        error_cause_next = cause[3:0];
        error_count_next = error_count_next + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      error_valid_reg <= 1'b0;
    end else begin
      error_valid_reg <= (error_event != {CAUSES{1'b0}});
    end
  end

  // The address is that of the illegal request, which is always the lowest cause.
  always @(posedge clk) begin
    error_cause_reg <= error_cause_next;
    error_count_reg <= error_count_next;
    error_la_reg <= error_event[CAUSE_REQUEST_OP] ? req_head_la : {`DMSC_LA_W{1'b0}};
  end

  assign ingress_drained = ~rsp_head_valid & ~dat_head_valid;

  assign error_valid = error_valid_reg;
  assign error_cause = error_cause_reg;
  assign error_count = error_count_reg;
  assign error_la    = error_la_reg;

endmodule
