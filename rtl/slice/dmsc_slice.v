// One cache and home slice: trackers, tag pipeline, line buffer, data array, snoops and memory requests.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_slice #(
    parameter HOSTS             = `DMSC_CFG_HOSTS,
    parameter POINTERS          = `DMSC_CFG_POINTERS,
    parameter SLICES            = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS        = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS        = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS          = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS          = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS          = `DMSC_CFG_TRACKERS,
    parameter EVICT_TRACKERS    = `DMSC_CFG_EVICT_TRACKERS,
    parameter MAINT_TRACKERS    = `DMSC_CFG_MAINT_TRACKERS,
    parameter TAG_BANKS         = `DMSC_CFG_TAG_BANKS,
    parameter VICTIM_LINES      = `DMSC_CFG_VICTIM_LINES,
    parameter WRITE_TABLE       = `DMSC_CFG_WRITE_TABLE,
    parameter FAILED_TABLE      = `DMSC_CFG_FAILED_TABLE,
    parameter CLASSES           = `DMSC_CFG_CLASSES,
    parameter PREFETCH_TRACKERS = `DMSC_CFG_PREFETCH_TRACKERS
) (
    input clk,
    input rst,
    input [`DMSC_SLICE_ID_W-1:0] slice_index,

    // REQUESTS
    input                        s_req_valid,
    output                       s_req_ready,
    input  [`DMSC_HOST_ID_W-1:0] s_req_host,
    input  [ `DMSC_REQ_OP_W-1:0] s_req_op,
    input                        s_req_prefetch,  // s_req_op is the prefetch code
    input  [    `DMSC_RID_W-1:0] s_req_rid,
    input  [     `DMSC_LA_W-1:0] s_req_la,
    input  [  `DMSC_CLASS_W-1:0] s_req_class,

    // COMPACK
    input                          s_ack_valid,
    input [   `DMSC_HOST_ID_W-1:0] s_ack_host,
    input [`DMSC_TRACKER_ID_W-1:0] s_ack_tracker,

    // SNOOP RESPONSES
    input                          s_snprsp_valid,
    input [   `DMSC_HOST_ID_W-1:0] s_snprsp_host,
    input [`DMSC_TRACKER_ID_W-1:0] s_snprsp_tracker,
    input                          s_snprsp_shared,
    input                          s_snprsp_data,
    input                          s_snprsp_removed,

    // HOST DATA BEATS
    input                           s_dat_valid,
    output                          s_dat_ready,
    input  [   `DMSC_HOST_ID_W-1:0] s_dat_host,
    input  [`DMSC_TRACKER_ID_W-1:0] s_dat_tracker,
    input                           s_dat_beat,
    input                           s_dat_kind,
    input  [  `DMSC_BEAT_WORDS-1:0] s_dat_poison,
    input  [ `DMSC_BEAT_MASK_W-1:0] s_dat_mask,
    input  [      `DMSC_BEAT_W-1:0] s_dat_data,

    // SNOOPS
    output [             HOSTS-1:0] m_snp_valid,
    input  [             HOSTS-1:0] m_snp_ready,
    output                          m_snp_op,
    output [`DMSC_TRACKER_ID_W-1:0] m_snp_tracker,
    output [        `DMSC_LA_W-1:0] m_snp_la,

    // RESPONSES
    output                          m_rsp_valid,
    input                           m_rsp_ready,
    output [   `DMSC_HOST_ID_W-1:0] m_rsp_host,
    output [   `DMSC_RSPO_OP_W-1:0] m_rsp_op,
    output [       `DMSC_RID_W-1:0] m_rsp_rid,
    output [`DMSC_TRACKER_ID_W-1:0] m_rsp_tracker,

    // READ DATA
    input  [             HOSTS-1:0] host_line_space,
    output                          m_dat_valid,
    input                           m_dat_ready,
    output [   `DMSC_HOST_ID_W-1:0] m_dat_host,
    output [       `DMSC_RID_W-1:0] m_dat_rid,
    output [`DMSC_TRACKER_ID_W-1:0] m_dat_tracker,
    output [     `DMSC_STATE_W-1:0] m_dat_state,
    output [  `DMSC_LINE_WORDS-1:0] m_dat_poison,
    output [      `DMSC_LINE_W-1:0] m_dat_data,

    // MEMORY READS
    output                        m_mrd_valid,
    input                         m_mrd_ready,
    output [      `DMSC_LA_W-1:0] m_mrd_la,
    output [ `DMSC_MEM_TAG_W-1:0] m_mrd_tag,
    output                        m_mrd_prefetch,
    input                         s_mrd_valid,
    output                        s_mrd_ready,
    input  [ `DMSC_MEM_TAG_W-1:0] s_mrd_tag,
    input  [    `DMSC_LINE_W-1:0] s_mrd_data,
    input  [`DMSC_LINE_WORDS-1:0] s_mrd_poison,
    input                         s_mrd_error,

    // MEMORY WRITES
    output                         m_mwr_valid,
    input                          m_mwr_ready,
    output [       `DMSC_LA_W-1:0] m_mwr_la,
    output [  `DMSC_MEM_TAG_W-1:0] m_mwr_tag,
    output [     `DMSC_LINE_W-1:0] m_mwr_data,
    output [`DMSC_LINE_MASK_W-1:0] m_mwr_strb,
    output [ `DMSC_LINE_WORDS-1:0] m_mwr_poison,
    input                          s_mwr_valid,
    input  [  `DMSC_MEM_TAG_W-1:0] s_mwr_tag,
    input                          s_mwr_error,

    // CONFIGURATION AND STATUS
    input  [HOSTS-1:0] host_enable_next,
    output             init_done,
    input              release_failed,

    // MAINTENANCE
    input  [`DMSC_MAINT_OP_W-1:0] maint_op,
    // Host IDs above the host count are refused by the registers.
    /* verilator lint_off UNUSEDSIGNAL */
    input  [ `DMSC_HOST_ID_W-1:0] maint_host,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [      `DMSC_LA_W-1:0] maint_start_la,
    input  [      `DMSC_LA_W-1:0] maint_end_la,
    input                         walk_start,
    input                         walk_cache,
    output                        walk_done,
    input                         drain_start,
    output                        drain_done,
    input                         close_valid,
    input  [ `DMSC_HOST_ID_W-1:0] close_host,

    // WAY PARTITIONING AND CHARGES
    input  [  CLASSES*CACHE_WAYS-1:0] class_way_mask,
    output                            charge_valid,
    output [       `DMSC_CLASS_W-1:0] charge_class,
    output [`DMSC_CHARGE_LINES_W-1:0] charge_lines,

    // EVENTS
    // Counts of snoops sent in the cycle, HOST_W + 1 bits each.
    output                                       event_hit,
    output                                       event_miss,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_snoop,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_broadcast,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1):0] event_back_invalidate,
    output                                       event_evict,
    output                                       event_poison_read,

    // PREFETCH EVENTS
    output [1:0] pf_drop_slice,
    output [1:0] pf_drop_order,
    output [1:0] pf_filled,
    output       pf_drop_outcome,
    output       pf_useful,
    output       pf_unused,

    // ERRORS, ONE REPORT PER CHANNEL
    output [   `DMSC_ERROR_CHANNELS-1:0] error_valid,
    output [ `DMSC_ERROR_CHANNELS*4-1:0] error_type,
    output [`DMSC_ERROR_CHANNELS*42-1:0] error_la,
    output [ `DMSC_ERROR_CHANNELS*8-1:0] error_syndrome,
    output [`DMSC_ERROR_CHANNELS*16-1:0] error_set,
    output [ `DMSC_ERROR_CHANNELS*4-1:0] error_way
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam GROUPS = `DMSC_TRACKER_GROUPS(TRACKERS);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam DWAY_W = $clog2(DIR_WAYS);
  localparam LA_W = `DMSC_LA_W;
  localparam OP_W = `DMSC_REQ_OP_W;
  localparam LINE_W = `DMSC_LINE_W;
  localparam MASK_W = `DMSC_LINE_MASK_W;
  localparam WORDS = `DMSC_LINE_WORDS;
  localparam DATA_BANKS = (CACHE_SETS >= 8) ? 8 : CACHE_SETS;
  localparam UPDATE_SLOTS = 8;
  localparam BWQ_COUNT_W = $clog2(UPDATE_SLOTS + 1);
  localparam [3:0] ERROR_PROTOCOL = 4'd10;

  // PIPE SOURCES
  wire                 new_valid;
  wire                 new_ready;
  wire [TRACKER_W-1:0] new_tracker;
  wire [     OP_W-1:0] new_op;
  wire [   HOST_W-1:0] new_host;
  wire [     LA_W-1:0] new_la;
  wire                 cont_valid;
  wire                 cont_ready;
  wire [TRACKER_W-1:0] cont_tracker;
  wire                 cont_kind;
  wire [     OP_W-1:0] cont_op;
  wire                 cont_evict;
  wire [   HOST_W-1:0] cont_host;
  wire [     LA_W-1:0] cont_la;
  wire                 cont_record_valid;
  wire [   DWAY_W-1:0] cont_record_way;
  wire                 cont_merge;
  wire                 cont_refetch;
  wire                 cont_rewrite;
  wire                 cont_probe;
  wire [    HOSTS-1:0] cont_live;
  wire                 cont_poison;
  wire                 cont_forget;
  wire                 pf_valid;
  wire                 pf_ready;
  wire [TRACKER_W-1:0] pf_tracker;
  wire [   HOST_W-1:0] pf_host;
  wire [     LA_W-1:0] pf_la;
  wire                 maint_valid;
  wire                 maint_ready;
  wire                 maint_scan;
  wire [TRACKER_W-1:0] maint_tracker;
  wire [     LA_W-1:0] maint_la;

  // MAINTENANCE WALK
  localparam SCAN_WAYS = (CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS;
  localparam SCAN_SET_W = (CACHE_SETS > DIR_SETS) ? $clog2(CACHE_SETS) : $clog2(DIR_SETS);
  wire walk_phase_cache;
  wire scan_valid;
  wire scan_retry;
  wire [SCAN_SET_W-1:0] scan_set;
  wire [SCAN_WAYS-1:0] scan_ways;
  wire [SCAN_WAYS*LA_W-1:0] scan_la;
  wire [MAINT_TRACKERS-1:0] maint_free;
  wire maint_alloc_valid;
  wire [TRACKER_W-1:0] maint_alloc_index;
  wire [LA_W-1:0] maint_alloc_la;
  wire [TRACKERS-1:0] tracker_busy;
  wire [TRACKERS-1:0] tracker_poison;
  wire [WRITE_TABLE-1:0] write_busy;
  wire p1_failed;
  wire failed_overflow;
  wire whole_valid;
  wire [LA_W-1:0] whole_la;

  // COMPARE AND ORDERING
  wire p1_valid;
  wire [LA_W-1:0] p1_la;
  wire [TRACKER_W-1:0] p1_tracker;
  wire p2_chain_hit;
  wire [TRACKER_W-1:0] p2_chain_index;
  wire [CACHE_WAYS-1:0] p2_cache_pending;
  wire [DIR_WAYS-1:0] p2_dir_recorded;
  wire [DIR_WAYS-1:0] p2_dir_held;
  wire order_valid;
  wire [TRACKER_W-1:0] order_tracker;
  wire order_join;
  wire [TRACKER_W-1:0] order_predecessor;
  wire order_drop;
  wire order_takeover;
  wire p2_chain_takeable;
  wire [TRACKERS-1:0] p2_takeable_tail;
  wire p2_read_first;
  wire [CACHE_WAYS-1:0] p2_prefetch_pending;
  wire handover_valid;
  wire [TRACKER_W-1:0] handover_from;
  wire [TRACKER_W-1:0] handover_to;
  wire [1:0] fill_hold_valid;
  wire [2*TRACKER_W-1:0] fill_hold_tracker;
  wire p3_order_dropped;
  wire [2:0] kill_valid;
  wire [3*TRACKER_W-1:0] kill_tracker;

  // DECISION
  wire dec_valid;
  wire [TRACKER_W-1:0] dec_tracker;
  wire dec_kind;
  wire dec_replay;
  wire dec_rerun;
  wire [HOSTS-1:0] dec_snoop_targets;
  wire dec_fill;
  wire dec_read_data;
  wire [`DMSC_STATE_W-1:0] dec_grant;
  wire dec_rsp_valid;
  wire [`DMSC_RSPO_OP_W-1:0] dec_rsp_op;
  wire dec_rsp_after;
  wire dec_write_data;
  wire dec_write_feed;
  wire dec_write_merge;
  wire dec_ack;
  wire dec_record_valid;
  wire [DWAY_W-1:0] dec_record_way;
  wire dec_pending_valid;
  wire [CWAY_W-1:0] dec_pending_way;
  wire dec_defer;
  wire dec_probe;
  wire dec_reserve;
  wire [DWAY_W-1:0] dec_reserve_way;
  wire dec_owner;
  wire dec_poison;
  wire evict_alloc_valid;
  wire [TRACKER_W-1:0] evict_alloc_index;
  wire [LA_W-1:0] evict_alloc_la;
  wire [HOSTS-1:0] evict_alloc_targets;
  wire evict_alloc_owner;
  wire evict_alloc_defer;
  wire [DWAY_W-1:0] evict_alloc_way;
  wire [EVICT_TRACKERS-1:0] evict_free;
  wire [EVICT_TRACKERS-1:0] evict_held;

  // RESOURCES
  wire victim_available;
  wire victim_reserve;
  wire [BWQ_COUNT_W-1:0] bwq_free;

  // SNOOP JOBS AND MISSES
  wire job_valid;
  wire [TRACKER_W-1:0] job_tracker;
  wire job_op;
  wire [LA_W-1:0] job_la;
  wire [HOSTS-1:0] job_targets;
  wire job_broadcast;
  wire job_back_invalidate;
  wire miss_valid;
  wire [TRACKER_W-1:0] miss_tracker;
  wire [LA_W-1:0] miss_la;

  // DATA ARRAY
  wire cmd_valid;
  wire cmd_write;
  wire [CSET_W-1:0] cmd_set;
  wire [CWAY_W-1:0] cmd_way;
  wire [TRACKER_W-1:0] cmd_tag;
  wire rd_valid;
  // The pipeline carries its own context to P7, so the pass-through tag is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRACKER_W-1:0] rd_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_W-1:0] rd_data;
  wire [WORDS-1:0] rd_poison;
  wire [WORDS-1:0] rd_single;
  wire [WORDS-1:0] rd_double;
  wire [WORDS*8-1:0] rd_syndromes;
  wire [GROUPS*WORDS-1:0] rd_double_group;

  // P6 AND P7 LINE BUFFER
  wire p6_read;
  wire [TRACKER_W-1:0] p6_index;
  wire [LINE_W-1:0] lb_data;
  wire [MASK_W-1:0] lb_mask;
  wire [WORDS-1:0] lb_poison;
  wire p7_done_valid;
  wire [TRACKER_W-1:0] p7_done_tracker;
  wire p7_data_valid;
  wire p7_bypass;
  wire [GROUPS-1:0] p7_data_group;
  wire [GROUPS-1:0] p7_refetch_group;
  wire [GROUPS-1:0] p7_rewrite_group;
  wire [LINE_W-1:0] p7_data;
  wire [WORDS-1:0] p7_poison;
  wire victim_valid;
  wire [LA_W-1:0] victim_la;
  wire [LINE_W-1:0] victim_data;
  wire [MASK_W-1:0] victim_strb;
  wire [WORDS-1:0] victim_poison;
  wire p7_bwq_valid;
  wire [CSET_W-1:0] p7_bwq_set;
  wire [CWAY_W-1:0] p7_bwq_way;
  wire [TRACKER_W-1:0] p7_bwq_tag;
  wire [LINE_W-1:0] p7_bwq_data;
  wire [WORDS-1:0] p7_bwq_poison;

  // BEATS, FILLS AND FEEDS
  wire beat_head_valid;
  wire [`DMSC_HOST_ID_W-1:0] beat_head_host;
  wire [`DMSC_TRACKER_ID_W-1:0] beat_head_tracker;
  wire beat_head_beat;
  wire beat_head_kind;
  wire beat_head_ok;
  wire beat_win;
  wire beat_dropped;
  wire fill_valid;
  wire fill_ready;
  wire [TRACKER_W-1:0] fill_tracker;
  wire mem_fill_valid;
  wire [TRACKER_W-1:0] fill_origin;  // the read's own tracker, the prefetch's after a handover
  wire [LINE_W-1:0] fill_data;
  wire [WORDS-1:0] fill_poison;
  wire fill_taken;
  wire [TRACKER_W-1:0] fill_index;
  wire fill_to_cache;
  wire feed_pushed;
  wire [TRACKER_W-1:0] feed_pushed_index;
  wire feed_request;
  wire [TRACKER_W-1:0] feed_index;
  wire send_request;
  wire [TRACKER_W-1:0] send_index;
  wire send_grant;
  wire bwq_valid;
  wire bwq_ready;
  wire [CSET_W-1:0] bwq_set;
  wire [CWAY_W-1:0] bwq_way;
  wire [TRACKER_W-1:0] bwq_tag;
  wire [LINE_W-1:0] bwq_data;
  wire [WORDS-1:0] bwq_poison;
  wire bwq_done_valid;
  wire [TRACKER_W-1:0] bwq_done_tag;
  wire [3:0] update_free;

  // SEND STATE
  wire [TRACKERS-1:0] send_data_ready;
  wire [TRACKERS-1:0] send_rsp_ready;
  wire [TRACKERS-1:0] send_fill_ready;
  wire fill_sent;
  wire [TRACKERS-1:0] feed_ready;
  wire data_sent;
  wire [TRACKER_W-1:0] data_sent_index;
  wire rsp_sent;
  wire [TRACKER_W-1:0] rsp_sent_index;
  wire data_delivered;
  wire [TRACKER_W-1:0] data_delivered_index;
  wire rsp_delivered;
  wire [TRACKER_W-1:0] rsp_delivered_index;
  wire bypass_sent;
  wire [TRACKERS*HOST_W-1:0] tracker_host;
  wire [TRACKERS*`DMSC_RID_W-1:0] tracker_rid;
  wire [TRACKERS*`DMSC_STATE_W-1:0] tracker_grant;
  wire [TRACKERS*`DMSC_RSPO_OP_W-1:0] tracker_rsp_op;
  wire [TRACKERS-1:0] tracker_locked;
  wire [TRACKERS-1:0] tracker_fill_cache;
  wire [TRACKERS*CWAY_W-1:0] tracker_way;
  wire [TRACKERS*CSET_W-1:0] tracker_set;

  // ERRORS, DATA AND TAG CHANNELS
  wire [1:0] pipe_error_valid;
  wire [7:0] pipe_error_type;
  wire [83:0] pipe_error_la;
  wire [15:0] pipe_error_syndrome;
  wire [31:0] pipe_error_set;
  wire [7:0] pipe_error_way;
  wire protocol_error;
  wire [1:0] protocol_error_count;
  wire [LA_W-1:0] protocol_error_la;

  // MAINTENANCE WALKER
  dmsc_maint_walker #(
      .SLICES        (SLICES),
      .CACHE_WAYS    (CACHE_WAYS),
      .CACHE_SETS    (CACHE_SETS),
      .DIR_WAYS      (DIR_WAYS),
      .DIR_SETS      (DIR_SETS),
      .TRACKERS      (TRACKERS),
      .MAINT_TRACKERS(MAINT_TRACKERS),
      .WRITE_SLOTS   (WRITE_TABLE)
  ) u_walker (
      .clk          (clk),
      .rst          (rst),
      .walk_start   (walk_start),
      .walk_cache   (walk_cache),
      .walk_done    (walk_done),
      .walk_phase   (walk_phase_cache),
      .drain_start  (drain_start),
      .drain_done   (drain_done),
      .m_op_valid   (maint_valid),
      .m_op_ready   (maint_ready),
      .m_op_scan    (maint_scan),
      .m_op_tracker (maint_tracker),
      .m_op_la      (maint_la),
      .s_scan_valid (scan_valid),
      .s_scan_retry (scan_retry),
      .s_scan_set   (scan_set),
      .s_scan_ways  (scan_ways),
      .s_scan_la    (scan_la),
      .maint_free   (maint_free),
      .m_alloc_valid(maint_alloc_valid),
      .m_alloc_index(maint_alloc_index),
      .m_alloc_la   (maint_alloc_la),
      .tracker_busy (tracker_busy),
      .write_busy   (write_busy)
  );

  // CLASS TABLE
  // The slice keeps its own registered copy of the way masks, which a pass reads at P2.
  wire [     `DMSC_CLASS_W-1:0] p2_class;
  wire                          p2_no_allocate;
  wire                          dec_no_allocate;
  wire [     `DMSC_CLASS_W-1:0] evict_alloc_class;
  reg  [CLASSES*CACHE_WAYS-1:0] class_table_reg;

  always @(posedge clk) begin
    if (rst) begin
      class_table_reg <= {(CLASSES * CACHE_WAYS) {1'b1}};
    end else begin
      class_table_reg <= class_way_mask;
    end
  end

  // CHARGE OUTPUT
  wire                            pipe_charge_valid;
  wire [       `DMSC_CLASS_W-1:0] pipe_charge_class;
  wire [`DMSC_CHARGE_LINES_W-1:0] pipe_charge_lines;
  reg                             charge_valid_reg;
  reg  [       `DMSC_CLASS_W-1:0] charge_class_reg;
  reg  [`DMSC_CHARGE_LINES_W-1:0] charge_lines_reg;

  always @(posedge clk) begin
    if (rst) begin
      charge_valid_reg <= 1'b0;
      charge_class_reg <= {`DMSC_CLASS_W{1'b0}};
      charge_lines_reg <= {`DMSC_CHARGE_LINES_W{1'b0}};
    end else begin
      charge_valid_reg <= pipe_charge_valid;
      charge_class_reg <= pipe_charge_class;
      charge_lines_reg <= pipe_charge_valid ? pipe_charge_lines : {`DMSC_CHARGE_LINES_W{1'b0}};
    end
  end

  assign charge_valid = charge_valid_reg;
  assign charge_class = charge_class_reg;
  assign charge_lines = charge_lines_reg;

  // INVALIDATE RANGE BUSY
  // A prefetch that reaches P3 from the directory walk of an invalidate range command to the
  // drain after its cache walk is dropped, so the command leaves no line of its range cached.
  reg invalidate_busy_reg;
  reg invalidate_cache_reg;  // the command's cache walk has started

  always @(posedge clk) begin
    if (rst) begin
      invalidate_busy_reg  <= 1'b0;
      invalidate_cache_reg <= 1'b0;
    end else if (walk_start && !walk_cache && maint_op == `DMSC_MAINT_INVALIDATE) begin
      invalidate_busy_reg  <= 1'b1;
      invalidate_cache_reg <= 1'b0;
    end else if (walk_start && walk_cache) begin
      invalidate_cache_reg <= invalidate_busy_reg;
    end else if (drain_done && invalidate_cache_reg) begin
      invalidate_busy_reg  <= 1'b0;
      invalidate_cache_reg <= 1'b0;
    end
  end

  // PREFETCH EVENT OUTPUT
  wire                pf_budget_drop;
  wire                pf_age_drop;
  wire                pf_fill_event;
  wire                pipe_pf_drop;
  wire                pipe_pf_useful;
  wire                pipe_pf_unused;
  wire [TRACKERS-1:0] tracker_prefetch;
  reg  [         1:0] pf_drop_slice_reg;
  reg  [         1:0] pf_drop_order_reg;
  reg  [         1:0] pf_filled_reg;
  reg                 pf_drop_outcome_reg;
  reg                 pf_useful_reg;
  reg                 pf_unused_reg;

  always @(posedge clk) begin
    if (rst) begin
      pf_drop_slice_reg   <= 2'd0;
      pf_drop_order_reg   <= 2'd0;
      pf_filled_reg       <= 2'd0;
      pf_drop_outcome_reg <= 1'b0;
      pf_useful_reg       <= 1'b0;
      pf_unused_reg       <= 1'b0;
    end else begin
      pf_drop_slice_reg <= {1'b0, pf_budget_drop} + {1'b0, pf_age_drop};
      pf_drop_order_reg   <= {1'b0, order_drop} + {1'b0, kill_valid[0]} +
          {1'b0, kill_valid[1] & ~p3_order_dropped} + {1'b0, kill_valid[2]};
      pf_filled_reg <= {1'b0, pf_fill_event} + {1'b0, handover_valid};
      pf_drop_outcome_reg <= pipe_pf_drop;
      pf_useful_reg <= pipe_pf_useful;
      pf_unused_reg <= pipe_pf_unused;
    end
  end

  assign pf_drop_slice   = pf_drop_slice_reg;
  assign pf_drop_order   = pf_drop_order_reg;
  assign pf_filled       = pf_filled_reg;
  assign pf_drop_outcome = pf_drop_outcome_reg;
  assign pf_useful       = pf_useful_reg;
  assign pf_unused       = pf_unused_reg;


  // TRACKER
  dmsc_tracker #(
      .SLICES           (SLICES),
      .HOSTS            (HOSTS),
      .CACHE_WAYS       (CACHE_WAYS),
      .CACHE_SETS       (CACHE_SETS),
      .DIR_WAYS         (DIR_WAYS),
      .DIR_SETS         (DIR_SETS),
      .TRACKERS         (TRACKERS),
      .EVICT_TRACKERS   (EVICT_TRACKERS),
      .MAINT_TRACKERS   (MAINT_TRACKERS),
      .PREFETCH_TRACKERS(PREFETCH_TRACKERS)
  ) u_tracker (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (init_done),
      .s_req_valid         (s_req_valid),
      .s_req_ready         (s_req_ready),
      .s_req_host          (s_req_host),
      .s_req_op            (s_req_op),
      .s_req_prefetch      (s_req_prefetch),
      .s_req_rid           (s_req_rid),
      .s_req_la            (s_req_la),
      .s_req_class         (s_req_class),
      .s_ack_valid         (s_ack_valid),
      .s_ack_host          (s_ack_host),
      .s_ack_tracker       (s_ack_tracker),
      .s_snprsp_valid      (s_snprsp_valid),
      .s_snprsp_host       (s_snprsp_host),
      .s_snprsp_tracker    (s_snprsp_tracker),
      .s_snprsp_shared     (s_snprsp_shared),
      .s_snprsp_data       (s_snprsp_data),
      .s_snprsp_removed    (s_snprsp_removed),
      .maint_alloc_valid   (maint_alloc_valid),
      .maint_alloc_index   (maint_alloc_index),
      .maint_alloc_la      (maint_alloc_la),
      .maint_issue         (maint_valid & maint_ready & ~maint_scan),
      .maint_issue_tracker (maint_tracker),
      .maint_free          (maint_free),
      .tracker_busy        (tracker_busy),
      .tracker_poison      (tracker_poison),
      .close_valid         (close_valid),
      .close_host          (close_host),
      .beat_head_valid     (beat_head_valid),
      .beat_head_host      (beat_head_host),
      .beat_head_tracker   (beat_head_tracker),
      .beat_head_beat      (beat_head_beat),
      .beat_head_kind      (beat_head_kind),
      .beat_head_ok        (beat_head_ok),
      .beat_win            (beat_win),
      .beat_dropped        (beat_dropped),
      .fill_taken          (fill_taken),
      .fill_index          (fill_index),
      .fill_to_cache       (fill_to_cache),
      .fill_poisoned       (|fill_poison),
      .fill_origin         (fill_origin),
      .feed_pushed         (feed_pushed),
      .feed_pushed_index   (feed_pushed_index),
      .update_pushed       (p7_bwq_valid),
      .update_pushed_index (p7_bwq_tag),
      .bank_done           (bwq_done_valid),
      .bank_done_index     (bwq_done_tag),
      .m_new_valid         (new_valid),
      .m_new_ready         (new_ready),
      .m_new_tracker       (new_tracker),
      .m_new_op            (new_op),
      .m_new_host          (new_host),
      .m_new_la            (new_la),
      .m_cont_valid        (cont_valid),
      .m_cont_ready        (cont_ready),
      .m_cont_tracker      (cont_tracker),
      .m_cont_kind         (cont_kind),
      .m_cont_op           (cont_op),
      .m_cont_evict        (cont_evict),
      .m_cont_host         (cont_host),
      .m_cont_la           (cont_la),
      .m_cont_record_valid (cont_record_valid),
      .m_cont_record_way   (cont_record_way),
      .m_cont_merge        (cont_merge),
      .m_cont_refetch      (cont_refetch),
      .m_cont_rewrite      (cont_rewrite),
      .m_cont_probe        (cont_probe),
      .m_cont_poison       (cont_poison),
      .m_cont_forget       (cont_forget),
      .m_cont_live         (cont_live),
      .m_pf_valid          (pf_valid),
      .m_pf_ready          (pf_ready),
      .m_pf_tracker        (pf_tracker),
      .m_pf_host           (pf_host),
      .m_pf_la             (pf_la),
      .tracker_prefetch    (tracker_prefetch),
      .pf_budget_drop      (pf_budget_drop),
      .pf_age_drop         (pf_age_drop),
      .pf_filled           (pf_fill_event),
      .p1_valid            (p1_valid),
      .p1_la               (p1_la),
      .p1_tracker          (p1_tracker),
      .p2_chain_hit        (p2_chain_hit),
      .p2_chain_index      (p2_chain_index),
      .p2_cache_pending    (p2_cache_pending),
      .p2_chain_takeable   (p2_chain_takeable),
      .p2_takeable_tail    (p2_takeable_tail),
      .p2_prefetch_pending (p2_prefetch_pending),
      .p2_dir_recorded     (p2_dir_recorded),
      .p2_dir_held         (p2_dir_held),
      .p2_class            (p2_class),
      .p2_no_allocate      (p2_no_allocate),
      .order_valid         (order_valid),
      .order_tracker       (order_tracker),
      .order_join          (order_join),
      .order_predecessor   (order_predecessor),
      .order_drop          (order_drop),
      .order_takeover      (order_takeover),
      .handover_valid      (handover_valid),
      .handover_from       (handover_from),
      .kill_valid          (kill_valid),
      .kill_tracker        (kill_tracker),
      .dec_valid           (dec_valid),
      .dec_tracker         (dec_tracker),
      .dec_kind            (dec_kind),
      .dec_replay          (dec_replay),
      .dec_rerun           (dec_rerun),
      .dec_snoop_targets   (dec_snoop_targets),
      .dec_fill            (dec_fill),
      .dec_read_data       (dec_read_data),
      .dec_grant           (dec_grant),
      .dec_rsp_valid       (dec_rsp_valid),
      .dec_rsp_op          (dec_rsp_op),
      .dec_rsp_after       (dec_rsp_after),
      .dec_write_data      (dec_write_data),
      .dec_write_feed      (dec_write_feed),
      .dec_write_merge     (dec_write_merge),
      .dec_ack             (dec_ack),
      .dec_record_valid    (dec_record_valid),
      .dec_record_way      (dec_record_way),
      .dec_pending_valid   (dec_pending_valid),
      .dec_pending_way     (dec_pending_way),
      .dec_defer           (dec_defer),
      .dec_probe           (dec_probe),
      .dec_reserve         (dec_reserve),
      .dec_reserve_way     (dec_reserve_way),
      .dec_owner           (dec_owner),
      .dec_poison          (dec_poison),
      .dec_no_allocate     (dec_no_allocate),
      .evict_alloc_valid   (evict_alloc_valid),
      .evict_alloc_index   (evict_alloc_index),
      .evict_alloc_la      (evict_alloc_la),
      .evict_alloc_targets (evict_alloc_targets),
      .evict_alloc_owner   (evict_alloc_owner),
      .evict_alloc_defer   (evict_alloc_defer),
      .evict_alloc_way     (evict_alloc_way),
      .evict_alloc_class   (evict_alloc_class),
      .evict_free          (evict_free),
      .evict_held          (evict_held),
      .p6_done_valid       (p7_done_valid),
      .p6_done_tracker     (p7_done_tracker),
      .p6_data_group       (p7_data_group),
      .p6_refetch_group    (p7_refetch_group),
      .p6_rewrite_group    (p7_rewrite_group),
      .bypass_sent         (bypass_sent),
      .fill_sent           (fill_sent),
      .send_data_ready     (send_data_ready),
      .send_fill_ready     (send_fill_ready),
      .send_rsp_ready      (send_rsp_ready),
      .feed_ready          (feed_ready),
      .data_sent           (data_sent),
      .data_sent_index     (data_sent_index),
      .data_delivered      (data_delivered),
      .data_delivered_index(data_delivered_index),
      .rsp_sent            (rsp_sent),
      .rsp_sent_index      (rsp_sent_index),
      .rsp_delivered       (rsp_delivered),
      .rsp_delivered_index (rsp_delivered_index),
      .tracker_host        (tracker_host),
      .tracker_rid         (tracker_rid),
      .tracker_grant       (tracker_grant),
      .tracker_rsp_op      (tracker_rsp_op),
      .tracker_locked      (tracker_locked),
      .tracker_fill_cache  (tracker_fill_cache),
      .tracker_way         (tracker_way),
      .tracker_set         (tracker_set),
      .protocol_error      (protocol_error),
      .protocol_error_count(protocol_error_count),
      .protocol_error_la   (protocol_error_la)
  );

  // TAG PIPELINE
  dmsc_tag_pipe #(
      .SLICES        (SLICES),
      .HOSTS         (HOSTS),
      .POINTERS      (POINTERS),
      .CACHE_WAYS    (CACHE_WAYS),
      .CACHE_SETS    (CACHE_SETS),
      .DIR_WAYS      (DIR_WAYS),
      .DIR_SETS      (DIR_SETS),
      .TRACKERS      (TRACKERS),
      .EVICT_TRACKERS(EVICT_TRACKERS),
      .MAINT_TRACKERS(MAINT_TRACKERS),
      .TAG_BANKS     (TAG_BANKS),
      .VICTIM_LINES  (VICTIM_LINES),
      .CLASSES       (CLASSES),
      .BWQ_SLOTS     (UPDATE_SLOTS)
  ) u_tag_pipe (
      .clk                  (clk),
      .rst                  (rst),
      .slice_index          (slice_index),
      .host_enable_next     (host_enable_next),
      .init_done            (init_done),
      .s_cont_valid         (cont_valid),
      .s_cont_ready         (cont_ready),
      .s_cont_tracker       (cont_tracker),
      .s_cont_kind          (cont_kind),
      .s_cont_op            (cont_op),
      .s_cont_evict         (cont_evict),
      .s_cont_host          (cont_host),
      .s_cont_la            (cont_la),
      .s_cont_record_valid  (cont_record_valid),
      .s_cont_record_way    (cont_record_way),
      .s_cont_merge         (cont_merge),
      .s_cont_refetch       (cont_refetch),
      .s_cont_rewrite       (cont_rewrite),
      .s_cont_probe         (cont_probe),
      .s_cont_poison        (cont_poison),
      .s_cont_forget        (cont_forget),
      .p1_failed            (p1_failed),
      .failed_overflow      (failed_overflow),
      .s_cont_live          (cont_live),
      .s_maint_valid        (maint_valid),
      .s_maint_ready        (maint_ready),
      .s_maint_scan         (maint_scan),
      .s_maint_tracker      (maint_tracker),
      .s_maint_la           (maint_la),
      .maint_op             (maint_op),
      .maint_cache          (walk_phase_cache),
      .maint_host           (maint_host[HOST_W-1:0]),
      .maint_start_la       (maint_start_la),
      .maint_end_la         (maint_end_la),
      .invalidate_busy      (invalidate_busy_reg),
      .m_scan_valid         (scan_valid),
      .m_scan_retry         (scan_retry),
      .m_scan_set           (scan_set),
      .m_scan_ways          (scan_ways),
      .m_scan_la            (scan_la),
      .s_new_valid          (new_valid),
      .s_new_ready          (new_ready),
      .s_new_tracker        (new_tracker),
      .s_new_op             (new_op),
      .s_new_host           (new_host),
      .s_new_la             (new_la),
      .s_pf_valid           (pf_valid),
      .s_pf_ready           (pf_ready),
      .s_pf_tracker         (pf_tracker),
      .s_pf_host            (pf_host),
      .s_pf_la              (pf_la),
      .class_way_mask       (class_table_reg),
      .victim_available     (victim_available),
      .victim_reserve       (victim_reserve),
      .evict_free           (evict_free),
      .evict_held           (evict_held),
      .bwq_free             (bwq_free),
      .p1_valid             (p1_valid),
      .p1_la                (p1_la),
      .p1_tracker           (p1_tracker),
      .p2_chain_hit         (p2_chain_hit),
      .p2_chain_index       (p2_chain_index),
      .p2_cache_pending     (p2_cache_pending),
      .p2_chain_takeable    (p2_chain_takeable),
      .p2_prefetch_pending  (p2_prefetch_pending),
      .p2_dir_recorded      (p2_dir_recorded),
      .p2_dir_held          (p2_dir_held),
      .p2_class             (p2_class),
      .p2_no_allocate       (p2_no_allocate),
      .order_valid          (order_valid),
      .order_tracker        (order_tracker),
      .order_join           (order_join),
      .order_predecessor    (order_predecessor),
      .order_drop           (order_drop),
      .order_takeover       (order_takeover),
      .p2_read_first        (p2_read_first),
      .handover_valid       (handover_valid),
      .handover_from        (handover_from),
      .handover_to          (handover_to),
      .fill_hold_valid      (fill_hold_valid),
      .fill_hold_tracker    (fill_hold_tracker),
      .p3_order_dropped     (p3_order_dropped),
      .kill_valid           (kill_valid),
      .kill_tracker         (kill_tracker),
      .dec_valid            (dec_valid),
      .dec_tracker          (dec_tracker),
      .dec_kind             (dec_kind),
      .dec_replay           (dec_replay),
      .dec_rerun            (dec_rerun),
      .dec_snoop_targets    (dec_snoop_targets),
      .dec_fill             (dec_fill),
      .dec_read_data        (dec_read_data),
      .dec_grant            (dec_grant),
      .dec_rsp_valid        (dec_rsp_valid),
      .dec_rsp_op           (dec_rsp_op),
      .dec_rsp_after        (dec_rsp_after),
      .dec_write_data       (dec_write_data),
      .dec_write_feed       (dec_write_feed),
      .dec_write_merge      (dec_write_merge),
      .dec_ack              (dec_ack),
      .dec_record_valid     (dec_record_valid),
      .dec_record_way       (dec_record_way),
      .dec_pending_valid    (dec_pending_valid),
      .dec_pending_way      (dec_pending_way),
      .dec_defer            (dec_defer),
      .dec_probe            (dec_probe),
      .dec_reserve          (dec_reserve),
      .dec_reserve_way      (dec_reserve_way),
      .dec_owner            (dec_owner),
      .dec_poison           (dec_poison),
      .dec_no_allocate      (dec_no_allocate),
      .evict_alloc_valid    (evict_alloc_valid),
      .evict_alloc_index    (evict_alloc_index),
      .evict_alloc_la       (evict_alloc_la),
      .evict_alloc_targets  (evict_alloc_targets),
      .evict_alloc_owner    (evict_alloc_owner),
      .evict_alloc_defer    (evict_alloc_defer),
      .evict_alloc_way      (evict_alloc_way),
      .evict_alloc_class    (evict_alloc_class),
      .m_job_valid          (job_valid),
      .m_job_tracker        (job_tracker),
      .m_job_op             (job_op),
      .m_job_la             (job_la),
      .m_job_targets        (job_targets),
      .m_job_broadcast      (job_broadcast),
      .m_job_back_invalidate(job_back_invalidate),
      .m_miss_valid         (miss_valid),
      .m_miss_tracker       (miss_tracker),
      .m_miss_la            (miss_la),
      .charge_valid         (pipe_charge_valid),
      .charge_class         (pipe_charge_class),
      .charge_lines         (pipe_charge_lines),
      .m_cmd_valid          (cmd_valid),
      .m_cmd_write          (cmd_write),
      .m_cmd_set            (cmd_set),
      .m_cmd_way            (cmd_way),
      .m_cmd_tag            (cmd_tag),
      .s_rd_valid           (rd_valid),
      .s_rd_data            (rd_data),
      .s_rd_poison          (rd_poison),
      .s_rd_single          (rd_single),
      .s_rd_double          (rd_double),
      .s_rd_syndromes       (rd_syndromes),
      .s_rd_double_group    (rd_double_group),
      .lb_read_valid        (p6_read),
      .lb_read_index        (p6_index),
      .lb_read_data         (lb_data),
      .lb_read_mask         (lb_mask),
      .lb_read_poison       (lb_poison),
      .p7_done_valid        (p7_done_valid),
      .p7_done_tracker      (p7_done_tracker),
      .p7_data_valid        (p7_data_valid),
      .p7_bypass            (p7_bypass),
      .p7_data_group        (p7_data_group),
      .p7_refetch_group     (p7_refetch_group),
      .p7_rewrite_group     (p7_rewrite_group),
      .p7_data              (p7_data),
      .p7_poison            (p7_poison),
      .m_victim_valid       (victim_valid),
      .m_victim_la          (victim_la),
      .m_victim_data        (victim_data),
      .m_victim_strb        (victim_strb),
      .m_victim_poison      (victim_poison),
      .m_bwq_valid          (p7_bwq_valid),
      .m_bwq_set            (p7_bwq_set),
      .m_bwq_way            (p7_bwq_way),
      .m_bwq_tag            (p7_bwq_tag),
      .m_bwq_data           (p7_bwq_data),
      .m_bwq_poison         (p7_bwq_poison),
      .m_whole_valid        (whole_valid),
      .m_whole_la           (whole_la),
      .event_hit            (event_hit),
      .event_miss           (event_miss),
      .event_evict          (event_evict),
      .event_pf_drop        (pipe_pf_drop),
      .event_pf_useful      (pipe_pf_useful),
      .event_pf_unused      (pipe_pf_unused),
      .error_valid          (pipe_error_valid),
      .error_type           (pipe_error_type),
      .error_la             (pipe_error_la),
      .error_syndrome       (pipe_error_syndrome),
      .error_set            (pipe_error_set),
      .error_way            (pipe_error_way)
  );

  assign bwq_free = update_free;

  // FILL HOLD FOR A TAKEOVER
  // The memory request unit offers a taken-over prefetch's fill as the read's from the cycle
  // of the handover on. The prefetch's fill is held back while the read is at P2, P3 or P4,
  // so it cannot arrive between the P2 sample and the handover, nor in the handover's own
  // cycle, when the read's tracker does not yet wait for it. At P2 every takeable tail on
  // the read's line is held, from registers alone.
  wire fill_held = (p2_read_first & p2_takeable_tail[fill_origin]) |
      (fill_hold_valid[0] & (fill_hold_tracker[0+:TRACKER_W] == fill_origin)) |
      (fill_hold_valid[1] & (fill_hold_tracker[TRACKER_W+:TRACKER_W] == fill_origin));

  assign fill_valid = mem_fill_valid & ~fill_held;

  // LINE BUFFER
  dmsc_line_buffer #(
      .TRACKERS  (TRACKERS),
      .CACHE_WAYS(CACHE_WAYS),
      .CACHE_SETS(CACHE_SETS)
  ) u_line_buffer (
      .clk               (clk),
      .rst               (rst),
      .p7_write          (p7_data_valid & ~tracker_locked[p7_done_tracker]),
      .p7_index          (p7_done_tracker),
      .p7_data           (p7_data),
      .p7_poison         (p7_poison),
      .s_dat_valid       (s_dat_valid),
      .s_dat_ready       (s_dat_ready),
      .s_dat_host        (s_dat_host),
      .s_dat_tracker     (s_dat_tracker),
      .s_dat_beat        (s_dat_beat),
      .s_dat_kind        (s_dat_kind),
      .s_dat_poison      (s_dat_poison),
      .s_dat_mask        (s_dat_mask),
      .s_dat_data        (s_dat_data),
      .beat_head_valid   (beat_head_valid),
      .beat_head_host    (beat_head_host),
      .beat_head_tracker (beat_head_tracker),
      .beat_head_beat    (beat_head_beat),
      .beat_head_kind    (beat_head_kind),
      .beat_head_ok      (beat_head_ok),
      .beat_win          (beat_win),
      .beat_dropped      (beat_dropped),
      .s_fill_valid      (fill_valid),
      .s_fill_ready      (fill_ready),
      .s_fill_tracker    (fill_tracker),
      .s_fill_data       (fill_data),
      .s_fill_poison     (fill_poison),
      .fill_taken        (fill_taken),
      .fill_index        (fill_index),
      .fill_to_cache     (fill_to_cache),
      .tracker_locked    (tracker_locked),
      .tracker_prefetch  (tracker_prefetch),
      .tracker_fill_cache(tracker_fill_cache),
      .tracker_way       (tracker_way),
      .tracker_set       (tracker_set),
      .p6_read           (p6_read),
      .p6_index          (p6_index),
      .feed_request      (feed_request),
      .feed_index        (feed_index),
      .send_request      (send_request),
      .send_index        (send_index),
      .send_grant        (send_grant),
      .read_data         (lb_data),
      .read_mask         (lb_mask),
      .read_poison       (lb_poison),
      .p7_bwq_valid      (p7_bwq_valid),
      .p7_bwq_set        (p7_bwq_set),
      .p7_bwq_way        (p7_bwq_way),
      .p7_bwq_tag        (p7_bwq_tag),
      .p7_bwq_data       (p7_bwq_data),
      .p7_bwq_poison     (p7_bwq_poison),
      .update_free       (update_free),
      .feed_pushed       (feed_pushed),
      .feed_pushed_index (feed_pushed_index),
      .m_bwq_valid       (bwq_valid),
      .m_bwq_ready       (bwq_ready),
      .m_bwq_set         (bwq_set),
      .m_bwq_way         (bwq_way),
      .m_bwq_tag         (bwq_tag),
      .m_bwq_data        (bwq_data),
      .m_bwq_poison      (bwq_poison)
  );

  // WRITEBACK FEEDER
  // WriteBack lines go from the line buffer to their pending way, lowest tracker first.
  wire feed_found;
  wire [TRACKERS-1:0] feed_pushed_select;

  dmsc_decode #(
      .N(TRACKERS)
  ) u_feed_pushed_select (
      .valid (feed_pushed),
      .index (feed_pushed_index),
      .select(feed_pushed_select)
  );

  dmsc_priority_encode #(
      .N(TRACKERS)
  ) u_feed_encode (
      .request(feed_ready & ~feed_pushed_select),
      .index  (feed_index),
      .found  (feed_found)
  );

  assign feed_request = feed_found;

  // SEND SCHEDULER
  dmsc_send #(
      .HOSTS   (HOSTS),
      .TRACKERS(TRACKERS)
  ) u_send (
      .clk                 (clk),
      .rst                 (rst),
      .host_space          (host_line_space),
      .send_data_ready     (send_data_ready),
      .send_rsp_ready      (send_rsp_ready),
      .tracker_host        (tracker_host),
      .tracker_rid         (tracker_rid),
      .tracker_grant       (tracker_grant),
      .tracker_rsp_op      (tracker_rsp_op),
      .tracker_poison      (tracker_poison),
      .data_sent           (data_sent),
      .data_sent_index     (data_sent_index),
      .data_delivered      (data_delivered),
      .data_delivered_index(data_delivered_index),
      .rsp_sent            (rsp_sent),
      .rsp_sent_index      (rsp_sent_index),
      .rsp_delivered       (rsp_delivered),
      .rsp_delivered_index (rsp_delivered_index),
      .lb_request          (send_request),
      .lb_index            (send_index),
      .lb_grant            (send_grant),
      .lb_data             (lb_data),
      .lb_poison           (lb_poison),
      .p6_valid            (p7_data_valid),
      .p6_bypass_ok        (p7_bypass),
      .p6_tracker          (p7_done_tracker),
      .p6_data             (p7_data),
      .p6_poison           (p7_poison),
      .bypass_sent         (bypass_sent),
      .fill_taken          (fill_taken),
      .fill_tracker        (fill_index),
      .fill_data           (fill_data),
      .fill_poison         (fill_poison),
      .send_fill_ready     (send_fill_ready),
      .fill_sent           (fill_sent),
      .m_dat_valid         (m_dat_valid),
      .m_dat_ready         (m_dat_ready),
      .m_dat_host          (m_dat_host),
      .m_dat_rid           (m_dat_rid),
      .m_dat_tracker       (m_dat_tracker),
      .m_dat_state         (m_dat_state),
      .m_dat_poison        (m_dat_poison),
      .m_dat_data          (m_dat_data),
      .m_rsp_valid         (m_rsp_valid),
      .m_rsp_ready         (m_rsp_ready),
      .m_rsp_host          (m_rsp_host),
      .m_rsp_op            (m_rsp_op),
      .m_rsp_rid           (m_rsp_rid),
      .m_rsp_tracker       (m_rsp_tracker),
      .event_poison_read   (event_poison_read)
  );

  // DATA ARRAY
  dmsc_data_array #(
      .CACHE_WAYS(CACHE_WAYS),
      .CACHE_SETS(CACHE_SETS),
      .DATA_BANKS(DATA_BANKS),
      .TAG_W     (TRACKER_W),
      .TAG_GROUPS(GROUPS)
  ) u_data_array (
      .clk              (clk),
      .rst              (rst),
      .s_cmd_valid      (cmd_valid),
      .s_cmd_write      (cmd_write),
      .s_cmd_set        (cmd_set),
      .s_cmd_way        (cmd_way),
      .s_cmd_tag        (cmd_tag),
      .s_cmd_data       ({LINE_W{1'b0}}),
      .s_cmd_poison     ({WORDS{1'b0}}),
      .m_rd_valid       (rd_valid),
      .m_rd_tag         (rd_tag),
      .m_rd_data        (rd_data),
      .m_rd_poison      (rd_poison),
      .m_rd_single      (rd_single),
      .m_rd_double      (rd_double),
      .m_rd_syndromes   (rd_syndromes),
      .m_rd_double_group(rd_double_group),
      .s_bwq_valid      (bwq_valid),
      .s_bwq_ready      (bwq_ready),
      .s_bwq_set        (bwq_set),
      .s_bwq_way        (bwq_way),
      .s_bwq_tag        (bwq_tag),
      .s_bwq_data       (bwq_data),
      .s_bwq_poison     (bwq_poison),
      .m_bwq_done_valid (bwq_done_valid),
      .m_bwq_done_tag   (bwq_done_tag)
  );

  // SNOOP ENGINE
  dmsc_snoop_engine #(
      .HOSTS   (HOSTS),
      .TRACKERS(TRACKERS)
  ) u_snoop_engine (
      .clk                       (clk),
      .rst                       (rst),
      .s_job_valid               (job_valid),
      .s_job_tracker             (job_tracker),
      .s_job_op                  (job_op),
      .s_job_la                  (job_la),
      .s_job_targets             (job_targets),
      .s_job_broadcast           (job_broadcast),
      .s_job_back_invalidate     (job_back_invalidate),
      .m_snp_valid               (m_snp_valid),
      .m_snp_ready               (m_snp_ready),
      .m_snp_op                  (m_snp_op),
      .m_snp_tracker             (m_snp_tracker),
      .m_snp_la                  (m_snp_la),
      .event_snoop_sent          (event_snoop),
      .event_broadcast_sent      (event_broadcast),
      .event_back_invalidate_sent(event_back_invalidate)
  );

  // MEMORY REQUESTS
  dmsc_mem_req #(
      .TRACKERS    (TRACKERS),
      .VICTIM_LINES(VICTIM_LINES),
      .WRITE_TABLE (WRITE_TABLE),
      .FAILED_TABLE(FAILED_TABLE)
  ) u_mem_req (
      .clk             (clk),
      .rst             (rst),
      .s_miss_valid    (miss_valid),
      .s_miss_tracker  (miss_tracker),
      .s_miss_la       (miss_la),
      .s_miss_prefetch (tracker_prefetch[miss_tracker]),
      .s_handover_valid(handover_valid),
      .s_handover_from (handover_from),
      .s_handover_to   (handover_to),
      .victim_available(victim_available),
      .victim_reserve  (victim_reserve),
      .s_victim_valid  (victim_valid),
      .s_victim_la     (victim_la),
      .s_victim_data   (victim_data),
      .s_victim_strb   (victim_strb),
      .s_victim_poison (victim_poison),
      .m_fill_valid    (mem_fill_valid),
      .m_fill_ready    (fill_ready),
      .m_fill_tracker  (fill_tracker),
      .m_fill_origin   (fill_origin),
      .m_fill_data     (fill_data),
      .m_fill_poison   (fill_poison),
      .m_mrd_valid     (m_mrd_valid),
      .m_mrd_ready     (m_mrd_ready),
      .m_mrd_la        (m_mrd_la),
      .m_mrd_tag       (m_mrd_tag),
      .m_mrd_prefetch  (m_mrd_prefetch),
      .s_mrd_valid     (s_mrd_valid),
      .s_mrd_ready     (s_mrd_ready),
      .s_mrd_tag       (s_mrd_tag),
      .s_mrd_data      (s_mrd_data),
      .s_mrd_poison    (s_mrd_poison),
      .s_mrd_error     (s_mrd_error),
      .m_mwr_valid     (m_mwr_valid),
      .m_mwr_ready     (m_mwr_ready),
      .m_mwr_la        (m_mwr_la),
      .m_mwr_tag       (m_mwr_tag),
      .m_mwr_data      (m_mwr_data),
      .m_mwr_strb      (m_mwr_strb),
      .m_mwr_poison    (m_mwr_poison),
      .s_mwr_valid     (s_mwr_valid),
      .s_mwr_tag       (s_mwr_tag),
      .s_mwr_error     (s_mwr_error),
      .release_all     (release_failed),
      .failed_overflow (failed_overflow),
      .s_whole_valid   (whole_valid),
      .s_whole_la      (whole_la),
      .write_busy      (write_busy),
      .hit_la          (p1_la),
      .hit_failed      (p1_failed)
  );

  // ERROR REPORT
  // The pipeline's data and tag channels and the protocol channel report side by side, so
  // no error waits for another. Memory errors are logged from the memory ports, which hold
  // their line addresses.
  localparam CHANNELS = `DMSC_ERROR_CHANNELS;

  wire [CHANNELS-1:0] report_valid = {protocol_error, pipe_error_valid};
  wire [CHANNELS*4-1:0] report_type = {ERROR_PROTOCOL, pipe_error_type};
  wire [CHANNELS*LA_W-1:0] report_la = {protocol_error_la, pipe_error_la};
  // The protocol report's syndrome holds its error count.
  wire [CHANNELS*8-1:0] report_syndrome = {6'd0, protocol_error_count, pipe_error_syndrome};
  wire [CHANNELS*16-1:0] report_set = {16'd0, pipe_error_set};
  wire [CHANNELS*4-1:0] report_way = {4'd0, pipe_error_way};

  // Every channel leaves through a register, so the snoop response and CompAck tracker
  // indices end here and not in the error log. The channels keep their relative timing.
  reg [CHANNELS-1:0] report_valid_reg;
  reg [CHANNELS*4-1:0] report_type_reg;
  reg [CHANNELS*LA_W-1:0] report_la_reg;
  reg [CHANNELS*8-1:0] report_syndrome_reg;
  reg [CHANNELS*16-1:0] report_set_reg;
  reg [CHANNELS*4-1:0] report_way_reg;

  always @(posedge clk) begin
    if (rst) begin
      report_valid_reg <= {CHANNELS{1'b0}};
    end else begin
      report_valid_reg <= report_valid;
    end
  end

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_report
      always @(posedge clk) begin
        if (report_valid[channel]) begin
          report_type_reg[channel*4+:4]     <= report_type[channel*4+:4];
          report_la_reg[channel*LA_W+:LA_W] <= report_la[channel*LA_W+:LA_W];
          report_syndrome_reg[channel*8+:8] <= report_syndrome[channel*8+:8];
          report_set_reg[channel*16+:16]    <= report_set[channel*16+:16];
          report_way_reg[channel*4+:4]      <= report_way[channel*4+:4];
        end
      end
    end
  endgenerate

  assign error_valid = report_valid_reg;
  assign error_type = report_type_reg;
  assign error_la = report_la_reg;
  assign error_syndrome = report_syndrome_reg;
  assign error_set = report_set_reg;
  assign error_way = report_way_reg;

endmodule
