// Coherence decision of one pass at P3: lookup, directory update, victims, snoop plan and ECC replay.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tag_decide #(
    parameter HOSTS = `DMSC_CFG_HOSTS,
    parameter POINTERS = `DMSC_CFG_POINTERS,
    parameter SLICES = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS = `DMSC_CFG_DIR_SETS,
    parameter POINTER_W = (POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
        HOSTS
    ) : 1) + 1)
) (
    input [`DMSC_SLICE_ID_W-1:0] slice_index,

    // OPERATION
    input kind,
    input [`DMSC_REQ_OP_W-1:0] op,
    input [(1 << `DMSC_REQ_OP_W)-1:0] op_request,  // op decoded for the directory
    input evict,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] host,
    /* verilator lint_off UNUSEDSIGNAL */
    input [`DMSC_LA_W-1:0] la,  // only the set bits are read
    /* verilator lint_on UNUSEDSIGNAL */
    input op_record_valid,
    input [$clog2(DIR_WAYS)-1:0] op_record_way,
    input merge,
    input refetch,
    input rewrite,
    input probe,
    input [HOSTS-1:0] live,
    input [HOSTS-1:0] host_enable,
    input [$clog2(DIR_WAYS)-1:0] rotate,
    input failed,  // line in the failed-write table
    input failed_overflow,  // the failed-write table has overflowed
    input invalidate_busy,
    input takeover,  // the line's prefetch may be taken
    input [CACHE_WAYS-1:0] prefetch_pending,

    // CACHE SET FROM P2
    input [                                CACHE_WAYS-1:0] cache_match,
    input [                                CACHE_WAYS-1:0] cache_valid,
    input [             CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] cache_state,
    input [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] cache_tag,
    input [                                CACHE_WAYS-1:0] cache_single,
    input [                                CACHE_WAYS-1:0] cache_tag_double,
    input [                                CACHE_WAYS-1:0] cache_state_double,
    input [             CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] cache_state_corrected,
    input [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] cache_tag_corrected,
    input [                   CACHE_WAYS*`DMSC_RRPV_W-1:0] rrpv,
    input [                                CACHE_WAYS-1:0] cache_allowed,
    input [                                CACHE_WAYS-1:0] cache_mask,
    input                                                  class_pass,
    input                                                  no_allocate_flag,

    // DIRECTORY SET FROM P2
    input [                              DIR_WAYS-1:0] dir_match,
    input                                              dir_match_found,
    input [                              DIR_WAYS-1:0] dir_match_lowest,
    input [                      $clog2(DIR_WAYS)-1:0] dir_match_index,
    input [            DIR_WAYS*`DMSC_DIR_STATE_W-1:0] dir_state,
    input [                    DIR_WAYS*POINTER_W-1:0] dir_pointers,
    input [DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] dir_tag,
    input [                              DIR_WAYS-1:0] dir_single,
    input [                              DIR_WAYS-1:0] dir_tag_double,
    input [                              DIR_WAYS-1:0] dir_state_double,
    input [            DIR_WAYS*`DMSC_DIR_STATE_W-1:0] dir_state_corrected,
    input [                    DIR_WAYS*POINTER_W-1:0] dir_pointers_corrected,
    input [DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] dir_tag_corrected,
    input [                              DIR_WAYS-1:0] dir_recorded,
    input [                              DIR_WAYS-1:0] dir_held,
    input                                              defer_room,

    // TRACKER DECISION
    output reg                          replay,
    output reg                          rerun,
    output reg [             HOSTS-1:0] targets,
    output reg                          snoop_data,
    output                              broadcast,
    output reg                          fill,
    output reg                          read_data,
    output reg [     `DMSC_STATE_W-1:0] grant,
    output reg                          rsp_valid,
    output reg [   `DMSC_RSPO_OP_W-1:0] rsp_op,
    output reg                          rsp_after,
    output reg                          write_data,
    output reg                          write_feed,
    output reg                          write_merge,
    output reg                          ack,
    output reg                          record_valid,
    output     [  $clog2(DIR_WAYS)-1:0] record_way,
    output reg                          probe_start,
    output reg                          pending_valid,
    output reg [$clog2(CACHE_WAYS)-1:0] pending_way,
    output                              no_allocate,

    // DIRECTORY EVICTION
    output reg                        evict_alloc,
    output reg                        evict_defer,
    output     [$clog2(DIR_WAYS)-1:0] evict_way,
    output     [           HOSTS-1:0] evict_targets,
    output                            evict_owner,
    output                            evict_broadcast,

    // DEFERRED EVICTION
    output reg                        defer,
    output reg                        reserve,
    output     [$clog2(DIR_WAYS)-1:0] reserve_way,

    // ROWS TO WRITE AT P4
    output reg                                                  cache_write,
    output reg [             CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] cache_state_row,
    output reg [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] cache_tag_row,
    output     [                                CACHE_WAYS-1:0] cache_key_ways,
    output reg [                                CACHE_WAYS-1:0] cache_keep,
    output reg [                   CACHE_WAYS*`DMSC_RRPV_W-1:0] rrpv_row,
    output reg                                                  dir_row_write,
    output reg [                DIR_WAYS*`DMSC_DIR_STATE_W-1:0] dir_state_row,
    output reg [                        DIR_WAYS*POINTER_W-1:0] dir_pointers_row,
    output reg [    DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] dir_tag_row,
    output reg [                                  DIR_WAYS-1:0] dir_keep,
    output     [                       DIR_WAYS*`DMSC_LA_W-1:0] dir_way_la,

    // NEXT ENTRY BY WAY
    output [                  DIR_WAYS-1:0] dir_next_write,
    output [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] dir_next_state,
    output [        DIR_WAYS*POINTER_W-1:0] dir_next_pointers,
    output [                  DIR_WAYS-1:0] dir_next_snoops,

    // DATA ACCESS AND P6 CONTEXT
    output reg                          cmd_valid,
    output     [$clog2(CACHE_WAYS)-1:0] cmd_way,
    output reg                          ctx_read,
    output reg                          ctx_victim,
    output reg [        `DMSC_LA_W-1:0] ctx_victim_la,
    output reg                          ctx_update,
    output reg                          ctx_around,
    output reg                          ctx_dirty,
    output reg                          bypass_ok,
    output reg                          uses_victim,

    // EVENTS AND ERRORS
    output reg       hit_event,
    output reg       miss_event,
    output reg       evict_event,
    output reg [3:0] ecc_type,
    output reg       ecc_directory,  // the logged error is in a directory entry
    output reg [3:0] ecc_way,

    // PREFETCH OUTCOMES
    output reg prefetch_drop,
    output reg takeover_taken,
    output reg useful,
    output     hit_prefetched,
    output     victim_prefetched
);

  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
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
  localparam KIND_FIRST = 1'b0;

  // Error log types
  localparam [3:0] ERROR_TAG_CORRECTED = 4'd1;
  localparam [3:0] ERROR_DIR_CORRECTED = 4'd2;
  localparam [3:0] ERROR_TAG_FATAL = 4'd4;
  localparam [3:0] ERROR_STATE = 4'd5;

  `include "slice/dmsc_log_way.vh"
  `include "slice/dmsc_line_split.vh"

  wire [CSET_W-1:0] cache_set = la[SET_LSB+:CSET_W];
  wire [DSET_W-1:0] dir_set = la[SET_LSB+:DSET_W];
  wire first_pass = (kind == KIND_FIRST);

  // ECC
  // Any correctable error, a dropped address tag or a tag state error replays the pass after
  // the corrected set is written. A directory state error is handled by the directory.
  wire [CACHE_WAYS-1:0] cache_state_bad = cache_state_double & ~cache_tag_double;
  wire [CACHE_WAYS-1:0] cache_fix = (cache_single & ~cache_tag_double & ~cache_state_double);
  wire [DIR_WAYS-1:0] dir_fix = dir_single & ~dir_tag_double & ~dir_state_double;
  wire [CWAY_W-1:0] bad_state_way;
  wire bad_state_found;

  dmsc_priority_encode #(
      .N(CACHE_WAYS)
  ) u_bad_state_encode (
      .request(cache_state_bad),
      .index  (bad_state_way),
      .found  (bad_state_found)
  );

  wire ecc_cache = (|cache_fix) | (|cache_tag_double) | bad_state_found;
  wire ecc_dir = first_pass & ((|dir_fix) | (|dir_tag_double));
  wire ecc_replay = ecc_cache | ecc_dir;

  // ERROR RECORD WAY
  // A pass logs one error. A dropped address tag comes first, then a cache state error, then
  // a corrected cache entry, then a corrected directory entry.
  wire dir_fatal = ecc_dir & (|dir_tag_double);
  wire log_dir = ~(|cache_tag_double) & (dir_fatal | ~ecc_cache);
  wire [CACHE_WAYS-1:0] cache_logged = (|cache_tag_double) ? cache_tag_double :
      bad_state_found ? cache_state_bad : cache_fix;
  wire [DIR_WAYS-1:0] dir_logged = dir_fatal ? dir_tag_double : dir_fix;
  wire [DIR_WAYS-1:0] dir_lost = dir_match & dir_state_double;
  wire [CWAY_W-1:0] cache_logged_way;
  wire [DWAY_W-1:0] dir_logged_way;
  wire [DWAY_W-1:0] dir_lost_way;
  // Each encoder is read only in a branch where its request has a bit set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cache_logged_found;
  wire dir_logged_found;
  wire dir_lost_found;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_priority_encode #(
      .N(CACHE_WAYS)
  ) u_cache_logged_encode (
      .request(cache_logged),
      .index  (cache_logged_way),
      .found  (cache_logged_found)
  );

  dmsc_priority_encode #(
      .N(DIR_WAYS)
  ) u_dir_logged_encode (
      .request(dir_logged),
      .index  (dir_logged_way),
      .found  (dir_logged_found)
  );

  // The directory reads the first matching way, so a lost state it acts on is the lowest one.
  dmsc_priority_encode #(
      .N(DIR_WAYS)
  ) u_dir_lost_encode (
      .request(dir_lost),
      .index  (dir_lost_way),
      .found  (dir_lost_found)
  );

  // P3 CACHE LOOKUP
  wire [CWAY_W-1:0] hit_way;
  wire hit_found;

  dmsc_priority_encode #(
      .N(CACHE_WAYS)
  ) u_hit_encode (
      .request(cache_match),
      .index  (hit_way),
      .found  (hit_found)
  );

  wire [LSTATE_W-1:0] hit_state = cache_state[hit_way*LSTATE_W+:LSTATE_W];
  wire hit_dirty = (hit_state == `DMSC_LINE_DIRTY);
  wire hit_filled = hit_found & (hit_state == `DMSC_LINE_PREFETCHED);

  wire victim_found;
  wire [CWAY_W-1:0] victim_way;
  wire victim_line_valid;
  wire [CACHE_WAYS*RRPV_W-1:0] rrpv_next;
  reg allocate;

  dmsc_tag_victim #(
      .CACHE_WAYS(CACHE_WAYS)
  ) u_victim (
      .way_valid   (cache_valid),
      .way_allowed (cache_allowed),
      .way_mask    (cache_mask),
      .rrpv        (rrpv),
      .hit         (hit_found),
      .hit_way     (hit_way),
      .allocate    (allocate),
      .victim_found(victim_found),
      .victim_way  (victim_way),
      .victim_valid(victim_line_valid),
      .rrpv_next   (rrpv_next)
  );

  wire mask_empty = ~(|cache_mask);

  wire victim_dirty = victim_line_valid &
      (cache_state[victim_way*LSTATE_W+:LSTATE_W] == `DMSC_LINE_DIRTY);

  assign hit_prefetched = hit_filled;
  assign victim_prefetched = victim_line_valid &
      (cache_state[victim_way*LSTATE_W+:LSTATE_W] == `DMSC_LINE_PREFETCHED);
  wire [CTAG_W-1:0] victim_tag = cache_tag[victim_way*CTAG_W+:CTAG_W];

  // P3 DIRECTORY
  wire dir_write;
  // The selected next entry is read by the directory checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DWAY_W-1:0] dir_write_way;
  wire [DSTATE_W-1:0] dir_write_state;
  wire [POINTER_W-1:0] dir_write_pointers;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DIR_WAYS-1:0] dir_row_way;
  wire [DIR_WAYS*DSTATE_W-1:0] dir_row_state;
  wire [DIR_WAYS*POINTER_W-1:0] dir_row_pointers;
  wire [DIR_WAYS-1:0] dir_row_probe;
  wire dir_record_valid;
  wire [DWAY_W-1:0] dir_record_way;
  wire dir_no_way;
  wire dir_requester_owner;
  wire dir_state_error;
  wire [HOSTS-1:0] dir_targets;
  wire dir_snoop_data;
  wire dir_broadcast;
  wire dir_evict_valid;
  wire [DWAY_W-1:0] dir_evict_way;
  wire [HOSTS-1:0] dir_evict_targets;
  wire dir_evict_owner;
  wire dir_evict_broadcast;

  dmsc_directory #(
      .HOSTS   (HOSTS),
      .POINTERS(POINTERS),
      .DIR_WAYS(DIR_WAYS)
  ) u_directory (
      .op_first       (first_pass),
      .op_request     (op_request),
      .op_host        (host),
      .host_enable    (host_enable),
      .op_record_valid(op_record_valid),
      .op_record_way  (op_record_way),
      .match_found    (dir_match_found),
      .match_lowest   (dir_match_lowest),
      .match_index    (dir_match_index),
      .way_state      (dir_state),
      .way_pointers   (dir_pointers),
      .way_state_error(dir_state_double),
      .way_recorded   (dir_recorded),
      .rotate         (rotate),
      .write          (dir_write),
      .write_way      (dir_write_way),
      .write_state    (dir_write_state),
      .write_pointers (dir_write_pointers),
      .record_valid   (dir_record_valid),
      .record_way     (dir_record_way),
      .no_way         (dir_no_way),
      .row_write      (dir_row_way),
      .row_state      (dir_row_state),
      .row_pointers   (dir_row_pointers),
      .row_snoops     (dir_next_snoops),
      .row_probe      (dir_row_probe),
      .requester_owner(dir_requester_owner),
      .state_error    (dir_state_error),
      .snoop_targets  (dir_targets),
      .snoop_data     (dir_snoop_data),
      .snoop_broadcast(dir_broadcast),
      .evict_valid    (dir_evict_valid),
      .evict_way      (dir_evict_way),
      .evict_targets  (dir_evict_targets),
      .evict_owner    (dir_evict_owner),
      .evict_broadcast(dir_evict_broadcast)
  );

  // A removed requester's request leaves the directory unchanged, so it needs no way. Its
  // deferred eviction would be dropped, and the request would wait for it forever.
  wire              dir_full = dir_no_way & host_enable[host];

  // P3 DEFERRED EVICTION
  wire              defer_found;
  wire [DWAY_W-1:0] defer_way;
  wire              held_live;
  wire [ HOSTS-1:0] held_targets;
  wire              held_broadcast;

  dmsc_directory_defer #(
      .HOSTS   (HOSTS),
      .POINTERS(POINTERS),
      .DIR_WAYS(DIR_WAYS)
  ) u_defer (
      .way_match      (dir_match),
      .way_state      (dir_state),
      .way_pointers   (dir_pointers),
      .way_state_error(dir_state_double),
      .way_recorded   (dir_recorded),
      .way_held       (dir_held),
      .rotate         (rotate),
      .host_enable    (host_enable),
      .defer_found    (defer_found),
      .defer_way      (defer_way),
      .held_way       (op_record_way),
      .held_live      (held_live),
      .held_targets   (held_targets),
      .held_broadcast (held_broadcast)
  );

  // P3 OVERFLOW PROBE
  // The probe reads corrected pointers, since a second pass takes no directory replay.
  wire                 probe_found;
  wire [    HOSTS-1:0] probe_named;
  wire [ DSTATE_W-1:0] probe_state;
  wire [POINTER_W-1:0] probe_pointers;

  dmsc_directory_probe #(
      .HOSTS   (HOSTS),
      .POINTERS(POINTERS),
      .DIR_WAYS(DIR_WAYS)
  ) u_probe (
      .op_host        (host),
      .match_found    (dir_match_found),
      .match_index    (dir_match_index),
      .way_state      (dir_state),
      .way_pointers   (dir_pointers_corrected),
      .way_state_error(dir_state_double),
      .start          (probe_found),
      .named          (probe_named),
      .record_way     (op_record_way),
      .live           (live),
      .next_state     (probe_state),
      .next_pointers  (probe_pointers)
  );

  // P3 DECISION
  reg row_held;  // the held way goes to I
  reg row_probe;  // the recorded way takes the probe result
  wire op_read_shared = (op == `DMSC_REQ_READ_SHARED);
  wire op_read_own = (op == `DMSC_REQ_READ_OWN);
  wire op_read_once = (op == `DMSC_REQ_READ_ONCE);
  wire op_write_no_snoop = (op == `DMSC_REQ_WRITE_NO_SNOOP);
  wire op_write_back = (op == `DMSC_REQ_WRITE_BACK);
  wire op_clean_evict = (op == `DMSC_REQ_CLEAN_EVICT);
  wire op_read = op_read_shared | op_read_own | op_read_once;
  wire op_prefetch = (op == `DMSC_REQ_PREFETCH);
  wire dir_exclusive = dir_match_found &
      (dir_state[dir_match_index*DSTATE_W+:DSTATE_W] == `DMSC_DIR_EXCLUSIVE);
  wire prefetch_allowed = ~hit_found & ~dir_exclusive & ~(|dir_lost) & ~failed &
      ~failed_overflow & ~invalidate_busy & victim_found;
  reg keep_rrpv;  // the row is written for its state only
  reg record_dir;  // the record is the directory's
  reg [DWAY_W-1:0] record_early;
  reg cmd_victim;  // the command reads the victim way
  reg cmd_dirty;  // the command reads the victim way if it is dirty
  reg [CWAY_W-1:0] cmd_early;

  // The loop index is given a value on every path, because a lint that models it as a
  // variable of the block reports a latch when only the replay path runs its loops.
  integer way;

  always @* begin
    way             = 0;
    replay          = 1'b0;
    rerun           = 1'b0;
    targets         = {HOSTS{1'b0}};
    snoop_data      = 1'b0;
    fill            = 1'b0;
    read_data       = 1'b0;
    grant           = `DMSC_GRANT_I;
    rsp_valid       = 1'b0;
    rsp_op          = `DMSC_RSPO_COMP;
    rsp_after       = 1'b0;
    write_data      = 1'b0;
    write_feed      = 1'b0;
    write_merge     = 1'b0;
    ack             = 1'b0;
    record_valid    = op_record_valid;
    record_dir      = 1'b0;
    record_early    = op_record_way;
    pending_valid   = 1'b0;
    pending_way     = hit_way;
    evict_alloc     = 1'b0;
    evict_defer     = 1'b0;
    probe_start     = 1'b0;
    row_held        = 1'b0;
    row_probe       = 1'b0;
    defer           = 1'b0;
    reserve         = 1'b0;
    allocate        = 1'b0;
    cache_write     = 1'b0;
    cache_keep      = {CACHE_WAYS{1'b0}};
    cache_state_row = cache_state;
    rrpv_row        = rrpv;
    dir_row_write   = 1'b0;
    cmd_valid       = 1'b0;
    cmd_victim      = 1'b0;
    cmd_dirty       = 1'b0;
    cmd_early       = hit_way;
    ctx_read        = 1'b0;
    ctx_victim      = 1'b0;
    ctx_victim_la   = line_of_key({victim_tag, cache_set}, CSET_W, slice_index);
    ctx_update      = 1'b0;
    ctx_around      = 1'b0;
    ctx_dirty       = hit_dirty;
    bypass_ok       = 1'b0;
    uses_victim     = 1'b0;
    hit_event       = 1'b0;
    miss_event      = 1'b0;
    evict_event     = 1'b0;
    ecc_type        = 4'd0;
    ecc_directory   = 1'b0;
    ecc_way         = 4'd0;
    prefetch_drop   = 1'b0;
    takeover_taken  = 1'b0;
    useful          = 1'b0;
    keep_rrpv       = 1'b0;

    if (ecc_replay) begin
      // CORRECT AND REPLAY
      // Only the logged entry is written. Any other failing entry of the rows stays as read,
      // so the replay finds it and logs it in a pass of its own.
      replay = 1'b1;
      cache_write = ecc_cache & ~log_dir;
      dir_row_write = ecc_dir & log_dir;
      for (way = 0; way < CACHE_WAYS; way = way + 1) begin
        cache_keep[way] = (cache_logged_way != way[CWAY_W-1:0]);
        if (cache_tag_double[way] || cache_state_bad[way]) begin
          cache_state_row[way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_INVALID;
        end else begin
          cache_state_row[way*LSTATE_W+:LSTATE_W] = cache_state_corrected[way*LSTATE_W+:LSTATE_W];
        end
      end
      // A tag whose state is unknown is written back as if dirty, then dropped.
      if (bad_state_found && !log_dir && !(|cache_tag_double)) begin
        cmd_valid = 1'b1;
        cmd_early = bad_state_way;
        ctx_victim = 1'b1;
        ctx_victim_la =
            line_of_key({cache_tag[bad_state_way*CTAG_W+:CTAG_W], cache_set}, CSET_W, slice_index);
        uses_victim = 1'b1;
      end
      ecc_type = (|cache_tag_double) | (ecc_dir & (|dir_tag_double)) ?
          ERROR_TAG_FATAL : bad_state_found ? ERROR_STATE : (|cache_fix) ? ERROR_TAG_CORRECTED :
          ERROR_DIR_CORRECTED;
      ecc_directory = log_dir;
      ecc_way = log_dir ? log_dir_way(dir_logged_way) : log_way(cache_logged_way);
    end else if (first_pass && op_prefetch) begin
      // PREFETCH
      // Allocates like a read miss, in the PREFETCHED state, and touches no directory entry.
      // Every other outcome drops it with nothing written.
      record_valid = dir_match_found & ~(|dir_lost);
      record_early = dir_match_index;
      if (prefetch_allowed) begin
        fill = 1'b1;
        allocate = 1'b1;
        cache_write = 1'b1;
        pending_valid = 1'b1;
        pending_way = victim_way;
        cache_state_row[victim_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_PREFETCHED;
        evict_event = victim_line_valid;
        cmd_dirty = 1'b1;
        if (victim_dirty) begin
          cmd_valid   = 1'b1;
          ctx_victim  = 1'b1;
          uses_victim = 1'b1;
        end
      end else begin
        prefetch_drop = 1'b1;
      end
    end else if (first_pass && evict) begin
      // DEFERRED EVICTION
      // The eviction tracker reached the head of the victim line's chain. It evicts the
      // entry in its held way and reserves the way for the request that waits on it.
      // The line's entry in another way stays recorded, so the way reserved here is never
      // handed to the line's later requests. An eviction pass allocates no directory way,
      // so the line's entry is the match, and the compare does not wait on the victim search.
      targets       = held_live ? held_targets : {HOSTS{1'b0}};
      dir_row_write = held_live;
      record_valid  = dir_match_found & (dir_match_index != op_record_way);
      record_early  = dir_match_index;
      reserve       = 1'b1;
      row_held      = held_live;
    end else if (first_pass && !evict && dir_state_error) begin
      // DIRECTORY STATE LOST
      // Every enabled host is invalidated, the entry goes to I, and the request runs again.
      rerun         = 1'b1;
      targets       = dir_targets;
      dir_row_write = dir_write;
      record_valid  = dir_record_valid;
      record_dir    = 1'b1;
      ecc_type      = ERROR_STATE;
      ecc_directory = 1'b1;
      ecc_way       = log_dir_way(dir_lost_way);
    end else if (first_pass && !evict && dir_full && defer_found && defer_room) begin
      // Every directory way is recorded. An eviction tracker joins the chosen way's chain,
      // and the request waits for it to reserve the way.
      rerun       = 1'b1;
      defer       = 1'b1;
      evict_alloc = 1'b1;
      evict_defer = 1'b1;
    end else if (first_pass && !evict && dir_full) begin
      // Every recorded way is already held by a deferred eviction, or a deferral would leave
      // every eviction tracker held. The pass is repeated. The last eviction tracker is kept
      // from deferring because the heads of the held chains need one to issue.
      replay = 1'b1;
    end else if (first_pass && !evict && op_read && hit_found && prefetch_pending[hit_way] &&
                 !takeover) begin
      // A read that meets a prefetch's way still being filled, and did not take it over,
      // waits for the prefetch to complete.
      replay = 1'b1;
    end else if (first_pass && !evict) begin
      // FIRST PASS
      targets       = dir_targets;
      snoop_data    = dir_snoop_data;
      dir_row_write = dir_write;
      record_valid  = dir_record_valid;
      record_dir    = 1'b1;
      evict_alloc   = dir_evict_valid;

      // An overflow probe keeps the full entry until its second pass, snoops the named
      // hosts with SnpData and answers the read at once.
      if (op_read_shared && probe_found) begin
        targets       = probe_named;
        snoop_data    = 1'b1;
        dir_row_write = 1'b0;
        probe_start   = 1'b1;
      end

      if (op_read) begin
        read_data = 1'b1;
        ack = op_read_shared | op_read_own;
        grant = op_read_own ? `DMSC_GRANT_UC : op_read_shared ? `DMSC_GRANT_SC : `DMSC_GRANT_I;
        if (hit_found && takeover) begin
          // PREFETCH TAKEN OVER
          // The read takes the prefetch's way as a read miss would take a victim, and its fill
          // is the prefetch's read.
          miss_event = 1'b1;
          fill = 1'b1;
          takeover_taken = 1'b1;
          useful = 1'b1;
          cache_write = 1'b1;
          pending_valid = 1'b1;
          pending_way = hit_way;
          cache_state_row[hit_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_CLEAN;
        end else if (hit_found) begin
          hit_event = 1'b1;
          cmd_valid = 1'b1;
          ctx_read = 1'b1;
          bypass_ok = (dir_targets == {HOSTS{1'b0}}) | probe_start;
          cache_write = 1'b1;
          if (hit_filled) begin
            useful = 1'b1;
            cache_state_row[hit_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_CLEAN;
          end
        end else begin
          miss_event = 1'b1;
          fill = 1'b1;
          if (victim_found) begin
            allocate = 1'b1;
            cache_write = 1'b1;
            pending_valid = 1'b1;
            pending_way = victim_way;
            cache_state_row[victim_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_CLEAN;
            evict_event = victim_line_valid;
            cmd_dirty = 1'b1;
            if (victim_dirty) begin
              cmd_valid   = 1'b1;
              ctx_victim  = 1'b1;
              uses_victim = 1'b1;
            end
          end
        end
      end else if (op_write_back) begin
        if (dir_requester_owner) begin
          rsp_valid  = 1'b1;
          rsp_op     = `DMSC_RSPO_WRITE_GRANT;
          write_data = 1'b1;
          if (hit_found) begin
            write_feed = 1'b1;
            pending_valid = 1'b1;
            pending_way = hit_way;
            cache_write = 1'b1;
            cache_state_row[hit_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_DIRTY;
          end else if (victim_found) begin
            write_feed = 1'b1;
            allocate = 1'b1;
            cache_write = 1'b1;
            pending_valid = 1'b1;
            pending_way = victim_way;
            cache_state_row[victim_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_DIRTY;
            evict_event = victim_line_valid;
            cmd_dirty = 1'b1;
            if (victim_dirty) begin
              cmd_valid   = 1'b1;
              ctx_victim  = 1'b1;
              uses_victim = 1'b1;
            end
          end
        end else begin
          rsp_valid = 1'b1;
          rsp_op    = `DMSC_RSPO_WB_CANCEL;
        end
      end else if (op_write_no_snoop) begin
        rsp_valid   = 1'b1;
        rsp_op      = `DMSC_RSPO_WRITE_GRANT;
        rsp_after   = 1'b1;
        write_data  = 1'b1;
        write_merge = 1'b1;
      end else if (op_clean_evict) begin
        rsp_valid = 1'b1;
        rsp_op    = `DMSC_RSPO_COMP;
      end else begin
        rsp_valid = 1'b1;
        rsp_op    = `DMSC_RSPO_ERROR;
      end

      // A WriteNoSnoop or a cancelled WriteBack writes no row of its own, so on a PREFETCHED
      // hit it writes the row for that way's state alone, with every RRPV as read. A granted
      // WriteBack on such a line keeps the RRPVs too, so the RRPV select does not wait for
      // the directory's owner check.
      if ((op_write_no_snoop || op_write_back) && hit_filled) begin
        useful = 1'b1;
        keep_rrpv = 1'b1;
        cache_write = 1'b1;
        if (op_write_no_snoop || !dir_requester_owner) begin
          cache_state_row[hit_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_CLEAN;
        end
      end

    end else if (!first_pass && (refetch || rewrite || probe)) begin
      // CLEAN LINE REFETCH
      // The way is invalidated and the line is read from memory into the line buffer only.
      // A prefetch whose fill came back poisoned takes the same pass without the read.
      if (refetch) begin
        fill = ~op_prefetch;
        prefetch_drop = op_prefetch;
        if (hit_found) begin
          cache_write = 1'b1;
          cache_state_row[hit_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_INVALID;
        end
      end
      // CORRECTED LINE REWRITE
      // The line is read again at P5 and written back at P6 with its state unchanged. A line
      // that has left the cache since the read needs nothing.
      if (rewrite && hit_found) begin
        cmd_valid     = 1'b1;
        ctx_update    = 1'b1;
        pending_valid = 1'b1;
        pending_way   = hit_way;
      end
      // PROBE RESULT
      // Live named hosts and the requester go back as pointers, or the entry goes to broadcast.
      if (probe) begin
        dir_row_write = 1'b1;
        row_probe     = 1'b1;
      end
    end else if (!first_pass) begin
      // UPDATE PASS
      // Dirty snoop data or a whole WriteBack line goes into the cache. Merged writes that
      // miss go around the cache to memory, and so does a whole line of a class pass whose
      // request allocated nothing or whose mask is empty. A pass whose allowed ways are all
      // pending waits for one, as before masks.
      if (hit_found) begin
        cmd_valid = 1'b1;
        ctx_update = 1'b1;
        pending_valid = 1'b1;
        pending_way = hit_way;
        cache_write = 1'b1;
        cache_state_row[hit_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_DIRTY;
      end else if (merge || (class_pass && (no_allocate_flag || mask_empty))) begin
        ctx_around  = 1'b1;
        uses_victim = 1'b1;
      end else if (victim_found) begin
        allocate = 1'b1;
        cache_write = 1'b1;
        pending_valid = 1'b1;
        pending_way = victim_way;
        cmd_valid = 1'b1;
        cmd_victim = 1'b1;
        ctx_update = 1'b1;
        cache_state_row[victim_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_DIRTY;
        evict_event = victim_line_valid;
        if (victim_dirty) begin
          ctx_victim  = 1'b1;
          uses_victim = 1'b1;
        end
      end else begin
        replay = 1'b1;
      end
    end

    if (!ecc_replay && cache_write && !keep_rrpv) begin
      rrpv_row = rrpv_next;
    end

    // An unused prefetch is the next victim of its set. A prefetch that drops writes no row.
    if (first_pass && op_prefetch && !ecc_replay) begin
      rrpv_row[victim_way*RRPV_W+:RRPV_W] = 2'd3;
    end

    // A prefetch never replays. A corrected entry is written and the prefetch is dropped.
    if (first_pass && op_prefetch && ecc_replay) begin
      replay        = 1'b0;
      prefetch_drop = 1'b1;
    end
  end

  // The directory's way is selected after the branches, because its victim search settles
  // after every branch condition.
  assign record_way = record_dir ? dir_record_way : record_early;

  // The victim way and its dirty state also settle late, so they join the command way last.
  assign cmd_way = (cmd_victim || (cmd_dirty && victim_dirty)) ? victim_way : cmd_early;

  // NO ALLOCATION
  // A first pass that misses under an empty mask. It reads no directory output, to keep it off
  // the directory decision's path, so a replay or a rerun raises it too. Those passes make no
  // cache decision, and P4 drops the flag for them.
  assign no_allocate = first_pass & ~evict & ~hit_found & mask_empty & (op_read | op_write_back);

  // CACHE TAG ROW
  // Only an allocated victim way takes the new tag. The way select is registered apart from
  // the row and applied at P4, because the allocate decision waits on the directory.
  localparam [CACHE_WAYS-1:0] FIRST_CACHE_WAY = 1;

  assign cache_key_ways = allocate ? (FIRST_CACHE_WAY << victim_way) : {CACHE_WAYS{1'b0}};

  integer tag_way;

  always @* begin
    cache_tag_row = cache_tag;
    if (ecc_replay) begin
      for (tag_way = 0; tag_way < CACHE_WAYS; tag_way = tag_way + 1) begin
        if (cache_tag_double[tag_way] || cache_state_bad[tag_way]) begin
          cache_tag_row[tag_way*CTAG_W+:CTAG_W] = {CTAG_W{1'b0}};
        end else begin
          cache_tag_row[tag_way*CTAG_W+:CTAG_W] = cache_tag_corrected[tag_way*CTAG_W+:CTAG_W];
        end
      end
    end
  end

  // DIRECTORY ROW
  // Every way takes its own entry from the directory, so the match picks only at the end.
  // A first pass writes its next entry, also after a lost state, unless it starts a probe.
  // A full set writes nothing, and the directory's row already leaves it out.
  // The row below leaves the next entries out. P4 puts them in after its registers, where
  // dir_next_write selects them, so the directory decision does not drive the wide row select.
  wire first_row = ~ecc_replay & first_pass & ~evict & ~op_prefetch;

  assign dir_next_write = {DIR_WAYS{first_row}} & dir_row_way &
      ~({DIR_WAYS{op_read_shared}} & dir_row_probe);
  assign dir_next_state = dir_row_state;
  assign dir_next_pointers = dir_row_pointers;

  wire [DIR_WAYS-1:0] record_way_bit = {{(DIR_WAYS - 1) {1'b0}}, 1'b1} << op_record_way;
  integer row_way;

  always @* begin
    for (row_way = 0; row_way < DIR_WAYS; row_way = row_way + 1) begin
      dir_keep[row_way] = dir_state_double[row_way];
      dir_state_row[row_way*DSTATE_W+:DSTATE_W] = dir_state[row_way*DSTATE_W+:DSTATE_W];
      dir_pointers_row[row_way*POINTER_W+:POINTER_W] = dir_pointers[row_way*POINTER_W+:POINTER_W];
      dir_tag_row[row_way*DTAG_W+:DTAG_W] = dir_tag[row_way*DTAG_W+:DTAG_W];
      if (ecc_replay) begin
        dir_keep[row_way] = (dir_logged_way != row_way[DWAY_W-1:0]);
        if (dir_tag_double[row_way]) begin
          dir_state_row[row_way*DSTATE_W+:DSTATE_W] = `DMSC_DIR_I;
          dir_pointers_row[row_way*POINTER_W+:POINTER_W] = {POINTER_W{1'b0}};
          dir_tag_row[row_way*DTAG_W+:DTAG_W] = {DTAG_W{1'b0}};
        end else begin
          dir_state_row[row_way*DSTATE_W+:DSTATE_W] =
              dir_state_corrected[row_way*DSTATE_W+:DSTATE_W];
          dir_pointers_row[row_way*POINTER_W+:POINTER_W] =
              dir_pointers_corrected[row_way*POINTER_W+:POINTER_W];
          dir_tag_row[row_way*DTAG_W+:DTAG_W] = dir_tag_corrected[row_way*DTAG_W+:DTAG_W];
        end
      end else if (row_held && record_way_bit[row_way]) begin
        dir_keep[row_way] = 1'b0;
        dir_state_row[row_way*DSTATE_W+:DSTATE_W] = `DMSC_DIR_I;
        dir_pointers_row[row_way*POINTER_W+:POINTER_W] = {POINTER_W{1'b0}};
      end else if (row_probe && record_way_bit[row_way]) begin
        dir_keep[row_way] = 1'b0;
        dir_state_row[row_way*DSTATE_W+:DSTATE_W] = probe_state;
        dir_pointers_row[row_way*POINTER_W+:POINTER_W] = probe_pointers;
      end
    end
  end

  assign broadcast = (reserve ? (held_live & held_broadcast) : dir_broadcast) & ~replay &
      ~(first_pass & op_prefetch);
  assign evict_way = evict_defer ? defer_way : dir_evict_way;
  assign evict_targets = evict_defer ? {HOSTS{1'b0}} : dir_evict_targets;
  assign evict_owner = dir_evict_owner & ~evict_defer;
  assign evict_broadcast = dir_evict_broadcast & ~evict_defer;
  assign reserve_way = op_record_way;

  // LINE ADDRESS OF EACH WAY
  // The evicted way's address is picked at P4, after the register, so the eviction address
  // does not wait on the victim search.
  genvar la_way;
  generate
    for (la_way = 0; la_way < DIR_WAYS; la_way = la_way + 1) begin : g_way_la
      assign dir_way_la[la_way*LA_W+:LA_W] = line_of_key(
          {dir_tag[la_way*DTAG_W+:DTAG_W], dir_set}, DSET_W, slice_index
      );
    end
  endgenerate

endmodule
