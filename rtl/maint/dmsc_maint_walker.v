// Maintenance walker of one slice: set scans, line actions on maintenance trackers, drains.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_maint_walker #(
    parameter SLICES         = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS     = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS     = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS       = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS       = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS       = `DMSC_CFG_TRACKERS,
    parameter MAINT_TRACKERS = `DMSC_CFG_MAINT_TRACKERS,
    parameter WRITE_SLOTS    = `DMSC_CFG_WRITE_TABLE,
    parameter QUEUE_DEPTH    = 4,
    parameter SCAN_WAYS      = (CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS
) (
    input clk,
    input rst,

    // ENGINE
    input  walk_start,
    input  walk_cache,
    output walk_done,
    output walk_phase,
    input  drain_start,
    output drain_done,

    // MAINTENANCE SHARE OF THE PIPELINE
    output                        m_op_valid,
    input                         m_op_ready,
    output                        m_op_scan,
    output [$clog2(TRACKERS)-1:0] m_op_tracker,
    output [      `DMSC_LA_W-1:0] m_op_la,

    // SCAN RESULTS AT P4
    input                                                                         s_scan_valid,
    input                                                                         s_scan_retry,
    input [((CACHE_SETS > DIR_SETS) ? $clog2(CACHE_SETS) : $clog2(DIR_SETS))-1:0] s_scan_set,
    input [                                                        SCAN_WAYS-1:0] s_scan_ways,
    input [                                             SCAN_WAYS*`DMSC_LA_W-1:0] s_scan_la,

    // MAINTENANCE TRACKERS
    input  [  MAINT_TRACKERS-1:0] maint_free,
    output                        m_alloc_valid,
    output [$clog2(TRACKERS)-1:0] m_alloc_index,
    output [      `DMSC_LA_W-1:0] m_alloc_la,

    // DRAIN SOURCES
    input [   TRACKERS-1:0] tracker_busy,
    input [WRITE_SLOTS-1:0] write_busy
);

  localparam LA_W = `DMSC_LA_W;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam MAINT_BASE = TRACKERS - MAINT_TRACKERS;
  localparam MAINT_W = (MAINT_TRACKERS > 1) ? $clog2(MAINT_TRACKERS) : 1;
  localparam WAY_W = (SCAN_WAYS > 1) ? $clog2(SCAN_WAYS) : 1;
  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam SET_W = (CACHE_SETS > DIR_SETS) ? $clog2(CACHE_SETS) : $clog2(DIR_SETS);
  localparam COUNT_W = SET_W + 1;
  localparam [COUNT_W-1:0] CACHE_COUNT = CACHE_SETS;
  localparam [COUNT_W-1:0] DIR_COUNT = DIR_SETS;
  localparam ENTRY_W = 1 + SCAN_WAYS + SCAN_WAYS * LA_W + SET_W;
  localparam LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam FLIGHT_W = 3;  // scans between P0 and P4, at most four

  // WALK
  reg walking_reg;
  reg cache_reg;
  reg [COUNT_W-1:0] set_reg;

  wire [COUNT_W-1:0] set_count = cache_reg ? CACHE_COUNT : DIR_COUNT;
  wire sets_left = walking_reg & (set_reg != set_count);

  // RESULT QUEUE
  // A queue slot is reserved for every scan in flight, so a result always has room. A scan
  // again after an error frees the slot of the entry that asked for it.
  reg [FLIGHT_W-1:0] flight_reg;
  wire [LEVEL_W-1:0] queue_level;
  // The reservation keeps the queue from filling, and the checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fifo_valid;
  wire fifo_ready;
  wire [ENTRY_W-1:0] fifo_out;
  wire queue_out_valid;
  wire queue_out_ready;
  wire [ENTRY_W-1:0] queue_out;
  wire push = s_scan_valid & (s_scan_retry | (s_scan_ways != {SCAN_WAYS{1'b0}}));
  wire [ LEVEL_W+FLIGHT_W-1:0] committed = {{FLIGHT_W{1'b0}}, queue_level} +
      {{LEVEL_W{1'b0}}, flight_reg};
  wire room = (committed < QUEUE_DEPTH[LEVEL_W+FLIGHT_W-1:0]);

  dmsc_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(queue_in_ready),
      .s_data ({s_scan_retry, s_scan_ways, s_scan_la, s_scan_set}),
      .m_valid(fifo_valid),
      .m_ready(fifo_ready),
      .m_data (fifo_out),
      .level  (queue_level)
  );

  // HEAD REGISTER
  // The head is read from a register, because the queue's read select was late for the
  // tracker allocation. The register refills in the cycle it empties and only adds room
  // behind the reserved queue.
  reg               head_valid_reg;
  reg [ENTRY_W-1:0] head_reg;

  assign fifo_ready = ~head_valid_reg | queue_out_ready;

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= 1'b0;
    end else if (fifo_ready) begin
      head_valid_reg <= fifo_valid;
    end
  end

  always @(posedge clk) begin
    if (fifo_ready && fifo_valid) begin
      head_reg <= fifo_out;
    end
  end

  assign queue_out_valid = head_valid_reg;
  assign queue_out = head_reg;

  wire                      head_retry = queue_out[ENTRY_W-1];
  wire [     SCAN_WAYS-1:0] head_ways = queue_out[SET_W+SCAN_WAYS*LA_W+:SCAN_WAYS];
  wire [SCAN_WAYS*LA_W-1:0] head_la = queue_out[SET_W+:SCAN_WAYS*LA_W];
  wire [         SET_W-1:0] head_set = queue_out[SET_W-1:0];

  // ACTIONS
  // Ways of the head entry are taken lowest first. Each gets a maintenance tracker in the
  // cycle it is armed, and the armed action waits for the maintenance share.
  reg  [     SCAN_WAYS-1:0] taken_reg;
  reg  [MAINT_TRACKERS-1:0] claimed_reg;
  wire                      armed_valid;
  wire                      armed_room;
  wire [     TRACKER_W-1:0] armed_tracker;
  wire [          LA_W-1:0] armed_la;
  wire [     SCAN_WAYS-1:0] ways_left = head_ways & ~taken_reg;
  wire [         WAY_W-1:0] way_index;
  wire                      way_found;
  wire [       MAINT_W-1:0] free_index;
  wire                      free_found;

  dmsc_priority_encode #(
      .N(SCAN_WAYS)
  ) u_way_encode (
      .request(ways_left),
      .index  (way_index),
      .found  (way_found)
  );

  // A tracker allocated in the previous cycle does not show as busy yet.
  dmsc_priority_encode #(
      .N(MAINT_TRACKERS)
  ) u_free_encode (
      .request(maint_free & ~claimed_reg),
      .index  (free_index),
      .found  (free_found)
  );

  // A head that is not a retry always has a way left, because an entry is queued only with a
  // way or as a retry and it leaves when its last way is armed. The arm therefore does not
  // wait for the way encode, whose found bit came late for the tracker allocation. Two
  // actions can be armed, so the arm waits for no ready of this cycle.
  wire head_action = queue_out_valid & ~head_retry;
  wire arm = head_action & free_found & armed_room;
  wire last_way = ((ways_left & ~({{(SCAN_WAYS - 1) {1'b0}}, 1'b1} << way_index)) ==
      {SCAN_WAYS{1'b0}});
  wire [TRACKER_W-1:0] arm_tracker = MAINT_BASE[TRACKER_W-1:0] +
      {{(TRACKER_W - MAINT_W) {1'b0}}, free_index};
  wire [LA_W-1:0] arm_la = head_la[way_index*LA_W+:LA_W];

  // ARMED ACTIONS
  dmsc_skid #(
      .WIDTH(TRACKER_W + LA_W)
  ) u_armed (
      .clk    (clk),
      .rst    (rst),
      .s_valid(arm),
      .s_ready(armed_room),
      .s_data ({arm_tracker, arm_la}),
      .m_valid(armed_valid),
      .m_ready(m_op_ready),
      .m_data ({armed_tracker, armed_la})
  );

  // SCANS
  // Actions go first, then a set found with an error is scanned again, then the walk.
  wire retry_scan = queue_out_valid & head_retry & ~armed_valid;
  wire walk_scan = sets_left & room & ~armed_valid & ~retry_scan;
  wire scan_valid = retry_scan | walk_scan;
  wire scan_issue = scan_valid & m_op_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LA_W+COUNT_W-1:0] walk_la_wide = {{LA_W{1'b0}}, set_reg} << SET_LSB;
  wire [LA_W+SET_W-1:0] retry_la_wide = {{LA_W{1'b0}}, head_set} << SET_LSB;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_out_ready = (arm & last_way) | (retry_scan & m_op_ready) |
      (queue_out_valid & ~head_retry & ~way_found);

  always @(posedge clk) begin
    if (rst) begin
      walking_reg <= 1'b0;
      cache_reg   <= 1'b0;
      set_reg     <= {COUNT_W{1'b0}};
      flight_reg  <= {FLIGHT_W{1'b0}};
      taken_reg   <= {SCAN_WAYS{1'b0}};
      claimed_reg <= {MAINT_TRACKERS{1'b0}};
    end else begin
      if (walk_start) begin
        walking_reg <= 1'b1;
        cache_reg   <= walk_cache;
        set_reg     <= {COUNT_W{1'b0}};
      end else if (walking_reg && !sets_left) begin
        walking_reg <= 1'b0;
      end else if (walk_scan && m_op_ready) begin
        set_reg <= set_reg + 1'b1;
      end

      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, scan_issue} -
          {{(FLIGHT_W - 1) {1'b0}}, s_scan_valid};

      if (queue_out_ready) begin
        taken_reg <= {SCAN_WAYS{1'b0}};
      end else if (arm) begin
        taken_reg <= taken_reg | ({{(SCAN_WAYS - 1) {1'b0}}, 1'b1} << way_index);
      end

      claimed_reg <= arm ? ({{(MAINT_TRACKERS - 1) {1'b0}}, 1'b1} << free_index) :
          {MAINT_TRACKERS{1'b0}};
    end
  end

  assign m_op_valid = armed_valid | scan_valid;
  assign m_op_scan = ~armed_valid;
  assign m_op_tracker = armed_tracker;
  assign m_op_la = armed_valid ? armed_la : retry_scan ? retry_la_wide[LA_W-1:0] :
      walk_la_wide[LA_W-1:0];

  assign m_alloc_valid = arm;
  assign m_alloc_index = arm_tracker;
  assign m_alloc_la = arm_la;

  // DRAIN
  // Every tracker and write busy at the pulse is waited for, and a slot drops out of the
  // snapshot in its first idle cycle, so reuse cannot hold the drain.
  reg [   TRACKERS-1:0] drain_trackers_reg;
  reg [WRITE_SLOTS-1:0] drain_writes_reg;

  always @(posedge clk) begin
    if (rst) begin
      drain_trackers_reg <= {TRACKERS{1'b0}};
      drain_writes_reg   <= {WRITE_SLOTS{1'b0}};
    end else if (drain_start) begin
      drain_trackers_reg <= tracker_busy;
      drain_writes_reg   <= write_busy;
    end else begin
      drain_trackers_reg <= drain_trackers_reg & tracker_busy;
      drain_writes_reg   <= drain_writes_reg & write_busy;
    end
  end

  assign drain_done = (drain_trackers_reg == {TRACKERS{1'b0}}) &
      (drain_writes_reg == {WRITE_SLOTS{1'b0}});

  // The phase stays set after the walk, while its last actions complete.
  assign walk_phase = cache_reg;

  // DONE
  assign walk_done = ~walking_reg & ~fifo_valid & ~queue_out_valid & ~armed_valid &
      (flight_reg == {FLIGHT_W{1'b0}}) & (claimed_reg == {MAINT_TRACKERS{1'b0}}) & (&maint_free);

endmodule
