// Proof harness for the slice trackers, driven through their ports by a model of the tag pipeline.
`include "dmsc_defs.vh"
module tracker_proof #(
    parameter HOSTS          = 2,
    parameter CACHE_WAYS     = 2,
    parameter CACHE_SETS     = 4,
    parameter DIR_WAYS       = 2,
    parameter DIR_SETS       = 4,
    parameter TRACKERS       = 16,
    parameter EVICT_TRACKERS = 4,
    parameter MAINT_TRACKERS = 2,
    parameter LINE_BITS      = 1,   // line address bits that vary
    parameter BOUND          = 9    // cycles of its own a head request may take
) (
    input clk,
    input rst,

    // REQUESTS
    input                                         request,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] request_host,
    input [                   `DMSC_REQ_OP_W-1:0] request_op,
    input [                      `DMSC_RID_W-1:0] request_rid,
    input [                        LINE_BITS-1:0] request_line,
    input                                         watch,

    // PIPELINE CHOICES
    input take_new,
    input issue_staged,
    input take_cont,

    // DECISIONS
    input [          HOSTS-1:0] decide_targets,
    input                       decide_fill,
    input                       decide_response,
    input                       decide_after,
    input                       decide_ack,
    input                       decide_owner,
    input [  `DMSC_STATE_W-1:0] decide_grant,
    input [`DMSC_RSPO_OP_W-1:0] decide_response_op,

    // ANSWERS
    input                                         snoop_answer,
    input [                 $clog2(TRACKERS)-1:0] snoop_tracker,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] snoop_host,
    input                                         snoop_shared,
    input                                         fill_answer,
    input [                 $clog2(TRACKERS)-1:0] fill_tracker,
    input                                         response_send,
    input [                 $clog2(TRACKERS)-1:0] response_send_tracker,
    input                                         response_deliver,
    input [                 $clog2(TRACKERS)-1:0] response_deliver_tracker,
    input                                         ack_answer,
    input [                 $clog2(TRACKERS)-1:0] ack_tracker
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam REQUEST_POOL = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;
  localparam LA_W = `DMSC_LA_W;
  localparam OP_W = `DMSC_REQ_OP_W;
  localparam STAGES = 7;
  localparam KIND_FIRST = 1'b0;
  localparam COUNT_W = $clog2(BOUND + 1) + 1;

  // UNIT UNDER PROOF
  wire s_req_ready;
  wire [MAINT_TRACKERS-1:0] maint_free;
  wire [TRACKERS-1:0] tracker_busy;
  wire [TRACKERS-1:0] tracker_poison;
  wire beat_head_ok;
  wire m_new_valid;
  wire [TRACKER_W-1:0] m_new_tracker;
  wire [OP_W-1:0] m_new_op;
  wire [HOST_W-1:0] m_new_host;
  wire [LA_W-1:0] m_new_la;
  wire m_cont_valid;
  wire [TRACKER_W-1:0] m_cont_tracker;
  wire m_cont_kind;
  wire [OP_W-1:0] m_cont_op;
  wire m_cont_evict;
  wire [HOST_W-1:0] m_cont_host;
  wire [LA_W-1:0] m_cont_la;
  wire m_cont_record_valid;
  wire [$clog2(DIR_WAYS)-1:0] m_cont_record_way;
  wire m_cont_merge;
  wire m_cont_refetch;
  wire m_cont_rewrite;
  wire m_cont_probe;
  wire m_cont_poison;
  wire m_cont_forget;
  wire [HOSTS-1:0] m_cont_live;
  wire p2_chain_hit;
  wire [TRACKER_W-1:0] p2_chain_index;
  wire [CACHE_WAYS-1:0] p2_cache_pending;
  wire [DIR_WAYS-1:0] p2_dir_recorded;
  wire [DIR_WAYS-1:0] p2_dir_held;
  wire [EVICT_TRACKERS-1:0] evict_free;
  wire [EVICT_TRACKERS-1:0] evict_held;
  wire [TRACKERS-1:0] send_data_ready;
  wire [TRACKERS-1:0] send_fill_ready;
  wire [TRACKERS-1:0] send_rsp_ready;
  wire [TRACKERS-1:0] feed_ready;
  wire [TRACKERS*HOST_W-1:0] tracker_host;
  wire [TRACKERS*`DMSC_RID_W-1:0] tracker_rid;
  wire [TRACKERS*`DMSC_STATE_W-1:0] tracker_grant;
  wire [TRACKERS*`DMSC_RSPO_OP_W-1:0] tracker_rsp_op;
  wire [TRACKERS-1:0] tracker_locked;
  wire [TRACKERS-1:0] tracker_fill_cache;
  wire [TRACKERS*$clog2(CACHE_WAYS)-1:0] tracker_way;
  wire [TRACKERS*$clog2(CACHE_SETS)-1:0] tracker_set;
  wire protocol_error;
  wire [1:0] protocol_error_count;
  wire [LA_W-1:0] protocol_error_la;

  // Kept by the pipeline model below
  reg [TRACKERS-1:0] busy_before;
  reg [TRACKERS-1:0] popped;
  reg [TRACKERS-1:0][LA_W-1:0] line_of;
  reg [TRACKERS-1:0][HOST_W-1:0] host_of;
  reg [TRACKERS-1:0][TRACKERS-1:0] older;  // busy requests on the same line, sent earlier
  reg [TRACKERS-1:0] older_before;  // older requests still busy a cycle ago
  reg [TRACKERS-1:0][HOSTS-1:0] snoops;
  reg [TRACKERS-1:0] filling;
  reg [TRACKERS-1:0] delivering;
  reg [TRACKERS-1:0] delivered;
  reg [TRACKERS-1:0] acking;
  reg p1_valid;
  reg [LA_W-1:0] p1_la;
  wire order_valid;
  wire [TRACKER_W-1:0] order_tracker;
  wire dec_valid;
  wire [TRACKER_W-1:0] dec_tracker;
  wire p6_done_valid;
  wire [TRACKER_W-1:0] p6_done_tracker;
  wire m_new_ready;
  wire m_cont_ready;

  dmsc_tracker #(
      .HOSTS         (HOSTS),
      .CACHE_WAYS    (CACHE_WAYS),
      .CACHE_SETS    (CACHE_SETS),
      .DIR_WAYS      (DIR_WAYS),
      .DIR_SETS      (DIR_SETS),
      .TRACKERS      (TRACKERS),
      .EVICT_TRACKERS(EVICT_TRACKERS),
      .MAINT_TRACKERS(MAINT_TRACKERS)
  ) u_dut (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (1'b1),
      .s_req_valid         (request),
      .s_req_ready         (s_req_ready),
      .s_req_host          (`DMSC_HOST_ID_W'(request_host)),
      .s_req_op            (request_op),
      .s_req_prefetch      (request_op == `DMSC_REQ_PREFETCH),
      .s_req_rid           (request_rid),
      .s_req_la            (LA_W'(request_line)),
      .s_req_class         (4'd0),
      .s_ack_valid         (ack_answer),
      .s_ack_host          (`DMSC_HOST_ID_W'(host_of[ack_tracker])),
      .s_ack_tracker       (`DMSC_TRACKER_ID_W'(ack_tracker)),
      .s_snprsp_valid      (snoop_answer),
      .s_snprsp_host       (`DMSC_HOST_ID_W'(snoop_host)),
      .s_snprsp_tracker    (`DMSC_TRACKER_ID_W'(snoop_tracker)),
      .s_snprsp_shared     (snoop_shared),
      .s_snprsp_data       (1'b0),
      .s_snprsp_removed    (1'b0),
      .maint_alloc_valid   (1'b0),
      .maint_alloc_index   ({TRACKER_W{1'b0}}),
      .maint_alloc_la      ({LA_W{1'b0}}),
      .maint_issue         (1'b0),
      .maint_issue_tracker ({TRACKER_W{1'b0}}),
      .maint_free          (maint_free),
      .tracker_busy        (tracker_busy),
      .tracker_poison      (tracker_poison),
      .close_valid         (1'b0),
      .close_host          ({`DMSC_HOST_ID_W{1'b0}}),
      .beat_head_valid     (1'b0),
      .beat_head_host      ({`DMSC_HOST_ID_W{1'b0}}),
      .beat_head_tracker   ({`DMSC_TRACKER_ID_W{1'b0}}),
      .beat_head_beat      (1'b0),
      .beat_head_kind      (1'b0),
      .beat_head_ok        (beat_head_ok),
      .beat_win            (1'b0),
      .beat_dropped        (1'b0),
      .fill_taken          (fill_answer),
      .fill_index          (fill_tracker),
      .fill_to_cache       (1'b0),
      .fill_poisoned       (1'b0),
      .fill_origin         (fill_tracker),
      .feed_pushed         (1'b0),
      .feed_pushed_index   ({TRACKER_W{1'b0}}),
      .update_pushed       (1'b0),
      .update_pushed_index ({TRACKER_W{1'b0}}),
      .bank_done           (1'b0),
      .bank_done_index     ({TRACKER_W{1'b0}}),
      .m_new_valid         (m_new_valid),
      .m_new_ready         (m_new_ready),
      .m_new_tracker       (m_new_tracker),
      .m_new_op            (m_new_op),
      .m_new_host          (m_new_host),
      .m_new_la            (m_new_la),
      .m_cont_valid        (m_cont_valid),
      .m_cont_ready        (m_cont_ready),
      .m_cont_tracker      (m_cont_tracker),
      .m_cont_kind         (m_cont_kind),
      .m_cont_op           (m_cont_op),
      .m_cont_evict        (m_cont_evict),
      .m_cont_host         (m_cont_host),
      .m_cont_la           (m_cont_la),
      .m_cont_record_valid (m_cont_record_valid),
      .m_cont_record_way   (m_cont_record_way),
      .m_cont_merge        (m_cont_merge),
      .m_cont_refetch      (m_cont_refetch),
      .m_cont_rewrite      (m_cont_rewrite),
      .m_cont_probe        (m_cont_probe),
      .m_cont_poison       (m_cont_poison),
      .m_cont_forget       (m_cont_forget),
      .m_cont_live         (m_cont_live),
      .m_pf_valid          (),
      .m_pf_ready          (1'b0),
      .m_pf_tracker        (),
      .m_pf_host           (),
      .m_pf_la             (),
      .tracker_prefetch    (),
      .pf_budget_drop      (),
      .pf_age_drop         (),
      .pf_filled           (),
      .p1_valid            (p1_valid),
      .p1_la               (p1_la),
      .p2_chain_hit        (p2_chain_hit),
      .p2_chain_index      (p2_chain_index),
      .p2_cache_pending    (p2_cache_pending),
      .p2_chain_takeable   (),
      .p2_takeable_tail    (),
      .p2_prefetch_pending (),
      .p2_dir_recorded     (p2_dir_recorded),
      .p2_dir_held         (p2_dir_held),
      .p1_tracker          ({TRACKER_W{1'b0}}),
      .p2_class            (),
      .p2_no_allocate      (),
      .order_valid         (order_valid),
      .order_tracker       (order_tracker),
      .order_join          (p2_chain_hit),
      .order_predecessor   (p2_chain_index),
      .order_drop          (1'b0),
      .order_takeover      (1'b0),
      .handover_valid      (1'b0),
      .handover_from       ({TRACKER_W{1'b0}}),
      .kill_valid          (3'b000),
      .kill_tracker        ({(3 * TRACKER_W) {1'b0}}),
      .dec_valid           (dec_valid),
      .dec_tracker         (dec_tracker),
      .dec_kind            (KIND_FIRST),
      .dec_replay          (1'b0),
      .dec_rerun           (1'b0),
      .dec_snoop_targets   (decide_targets),
      .dec_fill            (decide_fill),
      .dec_read_data       (1'b0),
      .dec_grant           (decide_grant),
      .dec_rsp_valid       (decide_response),
      .dec_rsp_op          (decide_response_op),
      .dec_rsp_after       (decide_after),
      .dec_write_data      (1'b0),
      .dec_write_feed      (1'b0),
      .dec_write_merge     (1'b0),
      .dec_ack             (decide_ack),
      .dec_record_valid    (1'b0),
      .dec_record_way      ({$clog2(DIR_WAYS) {1'b0}}),
      .dec_pending_valid   (1'b0),
      .dec_pending_way     ({$clog2(CACHE_WAYS) {1'b0}}),
      .dec_defer           (1'b0),
      .dec_probe           (1'b0),
      .dec_reserve         (1'b0),
      .dec_reserve_way     ({$clog2(DIR_WAYS) {1'b0}}),
      .dec_owner           (decide_owner),
      .dec_poison          (1'b0),
      .dec_no_allocate     (1'b0),
      .evict_alloc_valid   (1'b0),
      .evict_alloc_index   ({TRACKER_W{1'b0}}),
      .evict_alloc_la      ({LA_W{1'b0}}),
      .evict_alloc_targets ({HOSTS{1'b0}}),
      .evict_alloc_owner   (1'b0),
      .evict_alloc_defer   (1'b0),
      .evict_alloc_way     ({$clog2(DIR_WAYS) {1'b0}}),
      .evict_alloc_class   (4'd0),
      .evict_free          (evict_free),
      .evict_held          (evict_held),
      .p6_done_valid       (p6_done_valid),
      .p6_done_tracker     (p6_done_tracker),
      .p6_data_group       ('0),
      .p6_refetch_group    ('0),
      .p6_rewrite_group    ('0),
      .bypass_sent         (1'b0),
      .fill_sent           (1'b0),
      .send_data_ready     (send_data_ready),
      .send_fill_ready     (send_fill_ready),
      .send_rsp_ready      (send_rsp_ready),
      .feed_ready          (feed_ready),
      .data_sent           (1'b0),
      .data_sent_index     ({TRACKER_W{1'b0}}),
      .data_delivered      (1'b0),
      .data_delivered_index({TRACKER_W{1'b0}}),
      .rsp_sent            (response_send),
      .rsp_sent_index      (response_send_tracker),
      .rsp_delivered       (response_deliver),
      .rsp_delivered_index (response_deliver_tracker),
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

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // NEW REQUEST STAGE
  // A new request taken from the tracker's queue enters P1 at once when the pipeline picks
  // it and nothing is staged, and waits in one staging register otherwise. A continuation
  // pass enters P1 in the cycle it is taken.
  reg                  staged_valid;
  reg  [TRACKER_W-1:0] staged_tracker;
  reg  [     LA_W-1:0] staged_la;
  wire                 pop_new = m_new_valid & m_new_ready;
  wire                 issue_direct = pop_new & ~staged_valid & issue_staged;
  wire                 issue_new = (staged_valid & issue_staged) | issue_direct;
  wire                 issue_cont = m_cont_valid & take_cont & ~issue_new;
  wire [TRACKER_W-1:0] issue_tracker = staged_valid ? staged_tracker : m_new_tracker;
  wire [     LA_W-1:0] issue_la = staged_valid ? staged_la : m_new_la;

  assign m_new_ready  = m_new_valid & take_new & (~staged_valid | issue_staged);
  assign m_cont_ready = issue_cont;

  always @(posedge clk) begin
    if (rst) begin
      staged_valid <= 1'b0;
    end else begin
      staged_valid <= pop_new ? ~issue_direct : staged_valid & ~issue_staged;
    end
    if (pop_new) begin
      staged_tracker <= m_new_tracker;
      staged_la      <= m_new_la;
    end
  end

  // PIPELINE P1 TO P7
  // A new pass that joins a chain at P2 is dropped there.
  reg [   STAGES:1] stage_valid;
  reg [   STAGES:1] stage_new;
  reg [STAGES:1][TRACKER_W-1:0] stage_tracker;
  integer stage;

  always @(posedge clk) begin
    if (rst) begin
      stage_valid <= {STAGES{1'b0}};
    end else begin
      stage_valid[1] <= issue_new | issue_cont;
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        stage_valid[stage] <= stage_valid[stage-1] & ~(stage == 3 && stage_new[2] && p2_chain_hit);
      end
    end
    stage_new[1] <= issue_new;
    stage_tracker[1] <= issue_new ? issue_tracker : m_cont_tracker;
    p1_la <= issue_new ? issue_la : m_cont_la;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      stage_new[stage] <= stage_new[stage-1];
      stage_tracker[stage] <= stage_tracker[stage-1];
    end
  end

  always @* begin
    p1_valid = stage_valid[1];
  end

  assign order_valid     = stage_valid[2] & stage_new[2];
  assign order_tracker   = stage_tracker[2];
  assign dec_valid       = stage_valid[4];
  assign dec_tracker     = stage_tracker[4];
  assign p6_done_valid   = stage_valid[7];
  assign p6_done_tracker = stage_tracker[7];

  // REQUESTS
  always @* begin
    if (started && !rst) begin
      assume ({1'b0, request_host} < HOSTS);
      assume (request_op <= `DMSC_REQ_CLEAN_EVICT);
    end
  end

  // WHAT EACH TRACKER WAITS ON
  // The harness is the pipeline, so it keeps each tracker's line, requester and open answers.
  wire [TRACKERS-1:0] freed = busy_before & ~tracker_busy;
  integer tracker;
  integer other;

  always @(posedge clk) begin
    busy_before <= rst ? {TRACKERS{1'b0}} : tracker_busy;
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      if (rst || freed[tracker]) begin
        popped[tracker]     <= 1'b0;
        snoops[tracker]     <= {HOSTS{1'b0}};
        filling[tracker]    <= 1'b0;
        delivering[tracker] <= 1'b0;
        delivered[tracker]  <= 1'b0;
        acking[tracker]     <= 1'b0;
        older[tracker]      <= {TRACKERS{1'b0}};
      end else begin
        if (pop_new && m_new_tracker == tracker) begin
          popped[tracker]  <= 1'b1;
          line_of[tracker] <= m_new_la;
          host_of[tracker] <= m_new_host;
          for (other = 0; other < TRACKERS; other = other + 1) begin
            older[tracker][other] <= popped[other] & tracker_busy[other] & ~freed[other] &
                (line_of[other] == m_new_la);
          end
        end else begin
          older[tracker] <= older[tracker] & ~freed;
        end
        if (dec_valid && dec_tracker == tracker) begin
          snoops[tracker]  <= decide_targets;
          filling[tracker] <= decide_fill;
          acking[tracker]  <= decide_ack;
        end
        if (snoop_answer && snoop_tracker == tracker) begin
          snoops[tracker][snoop_host] <= 1'b0;
        end
        if (fill_answer && fill_tracker == tracker) filling[tracker] <= 1'b0;
        if (response_send && response_send_tracker == tracker) delivering[tracker] <= 1'b1;
        if (response_deliver && response_deliver_tracker == tracker) begin
          delivering[tracker] <= 1'b0;
          delivered[tracker]  <= 1'b1;
        end
        if (ack_answer && ack_tracker == tracker) acking[tracker] <= 1'b0;
      end
    end
  end

  // ANSWERS
  // Each answer is for a tracker that waits on it, and a host acknowledges only what it
  // has received.
  always @* begin
    if (started && !rst) begin
      assume (!decide_ack || decide_response);
      assume (!snoop_answer || snoops[snoop_tracker][snoop_host]);
      assume (!fill_answer || filling[fill_tracker]);
      assume (!response_send || send_rsp_ready[response_send_tracker]);
      assume (!response_deliver || delivering[response_deliver_tracker]);
      assume (!ack_answer || (acking[ack_tracker] && delivered[ack_tracker]));
    end
  end

  // WATCHED REQUEST
  // One arbitrary request is timed from the cycle no older request of its line is busy.
  // Cycles in which it waits on an answer, or the pipeline holds back a pass, are not
  // counted, so the count is the trackers' own latency.
  reg watching;
  reg [TRACKER_W-1:0] watched;
  reg [COUNT_W-1:0] own_cycles;
  wire watched_head = watching & ((older[watched] & tracker_busy) == {TRACKERS{1'b0}});
  wire                 watched_waits = (snoops[watched] != {HOSTS{1'b0}}) | filling[watched] |
      delivering[watched] | (send_rsp_ready[watched] & ~(response_send &&
      response_send_tracker == watched)) | (acking[watched] & ~ack_answer) |
      (m_new_valid & ~m_new_ready) | (staged_valid & ~issue_staged) |
      (m_cont_valid & ~m_cont_ready);

  always @(posedge clk) begin
    if (rst) begin
      watching   <= 1'b0;
      own_cycles <= {COUNT_W{1'b0}};
    end else if (!watching && pop_new && watch) begin
      watching   <= 1'b1;
      watched    <= m_new_tracker;
      own_cycles <= {COUNT_W{1'b0}};
    end else if (watching && freed[watched]) begin
      watching <= 1'b0;
    end else if (watched_head && !watched_waits) begin
      own_cycles <= own_cycles + 1'b1;
    end
  end

  // ROOM FOR A REQUEST
  // The design picks a free tracker a cycle ahead, so a request is taken exactly when a tracker
  // was free in the cycle before and was not the one taken then.
  integer free_count;
  reg room_expected;

  always @* begin
    free_count = 0;
    for (tracker = 0; tracker < REQUEST_POOL; tracker = tracker + 1) begin
      free_count = free_count + {31'd0, ~tracker_busy[tracker]};
    end
  end

  always @(posedge clk) begin
    room_expected <= rst | (free_count > {31'd0, request & s_req_ready});
  end

  // PROPERTIES
  // A successor may be offered a pass in its predecessor's last cycle, once the CompAck is in,
  // so a continuation is checked against the trackers still busy in the cycle after.
  reg [TRACKERS-1:0] older_busy;
  reg offered;
  reg [TRACKER_W-1:0] offered_tracker;

  always @(posedge clk) begin
    offered <= ~rst & m_cont_valid;
    offered_tracker <= m_cont_tracker;
  end

  always @* begin
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      older_busy[tracker] = |(older[tracker] & tracker_busy);
    end
  end

  always @(posedge clk) begin
    if (started && !rst) begin
      a_allocate_free :
      assert (!pop_new || ({1'b0, m_new_tracker} < REQUEST_POOL && tracker_busy[m_new_tracker] &&
                           !popped[m_new_tracker]));
      a_room : assert (s_req_ready == room_expected);
      a_room_free : assert (!s_req_ready || tracker_busy[REQUEST_POOL-1:0] != {REQUEST_POOL{1'b1}});
      a_none_lost : assert ((freed & ~popped) == {TRACKERS{1'b0}});
      a_line_order : assert ((freed & (older_busy | older_before)) == {TRACKERS{1'b0}});
      a_one_head_decides : assert (!dec_valid || !older_busy[dec_tracker]);
      a_one_head_continues : assert (!offered || !older_busy[offered_tracker]);
      a_one_head_responds : assert ((send_rsp_ready & older_busy) == {TRACKERS{1'b0}});
      a_bound : assert (own_cycles <= BOUND);
      a_no_protocol_error : assert (!protocol_error);
      a_no_message_error : assert (!u_dut.message_error);
    end
  end

  always @(posedge clk) begin
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      older_before[tracker] <= |(older[tracker] & tracker_busy);
    end
  end

endmodule
