// Transaction trackers of one slice: allocation, address chains, pass sources and message checks.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tracker #(
    parameter HOSTS             = `DMSC_CFG_HOSTS,
    parameter SLICES            = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS        = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS        = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS          = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS          = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS          = `DMSC_CFG_TRACKERS,
    parameter EVICT_TRACKERS    = `DMSC_CFG_EVICT_TRACKERS,
    parameter MAINT_TRACKERS    = `DMSC_CFG_MAINT_TRACKERS,
    parameter PREFETCH_TRACKERS = `DMSC_CFG_PREFETCH_TRACKERS
) (
    input clk,
    input rst,
    input init_done,

    // REQUESTS FROM THE ROUTER
    input                        s_req_valid,
    output                       s_req_ready,
    // Host IDs above the host count never reach a slice, so the upper bits are unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  [`DMSC_HOST_ID_W-1:0] s_req_host,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [ `DMSC_REQ_OP_W-1:0] s_req_op,
    input                        s_req_prefetch,
    input  [    `DMSC_RID_W-1:0] s_req_rid,
    input  [     `DMSC_LA_W-1:0] s_req_la,
    input  [  `DMSC_CLASS_W-1:0] s_req_class,

    // COMPACK AND SNOOP RESPONSES
    input                          s_ack_valid,
    input [   `DMSC_HOST_ID_W-1:0] s_ack_host,
    input [`DMSC_TRACKER_ID_W-1:0] s_ack_tracker,
    input                          s_snprsp_valid,
    input [   `DMSC_HOST_ID_W-1:0] s_snprsp_host,
    input [`DMSC_TRACKER_ID_W-1:0] s_snprsp_tracker,
    // The directory keeps a snooped owner as a pointer whatever it answers, so the final
    // state is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input                          s_snprsp_shared,
    /* verilator lint_on UNUSEDSIGNAL */
    input                          s_snprsp_data,
    input                          s_snprsp_removed,

    // MAINTENANCE TRACKERS
    input                         maint_alloc_valid,
    input  [$clog2(TRACKERS)-1:0] maint_alloc_index,
    input  [      `DMSC_LA_W-1:0] maint_alloc_la,
    input                         maint_issue,
    input  [$clog2(TRACKERS)-1:0] maint_issue_tracker,
    output [  MAINT_TRACKERS-1:0] maint_free,
    output [        TRACKERS-1:0] tracker_busy,
    output [        TRACKERS-1:0] tracker_poison,

    // HOST REMOVAL
    input                       close_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input [`DMSC_HOST_ID_W-1:0] close_host,
    /* verilator lint_on UNUSEDSIGNAL */

    // HOST DATA BEAT CHECK
    input                           beat_head_valid,
    input  [   `DMSC_HOST_ID_W-1:0] beat_head_host,
    input  [`DMSC_TRACKER_ID_W-1:0] beat_head_tracker,
    input                           beat_head_beat,
    input                           beat_head_kind,
    output                          beat_head_ok,
    input                           beat_win,
    input                           beat_dropped,

    // FILLS, FEEDS AND BANK WRITES
    input                        fill_taken,
    input [$clog2(TRACKERS)-1:0] fill_index,
    input                        fill_to_cache,
    input                        fill_poisoned,
    input [$clog2(TRACKERS)-1:0] fill_origin,
    input                        feed_pushed,
    input [$clog2(TRACKERS)-1:0] feed_pushed_index,
    input                        update_pushed,
    input [$clog2(TRACKERS)-1:0] update_pushed_index,
    input                        bank_done,
    input [$clog2(TRACKERS)-1:0] bank_done_index,

    // NEW REQUEST SOURCE
    output                                         m_new_valid,
    input                                          m_new_ready,
    output [                 $clog2(TRACKERS)-1:0] m_new_tracker,
    output [                   `DMSC_REQ_OP_W-1:0] m_new_op,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] m_new_host,
    output [                       `DMSC_LA_W-1:0] m_new_la,

    // CONTINUATION SOURCE
    output                                         m_cont_valid,
    input                                          m_cont_ready,
    output [                 $clog2(TRACKERS)-1:0] m_cont_tracker,
    output                                         m_cont_kind,
    output [                   `DMSC_REQ_OP_W-1:0] m_cont_op,
    output                                         m_cont_evict,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] m_cont_host,
    output [                       `DMSC_LA_W-1:0] m_cont_la,
    output                                         m_cont_record_valid,
    output [                 $clog2(DIR_WAYS)-1:0] m_cont_record_way,
    output                                         m_cont_merge,
    output                                         m_cont_refetch,
    output                                         m_cont_rewrite,
    output                                         m_cont_probe,
    output                                         m_cont_poison,
    output                                         m_cont_forget,
    output [                            HOSTS-1:0] m_cont_live,

    // PREFETCH SOURCE
    output                                         m_pf_valid,
    input                                          m_pf_ready,
    output [                 $clog2(TRACKERS)-1:0] m_pf_tracker,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] m_pf_host,
    output [                       `DMSC_LA_W-1:0] m_pf_la,
    output [                         TRACKERS-1:0] tracker_prefetch,
    output                                         pf_budget_drop,
    output                                         pf_age_drop,
    output                                         pf_filled,

    // ADDRESS COMPARE, P1 TO P2
    input                         p1_valid,
    input  [      `DMSC_LA_W-1:0] p1_la,
    output                        p2_chain_hit,
    output [$clog2(TRACKERS)-1:0] p2_chain_index,
    output [      CACHE_WAYS-1:0] p2_cache_pending,
    output                        p2_chain_takeable,
    output [        TRACKERS-1:0] p2_takeable_tail,
    output [      CACHE_WAYS-1:0] p2_prefetch_pending,
    output [        DIR_WAYS-1:0] p2_dir_recorded,
    output [        DIR_WAYS-1:0] p2_dir_held,
    input  [$clog2(TRACKERS)-1:0] p1_tracker,
    output [   `DMSC_CLASS_W-1:0] p2_class,
    output                        p2_no_allocate,

    // ORDERING AT P2
    input                          order_valid,
    input [  $clog2(TRACKERS)-1:0] order_tracker,
    input                          order_join,
    input [  $clog2(TRACKERS)-1:0] order_predecessor,
    input                          order_drop,
    input                          order_takeover,
    input                          handover_valid,
    input [  $clog2(TRACKERS)-1:0] handover_from,
    input [                   2:0] kill_valid,
    input [3*$clog2(TRACKERS)-1:0] kill_tracker,

    // DECISION AT P4
    input                           dec_valid,
    input  [  $clog2(TRACKERS)-1:0] dec_tracker,
    input                           dec_kind,
    input                           dec_replay,
    input                           dec_rerun,
    input  [             HOSTS-1:0] dec_snoop_targets,
    input                           dec_fill,
    input                           dec_read_data,
    input  [     `DMSC_STATE_W-1:0] dec_grant,
    input                           dec_rsp_valid,
    input  [   `DMSC_RSPO_OP_W-1:0] dec_rsp_op,
    input                           dec_rsp_after,
    input                           dec_write_data,
    input                           dec_write_feed,
    input                           dec_write_merge,
    input                           dec_ack,
    input                           dec_record_valid,
    input  [  $clog2(DIR_WAYS)-1:0] dec_record_way,
    input                           dec_pending_valid,
    input  [$clog2(CACHE_WAYS)-1:0] dec_pending_way,
    input                           dec_defer,
    input                           dec_probe,
    input                           dec_reserve,
    input  [  $clog2(DIR_WAYS)-1:0] dec_reserve_way,
    input                           dec_owner,
    input                           dec_poison,
    input                           dec_no_allocate,
    input                           evict_alloc_valid,
    input  [  $clog2(TRACKERS)-1:0] evict_alloc_index,
    input  [        `DMSC_LA_W-1:0] evict_alloc_la,
    input  [             HOSTS-1:0] evict_alloc_targets,
    input                           evict_alloc_owner,
    input                           evict_alloc_defer,
    input  [  $clog2(DIR_WAYS)-1:0] evict_alloc_way,
    input  [     `DMSC_CLASS_W-1:0] evict_alloc_class,
    output [    EVICT_TRACKERS-1:0] evict_free,
    output [    EVICT_TRACKERS-1:0] evict_held,

    // P6
    input                                      p6_done_valid,
    input [              $clog2(TRACKERS)-1:0] p6_done_tracker,
    input [`DMSC_TRACKER_GROUPS(TRACKERS)-1:0] p6_data_group,
    input [`DMSC_TRACKER_GROUPS(TRACKERS)-1:0] p6_refetch_group,
    input [`DMSC_TRACKER_GROUPS(TRACKERS)-1:0] p6_rewrite_group,
    input                                      bypass_sent,
    input                                      fill_sent,

    // SEND SCHEDULER
    output [                                  TRACKERS-1:0] send_data_ready,
    output [                                  TRACKERS-1:0] send_fill_ready,
    output [                                  TRACKERS-1:0] send_rsp_ready,
    output [                                  TRACKERS-1:0] feed_ready,
    input                                                   data_sent,
    input  [                          $clog2(TRACKERS)-1:0] data_sent_index,
    input                                                   data_delivered,
    input  [                          $clog2(TRACKERS)-1:0] data_delivered_index,
    input                                                   rsp_sent,
    input  [                          $clog2(TRACKERS)-1:0] rsp_sent_index,
    input                                                   rsp_delivered,
    input  [                          $clog2(TRACKERS)-1:0] rsp_delivered_index,
    output [TRACKERS*((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] tracker_host,
    output [                      TRACKERS*`DMSC_RID_W-1:0] tracker_rid,
    output [                    TRACKERS*`DMSC_STATE_W-1:0] tracker_grant,
    output [                  TRACKERS*`DMSC_RSPO_OP_W-1:0] tracker_rsp_op,

    // LINE BUFFER STATE
    output [                   TRACKERS-1:0] tracker_locked,
    output [                   TRACKERS-1:0] tracker_fill_cache,
    output [TRACKERS*$clog2(CACHE_WAYS)-1:0] tracker_way,
    output [TRACKERS*$clog2(CACHE_SETS)-1:0] tracker_set,

    // ERRORS
    output                  protocol_error,
    output [           1:0] protocol_error_count,  // errors in the report, 1 to 3
    output [`DMSC_LA_W-1:0] protocol_error_la
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam REQUEST_POOL = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;
  localparam MAINT_BASE = TRACKERS - MAINT_TRACKERS;
  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam DWAY_W = $clog2(DIR_WAYS);
  localparam LA_W = `DMSC_LA_W;
  localparam OP_W = `DMSC_REQ_OP_W;
  localparam [`DMSC_HOST_ID_W:0] HOST_COUNT = HOSTS;
  localparam GROUPS = `DMSC_TRACKER_GROUPS(TRACKERS);
  localparam GROUP_LOW_W = (GROUPS > 1) ? `DMSC_TRACKER_GROUP_W : TRACKER_W;

  // ENTRY STATE
  wire [TRACKERS-1:0] valid;
  // Read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRACKERS-1:0] is_new;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRACKERS-1:0] fresh;
  wire [TRACKERS-1:0] chained;
  wire [TRACKERS-1:0] tail;
  wire [TRACKERS-1:0] complete;
  wire [TRACKERS-1:0] ack_last;
  wire [TRACKERS-1:0] ready_first;
  wire [TRACKERS-1:0] ready_update;
  wire [TRACKERS-1:0] merge;
  wire [TRACKERS-1:0] refetch;
  wire [TRACKERS-1:0] rewrite;
  wire [TRACKERS-1:0] probe;
  wire [TRACKERS-1:0] poison;
  wire [TRACKERS-1:0] forget;
  wire [TRACKERS*HOSTS-1:0] live;
  wire [TRACKERS-1:0] hold_valid;
  wire [TRACKERS-1:0] wait_reserve;
  wire [TRACKERS*DWAY_W-1:0] hold_way;
  wire [TRACKERS-1:0] record_valid;
  wire [TRACKERS-1:0] record_kept;
  wire [TRACKERS-1:0] pending_valid;
  wire [TRACKERS-1:0] expect_snoop_data;
  wire [TRACKERS-1:0] expect_write;
  wire [TRACKERS-1:0] expect_ack;
  // Read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRACKERS-1:0] in_pipe;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRACKERS-1:0] waiting;
  wire [TRACKERS-1:0] takeable;
  wire [TRACKERS*TRACKER_W-1:0] prev_index;
  wire [TRACKERS*OP_W-1:0] op;
  wire [TRACKERS*HOST_W-1:0] host;
  wire [TRACKERS*HOST_W-1:0] data_host;
  wire [TRACKERS*LA_W-1:0] la;
  wire [TRACKERS*DWAY_W-1:0] record_way;
  wire [TRACKERS*CWAY_W-1:0] pending_way;
  wire [TRACKERS*HOSTS-1:0] targets;

  wire [TRACKERS-1:0] handoff;  // woken by a CompAck in this cycle
  wire [TRACKERS-1:0] cont_select;

  // NEW AND CONTINUATION SOURCES
  wire request_accept;
  // Read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRACKER_W-1:0] request_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRACKERS-1:0] request_pick;
  wire [TRACKERS-1:0] request_alloc = request_pick & {TRACKERS{request_accept}};
  wire [TRACKERS-1:0] prefetch;
  wire age_drop;
  wire [TRACKER_W-1:0] age_drop_tracker;
  // Read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire candidate_valid;
  wire [TRACKER_W-1:0] handoff_index;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_tracker_issue #(
      .HOSTS            (HOSTS),
      .DIR_WAYS         (DIR_WAYS),
      .TRACKERS         (TRACKERS),
      .EVICT_TRACKERS   (EVICT_TRACKERS),
      .MAINT_TRACKERS   (MAINT_TRACKERS),
      .PREFETCH_TRACKERS(PREFETCH_TRACKERS)
  ) u_issue (
      .clk                (clk),
      .rst                (rst),
      .init_done          (init_done),
      .s_req_valid        (s_req_valid),
      .s_req_ready        (s_req_ready),
      .s_req_prefetch     (s_req_prefetch),
      .s_req_op           (s_req_op),
      .s_req_host         (s_req_host[HOST_W-1:0]),
      .s_req_la           (s_req_la),
      .request_accept     (request_accept),
      .request_index      (request_index),
      .request_pick       (request_pick),
      .prefetch           (prefetch),
      .budget_drop        (pf_budget_drop),
      .request_valid      (valid[REQUEST_POOL-1:0]),
      .ready_first        (ready_first),
      .ready_update       (ready_update),
      .handoff            (handoff),
      .record_valid       (record_valid),
      .hold_valid         (hold_valid),
      .merge              (merge),
      .refetch            (refetch),
      .rewrite            (rewrite),
      .probe              (probe),
      .poison             (poison),
      .forget             (forget),
      .live               (live),
      .record_way         (record_way),
      .hold_way           (hold_way),
      .op                 (op),
      .host               (host),
      .la                 (la),
      .m_new_valid        (m_new_valid),
      .m_new_ready        (m_new_ready),
      .m_new_tracker      (m_new_tracker),
      .m_new_op           (m_new_op),
      .m_new_host         (m_new_host),
      .m_new_la           (m_new_la),
      .candidate_valid    (candidate_valid),
      .handoff_index      (handoff_index),
      .m_cont_valid       (m_cont_valid),
      .m_cont_tracker     (m_cont_tracker),
      .cont_select        (cont_select),
      .m_cont_kind        (m_cont_kind),
      .m_cont_op          (m_cont_op),
      .m_cont_evict       (m_cont_evict),
      .m_cont_host        (m_cont_host),
      .m_cont_la          (m_cont_la),
      .m_cont_record_valid(m_cont_record_valid),
      .m_cont_record_way  (m_cont_record_way),
      .m_cont_merge       (m_cont_merge),
      .m_cont_refetch     (m_cont_refetch),
      .m_cont_rewrite     (m_cont_rewrite),
      .m_cont_probe       (m_cont_probe),
      .m_cont_poison      (m_cont_poison),
      .m_cont_forget      (m_cont_forget),
      .m_cont_live        (m_cont_live),
      .m_pf_valid         (m_pf_valid),
      .m_pf_ready         (m_pf_ready),
      .m_pf_tracker       (m_pf_tracker),
      .m_pf_host          (m_pf_host),
      .m_pf_la            (m_pf_la),
      .age_expired        (pf_age_drop),
      .age_drop           (age_drop),
      .age_drop_tracker   (age_drop_tracker)
  );

  // PREFETCH EVENTS
  assign tracker_prefetch = prefetch;
  assign pf_filled = fill_taken & fill_to_cache & prefetch[fill_index];

  // ADDRESS COMPARES
  wire settle_valid;
  wire [TRACKER_W-1:0] settle_index;
  wire victim_found;
  wire [TRACKER_W-1:0] victim_tail_index;
  wire settle_wait;
  wire settle_join = settle_valid & settle_wait;

  dmsc_tracker_compare #(
      .SLICES    (SLICES),
      .CACHE_WAYS(CACHE_WAYS),
      .CACHE_SETS(CACHE_SETS),
      .DIR_WAYS  (DIR_WAYS),
      .DIR_SETS  (DIR_SETS),
      .TRACKERS  (TRACKERS)
  ) u_compare (
      .clk                (clk),
      .rst                (rst),
      .valid              (valid),
      .fresh              (fresh),
      .chained            (chained),
      .tail               (tail),
      .complete           (complete),
      .pending_valid      (pending_valid),
      .prefetch           (prefetch),
      .takeable           (takeable),
      .record_valid       (record_valid),
      .hold_valid         (hold_valid),
      .pending_way        (pending_way),
      .record_way         (record_way),
      .hold_way           (hold_way),
      .la                 (la),
      .p1_valid           (p1_valid),
      .p1_la              (p1_la),
      .p2_chain_hit       (p2_chain_hit),
      .p2_chain_index     (p2_chain_index),
      .p2_cache_pending   (p2_cache_pending),
      .p2_chain_takeable  (p2_chain_takeable),
      .p2_takeable_tail   (p2_takeable_tail),
      .p2_prefetch_pending(p2_prefetch_pending),
      .p2_dir_recorded    (p2_dir_recorded),
      .p2_dir_held        (p2_dir_held),
      .evict_alloc_valid  (evict_alloc_valid),
      .evict_alloc_defer  (evict_alloc_defer),
      .evict_alloc_index  (evict_alloc_index),
      .evict_alloc_la     (evict_alloc_la),
      .settle_valid       (settle_valid),
      .settle_index       (settle_index),
      .victim_found       (victim_found),
      .victim_tail_index  (victim_tail_index),
      .settle_wait        (settle_wait)
  );

  // COMPLETION HAND-OFF
  // A tracker that starts waiting in the cycle its predecessor completes is woken one cycle
  // later from this copy, which keeps the completion off the ordering and allocation paths.
  reg [TRACKERS-1:0] done_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_last_reg <= {TRACKERS{1'b0}};
    end else begin
      done_last_reg <= complete;
    end
  end

  // MESSAGE CHECKS
  // Every entry checks a message against its own state, so no tracker-indexed select sits
  // between a message and the entry flags. A message that no entry takes is dropped and
  // reported.
  wire [TRACKERS-1:0] ack_hit;
  wire [TRACKERS-1:0] snoop_hit;
  wire [TRACKERS-1:0] beat_hit;
  wire ack_host_ok = ({1'b0, s_ack_host} < HOST_COUNT);
  wire snoop_host_ok = ({1'b0, s_snprsp_host} < HOST_COUNT);
  wire beat_host_ok = ({1'b0, beat_head_host} < HOST_COUNT);
  wire [TRACKER_W-1:0] ack_index = s_ack_tracker[TRACKER_W-1:0];
  wire [TRACKER_W-1:0] snoop_index = s_snprsp_tracker[TRACKER_W-1:0];
  wire [TRACKER_W-1:0] beat_index = beat_head_tracker[TRACKER_W-1:0];
  wire ack_ok = |ack_hit;
  wire snoop_ok = |snoop_hit;
  // A fenced port's answer carries no data and is taken as I.
  wire snoop_data_follows = s_snprsp_data & ~s_snprsp_removed;

  assign beat_head_ok = beat_head_valid & (|beat_hit);

  // COMPACK HAND-OFF
  // A tracker that waits only for its CompAck completes in the cycle after it arrives, so its
  // successor is woken at the arrival. A host removal in the same cycle can turn the CompAck
  // into a forget pass instead, so it holds the early wake back. A chain has one waiter per
  // predecessor, so at most one tracker is handed off in a cycle.
  wire ack_arrives = s_ack_valid & ~close_valid;
  wire [TRACKERS-1:0] ack_done = ack_hit & ack_last;

  // PROTOCOL ERROR
  // The failing message's index is registered and its line address is read in the next
  // cycle, which keeps the entry checks off the address select. An entry allocated in
  // between reports its new line. Errors of one cycle share one report, which carries how
  // many there were and the line of the first in the order CompAck, snoop response, beat.
  wire ack_error = s_ack_valid & ~ack_ok;
  wire snoop_error = s_snprsp_valid & ~snoop_ok;
  wire message_error = ack_error | snoop_error | beat_dropped;
  wire [1:0] message_error_count = {1'b0, ack_error} + {1'b0, snoop_error} + {1'b0, beat_dropped};
  reg error_valid_reg;
  reg [1:0] error_count_reg;
  reg [TRACKER_W-1:0] error_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      error_valid_reg <= 1'b0;
      error_count_reg <= 2'd0;
    end else begin
      error_valid_reg <= message_error;
      error_count_reg <= message_error_count;
    end
  end

  always @(posedge clk) begin
    if (message_error) begin
      error_index_reg <= ack_error ? ack_index : snoop_error ? snoop_index : beat_index;
    end
  end

  assign protocol_error = error_valid_reg;
  assign protocol_error_count = error_count_reg;
  assign protocol_error_la = la[error_index_reg*LA_W+:LA_W];

  // ENTRIES
  genvar index;
  generate
    for (index = 0; index < TRACKERS; index = index + 1) begin : g_entry
      localparam [TRACKER_W-1:0] ID = index;
      localparam [`DMSC_TRACKER_ID_W-1:0] MESSAGE_ID = index;
      localparam IS_EVICT = (index >= REQUEST_POOL) && (index < REQUEST_POOL + EVICT_TRACKERS);
      localparam IS_MAINT = (index >= MAINT_BASE);
      wire [TRACKER_W-1:0] prev = prev_index[index*TRACKER_W+:TRACKER_W];
      // The P7 read results come decoded by group, so the entry matches its index within it.
      localparam GROUP = index >> `DMSC_TRACKER_GROUP_W;
      wire p6_here = (p6_done_tracker[GROUP_LOW_W-1:0] == ID[GROUP_LOW_W-1:0]);
      wire order_here = order_valid & (order_tracker == ID);
      wire settle_here = settle_valid & (settle_index == ID) & IS_EVICT;
      wire alloc_here = IS_EVICT ? (evict_alloc_valid & (evict_alloc_index == ID)) :
          IS_MAINT ? (maint_alloc_valid & (maint_alloc_index == ID)) :
          request_alloc[index];
      // A request that waits on a deferred eviction wakes when that tracker reserves the way.
      wire reserve_here = dec_valid & dec_reserve & (dec_tracker == prev);
      wire ack_wake = ack_arrives & ack_done[prev];
      // An unsettled eviction tracker is fresh and has no predecessor yet.
      wire wake_here = settle_here ? ~settle_wait :
          (waiting[index] & ~fresh[index] &
           (wait_reserve[index] ? reserve_here :
            (complete[prev] | done_last_reg[prev] | ack_wake)));
      wire [TRACKER_W-1:0] record_source = settle_here ? victim_tail_index : prev;
      wire source_record = settle_here ? (victim_found & record_kept[record_source]) :
          record_kept[record_source];

      dmsc_tracker_entry #(
          .HOSTS     (HOSTS),
          .TRACKERS  (TRACKERS),
          .CACHE_WAYS(CACHE_WAYS),
          .DIR_WAYS  (DIR_WAYS),
          .EVICT     (IS_EVICT ? 1 : 0)
      ) u_entry (
          .clk(clk),
          .rst(rst),
          .alloc(alloc_here),
          .alloc_op(IS_EVICT ? `DMSC_REQ_READ_OWN : IS_MAINT ? `DMSC_REQ_READ_ONCE : s_req_op),
          .alloc_host(s_req_host[HOST_W-1:0]),
          .alloc_rid(s_req_rid),
          .alloc_la(IS_EVICT ? evict_alloc_la : IS_MAINT ? maint_alloc_la : s_req_la),
          .alloc_targets(evict_alloc_targets),
          .alloc_owner(evict_alloc_owner),
          .issue((m_new_ready & (m_new_tracker == ID)) | (m_cont_ready & cont_select[index]) |
                 (maint_issue & (maint_issue_tracker == ID)) |
                 (m_pf_ready & (m_pf_tracker == ID))),
          .drop((age_drop & (age_drop_tracker == ID)) | (order_drop & (order_tracker == ID)) |
                (kill_valid[0] & (kill_tracker[0+:TRACKER_W] == ID)) |
                (kill_valid[1] & (kill_tracker[TRACKER_W+:TRACKER_W] == ID)) |
                (kill_valid[2] & (kill_tracker[2*TRACKER_W+:TRACKER_W] == ID))),
          .order(order_here),
          .order_join(order_join),
          .predecessor(order_predecessor),
          .settle(settle_here),
          .settle_prev(victim_tail_index),
          .joined_behind((order_valid & order_join & (order_predecessor == ID)) |
                         (settle_join & (victim_tail_index == ID))),
          .dec(dec_valid & (dec_tracker == ID)),
          .dec_kind(dec_kind),
          .dec_replay(dec_replay),
          .dec_rerun(dec_rerun),
          .dec_snoop_targets(dec_snoop_targets),
          .dec_fill(dec_fill),
          .dec_read_data(dec_read_data),
          .dec_grant(dec_grant),
          .dec_rsp_valid(dec_rsp_valid),
          .dec_rsp_op(dec_rsp_op),
          .dec_rsp_after(dec_rsp_after),
          .dec_write_data(dec_write_data),
          .dec_write_feed(dec_write_feed),
          .dec_write_merge(dec_write_merge),
          .dec_ack(dec_ack),
          .dec_record_valid(dec_record_valid),
          .dec_record_way(dec_record_way),
          .dec_pending_valid(dec_pending_valid),
          .dec_pending_way(dec_pending_way),
          .p6_done(p6_done_valid & (p6_done_tracker == ID)),
          .p6_data(p6_data_group[GROUP] & p6_here),
          .p6_refetch(p6_refetch_group[GROUP] & p6_here),
          .p6_rewrite(p6_rewrite_group[GROUP] & p6_here),
          .bypass_sent((bypass_sent & (p6_done_tracker == ID)) | (fill_sent & (fill_index == ID))),
          .wake(wake_here),
          .wake_record_valid(wait_reserve[index] ? reserve_here : source_record),
          .wake_record_way(wait_reserve[index] ? dec_reserve_way :
                           record_way[record_source*DWAY_W+:DWAY_W]),
          .alloc_defer(evict_alloc_defer),
          .alloc_way(evict_alloc_way),
          .dec_defer(dec_defer),
          .dec_probe(dec_probe),
          .dec_owner(dec_owner),
          .dec_poison(dec_poison),
          .snoop_shared(s_snprsp_shared),
          .defer_prev(evict_alloc_index),
          .snoop_response(s_snprsp_valid & snoop_hit[index]),
          .snoop_host(s_snprsp_host[HOST_W-1:0]),
          .snoop_data_follows(snoop_data_follows),
          .snoop_removed(s_snprsp_removed),
          .beat(beat_win & beat_hit[index]),
          .beat_kind(beat_head_kind),
          .beat_index(beat_head_beat),
          .ack(s_ack_valid & ack_hit[index]),
          .close_host(close_valid & valid[index] & ~IS_EVICT & ~IS_MAINT &
                      (host[index*HOST_W+:HOST_W] == close_host[HOST_W-1:0])),
          .close_data(close_valid & (data_host[index*HOST_W+:HOST_W] == close_host[HOST_W-1:0])),
          .fill_done(fill_taken & (fill_index == ID)),
          .unchain(order_valid & order_takeover & (order_predecessor == ID)),
          .handover(handover_valid & (handover_from == ID)),
          .origin_done(fill_taken & (fill_origin == ID) & (fill_index != ID)),
          .takeable(takeable[index]),
          .fill_poisoned(fill_poisoned),
          .bank_push         ((fill_taken & fill_to_cache & (fill_index == ID)) |
                              (update_pushed & (update_pushed_index == ID))),
          .bank_done(bank_done & (bank_done_index == ID)),
          .feed_done(feed_pushed & (feed_pushed_index == ID)),
          .data_sent(data_sent & (data_sent_index == ID)),
          .data_delivered(data_delivered & (data_delivered_index == ID)),
          .rsp_sent(rsp_sent & (rsp_sent_index == ID)),
          .rsp_delivered(rsp_delivered & (rsp_delivered_index == ID)),
          .valid(valid[index]),
          .is_new(is_new[index]),
          .fresh(fresh[index]),
          .chained(chained[index]),
          .tail(tail[index]),
          .prev_index(prev_index[index*TRACKER_W+:TRACKER_W]),
          .complete(complete[index]),
          .ack_last(ack_last[index]),
          .ready_first(ready_first[index]),
          .ready_update(ready_update[index]),
          .merge(merge[index]),
          .refetch(refetch[index]),
          .rewrite(rewrite[index]),
          .probe(probe[index]),
          .poison(poison[index]),
          .forget(forget[index]),
          .live(live[index*HOSTS+:HOSTS]),
          .hold_valid(hold_valid[index]),
          .hold_way(hold_way[index*DWAY_W+:DWAY_W]),
          .wait_reserve(wait_reserve[index]),
          .send_data_ready(send_data_ready[index]),
          .send_fill_ready(send_fill_ready[index]),
          .send_rsp_ready(send_rsp_ready[index]),
          .feed_ready(feed_ready[index]),
          .locked(tracker_locked[index]),
          .fill_cache(tracker_fill_cache[index]),
          .op(op[index*OP_W+:OP_W]),
          .host(host[index*HOST_W+:HOST_W]),
          .rid(tracker_rid[index*`DMSC_RID_W+:`DMSC_RID_W]),
          .la(la[index*LA_W+:LA_W]),
          .grant(tracker_grant[index*`DMSC_STATE_W+:`DMSC_STATE_W]),
          .rsp_op(tracker_rsp_op[index*`DMSC_RSPO_OP_W+:`DMSC_RSPO_OP_W]),
          .record_valid(record_valid[index]),
          .record_kept(record_kept[index]),
          .record_way(record_way[index*DWAY_W+:DWAY_W]),
          .pending_valid(pending_valid[index]),
          .pending_way(pending_way[index*CWAY_W+:CWAY_W]),
          .expect_snoop_data(expect_snoop_data[index]),
          .data_host(data_host[index*HOST_W+:HOST_W]),
          .expect_write(expect_write[index]),
          .expect_ack(expect_ack[index]),
          .in_pipe(in_pipe[index]),
          .targets(targets[index*HOSTS+:HOSTS]),
          .waiting(waiting[index])
      );

      // OWN MESSAGE CHECKS
      wire [HOSTS-1:0] own_targets = targets[index*HOSTS+:HOSTS];
      wire own_host_ack = (host[index*HOST_W+:HOST_W] == s_ack_host[HOST_W-1:0]);
      wire own_host_beat = (host[index*HOST_W+:HOST_W] == beat_head_host[HOST_W-1:0]);
      wire own_data_host = (data_host[index*HOST_W+:HOST_W] == beat_head_host[HOST_W-1:0]);

      assign ack_hit[index] = (s_ack_tracker == MESSAGE_ID) & ack_host_ok & expect_ack[index] &
          own_host_ack;
      assign snoop_hit[index] = (s_snprsp_tracker == MESSAGE_ID) & snoop_host_ok &
          own_targets[s_snprsp_host[HOST_W-1:0]] & ~(s_snprsp_data & expect_snoop_data[index]);
      assign beat_hit[index] = (beat_head_tracker == MESSAGE_ID) & beat_host_ok &
          ((beat_head_kind == `DMSC_DATI_KIND_SNOOP) ?
           ((expect_snoop_data[index] & own_data_host) | own_targets[beat_head_host[HOST_W-1:0]]) :
           (expect_write[index] & own_host_beat));

      assign handoff[index] = ~settle_here & waiting[index] & ~fresh[index] &
          ~wait_reserve[index] & ack_wake;
      assign tracker_set[index*CSET_W+:CSET_W] = la[index*LA_W+SET_LSB+:CSET_W];
    end
  endgenerate

  assign evict_free = ~valid[REQUEST_POOL+:EVICT_TRACKERS];
  assign evict_held = hold_valid[REQUEST_POOL+:EVICT_TRACKERS];
  assign maint_free = ~valid[MAINT_BASE+:MAINT_TRACKERS];
  assign tracker_busy = valid;
  assign tracker_poison = poison;
  assign tracker_host = host;
  assign tracker_way = pending_way;

  // REQUEST CLASS
  // Written at allocation and kept for the life of the transaction. An eviction tracker takes
  // the class of the pass that created it. Maintenance trackers have no class.
  localparam CLASS_W = `DMSC_CLASS_W;
  localparam CLASSED = REQUEST_POOL + EVICT_TRACKERS;
  localparam KIND_FIRST = 1'b0;

  reg [CLASSED*CLASS_W-1:0] class_reg;
  integer class_entry;

  always @(posedge clk) begin
    if (rst) begin
      class_reg <= {(CLASSED * CLASS_W) {1'b0}};
    end else begin
      for (class_entry = 0; class_entry < CLASSED; class_entry = class_entry + 1) begin
        if (class_entry < REQUEST_POOL) begin
          if (request_alloc[class_entry]) begin
            class_reg[class_entry*CLASS_W+:CLASS_W] <= s_req_class;
          end
        end else if (evict_alloc_valid && evict_alloc_index == class_entry[TRACKER_W-1:0]) begin
          class_reg[class_entry*CLASS_W+:CLASS_W] <= evict_alloc_class;
        end
      end
    end
  end

  // NO-ALLOCATE FLAG
  // Set by a request's first pass that missed under an empty mask, and kept until the tracker
  // is allocated again, so its later update passes write around the cache.
  reg [REQUEST_POOL-1:0] no_allocate_reg;

  always @(posedge clk) begin
    if (rst) begin
      no_allocate_reg <= {REQUEST_POOL{1'b0}};
    end else begin
      for (class_entry = 0; class_entry < REQUEST_POOL; class_entry = class_entry + 1) begin
        if (request_alloc[class_entry]) begin
          no_allocate_reg[class_entry] <= 1'b0;
        end else if (dec_valid && dec_no_allocate && dec_kind == KIND_FIRST &&
                     dec_tracker == class_entry[TRACKER_W-1:0]) begin
          no_allocate_reg[class_entry] <= 1'b1;
        end
      end
    end
  end

  // CLASS READ AT P1
  // A tracker has one pass in the pipeline at a time, so neither register changes between
  // the read and the pass's P4.
  wire [TRACKERS*CLASS_W-1:0] class_all = {{(MAINT_TRACKERS * CLASS_W) {1'b0}}, class_reg};
  wire [TRACKERS-1:0] no_allocate_all = {{(TRACKERS - REQUEST_POOL) {1'b0}}, no_allocate_reg};
  reg [CLASS_W-1:0] p2_class_reg;
  reg p2_no_allocate_reg;

  always @(posedge clk) begin
    if (p1_valid) begin
      p2_class_reg       <= class_all[p1_tracker*CLASS_W+:CLASS_W];
      p2_no_allocate_reg <= no_allocate_all[p1_tracker];
    end
  end

  assign p2_class       = p2_class_reg;
  assign p2_no_allocate = p2_no_allocate_reg;

endmodule
