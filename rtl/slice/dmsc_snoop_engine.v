// Snoop job queue with per-host fan-out.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_snoop_engine #(
    parameter HOSTS    = `DMSC_CFG_HOSTS,
    parameter TRACKERS = `DMSC_CFG_TRACKERS
) (
    input clk,
    input rst,

    // JOBS
    input                        s_job_valid,
    input [$clog2(TRACKERS)-1:0] s_job_tracker,
    input                        s_job_op,
    input [      `DMSC_LA_W-1:0] s_job_la,
    input [           HOSTS-1:0] s_job_targets,
    input                        s_job_broadcast,
    input                        s_job_back_invalidate,

    // SNOOPS
    output [             HOSTS-1:0] m_snp_valid,
    input  [             HOSTS-1:0] m_snp_ready,
    output                          m_snp_op,
    output [`DMSC_TRACKER_ID_W-1:0] m_snp_tracker,
    output [        `DMSC_LA_W-1:0] m_snp_la,

    // EVENTS
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_snoop_sent,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_broadcast_sent,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_back_invalidate_sent
);

  localparam TRACKER_W = $clog2(TRACKERS);
  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam COUNT_W = HOST_W + 1;
  localparam LA_W = `DMSC_LA_W;
  localparam JOB_W = 2 + HOSTS + LA_W + 1 + TRACKER_W;
  localparam LEVEL_W = $clog2(TRACKERS + 1);

  // JOB QUEUE
  // Every tracker holds at most one job, so a queue of TRACKERS entries never fills. A job
  // with no target is dropped here, so its tracker may reuse the slot at once.
  wire job_push = s_job_valid & (|s_job_targets);
  wire job_direct;
  wire [JOB_W-1:0] job_in = {
    s_job_broadcast, s_job_back_invalidate, s_job_targets, s_job_la, s_job_op, s_job_tracker
  };
  wire queue_valid;
  wire [JOB_W-1:0] queue_data;
  wire queue_pop;
  // Ready and level are read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
  wire [LEVEL_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(TRACKERS)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(job_push & ~job_direct),
      .s_ready(queue_ready),
      .s_data(job_in),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data(queue_data),
      .level(queue_level)
  );

  // A job that finds the queue empty and the head free goes straight to the head.
  wire refill = queue_valid | job_direct;
  wire [JOB_W-1:0] refill_job = queue_valid ? queue_data : job_in;
  wire refill_broadcast = refill_job[JOB_W-1];
  wire refill_back_invalidate = refill_job[JOB_W-2];
  wire [HOSTS-1:0] refill_targets = refill_job[JOB_W-3-:HOSTS];
  wire [LA_W-1:0] refill_la = refill_job[TRACKER_W+1+:LA_W];
  wire refill_op = refill_job[TRACKER_W];
  wire [TRACKER_W-1:0] refill_tracker = refill_job[TRACKER_W-1:0];

  // HEAD JOB
  // The target mask is zero in an empty slot, so the mask alone says who still needs a snoop.
  reg head_valid_reg;
  reg head_op_reg;
  reg head_broadcast_reg;
  reg head_back_invalidate_reg;
  reg [TRACKER_W-1:0] head_tracker_reg;
  reg [LA_W-1:0] head_la_reg;
  reg [HOSTS-1:0] head_targets_reg;

  // SEND
  // Valid never depends on ready, so a crossbar may derive its ready from valid.
  wire [HOSTS-1:0] head_send = head_targets_reg & m_snp_ready;
  wire [HOSTS-1:0] head_left = head_targets_reg & ~head_send;
  wire head_live = head_valid_reg & (|head_left);

  assign m_snp_valid = head_targets_reg;
  assign m_snp_op    = head_op_reg;
  assign m_snp_la    = head_la_reg;

  reg [`DMSC_TRACKER_ID_W-1:0] snoop_tracker;
  always @* begin
    snoop_tracker = {`DMSC_TRACKER_ID_W{1'b0}};
    snoop_tracker[TRACKER_W-1:0] = head_tracker_reg;
  end
  assign m_snp_tracker = snoop_tracker;

  // REFILL
  // A retiring head is replaced from the queue in the same cycle, so jobs go out back to back.
  assign queue_pop = queue_valid & ~head_live;
  assign job_direct = job_push & ~queue_valid & ~head_live;

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg   <= 1'b0;
      head_targets_reg <= {HOSTS{1'b0}};
    end else if (head_live) begin
      head_targets_reg <= head_left;
    end else begin
      head_valid_reg   <= refill;
      head_targets_reg <= refill ? refill_targets : {HOSTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!head_live && refill) begin
      head_op_reg              <= refill_op;
      head_broadcast_reg       <= refill_broadcast;
      head_back_invalidate_reg <= refill_back_invalidate;
      head_tracker_reg         <= refill_tracker;
      head_la_reg              <= refill_la;
    end
  end

  // SNOOP COUNTS
  // The counts are registered, so the events trail the snoops by one cycle. One job is sent
  // at a time, so the broadcast and back-invalidation counts are the total or zero.
  reg [COUNT_W-1:0] sent_count;
  reg [COUNT_W-1:0] event_count_reg;
  reg [COUNT_W-1:0] broadcast_count_reg;
  reg [COUNT_W-1:0] back_invalidate_count_reg;
  integer host;

  always @* begin
    sent_count = {COUNT_W{1'b0}};
    for (host = 0; host < HOSTS; host = host + 1) begin
      sent_count = sent_count + {{(COUNT_W - 1) {1'b0}}, head_send[host]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      event_count_reg           <= {COUNT_W{1'b0}};
      broadcast_count_reg       <= {COUNT_W{1'b0}};
      back_invalidate_count_reg <= {COUNT_W{1'b0}};
    end else begin
      event_count_reg           <= sent_count;
      broadcast_count_reg       <= head_broadcast_reg ? sent_count : {COUNT_W{1'b0}};
      back_invalidate_count_reg <= head_back_invalidate_reg ? sent_count : {COUNT_W{1'b0}};
    end
  end

  assign event_snoop_sent           = event_count_reg;
  assign event_broadcast_sent       = broadcast_count_reg;
  assign event_back_invalidate_sent = back_invalidate_count_reg;

endmodule
