// Tag pipeline P4: the registered decision, the tag and directory writes and the stage outputs.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tag_commit #(
    parameter SLICES = `DMSC_CFG_SLICES,
    parameter HOSTS = `DMSC_CFG_HOSTS,
    parameter POINTERS = `DMSC_CFG_POINTERS,
    parameter CACHE_WAYS = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS = `DMSC_CFG_TRACKERS,
    parameter POINTER_W = (POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
        HOSTS
    ) : 1) + 1)
) (
    input clk,
    input rst,

    // P3 CONTEXT
    input                               p3_valid,
    input                               p3_live,
    input                               p3_kill,
    input                               p3_kind,
    input                               p3_evict_claim,
    input [       $clog2(TRACKERS)-1:0] p3_tracker,
    input [             `DMSC_LA_W-1:0] p3_la,
    input [     $clog2(CACHE_SETS)-1:0] p3_cache_set,
    input [       $clog2(DIR_SETS)-1:0] p3_dir_set,
    input                               p3_op_evict,
    input                               p3_merge,
    input                               p3_rewrite,
    input                               p3_scan,
    input                               p3_poison,
    input                               p3_failed,
    input                               p3_full_wb,
    input [          `DMSC_CLASS_W-1:0] p3_class,
    input                               p3_class_pass,
    input [(CACHE_WAYS+DIR_WAYS)*8-1:0] p3_way_syndromes,

    // P3 DECISION
    input                                                                    p3_replay,
    input                                                                    p3_rerun,
    input [                                                       HOSTS-1:0] p3_targets,
    input                                                                    p3_snoop_data,
    input                                                                    p3_broadcast,
    input                                                                    p3_fill,
    input                                                                    p3_read_data,
    input [                                               `DMSC_STATE_W-1:0] p3_grant,
    input                                                                    p3_rsp_valid,
    input [                                             `DMSC_RSPO_OP_W-1:0] p3_rsp_op,
    input                                                                    p3_rsp_after,
    input                                                                    p3_write_data,
    input                                                                    p3_write_feed,
    input                                                                    p3_write_merge,
    input                                                                    p3_ack,
    input                                                                    p3_record_valid,
    input [                                            $clog2(DIR_WAYS)-1:0] p3_record_way,
    input                                                                    p3_pending_valid,
    input [                                          $clog2(CACHE_WAYS)-1:0] p3_pending_way,
    input                                                                    p3_evict_alloc,
    input                                                                    p3_evict_defer,
    input [                                            $clog2(DIR_WAYS)-1:0] p3_evict_way,
    input                                                                    p3_defer,
    input                                                                    p3_probe_start,
    input                                                                    p3_reserve,
    input [                                            $clog2(DIR_WAYS)-1:0] p3_reserve_way,
    input [                                         DIR_WAYS*`DMSC_LA_W-1:0] p3_dir_way_la,
    input [                                                       HOSTS-1:0] p3_evict_targets,
    input                                                                    p3_evict_owner,
    input                                                                    p3_evict_broadcast,
    input                                                                    p3_cache_write,
    input [                               CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] p3_cache_state_row,
    input [                  CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] p3_cache_tag_row,
    input [                                                  CACHE_WAYS-1:0] p3_cache_key_ways,
    input [                                                  CACHE_WAYS-1:0] p3_cache_keep,
    input [                                     CACHE_WAYS*`DMSC_RRPV_W-1:0] p3_rrpv_row,
    input                                                                    p3_dir_row_write,
    input [                                  DIR_WAYS*`DMSC_DIR_STATE_W-1:0] p3_dir_state_row,
    input [                                          DIR_WAYS*POINTER_W-1:0] p3_dir_pointers_row,
    input [                      DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] p3_dir_tag_row,
    input [                                                    DIR_WAYS-1:0] p3_dir_keep,
    input [                                                    DIR_WAYS-1:0] p3_next_ways,
    input [                                  DIR_WAYS*`DMSC_DIR_STATE_W-1:0] p3_next_state,
    input [                                          DIR_WAYS*POINTER_W-1:0] p3_next_pointers,
    input [                                                    DIR_WAYS-1:0] p3_outcome_write,
    input [                                  DIR_WAYS*`DMSC_DIR_STATE_W-1:0] p3_outcome_state,
    input [                                          DIR_WAYS*POINTER_W-1:0] p3_outcome_pointers,
    input                                                                    p3_cmd_valid,
    input [                                          $clog2(CACHE_WAYS)-1:0] p3_cmd_way,
    input                                                                    p3_ctx_read,
    input                                                                    p3_ctx_victim,
    input [                                                  `DMSC_LA_W-1:0] p3_ctx_victim_la,
    input                                                                    p3_ctx_update,
    input                                                                    p3_ctx_around,
    input                                                                    p3_ctx_flush,
    input                                                                    p3_ctx_dirty,
    input                                                                    p3_bypass_ok,
    input                                                                    p3_hit_event,
    input                                                                    p3_miss_event,
    input                                                                    p3_evict_event,
    input [                                                             3:0] p3_ecc_type,
    input                                                                    p3_ecc_directory,
    input [                                                             3:0] p3_ecc_way,
    input                                                                    p3_owner,
    input                                                                    p3_dec_poison,
    input                                                                    p3_no_allocate,
    input                                                                    p3_scan_retry,
    input [           ((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)-1:0] p3_scan_ways,
    input [((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)*`DMSC_LA_W-1:0] p3_scan_la,
    input                                                                    p3_prefetch,
    input                                                                    p3_pf_drop,
    input                                                                    p3_pf_useful,
    input                                                                    p3_pf_unused,
    input                                                                    p3_takeover,
    input [                                            $clog2(TRACKERS)-1:0] p3_taken_tracker,

    // DECISION AT P4
    output                          dec_valid,
    output [  $clog2(TRACKERS)-1:0] dec_tracker,
    output                          dec_kind,
    output                          dec_replay,
    output                          dec_rerun,
    output [             HOSTS-1:0] dec_snoop_targets,
    output                          dec_fill,
    output                          dec_read_data,
    output [     `DMSC_STATE_W-1:0] dec_grant,
    output                          dec_rsp_valid,
    output [   `DMSC_RSPO_OP_W-1:0] dec_rsp_op,
    output                          dec_rsp_after,
    output                          dec_write_data,
    output                          dec_write_feed,
    output                          dec_write_merge,
    output                          dec_ack,
    output                          dec_record_valid,
    output [  $clog2(DIR_WAYS)-1:0] dec_record_way,
    output                          dec_pending_valid,
    output [$clog2(CACHE_WAYS)-1:0] dec_pending_way,
    output                          dec_defer,
    output                          dec_probe,
    output                          dec_reserve,
    output [  $clog2(DIR_WAYS)-1:0] dec_reserve_way,
    output                          dec_owner,
    output                          dec_poison,
    output                          dec_no_allocate,

    // SCAN RESULTS
    output                                                                         m_scan_valid,
    output                                                                         m_scan_retry,
    output [((CACHE_SETS > DIR_SETS) ? $clog2(CACHE_SETS) : $clog2(DIR_SETS))-1:0] m_scan_set,
    output [                ((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)-1:0] m_scan_ways,
    output [     ((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)*`DMSC_LA_W-1:0] m_scan_la,

    // ARRAY WRITE AT P4
    output                                                  write_cache,
    output                                                  write_dir,
    output [                        $clog2(CACHE_SETS)-1:0] write_cache_set,
    output [                          $clog2(DIR_SETS)-1:0] write_dir_set,
    output [                                CACHE_WAYS-1:0] write_cache_keep,
    output [             CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] write_cache_state,
    output [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] write_cache_tag,
    output [                   CACHE_WAYS*`DMSC_RRPV_W-1:0] write_rrpv,
    output [                                  DIR_WAYS-1:0] write_dir_keep,
    output [                DIR_WAYS*`DMSC_DIR_STATE_W-1:0] write_dir_state,
    output [                        DIR_WAYS*POINTER_W-1:0] write_dir_pointers,
    output [    DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] write_dir_tag,

    // P4 OPERATION
    output                          p4_valid,
    output                          p4_evict_claim,
    output [  $clog2(TRACKERS)-1:0] p4_tracker,
    output [        `DMSC_LA_W-1:0] p4_la,
    output                          p4_replay,
    output [             HOSTS-1:0] p4_targets,
    output                          p4_snoop_data,
    output                          p4_broadcast,
    output                          p4_fill,
    output                          p4_evict_alloc,
    output                          p4_evict_defer,
    output [  $clog2(DIR_WAYS)-1:0] p4_evict_way,
    output                          p4_op_evict,
    output [        `DMSC_LA_W-1:0] p4_evict_la,
    output [             HOSTS-1:0] p4_evict_targets,
    output                          p4_evict_owner,
    output                          p4_evict_broadcast,
    output                          p4_cmd_valid,
    output [$clog2(CACHE_WAYS)-1:0] p4_cmd_way,
    output                          p4_ctx_read,
    output                          p4_ctx_victim,
    output [        `DMSC_LA_W-1:0] p4_ctx_victim_la,
    output                          p4_ctx_update,
    output                          p4_ctx_around,
    output                          p4_ctx_merge,
    output                          p4_ctx_rewrite,
    output                          p4_ctx_flush,
    output                          p4_ctx_dirty,
    output                          p4_bypass_ok,
    output                          p4_hit_event,
    output                          p4_miss_event,
    output                          p4_evict_event,
    output [                   3:0] p4_ecc_type,
    output                          p4_ecc_directory,
    output [                   3:0] p4_ecc_way,
    output [                   7:0] p4_syndrome,
    output                          p4_scan,
    output                          p4_poison,
    output                          p4_failed,
    output                          p4_full_wb,
    output [     `DMSC_CLASS_W-1:0] p4_class,
    output                          p4_class_pass,
    output                          p4_prefetch,
    output                          p4_pf_drop,
    output                          p4_pf_useful,
    output                          p4_pf_unused,
    output                          p4_takeover,
    output [  $clog2(TRACKERS)-1:0] p4_taken_tracker
);

  // WIDTHS
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam DWAY_W = $clog2(DIR_WAYS);
  localparam CTAG_W = `DMSC_TAG_W(SLICES, CACHE_SETS);
  localparam DTAG_W = `DMSC_TAG_W(SLICES, DIR_SETS);
  localparam LA_W = `DMSC_LA_W;
  localparam LSTATE_W = `DMSC_LINE_STATE_W;
  localparam DSTATE_W = `DMSC_DIR_STATE_W;
  localparam RRPV_W = `DMSC_RRPV_W;
  localparam SCAN_WAYS = (CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS;
  localparam SCAN_SET_W = (CACHE_SETS > DIR_SETS) ? CSET_W : DSET_W;
  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam SYNDROMES_W = (CACHE_WAYS + DIR_WAYS) * 8;

  `include "slice/dmsc_line_split.vh"

  reg                           p4_valid_reg;
  reg                           p4_evict_claim_reg;

  // P3 TO P4
  reg                           p4_kind_reg;
  reg [          TRACKER_W-1:0] p4_tracker_reg;
  reg [               LA_W-1:0] p4_la_reg;
  reg                           p4_replay_reg;
  reg                           p4_rerun_reg;
  reg [              HOSTS-1:0] p4_targets_reg;
  reg                           p4_snoop_data_reg;
  reg                           p4_broadcast_reg;
  reg                           p4_fill_reg;
  reg                           p4_read_data_reg;
  reg [      `DMSC_STATE_W-1:0] p4_grant_reg;
  reg                           p4_rsp_valid_reg;
  reg [    `DMSC_RSPO_OP_W-1:0] p4_rsp_op_reg;
  reg                           p4_rsp_after_reg;
  reg                           p4_write_data_reg;
  reg                           p4_write_feed_reg;
  reg                           p4_write_merge_reg;
  reg                           p4_ack_reg;
  reg                           p4_record_valid_reg;
  reg [             DWAY_W-1:0] p4_record_way_reg;
  reg                           p4_pending_valid_reg;
  reg [             CWAY_W-1:0] p4_pending_way_reg;
  reg                           p4_evict_alloc_reg;
  reg                           p4_evict_defer_reg;
  reg [             DWAY_W-1:0] p4_evict_way_reg;
  reg                           p4_defer_reg;
  reg                           p4_probe_reg;
  reg                           p4_reserve_reg;
  reg [             DWAY_W-1:0] p4_reserve_way_reg;
  reg                           p4_op_evict_reg;
  reg [      DIR_WAYS*LA_W-1:0] p4_way_la_reg;
  reg [              HOSTS-1:0] p4_evict_targets_reg;
  reg                           p4_evict_owner_reg;
  reg                           p4_evict_broadcast_reg;
  reg                           p4_cmd_valid_reg;
  reg [             CWAY_W-1:0] p4_cmd_way_reg;
  reg                           p4_ctx_read_reg;
  reg                           p4_ctx_victim_reg;
  reg [               LA_W-1:0] p4_ctx_victim_la_reg;
  reg                           p4_ctx_update_reg;
  reg                           p4_ctx_around_reg;
  reg                           p4_ctx_merge_reg;
  reg                           p4_ctx_rewrite_reg;
  reg                           p4_ctx_flush_reg;
  reg                           p4_ctx_dirty_reg;
  reg                           p4_bypass_ok_reg;
  reg                           p4_hit_event_reg;
  reg                           p4_miss_event_reg;
  reg                           p4_evict_event_reg;
  reg [                    3:0] p4_ecc_type_reg;
  reg                           p4_ecc_directory_reg;
  reg [                    3:0] p4_ecc_way_reg;
  reg [        SYNDROMES_W-1:0] p4_way_syndromes_reg;
  reg                           p4_scan_reg;
  reg                           p4_scan_retry_reg;
  reg [          SCAN_WAYS-1:0] p4_scan_ways_reg;
  reg [     SCAN_WAYS*LA_W-1:0] p4_scan_la_reg;
  reg                           p4_owner_reg;
  reg                           p4_dec_poison_reg;
  reg                           p4_no_allocate_reg;
  reg                           p4_poison_reg;
  reg                           p4_failed_reg;
  reg                           p4_full_wb_reg;
  reg [      `DMSC_CLASS_W-1:0] p4_class_reg;
  reg                           p4_class_pass_reg;
  reg                           p4_write_cache_reg;
  reg                           p4_write_dir_reg;
  reg [             CSET_W-1:0] p4_cache_set_reg;
  reg [             DSET_W-1:0] p4_dir_set_reg;
  reg [         CACHE_WAYS-1:0] p4_cache_keep_reg;
  reg [CACHE_WAYS*LSTATE_W-1:0] p4_cache_state_reg;
  reg [  CACHE_WAYS*CTAG_W-1:0] p4_cache_tag_reg;
  reg [         CACHE_WAYS-1:0] p4_key_ways_reg;
  reg [  CACHE_WAYS*RRPV_W-1:0] p4_rrpv_reg;
  reg [           DIR_WAYS-1:0] p4_dir_keep_reg;
  reg [  DIR_WAYS*DSTATE_W-1:0] p4_dir_state_reg;
  reg [ DIR_WAYS*POINTER_W-1:0] p4_dir_pointers_reg;
  reg [    DIR_WAYS*DTAG_W-1:0] p4_dir_tag_reg;
  reg [           DIR_WAYS-1:0] p4_next_ways_reg;
  reg [  DIR_WAYS*DSTATE_W-1:0] p4_next_state_reg;
  reg [ DIR_WAYS*POINTER_W-1:0] p4_next_pointers_reg;
  reg [           DIR_WAYS-1:0] p4_outcome_write_reg;
  reg [  DIR_WAYS*DSTATE_W-1:0] p4_outcome_state_reg;
  reg [ DIR_WAYS*POINTER_W-1:0] p4_outcome_pointers_reg;
  reg                           p4_prefetch_reg;
  reg                           p4_pf_drop_reg;
  reg                           p4_pf_useful_reg;
  reg                           p4_pf_unused_reg;
  reg                           p4_takeover_reg;
  reg [          TRACKER_W-1:0] p4_taken_reg;

  always @(posedge clk) begin
    if (rst) begin
      p4_valid_reg <= 1'b0;
    end else begin
      p4_valid_reg <= p3_live & ~p3_kill;
    end
  end

  always @(posedge clk) begin
    if (p3_live) begin
      p4_kind_reg            <= p3_kind;
      p4_tracker_reg         <= p3_tracker;
      p4_la_reg              <= p3_la;
      p4_replay_reg          <= p3_replay;
      p4_rerun_reg           <= p3_rerun;
      p4_targets_reg         <= p3_targets;
      p4_snoop_data_reg      <= p3_snoop_data;
      p4_broadcast_reg       <= p3_broadcast;
      p4_fill_reg            <= p3_fill;
      p4_read_data_reg       <= p3_read_data;
      p4_grant_reg           <= p3_grant;
      p4_rsp_valid_reg       <= p3_rsp_valid;
      p4_rsp_op_reg          <= p3_rsp_op;
      p4_rsp_after_reg       <= p3_rsp_after;
      p4_write_data_reg      <= p3_write_data;
      p4_write_feed_reg      <= p3_write_feed;
      p4_write_merge_reg     <= p3_write_merge;
      p4_ack_reg             <= p3_ack;
      p4_record_valid_reg    <= p3_record_valid;
      p4_record_way_reg      <= p3_record_way;
      p4_pending_valid_reg   <= p3_pending_valid;
      p4_pending_way_reg     <= p3_pending_way;
      p4_evict_alloc_reg     <= p3_evict_alloc;
      p4_evict_defer_reg     <= p3_evict_defer;
      p4_evict_way_reg       <= p3_evict_way;
      p4_defer_reg           <= p3_defer;
      p4_probe_reg           <= p3_probe_start;
      p4_reserve_reg         <= p3_reserve;
      p4_reserve_way_reg     <= p3_reserve_way;
      p4_op_evict_reg        <= p3_op_evict;
      p4_way_la_reg          <= p3_dir_way_la;
      p4_evict_targets_reg   <= p3_evict_targets;
      p4_evict_owner_reg     <= p3_evict_owner;
      p4_evict_broadcast_reg <= p3_evict_broadcast;
      p4_cmd_valid_reg       <= p3_cmd_valid;
      p4_cmd_way_reg         <= p3_cmd_way;
      p4_ctx_read_reg        <= p3_ctx_read;
      p4_ctx_victim_reg      <= p3_ctx_victim;
      p4_ctx_victim_la_reg   <= p3_ctx_victim_la;
      p4_ctx_update_reg      <= p3_ctx_update;
      p4_ctx_around_reg      <= p3_ctx_around;
      p4_ctx_merge_reg       <= p3_merge;
      p4_ctx_rewrite_reg     <= p3_rewrite;
      p4_ctx_flush_reg       <= p3_ctx_flush;
      p4_ctx_dirty_reg       <= p3_ctx_dirty;
      p4_bypass_ok_reg       <= p3_bypass_ok;
      p4_hit_event_reg       <= p3_hit_event;
      p4_miss_event_reg      <= p3_miss_event;
      p4_evict_event_reg     <= p3_evict_event;
      p4_ecc_type_reg        <= p3_ecc_type;
      p4_ecc_directory_reg   <= p3_ecc_directory;
      p4_ecc_way_reg         <= p3_ecc_way;
      p4_way_syndromes_reg   <= p3_way_syndromes;
      p4_scan_reg            <= p3_scan;
      p4_scan_retry_reg      <= p3_scan_retry;
      p4_scan_ways_reg       <= p3_scan_ways;
      p4_scan_la_reg         <= p3_scan_la;
      p4_owner_reg           <= p3_owner;
      p4_dec_poison_reg      <= p3_dec_poison;
      p4_no_allocate_reg     <= p3_no_allocate;
      p4_poison_reg          <= p3_poison;
      p4_class_reg           <= p3_class;
      p4_class_pass_reg      <= p3_class_pass;
      p4_failed_reg          <= p3_failed;
      p4_full_wb_reg         <= p3_full_wb;
      p4_write_cache_reg     <= p3_cache_write;
      p4_write_dir_reg       <= p3_dir_row_write;
      p4_cache_set_reg       <= p3_cache_set;
      p4_dir_set_reg         <= p3_dir_set;
      p4_cache_keep_reg      <= p3_cache_keep;
      p4_cache_state_reg     <= p3_cache_state_row;
      p4_cache_tag_reg       <= p3_cache_tag_row;
      p4_key_ways_reg        <= p3_cache_key_ways;
      p4_rrpv_reg            <= p3_rrpv_row;
      p4_dir_keep_reg        <= p3_dir_keep;
      p4_dir_state_reg       <= p3_dir_state_row;
      p4_dir_pointers_reg    <= p3_dir_pointers_row;
      p4_dir_tag_reg         <= p3_dir_tag_row;
      p4_next_ways_reg       <= p3_next_ways;
      p4_next_state_reg      <= p3_next_state;
      p4_next_pointers_reg   <= p3_next_pointers;
      p4_prefetch_reg        <= p3_prefetch;
      p4_pf_drop_reg         <= p3_pf_drop;
      p4_pf_useful_reg       <= p3_pf_useful;
      p4_pf_unused_reg       <= p3_pf_unused;
      p4_takeover_reg        <= p3_takeover;
      p4_taken_reg           <= p3_taken_tracker;
    end
  end

  always @(posedge clk) begin
    if (p3_valid) begin
      p4_evict_claim_reg <= p3_evict_claim;
    end
  end

  always @(posedge clk) begin
    if (p3_live) begin
      p4_outcome_write_reg    <= p3_outcome_write;
      p4_outcome_state_reg    <= p3_outcome_state;
      p4_outcome_pointers_reg <= p3_outcome_pointers;
    end
  end

  // ROWS AS WRITTEN
  // P3 registers the rows without the new tags and the directory's next entries, and the ways
  // that take them. They are put in here, so the directory decision only drives the way flops.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [             KEY_W-1:0] cache_key = set_major(p4_la_reg, CSET_W);
  wire    [             KEY_W-1:0] dir_key = set_major(p4_la_reg, DSET_W);
  /* verilator lint_on UNUSEDSIGNAL */

  reg     [ CACHE_WAYS*CTAG_W-1:0] written_cache_tag_row;
  reg     [   DIR_WAYS*DTAG_W-1:0] written_tag_row;
  reg     [ DIR_WAYS*DSTATE_W-1:0] written_state_row;
  reg     [DIR_WAYS*POINTER_W-1:0] written_pointers_row;
  integer                          key_way;
  integer                          outcome_way;

  always @* begin
    written_cache_tag_row = p4_cache_tag_reg;
    for (key_way = 0; key_way < CACHE_WAYS; key_way = key_way + 1) begin
      if (p4_key_ways_reg[key_way]) begin
        written_cache_tag_row[key_way*CTAG_W+:CTAG_W] = cache_key[CSET_W+:CTAG_W];
      end
    end
  end

  // The ways that a removed requester's pass writes take its outcome over the row as read.
  always @* begin
    written_tag_row      = p4_dir_tag_reg;
    written_state_row    = p4_dir_state_reg;
    written_pointers_row = p4_dir_pointers_reg;
    for (outcome_way = 0; outcome_way < DIR_WAYS; outcome_way = outcome_way + 1) begin
      if (p4_next_ways_reg[outcome_way]) begin
        written_tag_row[outcome_way*DTAG_W+:DTAG_W] = dir_key[DSET_W+:DTAG_W];
        written_state_row[outcome_way*DSTATE_W+:DSTATE_W] =
            p4_next_state_reg[outcome_way*DSTATE_W+:DSTATE_W];
        written_pointers_row[outcome_way*POINTER_W+:POINTER_W] =
            p4_next_pointers_reg[outcome_way*POINTER_W+:POINTER_W];
      end
      if (p4_outcome_write_reg[outcome_way]) begin
        written_state_row[outcome_way*DSTATE_W+:DSTATE_W] =
            p4_outcome_state_reg[outcome_way*DSTATE_W+:DSTATE_W];
        written_pointers_row[outcome_way*POINTER_W+:POINTER_W] =
            p4_outcome_pointers_reg[outcome_way*POINTER_W+:POINTER_W];
      end
    end
  end

  // P4 DECISION
  // A scan belongs to no tracker, so its result goes to the walker only.
  assign dec_valid          = p4_valid_reg & ~p4_scan_reg;
  assign dec_tracker        = p4_tracker_reg;
  assign dec_kind           = p4_kind_reg;
  assign dec_replay         = p4_replay_reg;
  assign dec_rerun          = p4_rerun_reg;
  assign dec_defer          = p4_defer_reg & ~p4_replay_reg;
  assign dec_probe          = p4_probe_reg & ~p4_replay_reg;
  assign dec_reserve        = p4_reserve_reg & ~p4_replay_reg;
  assign dec_reserve_way    = p4_reserve_way_reg;
  assign dec_snoop_targets  = p4_targets_reg;
  assign dec_fill           = p4_fill_reg;
  assign dec_read_data      = p4_read_data_reg;
  assign dec_grant          = p4_grant_reg;
  assign dec_rsp_valid      = p4_rsp_valid_reg;
  assign dec_rsp_op         = p4_rsp_op_reg;
  assign dec_rsp_after      = p4_rsp_after_reg;
  assign dec_write_data     = p4_write_data_reg;
  assign dec_write_feed     = p4_write_feed_reg;
  assign dec_write_merge    = p4_write_merge_reg;
  assign dec_ack            = p4_ack_reg;
  assign dec_record_valid   = p4_record_valid_reg;
  assign dec_record_way     = p4_record_way_reg;
  assign dec_pending_valid  = p4_pending_valid_reg;
  assign dec_pending_way    = p4_pending_way_reg;

  // P4 ARRAY WRITE
  assign write_cache        = p4_valid_reg & p4_write_cache_reg;
  assign write_dir          = p4_valid_reg & p4_write_dir_reg;
  assign write_cache_set    = p4_cache_set_reg;
  assign write_dir_set      = p4_dir_set_reg;
  assign write_cache_keep   = p4_cache_keep_reg;
  assign write_cache_state  = p4_cache_state_reg;
  assign write_cache_tag    = written_cache_tag_row;
  assign write_rrpv         = p4_rrpv_reg;
  assign write_dir_keep     = p4_dir_keep_reg & ~p4_next_ways_reg & ~p4_outcome_write_reg;
  assign write_dir_state    = written_state_row;
  assign write_dir_pointers = written_pointers_row;
  assign write_dir_tag      = written_tag_row;

  // RECORD SYNDROME
  // The record takes the syndrome of the entry its way field names.
  wire [CWAY_W-1:0] syndrome_cache_way = p4_ecc_way_reg[CWAY_W-1:0];
  wire [DWAY_W-1:0] syndrome_dir_way = p4_ecc_way_reg[DWAY_W-1:0];
  wire [CACHE_WAYS*8-1:0] cache_syndromes = p4_way_syndromes_reg[CACHE_WAYS*8-1:0];
  wire [DIR_WAYS*8-1:0] dir_syndromes = p4_way_syndromes_reg[SYNDROMES_W-1:CACHE_WAYS*8];

  assign p4_syndrome = p4_ecc_directory_reg ? dir_syndromes[syndrome_dir_way*8+:8] :
      cache_syndromes[syndrome_cache_way*8+:8];

  // STAGE OUTPUTS
  assign p4_valid = p4_valid_reg;
  assign p4_evict_claim = p4_evict_claim_reg;
  assign p4_tracker = p4_tracker_reg;
  assign p4_la = p4_la_reg;
  assign p4_replay = p4_replay_reg;
  assign p4_targets = p4_targets_reg;
  assign p4_snoop_data = p4_snoop_data_reg;
  assign p4_broadcast = p4_broadcast_reg;
  assign p4_fill = p4_fill_reg;
  assign p4_evict_alloc = p4_evict_alloc_reg;
  assign p4_evict_defer = p4_evict_defer_reg;
  assign p4_evict_way = p4_evict_way_reg;
  assign p4_op_evict = p4_op_evict_reg;
  assign p4_evict_la = p4_way_la_reg[p4_evict_way_reg*LA_W+:LA_W];
  assign p4_evict_targets = p4_evict_targets_reg;
  assign p4_evict_owner = p4_evict_owner_reg;
  assign p4_evict_broadcast = p4_evict_broadcast_reg;
  assign p4_cmd_valid = p4_cmd_valid_reg;
  assign p4_cmd_way = p4_cmd_way_reg;
  assign p4_ctx_read = p4_ctx_read_reg;
  assign p4_ctx_victim = p4_ctx_victim_reg;
  assign p4_ctx_victim_la = p4_ctx_victim_la_reg;
  assign p4_ctx_update = p4_ctx_update_reg;
  assign p4_ctx_around = p4_ctx_around_reg;
  assign p4_ctx_merge = p4_ctx_merge_reg;
  assign p4_ctx_rewrite = p4_ctx_rewrite_reg;
  assign p4_ctx_flush = p4_ctx_flush_reg;
  assign p4_ctx_dirty = p4_ctx_dirty_reg;
  assign p4_bypass_ok = p4_bypass_ok_reg;
  assign p4_hit_event = p4_hit_event_reg;
  assign p4_miss_event = p4_miss_event_reg;
  assign p4_evict_event = p4_evict_event_reg;
  assign p4_ecc_type = p4_ecc_type_reg;
  assign p4_ecc_directory = p4_ecc_directory_reg;
  assign p4_ecc_way = p4_ecc_way_reg;
  assign p4_scan = p4_scan_reg;
  assign p4_poison = p4_poison_reg;
  assign p4_class = p4_class_reg;
  assign p4_class_pass = p4_class_pass_reg;
  assign p4_failed = p4_failed_reg;
  assign p4_full_wb = p4_full_wb_reg;
  assign p4_prefetch = p4_prefetch_reg;
  assign p4_pf_drop = p4_pf_drop_reg;
  assign p4_pf_useful = p4_pf_useful_reg;
  assign p4_pf_unused = p4_pf_unused_reg;
  assign p4_takeover = p4_takeover_reg;
  assign p4_taken_tracker = p4_taken_reg;

  // MAINTENANCE RESULTS
  assign dec_owner = p4_owner_reg;
  assign dec_poison = p4_dec_poison_reg & ~p4_replay_reg;
  assign dec_no_allocate = p4_no_allocate_reg & ~p4_replay_reg & ~p4_rerun_reg;
  assign m_scan_valid = p4_valid_reg & p4_scan_reg;
  assign m_scan_retry = p4_scan_retry_reg;
  assign m_scan_set = p4_la_reg[SET_LSB+:SCAN_SET_W];
  assign m_scan_ways = p4_scan_ways_reg;
  assign m_scan_la = p4_scan_la_reg;

endmodule
