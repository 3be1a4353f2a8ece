// Send scheduler for read data and responses, with the P6 bypass for hits.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_send #(
    parameter HOSTS    = `DMSC_CFG_HOSTS,
    parameter TRACKERS = `DMSC_CFG_TRACKERS
) (
    input clk,
    input rst,

    // HOST EGRESS SPACE
    input [HOSTS-1:0] host_space,

    // TRACKER STATE
    input  [                                  TRACKERS-1:0] send_data_ready,
    input  [                                  TRACKERS-1:0] send_rsp_ready,
    input  [TRACKERS*((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] tracker_host,
    input  [                      TRACKERS*`DMSC_RID_W-1:0] tracker_rid,
    input  [                    TRACKERS*`DMSC_STATE_W-1:0] tracker_grant,
    input  [                  TRACKERS*`DMSC_RSPO_OP_W-1:0] tracker_rsp_op,
    input  [                                  TRACKERS-1:0] tracker_poison,
    output                                                  data_sent,
    output [                          $clog2(TRACKERS)-1:0] data_sent_index,
    output                                                  data_delivered,
    output [                          $clog2(TRACKERS)-1:0] data_delivered_index,
    output                                                  rsp_sent,
    output [                          $clog2(TRACKERS)-1:0] rsp_sent_index,
    output                                                  rsp_delivered,
    output [                          $clog2(TRACKERS)-1:0] rsp_delivered_index,

    // LINE BUFFER READ
    output                        lb_request,
    output [$clog2(TRACKERS)-1:0] lb_index,
    input                         lb_grant,
    input  [    `DMSC_LINE_W-1:0] lb_data,
    input  [`DMSC_LINE_WORDS-1:0] lb_poison,

    // P6 BYPASS
    input                         p6_valid,
    input                         p6_bypass_ok,
    input  [$clog2(TRACKERS)-1:0] p6_tracker,
    input  [    `DMSC_LINE_W-1:0] p6_data,
    input  [`DMSC_LINE_WORDS-1:0] p6_poison,
    output                        bypass_sent,

    // FILL BYPASS
    input                         fill_taken,
    input  [$clog2(TRACKERS)-1:0] fill_tracker,
    input  [    `DMSC_LINE_W-1:0] fill_data,
    input  [`DMSC_LINE_WORDS-1:0] fill_poison,
    input  [        TRACKERS-1:0] send_fill_ready,
    output                        fill_sent,

    // READ DATA TO HOSTS
    output                          m_dat_valid,
    input                           m_dat_ready,
    output [   `DMSC_HOST_ID_W-1:0] m_dat_host,
    output [       `DMSC_RID_W-1:0] m_dat_rid,
    output [`DMSC_TRACKER_ID_W-1:0] m_dat_tracker,
    output [     `DMSC_STATE_W-1:0] m_dat_state,
    output [  `DMSC_LINE_WORDS-1:0] m_dat_poison,
    output [      `DMSC_LINE_W-1:0] m_dat_data,

    // RESPONSES TO HOSTS
    output                          m_rsp_valid,
    input                           m_rsp_ready,
    output [   `DMSC_HOST_ID_W-1:0] m_rsp_host,
    output [   `DMSC_RSPO_OP_W-1:0] m_rsp_op,
    output [       `DMSC_RID_W-1:0] m_rsp_rid,
    output [`DMSC_TRACKER_ID_W-1:0] m_rsp_tracker,

    output event_poison_read
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam RID_W = `DMSC_RID_W;
  localparam STATE_W = `DMSC_STATE_W;
  localparam RSP_OP_W = `DMSC_RSPO_OP_W;
  localparam LINE_W = `DMSC_LINE_W;
  localparam WORDS = `DMSC_LINE_WORDS;
  localparam HEADER_W = HOST_W + RID_W + TRACKER_W + STATE_W;
  localparam DATA_ENTRY_W = HEADER_W + WORDS + LINE_W;
  localparam RSP_ENTRY_W = HOST_W + RSP_OP_W + RID_W + TRACKER_W;
  localparam OUT_DEPTH = 4;
  localparam LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam HOST_SLOTS = 1 << HOST_W;
  localparam COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [COUNT_W-1:0] HOST_LINES = 2;  // lines per host read and not yet taken

  function [HEADER_W-1:0] header_of;
    input [TRACKER_W-1:0] index;
    input [TRACKERS*HOST_W-1:0] hosts;
    input [TRACKERS*RID_W-1:0] rids;
    input [TRACKERS*STATE_W-1:0] grants;
    begin
      header_of = {
        hosts[index*HOST_W+:HOST_W], rids[index*RID_W+:RID_W], index, grants[index*STATE_W+:STATE_W]
      };
    end
  endfunction

  // Per-tracker admission, set below
  reg [TRACKERS-1:0] tracker_open_reg;

  // DATA OUTPUT QUEUE
  // A slot is counted as taken from the cycle its line buffer read is issued.
  wire [LEVEL_W-1:0] data_level;
  // Slots are counted before a push, so the ready is read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_ENTRY_W-1:0] data_head;
  reg read_pending_reg;
  reg [HEADER_W-1:0] read_header_reg;
  wire [LEVEL_W:0] data_used = {1'b0, data_level} + {{LEVEL_W{1'b0}}, read_pending_reg};
  wire bypass_go = p6_valid & p6_bypass_ok & ~read_pending_reg & (data_used < OUT_DEPTH) &
      tracker_open_reg[p6_tracker];
  wire [LEVEL_W:0] data_after_bypass = data_used + {{LEVEL_W{1'b0}}, bypass_go};
  // A fill that its tracker can send at once goes to the queue as it is written to the line
  // buffer. It takes a slot only when a line buffer read in the same cycle still fits.
  wire fill_go = fill_taken & send_fill_ready[fill_tracker] & tracker_open_reg[fill_tracker] &
      ~read_pending_reg & ~bypass_go & (data_used < OUT_DEPTH - 1);

  // SCHEDULE
  // The arbiter index is used, not its one-hot grant.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRACKERS-1:0] data_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRACKER_W-1:0] data_grant_index;
  wire data_grant_valid;

  dmsc_rr_arbiter #(
      .N(TRACKERS)
  ) u_data_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (send_data_ready & tracker_open_reg),
      .advance    (lb_grant),
      .grant      (data_grant),
      .grant_index(data_grant_index),
      .grant_valid(data_grant_valid)
  );

  assign lb_request = data_grant_valid & (data_after_bypass < OUT_DEPTH);
  assign lb_index = data_grant_index;
  assign data_sent = lb_grant;
  assign data_sent_index = data_grant_index;
  assign bypass_sent = bypass_go;
  assign fill_sent = fill_go;

  always @(posedge clk) begin
    if (rst) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= lb_grant;
    end
  end

  always @(posedge clk) begin
    if (lb_grant)
      read_header_reg <= header_of(data_grant_index, tracker_host, tracker_rid, tracker_grant);
  end

  // The queue takes one line per cycle, so the bypasses yield to a returning read, and a fill
  // yields to a hit. A read that finds the queue empty is offered to the crossbar in the cycle
  // it returns, and is queued only if the crossbar does not take it.
  wire queue_valid;
  wire [DATA_ENTRY_W-1:0] queue_head;
  wire [HEADER_W-1:0] p6_header = header_of(p6_tracker, tracker_host, tracker_rid, tracker_grant);
  wire [HEADER_W-1:0] fill_header = header_of(
      fill_tracker, tracker_host, tracker_rid, tracker_grant
  );
  wire [DATA_ENTRY_W-1:0] read_entry = {read_header_reg, lb_poison, lb_data};
  wire read_direct = read_pending_reg & ~queue_valid & m_dat_ready;
  wire data_push = (read_pending_reg & ~read_direct) | bypass_go | fill_go;
  wire [DATA_ENTRY_W-1:0] data_entry = read_pending_reg ? read_entry :
      bypass_go ? {p6_header, p6_poison, p6_data} : {fill_header, fill_poison, fill_data};

  dmsc_fifo #(
      .WIDTH(DATA_ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_data_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(data_push),
      .s_ready(data_queue_ready),
      .s_data (data_entry),
      .m_valid(queue_valid),
      .m_ready(m_dat_ready),
      .m_data (queue_head),
      .level  (data_level)
  );

  assign m_dat_valid = queue_valid | read_pending_reg;
  assign data_head   = queue_valid ? queue_head : read_entry;

  wire [HOST_W-1:0] data_host = data_head[DATA_ENTRY_W-1-:HOST_W];
  wire [TRACKER_W-1:0] data_tracker = data_head[LINE_W+WORDS+STATE_W+:TRACKER_W];

  // A line whose dirty data was lost to a removed host leaves as zero with every word
  // poisoned. The flag is read at the head, where the line's tracker is still busy.
  wire data_lost = tracker_poison[data_tracker];

  assign m_dat_host           = {{(`DMSC_HOST_ID_W - HOST_W) {1'b0}}, data_host};
  assign m_dat_rid            = data_head[LINE_W+WORDS+STATE_W+TRACKER_W+:RID_W];
  assign m_dat_tracker        = {{(`DMSC_TRACKER_ID_W - TRACKER_W) {1'b0}}, data_tracker};
  assign m_dat_state          = data_head[LINE_W+WORDS+:STATE_W];
  assign m_dat_poison         = data_head[LINE_W+:WORDS] | {WORDS{data_lost}};
  assign m_dat_data           = data_head[LINE_W-1:0] & {LINE_W{~data_lost}};

  assign event_poison_read    = m_dat_valid & m_dat_ready & (|m_dat_poison);
  assign data_delivered       = m_dat_valid & m_dat_ready;
  assign data_delivered_index = data_tracker;

  // PER-HOST ADMISSION
  // A line is read for a host only while that host's port has room and fewer than HOST_LINES
  // of its lines wait here, so a busy host cannot hold the lines of others behind its own. The
  // per-tracker view is registered to keep the host select off the arbiter path, so a host can
  // pass its limit by the lines picked in the cycle before. A line buffer read is counted from
  // its registered header in the cycle it returns, which keeps the grant off the counters, and
  // is seen by the admission in that cycle as before.
  reg [HOSTS*COUNT_W-1:0] host_lines_reg;
  wire [HOST_SLOTS-1:0] host_open;
  wire [HOST_W-1:0] bypass_host = tracker_host[p6_tracker*HOST_W+:HOST_W];
  wire [HOST_W-1:0] read_host = read_header_reg[HEADER_W-1-:HOST_W];
  wire [HOST_W-1:0] fill_host = tracker_host[fill_tracker*HOST_W+:HOST_W];

  genvar host;
  generate
    for (host = 0; host < HOST_SLOTS; host = host + 1) begin : g_host
      if (host < HOSTS) begin : g_count
        localparam [HOST_W-1:0] ID = host;
        wire [COUNT_W-1:0] lines = host_lines_reg[host*COUNT_W+:COUNT_W];
        wire read_added = read_pending_reg & (read_host == ID);
        wire bypass_added = (bypass_go & (bypass_host == ID)) | (fill_go & (fill_host == ID));
        wire removed = data_delivered & (data_host == ID);
        wire [COUNT_W-1:0] lines_next = lines + {{(COUNT_W - 1) {1'b0}}, read_added} +
            {{(COUNT_W - 1) {1'b0}}, bypass_added} - {{(COUNT_W - 1) {1'b0}}, removed};

        always @(posedge clk) begin
          if (rst) begin
            host_lines_reg[host*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          end else begin
            host_lines_reg[host*COUNT_W+:COUNT_W] <= lines_next;
          end
        end

        assign host_open[host] = host_space[host] &
            (lines + {{(COUNT_W - 1) {1'b0}}, read_added} < HOST_LINES);
      end else begin : g_absent
        assign host_open[host] = 1'b0;
      end
    end
  endgenerate

  integer tracker;
  always @(posedge clk) begin
    if (rst) begin
      tracker_open_reg <= {TRACKERS{1'b0}};
    end else begin
      for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
        tracker_open_reg[tracker] <= host_open[tracker_host[tracker*HOST_W+:HOST_W]];
      end
    end
  end

  // RESPONSES
  // The arbiter's pick is registered, and the tracker learns of it and its fields are read in
  // the next cycle, which keeps the arbiter off the field select and the tracker's own state.
  // The last pick is masked from the arbiter meanwhile, from a one-hot copy of the pick so
  // that no index decode sits in front of the arbiter. A pick that finds the queue empty is
  // offered to the crossbar in the cycle its fields are read, and is queued only if the
  // crossbar does not take it.
  wire [LEVEL_W-1:0] rsp_level;
  // Slots are counted before a pick, so the ready is read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rsp_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rsp_queue_valid;
  wire [RSP_ENTRY_W-1:0] rsp_queue_head;
  wire [RSP_ENTRY_W-1:0] rsp_head;
  reg rsp_pick_valid_reg;
  reg [TRACKER_W-1:0] rsp_pick_reg;
  reg [TRACKERS-1:0] rsp_pick_onehot_reg;
  wire [LEVEL_W:0] rsp_used = {1'b0, rsp_level} + {{LEVEL_W{1'b0}}, rsp_pick_valid_reg};
  wire [TRACKERS-1:0] rsp_grant;
  wire [TRACKER_W-1:0] rsp_grant_index;
  wire rsp_grant_valid;
  wire rsp_room = (rsp_used < OUT_DEPTH);
  wire rsp_go = rsp_grant_valid & rsp_room;

  dmsc_rr_arbiter #(
      .N(TRACKERS)
  ) u_rsp_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (send_rsp_ready & ~rsp_pick_onehot_reg),
      .advance    (rsp_go),
      .grant      (rsp_grant),
      .grant_index(rsp_grant_index),
      .grant_valid(rsp_grant_valid)
  );

  // The grant is empty without a request, so the room alone qualifies the one-hot copy.
  always @(posedge clk) begin
    if (rst) begin
      rsp_pick_valid_reg  <= 1'b0;
      rsp_pick_onehot_reg <= {TRACKERS{1'b0}};
    end else begin
      rsp_pick_valid_reg  <= rsp_go;
      rsp_pick_onehot_reg <= rsp_grant & {TRACKERS{rsp_room}};
    end
  end

  always @(posedge clk) begin
    if (rsp_go) rsp_pick_reg <= rsp_grant_index;
  end

  // PICKED RESPONSE
  assign rsp_sent = rsp_pick_valid_reg;
  assign rsp_sent_index = rsp_pick_reg;

  wire [RSP_ENTRY_W-1:0] rsp_pick_entry = {
    tracker_host[rsp_pick_reg*HOST_W+:HOST_W],
    tracker_rsp_op[rsp_pick_reg*RSP_OP_W+:RSP_OP_W],
    tracker_rid[rsp_pick_reg*RID_W+:RID_W],
    rsp_pick_reg
  };
  wire rsp_direct = rsp_pick_valid_reg & ~rsp_queue_valid & m_rsp_ready;
  wire rsp_push = rsp_pick_valid_reg & ~rsp_direct;

  dmsc_fifo #(
      .WIDTH(RSP_ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_rsp_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rsp_push),
      .s_ready(rsp_queue_ready),
      .s_data (rsp_pick_entry),
      .m_valid(rsp_queue_valid),
      .m_ready(m_rsp_ready),
      .m_data (rsp_queue_head),
      .level  (rsp_level)
  );

  assign m_rsp_valid = rsp_queue_valid | rsp_pick_valid_reg;
  assign rsp_head    = rsp_queue_valid ? rsp_queue_head : rsp_pick_entry;

  wire [HOST_W-1:0] rsp_host = rsp_head[RSP_ENTRY_W-1-:HOST_W];
  wire [TRACKER_W-1:0] rsp_tracker = rsp_head[TRACKER_W-1:0];

  assign rsp_delivered       = m_rsp_valid & m_rsp_ready;
  assign rsp_delivered_index = rsp_tracker;
  assign m_rsp_host          = {{(`DMSC_HOST_ID_W - HOST_W) {1'b0}}, rsp_host};
  assign m_rsp_op            = rsp_head[RID_W+TRACKER_W+:RSP_OP_W];
  assign m_rsp_rid           = rsp_head[TRACKER_W+:RID_W];
  assign m_rsp_tracker       = {{(`DMSC_TRACKER_ID_W - TRACKER_W) {1'b0}}, rsp_tracker};

endmodule
