// Proof harness for a prefetch pass from the P3 decision through the P4 commit, with free set contents.
`include "dmsc_defs.vh"

module prefetch_pass_proof #(
    parameter HOSTS      = 3,
    parameter POINTERS   = 2,
    parameter SLICES     = 2,
    parameter CACHE_WAYS = 4,
    parameter CACHE_SETS = 4,
    parameter DIR_WAYS   = 4,
    parameter DIR_SETS   = 4,
    parameter TRACKERS   = 4,
    parameter HOST_W     = (HOSTS > 1) ? $clog2(HOSTS) : 1,
    parameter POINTER_W  = (POINTERS >= HOSTS) ? HOSTS : POINTERS * (HOST_W + 1),
    parameter CWAY_W     = $clog2(CACHE_WAYS),
    parameter DWAY_W     = $clog2(DIR_WAYS),
    parameter CTAG_W     = `DMSC_TAG_W(SLICES, CACHE_SETS),
    parameter DTAG_W     = `DMSC_TAG_W(SLICES, DIR_SETS),
    parameter LSTATE_W   = `DMSC_LINE_STATE_W,
    parameter DSTATE_W   = `DMSC_DIR_STATE_W,
    parameter RRPV_W     = `DMSC_RRPV_W
) (
    input clk,
    input rst,

    // PASS AT P3
    input                        p3_valid,
    input                        p3_killed,
    input                        p3_kill,
    input                        kind,
    input                        refetch,
    input                        rewrite,
    input                        probe,
    input                        merge,
    input [          HOST_W-1:0] host,
    input [      `DMSC_LA_W-1:0] la,
    input                        op_record_valid,
    input [          DWAY_W-1:0] op_record_way,
    input [           HOSTS-1:0] live,
    input [           HOSTS-1:0] host_enable,
    input [          DWAY_W-1:0] rotate,
    input                        failed,
    input                        failed_overflow,
    input                        invalidate_busy,
    input                        takeover,
    input [      CACHE_WAYS-1:0] prefetch_pending,
    input                        class_pass,
    input                        no_allocate_flag,
    input [`DMSC_SLICE_ID_W-1:0] slice_index,

    // MAINTENANCE MODE
    input [`DMSC_MAINT_OP_W-1:0] mode_op,
    input                        mode_cache,
    input [          HOST_W-1:0] mode_host,
    input [      `DMSC_LA_W-1:0] mode_start_la,
    input [      `DMSC_LA_W-1:0] mode_end_la,

    // CACHE SET
    input [         CACHE_WAYS-1:0] cache_match,
    input [         CACHE_WAYS-1:0] cache_valid,
    input [CACHE_WAYS*LSTATE_W-1:0] cache_state,
    input [  CACHE_WAYS*CTAG_W-1:0] cache_tag,
    input [         CACHE_WAYS-1:0] cache_single,
    input [         CACHE_WAYS-1:0] cache_tag_double,
    input [         CACHE_WAYS-1:0] cache_state_double,
    input [CACHE_WAYS*LSTATE_W-1:0] cache_state_corrected,
    input [  CACHE_WAYS*CTAG_W-1:0] cache_tag_corrected,
    input [  CACHE_WAYS*RRPV_W-1:0] rrpv,
    input [         CACHE_WAYS-1:0] cache_allowed,
    input [         CACHE_WAYS-1:0] cache_mask,
    input [         CACHE_WAYS-1:0] cache_pending,

    // DIRECTORY SET
    input [          DIR_WAYS-1:0] dir_match,
    input [          DIR_WAYS-1:0] dir_state_double,
    input [ DIR_WAYS*DSTATE_W-1:0] dir_state,
    input [DIR_WAYS*POINTER_W-1:0] dir_pointers,
    input [   DIR_WAYS*DTAG_W-1:0] dir_tag,
    input [          DIR_WAYS-1:0] dir_single,
    input [          DIR_WAYS-1:0] dir_tag_double,
    input [ DIR_WAYS*DSTATE_W-1:0] dir_state_corrected,
    input [DIR_WAYS*POINTER_W-1:0] dir_pointers_corrected,
    input [   DIR_WAYS*DTAG_W-1:0] dir_tag_corrected,
    input [          DIR_WAYS-1:0] dir_recorded,
    input [          DIR_WAYS-1:0] dir_held,
    input                          defer_room,

    // P3 CONTEXT OUTSIDE THE DECISION
    input                               p3_evict_claim,
    input [       $clog2(TRACKERS)-1:0] p3_tracker,
    input [     $clog2(CACHE_SETS)-1:0] p3_cache_set,
    input [       $clog2(DIR_SETS)-1:0] p3_dir_set,
    input                               p3_poison,
    input [          `DMSC_CLASS_W-1:0] p3_class,
    input [(CACHE_WAYS+DIR_WAYS)*8-1:0] p3_way_syndromes,
    input                               p3_ctx_flush,
    input                               p3_no_allocate,
    input [       $clog2(TRACKERS)-1:0] p3_taken_tracker
);

  // A prefetch runs on a request tracker, which is never an eviction or maintenance tracker.
  // It gets no grant, so it never takes the forget pass of a removed requester either.
  wire [`DMSC_REQ_OP_W-1:0] op = `DMSC_REQ_PREFETCH;
  wire evict = 1'b0;
  wire maint = 1'b0;
  wire forget = 1'b0;
  wire p3_scan = 1'b0;
  wire first_pass = (kind == 1'b0);

  // OP DECODE
  // The pipeline decodes the op of a request's first pass at P2, and so does the harness.
  localparam OPS = 1 << `DMSC_REQ_OP_W;
  localparam [OPS-1:0] FIRST_OP = 1;

  wire [OPS-1:0] op_request = (first_pass && !evict) ? (FIRST_OP << op) : {OPS{1'b0}};

  // DIRECTORY MATCH AS P2 FORMS IT
  wire dir_match_found = |dir_match;
  wire [DIR_WAYS-1:0] dir_match_lowest = dir_match & (~dir_match + 1'b1);
  wire [DWAY_W-1:0] dir_match_index;
  // verilator lint_off UNUSEDSIGNAL
  wire match_encoded;
  // verilator lint_on UNUSEDSIGNAL

  dmsc_priority_encode #(
      .N(DIR_WAYS)
  ) u_match_encode (
      .request(dir_match),
      .index  (dir_match_index),
      .found  (match_encoded)
  );

  // P3 REQUEST DECISION
  wire base_replay;
  wire base_rerun;
  wire [HOSTS-1:0] base_targets;
  wire base_snoop_data;
  wire base_broadcast;
  wire base_fill;
  wire base_read_data;
  wire base_write_data;
  wire base_rsp_valid;
  wire base_ack;
  wire base_record_valid;
  wire [DWAY_W-1:0] base_record_way;
  wire base_pending_valid;
  wire base_no_allocate;
  wire base_evict_alloc;
  wire base_defer;
  wire base_probe_start;
  wire base_way_reserve;
  wire base_cache_write;
  wire [CACHE_WAYS*LSTATE_W-1:0] base_cache_state_row;
  wire [CACHE_WAYS*CTAG_W-1:0] base_cache_tag_row;
  wire [CACHE_WAYS-1:0] base_cache_keep;
  wire [CACHE_WAYS*RRPV_W-1:0] base_rrpv_row;
  wire base_dir_row_write;
  wire [DIR_WAYS*DSTATE_W-1:0] base_dir_state_row;
  wire [DIR_WAYS*POINTER_W-1:0] base_dir_pointers_row;
  wire [DIR_WAYS*DTAG_W-1:0] base_dir_tag_row;
  wire [DIR_WAYS-1:0] base_dir_keep;
  wire [DIR_WAYS-1:0] base_next_write;
  wire [DIR_WAYS*DSTATE_W-1:0] base_next_state;
  wire [DIR_WAYS*POINTER_W-1:0] base_next_pointers;
  wire [DIR_WAYS-1:0] base_next_snoops;
  wire base_cmd_valid;
  wire [CWAY_W-1:0] base_cmd_way;
  wire base_ctx_read;
  wire base_ctx_victim;
  wire [`DMSC_LA_W-1:0] base_ctx_victim_la;
  wire base_ctx_update;
  wire base_ctx_around;
  wire base_bypass_ok;
  wire base_uses_victim;
  wire base_hit_event;
  wire base_miss_event;
  wire base_evict_event;
  wire [3:0] base_ecc_type;
  wire base_ecc_directory;
  wire [3:0] base_ecc_way;
  wire base_prefetch_drop;
  wire base_takeover;
  wire base_useful;
  wire hit_prefetched;
  wire victim_prefetched;
  wire uses_victim;

  // P3 DECISION AND P4 OUTPUTS
  wire p3_replay;
  wire p3_rerun;
  wire [HOSTS-1:0] p3_targets;
  wire p3_snoop_data;
  wire p3_broadcast;
  wire p3_fill;
  wire p3_read_data;
  wire [`DMSC_STATE_W-1:0] p3_grant;
  wire p3_rsp_valid;
  wire [`DMSC_RSPO_OP_W-1:0] p3_rsp_op;
  wire p3_rsp_after;
  wire p3_write_data;
  wire p3_write_feed;
  wire p3_write_merge;
  wire p3_ack;
  wire p3_record_valid;
  wire [DWAY_W-1:0] p3_record_way;
  wire p3_pending_valid;
  wire [CWAY_W-1:0] p3_pending_way;
  wire p3_evict_alloc;
  wire p3_evict_defer;
  wire [DWAY_W-1:0] p3_evict_way;
  wire p3_defer;
  wire p3_probe_start;
  wire p3_reserve;
  wire [DWAY_W-1:0] p3_reserve_way;
  wire [DIR_WAYS*`DMSC_LA_W-1:0] p3_dir_way_la;
  wire [CACHE_WAYS-1:0] base_cache_key_ways;
  wire [CACHE_WAYS-1:0] p3_cache_key_ways;
  wire [DIR_WAYS-1:0] p3_next_ways;
  wire [DIR_WAYS*DSTATE_W-1:0] p3_next_state = base_next_state;
  wire [DIR_WAYS*POINTER_W-1:0] p3_next_pointers = base_next_pointers;
  wire [HOSTS-1:0] p3_evict_targets;
  wire p3_evict_owner;
  wire p3_evict_broadcast;
  wire p3_cache_write;
  wire [CACHE_WAYS*LSTATE_W-1:0] p3_cache_state_row;
  wire [CACHE_WAYS*CTAG_W-1:0] p3_cache_tag_row;
  wire [CACHE_WAYS-1:0] p3_cache_keep;
  wire [CACHE_WAYS*RRPV_W-1:0] p3_rrpv_row;
  wire p3_dir_row_write;
  wire [DIR_WAYS*DSTATE_W-1:0] p3_dir_state_row;
  wire [DIR_WAYS*POINTER_W-1:0] p3_dir_pointers_row;
  wire [DIR_WAYS*DTAG_W-1:0] p3_dir_tag_row;
  wire [DIR_WAYS-1:0] p3_dir_keep;
  wire [DIR_WAYS-1:0] p3_outcome_write;
  wire [DIR_WAYS*DSTATE_W-1:0] p3_outcome_state;
  wire [DIR_WAYS*POINTER_W-1:0] p3_outcome_pointers;
  wire p3_cmd_valid;
  wire [CWAY_W-1:0] p3_cmd_way;
  wire p3_ctx_read;
  wire p3_ctx_victim;
  wire [`DMSC_LA_W-1:0] p3_ctx_victim_la;
  wire p3_ctx_update;
  wire p3_ctx_around;
  wire p3_ctx_dirty;
  wire p3_bypass_ok;
  wire p3_hit_event;
  wire p3_miss_event;
  wire p3_evict_event;
  wire [3:0] p3_ecc_type;
  wire p3_ecc_directory;
  wire [3:0] p3_ecc_way;
  wire p3_owner;
  wire p3_dec_poison;
  wire p3_scan_retry;
  wire [((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)-1:0] p3_scan_ways;
  wire [((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)*`DMSC_LA_W-1:0] p3_scan_la;
  wire dec_valid;
  wire [$clog2(TRACKERS)-1:0] dec_tracker;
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
  wire [$clog2(DIR_WAYS)-1:0] dec_record_way;
  wire dec_pending_valid;
  wire [$clog2(CACHE_WAYS)-1:0] dec_pending_way;
  wire dec_defer;
  wire dec_probe;
  wire dec_reserve;
  wire [$clog2(DIR_WAYS)-1:0] dec_reserve_way;
  wire dec_owner;
  wire dec_poison;
  wire dec_no_allocate;
  wire m_scan_valid;
  wire m_scan_retry;
  wire [((CACHE_SETS > DIR_SETS) ? $clog2(CACHE_SETS) : $clog2(DIR_SETS))-1:0] m_scan_set;
  wire [((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)-1:0] m_scan_ways;
  wire [((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)*`DMSC_LA_W-1:0] m_scan_la;
  wire write_cache;
  wire write_dir;
  wire [$clog2(CACHE_SETS)-1:0] write_cache_set;
  wire [$clog2(DIR_SETS)-1:0] write_dir_set;
  wire [CACHE_WAYS-1:0] write_cache_keep;
  wire [CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] write_cache_state;
  wire [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] write_cache_tag;
  wire [CACHE_WAYS*`DMSC_RRPV_W-1:0] write_rrpv;
  wire [DIR_WAYS-1:0] write_dir_keep;
  wire [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] write_dir_state;
  wire [DIR_WAYS*POINTER_W-1:0] write_dir_pointers;
  wire [DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] write_dir_tag;
  wire p4_valid;
  wire p4_evict_claim;
  wire [$clog2(TRACKERS)-1:0] p4_tracker;
  wire [`DMSC_LA_W-1:0] p4_la;
  wire p4_replay;
  wire [HOSTS-1:0] p4_targets;
  wire p4_snoop_data;
  wire p4_broadcast;
  wire p4_fill;
  wire p4_evict_alloc;
  wire p4_evict_defer;
  wire [$clog2(DIR_WAYS)-1:0] p4_evict_way;
  wire p4_op_evict;
  wire [`DMSC_LA_W-1:0] p4_evict_la;
  wire [HOSTS-1:0] p4_evict_targets;
  wire p4_evict_owner;
  wire p4_evict_broadcast;
  wire p4_cmd_valid;
  wire [$clog2(CACHE_WAYS)-1:0] p4_cmd_way;
  wire p4_ctx_read;
  wire p4_ctx_victim;
  wire [`DMSC_LA_W-1:0] p4_ctx_victim_la;
  wire p4_ctx_update;
  wire p4_ctx_around;
  wire p4_ctx_merge;
  wire p4_ctx_rewrite;
  wire p4_ctx_flush;
  wire p4_ctx_dirty;
  wire p4_bypass_ok;
  wire p4_hit_event;
  wire p4_miss_event;
  wire p4_evict_event;
  wire [3:0] p4_ecc_type;
  wire p4_ecc_directory;
  wire [3:0] p4_ecc_way;
  wire [7:0] p4_syndrome;
  wire p4_scan;
  wire p4_poison;
  wire p4_failed;
  wire p4_full_wb;
  wire [`DMSC_CLASS_W-1:0] p4_class;
  wire p4_class_pass;
  wire p4_prefetch;
  wire p4_pf_drop;
  wire p4_pf_useful;
  wire p4_pf_unused;
  wire p4_takeover;
  wire [$clog2(TRACKERS)-1:0] p4_taken_tracker;

  dmsc_tag_decide #(
      .SLICES    (SLICES),
      .HOSTS     (HOSTS),
      .POINTERS  (POINTERS),
      .CACHE_WAYS(CACHE_WAYS),
      .CACHE_SETS(CACHE_SETS),
      .DIR_WAYS  (DIR_WAYS),
      .DIR_SETS  (DIR_SETS)
  ) u_decide (
      .slice_index           (slice_index),
      .kind                  (kind),
      .op                    (op),
      .op_request            (op_request),
      .evict                 (evict),
      .host                  (host),
      .la                    (la),
      .op_record_valid       (op_record_valid),
      .op_record_way         (op_record_way),
      .merge                 (merge),
      .refetch               (refetch),
      .rewrite               (rewrite),
      .probe                 (probe),
      .live                  (live),
      .host_enable           (host_enable),
      .rotate                (rotate),
      .failed                (failed),
      .failed_overflow       (failed_overflow),
      .invalidate_busy       (invalidate_busy),
      .takeover              (takeover),
      .prefetch_pending      (prefetch_pending),
      .cache_match           (cache_match),
      .cache_valid           (cache_valid),
      .cache_state           (cache_state),
      .cache_tag             (cache_tag),
      .cache_single          (cache_single),
      .cache_tag_double      (cache_tag_double),
      .cache_state_double    (cache_state_double),
      .cache_state_corrected (cache_state_corrected),
      .cache_tag_corrected   (cache_tag_corrected),
      .rrpv                  (rrpv),
      .cache_allowed         (cache_allowed),
      .cache_mask            (cache_mask),
      .class_pass            (class_pass),
      .no_allocate_flag      (no_allocate_flag),
      .dir_match             (dir_match),
      .dir_match_found       (dir_match_found),
      .dir_match_lowest      (dir_match_lowest),
      .dir_match_index       (dir_match_index),
      .dir_state             (dir_state),
      .dir_pointers          (dir_pointers),
      .dir_tag               (dir_tag),
      .dir_single            (dir_single),
      .dir_tag_double        (dir_tag_double),
      .dir_state_double      (dir_state_double),
      .dir_state_corrected   (dir_state_corrected),
      .dir_pointers_corrected(dir_pointers_corrected),
      .dir_tag_corrected     (dir_tag_corrected),
      .dir_recorded          (dir_recorded),
      .dir_held              (dir_held),
      .defer_room            (defer_room),
      .replay                (base_replay),
      .rerun                 (base_rerun),
      .targets               (base_targets),
      .snoop_data            (base_snoop_data),
      .broadcast             (base_broadcast),
      .fill                  (base_fill),
      .read_data             (base_read_data),
      .grant                 (p3_grant),
      .rsp_valid             (base_rsp_valid),
      .rsp_op                (p3_rsp_op),
      .rsp_after             (p3_rsp_after),
      .write_data            (base_write_data),
      .write_feed            (p3_write_feed),
      .write_merge           (p3_write_merge),
      .ack                   (base_ack),
      .record_valid          (base_record_valid),
      .record_way            (base_record_way),
      .probe_start           (base_probe_start),
      .pending_valid         (base_pending_valid),
      .pending_way           (p3_pending_way),
      .no_allocate           (base_no_allocate),
      .evict_alloc           (base_evict_alloc),
      .evict_defer           (p3_evict_defer),
      .cache_key_ways        (base_cache_key_ways),
      .dir_way_la            (p3_dir_way_la),
      .evict_way             (p3_evict_way),
      .evict_targets         (p3_evict_targets),
      .evict_owner           (p3_evict_owner),
      .evict_broadcast       (p3_evict_broadcast),
      .defer                 (base_defer),
      .reserve               (base_way_reserve),
      .reserve_way           (p3_reserve_way),
      .cache_write           (base_cache_write),
      .cache_state_row       (base_cache_state_row),
      .cache_tag_row         (base_cache_tag_row),
      .cache_keep            (base_cache_keep),
      .rrpv_row              (base_rrpv_row),
      .dir_row_write         (base_dir_row_write),
      .dir_state_row         (base_dir_state_row),
      .dir_pointers_row      (base_dir_pointers_row),
      .dir_tag_row           (base_dir_tag_row),
      .dir_keep              (base_dir_keep),
      .dir_next_write        (base_next_write),
      .dir_next_state        (base_next_state),
      .dir_next_pointers     (base_next_pointers),
      .dir_next_snoops       (base_next_snoops),
      .cmd_valid             (base_cmd_valid),
      .cmd_way               (base_cmd_way),
      .ctx_read              (base_ctx_read),
      .ctx_victim            (base_ctx_victim),
      .ctx_victim_la         (base_ctx_victim_la),
      .ctx_update            (base_ctx_update),
      .ctx_around            (base_ctx_around),
      .ctx_dirty             (p3_ctx_dirty),
      .bypass_ok             (base_bypass_ok),
      .uses_victim           (base_uses_victim),
      .hit_event             (base_hit_event),
      .miss_event            (base_miss_event),
      .evict_event           (base_evict_event),
      .ecc_type              (base_ecc_type),
      .ecc_directory         (base_ecc_directory),
      .ecc_way               (base_ecc_way),
      .prefetch_drop         (base_prefetch_drop),
      .takeover_taken        (base_takeover),
      .useful                (base_useful),
      .hit_prefetched        (hit_prefetched),
      .victim_prefetched     (victim_prefetched)
  );

  // P3 MAINTENANCE AND REMOVED REQUESTER OVERLAY
  dmsc_tag_decide_maint #(
      .SLICES    (SLICES),
      .HOSTS     (HOSTS),
      .POINTERS  (POINTERS),
      .CACHE_WAYS(CACHE_WAYS),
      .CACHE_SETS(CACHE_SETS),
      .DIR_WAYS  (DIR_WAYS),
      .DIR_SETS  (DIR_SETS)
  ) u_decide_maint (
      .slice_index          (slice_index),
      .mode_op              (mode_op),
      .mode_cache           (mode_cache),
      .mode_host            (mode_host),
      .mode_start_la        (mode_start_la),
      .mode_end_la          (mode_end_la),
      .host_enable          (host_enable),
      .maint                (maint),
      .scan                 (p3_scan),
      .forget               (forget),
      .request              (first_pass & ~maint & ~evict),
      .requester            (host),
      .la                   (la),
      .cache_match          (cache_match),
      .cache_state          (cache_state),
      .cache_tag            (cache_tag),
      .cache_single         (cache_single),
      .cache_tag_double     (cache_tag_double),
      .cache_state_double   (cache_state_double),
      .rrpv                 (rrpv),
      .cache_pending        (cache_pending),
      .dir_match_found      (dir_match_found),
      .dir_match_lowest     (dir_match_lowest),
      .dir_match_index      (dir_match_index),
      .dir_state            (dir_state),
      .dir_pointers         (dir_pointers),
      .dir_tag              (dir_tag),
      .dir_single           (dir_single),
      .dir_tag_double       (dir_tag_double),
      .dir_state_double     (dir_state_double),
      .base_replay          (base_replay),
      .base_rerun           (base_rerun),
      .base_targets         (base_targets),
      .base_snoop_data      (base_snoop_data),
      .base_broadcast       (base_broadcast),
      .base_fill            (base_fill),
      .base_read_data       (base_read_data),
      .base_write_data      (base_write_data),
      .base_rsp_valid       (base_rsp_valid),
      .base_ack             (base_ack),
      .base_record_valid    (base_record_valid),
      .base_record_way      (base_record_way),
      .base_pending_valid   (base_pending_valid),
      .base_evict_alloc     (base_evict_alloc),
      .base_defer           (base_defer),
      .base_probe_start     (base_probe_start),
      .base_reserve         (base_way_reserve),
      .base_cache_write     (base_cache_write),
      .base_cache_state_row (base_cache_state_row),
      .base_cache_tag_row   (base_cache_tag_row),
      .base_cache_keep      (base_cache_keep),
      .base_rrpv_row        (base_rrpv_row),
      .base_dir_row_write   (base_dir_row_write),
      .base_dir_state_row   (base_dir_state_row),
      .base_dir_pointers_row(base_dir_pointers_row),
      .base_dir_tag_row     (base_dir_tag_row),
      .base_dir_keep        (base_dir_keep),
      .base_next_write      (base_next_write),
      .base_next_state      (base_next_state),
      .base_next_pointers   (base_next_pointers),
      .base_next_snoops     (base_next_snoops),
      .base_cache_key_ways  (base_cache_key_ways),
      .cache_key_ways       (p3_cache_key_ways),
      .dir_next_ways        (p3_next_ways),
      .base_cmd_valid       (base_cmd_valid),
      .base_cmd_way         (base_cmd_way),
      .base_ctx_read        (base_ctx_read),
      .base_ctx_victim      (base_ctx_victim),
      .base_ctx_victim_la   (base_ctx_victim_la),
      .base_ctx_update      (base_ctx_update),
      .base_ctx_around      (base_ctx_around),
      .base_bypass_ok       (base_bypass_ok),
      .base_uses_victim     (base_uses_victim),
      .base_hit_event       (base_hit_event),
      .base_miss_event      (base_miss_event),
      .base_evict_event     (base_evict_event),
      .base_ecc_type        (base_ecc_type),
      .base_ecc_directory   (base_ecc_directory),
      .base_ecc_way         (base_ecc_way),
      .replay               (p3_replay),
      .rerun                (p3_rerun),
      .targets              (p3_targets),
      .snoop_data           (p3_snoop_data),
      .broadcast            (p3_broadcast),
      .fill                 (p3_fill),
      .read_data            (p3_read_data),
      .write_data           (p3_write_data),
      .rsp_valid            (p3_rsp_valid),
      .ack                  (p3_ack),
      .record_valid         (p3_record_valid),
      .record_way           (p3_record_way),
      .pending_valid        (p3_pending_valid),
      .evict_alloc          (p3_evict_alloc),
      .defer                (p3_defer),
      .probe_start          (p3_probe_start),
      .cache_write          (p3_cache_write),
      .cache_state_row      (p3_cache_state_row),
      .cache_tag_row        (p3_cache_tag_row),
      .cache_keep           (p3_cache_keep),
      .rrpv_row             (p3_rrpv_row),
      .dir_row_write        (p3_dir_row_write),
      .dir_state_row        (p3_dir_state_row),
      .dir_pointers_row     (p3_dir_pointers_row),
      .dir_tag_row          (p3_dir_tag_row),
      .dir_keep             (p3_dir_keep),
      .dir_outcome_write    (p3_outcome_write),
      .dir_outcome_state    (p3_outcome_state),
      .dir_outcome_pointers (p3_outcome_pointers),
      .cmd_valid            (p3_cmd_valid),
      .cmd_way              (p3_cmd_way),
      .ctx_read             (p3_ctx_read),
      .ctx_victim           (p3_ctx_victim),
      .ctx_victim_la        (p3_ctx_victim_la),
      .ctx_update           (p3_ctx_update),
      .ctx_around           (p3_ctx_around),
      .bypass_ok            (p3_bypass_ok),
      .uses_victim          (uses_victim),
      .hit_event            (p3_hit_event),
      .miss_event           (p3_miss_event),
      .evict_event          (p3_evict_event),
      .ecc_type             (p3_ecc_type),
      .ecc_directory        (p3_ecc_directory),
      .ecc_way              (p3_ecc_way),
      .reserve              (p3_reserve),
      .poison               (p3_dec_poison),
      .owner                (p3_owner),
      .scan_retry           (p3_scan_retry),
      .scan_ways            (p3_scan_ways),
      .scan_la              (p3_scan_la)
  );

  // P4 COMMIT
  wire p3_live = p3_valid & ~p3_killed;
  wire p3_kind = kind;
  wire [`DMSC_LA_W-1:0] p3_la = la;
  wire p3_op_evict = evict;
  wire p3_merge = merge;
  wire p3_rewrite = rewrite;
  wire p3_failed = failed;
  wire p3_full_wb = 1'b0;  // set by a WriteBack alone
  wire p3_class_pass = class_pass;
  wire p3_prefetch = 1'b1;
  wire p3_pf_drop = base_prefetch_drop;
  wire p3_pf_useful = base_useful & ~maint;
  wire p3_pf_unused = p3_evict_event & victim_prefetched;
  wire p3_takeover = base_takeover & ~p3_replay & ~p3_rerun;

  dmsc_tag_commit #(
      .SLICES    (SLICES),
      .HOSTS     (HOSTS),
      .POINTERS  (POINTERS),
      .CACHE_WAYS(CACHE_WAYS),
      .CACHE_SETS(CACHE_SETS),
      .DIR_WAYS  (DIR_WAYS),
      .DIR_SETS  (DIR_SETS),
      .TRACKERS  (TRACKERS)
  ) u_commit (
      .*
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // A prefetch's only later pass is the invalidate pass after a poisoned fill. Unlike the first
  // pass, it replays after a cache ECC correction like any other pass.
  always @* begin
    if (!first_pass) assume (refetch && !rewrite && !probe && !merge);
  end

  // CORRECTED DIRECTORY ROW
  // A way that the row does not keep must hold its corrected entry, or I after a lost tag.
  reg row_corrected;
  integer way;

  always @* begin
    row_corrected = 1'b1;
    for (way = 0; way < DIR_WAYS; way = way + 1) begin
      if (!p3_dir_keep[way]) begin
        if (dir_tag_double[way]) begin
          row_corrected = row_corrected &&
              p3_dir_state_row[way*DSTATE_W+:DSTATE_W] == `DMSC_DIR_I &&
              p3_dir_pointers_row[way*POINTER_W+:POINTER_W] == {POINTER_W{1'b0}} &&
              p3_dir_tag_row[way*DTAG_W+:DTAG_W] == {DTAG_W{1'b0}};
        end else begin
          row_corrected = row_corrected &&
              p3_dir_state_row[way*DSTATE_W+:DSTATE_W] ==
                  dir_state_corrected[way*DSTATE_W+:DSTATE_W] &&
              p3_dir_pointers_row[way*POINTER_W+:POINTER_W] ==
                  dir_pointers_corrected[way*POINTER_W+:POINTER_W] &&
              p3_dir_tag_row[way*DTAG_W+:DTAG_W] == dir_tag_corrected[way*DTAG_W+:DTAG_W];
        end
      end
    end
  end

  wire [DIR_WAYS-1:0] p3_written = ~p3_dir_keep | p3_outcome_write;
  wire [DIR_WAYS-1:0] p4_written = ~write_dir_keep;
  wire hit = |cache_match;
  wire exclusive = dir_match_found &&
      dir_state[dir_match_index*DSTATE_W+:DSTATE_W] == `DMSC_DIR_EXCLUSIVE;
  wire lost = |(dir_match & dir_state_double);
  wire allocated = p3_fill && p3_cache_write && p3_pending_valid &&
      p3_cache_state_row[p3_pending_way*LSTATE_W+:LSTATE_W] == `DMSC_LINE_PREFETCHED;

  // PROPERTIES AT P3
  always @* begin
    if (started && !rst) begin
      a_no_snoop :
      assert (p3_targets == {HOSTS{1'b0}} && !p3_snoop_data && !p3_broadcast && !p3_probe_start);
      a_no_response : assert (!p3_rsp_valid && !p3_read_data && !p3_ack && !p3_write_data);
      a_no_directory_change :
      assert (!p3_evict_alloc && !p3_defer && !p3_reserve && !p3_rerun &&
              p3_outcome_write == {DIR_WAYS{1'b0}});
      a_no_replay : assert (!first_pass || !p3_replay);
      a_no_takeover : assert (!p3_takeover);
      a_dir_write_ecc_only :
      assert (!p3_dir_row_write || (first_pass && p3_ecc_type != 4'd0 && p3_ecc_directory));
      a_dir_row_corrected :
      assert (!p3_dir_row_write || (row_corrected && (p3_written & (p3_written - 1'b1)) == 0));
      a_allocates_prefetched : assert (!p3_fill || (first_pass && allocated));
      a_allocates_on_miss :
      assert (!p3_fill || (!hit && !exclusive && !lost && !failed && !failed_overflow &&
              !invalidate_busy));
      a_invalidate_pass :
      assert (first_pass || p3_replay || (p3_pf_drop && !p3_fill && !p3_dir_row_write));
    end
  end

  // PROPERTIES AT P4
  always @* begin
    if (started && !rst) begin
      a_p4_dir_write_ecc_only :
      assert (!write_dir || (p4_ecc_type != 4'd0 && p4_ecc_directory &&
                             (p4_written & (p4_written - 1'b1)) == 0));
      a_p4_silent :
      assert (!dec_valid || (dec_snoop_targets == {HOSTS{1'b0}} && !dec_read_data &&
                             !dec_rsp_valid && !dec_ack && !dec_probe && !dec_defer &&
                             !dec_reserve && !p4_evict_alloc && !p4_broadcast && !p4_takeover));
    end
  end

  // COVERS
  // The prefetch must be able to allocate, also for a removed requester, and to correct
  // a directory entry, so the properties above are not met only by passes that do nothing.
  always @(posedge clk) begin
    if (started && !rst) begin
      c_allocates : cover (p3_live && first_pass && allocated);
      c_allocates_removed : cover (p3_live && first_pass && allocated && !host_enable[host]);
      c_p4_allocates : cover (dec_valid && dec_fill && write_cache && dec_pending_valid);
      c_p4_dir_correction : cover (write_dir);
      c_p4_dropped : cover (p4_valid && p4_pf_drop && !write_dir && !write_cache);
      c_p4_invalidate : cover (dec_valid && dec_kind && p4_pf_drop && write_cache);
    end
  end

endmodule
