// Tag pipeline P4 to P7: eviction and snoop starts, data array access, the P7 merge and error reports.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tag_data #(
    parameter HOSTS          = `DMSC_CFG_HOSTS,
    parameter SLICES         = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS     = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS     = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS       = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS       = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS       = `DMSC_CFG_TRACKERS,
    parameter EVICT_TRACKERS = `DMSC_CFG_EVICT_TRACKERS,
    parameter MAINT_TRACKERS = `DMSC_CFG_MAINT_TRACKERS
) (
    input clk,
    input rst,

    input [EVICT_TRACKERS-1:0] evict_free,

    // P4 OPERATION
    input                          p4_valid,
    input [  $clog2(TRACKERS)-1:0] p4_tracker,
    input [        `DMSC_LA_W-1:0] p4_la,
    input [$clog2(CACHE_SETS)-1:0] p4_cache_set,
    input [  $clog2(DIR_SETS)-1:0] p4_dir_set,
    input                          p4_replay,
    input [             HOSTS-1:0] p4_targets,
    input                          p4_snoop_data,
    input                          p4_broadcast,
    input                          p4_fill,
    input                          p4_takeover,
    input                          p4_evict_alloc,
    input                          p4_evict_defer,
    input [  $clog2(DIR_WAYS)-1:0] p4_evict_way,
    input                          p4_op_evict,
    input [        `DMSC_LA_W-1:0] p4_evict_la,
    input [             HOSTS-1:0] p4_evict_targets,
    input                          p4_evict_owner,
    input                          p4_evict_broadcast,
    input                          p4_cmd_valid,
    input [$clog2(CACHE_WAYS)-1:0] p4_cmd_way,
    input                          p4_ctx_read,
    input                          p4_ctx_victim,
    input [        `DMSC_LA_W-1:0] p4_ctx_victim_la,
    input                          p4_ctx_update,
    input                          p4_ctx_around,
    input                          p4_ctx_merge,
    input                          p4_ctx_rewrite,
    input                          p4_ctx_flush,
    input                          p4_ctx_dirty,
    input                          p4_bypass_ok,
    input                          p4_hit_event,
    input                          p4_miss_event,
    input                          p4_evict_event,
    input [                   3:0] p4_ecc_type,
    input                          p4_ecc_directory,
    input [                   3:0] p4_ecc_way,
    input [                   7:0] p4_syndrome,
    input                          p4_scan,
    input                          p4_poison,
    input                          p4_failed,
    input                          p4_full_wb,

    // P5 TO P7 STATE
    output p5_valid,
    output p5_update,
    output p6_valid,
    output p6_update,
    output p7_valid,
    output p7_update,

    // EVICTION TRACKER ALLOCATION AT P4
    output                        evict_alloc_valid,
    output [$clog2(TRACKERS)-1:0] evict_alloc_index,
    output [      `DMSC_LA_W-1:0] evict_alloc_la,
    output [           HOSTS-1:0] evict_alloc_targets,
    output                        evict_alloc_owner,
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

    // WHOLE-LINE HOST WRITE, A CYCLE AFTER P7
    output                  m_whole_valid,
    output [`DMSC_LA_W-1:0] m_whole_la,

    // EVENTS AND ERRORS
    output        event_hit,
    output        event_miss,
    output        event_evict,
    output        data_error_valid,
    output [ 3:0] data_error_type,
    output [41:0] data_error_la,
    output [ 7:0] data_error_syndrome,
    output [15:0] data_error_set,
    output [ 3:0] data_error_way,
    output        tag_error_valid,
    output [ 3:0] tag_error_type,
    output [41:0] tag_error_la,
    output [ 7:0] tag_error_syndrome,
    output [15:0] tag_error_set,
    output [ 3:0] tag_error_way
);

  // WIDTHS
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam REQUEST_POOL = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;
  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam LA_W = `DMSC_LA_W;
  localparam LINE_W = `DMSC_LINE_W;
  localparam MASK_W = `DMSC_LINE_MASK_W;
  localparam WORDS = `DMSC_LINE_WORDS;
  localparam WORD_W = `DMSC_WORD_W;
  localparam EVICT_W = (EVICT_TRACKERS > 1) ? $clog2(EVICT_TRACKERS) : 1;
  localparam WORD_INDEX_W = $clog2(`DMSC_LINE_WORDS);
  localparam GROUPS = `DMSC_TRACKER_GROUPS(TRACKERS);
  localparam GROUP_W = `DMSC_TRACKER_GROUP_W;

  // Error log types
  localparam [3:0] ERROR_DATA_CORRECTED = 4'd3;
  localparam [3:0] ERROR_DATA_CLEAN = 4'd6;
  localparam [3:0] ERROR_DATA_DIRTY = 4'd7;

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

  function [15:0] dir_set_field;
    input [DSET_W-1:0] set;
    reg [DSET_W+15:0] wide;
    begin
      wide = {16'd0, set};
      dir_set_field = wide[15:0];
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

  // P4 OUTPUTS
  // The free eviction trackers are sampled a cycle ahead, less the one allocated in that
  // cycle, so the choice starts from registers. A tracker freed in the last cycle is seen
  // one cycle late, which P0 allows for, since its claims count only trackers that were
  // free when the pass issued.
  reg  [EVICT_TRACKERS-1:0] evict_free_reg;
  reg  [EVICT_TRACKERS-1:0] evict_taken_reg;
  wire [       EVICT_W-1:0] evict_free_index;
  wire                      evict_free_found;

  dmsc_priority_encode #(
      .N(EVICT_TRACKERS)
  ) u_evict_encode (
      .request(evict_free_reg & ~evict_taken_reg),
      .index  (evict_free_index),
      .found  (evict_free_found)
  );

  wire [TRACKER_W-1:0] evict_index = REQUEST_POOL[TRACKER_W-1:0] +
      {{(TRACKER_W - EVICT_W) {1'b0}}, evict_free_index};
  wire evict_now = p4_valid & p4_evict_alloc & ~p4_replay;
  wire own_job = p4_valid & (p4_targets != {HOSTS{1'b0}});
  wire evict_job = evict_now & (p4_evict_targets != {HOSTS{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      evict_free_reg  <= {EVICT_TRACKERS{1'b0}};
      evict_taken_reg <= {EVICT_TRACKERS{1'b0}};
    end else begin
      evict_free_reg <= evict_free;
      evict_taken_reg <= (evict_now && evict_free_found) ?
          {{(EVICT_TRACKERS - 1) {1'b0}}, 1'b1} << evict_free_index : {EVICT_TRACKERS{1'b0}};
    end
  end

  assign evict_alloc_valid = evict_now & evict_free_found;
  assign evict_alloc_index = evict_index;
  assign evict_alloc_la = p4_evict_la;
  assign evict_alloc_targets = p4_evict_targets;
  assign evict_alloc_owner = p4_evict_owner;
  assign evict_alloc_defer = p4_evict_defer;
  assign evict_alloc_way = p4_evict_way;

  assign m_job_valid = own_job | evict_job;
  assign m_job_tracker = own_job ? p4_tracker : evict_index;
  assign m_job_op = own_job ? (p4_snoop_data ? `DMSC_SNP_DATA : `DMSC_SNP_INV) : `DMSC_SNP_INV;
  assign m_job_la = own_job ? p4_la : p4_evict_la;
  assign m_job_targets = own_job ? p4_targets : p4_evict_targets;
  assign m_job_broadcast = own_job ? p4_broadcast : p4_evict_broadcast;
  assign m_job_back_invalidate = ~own_job | p4_op_evict;

  // A read that took a prefetch over has its read already.
  assign m_miss_valid = p4_valid & p4_fill & ~p4_takeover;
  assign m_miss_tracker = p4_tracker;
  assign m_miss_la = p4_la;

  assign m_cmd_valid = p4_valid & p4_cmd_valid;
  assign m_cmd_write = 1'b0;
  assign m_cmd_set = p4_cache_set;
  assign m_cmd_way = p4_cmd_way;
  assign m_cmd_tag = p4_tracker;

  // P4 TO P7
  reg                 p5_valid_reg;
  reg                 p5_update_reg;
  reg                 p6_valid_reg;
  reg                 p6_update_reg;
  reg [TRACKER_W-1:0] p5_tracker_reg;
  reg [     LA_W-1:0] p5_la_reg;
  reg [   CWAY_W-1:0] p5_way_reg;
  reg                 p5_read_reg;
  reg                 p5_victim_reg;
  reg [     LA_W-1:0] p5_victim_la_reg;
  reg                 p5_around_reg;
  reg                 p5_merge_reg;
  reg                 p5_rewrite_reg;
  reg                 p5_flush_reg;
  reg                 p5_dirty_reg;
  reg                 p5_bypass_ok_reg;
  reg                 p5_scan_reg;
  reg                 p5_poison_reg;
  reg                 p5_failed_reg;
  reg                 p5_full_wb_reg;
  reg [TRACKER_W-1:0] p6_tracker_reg;
  reg [     LA_W-1:0] p6_la_reg;
  reg [   CWAY_W-1:0] p6_way_reg;
  reg                 p6_read_reg;
  reg                 p6_victim_reg;
  reg [     LA_W-1:0] p6_victim_la_reg;
  reg                 p6_around_reg;
  reg                 p6_merge_reg;
  reg                 p6_rewrite_reg;
  reg                 p6_flush_reg;
  reg                 p6_dirty_reg;
  reg                 p6_bypass_ok_reg;
  reg                 p6_scan_reg;
  reg                 p6_poison_reg;
  reg                 p6_failed_reg;
  reg                 p6_full_wb_reg;

  reg                 p7_valid_reg;
  reg                 p7_update_reg;
  reg [TRACKER_W-1:0] p7_tracker_reg;
  reg [     LA_W-1:0] p7_la_reg;
  reg [   CWAY_W-1:0] p7_way_reg;
  reg                 p7_read_reg;
  reg                 p7_victim_reg;
  reg [     LA_W-1:0] p7_victim_la_reg;
  reg                 p7_around_reg;
  reg                 p7_merge_reg;
  reg                 p7_rewrite_reg;
  reg                 p7_flush_reg;
  reg                 p7_dirty_reg;
  reg                 p7_bypass_ok_reg;
  reg                 p7_scan_reg;
  reg                 p7_poison_reg;
  reg                 p7_failed_reg;
  reg                 p7_full_wb_reg;

  always @(posedge clk) begin
    if (rst) begin
      p5_valid_reg  <= 1'b0;
      p5_update_reg <= 1'b0;
      p6_valid_reg  <= 1'b0;
      p6_update_reg <= 1'b0;
      p7_valid_reg  <= 1'b0;
      p7_update_reg <= 1'b0;
    end else begin
      p5_valid_reg  <= p4_valid;
      p5_update_reg <= p4_valid & p4_ctx_update;
      p6_valid_reg  <= p5_valid_reg;
      p6_update_reg <= p5_valid_reg & p5_update_reg;
      p7_valid_reg  <= p6_valid_reg;
      p7_update_reg <= p6_valid_reg & p6_update_reg;
    end
  end

  always @(posedge clk) begin
    if (p4_valid) begin
      p5_tracker_reg   <= p4_tracker;
      p5_la_reg        <= p4_la;
      p5_way_reg       <= p4_cmd_way;
      p5_read_reg      <= p4_ctx_read;
      p5_victim_reg    <= p4_ctx_victim;
      p5_victim_la_reg <= p4_ctx_victim_la;
      p5_around_reg    <= p4_ctx_around;
      p5_merge_reg     <= p4_ctx_merge;
      p5_rewrite_reg   <= p4_ctx_rewrite;
      p5_flush_reg     <= p4_ctx_flush;
      p5_dirty_reg     <= p4_ctx_dirty;
      p5_bypass_ok_reg <= p4_bypass_ok;
      p5_scan_reg      <= p4_scan;
      p5_poison_reg    <= p4_poison;
      p5_failed_reg    <= p4_failed;
      p5_full_wb_reg   <= p4_full_wb;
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
      p6_rewrite_reg   <= p5_rewrite_reg;
      p6_flush_reg     <= p5_flush_reg;
      p6_dirty_reg     <= p5_dirty_reg;
      p6_bypass_ok_reg <= p5_bypass_ok_reg;
      p6_scan_reg      <= p5_scan_reg;
      p6_poison_reg    <= p5_poison_reg;
      p6_failed_reg    <= p5_failed_reg;
      p6_full_wb_reg   <= p5_full_wb_reg;
    end
    if (p6_valid_reg) begin
      p7_tracker_reg   <= p6_tracker_reg;
      p7_la_reg        <= p6_la_reg;
      p7_way_reg       <= p6_way_reg;
      p7_read_reg      <= p6_read_reg;
      p7_victim_reg    <= p6_victim_reg;
      p7_victim_la_reg <= p6_victim_la_reg;
      p7_around_reg    <= p6_around_reg;
      p7_merge_reg     <= p6_merge_reg;
      p7_rewrite_reg   <= p6_rewrite_reg;
      p7_flush_reg     <= p6_flush_reg;
      p7_dirty_reg     <= p6_dirty_reg;
      p7_bypass_ok_reg <= p6_bypass_ok_reg;
      p7_scan_reg      <= p6_scan_reg;
      p7_poison_reg    <= p6_poison_reg;
      p7_failed_reg    <= p6_failed_reg;
      p7_full_wb_reg   <= p6_full_wb_reg;
    end
  end

  // P6 LINE BUFFER READ
  assign lb_read_valid = p6_valid_reg & (p6_update_reg | p6_around_reg);
  assign lb_read_index = p6_tracker_reg;

  // P7 MERGE
  // A word's poison is replaced only when the write covers all eight bytes of it. A rewrite
  // takes no byte from the line buffer.
  wire [WORDS-1:0] array_poison = s_rd_poison | s_rd_double;
  wire [MASK_W-1:0] merge_mask = p7_rewrite_reg ? {MASK_W{1'b0}} :
      p7_merge_reg ? lb_read_mask : {MASK_W{1'b1}};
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

  // ERRORS SEEN BY THE READ
  // The pass that asks for a rewrite keeps its words' error classes per tracker, so the
  // rewrite pass can tell an upset that arrived since the read from one already logged.
  wire [2*WORDS-1:0] seen_errors;
  wire [  WORDS-1:0] seen_any = seen_errors[WORDS-1:0];
  wire [  WORDS-1:0] seen_double = seen_errors[2*WORDS-1:WORDS];
  wire               rewrite_write;

  dmsc_ram_1r1w #(
      .WIDTH(2 * WORDS),
      .DEPTH(TRACKERS)
  ) u_seen_ram (
      .clk          (clk),
      .read_enable  (p6_valid_reg & p6_rewrite_reg & p6_update_reg),
      .read_address (p6_tracker_reg),
      .read_data    (seen_errors),
      .write_enable (rewrite_write),
      .write_address(p7_tracker_reg),
      .write_data   ({s_rd_double, s_rd_single | s_rd_double})
  );

  // REWRITE CHECK
  // Only words whose error is new since the read count here. A clean line that has gained a
  // double-bit error since its read is dropped and refetched like a read that finds one,
  // since writing it would turn the error into poison. A flushed line keeps the double-bit
  // errors its flush found, which memory already holds as poison, so they are written
  // poisoned.
  wire              rewrite_check = p7_valid_reg & p7_rewrite_reg & p7_update_reg & s_rd_valid;
  wire [ WORDS-1:0] new_double = s_rd_double & ~seen_double;
  wire [ WORDS-1:0] new_single = s_rd_single & ~seen_any;

  // P7 RESULTS
  // A read that finds a double-bit error on a clean line drops the data, and its tracker
  // takes a refetch pass that invalidates the way and reads the line from memory. Any other
  // data error on a read makes the tracker take a rewrite pass, which writes the corrected
  // words, and the poison of a dirty line, back into the cache. A flush that leaves the line
  // cached takes a rewrite pass too, because its data went only to memory.
  //
  // The drop is decided per tracker group from the data array's copy of the double-bit
  // flags, which holds flags only in the group of the read's tracker. The pipeline's own
  // results are the OR over the groups, so the result register's fan-out stays off them.
  wire              read_single = |s_rd_single;
  wire [GROUPS-1:0] group_double;
  wire [GROUPS-1:0] group_read_drop;
  wire [GROUPS-1:0] group_rewrite_drop;
  wire [GROUPS-1:0] group_here;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [WORDS-1:0] words = s_rd_double_group[group*WORDS+:WORDS];

      if (GROUPS > 1) begin : g_decode
        localparam [TRACKER_W-1:0] GROUP_BASE = group << GROUP_W;
        assign group_here[group] =
            (p7_tracker_reg[TRACKER_W-1:GROUP_W] == GROUP_BASE[TRACKER_W-1:GROUP_W]);
      end else begin : g_single
        assign group_here[group] = 1'b1;
      end

      assign group_double[group] = |words;
      assign group_read_drop[group] = p7_valid_reg & p7_read_reg & (|words) & ~p7_dirty_reg;
      assign group_rewrite_drop[group] = p7_valid_reg & p7_rewrite_reg & p7_update_reg &
          (|(words & ~seen_double)) & ~p7_dirty_reg;
    end
  endgenerate

  wire [GROUPS-1:0] group_refetch = (group_read_drop | group_rewrite_drop) & group_here;
  wire rewrite_drop = |group_rewrite_drop;
  wire refetch_now = (|group_read_drop) | rewrite_drop;
  wire rewrite_base = p7_valid_reg & (p7_read_reg | p7_flush_reg) & s_rd_valid;
  wire rewrite_now = rewrite_base & (read_single | (|group_double)) & ~refetch_now;

  assign rewrite_write = rewrite_now;

  assign p7_done_valid = p7_valid_reg & ~p7_scan_reg;
  assign p7_done_tracker = p7_tracker_reg;
  assign p7_data_valid = p7_valid_reg & p7_read_reg & ~refetch_now;
  assign p7_bypass = p7_bypass_ok_reg & ~refetch_now;

  // Each group's results name a tracker of that group alone.
  assign p7_refetch_group = group_refetch;
  assign p7_rewrite_group = {GROUPS{rewrite_base}} & ({GROUPS{read_single}} | group_double) &
      ~group_refetch & group_here;
  assign p7_data_group = {GROUPS{p7_valid_reg & p7_read_reg}} & ~group_refetch & group_here;
  assign p7_data = s_rd_data;
  // A read of a line whose write to memory failed returns every word poisoned.
  assign p7_poison = array_poison | {WORDS{p7_failed_reg}};

  // A line whose dirty data was lost to a removed host is written with every word poisoned,
  // except the words that a later write on the same tracker covers in full. The poisoned
  // words are written as zero, because the tracker's line buffer slot may never have been
  // written, and a check code over its contents would leave the words and their poison
  // bits undefined.
  reg [ WORDS-1:0] lost_poison;
  reg [LINE_W-1:0] lost_data;

  always @* begin
    for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
      lost_poison[word_index] = ~(p7_merge_reg & (&merge_mask[word_index*8+:8])) |
          lb_read_poison[word_index];
      lost_data[word_index*WORD_W+:WORD_W] = lost_poison[word_index] ? {WORD_W{1'b0}} :
          merged_data[word_index*WORD_W+:WORD_W];
    end
  end

  // A line written around the cache after its dirty data was lost goes out whole, with
  // the words that no write covered poisoned.
  wire around_lost = p7_around_reg & p7_poison_reg;

  assign m_victim_valid = p7_valid_reg & (p7_victim_reg | p7_around_reg);
  assign m_victim_la = p7_around_reg ? p7_la_reg : p7_victim_la_reg;
  assign m_victim_data = around_lost ? lost_data : p7_around_reg ? lb_read_data : s_rd_data;
  assign m_victim_strb = (p7_around_reg & ~p7_poison_reg) ? lb_read_mask : {MASK_W{1'b1}};
  assign m_victim_poison = around_lost ? lost_poison : p7_around_reg ? lb_read_poison :
      array_poison;

  // BANK UPDATE
  assign m_bwq_valid = p7_valid_reg & p7_update_reg & ~rewrite_drop;
  assign m_bwq_set = p7_la_reg[SET_LSB+:CSET_W];
  assign m_bwq_way = p7_way_reg;
  assign m_bwq_tag = p7_tracker_reg;
  assign m_bwq_data = p7_poison_reg ? lost_data : merged_data;
  assign m_bwq_poison = p7_poison_reg ? lost_poison : merged_poison;

  // WHOLE-LINE HOST WRITES
  // An update pass that takes its line from the line buffer writes a host's whole line (snoop
  // data, a back-invalidation's data or a WriteBack), unless it is a WriteNoSnoop merge that
  // leaves a byte of the old line. A rewrite keeps the old line, and a line lost to a removed
  // host stays poisoned. The result is registered because it crosses to the memory request
  // unit.
  wire update_whole = p7_valid_reg & p7_update_reg & ~p7_rewrite_reg & ~p7_poison_reg &
      (~p7_merge_reg | (&lb_read_mask));
  wire whole = (p7_valid_reg & p7_full_wb_reg) | update_whole;
  reg whole_valid_reg;
  reg [LA_W-1:0] whole_la_reg;

  always @(posedge clk) begin
    if (rst) begin
      whole_valid_reg <= 1'b0;
    end else begin
      whole_valid_reg <= whole;
    end
  end

  always @(posedge clk) begin
    if (whole) whole_la_reg <= p7_la_reg;
  end

  assign m_whole_valid = whole_valid_reg;
  assign m_whole_la = whole_la_reg;

  // EVENTS
  assign event_hit = p4_valid & p4_hit_event;
  assign event_miss = p4_valid & p4_miss_event;
  assign event_evict = p4_valid & p4_evict_event;

  // DATA ERROR CHANNEL
  // A read, victim or merge reports every error it finds. A rewrite reports only the words
  // whose error is new since its read, and its class follows the line's own state, because
  // a rewrite leaves a clean line clean.
  wire data_read_used = p7_valid_reg & s_rd_valid &
      (p7_read_reg | p7_victim_reg | (p7_update_reg & p7_merge_reg));
  wire [WORDS-1:0] logged_double = data_read_used ? s_rd_double :
      rewrite_check ? new_double : {WORDS{1'b0}};
  wire [WORDS-1:0] logged_single = data_read_used ? s_rd_single :
      rewrite_check ? new_single : {WORDS{1'b0}};
  wire [WORDS-1:0] logged_words = logged_double | logged_single;
  wire [LA_W-1:0] data_la = p7_victim_reg ? p7_victim_la_reg : p7_la_reg;
  wire data_dirty = p7_dirty_reg | p7_victim_reg | (p7_update_reg & ~p7_rewrite_reg);
  wire [WORD_INDEX_W-1:0] logged_word;
  // The encoder is read only while a word is logged.
  /* verilator lint_off UNUSEDSIGNAL */
  wire logged_found;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_priority_encode #(
      .N(WORDS)
  ) u_logged_encode (
      .request(logged_words),
      .index  (logged_word),
      .found  (logged_found)
  );

  // The report is registered, because the word choice and the class follow the read register.
  reg        data_error_valid_reg;
  reg [ 3:0] data_error_type_reg;
  reg [41:0] data_error_la_reg;
  reg [ 7:0] data_error_syndrome_reg;
  reg [15:0] data_error_set_reg;
  reg [ 3:0] data_error_way_reg;

  always @(posedge clk) begin
    if (rst) begin
      data_error_valid_reg <= 1'b0;
    end else begin
      data_error_valid_reg <= |logged_words;
    end
  end

  always @(posedge clk) begin
    if (|logged_words) begin
      data_error_type_reg <= (|logged_double) ?
          (data_dirty ? ERROR_DATA_DIRTY : ERROR_DATA_CLEAN) : ERROR_DATA_CORRECTED;
      data_error_la_reg <= data_la;
      data_error_syndrome_reg <= s_rd_syndromes[logged_word*8+:8];
      data_error_set_reg <= set_field(p7_la_reg[SET_LSB+:CSET_W]);
      data_error_way_reg <= way_field(p7_way_reg);
    end
  end

  assign data_error_valid = data_error_valid_reg;
  assign data_error_type = data_error_type_reg;
  assign data_error_la = data_error_la_reg;
  assign data_error_syndrome = data_error_syndrome_reg;
  assign data_error_set = data_error_set_reg;
  assign data_error_way = data_error_way_reg;

  // TAG AND DIRECTORY ERROR CHANNEL
  // A directory error names the entry by its directory set.
  assign tag_error_valid = p4_valid & (p4_ecc_type != 4'd0);
  assign tag_error_type = p4_ecc_type;
  assign tag_error_la = p4_la;
  assign tag_error_syndrome = p4_syndrome;
  assign tag_error_set = p4_ecc_directory ? dir_set_field(p4_dir_set) : set_field(p4_cache_set);
  assign tag_error_way = p4_ecc_way;

  assign p5_valid = p5_valid_reg;
  assign p5_update = p5_update_reg;
  assign p6_valid = p6_valid_reg;
  assign p6_update = p6_update_reg;
  assign p7_valid = p7_valid_reg;
  assign p7_update = p7_update_reg;

endmodule
