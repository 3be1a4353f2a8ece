// Tag pipeline P0 to P6: issue, array read, check, decision, write, data access and correction.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tag_pipe #(
    parameter HOSTS          = `DMSC_CFG_HOSTS,
    parameter POINTERS       = `DMSC_CFG_POINTERS,
    parameter CACHE_WAYS     = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS     = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS       = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS       = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS       = `DMSC_CFG_TRACKERS,
    parameter EVICT_TRACKERS = `DMSC_CFG_EVICT_TRACKERS,
    parameter MAINT_TRACKERS = `DMSC_CFG_MAINT_TRACKERS,
    parameter TAG_BANKS      = `DMSC_CFG_TAG_BANKS,
    parameter VICTIM_LINES   = `DMSC_CFG_VICTIM_LINES,
    parameter BWQ_SLOTS      = 8
) (
    input clk,
    input rst,

    input  [HOSTS-1:0] host_enable,
    output             init_done,

    // CONTINUATIONS
    input                                          s_cont_valid,
    output                                         s_cont_ready,
    input  [                 $clog2(TRACKERS)-1:0] s_cont_tracker,
    input                                          s_cont_kind,
    input  [                   `DMSC_REQ_OP_W-1:0] s_cont_op,
    input                                          s_cont_evict,
    input  [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] s_cont_host,
    input  [                       `DMSC_LA_W-1:0] s_cont_la,
    input                                          s_cont_record_valid,
    input  [                 $clog2(DIR_WAYS)-1:0] s_cont_record_way,
    input                                          s_cont_merge,
    input                                          s_cont_refetch,
    input                                          s_cont_probe,
    input  [                            HOSTS-1:0] s_cont_live,

    // MAINTENANCE SHARE
    input                         s_maint_valid,
    output                        s_maint_ready,
    input  [$clog2(TRACKERS)-1:0] s_maint_tracker,
    input  [  `DMSC_REQ_OP_W-1:0] s_maint_op,
    input  [      `DMSC_LA_W-1:0] s_maint_la,

    // NEW REQUESTS
    input                                          s_new_valid,
    output                                         s_new_ready,
    input  [                 $clog2(TRACKERS)-1:0] s_new_tracker,
    input  [                   `DMSC_REQ_OP_W-1:0] s_new_op,
    input  [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] s_new_host,
    input  [                       `DMSC_LA_W-1:0] s_new_la,

    // RESOURCES
    input                            victim_available,
    output                           victim_reserve,
    input  [     EVICT_TRACKERS-1:0] evict_free,
    input  [$clog2(BWQ_SLOTS+1)-1:0] bwq_free,

    // TRACKER COMPARE, STARTED AT P1 AND USED AT P2
    output                        p1_valid,
    output [      `DMSC_LA_W-1:0] p1_la,
    input                         p2_chain_hit,
    input  [$clog2(TRACKERS)-1:0] p2_chain_index,
    input  [      CACHE_WAYS-1:0] p2_cache_pending,
    input  [        DIR_WAYS-1:0] p2_dir_recorded,
    input  [        DIR_WAYS-1:0] p2_dir_held,

    // ORDERING AT P2
    output                        order_valid,
    output [$clog2(TRACKERS)-1:0] order_tracker,
    output                        order_join,
    output [$clog2(TRACKERS)-1:0] order_predecessor,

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

    // EVICTION TRACKER ALLOCATION AT P4
    output                        evict_alloc_valid,
    output [$clog2(TRACKERS)-1:0] evict_alloc_index,
    output [      `DMSC_LA_W-1:0] evict_alloc_la,
    output [           HOSTS-1:0] evict_alloc_targets,
    output                        evict_alloc_defer,
    output [$clog2(DIR_WAYS)-1:0] evict_alloc_way,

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

    // DATA ARRAY COMMAND AT P4, RESULT AT P6
    output                          m_cmd_valid,
    output                          m_cmd_write,
    output [$clog2(CACHE_SETS)-1:0] m_cmd_set,
    output [$clog2(CACHE_WAYS)-1:0] m_cmd_way,
    output [  $clog2(TRACKERS)-1:0] m_cmd_tag,
    input                           s_rd_valid,
    input  [      `DMSC_LINE_W-1:0] s_rd_data,
    input  [  `DMSC_LINE_WORDS-1:0] s_rd_poison,
    input  [  `DMSC_LINE_WORDS-1:0] s_rd_single,
    input  [  `DMSC_LINE_WORDS-1:0] s_rd_double,
    input  [                   7:0] s_rd_syndrome,

    // LINE BUFFER READ AT P5, DATA AT P6
    output                         lb_read_valid,
    output [ $clog2(TRACKERS)-1:0] lb_read_index,
    input  [     `DMSC_LINE_W-1:0] lb_read_data,
    input  [`DMSC_LINE_MASK_W-1:0] lb_read_mask,
    input  [ `DMSC_LINE_WORDS-1:0] lb_read_poison,

    // P6 RESULTS
    output                          p6_done_valid,
    output [  $clog2(TRACKERS)-1:0] p6_done_tracker,
    output                          p6_data_valid,
    output                          p6_refetch,
    output                          p6_bypass,
    output [      `DMSC_LINE_W-1:0] p6_data,
    output [  `DMSC_LINE_WORDS-1:0] p6_poison,
    output                          m_victim_valid,
    output [        `DMSC_LA_W-1:0] m_victim_la,
    output [      `DMSC_LINE_W-1:0] m_victim_data,
    output [ `DMSC_LINE_MASK_W-1:0] m_victim_strb,
    output [  `DMSC_LINE_WORDS-1:0] m_victim_poison,
    output                          m_bwq_valid,
    output [$clog2(CACHE_SETS)-1:0] m_bwq_set,
    output [$clog2(CACHE_WAYS)-1:0] m_bwq_way,
    output [  $clog2(TRACKERS)-1:0] m_bwq_tag,
    output [      `DMSC_LINE_W-1:0] m_bwq_data,
    output [  `DMSC_LINE_WORDS-1:0] m_bwq_poison,

    // EVENTS AND ERRORS
    output        event_hit,
    output        event_miss,
    output        event_evict,
    output        error_valid,
    output [ 3:0] error_type,
    output [41:0] error_la,
    output [ 7:0] error_syndrome,
    output [15:0] error_set,
    output [ 3:0] error_way
);

  // WIDTHS
  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam REQUEST_POOL = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;
  localparam POINTER_W = (POINTERS >= HOSTS) ? HOSTS : POINTERS * (HOST_W + 1);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam DWAY_W = $clog2(DIR_WAYS);
  localparam CTAG_W = `DMSC_LA_W - CSET_W;
  localparam DTAG_W = `DMSC_LA_W - DSET_W;
  localparam LA_W = `DMSC_LA_W;
  localparam OP_W = `DMSC_REQ_OP_W;
  localparam LSTATE_W = `DMSC_LINE_STATE_W;
  localparam DSTATE_W = `DMSC_DIR_STATE_W;
  localparam RRPV_W = `DMSC_RRPV_W;
  localparam LINE_W = `DMSC_LINE_W;
  localparam MASK_W = `DMSC_LINE_MASK_W;
  localparam WORDS = `DMSC_LINE_WORDS;
  localparam BANK_W = $clog2(TAG_BANKS);
  localparam BANK_IW = (TAG_BANKS > 1) ? BANK_W : 1;
  localparam EVICT_W = (EVICT_TRACKERS > 1) ? $clog2(EVICT_TRACKERS) : 1;
  localparam EVICT_COUNT_W = $clog2(EVICT_TRACKERS + 1);
  localparam VICTIM_TOKENS = (VICTIM_LINES < 5) ? VICTIM_LINES : 5;
  localparam TOKEN_W = 3;
  localparam BWQ_W = $clog2(BWQ_SLOTS + 1);
  localparam KIND_FIRST = 1'b0;
  localparam KIND_UPDATE = 1'b1;

  // Error log types
  localparam [3:0] ERROR_DATA_CORRECTED = 4'd3;
  localparam [3:0] ERROR_DATA_CLEAN = 4'd6;
  localparam [3:0] ERROR_DATA_DIRTY = 4'd7;

  localparam [DWAY_W-1:0] LAST_DIR_WAY = DIR_WAYS[DWAY_W-1:0] - 1'b1;

  // Banks are taken from the low set bits, and every set is in bank 0 of a single bank.
  function [BANK_IW-1:0] bank_of;
    input [BANK_IW-1:0] set_low;
    begin
      bank_of = (TAG_BANKS > 1) ? set_low : {BANK_IW{1'b0}};
    end
  endfunction

  // Log fields are zero-extended, and sets and ways always fit them.
  /* verilator lint_off UNUSEDSIGNAL */
  function [15:0] set_field;
    input [CSET_W-1:0] set;
    reg [CSET_W+15:0] wide;
    begin
      wide = {16'd0, set};
      set_field = wide[15:0];
    end
  endfunction

  function [3:0] way_field;
    input [CWAY_W-1:0] way_index;
    reg [CWAY_W+3:0] wide;
    begin
      wide = {4'd0, way_index};
      way_field = wide[3:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE REGISTERS
  // Operation fields travel together from P1 to P6.
  reg                  p1_valid_reg;
  reg                  p1_kind_reg;
  reg  [TRACKER_W-1:0] p1_tracker_reg;
  reg  [     OP_W-1:0] p1_op_reg;
  reg                  p1_evict_reg;
  reg  [   HOST_W-1:0] p1_host_reg;
  reg  [     LA_W-1:0] p1_la_reg;
  reg                  p1_new_reg;
  reg                  p1_record_valid_reg;
  reg  [   DWAY_W-1:0] p1_record_way_reg;
  reg                  p1_merge_reg;
  reg                  p1_refetch_reg;
  reg                  p1_probe_reg;
  reg  [    HOSTS-1:0] p1_live_reg;
  reg                  p1_evict_claim_reg;

  reg                  p2_valid_reg;
  reg                  p2_kind_reg;
  reg  [TRACKER_W-1:0] p2_tracker_reg;
  reg  [     OP_W-1:0] p2_op_reg;
  reg                  p2_evict_reg;
  reg  [   HOST_W-1:0] p2_host_reg;
  reg  [     LA_W-1:0] p2_la_reg;
  reg                  p2_new_reg;
  reg                  p2_record_valid_reg;
  reg  [   DWAY_W-1:0] p2_record_way_reg;
  reg                  p2_merge_reg;
  reg                  p2_refetch_reg;
  reg                  p2_probe_reg;
  reg  [    HOSTS-1:0] p2_live_reg;
  reg                  p2_evict_claim_reg;

  reg                  p3_valid_reg;
  reg                  p3_killed_reg;
  reg                  p3_kind_reg;
  reg  [TRACKER_W-1:0] p3_tracker_reg;
  reg  [     OP_W-1:0] p3_op_reg;
  reg                  p3_evict_reg;
  reg  [   HOST_W-1:0] p3_host_reg;
  reg  [     LA_W-1:0] p3_la_reg;
  reg                  p3_record_valid_reg;
  reg  [   DWAY_W-1:0] p3_record_way_reg;
  reg                  p3_merge_reg;
  reg                  p3_refetch_reg;
  reg                  p3_probe_reg;
  reg  [    HOSTS-1:0] p3_live_reg;
  reg                  p3_evict_claim_reg;

  reg                  p4_valid_reg;
  reg                  p4_evict_claim_reg;
  reg                  p5_valid_reg;
  reg                  p5_update_reg;
  reg                  p6_valid_reg;
  reg                  p6_update_reg;

  wire [   CSET_W-1:0] p1_cache_set = p1_la_reg[CSET_W-1:0];
  wire [   DSET_W-1:0] p1_dir_set = p1_la_reg[DSET_W-1:0];
  wire [   CSET_W-1:0] p2_cache_set = p2_la_reg[CSET_W-1:0];
  wire [   DSET_W-1:0] p2_dir_set = p2_la_reg[DSET_W-1:0];
  wire [   CSET_W-1:0] p3_cache_set = p3_la_reg[CSET_W-1:0];
  wire [   DSET_W-1:0] p3_dir_set = p3_la_reg[DSET_W-1:0];

  // P0 CONFLICT CHECK
  function conflict;
    input [CSET_W-1:0] cache_set;
    input [DSET_W-1:0] dir_set;
    begin
      conflict = (p1_valid_reg & ((p1_cache_set == cache_set) | (p1_dir_set == dir_set))) |
          (p2_valid_reg & ((p2_cache_set == cache_set) | (p2_dir_set == dir_set))) |
          (p3_valid_reg & ((p3_cache_set == cache_set) | (p3_dir_set == dir_set))) |
          (p3_valid_reg & ((bank_of(p3_cache_set[BANK_IW-1:0]) == bank_of(cache_set[BANK_IW-1:0])) |
          (bank_of(p3_dir_set[BANK_IW-1:0]) == bank_of(dir_set[BANK_IW-1:0]))));
    end
  endfunction

  // P0 RESOURCES
  // Every pass holds a victim buffer token from P0 to P3, and every first pass of a request
  // holds an eviction tracker claim from P0 to P4, so nothing after P0 can stall.
  reg     [      TOKEN_W-1:0] victim_tokens_reg;
  wire    [EVICT_COUNT_W-1:0] evict_free_count;
  reg     [EVICT_COUNT_W-1:0] evict_count_sum;
  integer                     evict_bit;

  always @* begin
    evict_count_sum = {EVICT_COUNT_W{1'b0}};
    for (evict_bit = 0; evict_bit < EVICT_TRACKERS; evict_bit = evict_bit + 1) begin
      evict_count_sum = evict_count_sum + {{(EVICT_COUNT_W - 1) {1'b0}}, evict_free[evict_bit]};
    end
  end

  assign evict_free_count = evict_count_sum;

  wire [2:0] evict_claims = {2'b00, p1_valid_reg & p1_evict_claim_reg} +
      {2'b00, p2_valid_reg & p2_evict_claim_reg} + {2'b00, p3_valid_reg & p3_evict_claim_reg} +
      {2'b00, p4_valid_reg & p4_evict_claim_reg};
  wire evict_ok = ({3'b000, evict_free_count} > {{EVICT_COUNT_W{1'b0}}, evict_claims});

  wire [BWQ_W-1:0] update_claims = {{(BWQ_W - 1) {1'b0}}, p1_valid_reg & p1_kind_reg} +
      {{(BWQ_W - 1) {1'b0}}, p2_valid_reg & p2_kind_reg} +
      {{(BWQ_W - 1) {1'b0}}, p3_valid_reg & p3_kind_reg} +
      {{(BWQ_W - 1) {1'b0}}, p4_valid_reg & p5_update_reg} +
      {{(BWQ_W - 1) {1'b0}}, p5_valid_reg & p5_update_reg} +
      {{(BWQ_W - 1) {1'b0}}, p6_valid_reg & p6_update_reg};
  wire bwq_ok = (bwq_free > update_claims);

  wire victim_ok = (victim_tokens_reg != {TOKEN_W{1'b0}});

  // P0 SOURCE SELECT
  // Continuations first, then the maintenance share, then new requests. Maintenance gets
  // every fourth cycle that continuations would otherwise take.
  reg [1:0] maint_starve_reg;
  wire maint_turn = (maint_starve_reg == 2'd3);

  wire cont_resources = victim_ok & ((s_cont_kind == KIND_UPDATE) ? bwq_ok :
      (s_cont_evict | evict_ok));
  wire new_resources = victim_ok & evict_ok;
  wire maint_resources = victim_ok & evict_ok;
  wire cont_go = init_done & s_cont_valid & cont_resources & ~conflict(
      s_cont_la[CSET_W-1:0], s_cont_la[DSET_W-1:0]
  );
  wire maint_go = init_done & s_maint_valid & maint_resources & ~conflict(
      s_maint_la[CSET_W-1:0], s_maint_la[DSET_W-1:0]
  );
  wire new_go = init_done & s_new_valid & new_resources & ~conflict(
      s_new_la[CSET_W-1:0], s_new_la[DSET_W-1:0]
  );
  wire pick_maint = maint_go & (maint_turn | ~cont_go);
  wire pick_cont = cont_go & ~pick_maint;
  wire pick_new = new_go & ~cont_go & ~maint_go;
  wire issue = pick_cont | pick_maint | pick_new;

  assign s_cont_ready  = pick_cont;
  assign s_maint_ready = pick_maint;
  assign s_new_ready   = pick_new;

  always @(posedge clk) begin
    if (rst) begin
      maint_starve_reg <= 2'd0;
    end else if (pick_maint || !s_maint_valid) begin
      maint_starve_reg <= 2'd0;
    end else if (pick_cont && maint_starve_reg != 2'd3) begin
      maint_starve_reg <= maint_starve_reg + 2'd1;
    end
  end

  // P0 TO P1
  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      if (pick_cont) begin
        p1_kind_reg         <= s_cont_kind;
        p1_tracker_reg      <= s_cont_tracker;
        p1_op_reg           <= s_cont_op;
        p1_evict_reg        <= s_cont_evict;
        p1_host_reg         <= s_cont_host;
        p1_la_reg           <= s_cont_la;
        p1_new_reg          <= 1'b0;
        p1_record_valid_reg <= s_cont_record_valid;
        p1_record_way_reg   <= s_cont_record_way;
        p1_merge_reg        <= s_cont_merge;
        p1_refetch_reg      <= s_cont_refetch;
        p1_probe_reg        <= s_cont_probe;
        p1_live_reg         <= s_cont_live;
        p1_evict_claim_reg  <= (s_cont_kind == KIND_FIRST) & ~s_cont_evict;
      end else if (pick_maint) begin
        p1_kind_reg         <= KIND_FIRST;
        p1_tracker_reg      <= s_maint_tracker;
        p1_op_reg           <= s_maint_op;
        p1_evict_reg        <= 1'b0;
        p1_host_reg         <= {HOST_W{1'b0}};
        p1_la_reg           <= s_maint_la;
        p1_new_reg          <= 1'b1;
        p1_record_valid_reg <= 1'b0;
        p1_record_way_reg   <= {DWAY_W{1'b0}};
        p1_merge_reg        <= 1'b0;
        p1_refetch_reg      <= 1'b0;
        p1_probe_reg        <= 1'b0;
        p1_live_reg         <= {HOSTS{1'b0}};
        p1_evict_claim_reg  <= 1'b1;
      end else begin
        p1_kind_reg         <= KIND_FIRST;
        p1_tracker_reg      <= s_new_tracker;
        p1_op_reg           <= s_new_op;
        p1_evict_reg        <= 1'b0;
        p1_host_reg         <= s_new_host;
        p1_la_reg           <= s_new_la;
        p1_new_reg          <= 1'b1;
        p1_record_valid_reg <= 1'b0;
        p1_record_way_reg   <= {DWAY_W{1'b0}};
        p1_merge_reg        <= 1'b0;
        p1_refetch_reg      <= 1'b0;
        p1_probe_reg        <= 1'b0;
        p1_live_reg         <= {HOSTS{1'b0}};
        p1_evict_claim_reg  <= 1'b1;
      end
    end
  end

  // P1 READ
  assign p1_valid = p1_valid_reg;
  assign p1_la    = p1_la_reg;

  wire                           arrays_write_cache;
  wire                           arrays_write_dir;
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
  wire [                    7:0] arr_syndrome;

  reg                            p4_write_cache_reg;
  reg                            p4_write_dir_reg;
  reg  [             CSET_W-1:0] p4_cache_set_reg;
  reg  [             DSET_W-1:0] p4_dir_set_reg;
  reg  [         CACHE_WAYS-1:0] p4_cache_keep_reg;
  reg  [CACHE_WAYS*LSTATE_W-1:0] p4_cache_state_reg;
  reg  [  CACHE_WAYS*CTAG_W-1:0] p4_cache_tag_reg;
  reg  [  CACHE_WAYS*RRPV_W-1:0] p4_rrpv_reg;
  reg  [           DIR_WAYS-1:0] p4_dir_keep_reg;
  reg  [  DIR_WAYS*DSTATE_W-1:0] p4_dir_state_reg;
  reg  [ DIR_WAYS*POINTER_W-1:0] p4_dir_pointers_reg;
  reg  [    DIR_WAYS*DTAG_W-1:0] p4_dir_tag_reg;

  assign arrays_write_cache = p4_valid_reg & p4_write_cache_reg;
  assign arrays_write_dir   = p4_valid_reg & p4_write_dir_reg;

  dmsc_tag_arrays #(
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
      .init_done             (init_done),
      .read_valid            (p1_valid_reg),
      .read_cache_set        (p1_cache_set),
      .read_dir_set          (p1_dir_set),
      .compare_cache_tag     (p2_la_reg[LA_W-1:CSET_W]),
      .compare_dir_tag       (p2_la_reg[LA_W-1:DSET_W]),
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
      .first_syndrome        (arr_syndrome),
      .write_cache           (arrays_write_cache),
      .write_dir             (arrays_write_dir),
      .write_cache_set       (p4_cache_set_reg),
      .write_dir_set         (p4_dir_set_reg),
      .write_cache_keep      (p4_cache_keep_reg),
      .write_cache_state     (p4_cache_state_reg),
      .write_cache_tag       (p4_cache_tag_reg),
      .write_rrpv            (p4_rrpv_reg),
      .write_dir_keep        (p4_dir_keep_reg),
      .write_dir_state       (p4_dir_state_reg),
      .write_dir_pointers    (p4_dir_pointers_reg),
      .write_dir_tag         (p4_dir_tag_reg)
  );

  // P1 TO P2
  always @(posedge clk) begin
    if (rst) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_kind_reg         <= p1_kind_reg;
      p2_tracker_reg      <= p1_tracker_reg;
      p2_op_reg           <= p1_op_reg;
      p2_evict_reg        <= p1_evict_reg;
      p2_host_reg         <= p1_host_reg;
      p2_la_reg           <= p1_la_reg;
      p2_new_reg          <= p1_new_reg;
      p2_record_valid_reg <= p1_record_valid_reg;
      p2_record_way_reg   <= p1_record_way_reg;
      p2_merge_reg        <= p1_merge_reg;
      p2_refetch_reg      <= p1_refetch_reg;
      p2_probe_reg        <= p1_probe_reg;
      p2_live_reg         <= p1_live_reg;
      p2_evict_claim_reg  <= p1_evict_claim_reg;
    end
  end

  // P2 ORDERING
  // A new request that finds another tracker ordered on its line joins that chain's tail and
  // goes on as a killed operation, which only returns its tokens at P3.
  wire p2_join = p2_valid_reg & p2_new_reg & p2_chain_hit;

  assign order_valid       = p2_valid_reg & p2_new_reg;
  assign order_tracker     = p2_tracker_reg;
  assign order_join        = p2_chain_hit;
  assign order_predecessor = p2_chain_index;

  // P2 TO P3
  reg [         CACHE_WAYS-1:0] p3_cache_match_reg;
  reg [         CACHE_WAYS-1:0] p3_cache_valid_reg;
  reg [CACHE_WAYS*LSTATE_W-1:0] p3_cache_state_reg;
  reg [  CACHE_WAYS*CTAG_W-1:0] p3_cache_tag_reg;
  reg [         CACHE_WAYS-1:0] p3_cache_single_reg;
  reg [         CACHE_WAYS-1:0] p3_cache_tag_double_reg;
  reg [         CACHE_WAYS-1:0] p3_cache_state_double_reg;
  reg [CACHE_WAYS*LSTATE_W-1:0] p3_cache_state_corrected_reg;
  reg [  CACHE_WAYS*CTAG_W-1:0] p3_cache_tag_corrected_reg;
  reg [  CACHE_WAYS*RRPV_W-1:0] p3_rrpv_reg;
  reg [         CACHE_WAYS-1:0] p3_cache_pending_reg;
  reg [           DIR_WAYS-1:0] p3_dir_match_reg;
  reg [  DIR_WAYS*DSTATE_W-1:0] p3_dir_state_reg;
  reg [ DIR_WAYS*POINTER_W-1:0] p3_dir_pointers_reg;
  reg [    DIR_WAYS*DTAG_W-1:0] p3_dir_tag_reg;
  reg [           DIR_WAYS-1:0] p3_dir_single_reg;
  reg [           DIR_WAYS-1:0] p3_dir_tag_double_reg;
  reg [           DIR_WAYS-1:0] p3_dir_state_double_reg;
  reg [  DIR_WAYS*DSTATE_W-1:0] p3_dir_state_corrected_reg;
  reg [ DIR_WAYS*POINTER_W-1:0] p3_dir_pointers_corrected_reg;
  reg [    DIR_WAYS*DTAG_W-1:0] p3_dir_tag_corrected_reg;
  reg [           DIR_WAYS-1:0] p3_dir_recorded_reg;
  reg [           DIR_WAYS-1:0] p3_dir_held_reg;
  reg [                    7:0] p3_syndrome_reg;

  always @(posedge clk) begin
    if (rst) begin
      p3_valid_reg <= 1'b0;
    end else begin
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      p3_killed_reg                 <= p2_join;
      p3_kind_reg                   <= p2_kind_reg;
      p3_tracker_reg                <= p2_tracker_reg;
      p3_op_reg                     <= p2_op_reg;
      p3_evict_reg                  <= p2_evict_reg;
      p3_host_reg                   <= p2_host_reg;
      p3_la_reg                     <= p2_la_reg;
      p3_record_valid_reg           <= p2_record_valid_reg;
      p3_record_way_reg             <= p2_record_way_reg;
      p3_merge_reg                  <= p2_merge_reg;
      p3_refetch_reg                <= p2_refetch_reg;
      p3_probe_reg                  <= p2_probe_reg;
      p3_live_reg                   <= p2_live_reg;
      p3_evict_claim_reg            <= p2_evict_claim_reg;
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
      p3_syndrome_reg               <= arr_syndrome;
    end
  end

  // P3 DECISION
  wire                           p3_live = p3_valid_reg & ~p3_killed_reg;
  reg  [             DWAY_W-1:0] rotate_reg;
  wire                           replay;
  wire                           rerun;
  wire [              HOSTS-1:0] targets;
  wire                           snoop_data;
  wire                           broadcast;
  wire                           fill;
  wire                           read_data;
  wire [      `DMSC_STATE_W-1:0] grant;
  wire                           rsp_valid;
  wire [    `DMSC_RSPO_OP_W-1:0] rsp_op;
  wire                           rsp_after;
  wire                           write_data;
  wire                           write_feed;
  wire                           write_merge;
  wire                           ack;
  wire                           record_valid;
  wire [             DWAY_W-1:0] record_way;
  wire                           pending_valid;
  wire [             CWAY_W-1:0] pending_way;
  wire                           evict_alloc;
  wire                           evict_defer;
  wire [             DWAY_W-1:0] evict_way;
  wire                           defer;
  wire                           probe_start;
  wire                           way_reserve;
  wire [             DWAY_W-1:0] reserve_way;
  wire [               LA_W-1:0] evict_la;
  wire [              HOSTS-1:0] evict_targets;
  wire                           evict_broadcast;
  wire                           cache_write;
  wire [CACHE_WAYS*LSTATE_W-1:0] cache_state_row;
  wire [  CACHE_WAYS*CTAG_W-1:0] cache_tag_row;
  wire [         CACHE_WAYS-1:0] cache_keep;
  wire [  CACHE_WAYS*RRPV_W-1:0] rrpv_row;
  wire                           dir_row_write;
  wire [  DIR_WAYS*DSTATE_W-1:0] dir_state_row;
  wire [ DIR_WAYS*POINTER_W-1:0] dir_pointers_row;
  wire [    DIR_WAYS*DTAG_W-1:0] dir_tag_row;
  wire [           DIR_WAYS-1:0] dir_keep;
  wire                           cmd_valid;
  wire [             CWAY_W-1:0] cmd_way;
  wire                           ctx_read;
  wire                           ctx_victim;
  wire [               LA_W-1:0] ctx_victim_la;
  wire                           ctx_update;
  wire                           ctx_around;
  wire                           ctx_dirty;
  wire                           bypass_ok;
  wire                           uses_victim;
  wire                           hit_event;
  wire                           miss_event;
  wire                           evict_event;
  wire [                    3:0] ecc_type;
  wire [                    3:0] ecc_way;

  dmsc_tag_decide #(
      .HOSTS     (HOSTS),
      .POINTERS  (POINTERS),
      .CACHE_WAYS(CACHE_WAYS),
      .CACHE_SETS(CACHE_SETS),
      .DIR_WAYS  (DIR_WAYS),
      .DIR_SETS  (DIR_SETS)
  ) u_decide (
      .kind                  (p3_kind_reg),
      .op                    (p3_op_reg),
      .evict                 (p3_evict_reg),
      .host                  (p3_host_reg),
      .la                    (p3_la_reg),
      .op_record_valid       (p3_record_valid_reg),
      .op_record_way         (p3_record_way_reg),
      .merge                 (p3_merge_reg),
      .refetch               (p3_refetch_reg),
      .probe                 (p3_probe_reg),
      .live                  (p3_live_reg),
      .host_enable           (host_enable),
      .rotate                (rotate_reg),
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
      .cache_pending         (p3_cache_pending_reg),
      .dir_match             (p3_dir_match_reg),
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
      .replay                (replay),
      .rerun                 (rerun),
      .targets               (targets),
      .snoop_data            (snoop_data),
      .broadcast             (broadcast),
      .fill                  (fill),
      .read_data             (read_data),
      .grant                 (grant),
      .rsp_valid             (rsp_valid),
      .rsp_op                (rsp_op),
      .rsp_after             (rsp_after),
      .write_data            (write_data),
      .write_feed            (write_feed),
      .write_merge           (write_merge),
      .ack                   (ack),
      .record_valid          (record_valid),
      .record_way            (record_way),
      .pending_valid         (pending_valid),
      .pending_way           (pending_way),
      .evict_alloc           (evict_alloc),
      .evict_defer           (evict_defer),
      .evict_way             (evict_way),
      .defer                 (defer),
      .probe_start           (probe_start),
      .reserve               (way_reserve),
      .reserve_way           (reserve_way),
      .evict_la              (evict_la),
      .evict_targets         (evict_targets),
      .evict_broadcast       (evict_broadcast),
      .cache_write           (cache_write),
      .cache_state_row       (cache_state_row),
      .cache_tag_row         (cache_tag_row),
      .cache_keep            (cache_keep),
      .rrpv_row              (rrpv_row),
      .dir_row_write         (dir_row_write),
      .dir_state_row         (dir_state_row),
      .dir_pointers_row      (dir_pointers_row),
      .dir_tag_row           (dir_tag_row),
      .dir_keep              (dir_keep),
      .cmd_valid             (cmd_valid),
      .cmd_way               (cmd_way),
      .ctx_read              (ctx_read),
      .ctx_victim            (ctx_victim),
      .ctx_victim_la         (ctx_victim_la),
      .ctx_update            (ctx_update),
      .ctx_around            (ctx_around),
      .ctx_dirty             (ctx_dirty),
      .bypass_ok             (bypass_ok),
      .uses_victim           (uses_victim),
      .hit_event             (hit_event),
      .miss_event            (miss_event),
      .evict_event           (evict_event),
      .ecc_type              (ecc_type),
      .ecc_way               (ecc_way)
  );

  // The victim search starts one way further after each directory eviction.
  always @(posedge clk) begin
    if (rst) begin
      rotate_reg <= {DWAY_W{1'b0}};
    end else if (p3_live && evict_alloc) begin
      rotate_reg <= (rotate_reg == LAST_DIR_WAY) ? {DWAY_W{1'b0}} : rotate_reg + 1'b1;
    end
  end

  // TOKEN ACCOUNTING
  wire token_release = p3_valid_reg & (p3_killed_reg | ~uses_victim);
  wire [TOKEN_W-1:0] token_held = victim_tokens_reg +
      {{(TOKEN_W - 1) {1'b0}}, p1_valid_reg} + {{(TOKEN_W - 1) {1'b0}}, p2_valid_reg} +
      {{(TOKEN_W - 1) {1'b0}}, p3_valid_reg};
  wire reserve = victim_available & (token_held < VICTIM_TOKENS[TOKEN_W-1:0]);

  assign victim_reserve = reserve;

  always @(posedge clk) begin
    if (rst) begin
      victim_tokens_reg <= {TOKEN_W{1'b0}};
    end else begin
      victim_tokens_reg <= victim_tokens_reg + {{(TOKEN_W - 1) {1'b0}}, reserve} +
          {{(TOKEN_W - 1) {1'b0}}, token_release} - {{(TOKEN_W - 1) {1'b0}}, issue};
    end
  end

  // P3 TO P4
  reg                       p4_kind_reg;
  reg [      TRACKER_W-1:0] p4_tracker_reg;
  reg [           LA_W-1:0] p4_la_reg;
  reg                       p4_replay_reg;
  reg                       p4_rerun_reg;
  reg [          HOSTS-1:0] p4_targets_reg;
  reg                       p4_snoop_data_reg;
  reg                       p4_broadcast_reg;
  reg                       p4_fill_reg;
  reg                       p4_read_data_reg;
  reg [  `DMSC_STATE_W-1:0] p4_grant_reg;
  reg                       p4_rsp_valid_reg;
  reg [`DMSC_RSPO_OP_W-1:0] p4_rsp_op_reg;
  reg                       p4_rsp_after_reg;
  reg                       p4_write_data_reg;
  reg                       p4_write_feed_reg;
  reg                       p4_write_merge_reg;
  reg                       p4_ack_reg;
  reg                       p4_record_valid_reg;
  reg [         DWAY_W-1:0] p4_record_way_reg;
  reg                       p4_pending_valid_reg;
  reg [         CWAY_W-1:0] p4_pending_way_reg;
  reg                       p4_evict_alloc_reg;
  reg                       p4_evict_defer_reg;
  reg [         DWAY_W-1:0] p4_evict_way_reg;
  reg                       p4_defer_reg;
  reg                       p4_probe_reg;
  reg                       p4_reserve_reg;
  reg [         DWAY_W-1:0] p4_reserve_way_reg;
  reg                       p4_op_evict_reg;
  reg [           LA_W-1:0] p4_evict_la_reg;
  reg [          HOSTS-1:0] p4_evict_targets_reg;
  reg                       p4_evict_broadcast_reg;
  reg                       p4_cmd_valid_reg;
  reg [         CWAY_W-1:0] p4_cmd_way_reg;
  reg                       p4_ctx_read_reg;
  reg                       p4_ctx_victim_reg;
  reg [           LA_W-1:0] p4_ctx_victim_la_reg;
  reg                       p4_ctx_update_reg;
  reg                       p4_ctx_around_reg;
  reg                       p4_ctx_merge_reg;
  reg                       p4_ctx_dirty_reg;
  reg                       p4_bypass_ok_reg;
  reg                       p4_hit_event_reg;
  reg                       p4_miss_event_reg;
  reg                       p4_evict_event_reg;
  reg [                3:0] p4_ecc_type_reg;
  reg [                3:0] p4_ecc_way_reg;
  reg [                7:0] p4_syndrome_reg;

  always @(posedge clk) begin
    if (rst) begin
      p4_valid_reg <= 1'b0;
    end else begin
      p4_valid_reg <= p3_live;
    end
  end

  always @(posedge clk) begin
    if (p3_live) begin
      p4_kind_reg            <= p3_kind_reg;
      p4_tracker_reg         <= p3_tracker_reg;
      p4_la_reg              <= p3_la_reg;
      p4_replay_reg          <= replay;
      p4_rerun_reg           <= rerun;
      p4_targets_reg         <= targets;
      p4_snoop_data_reg      <= snoop_data;
      p4_broadcast_reg       <= broadcast;
      p4_fill_reg            <= fill;
      p4_read_data_reg       <= read_data;
      p4_grant_reg           <= grant;
      p4_rsp_valid_reg       <= rsp_valid;
      p4_rsp_op_reg          <= rsp_op;
      p4_rsp_after_reg       <= rsp_after;
      p4_write_data_reg      <= write_data;
      p4_write_feed_reg      <= write_feed;
      p4_write_merge_reg     <= write_merge;
      p4_ack_reg             <= ack;
      p4_record_valid_reg    <= record_valid;
      p4_record_way_reg      <= record_way;
      p4_pending_valid_reg   <= pending_valid;
      p4_pending_way_reg     <= pending_way;
      p4_evict_alloc_reg     <= evict_alloc;
      p4_evict_defer_reg     <= evict_defer;
      p4_evict_way_reg       <= evict_way;
      p4_defer_reg           <= defer;
      p4_probe_reg           <= probe_start;
      p4_reserve_reg         <= way_reserve;
      p4_reserve_way_reg     <= reserve_way;
      p4_op_evict_reg        <= p3_evict_reg;
      p4_evict_la_reg        <= evict_la;
      p4_evict_targets_reg   <= evict_targets;
      p4_evict_broadcast_reg <= evict_broadcast;
      p4_cmd_valid_reg       <= cmd_valid;
      p4_cmd_way_reg         <= cmd_way;
      p4_ctx_read_reg        <= ctx_read;
      p4_ctx_victim_reg      <= ctx_victim;
      p4_ctx_victim_la_reg   <= ctx_victim_la;
      p4_ctx_update_reg      <= ctx_update;
      p4_ctx_around_reg      <= ctx_around;
      p4_ctx_merge_reg       <= p3_merge_reg;
      p4_ctx_dirty_reg       <= ctx_dirty;
      p4_bypass_ok_reg       <= bypass_ok;
      p4_hit_event_reg       <= hit_event;
      p4_miss_event_reg      <= miss_event;
      p4_evict_event_reg     <= evict_event;
      p4_ecc_type_reg        <= ecc_type;
      p4_ecc_way_reg         <= ecc_way;
      p4_syndrome_reg        <= p3_syndrome_reg;
      p4_write_cache_reg     <= cache_write;
      p4_write_dir_reg       <= dir_row_write;
      p4_cache_set_reg       <= p3_cache_set;
      p4_dir_set_reg         <= p3_dir_set;
      p4_cache_keep_reg      <= cache_keep;
      p4_cache_state_reg     <= cache_state_row;
      p4_cache_tag_reg       <= cache_tag_row;
      p4_rrpv_reg            <= rrpv_row;
      p4_dir_keep_reg        <= dir_keep;
      p4_dir_state_reg       <= dir_state_row;
      p4_dir_pointers_reg    <= dir_pointers_row;
      p4_dir_tag_reg         <= dir_tag_row;
    end
  end

  always @(posedge clk) begin
    if (p3_valid_reg) begin
      p4_evict_claim_reg <= p3_evict_claim_reg;
    end
  end

  // P4 OUTPUTS
  wire [EVICT_W-1:0] evict_free_index;
  wire evict_free_found;

  dmsc_priority_encode #(
      .N(EVICT_TRACKERS)
  ) u_evict_encode (
      .request(evict_free),
      .index  (evict_free_index),
      .found  (evict_free_found)
  );

  wire [TRACKER_W-1:0] evict_index = REQUEST_POOL[TRACKER_W-1:0] +
      {{(TRACKER_W - EVICT_W) {1'b0}}, evict_free_index};
  wire evict_now = p4_valid_reg & p4_evict_alloc_reg & ~p4_replay_reg;
  wire own_job = p4_valid_reg & (p4_targets_reg != {HOSTS{1'b0}});
  wire evict_job = evict_now & (p4_evict_targets_reg != {HOSTS{1'b0}});

  assign dec_valid = p4_valid_reg;
  assign dec_tracker = p4_tracker_reg;
  assign dec_kind = p4_kind_reg;
  assign dec_replay = p4_replay_reg;
  assign dec_rerun = p4_rerun_reg;
  assign dec_defer = p4_defer_reg & ~p4_replay_reg;
  assign dec_probe = p4_probe_reg & ~p4_replay_reg;
  assign dec_reserve = p4_reserve_reg & ~p4_replay_reg;
  assign dec_reserve_way = p4_reserve_way_reg;
  assign dec_snoop_targets = p4_targets_reg;
  assign dec_fill = p4_fill_reg;
  assign dec_read_data = p4_read_data_reg;
  assign dec_grant = p4_grant_reg;
  assign dec_rsp_valid = p4_rsp_valid_reg;
  assign dec_rsp_op = p4_rsp_op_reg;
  assign dec_rsp_after = p4_rsp_after_reg;
  assign dec_write_data = p4_write_data_reg;
  assign dec_write_feed = p4_write_feed_reg;
  assign dec_write_merge = p4_write_merge_reg;
  assign dec_ack = p4_ack_reg;
  assign dec_record_valid = p4_record_valid_reg;
  assign dec_record_way = p4_record_way_reg;
  assign dec_pending_valid = p4_pending_valid_reg;
  assign dec_pending_way = p4_pending_way_reg;

  assign evict_alloc_valid = evict_now & evict_free_found;
  assign evict_alloc_index = evict_index;
  assign evict_alloc_la = p4_evict_la_reg;
  assign evict_alloc_targets = p4_evict_targets_reg;
  assign evict_alloc_defer = p4_evict_defer_reg;
  assign evict_alloc_way = p4_evict_way_reg;

  assign m_job_valid = own_job | evict_job;
  assign m_job_tracker = own_job ? p4_tracker_reg : evict_index;
  assign m_job_op = own_job ? (p4_snoop_data_reg ? `DMSC_SNP_DATA : `DMSC_SNP_INV) : `DMSC_SNP_INV;
  assign m_job_la = own_job ? p4_la_reg : p4_evict_la_reg;
  assign m_job_targets = own_job ? p4_targets_reg : p4_evict_targets_reg;
  assign m_job_broadcast = own_job ? p4_broadcast_reg : p4_evict_broadcast_reg;
  assign m_job_back_invalidate = ~own_job | p4_op_evict_reg;

  assign m_miss_valid = p4_valid_reg & p4_fill_reg;
  assign m_miss_tracker = p4_tracker_reg;
  assign m_miss_la = p4_la_reg;

  assign m_cmd_valid = p4_valid_reg & p4_cmd_valid_reg;
  assign m_cmd_write = 1'b0;
  assign m_cmd_set = p4_cache_set_reg;
  assign m_cmd_way = p4_cmd_way_reg;
  assign m_cmd_tag = p4_tracker_reg;

  // P4 TO P5 TO P6
  reg [TRACKER_W-1:0] p5_tracker_reg;
  reg [     LA_W-1:0] p5_la_reg;
  reg [   CWAY_W-1:0] p5_way_reg;
  reg                 p5_read_reg;
  reg                 p5_victim_reg;
  reg [     LA_W-1:0] p5_victim_la_reg;
  reg                 p5_around_reg;
  reg                 p5_merge_reg;
  reg                 p5_dirty_reg;
  reg                 p5_bypass_ok_reg;
  reg [TRACKER_W-1:0] p6_tracker_reg;
  reg [     LA_W-1:0] p6_la_reg;
  reg [   CWAY_W-1:0] p6_way_reg;
  reg                 p6_read_reg;
  reg                 p6_victim_reg;
  reg [     LA_W-1:0] p6_victim_la_reg;
  reg                 p6_around_reg;
  reg                 p6_merge_reg;
  reg                 p6_dirty_reg;
  reg                 p6_bypass_ok_reg;

  always @(posedge clk) begin
    if (rst) begin
      p5_valid_reg  <= 1'b0;
      p5_update_reg <= 1'b0;
      p6_valid_reg  <= 1'b0;
      p6_update_reg <= 1'b0;
    end else begin
      p5_valid_reg  <= p4_valid_reg;
      p5_update_reg <= p4_valid_reg & p4_ctx_update_reg;
      p6_valid_reg  <= p5_valid_reg;
      p6_update_reg <= p5_valid_reg & p5_update_reg;
    end
  end

  always @(posedge clk) begin
    if (p4_valid_reg) begin
      p5_tracker_reg   <= p4_tracker_reg;
      p5_la_reg        <= p4_la_reg;
      p5_way_reg       <= p4_cmd_way_reg;
      p5_read_reg      <= p4_ctx_read_reg;
      p5_victim_reg    <= p4_ctx_victim_reg;
      p5_victim_la_reg <= p4_ctx_victim_la_reg;
      p5_around_reg    <= p4_ctx_around_reg;
      p5_merge_reg     <= p4_ctx_merge_reg;
      p5_dirty_reg     <= p4_ctx_dirty_reg;
      p5_bypass_ok_reg <= p4_bypass_ok_reg;
    end
    if (p5_valid_reg) begin
      p6_tracker_reg   <= p5_tracker_reg;
      p6_la_reg        <= p5_la_reg;
      p6_way_reg       <= p5_way_reg;
      p6_read_reg      <= p5_read_reg;
      p6_victim_reg    <= p5_victim_reg;
      p6_victim_la_reg <= p5_victim_la_reg;
      p6_around_reg    <= p5_around_reg;
      p6_merge_reg     <= p5_merge_reg;
      p6_dirty_reg     <= p5_dirty_reg;
      p6_bypass_ok_reg <= p5_bypass_ok_reg;
    end
  end

  // P5 LINE BUFFER READ
  assign lb_read_valid = p5_valid_reg & (p5_update_reg | p5_around_reg);
  assign lb_read_index = p5_tracker_reg;

  // P6 MERGE
  // A word's poison is replaced only when the write covers all eight bytes of it.
  wire [WORDS-1:0] array_poison = s_rd_poison | s_rd_double;
  wire [MASK_W-1:0] merge_mask = p6_merge_reg ? lb_read_mask : {MASK_W{1'b1}};
  reg [LINE_W-1:0] merged_data;
  reg [WORDS-1:0] merged_poison;
  integer byte_index;
  integer word_index;

  always @* begin
    for (byte_index = 0; byte_index < MASK_W; byte_index = byte_index + 1) begin
      merged_data[byte_index*8+:8] = merge_mask[byte_index] ? lb_read_data[byte_index*8+:8] :
          s_rd_data[byte_index*8+:8];
    end
    for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
      if (&merge_mask[word_index*8+:8]) begin
        merged_poison[word_index] = lb_read_poison[word_index];
      end else begin
        merged_poison[word_index] = array_poison[word_index] |
            ((|merge_mask[word_index*8+:8]) & lb_read_poison[word_index]);
      end
    end
  end

  // P6 RESULTS
  // A read that finds a double-bit error on a clean line drops the data, and its tracker
  // takes a refetch pass that invalidates the way and reads the line from memory.
  wire refetch_now = p6_valid_reg & p6_read_reg & s_rd_valid & (|s_rd_double) & ~p6_dirty_reg;

  assign p6_done_valid = p6_valid_reg;
  assign p6_done_tracker = p6_tracker_reg;
  assign p6_data_valid = p6_valid_reg & p6_read_reg & ~refetch_now;
  assign p6_refetch = refetch_now;
  assign p6_bypass = p6_bypass_ok_reg & ~refetch_now;
  assign p6_data = s_rd_data;
  assign p6_poison = array_poison;

  assign m_victim_valid = p6_valid_reg & (p6_victim_reg | p6_around_reg);
  assign m_victim_la = p6_around_reg ? p6_la_reg : p6_victim_la_reg;
  assign m_victim_data = p6_around_reg ? lb_read_data : s_rd_data;
  assign m_victim_strb = p6_around_reg ? lb_read_mask : {MASK_W{1'b1}};
  assign m_victim_poison = p6_around_reg ? lb_read_poison : array_poison;

  assign m_bwq_valid = p6_valid_reg & p6_update_reg;
  assign m_bwq_set = p6_la_reg[CSET_W-1:0];
  assign m_bwq_way = p6_way_reg;
  assign m_bwq_tag = p6_tracker_reg;
  assign m_bwq_data = merged_data;
  assign m_bwq_poison = merged_poison;

  // EVENTS
  assign event_hit = p4_valid_reg & p4_hit_event_reg;
  assign event_miss = p4_valid_reg & p4_miss_event_reg;
  assign event_evict = p4_valid_reg & p4_evict_event_reg;

  // ERRORS
  // P6 data errors are reported ahead of P4 tag errors, which are rarer.
  wire data_read_used = p6_valid_reg & s_rd_valid &
      (p6_read_reg | p6_victim_reg | (p6_update_reg & p6_merge_reg));
  wire data_double = data_read_used & (|s_rd_double);
  wire data_single = data_read_used & (|s_rd_single);
  wire tag_error = p4_valid_reg & (p4_ecc_type_reg != 4'd0);
  wire [LA_W-1:0] data_la = p6_victim_reg ? p6_victim_la_reg : p6_la_reg;

  assign error_valid = data_double | data_single | tag_error;
  assign error_type = data_double ? ((p6_dirty_reg | p6_victim_reg | p6_update_reg) ?
                                     ERROR_DATA_DIRTY : ERROR_DATA_CLEAN) :
      data_single ? ERROR_DATA_CORRECTED : p4_ecc_type_reg;
  assign error_la = (data_double | data_single) ? data_la : p4_la_reg;
  assign error_syndrome = (data_double | data_single) ? s_rd_syndrome : p4_syndrome_reg;
  assign error_set = (data_double | data_single) ? set_field(
      p6_la_reg[CSET_W-1:0]
  ) : set_field(
      p4_cache_set_reg
  );
  assign error_way = (data_double | data_single) ? way_field(p6_way_reg) : p4_ecc_way_reg;

endmodule
