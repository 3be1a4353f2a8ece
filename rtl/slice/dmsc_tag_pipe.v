// Tag pipeline P0 to P7, built from the issue, check and data stages around the tag arrays.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tag_pipe #(
    parameter HOSTS          = `DMSC_CFG_HOSTS,
    parameter POINTERS       = `DMSC_CFG_POINTERS,
    parameter SLICES         = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS     = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS     = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS       = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS       = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS       = `DMSC_CFG_TRACKERS,
    parameter EVICT_TRACKERS = `DMSC_CFG_EVICT_TRACKERS,
    parameter MAINT_TRACKERS = `DMSC_CFG_MAINT_TRACKERS,
    parameter TAG_BANKS      = `DMSC_CFG_TAG_BANKS,
    parameter VICTIM_LINES   = `DMSC_CFG_VICTIM_LINES,
    parameter CLASSES        = `DMSC_CFG_CLASSES,
    parameter BWQ_SLOTS      = 8
) (
    input clk,
    input rst,
    input [`DMSC_SLICE_ID_W-1:0] slice_index,

    input  [HOSTS-1:0] host_enable_next,
    output             init_done,

    // CONTINUATIONS
    input s_cont_valid,
    output s_cont_ready,
    input [$clog2(TRACKERS)-1:0] s_cont_tracker,
    input s_cont_kind,
    input [`DMSC_REQ_OP_W-1:0] s_cont_op,
    input s_cont_evict,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] s_cont_host,
    input [`DMSC_LA_W-1:0] s_cont_la,
    input s_cont_record_valid,
    input [$clog2(DIR_WAYS)-1:0] s_cont_record_way,
    input s_cont_merge,
    input s_cont_refetch,
    input s_cont_rewrite,
    input s_cont_probe,
    input s_cont_poison,
    input s_cont_forget,
    input [HOSTS-1:0] s_cont_live,
    input p1_failed,  // the line's last write failed
    input failed_overflow,  // the failed-write table has overflowed

    // MAINTENANCE SHARE
    input                                          s_maint_valid,
    output                                         s_maint_ready,
    input                                          s_maint_scan,
    input  [                 $clog2(TRACKERS)-1:0] s_maint_tracker,
    input  [                       `DMSC_LA_W-1:0] s_maint_la,
    input  [                 `DMSC_MAINT_OP_W-1:0] maint_op,
    input                                          maint_cache,
    input  [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] maint_host,
    input  [                       `DMSC_LA_W-1:0] maint_start_la,
    input  [                       `DMSC_LA_W-1:0] maint_end_la,
    input                                          invalidate_busy,

    // SCAN RESULTS AT P4
    output                                                                         m_scan_valid,
    output                                                                         m_scan_retry,
    output [((CACHE_SETS > DIR_SETS) ? $clog2(CACHE_SETS) : $clog2(DIR_SETS))-1:0] m_scan_set,
    output [                ((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)-1:0] m_scan_ways,
    output [     ((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)*`DMSC_LA_W-1:0] m_scan_la,

    // NEW REQUESTS
    input                                          s_new_valid,
    output                                         s_new_ready,
    input  [                 $clog2(TRACKERS)-1:0] s_new_tracker,
    input  [                   `DMSC_REQ_OP_W-1:0] s_new_op,
    input  [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] s_new_host,
    input  [                       `DMSC_LA_W-1:0] s_new_la,

    // PREFETCH SLOT
    input                                          s_pf_valid,
    output                                         s_pf_ready,
    input  [                 $clog2(TRACKERS)-1:0] s_pf_tracker,
    input  [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] s_pf_host,
    input  [                       `DMSC_LA_W-1:0] s_pf_la,

    // CLASS WAY MASKS
    input [CLASSES*CACHE_WAYS-1:0] class_way_mask,

    // RESOURCES
    input                            victim_available,
    output                           victim_reserve,
    input  [     EVICT_TRACKERS-1:0] evict_free,
    input  [     EVICT_TRACKERS-1:0] evict_held,
    input  [$clog2(BWQ_SLOTS+1)-1:0] bwq_free,

    // TRACKER COMPARE, STARTED AT P1 AND USED AT P2
    output                        p1_valid,
    output [      `DMSC_LA_W-1:0] p1_la,
    output [$clog2(TRACKERS)-1:0] p1_tracker,
    input                         p2_chain_hit,
    input  [$clog2(TRACKERS)-1:0] p2_chain_index,
    input  [      CACHE_WAYS-1:0] p2_cache_pending,
    input  [        DIR_WAYS-1:0] p2_dir_recorded,
    input  [        DIR_WAYS-1:0] p2_dir_held,
    input                         p2_chain_takeable,
    input  [      CACHE_WAYS-1:0] p2_prefetch_pending,
    input  [   `DMSC_CLASS_W-1:0] p2_class,
    input                         p2_no_allocate,

    // ORDERING AT P2
    output                          order_valid,
    output [  $clog2(TRACKERS)-1:0] order_tracker,
    output                          order_join,
    output [  $clog2(TRACKERS)-1:0] order_predecessor,
    output                          order_drop,
    output                          order_takeover,
    output                          p2_read_first,
    output                          handover_valid,
    output [  $clog2(TRACKERS)-1:0] handover_from,
    output [  $clog2(TRACKERS)-1:0] handover_to,
    output [                   1:0] fill_hold_valid,
    output [2*$clog2(TRACKERS)-1:0] fill_hold_tracker,
    output                          p3_order_dropped,
    output [                   2:0] kill_valid,
    output [3*$clog2(TRACKERS)-1:0] kill_tracker,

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

    // EVICTION TRACKER ALLOCATION AT P4
    output                        evict_alloc_valid,
    output [$clog2(TRACKERS)-1:0] evict_alloc_index,
    output [      `DMSC_LA_W-1:0] evict_alloc_la,
    output [           HOSTS-1:0] evict_alloc_targets,
    output                        evict_alloc_owner,
    output                        evict_alloc_defer,
    output [$clog2(DIR_WAYS)-1:0] evict_alloc_way,
    output [   `DMSC_CLASS_W-1:0] evict_alloc_class,

    // SNOOP JOB AT P4
    output                        m_job_valid,
    output [$clog2(TRACKERS)-1:0] m_job_tracker,
    output                        m_job_op,
    output [      `DMSC_LA_W-1:0] m_job_la,
    output [           HOSTS-1:0] m_job_targets,
    output                        m_job_broadcast,
    output                        m_job_back_invalidate,

    // MISS AT P4
    output                        m_miss_valid,
    output [$clog2(TRACKERS)-1:0] m_miss_tracker,
    output [      `DMSC_LA_W-1:0] m_miss_la,

    // MEMORY LINES CHARGED AT P4
    output                            charge_valid,
    output [       `DMSC_CLASS_W-1:0] charge_class,
    output [`DMSC_CHARGE_LINES_W-1:0] charge_lines,

    // DATA ARRAY COMMAND AT P4, RESULT AT P7
    output                                                       m_cmd_valid,
    output                                                       m_cmd_write,
    output [                             $clog2(CACHE_SETS)-1:0] m_cmd_set,
    output [                             $clog2(CACHE_WAYS)-1:0] m_cmd_way,
    output [                               $clog2(TRACKERS)-1:0] m_cmd_tag,
    input                                                        s_rd_valid,
    input  [                                   `DMSC_LINE_W-1:0] s_rd_data,
    input  [                               `DMSC_LINE_WORDS-1:0] s_rd_poison,
    input  [                               `DMSC_LINE_WORDS-1:0] s_rd_single,
    input  [                               `DMSC_LINE_WORDS-1:0] s_rd_double,
    input  [                             `DMSC_LINE_WORDS*8-1:0] s_rd_syndromes,
    input  [`DMSC_TRACKER_GROUPS(TRACKERS)*`DMSC_LINE_WORDS-1:0] s_rd_double_group,

    // LINE BUFFER READ AT P6, DATA AT P7
    output                         lb_read_valid,
    output [ $clog2(TRACKERS)-1:0] lb_read_index,
    input  [     `DMSC_LINE_W-1:0] lb_read_data,
    input  [`DMSC_LINE_MASK_W-1:0] lb_read_mask,
    input  [ `DMSC_LINE_WORDS-1:0] lb_read_poison,

    // P7 RESULTS
    output                                      p7_done_valid,
    output [              $clog2(TRACKERS)-1:0] p7_done_tracker,
    output                                      p7_data_valid,
    output                                      p7_bypass,
    output [`DMSC_TRACKER_GROUPS(TRACKERS)-1:0] p7_data_group,
    output [`DMSC_TRACKER_GROUPS(TRACKERS)-1:0] p7_refetch_group,
    output [`DMSC_TRACKER_GROUPS(TRACKERS)-1:0] p7_rewrite_group,
    output [                  `DMSC_LINE_W-1:0] p7_data,
    output [              `DMSC_LINE_WORDS-1:0] p7_poison,
    output                                      m_victim_valid,
    output [                    `DMSC_LA_W-1:0] m_victim_la,
    output [                  `DMSC_LINE_W-1:0] m_victim_data,
    output [             `DMSC_LINE_MASK_W-1:0] m_victim_strb,
    output [              `DMSC_LINE_WORDS-1:0] m_victim_poison,
    output                                      m_bwq_valid,
    output [            $clog2(CACHE_SETS)-1:0] m_bwq_set,
    output [            $clog2(CACHE_WAYS)-1:0] m_bwq_way,
    output [              $clog2(TRACKERS)-1:0] m_bwq_tag,
    output [                  `DMSC_LINE_W-1:0] m_bwq_data,
    output [              `DMSC_LINE_WORDS-1:0] m_bwq_poison,

    // WHOLE-LINE HOST WRITE
    output                  m_whole_valid,
    output [`DMSC_LA_W-1:0] m_whole_la,

    // EVENTS AND ERRORS
    output        event_hit,
    output        event_miss,
    output        event_evict,
    output        event_pf_drop,
    output        event_pf_useful,
    output        event_pf_unused,
    // Channel 0 is the P7 data error and channel 1 the P4 tag or directory error.
    output [ 1:0] error_valid,
    output [ 7:0] error_type,
    output [83:0] error_la,
    output [15:0] error_syndrome,
    output [31:0] error_set,
    output [ 7:0] error_way
);

  // WIDTHS
  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam POINTER_W = (POINTERS >= HOSTS) ? HOSTS : POINTERS * (HOST_W + 1);
  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam DWAY_W = $clog2(DIR_WAYS);
  localparam CTAG_W = `DMSC_TAG_W(SLICES, CACHE_SETS);
  localparam DTAG_W = `DMSC_TAG_W(SLICES, DIR_SETS);
  localparam LA_W = `DMSC_LA_W;
  localparam OP_W = `DMSC_REQ_OP_W;
  localparam LSTATE_W = `DMSC_LINE_STATE_W;
  localparam DSTATE_W = `DMSC_DIR_STATE_W;
  localparam RRPV_W = `DMSC_RRPV_W;
  localparam SCAN_WAYS = (CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS;
  localparam SYNDROMES_W = (CACHE_WAYS + DIR_WAYS) * 8;

  `include "slice/dmsc_line_split.vh"

  // HOST ENABLE
  // The pipeline keeps its own copy of HOST_ENABLE, loaded from the register block's next value
  // and reset alike, so it equals the register in every cycle. The register block's flop alone
  // could not drive the P3 decisions of every slice within the cycle.
  reg [HOSTS-1:0] host_enable_reg;

  always @(posedge clk) begin
    if (rst) begin
      host_enable_reg <= {HOSTS{1'b1}};
    end else begin
      host_enable_reg <= host_enable_next;
    end
  end

  // STAGE NETS
  wire                           p1_kind;
  wire [               OP_W-1:0] p1_op;
  wire                           p1_evict;
  wire [             HOST_W-1:0] p1_host;
  wire                           p1_new;
  wire                           p1_record_valid;
  wire [             DWAY_W-1:0] p1_record_way;
  wire                           p1_merge;
  wire                           p1_refetch;
  wire                           p1_rewrite;
  wire                           p1_probe;
  wire [              HOSTS-1:0] p1_live;
  wire                           p1_evict_claim;
  wire                           p1_maint;
  wire                           p1_forget;
  wire                           p1_scan;
  wire                           p1_poison;
  wire                           p4_scan;
  wire                           p4_poison;
  wire                           p4_failed;
  wire                           p4_full_wb;
  wire [      `DMSC_CLASS_W-1:0] p4_class;
  wire                           p4_class_pass;

  wire                           p2_valid;
  wire                           p2_hold;
  wire                           p2_prefetch_pass;
  wire                           p3_hold;
  wire                           p3_prefetch_pass;
  wire [                    2:0] kill_now;
  wire [               LA_W-1:0] p2_la;
  wire                           p2_kind;
  wire                           p2_evict_claim;
  wire                           p3_valid;
  wire [             CSET_W-1:0] p3_cache_set;
  wire [             DSET_W-1:0] p3_dir_set;
  wire                           p3_kind;
  wire                           p3_evict_claim;
  wire                           token_release;
  wire                           write_cache;
  wire                           write_dir;
  wire [             CSET_W-1:0] write_cache_set;
  wire [             DSET_W-1:0] write_dir_set;
  wire [         CACHE_WAYS-1:0] write_cache_keep;
  wire [CACHE_WAYS*LSTATE_W-1:0] write_cache_state;
  wire [  CACHE_WAYS*CTAG_W-1:0] write_cache_tag;
  wire [  CACHE_WAYS*RRPV_W-1:0] write_rrpv;
  wire [           DIR_WAYS-1:0] write_dir_keep;
  wire [  DIR_WAYS*DSTATE_W-1:0] write_dir_state;
  wire [ DIR_WAYS*POINTER_W-1:0] write_dir_pointers;
  wire [    DIR_WAYS*DTAG_W-1:0] write_dir_tag;
  wire                           p4_valid;
  wire                           p4_evict_claim;
  wire [          TRACKER_W-1:0] p4_tracker;
  wire [               LA_W-1:0] p4_la;
  wire                           p4_replay;
  wire [              HOSTS-1:0] p4_targets;
  wire                           p4_snoop_data;
  wire                           p4_broadcast;
  wire                           p4_fill;
  wire                           p4_evict_alloc;
  wire                           p4_evict_defer;
  wire [             DWAY_W-1:0] p4_evict_way;
  wire                           p4_op_evict;
  wire [               LA_W-1:0] p4_evict_la;
  wire [              HOSTS-1:0] p4_evict_targets;
  wire                           p4_evict_owner;
  wire                           p4_evict_broadcast;
  wire                           p4_cmd_valid;
  wire [             CWAY_W-1:0] p4_cmd_way;
  wire                           p4_ctx_read;
  wire                           p4_ctx_victim;
  wire [               LA_W-1:0] p4_ctx_victim_la;
  wire                           p4_ctx_update;
  wire                           p4_ctx_around;
  wire                           p4_ctx_merge;
  wire                           p4_ctx_rewrite;
  wire                           p4_ctx_flush;
  wire                           p4_ctx_dirty;
  wire                           p4_bypass_ok;
  wire                           p4_hit_event;
  wire                           p4_miss_event;
  wire                           p4_evict_event;
  wire [                    3:0] p4_ecc_type;
  wire                           p4_ecc_directory;
  wire [                    3:0] p4_ecc_way;
  wire [                    7:0] p4_syndrome;
  wire                           p3_live;
  wire [          TRACKER_W-1:0] p3_tracker;
  wire [               LA_W-1:0] p3_la;
  wire                           p3_op_evict;
  wire                           p3_merge;
  wire                           p3_rewrite;
  wire                           p3_scan;
  wire                           p3_poison;
  wire                           p3_failed;
  wire                           p3_full_wb;
  wire [      `DMSC_CLASS_W-1:0] p3_class;
  wire                           p3_class_pass;
  wire [        SYNDROMES_W-1:0] p3_way_syndromes;
  wire                           p3_replay;
  wire                           p3_rerun;
  wire [              HOSTS-1:0] p3_targets;
  wire                           p3_snoop_data;
  wire                           p3_broadcast;
  wire                           p3_fill;
  wire                           p3_read_data;
  wire [      `DMSC_STATE_W-1:0] p3_grant;
  wire                           p3_rsp_valid;
  wire [    `DMSC_RSPO_OP_W-1:0] p3_rsp_op;
  wire                           p3_rsp_after;
  wire                           p3_write_data;
  wire                           p3_write_feed;
  wire                           p3_write_merge;
  wire                           p3_ack;
  wire                           p3_record_valid;
  wire [             DWAY_W-1:0] p3_record_way;
  wire                           p3_pending_valid;
  wire [             CWAY_W-1:0] p3_pending_way;
  wire                           p3_evict_alloc;
  wire                           p3_evict_defer;
  wire [             DWAY_W-1:0] p3_evict_way;
  wire                           p3_defer;
  wire                           p3_probe_start;
  wire                           p3_reserve;
  wire [             DWAY_W-1:0] p3_reserve_way;
  wire [      DIR_WAYS*LA_W-1:0] p3_dir_way_la;
  wire [              HOSTS-1:0] p3_evict_targets;
  wire                           p3_evict_owner;
  wire                           p3_evict_broadcast;
  wire                           p3_cache_write;
  wire [CACHE_WAYS*LSTATE_W-1:0] p3_cache_state_row;
  wire [  CACHE_WAYS*CTAG_W-1:0] p3_cache_tag_row;
  wire [         CACHE_WAYS-1:0] p3_cache_key_ways;
  wire [         CACHE_WAYS-1:0] p3_cache_keep;
  wire [  CACHE_WAYS*RRPV_W-1:0] p3_rrpv_row;
  wire                           p3_dir_row_write;
  wire [  DIR_WAYS*DSTATE_W-1:0] p3_dir_state_row;
  wire [ DIR_WAYS*POINTER_W-1:0] p3_dir_pointers_row;
  wire [    DIR_WAYS*DTAG_W-1:0] p3_dir_tag_row;
  wire [           DIR_WAYS-1:0] p3_dir_keep;
  wire [           DIR_WAYS-1:0] p3_dir_next_ways;
  wire [  DIR_WAYS*DSTATE_W-1:0] p3_dir_next_state;
  wire [ DIR_WAYS*POINTER_W-1:0] p3_dir_next_pointers;
  wire [           DIR_WAYS-1:0] p3_outcome_write;
  wire [  DIR_WAYS*DSTATE_W-1:0] p3_outcome_state;
  wire [ DIR_WAYS*POINTER_W-1:0] p3_outcome_pointers;
  wire                           p3_cmd_valid;
  wire [             CWAY_W-1:0] p3_cmd_way;
  wire                           p3_ctx_read;
  wire                           p3_ctx_victim;
  wire [               LA_W-1:0] p3_ctx_victim_la;
  wire                           p3_ctx_update;
  wire                           p3_ctx_around;
  wire                           p3_ctx_flush;
  wire                           p3_ctx_dirty;
  wire                           p3_bypass_ok;
  wire                           p3_hit_event;
  wire                           p3_miss_event;
  wire                           p3_evict_event;
  wire [                    3:0] p3_ecc_type;
  wire                           p3_ecc_directory;
  wire [                    3:0] p3_ecc_way;
  wire                           p3_owner;
  wire                           p3_dec_poison;
  wire                           p3_no_allocate;
  wire                           p3_scan_retry;
  wire [          SCAN_WAYS-1:0] p3_scan_ways;
  wire [     SCAN_WAYS*LA_W-1:0] p3_scan_la;
  wire                           p3_prefetch;
  wire                           p3_pf_drop;
  wire                           p3_pf_useful;
  wire                           p3_pf_unused;
  // Read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           p4_prefetch;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           p4_pf_drop;
  wire                           p4_pf_useful;
  wire                           p4_pf_unused;
  wire                           p3_takeover;
  wire                           p3_fill_hold;
  wire [          TRACKER_W-1:0] p3_taken_tracker;
  wire                           p4_takeover;
  wire [          TRACKER_W-1:0] p4_taken_tracker;

  wire                           p5_valid;
  wire                           p5_update;
  wire                           p6_valid;
  wire                           p6_update;
  wire                           p7_valid;
  wire                           p7_update;

  wire [         CACHE_WAYS-1:0] arr_cache_match;
  wire [         CACHE_WAYS-1:0] arr_cache_valid;
  wire [CACHE_WAYS*LSTATE_W-1:0] arr_cache_state;
  wire [  CACHE_WAYS*CTAG_W-1:0] arr_cache_tag;
  wire [         CACHE_WAYS-1:0] arr_cache_single;
  wire [         CACHE_WAYS-1:0] arr_cache_tag_double;
  wire [         CACHE_WAYS-1:0] arr_cache_state_double;
  wire [CACHE_WAYS*LSTATE_W-1:0] arr_cache_state_corrected;
  wire [  CACHE_WAYS*CTAG_W-1:0] arr_cache_tag_corrected;
  wire [  CACHE_WAYS*RRPV_W-1:0] arr_rrpv;
  wire [           DIR_WAYS-1:0] arr_dir_match;
  wire [  DIR_WAYS*DSTATE_W-1:0] arr_dir_state;
  wire [ DIR_WAYS*POINTER_W-1:0] arr_dir_pointers;
  wire [    DIR_WAYS*DTAG_W-1:0] arr_dir_tag;
  wire [           DIR_WAYS-1:0] arr_dir_single;
  wire [           DIR_WAYS-1:0] arr_dir_tag_double;
  wire [           DIR_WAYS-1:0] arr_dir_state_double;
  wire [  DIR_WAYS*DSTATE_W-1:0] arr_dir_state_corrected;
  wire [ DIR_WAYS*POINTER_W-1:0] arr_dir_pointers_corrected;
  wire [    DIR_WAYS*DTAG_W-1:0] arr_dir_tag_corrected;
  wire [        SYNDROMES_W-1:0] arr_way_syndromes;

  // P0 ISSUE
  wire                           defer_room;

  dmsc_tag_issue #(
      .SLICES        (SLICES),
      .HOSTS         (HOSTS),
      .CACHE_SETS    (CACHE_SETS),
      .DIR_WAYS      (DIR_WAYS),
      .DIR_SETS      (DIR_SETS),
      .TRACKERS      (TRACKERS),
      .EVICT_TRACKERS(EVICT_TRACKERS),
      .MAINT_TRACKERS(MAINT_TRACKERS),
      .TAG_BANKS     (TAG_BANKS),
      .VICTIM_LINES  (VICTIM_LINES),
      .BWQ_SLOTS     (BWQ_SLOTS)
  ) u_issue (
      .clk                (clk),
      .rst                (rst),
      .init_done          (init_done),
      .s_cont_valid       (s_cont_valid),
      .s_cont_ready       (s_cont_ready),
      .s_cont_tracker     (s_cont_tracker),
      .s_cont_kind        (s_cont_kind),
      .s_cont_op          (s_cont_op),
      .s_cont_evict       (s_cont_evict),
      .s_cont_host        (s_cont_host),
      .s_cont_la          (s_cont_la),
      .s_cont_record_valid(s_cont_record_valid),
      .s_cont_record_way  (s_cont_record_way),
      .s_cont_merge       (s_cont_merge),
      .s_cont_refetch     (s_cont_refetch),
      .s_cont_rewrite     (s_cont_rewrite),
      .s_cont_probe       (s_cont_probe),
      .s_cont_poison      (s_cont_poison),
      .s_cont_forget      (s_cont_forget),
      .s_cont_live        (s_cont_live),
      .s_maint_valid      (s_maint_valid),
      .s_maint_ready      (s_maint_ready),
      .s_maint_scan       (s_maint_scan),
      .s_maint_tracker    (s_maint_tracker),
      .s_maint_la         (s_maint_la),
      .s_new_valid        (s_new_valid),
      .s_new_ready        (s_new_ready),
      .s_new_tracker      (s_new_tracker),
      .s_new_op           (s_new_op),
      .s_new_host         (s_new_host),
      .s_new_la           (s_new_la),
      .s_pf_valid         (s_pf_valid),
      .s_pf_ready         (s_pf_ready),
      .s_pf_tracker       (s_pf_tracker),
      .s_pf_host          (s_pf_host),
      .s_pf_la            (s_pf_la),
      .victim_available   (victim_available),
      .victim_reserve     (victim_reserve),
      .evict_free         (evict_free),
      .evict_held         (evict_held),
      .bwq_free           (bwq_free),
      .p2_valid           (p2_valid),
      .p2_hold            (p2_hold),
      .p2_prefetch        (p2_prefetch_pass),
      .p2_tracker         (order_tracker),
      .p2_cache_set       (p2_la[SET_LSB+:CSET_W]),
      .p2_dir_set         (p2_la[SET_LSB+:DSET_W]),
      .p2_kind            (p2_kind),
      .p2_evict_claim     (p2_evict_claim),
      .p3_valid           (p3_valid),
      .p3_hold            (p3_hold),
      .p3_prefetch        (p3_prefetch_pass),
      .p3_tracker         (p3_tracker),
      .p3_cache_set       (p3_cache_set),
      .p3_dir_set         (p3_dir_set),
      .p3_kind            (p3_kind),
      .p3_evict_claim     (p3_evict_claim),
      .token_release      (token_release),
      .p4_valid           (p4_valid),
      .p4_evict_claim     (p4_evict_claim),
      .p4_evict_defer     (p4_evict_defer),
      .p4_update          (p4_ctx_update),
      .p5_valid           (p5_valid),
      .p5_update          (p5_update),
      .p6_valid           (p6_valid),
      .p6_update          (p6_update),
      .p7_valid           (p7_valid),
      .p7_update          (p7_update),
      .p1_valid           (p1_valid),
      .p1_kind            (p1_kind),
      .p1_tracker         (p1_tracker),
      .p1_op              (p1_op),
      .p1_evict           (p1_evict),
      .p1_host            (p1_host),
      .p1_la              (p1_la),
      .p1_new             (p1_new),
      .p1_record_valid    (p1_record_valid),
      .p1_record_way      (p1_record_way),
      .p1_merge           (p1_merge),
      .p1_refetch         (p1_refetch),
      .p1_rewrite         (p1_rewrite),
      .p1_probe           (p1_probe),
      .p1_live            (p1_live),
      .p1_evict_claim     (p1_evict_claim),
      .p1_maint           (p1_maint),
      .p1_forget          (p1_forget),
      .p1_scan            (p1_scan),
      .p1_poison          (p1_poison),
      .kill_now           (kill_now),
      .kill_valid         (kill_valid),
      .kill_tracker       (kill_tracker),
      .defer_room         (defer_room)
  );

  // TAG ARRAYS
  // verilator lint_off UNUSEDSIGNAL
  wire [KEY_W-1:0] p2_cache_key = set_major(p2_la, CSET_W);
  wire [KEY_W-1:0] p2_dir_key = set_major(p2_la, DSET_W);
  // verilator lint_on UNUSEDSIGNAL

  dmsc_tag_arrays #(
      .SLICES    (SLICES),
      .HOSTS     (HOSTS),
      .POINTERS  (POINTERS),
      .CACHE_WAYS(CACHE_WAYS),
      .CACHE_SETS(CACHE_SETS),
      .DIR_WAYS  (DIR_WAYS),
      .DIR_SETS  (DIR_SETS),
      .TAG_BANKS (TAG_BANKS)
  ) u_arrays (
      .clk                   (clk),
      .rst                   (rst),
      .slice_index           (slice_index),
      .init_done             (init_done),
      .read_valid            (p1_valid),
      .read_cache_set        (p1_la[SET_LSB+:CSET_W]),
      .read_dir_set          (p1_la[SET_LSB+:DSET_W]),
      .compare_cache_tag     (p2_cache_key[CSET_W+:CTAG_W]),
      .compare_dir_tag       (p2_dir_key[DSET_W+:DTAG_W]),
      .cache_match           (arr_cache_match),
      .cache_valid           (arr_cache_valid),
      .cache_state           (arr_cache_state),
      .cache_tag             (arr_cache_tag),
      .cache_single          (arr_cache_single),
      .cache_tag_double      (arr_cache_tag_double),
      .cache_state_double    (arr_cache_state_double),
      .cache_state_corrected (arr_cache_state_corrected),
      .cache_tag_corrected   (arr_cache_tag_corrected),
      .rrpv                  (arr_rrpv),
      .dir_match             (arr_dir_match),
      .dir_state             (arr_dir_state),
      .dir_pointers          (arr_dir_pointers),
      .dir_tag               (arr_dir_tag),
      .dir_single            (arr_dir_single),
      .dir_tag_double        (arr_dir_tag_double),
      .dir_state_double      (arr_dir_state_double),
      .dir_state_corrected   (arr_dir_state_corrected),
      .dir_pointers_corrected(arr_dir_pointers_corrected),
      .dir_tag_corrected     (arr_dir_tag_corrected),
      .way_syndromes         (arr_way_syndromes),
      .early_write_valid     (p3_live & ~kill_now[2]),
      .early_write_cache     (p3_cache_write),
      .early_write_dir       (p3_dir_row_write),
      .early_write_cache_set (p3_cache_set),
      .early_write_dir_set   (p3_dir_set),
      .write_cache           (write_cache),
      .write_dir             (write_dir),
      .write_cache_set       (write_cache_set),
      .write_dir_set         (write_dir_set),
      .write_cache_keep      (write_cache_keep),
      .write_cache_state     (write_cache_state),
      .write_cache_tag       (write_cache_tag),
      .write_rrpv            (write_rrpv),
      .write_dir_keep        (write_dir_keep),
      .write_dir_state       (write_dir_state),
      .write_dir_pointers    (write_dir_pointers),
      .write_dir_tag         (write_dir_tag)
  );

  // P1 TO P3 CHECK AND DECISION
  dmsc_tag_check #(
      .SLICES        (SLICES),
      .HOSTS         (HOSTS),
      .POINTERS      (POINTERS),
      .CACHE_WAYS    (CACHE_WAYS),
      .CACHE_SETS    (CACHE_SETS),
      .DIR_WAYS      (DIR_WAYS),
      .DIR_SETS      (DIR_SETS),
      .TRACKERS      (TRACKERS),
      .MAINT_TRACKERS(MAINT_TRACKERS),
      .CLASSES       (CLASSES)
  ) u_check (
      .clk                       (clk),
      .rst                       (rst),
      .slice_index               (slice_index),
      .host_enable               (host_enable_reg),
      .p1_valid                  (p1_valid),
      .p1_kind                   (p1_kind),
      .p1_tracker                (p1_tracker),
      .p1_op                     (p1_op),
      .p1_evict                  (p1_evict),
      .p1_host                   (p1_host),
      .p1_la                     (p1_la),
      .p1_new                    (p1_new),
      .p1_record_valid           (p1_record_valid),
      .p1_record_way             (p1_record_way),
      .p1_merge                  (p1_merge),
      .p1_refetch                (p1_refetch),
      .p1_rewrite                (p1_rewrite),
      .p1_probe                  (p1_probe),
      .p1_live                   (p1_live),
      .p1_evict_claim            (p1_evict_claim),
      .p1_maint                  (p1_maint),
      .p1_forget                 (p1_forget),
      .p1_scan                   (p1_scan),
      .p1_poison                 (p1_poison),
      .p1_failed                 (p1_failed),
      .failed_overflow           (failed_overflow),
      .p2_class                  (p2_class),
      .p2_no_allocate            (p2_no_allocate),
      .class_way_mask            (class_way_mask),
      .maint_op                  (maint_op),
      .maint_cache               (maint_cache),
      .maint_host                (maint_host),
      .maint_start_la            (maint_start_la),
      .maint_end_la              (maint_end_la),
      .invalidate_busy           (invalidate_busy),
      .kill_now                  (kill_now),
      .defer_room                (defer_room),
      .arr_cache_match           (arr_cache_match),
      .arr_cache_valid           (arr_cache_valid),
      .arr_cache_state           (arr_cache_state),
      .arr_cache_tag             (arr_cache_tag),
      .arr_cache_single          (arr_cache_single),
      .arr_cache_tag_double      (arr_cache_tag_double),
      .arr_cache_state_double    (arr_cache_state_double),
      .arr_cache_state_corrected (arr_cache_state_corrected),
      .arr_cache_tag_corrected   (arr_cache_tag_corrected),
      .arr_rrpv                  (arr_rrpv),
      .arr_dir_match             (arr_dir_match),
      .arr_dir_state             (arr_dir_state),
      .arr_dir_pointers          (arr_dir_pointers),
      .arr_dir_tag               (arr_dir_tag),
      .arr_dir_single            (arr_dir_single),
      .arr_dir_tag_double        (arr_dir_tag_double),
      .arr_dir_state_double      (arr_dir_state_double),
      .arr_dir_state_corrected   (arr_dir_state_corrected),
      .arr_dir_pointers_corrected(arr_dir_pointers_corrected),
      .arr_dir_tag_corrected     (arr_dir_tag_corrected),
      .arr_way_syndromes         (arr_way_syndromes),
      .p2_chain_hit              (p2_chain_hit),
      .p2_chain_index            (p2_chain_index),
      .p2_cache_pending          (p2_cache_pending),
      .p2_dir_recorded           (p2_dir_recorded),
      .p2_dir_held               (p2_dir_held),
      .p2_chain_takeable         (p2_chain_takeable),
      .p2_prefetch_pending       (p2_prefetch_pending),
      .p2_valid                  (p2_valid),
      .p2_hold                   (p2_hold),
      .p2_prefetch_pass          (p2_prefetch_pass),
      .p2_la                     (p2_la),
      .p2_kind                   (p2_kind),
      .p2_evict_claim            (p2_evict_claim),
      .p3_valid                  (p3_valid),
      .p3_hold                   (p3_hold),
      .p3_prefetch_pass          (p3_prefetch_pass),
      .p3_order_dropped          (p3_order_dropped),
      .p3_cache_set              (p3_cache_set),
      .p3_dir_set                (p3_dir_set),
      .p3_kind                   (p3_kind),
      .p3_evict_claim            (p3_evict_claim),
      .token_release             (token_release),
      .order_valid               (order_valid),
      .order_tracker             (order_tracker),
      .order_join                (order_join),
      .order_predecessor         (order_predecessor),
      .order_drop                (order_drop),
      .order_takeover            (order_takeover),
      .p2_read_first             (p2_read_first),
      .p3_live                   (p3_live),
      .p3_tracker                (p3_tracker),
      .p3_la                     (p3_la),
      .p3_op_evict               (p3_op_evict),
      .p3_merge                  (p3_merge),
      .p3_rewrite                (p3_rewrite),
      .p3_scan                   (p3_scan),
      .p3_poison                 (p3_poison),
      .p3_failed                 (p3_failed),
      .p3_full_wb                (p3_full_wb),
      .p3_class                  (p3_class),
      .p3_class_pass             (p3_class_pass),
      .p3_way_syndromes          (p3_way_syndromes),
      .p3_replay                 (p3_replay),
      .p3_rerun                  (p3_rerun),
      .p3_targets                (p3_targets),
      .p3_snoop_data             (p3_snoop_data),
      .p3_broadcast              (p3_broadcast),
      .p3_fill                   (p3_fill),
      .p3_read_data              (p3_read_data),
      .p3_grant                  (p3_grant),
      .p3_rsp_valid              (p3_rsp_valid),
      .p3_rsp_op                 (p3_rsp_op),
      .p3_rsp_after              (p3_rsp_after),
      .p3_write_data             (p3_write_data),
      .p3_write_feed             (p3_write_feed),
      .p3_write_merge            (p3_write_merge),
      .p3_ack                    (p3_ack),
      .p3_record_valid           (p3_record_valid),
      .p3_record_way             (p3_record_way),
      .p3_pending_valid          (p3_pending_valid),
      .p3_pending_way            (p3_pending_way),
      .p3_evict_alloc            (p3_evict_alloc),
      .p3_evict_defer            (p3_evict_defer),
      .p3_evict_way              (p3_evict_way),
      .p3_defer                  (p3_defer),
      .p3_probe_start            (p3_probe_start),
      .p3_reserve                (p3_reserve),
      .p3_reserve_way            (p3_reserve_way),
      .p3_dir_way_la             (p3_dir_way_la),
      .p3_evict_targets          (p3_evict_targets),
      .p3_evict_owner            (p3_evict_owner),
      .p3_evict_broadcast        (p3_evict_broadcast),
      .p3_cache_write            (p3_cache_write),
      .p3_cache_state_row        (p3_cache_state_row),
      .p3_cache_tag_row          (p3_cache_tag_row),
      .p3_cache_key_ways         (p3_cache_key_ways),
      .p3_cache_keep             (p3_cache_keep),
      .p3_rrpv_row               (p3_rrpv_row),
      .p3_dir_row_write          (p3_dir_row_write),
      .p3_dir_state_row          (p3_dir_state_row),
      .p3_dir_pointers_row       (p3_dir_pointers_row),
      .p3_dir_tag_row            (p3_dir_tag_row),
      .p3_dir_keep               (p3_dir_keep),
      .p3_dir_next_ways          (p3_dir_next_ways),
      .p3_dir_next_state         (p3_dir_next_state),
      .p3_dir_next_pointers      (p3_dir_next_pointers),
      .p3_outcome_write          (p3_outcome_write),
      .p3_outcome_state          (p3_outcome_state),
      .p3_outcome_pointers       (p3_outcome_pointers),
      .p3_cmd_valid              (p3_cmd_valid),
      .p3_cmd_way                (p3_cmd_way),
      .p3_ctx_read               (p3_ctx_read),
      .p3_ctx_victim             (p3_ctx_victim),
      .p3_ctx_victim_la          (p3_ctx_victim_la),
      .p3_ctx_update             (p3_ctx_update),
      .p3_ctx_around             (p3_ctx_around),
      .p3_ctx_flush              (p3_ctx_flush),
      .p3_ctx_dirty              (p3_ctx_dirty),
      .p3_bypass_ok              (p3_bypass_ok),
      .p3_hit_event              (p3_hit_event),
      .p3_miss_event             (p3_miss_event),
      .p3_evict_event            (p3_evict_event),
      .p3_ecc_type               (p3_ecc_type),
      .p3_ecc_directory          (p3_ecc_directory),
      .p3_ecc_way                (p3_ecc_way),
      .p3_owner                  (p3_owner),
      .p3_dec_poison             (p3_dec_poison),
      .p3_no_allocate            (p3_no_allocate),
      .p3_scan_retry             (p3_scan_retry),
      .p3_scan_ways              (p3_scan_ways),
      .p3_scan_la                (p3_scan_la),
      .p3_prefetch               (p3_prefetch),
      .p3_pf_drop                (p3_pf_drop),
      .p3_pf_useful              (p3_pf_useful),
      .p3_pf_unused              (p3_pf_unused),
      .p3_takeover               (p3_takeover),
      .p3_fill_hold              (p3_fill_hold),
      .p3_taken_tracker          (p3_taken_tracker)
  );

  // P4 DECISION AND ARRAY WRITE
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
      .clk                (clk),
      .rst                (rst),
      .p3_valid           (p3_valid),
      .p3_live            (p3_live),
      .p3_kill            (kill_now[2]),
      .p3_kind            (p3_kind),
      .p3_evict_claim     (p3_evict_claim),
      .p3_tracker         (p3_tracker),
      .p3_la              (p3_la),
      .p3_cache_set       (p3_cache_set),
      .p3_dir_set         (p3_dir_set),
      .p3_op_evict        (p3_op_evict),
      .p3_merge           (p3_merge),
      .p3_rewrite         (p3_rewrite),
      .p3_scan            (p3_scan),
      .p3_poison          (p3_poison),
      .p3_failed          (p3_failed),
      .p3_full_wb         (p3_full_wb),
      .p3_class           (p3_class),
      .p3_class_pass      (p3_class_pass),
      .p3_way_syndromes   (p3_way_syndromes),
      .p3_replay          (p3_replay),
      .p3_rerun           (p3_rerun),
      .p3_targets         (p3_targets),
      .p3_snoop_data      (p3_snoop_data),
      .p3_broadcast       (p3_broadcast),
      .p3_fill            (p3_fill),
      .p3_read_data       (p3_read_data),
      .p3_grant           (p3_grant),
      .p3_rsp_valid       (p3_rsp_valid),
      .p3_rsp_op          (p3_rsp_op),
      .p3_rsp_after       (p3_rsp_after),
      .p3_write_data      (p3_write_data),
      .p3_write_feed      (p3_write_feed),
      .p3_write_merge     (p3_write_merge),
      .p3_ack             (p3_ack),
      .p3_record_valid    (p3_record_valid),
      .p3_record_way      (p3_record_way),
      .p3_pending_valid   (p3_pending_valid),
      .p3_pending_way     (p3_pending_way),
      .p3_evict_alloc     (p3_evict_alloc),
      .p3_evict_defer     (p3_evict_defer),
      .p3_evict_way       (p3_evict_way),
      .p3_defer           (p3_defer),
      .p3_probe_start     (p3_probe_start),
      .p3_reserve         (p3_reserve),
      .p3_reserve_way     (p3_reserve_way),
      .p3_dir_way_la      (p3_dir_way_la),
      .p3_evict_targets   (p3_evict_targets),
      .p3_evict_owner     (p3_evict_owner),
      .p3_evict_broadcast (p3_evict_broadcast),
      .p3_cache_write     (p3_cache_write),
      .p3_cache_state_row (p3_cache_state_row),
      .p3_cache_tag_row   (p3_cache_tag_row),
      .p3_cache_key_ways  (p3_cache_key_ways),
      .p3_cache_keep      (p3_cache_keep),
      .p3_rrpv_row        (p3_rrpv_row),
      .p3_dir_row_write   (p3_dir_row_write),
      .p3_dir_state_row   (p3_dir_state_row),
      .p3_dir_pointers_row(p3_dir_pointers_row),
      .p3_dir_tag_row     (p3_dir_tag_row),
      .p3_dir_keep        (p3_dir_keep),
      .p3_next_ways       (p3_dir_next_ways),
      .p3_next_state      (p3_dir_next_state),
      .p3_next_pointers   (p3_dir_next_pointers),
      .p3_outcome_write   (p3_outcome_write),
      .p3_outcome_state   (p3_outcome_state),
      .p3_outcome_pointers(p3_outcome_pointers),
      .p3_cmd_valid       (p3_cmd_valid),
      .p3_cmd_way         (p3_cmd_way),
      .p3_ctx_read        (p3_ctx_read),
      .p3_ctx_victim      (p3_ctx_victim),
      .p3_ctx_victim_la   (p3_ctx_victim_la),
      .p3_ctx_update      (p3_ctx_update),
      .p3_ctx_around      (p3_ctx_around),
      .p3_ctx_flush       (p3_ctx_flush),
      .p3_ctx_dirty       (p3_ctx_dirty),
      .p3_bypass_ok       (p3_bypass_ok),
      .p3_hit_event       (p3_hit_event),
      .p3_miss_event      (p3_miss_event),
      .p3_evict_event     (p3_evict_event),
      .p3_ecc_type        (p3_ecc_type),
      .p3_ecc_directory   (p3_ecc_directory),
      .p3_ecc_way         (p3_ecc_way),
      .p3_owner           (p3_owner),
      .p3_dec_poison      (p3_dec_poison),
      .p3_no_allocate     (p3_no_allocate),
      .p3_scan_retry      (p3_scan_retry),
      .p3_scan_ways       (p3_scan_ways),
      .p3_scan_la         (p3_scan_la),
      .p3_prefetch        (p3_prefetch),
      .p3_pf_drop         (p3_pf_drop),
      .p3_pf_useful       (p3_pf_useful),
      .p3_pf_unused       (p3_pf_unused),
      .p3_takeover        (p3_takeover),
      .p3_taken_tracker   (p3_taken_tracker),
      .dec_valid          (dec_valid),
      .dec_tracker        (dec_tracker),
      .dec_kind           (dec_kind),
      .dec_replay         (dec_replay),
      .dec_rerun          (dec_rerun),
      .dec_snoop_targets  (dec_snoop_targets),
      .dec_fill           (dec_fill),
      .dec_read_data      (dec_read_data),
      .dec_grant          (dec_grant),
      .dec_rsp_valid      (dec_rsp_valid),
      .dec_rsp_op         (dec_rsp_op),
      .dec_rsp_after      (dec_rsp_after),
      .dec_write_data     (dec_write_data),
      .dec_write_feed     (dec_write_feed),
      .dec_write_merge    (dec_write_merge),
      .dec_ack            (dec_ack),
      .dec_record_valid   (dec_record_valid),
      .dec_record_way     (dec_record_way),
      .dec_pending_valid  (dec_pending_valid),
      .dec_pending_way    (dec_pending_way),
      .dec_defer          (dec_defer),
      .dec_probe          (dec_probe),
      .dec_reserve        (dec_reserve),
      .dec_reserve_way    (dec_reserve_way),
      .dec_owner          (dec_owner),
      .dec_poison         (dec_poison),
      .dec_no_allocate    (dec_no_allocate),
      .m_scan_valid       (m_scan_valid),
      .m_scan_retry       (m_scan_retry),
      .m_scan_set         (m_scan_set),
      .m_scan_ways        (m_scan_ways),
      .m_scan_la          (m_scan_la),
      .write_cache        (write_cache),
      .write_dir          (write_dir),
      .write_cache_set    (write_cache_set),
      .write_dir_set      (write_dir_set),
      .write_cache_keep   (write_cache_keep),
      .write_cache_state  (write_cache_state),
      .write_cache_tag    (write_cache_tag),
      .write_rrpv         (write_rrpv),
      .write_dir_keep     (write_dir_keep),
      .write_dir_state    (write_dir_state),
      .write_dir_pointers (write_dir_pointers),
      .write_dir_tag      (write_dir_tag),
      .p4_valid           (p4_valid),
      .p4_evict_claim     (p4_evict_claim),
      .p4_tracker         (p4_tracker),
      .p4_la              (p4_la),
      .p4_replay          (p4_replay),
      .p4_targets         (p4_targets),
      .p4_snoop_data      (p4_snoop_data),
      .p4_broadcast       (p4_broadcast),
      .p4_fill            (p4_fill),
      .p4_evict_alloc     (p4_evict_alloc),
      .p4_evict_defer     (p4_evict_defer),
      .p4_evict_way       (p4_evict_way),
      .p4_op_evict        (p4_op_evict),
      .p4_evict_la        (p4_evict_la),
      .p4_evict_targets   (p4_evict_targets),
      .p4_evict_owner     (p4_evict_owner),
      .p4_evict_broadcast (p4_evict_broadcast),
      .p4_cmd_valid       (p4_cmd_valid),
      .p4_cmd_way         (p4_cmd_way),
      .p4_ctx_read        (p4_ctx_read),
      .p4_ctx_victim      (p4_ctx_victim),
      .p4_ctx_victim_la   (p4_ctx_victim_la),
      .p4_ctx_update      (p4_ctx_update),
      .p4_ctx_around      (p4_ctx_around),
      .p4_ctx_merge       (p4_ctx_merge),
      .p4_ctx_rewrite     (p4_ctx_rewrite),
      .p4_ctx_flush       (p4_ctx_flush),
      .p4_ctx_dirty       (p4_ctx_dirty),
      .p4_bypass_ok       (p4_bypass_ok),
      .p4_hit_event       (p4_hit_event),
      .p4_miss_event      (p4_miss_event),
      .p4_evict_event     (p4_evict_event),
      .p4_ecc_type        (p4_ecc_type),
      .p4_ecc_directory   (p4_ecc_directory),
      .p4_ecc_way         (p4_ecc_way),
      .p4_syndrome        (p4_syndrome),
      .p4_scan            (p4_scan),
      .p4_poison          (p4_poison),
      .p4_failed          (p4_failed),
      .p4_full_wb         (p4_full_wb),
      .p4_class           (p4_class),
      .p4_class_pass      (p4_class_pass),
      .p4_prefetch        (p4_prefetch),
      .p4_pf_drop         (p4_pf_drop),
      .p4_pf_useful       (p4_pf_useful),
      .p4_pf_unused       (p4_pf_unused),
      .p4_takeover        (p4_takeover),
      .p4_taken_tracker   (p4_taken_tracker)
  );

  // P4 TO P7 DATA STAGE
  dmsc_tag_data #(
      .SLICES        (SLICES),
      .HOSTS         (HOSTS),
      .CACHE_WAYS    (CACHE_WAYS),
      .CACHE_SETS    (CACHE_SETS),
      .DIR_WAYS      (DIR_WAYS),
      .DIR_SETS      (DIR_SETS),
      .TRACKERS      (TRACKERS),
      .EVICT_TRACKERS(EVICT_TRACKERS),
      .MAINT_TRACKERS(MAINT_TRACKERS)
  ) u_data (
      .clk                  (clk),
      .rst                  (rst),
      .evict_free           (evict_free),
      .p4_valid             (p4_valid),
      .p4_tracker           (p4_tracker),
      .p4_la                (p4_la),
      .p4_cache_set         (write_cache_set),
      .p4_dir_set           (write_dir_set),
      .p4_replay            (p4_replay),
      .p4_targets           (p4_targets),
      .p4_snoop_data        (p4_snoop_data),
      .p4_broadcast         (p4_broadcast),
      .p4_fill              (p4_fill),
      .p4_takeover          (p4_takeover),
      .p4_evict_alloc       (p4_evict_alloc),
      .p4_evict_defer       (p4_evict_defer),
      .p4_evict_way         (p4_evict_way),
      .p4_op_evict          (p4_op_evict),
      .p4_evict_la          (p4_evict_la),
      .p4_evict_targets     (p4_evict_targets),
      .p4_evict_owner       (p4_evict_owner),
      .p4_evict_broadcast   (p4_evict_broadcast),
      .p4_cmd_valid         (p4_cmd_valid),
      .p4_cmd_way           (p4_cmd_way),
      .p4_ctx_read          (p4_ctx_read),
      .p4_ctx_victim        (p4_ctx_victim),
      .p4_ctx_victim_la     (p4_ctx_victim_la),
      .p4_ctx_update        (p4_ctx_update),
      .p4_ctx_around        (p4_ctx_around),
      .p4_ctx_merge         (p4_ctx_merge),
      .p4_ctx_rewrite       (p4_ctx_rewrite),
      .p4_ctx_flush         (p4_ctx_flush),
      .p4_ctx_dirty         (p4_ctx_dirty),
      .p4_bypass_ok         (p4_bypass_ok),
      .p4_hit_event         (p4_hit_event),
      .p4_miss_event        (p4_miss_event),
      .p4_evict_event       (p4_evict_event),
      .p4_ecc_type          (p4_ecc_type),
      .p4_ecc_directory     (p4_ecc_directory),
      .p4_ecc_way           (p4_ecc_way),
      .p4_syndrome          (p4_syndrome),
      .p4_scan              (p4_scan),
      .p4_poison            (p4_poison),
      .p4_failed            (p4_failed),
      .p4_full_wb           (p4_full_wb),
      .p5_valid             (p5_valid),
      .p5_update            (p5_update),
      .p6_valid             (p6_valid),
      .p6_update            (p6_update),
      .p7_valid             (p7_valid),
      .p7_update            (p7_update),
      .evict_alloc_valid    (evict_alloc_valid),
      .evict_alloc_index    (evict_alloc_index),
      .evict_alloc_la       (evict_alloc_la),
      .evict_alloc_targets  (evict_alloc_targets),
      .evict_alloc_owner    (evict_alloc_owner),
      .evict_alloc_defer    (evict_alloc_defer),
      .evict_alloc_way      (evict_alloc_way),
      .m_job_valid          (m_job_valid),
      .m_job_tracker        (m_job_tracker),
      .m_job_op             (m_job_op),
      .m_job_la             (m_job_la),
      .m_job_targets        (m_job_targets),
      .m_job_broadcast      (m_job_broadcast),
      .m_job_back_invalidate(m_job_back_invalidate),
      .m_miss_valid         (m_miss_valid),
      .m_miss_tracker       (m_miss_tracker),
      .m_miss_la            (m_miss_la),
      .m_cmd_valid          (m_cmd_valid),
      .m_cmd_write          (m_cmd_write),
      .m_cmd_set            (m_cmd_set),
      .m_cmd_way            (m_cmd_way),
      .m_cmd_tag            (m_cmd_tag),
      .s_rd_valid           (s_rd_valid),
      .s_rd_data            (s_rd_data),
      .s_rd_poison          (s_rd_poison),
      .s_rd_single          (s_rd_single),
      .s_rd_double          (s_rd_double),
      .s_rd_syndromes       (s_rd_syndromes),
      .s_rd_double_group    (s_rd_double_group),
      .lb_read_valid        (lb_read_valid),
      .lb_read_index        (lb_read_index),
      .lb_read_data         (lb_read_data),
      .lb_read_mask         (lb_read_mask),
      .lb_read_poison       (lb_read_poison),
      .p7_done_valid        (p7_done_valid),
      .p7_done_tracker      (p7_done_tracker),
      .p7_data_valid        (p7_data_valid),
      .p7_bypass            (p7_bypass),
      .p7_data_group        (p7_data_group),
      .p7_refetch_group     (p7_refetch_group),
      .p7_rewrite_group     (p7_rewrite_group),
      .p7_data              (p7_data),
      .p7_poison            (p7_poison),
      .m_victim_valid       (m_victim_valid),
      .m_victim_la          (m_victim_la),
      .m_victim_data        (m_victim_data),
      .m_victim_strb        (m_victim_strb),
      .m_victim_poison      (m_victim_poison),
      .m_bwq_valid          (m_bwq_valid),
      .m_bwq_set            (m_bwq_set),
      .m_bwq_way            (m_bwq_way),
      .m_bwq_tag            (m_bwq_tag),
      .m_bwq_data           (m_bwq_data),
      .m_bwq_poison         (m_bwq_poison),
      .m_whole_valid        (m_whole_valid),
      .m_whole_la           (m_whole_la),
      .event_hit            (event_hit),
      .event_miss           (event_miss),
      .event_evict          (event_evict),
      .data_error_valid     (error_valid[0]),
      .data_error_type      (error_type[3:0]),
      .data_error_la        (error_la[41:0]),
      .data_error_syndrome  (error_syndrome[7:0]),
      .data_error_set       (error_set[15:0]),
      .data_error_way       (error_way[3:0]),
      .tag_error_valid      (error_valid[1]),
      .tag_error_type       (error_type[7:4]),
      .tag_error_la         (error_la[83:42]),
      .tag_error_syndrome   (error_syndrome[15:8]),
      .tag_error_set        (error_set[31:16]),
      .tag_error_way        (error_way[7:4])
  );

  // CHARGES AT P4
  // A pass of a class is charged for its miss read and for the line it sends to memory,
  // a dirty victim or a write around the cache. A killed pass never reaches P4.
  wire charge_read = p4_fill & ~p4_takeover;
  wire charge_write = p4_ctx_victim | p4_ctx_around;

  assign charge_valid = p4_valid & p4_class_pass & (charge_read | charge_write);

  // PREFETCH EVENTS AT P4
  assign event_pf_drop = p4_valid & p4_pf_drop;
  assign event_pf_useful = p4_valid & p4_pf_useful;
  assign event_pf_unused = p4_valid & p4_pf_unused;

  // PREFETCH TAKEOVER
  // The prefetch's fill is held back from the read's P3 to its P4, so it cannot arrive
  // between the decision and the handover, and is handed to the read at P4.
  assign handover_valid = p4_valid & p4_takeover;
  assign handover_from = p4_taken_tracker;
  assign handover_to = p4_tracker;
  assign fill_hold_valid = {p4_valid & p4_takeover, p3_fill_hold};
  assign fill_hold_tracker = {p4_taken_tracker, p3_taken_tracker};
  assign charge_class = p4_class;
  assign charge_lines = {1'b0, charge_read} + {1'b0, charge_write};

  // An eviction tracker takes the class of the request whose pass created it.
  assign evict_alloc_class = p4_class;

endmodule
