// Tag pipeline P1 to P3: array read and compare, ordering and the P3 decision.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tag_check #(
    parameter HOSTS = `DMSC_CFG_HOSTS,
    parameter POINTERS = `DMSC_CFG_POINTERS,
    parameter SLICES = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS = `DMSC_CFG_TRACKERS,
    parameter MAINT_TRACKERS = `DMSC_CFG_MAINT_TRACKERS,
    parameter CLASSES = `DMSC_CFG_CLASSES,
    parameter POINTER_W = (POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
        HOSTS
    ) : 1) + 1)
) (
    input clk,
    input rst,
    input [`DMSC_SLICE_ID_W-1:0] slice_index,

    input [HOSTS-1:0] host_enable,

    // P1 OPERATION
    input                                         p1_valid,
    input                                         p1_kind,
    input [                 $clog2(TRACKERS)-1:0] p1_tracker,
    input [                   `DMSC_REQ_OP_W-1:0] p1_op,
    input                                         p1_evict,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] p1_host,
    input [                       `DMSC_LA_W-1:0] p1_la,
    input                                         p1_new,
    input                                         p1_record_valid,
    input [                 $clog2(DIR_WAYS)-1:0] p1_record_way,
    input                                         p1_merge,
    input                                         p1_refetch,
    input                                         p1_rewrite,
    input                                         p1_probe,
    input [                            HOSTS-1:0] p1_live,
    input                                         p1_evict_claim,
    input                                         p1_maint,
    input                                         p1_forget,
    input                                         p1_scan,
    input                                         p1_poison,
    input                                         p1_failed,
    input                                         failed_overflow,

    // CLASSES
    input [     `DMSC_CLASS_W-1:0] p2_class,
    input                          p2_no_allocate,
    input [CLASSES*CACHE_WAYS-1:0] class_way_mask,

    // MAINTENANCE MODE
    input [                 `DMSC_MAINT_OP_W-1:0] maint_op,
    input                                         maint_cache,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] maint_host,
    input [                       `DMSC_LA_W-1:0] maint_start_la,
    input [                       `DMSC_LA_W-1:0] maint_end_la,
    input                                         invalidate_busy,

    // PREFETCH PASSES KILLED AT P0
    input [2:0] kill_now,

    // DEFERRED EVICTIONS
    input defer_room,  // a deferral leaves an eviction tracker that is not held

    // ARRAY READ AT P2
    input [                                CACHE_WAYS-1:0] arr_cache_match,
    input [                                CACHE_WAYS-1:0] arr_cache_valid,
    input [             CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] arr_cache_state,
    input [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] arr_cache_tag,
    input [                                CACHE_WAYS-1:0] arr_cache_single,
    input [                                CACHE_WAYS-1:0] arr_cache_tag_double,
    input [                                CACHE_WAYS-1:0] arr_cache_state_double,
    input [             CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] arr_cache_state_corrected,
    input [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] arr_cache_tag_corrected,
    input [                   CACHE_WAYS*`DMSC_RRPV_W-1:0] arr_rrpv,
    input [                                  DIR_WAYS-1:0] arr_dir_match,
    input [                DIR_WAYS*`DMSC_DIR_STATE_W-1:0] arr_dir_state,
    input [                        DIR_WAYS*POINTER_W-1:0] arr_dir_pointers,
    input [    DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] arr_dir_tag,
    input [                                  DIR_WAYS-1:0] arr_dir_single,
    input [                                  DIR_WAYS-1:0] arr_dir_tag_double,
    input [                                  DIR_WAYS-1:0] arr_dir_state_double,
    input [                DIR_WAYS*`DMSC_DIR_STATE_W-1:0] arr_dir_state_corrected,
    input [                        DIR_WAYS*POINTER_W-1:0] arr_dir_pointers_corrected,
    input [    DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] arr_dir_tag_corrected,
    input [                   (CACHE_WAYS+DIR_WAYS)*8-1:0] arr_way_syndromes,

    // TRACKER COMPARE AT P2
    input                        p2_chain_hit,
    input [$clog2(TRACKERS)-1:0] p2_chain_index,
    input [      CACHE_WAYS-1:0] p2_cache_pending,
    input [        DIR_WAYS-1:0] p2_dir_recorded,
    input [        DIR_WAYS-1:0] p2_dir_held,
    input                        p2_chain_takeable,
    input [      CACHE_WAYS-1:0] p2_prefetch_pending,

    // P2 AND P3 STATE
    output                          p2_valid,
    output [        `DMSC_LA_W-1:0] p2_la,
    output                          p2_kind,
    output                          p2_evict_claim,
    output                          p2_hold,
    output                          p2_prefetch_pass,
    output                          p3_valid,
    output                          p3_hold,
    output                          p3_prefetch_pass,
    output                          p3_order_dropped,
    output [$clog2(CACHE_SETS)-1:0] p3_cache_set,
    output [  $clog2(DIR_SETS)-1:0] p3_dir_set,
    output                          p3_kind,
    output                          p3_evict_claim,
    output                          token_release,

    // ORDERING AT P2
    output                        order_valid,
    output [$clog2(TRACKERS)-1:0] order_tracker,
    output                        order_join,
    output [$clog2(TRACKERS)-1:0] order_predecessor,
    output                        order_drop,
    output                        order_takeover,
    output                        p2_read_first,

    // P3 CONTEXT
    output                               p3_live,
    output [       $clog2(TRACKERS)-1:0] p3_tracker,
    output [             `DMSC_LA_W-1:0] p3_la,
    output                               p3_op_evict,
    output                               p3_merge,
    output                               p3_rewrite,
    output                               p3_scan,
    output                               p3_poison,
    output                               p3_failed,
    output                               p3_full_wb,
    output [          `DMSC_CLASS_W-1:0] p3_class,
    output                               p3_class_pass,
    output [(CACHE_WAYS+DIR_WAYS)*8-1:0] p3_way_syndromes,

    // P3 DECISION
    output                                                                    p3_replay,
    output                                                                    p3_rerun,
    output [                                                       HOSTS-1:0] p3_targets,
    output                                                                    p3_snoop_data,
    output                                                                    p3_broadcast,
    output                                                                    p3_fill,
    output                                                                    p3_read_data,
    output [                                               `DMSC_STATE_W-1:0] p3_grant,
    output                                                                    p3_rsp_valid,
    output [                                             `DMSC_RSPO_OP_W-1:0] p3_rsp_op,
    output                                                                    p3_rsp_after,
    output                                                                    p3_write_data,
    output                                                                    p3_write_feed,
    output                                                                    p3_write_merge,
    output                                                                    p3_ack,
    output                                                                    p3_record_valid,
    output [                                            $clog2(DIR_WAYS)-1:0] p3_record_way,
    output                                                                    p3_pending_valid,
    output                                                                    p3_no_allocate,
    output [                                          $clog2(CACHE_WAYS)-1:0] p3_pending_way,
    output                                                                    p3_evict_alloc,
    output                                                                    p3_evict_defer,
    output [                                            $clog2(DIR_WAYS)-1:0] p3_evict_way,
    output                                                                    p3_defer,
    output                                                                    p3_probe_start,
    output                                                                    p3_reserve,
    output [                                            $clog2(DIR_WAYS)-1:0] p3_reserve_way,
    output [                                         DIR_WAYS*`DMSC_LA_W-1:0] p3_dir_way_la,
    output [                                                       HOSTS-1:0] p3_evict_targets,
    output                                                                    p3_evict_owner,
    output                                                                    p3_evict_broadcast,
    output                                                                    p3_cache_write,
    output [                               CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] p3_cache_state_row,
    output [                  CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] p3_cache_tag_row,
    output [                                                  CACHE_WAYS-1:0] p3_cache_key_ways,
    output [                                                  CACHE_WAYS-1:0] p3_cache_keep,
    output [                                     CACHE_WAYS*`DMSC_RRPV_W-1:0] p3_rrpv_row,
    output                                                                    p3_dir_row_write,
    output [                                  DIR_WAYS*`DMSC_DIR_STATE_W-1:0] p3_dir_state_row,
    output [                                          DIR_WAYS*POINTER_W-1:0] p3_dir_pointers_row,
    output [                      DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] p3_dir_tag_row,
    output [                                                    DIR_WAYS-1:0] p3_dir_keep,
    output [                                                    DIR_WAYS-1:0] p3_dir_next_ways,
    output [                                  DIR_WAYS*`DMSC_DIR_STATE_W-1:0] p3_dir_next_state,
    output [                                          DIR_WAYS*POINTER_W-1:0] p3_dir_next_pointers,
    output [                                                    DIR_WAYS-1:0] p3_outcome_write,
    output [                                  DIR_WAYS*`DMSC_DIR_STATE_W-1:0] p3_outcome_state,
    output [                                          DIR_WAYS*POINTER_W-1:0] p3_outcome_pointers,
    output                                                                    p3_cmd_valid,
    output [                                          $clog2(CACHE_WAYS)-1:0] p3_cmd_way,
    output                                                                    p3_ctx_read,
    output                                                                    p3_ctx_victim,
    output [                                                  `DMSC_LA_W-1:0] p3_ctx_victim_la,
    output                                                                    p3_ctx_update,
    output                                                                    p3_ctx_around,
    output                                                                    p3_ctx_flush,
    output                                                                    p3_ctx_dirty,
    output                                                                    p3_bypass_ok,
    output                                                                    p3_hit_event,
    output                                                                    p3_miss_event,
    output                                                                    p3_evict_event,
    output [                                                             3:0] p3_ecc_type,
    output                                                                    p3_ecc_directory,
    output [                                                             3:0] p3_ecc_way,
    output                                                                    p3_owner,
    output                                                                    p3_dec_poison,
    output                                                                    p3_scan_retry,
    output [           ((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)-1:0] p3_scan_ways,
    output [((CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS)*`DMSC_LA_W-1:0] p3_scan_la,
    output                                                                    p3_prefetch,
    output                                                                    p3_pf_drop,
    output                                                                    p3_pf_useful,
    output                                                                    p3_pf_unused,
    output                                                                    p3_takeover,
    output                                                                    p3_fill_hold,
    output [                                            $clog2(TRACKERS)-1:0] p3_taken_tracker
);

  // WIDTHS
  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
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
  localparam CLASS_W = `DMSC_CLASS_W;
  localparam KIND_FIRST_PASS = 1'b0;

  localparam [DWAY_W-1:0] LAST_DIR_WAY = DIR_WAYS[DWAY_W-1:0] - 1'b1;

  // STAGE REGISTERS
  reg                  p2_valid_reg;
  reg                  p2_kind_reg;
  reg [ TRACKER_W-1:0] p2_tracker_reg;
  reg [      OP_W-1:0] p2_op_reg;
  reg                  p2_evict_reg;
  reg [    HOST_W-1:0] p2_host_reg;
  reg [      LA_W-1:0] p2_la_reg;
  reg                  p2_new_reg;
  reg                  p2_record_valid_reg;
  reg [    DWAY_W-1:0] p2_record_way_reg;
  reg                  p2_merge_reg;
  reg                  p2_refetch_reg;
  reg                  p2_rewrite_reg;
  reg                  p2_probe_reg;
  reg [     HOSTS-1:0] p2_live_reg;
  reg                  p2_evict_claim_reg;
  reg                  p2_maint_reg;
  reg                  p2_forget_reg;
  reg                  p2_scan_reg;
  reg                  p2_poison_reg;
  reg                  p2_failed_reg;
  reg                  p2_class_pass_reg;
  reg                  p2_pf_killed_reg;
  reg                  p3_takeover_reg;  // a read that may take its line's prefetch over
  reg [ TRACKER_W-1:0] p3_taken_reg;  // the prefetch it would take over
  reg [CACHE_WAYS-1:0] p3_pf_pending_reg;
  reg                  p3_order_dropped_reg;

  reg                  p3_valid_reg;
  reg                  p3_killed_reg;
  reg                  p3_kind_reg;
  reg [ TRACKER_W-1:0] p3_tracker_reg;
  reg [      OP_W-1:0] p3_op_reg;
  reg                  p3_evict_reg;
  reg [    HOST_W-1:0] p3_host_reg;
  reg [      LA_W-1:0] p3_la_reg;
  reg                  p3_record_valid_reg;
  reg [    DWAY_W-1:0] p3_record_way_reg;
  reg                  p3_merge_reg;
  reg                  p3_refetch_reg;
  reg                  p3_rewrite_reg;
  reg                  p3_probe_reg;
  reg [     HOSTS-1:0] p3_live_reg;
  reg                  p3_evict_claim_reg;
  reg                  p3_maint_reg;
  reg                  p3_forget_reg;
  reg                  p3_scan_reg;
  reg                  p3_poison_reg;
  reg                  p3_failed_reg;
  reg [   CLASS_W-1:0] p3_class_reg;
  reg                  p3_class_pass_reg;
  reg                  p3_no_allocate_reg;

  assign p3_cache_set = p3_la_reg[SET_LSB+:CSET_W];
  assign p3_dir_set   = p3_la_reg[SET_LSB+:DSET_W];

  // FAILED-WRITE OVERFLOW
  // The flag comes from the memory request unit and is taken through a register of its own. A
  // prefetch that passes P3 in the cycle it rises meets it again as a poisoned fill.
  reg failed_overflow_reg;

  always @(posedge clk) begin
    if (rst) begin
      failed_overflow_reg <= 1'b0;
    end else begin
      failed_overflow_reg <= failed_overflow;
    end
  end

  // P1 CLASS
  // The tracker array reads the class and the no-allocate flag by the pass's tracker index at
  // P1 and returns them registered at P2, which keeps them off the issue select. Scans,
  // maintenance trackers and removal passes have no class.
  localparam MAINT_BASE = TRACKERS - MAINT_TRACKERS;

  wire p1_class_pass = ~p1_scan & ~p1_forget & (p1_tracker < MAINT_BASE[TRACKER_W-1:0]);

  // P1 TO P2
  always @(posedge clk) begin
    if (rst) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid;
    end
  end

  always @(posedge clk) begin
    if (p1_valid) begin
      p2_kind_reg         <= p1_kind;
      p2_tracker_reg      <= p1_tracker;
      p2_op_reg           <= p1_op;
      p2_evict_reg        <= p1_evict;
      p2_host_reg         <= p1_host;
      p2_la_reg           <= p1_la;
      p2_new_reg          <= p1_new;
      p2_record_valid_reg <= p1_record_valid;
      p2_record_way_reg   <= p1_record_way;
      p2_merge_reg        <= p1_merge;
      p2_refetch_reg      <= p1_refetch;
      p2_rewrite_reg      <= p1_rewrite;
      p2_probe_reg        <= p1_probe;
      p2_live_reg         <= p1_live;
      p2_evict_claim_reg  <= p1_evict_claim;
      p2_maint_reg        <= p1_maint;
      p2_forget_reg       <= p1_forget;
      p2_scan_reg         <= p1_scan;
      p2_poison_reg       <= p1_poison;
      p2_failed_reg       <= p1_failed;
      p2_class_pass_reg   <= p1_class_pass;
      p2_pf_killed_reg    <= kill_now[0];
    end
  end

  // P2 ORDERING
  // A new request that finds another tracker ordered on its line joins that chain's tail and
  // goes on as a killed operation, which only returns its tokens at P3.
  wire p2_join = p2_valid_reg & p2_new_reg & p2_chain_hit & ~order_takeover;
  wire p2_prefetch = (p2_op_reg == `DMSC_REQ_PREFETCH) & (p2_kind_reg == KIND_FIRST_PASS);

  // A prefetch never chains. One that finds a tail on its line is dropped and goes on as a
  // killed operation. A read whose line's tail is a prefetch still waiting for its fill does
  // not chain either. It becomes the tail in the prefetch's place and decides at P3 whether
  // it takes the prefetch's way and fill.
  wire p2_read = (p2_op_reg == `DMSC_REQ_READ_SHARED) | (p2_op_reg == `DMSC_REQ_READ_OWN) |
      (p2_op_reg == `DMSC_REQ_READ_ONCE);
  wire p2_takeover = p2_read & (p2_kind_reg == KIND_FIRST_PASS) & ~p2_evict_reg &
      ~p2_maint_reg & p2_chain_takeable;

  assign order_valid       = p2_valid_reg & p2_new_reg & ~p2_pf_killed_reg &
      ~(p2_prefetch & p2_chain_hit);
  assign order_drop = p2_join & p2_prefetch & ~p2_pf_killed_reg;
  assign order_takeover = p2_chain_hit & p2_takeover;
  assign p2_read_first     = p2_valid_reg & p2_new_reg & ~p2_pf_killed_reg & p2_read &
      (p2_kind_reg == KIND_FIRST_PASS) & ~p2_evict_reg & ~p2_maint_reg;
  assign order_tracker = p2_tracker_reg;
  assign order_join = p2_chain_hit & ~p2_takeover;
  assign order_predecessor = p2_chain_index;

  // P2 CLASS MASK
  // Passes of no class (maintenance, scans and removal) see every way. The mask is registered
  // beside the allowed ways because P3 ages pending ways of the mask, whose bits are lost in
  // the allowed ways.
  reg     [CACHE_WAYS-1:0] p2_mask;
  wire    [CACHE_WAYS-1:0] p2_allowed;
  integer                  class_index;

  always @* begin
    p2_mask = {CACHE_WAYS{1'b0}};
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      if (p2_class == class_index[CLASS_W-1:0]) begin
        p2_mask = class_way_mask[class_index*CACHE_WAYS+:CACHE_WAYS];
      end
    end
    if (!p2_class_pass_reg) begin
      p2_mask = {CACHE_WAYS{1'b1}};
    end
  end

  assign p2_allowed = p2_mask & ~p2_cache_pending;

  // P2 DIRECTORY OP
  // The directory's request cases are decoded here and registered one-hot, because at P3 the
  // decoded op fans out to every way's next entry.
  localparam OPS = 1 << OP_W;
  localparam [OPS-1:0] FIRST_OP = 1;

  wire [OPS-1:0] p2_op_request = ((p2_kind_reg == KIND_FIRST_PASS) && !p2_evict_reg) ?
      (FIRST_OP << p2_op_reg) : {OPS{1'b0}};
  reg [OPS-1:0] p3_op_request_reg;

  // P2 DIRECTORY MATCH
  // The hit, the lowest matching way and its index are formed here and registered beside the
  // match, because their fan-out at P3 put the directory decision past the clock.
  wire [DWAY_W-1:0] p2_dir_match_index;
  wire p2_dir_match_found;

  dmsc_priority_encode #(
      .N(DIR_WAYS)
  ) u_dir_match_encode (
      .request(arr_dir_match),
      .index  (p2_dir_match_index),
      .found  (p2_dir_match_found)
  );

  reg     [DIR_WAYS-1:0] p2_dir_match_lowest;
  reg                    p2_dir_match_below;
  integer                p2_match_way;

  always @* begin
    p2_dir_match_below = 1'b0;
    for (p2_match_way = 0; p2_match_way < DIR_WAYS; p2_match_way = p2_match_way + 1) begin
      p2_dir_match_lowest[p2_match_way] = arr_dir_match[p2_match_way] & ~p2_dir_match_below;
      p2_dir_match_below = p2_dir_match_below | arr_dir_match[p2_match_way];
    end
  end

  // P2 TO P3
  reg [             CACHE_WAYS-1:0] p3_mask_reg;
  reg [             CACHE_WAYS-1:0] p3_allowed_reg;
  reg [             CACHE_WAYS-1:0] p3_cache_match_reg;
  reg [             CACHE_WAYS-1:0] p3_cache_valid_reg;
  reg [    CACHE_WAYS*LSTATE_W-1:0] p3_cache_state_reg;
  reg [      CACHE_WAYS*CTAG_W-1:0] p3_cache_tag_reg;
  reg [             CACHE_WAYS-1:0] p3_cache_single_reg;
  reg [             CACHE_WAYS-1:0] p3_cache_tag_double_reg;
  reg [             CACHE_WAYS-1:0] p3_cache_state_double_reg;
  reg [    CACHE_WAYS*LSTATE_W-1:0] p3_cache_state_corrected_reg;
  reg [      CACHE_WAYS*CTAG_W-1:0] p3_cache_tag_corrected_reg;
  reg [      CACHE_WAYS*RRPV_W-1:0] p3_rrpv_reg;
  reg [             CACHE_WAYS-1:0] p3_cache_pending_reg;
  reg [               DIR_WAYS-1:0] p3_dir_match_reg;
  reg                               p3_dir_match_found_reg;
  reg [               DIR_WAYS-1:0] p3_dir_match_lowest_reg;
  reg [                 DWAY_W-1:0] p3_dir_match_index_reg;
  reg [      DIR_WAYS*DSTATE_W-1:0] p3_dir_state_reg;
  reg [     DIR_WAYS*POINTER_W-1:0] p3_dir_pointers_reg;
  reg [        DIR_WAYS*DTAG_W-1:0] p3_dir_tag_reg;
  reg [               DIR_WAYS-1:0] p3_dir_single_reg;
  reg [               DIR_WAYS-1:0] p3_dir_tag_double_reg;
  reg [               DIR_WAYS-1:0] p3_dir_state_double_reg;
  reg [      DIR_WAYS*DSTATE_W-1:0] p3_dir_state_corrected_reg;
  reg [     DIR_WAYS*POINTER_W-1:0] p3_dir_pointers_corrected_reg;
  reg [        DIR_WAYS*DTAG_W-1:0] p3_dir_tag_corrected_reg;
  reg [               DIR_WAYS-1:0] p3_dir_recorded_reg;
  reg [               DIR_WAYS-1:0] p3_dir_held_reg;
  reg [(CACHE_WAYS+DIR_WAYS)*8-1:0] p3_way_syndromes_reg;

  always @(posedge clk) begin
    if (rst) begin
      p3_valid_reg <= 1'b0;
    end else begin
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      p3_killed_reg                 <= p2_join | p2_pf_killed_reg | kill_now[1];
      p3_order_dropped_reg          <= order_drop;
      p3_takeover_reg               <= order_valid & order_takeover;
      p3_taken_reg                  <= p2_chain_index;
      p3_pf_pending_reg             <= p2_prefetch_pending;
      p3_kind_reg                   <= p2_kind_reg;
      p3_tracker_reg                <= p2_tracker_reg;
      p3_op_reg                     <= p2_op_reg;
      p3_op_request_reg             <= p2_op_request;
      p3_evict_reg                  <= p2_evict_reg;
      p3_host_reg                   <= p2_host_reg;
      p3_la_reg                     <= p2_la_reg;
      p3_record_valid_reg           <= p2_record_valid_reg;
      p3_record_way_reg             <= p2_record_way_reg;
      p3_merge_reg                  <= p2_merge_reg;
      p3_refetch_reg                <= p2_refetch_reg;
      p3_rewrite_reg                <= p2_rewrite_reg;
      p3_probe_reg                  <= p2_probe_reg;
      p3_live_reg                   <= p2_live_reg;
      p3_evict_claim_reg            <= p2_evict_claim_reg;
      p3_maint_reg                  <= p2_maint_reg;
      p3_forget_reg                 <= p2_forget_reg;
      p3_scan_reg                   <= p2_scan_reg;
      p3_poison_reg                 <= p2_poison_reg;
      p3_failed_reg                 <= p2_failed_reg;
      p3_class_reg                  <= p2_class;
      p3_class_pass_reg             <= p2_class_pass_reg;
      p3_no_allocate_reg            <= p2_no_allocate;
      p3_mask_reg                   <= p2_mask;
      p3_allowed_reg                <= p2_allowed;
      p3_cache_match_reg            <= arr_cache_match;
      p3_cache_valid_reg            <= arr_cache_valid;
      p3_cache_state_reg            <= arr_cache_state;
      p3_cache_tag_reg              <= arr_cache_tag;
      p3_cache_single_reg           <= arr_cache_single;
      p3_cache_tag_double_reg       <= arr_cache_tag_double;
      p3_cache_state_double_reg     <= arr_cache_state_double;
      p3_cache_state_corrected_reg  <= arr_cache_state_corrected;
      p3_cache_tag_corrected_reg    <= arr_cache_tag_corrected;
      p3_rrpv_reg                   <= arr_rrpv;
      p3_cache_pending_reg          <= p2_cache_pending;
      p3_dir_match_reg              <= arr_dir_match;
      p3_dir_match_found_reg        <= p2_dir_match_found;
      p3_dir_match_lowest_reg       <= p2_dir_match_lowest;
      p3_dir_match_index_reg        <= p2_dir_match_index;
      p3_dir_state_reg              <= arr_dir_state;
      p3_dir_pointers_reg           <= arr_dir_pointers;
      p3_dir_tag_reg                <= arr_dir_tag;
      p3_dir_single_reg             <= arr_dir_single;
      p3_dir_tag_double_reg         <= arr_dir_tag_double;
      p3_dir_state_double_reg       <= arr_dir_state_double;
      p3_dir_state_corrected_reg    <= arr_dir_state_corrected;
      p3_dir_pointers_corrected_reg <= arr_dir_pointers_corrected;
      p3_dir_tag_corrected_reg      <= arr_dir_tag_corrected;
      p3_dir_recorded_reg           <= p2_dir_recorded;
      p3_dir_held_reg               <= p2_dir_held;
      p3_way_syndromes_reg          <= arr_way_syndromes;
    end
  end

  // P3 DECISION
  // Decision of the request pass, before the maintenance decision takes over.
  wire                           base_replay;
  wire                           base_rerun;
  wire [              HOSTS-1:0] base_targets;
  wire                           base_snoop_data;
  wire                           base_broadcast;
  wire                           base_fill;
  wire                           base_read_data;
  wire                           base_write_data;
  wire                           base_rsp_valid;
  wire                           base_ack;
  wire                           base_record_valid;
  wire [             DWAY_W-1:0] base_record_way;
  wire                           base_pending_valid;
  wire                           base_evict_alloc;
  wire                           base_defer;
  wire                           base_probe_start;
  wire                           base_cache_write;
  wire [CACHE_WAYS*LSTATE_W-1:0] base_cache_state_row;
  wire [  CACHE_WAYS*CTAG_W-1:0] base_cache_tag_row;
  wire [         CACHE_WAYS-1:0] base_cache_key_ways;
  wire [         CACHE_WAYS-1:0] base_cache_keep;
  wire [  CACHE_WAYS*RRPV_W-1:0] base_rrpv_row;
  wire                           base_dir_row_write;
  wire [  DIR_WAYS*DSTATE_W-1:0] base_dir_state_row;
  wire [ DIR_WAYS*POINTER_W-1:0] base_dir_pointers_row;
  wire [    DIR_WAYS*DTAG_W-1:0] base_dir_tag_row;
  wire [           DIR_WAYS-1:0] base_dir_keep;
  wire [           DIR_WAYS-1:0] base_next_write;
  wire [  DIR_WAYS*DSTATE_W-1:0] base_next_state;
  wire [ DIR_WAYS*POINTER_W-1:0] base_next_pointers;
  wire [           DIR_WAYS-1:0] base_next_snoops;
  wire                           base_cmd_valid;
  wire [             CWAY_W-1:0] base_cmd_way;
  wire                           base_ctx_read;
  wire                           base_ctx_victim;
  wire [               LA_W-1:0] base_ctx_victim_la;
  wire                           base_ctx_update;
  wire                           base_ctx_around;
  wire                           base_bypass_ok;
  wire                           base_uses_victim;
  wire                           base_hit_event;
  wire                           base_miss_event;
  wire                           base_evict_event;
  wire [                    3:0] base_ecc_type;
  wire                           base_ecc_directory;
  wire [                    3:0] base_ecc_way;
  wire                           base_way_reserve;
  wire                           uses_victim;
  wire                           base_no_allocate;
  wire                           base_prefetch_drop;
  wire                           base_takeover;
  wire                           base_useful;
  wire                           hit_prefetched;
  wire                           victim_prefetched;
  reg  [             DWAY_W-1:0] rotate_reg;

  assign p3_live = p3_valid_reg & ~p3_killed_reg;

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
      .kind                  (p3_kind_reg),
      .op                    (p3_op_reg),
      .op_request            (p3_op_request_reg),
      .evict                 (p3_evict_reg),
      .host                  (p3_host_reg),
      .la                    (p3_la_reg),
      .op_record_valid       (p3_record_valid_reg),
      .op_record_way         (p3_record_way_reg),
      .merge                 (p3_merge_reg),
      .refetch               (p3_refetch_reg),
      .rewrite               (p3_rewrite_reg),
      .probe                 (p3_probe_reg),
      .live                  (p3_live_reg),
      .host_enable           (host_enable),
      .rotate                (rotate_reg),
      .failed                (p3_failed_reg),
      .failed_overflow       (failed_overflow_reg),
      .takeover              (p3_takeover_reg),
      .prefetch_pending      (p3_pf_pending_reg),
      .takeover_taken        (base_takeover),
      .invalidate_busy       (invalidate_busy),
      .cache_match           (p3_cache_match_reg),
      .cache_valid           (p3_cache_valid_reg),
      .cache_state           (p3_cache_state_reg),
      .cache_tag             (p3_cache_tag_reg),
      .cache_single          (p3_cache_single_reg),
      .cache_tag_double      (p3_cache_tag_double_reg),
      .cache_state_double    (p3_cache_state_double_reg),
      .cache_state_corrected (p3_cache_state_corrected_reg),
      .cache_tag_corrected   (p3_cache_tag_corrected_reg),
      .rrpv                  (p3_rrpv_reg),
      .cache_allowed         (p3_allowed_reg),
      .cache_mask            (p3_mask_reg),
      .class_pass            (p3_class_pass_reg),
      .no_allocate_flag      (p3_no_allocate_reg),
      .dir_match             (p3_dir_match_reg),
      .dir_match_found       (p3_dir_match_found_reg),
      .dir_match_lowest      (p3_dir_match_lowest_reg),
      .dir_match_index       (p3_dir_match_index_reg),
      .dir_state             (p3_dir_state_reg),
      .dir_pointers          (p3_dir_pointers_reg),
      .dir_tag               (p3_dir_tag_reg),
      .dir_single            (p3_dir_single_reg),
      .dir_tag_double        (p3_dir_tag_double_reg),
      .dir_state_double      (p3_dir_state_double_reg),
      .dir_state_corrected   (p3_dir_state_corrected_reg),
      .dir_pointers_corrected(p3_dir_pointers_corrected_reg),
      .dir_tag_corrected     (p3_dir_tag_corrected_reg),
      .dir_recorded          (p3_dir_recorded_reg),
      .dir_held              (p3_dir_held_reg),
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
      .pending_valid         (base_pending_valid),
      .pending_way           (p3_pending_way),
      .no_allocate           (base_no_allocate),
      .evict_alloc           (base_evict_alloc),
      .evict_defer           (p3_evict_defer),
      .evict_way             (p3_evict_way),
      .defer                 (base_defer),
      .probe_start           (base_probe_start),
      .reserve               (base_way_reserve),
      .reserve_way           (p3_reserve_way),
      .evict_targets         (p3_evict_targets),
      .evict_owner           (p3_evict_owner),
      .evict_broadcast       (p3_evict_broadcast),
      .cache_write           (base_cache_write),
      .cache_state_row       (base_cache_state_row),
      .cache_tag_row         (base_cache_tag_row),
      .cache_key_ways        (base_cache_key_ways),
      .cache_keep            (base_cache_keep),
      .rrpv_row              (base_rrpv_row),
      .dir_row_write         (base_dir_row_write),
      .dir_state_row         (base_dir_state_row),
      .dir_pointers_row      (base_dir_pointers_row),
      .dir_tag_row           (base_dir_tag_row),
      .dir_keep              (base_dir_keep),
      .dir_way_la            (p3_dir_way_la),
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
      .useful                (base_useful),
      .hit_prefetched        (hit_prefetched),
      .victim_prefetched     (victim_prefetched)
  );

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
      .mode_op              (maint_op),
      .mode_cache           (maint_cache),
      .mode_host            (maint_host),
      .mode_start_la        (maint_start_la),
      .mode_end_la          (maint_end_la),
      .host_enable          (host_enable),
      .maint                (p3_maint_reg),
      .scan                 (p3_scan_reg),
      .forget               (p3_forget_reg),
      .request              ((p3_kind_reg == KIND_FIRST_PASS) & ~p3_maint_reg & ~p3_evict_reg),
      .requester            (p3_host_reg),
      .la                   (p3_la_reg),
      .cache_match          (p3_cache_match_reg),
      .cache_state          (p3_cache_state_reg),
      .cache_tag            (p3_cache_tag_reg),
      .cache_single         (p3_cache_single_reg),
      .cache_tag_double     (p3_cache_tag_double_reg),
      .cache_state_double   (p3_cache_state_double_reg),
      .rrpv                 (p3_rrpv_reg),
      .cache_pending        (p3_cache_pending_reg),
      .dir_match_found      (p3_dir_match_found_reg),
      .dir_match_lowest     (p3_dir_match_lowest_reg),
      .dir_match_index      (p3_dir_match_index_reg),
      .dir_state            (p3_dir_state_reg),
      .dir_pointers         (p3_dir_pointers_reg),
      .dir_tag              (p3_dir_tag_reg),
      .dir_single           (p3_dir_single_reg),
      .dir_tag_double       (p3_dir_tag_double_reg),
      .dir_state_double     (p3_dir_state_double_reg),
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
      .base_cache_write     (base_cache_write),
      .base_cache_state_row (base_cache_state_row),
      .base_cache_tag_row   (base_cache_tag_row),
      .base_cache_key_ways  (base_cache_key_ways),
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
      .base_reserve         (base_way_reserve),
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
      .cache_key_ways       (p3_cache_key_ways),
      .cache_keep           (p3_cache_keep),
      .rrpv_row             (p3_rrpv_row),
      .dir_row_write        (p3_dir_row_write),
      .dir_state_row        (p3_dir_state_row),
      .dir_pointers_row     (p3_dir_pointers_row),
      .dir_tag_row          (p3_dir_tag_row),
      .dir_keep             (p3_dir_keep),
      .dir_next_ways        (p3_dir_next_ways),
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

  // The victim search starts one way further after each directory eviction.
  always @(posedge clk) begin
    if (rst) begin
      rotate_reg <= {DWAY_W{1'b0}};
    end else if (p3_live && p3_evict_alloc) begin
      rotate_reg <= (rotate_reg == LAST_DIR_WAY) ? {DWAY_W{1'b0}} : rotate_reg + 1'b1;
    end
  end

  // VICTIM TOKEN RELEASE
  assign token_release = p3_valid_reg & (p3_killed_reg | kill_now[2] | ~uses_victim);

  // FLUSH KEEPING THE LINE
  // A flush writes a dirty line to memory and keeps it cached, so a data error it finds
  // is also rewritten into the array.
  assign p3_ctx_flush = p3_maint_reg & maint_cache & (maint_op == `DMSC_MAINT_FLUSH) &
      p3_ctx_victim & ~p3_replay;

  // WHOLE-LINE WRITEBACK BY THE FEED
  // A WriteBack fed into a way found at its first pass takes no later pass, so its whole-line
  // write is flagged here. A host removed before its data arrives leaves the line poisoned in
  // full anyway.
  wire p3_write_back = (p3_op_reg == `DMSC_REQ_WRITE_BACK) & ~p3_maint_reg & ~p3_evict_reg;

  assign p3_full_wb = p3_write_back & (p3_kind_reg == KIND_FIRST_PASS) & p3_write_feed &
      ~p3_replay & ~p3_poison_reg;

  // STAGE OUTPUTS
  assign p2_valid = p2_valid_reg;
  assign p2_la = p2_la_reg;
  assign p2_kind = p2_kind_reg;
  assign p2_evict_claim = p2_evict_claim_reg;

  // PREFETCH PASSES FOR THE KILL
  // Only a prefetch's first pass can be killed. The invalidate pass after a poisoned fill
  // holds its set like any other pass.
  wire p3_prefetch_first = (p3_op_reg == `DMSC_REQ_PREFETCH) & (p3_kind_reg == KIND_FIRST_PASS);
  assign p2_hold = p2_valid_reg & ~p2_pf_killed_reg;
  assign p2_prefetch_pass = p2_hold & p2_prefetch;
  assign p3_hold = p3_valid_reg & ~(p3_killed_reg & p3_prefetch_first);
  assign p3_prefetch_pass = p3_valid_reg & ~p3_killed_reg & p3_prefetch_first;
  assign p3_order_dropped = p3_valid_reg & p3_order_dropped_reg;
  assign p3_valid = p3_valid_reg;
  assign p3_kind = p3_kind_reg;
  assign p3_evict_claim = p3_evict_claim_reg;
  assign p3_tracker = p3_tracker_reg;
  assign p3_la = p3_la_reg;
  assign p3_op_evict = p3_evict_reg;
  assign p3_merge = p3_merge_reg;
  assign p3_rewrite = p3_rewrite_reg;
  assign p3_scan = p3_scan_reg;
  assign p3_poison = p3_poison_reg;
  assign p3_failed = p3_failed_reg;
  assign p3_class = p3_class_reg;
  assign p3_class_pass = p3_class_pass_reg;
  assign p3_no_allocate = base_no_allocate & p3_class_pass_reg;
  assign p3_way_syndromes = p3_way_syndromes_reg;
  assign p3_dir_next_state = base_next_state;
  assign p3_dir_next_pointers = base_next_pointers;

  // PREFETCH EVENTS
  // A maintenance pass runs the request decision underneath its own, so only its own
  // invalidation counts. Its eviction event is the hit way's.
  assign p3_prefetch = (p3_op_reg == `DMSC_REQ_PREFETCH);
  assign p3_pf_drop = base_prefetch_drop;
  assign p3_takeover = base_takeover & ~p3_replay & ~p3_rerun;
  assign p3_fill_hold = p3_valid_reg & ~p3_killed_reg & p3_takeover_reg;
  assign p3_taken_tracker = p3_taken_reg;
  assign p3_pf_useful = base_useful & ~p3_maint_reg;
  assign p3_pf_unused = p3_evict_event & (p3_maint_reg ? hit_prefetched : victim_prefetched);

endmodule
