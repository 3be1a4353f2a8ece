// P3 decision of maintenance passes: set scans and line actions, over the request decision.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tag_decide_maint #(
    parameter HOSTS = `DMSC_CFG_HOSTS,
    parameter POINTERS = `DMSC_CFG_POINTERS,
    parameter SLICES = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS = `DMSC_CFG_DIR_SETS,
    parameter SCAN_WAYS = (CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS,
    parameter POINTER_W = (POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
        HOSTS
    ) : 1) + 1)
) (
    input [`DMSC_SLICE_ID_W-1:0] slice_index,

    // MODE
    input [                 `DMSC_MAINT_OP_W-1:0] mode_op,
    input                                         mode_cache,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] mode_host,
    input [                       `DMSC_LA_W-1:0] mode_start_la,
    input [                       `DMSC_LA_W-1:0] mode_end_la,
    input [                            HOSTS-1:0] host_enable,

    // PASS
    input                                         maint,      // maintenance first pass or scan
    input                                         scan,
    input                                         forget,     // a removed requester leaves
    input                                         request,    // first pass of a request
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] requester,
    input [                       `DMSC_LA_W-1:0] la,

    // ROWS
    input [                                CACHE_WAYS-1:0] cache_match,
    input [             CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] cache_state,
    input [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] cache_tag,
    input [                                CACHE_WAYS-1:0] cache_single,
    input [                                CACHE_WAYS-1:0] cache_tag_double,
    input [                                CACHE_WAYS-1:0] cache_state_double,
    input [                   CACHE_WAYS*`DMSC_RRPV_W-1:0] rrpv,
    input [                                CACHE_WAYS-1:0] cache_pending,
    input                                                  dir_match_found,
    input [                                  DIR_WAYS-1:0] dir_match_lowest,
    input [                          $clog2(DIR_WAYS)-1:0] dir_match_index,
    input [                DIR_WAYS*`DMSC_DIR_STATE_W-1:0] dir_state,
    input [                        DIR_WAYS*POINTER_W-1:0] dir_pointers,
    input [    DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] dir_tag,
    input [                                  DIR_WAYS-1:0] dir_single,
    input [                                  DIR_WAYS-1:0] dir_tag_double,
    input [                                  DIR_WAYS-1:0] dir_state_double,

    // REQUEST DECISION
    input                                                  base_replay,
    input                                                  base_rerun,
    input [                                     HOSTS-1:0] base_targets,
    input                                                  base_snoop_data,
    input                                                  base_broadcast,
    input                                                  base_fill,
    input                                                  base_read_data,
    input                                                  base_write_data,
    input                                                  base_rsp_valid,
    input                                                  base_ack,
    input                                                  base_record_valid,
    input [                          $clog2(DIR_WAYS)-1:0] base_record_way,
    input                                                  base_pending_valid,
    input                                                  base_evict_alloc,
    input                                                  base_defer,
    input                                                  base_probe_start,
    input                                                  base_reserve,
    input                                                  base_cache_write,
    input [             CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] base_cache_state_row,
    input [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] base_cache_tag_row,
    input [                                CACHE_WAYS-1:0] base_cache_key_ways,
    input [                                CACHE_WAYS-1:0] base_cache_keep,
    input [                   CACHE_WAYS*`DMSC_RRPV_W-1:0] base_rrpv_row,
    input                                                  base_dir_row_write,
    input [                DIR_WAYS*`DMSC_DIR_STATE_W-1:0] base_dir_state_row,
    input [                        DIR_WAYS*POINTER_W-1:0] base_dir_pointers_row,
    input [    DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] base_dir_tag_row,
    input [                                  DIR_WAYS-1:0] base_dir_keep,
    input [                                  DIR_WAYS-1:0] base_next_write,
    input [                DIR_WAYS*`DMSC_DIR_STATE_W-1:0] base_next_state,
    input [                        DIR_WAYS*POINTER_W-1:0] base_next_pointers,
    input [                                  DIR_WAYS-1:0] base_next_snoops,
    input                                                  base_cmd_valid,
    input [                        $clog2(CACHE_WAYS)-1:0] base_cmd_way,
    input                                                  base_ctx_read,
    input                                                  base_ctx_victim,
    input [                                `DMSC_LA_W-1:0] base_ctx_victim_la,
    input                                                  base_ctx_update,
    input                                                  base_ctx_around,
    input                                                  base_bypass_ok,
    input                                                  base_uses_victim,
    input                                                  base_hit_event,
    input                                                  base_miss_event,
    input                                                  base_evict_event,
    input [                                           3:0] base_ecc_type,
    input                                                  base_ecc_directory,
    input [                                           3:0] base_ecc_way,

    // DECISION
    output reg                                                  replay,
    output reg                                                  rerun,
    output reg [                                     HOSTS-1:0] targets,
    output reg                                                  snoop_data,
    output reg                                                  broadcast,
    output reg                                                  fill,
    output reg                                                  read_data,
    output reg                                                  write_data,
    output reg                                                  rsp_valid,
    output reg                                                  ack,
    output reg                                                  record_valid,
    output     [                          $clog2(DIR_WAYS)-1:0] record_way,
    output reg                                                  pending_valid,
    output reg                                                  evict_alloc,
    output reg                                                  defer,
    output reg                                                  probe_start,
    output reg                                                  reserve,
    output reg                                                  poison,
    output                                                      owner,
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
    output     [                                  DIR_WAYS-1:0] dir_next_ways,
    output     [                                  DIR_WAYS-1:0] dir_outcome_write,
    output reg [                DIR_WAYS*`DMSC_DIR_STATE_W-1:0] dir_outcome_state,
    output reg [                        DIR_WAYS*POINTER_W-1:0] dir_outcome_pointers,
    output reg                                                  cmd_valid,
    output reg [                        $clog2(CACHE_WAYS)-1:0] cmd_way,
    output reg                                                  ctx_read,
    output reg                                                  ctx_victim,
    output reg [                                `DMSC_LA_W-1:0] ctx_victim_la,
    output reg                                                  ctx_update,
    output reg                                                  ctx_around,
    output reg                                                  bypass_ok,
    output reg                                                  uses_victim,
    output reg                                                  hit_event,
    output reg                                                  miss_event,
    output reg                                                  evict_event,
    output reg [                                           3:0] ecc_type,
    output reg                                                  ecc_directory,
    output reg [                                           3:0] ecc_way,

    // SCAN RESULT
    output                            scan_retry,
    output [           SCAN_WAYS-1:0] scan_ways,
    output [SCAN_WAYS*`DMSC_LA_W-1:0] scan_la
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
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
  localparam VECTOR_MODE = (POINTERS >= HOSTS);
  localparam SLOT_W = HOST_W + 1;
  localparam SLOTS = VECTOR_MODE ? 1 : POINTERS;
  localparam PAD_W = POINTER_W + HOSTS;
  localparam [3:0] ERROR_STATE = 4'd5;

  `include "slice/dmsc_log_way.vh"
  `include "slice/dmsc_line_split.vh"

  // POINTER FIELD
  function [HOSTS-1:0] host_bit;
    input [HOST_W-1:0] host;
    begin
      host_bit = {{(HOSTS - 1) {1'b0}}, 1'b1} << host;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function [HOSTS-1:0] expand;
    input [POINTER_W-1:0] pointers;
    integer slot;
    reg [PAD_W-1:0] padded;
    reg [SLOT_W-1:0] entry;
    begin
      padded = {{HOSTS{1'b0}}, pointers};
      if (VECTOR_MODE) begin
        expand = padded[HOSTS-1:0];
      end else begin
        expand = {HOSTS{1'b0}};
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          entry = padded[slot*SLOT_W+:SLOT_W];
          if (entry[HOST_W]) expand = expand | host_bit(entry[HOST_W-1:0]);
        end
      end
    end
  endfunction

  function [POINTER_W-1:0] remove;
    input [POINTER_W-1:0] pointers;
    input [HOST_W-1:0] host;
    integer slot;
    reg [PAD_W-1:0] padded;
    begin
      padded = {{HOSTS{1'b0}}, pointers};
      if (VECTOR_MODE) begin
        padded = {{POINTER_W{1'b0}}, padded[HOSTS-1:0] & ~host_bit(host)};
      end else begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (padded[slot*SLOT_W+:SLOT_W] == {1'b1, host}) begin
            padded[slot*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
          end
        end
      end
      remove = padded[POINTER_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [CSET_W-1:0] cache_set = la[SET_LSB+:CSET_W];
  wire [DSET_W-1:0] dir_set = la[SET_LSB+:DSET_W];
  wire op_flush = (mode_op == `DMSC_MAINT_FLUSH);
  wire op_invalidate = (mode_op == `DMSC_MAINT_INVALIDATE);
  wire op_remove = (mode_op == `DMSC_MAINT_REMOVE);
  wire op_range = op_flush | op_invalidate;

  // ECC
  // A pass that finds an error to correct takes the request decision, which writes the
  // corrected set and replays.
  wire [CACHE_WAYS-1:0] cache_fix = cache_single & ~cache_tag_double & ~cache_state_double;
  wire [DIR_WAYS-1:0] dir_fix = dir_single & ~dir_tag_double & ~dir_state_double;
  wire ecc_replay = (|cache_fix) | (|cache_tag_double) | (|(cache_state_double &
      ~cache_tag_double)) | (|dir_fix) | (|dir_tag_double);
  wire take = maint & ~ecc_replay;

  // SCAN
  // A scan marks the ways whose line wants an action in this walk, in range where the
  // command has one. An entry whose state code is lost always wants one.
  reg [SCAN_WAYS-1:0] want;
  reg [SCAN_WAYS*LA_W-1:0] row_la;
  reg [LA_W-1:0] way_la;
  reg [DSTATE_W-1:0] way_dir_state;
  reg [LSTATE_W-1:0] way_line_state;
  reg way_in_range;
  integer way;

  always @* begin
    want   = {SCAN_WAYS{1'b0}};
    row_la = {(SCAN_WAYS * LA_W) {1'b0}};
    for (way = 0; way < SCAN_WAYS; way = way + 1) begin
      way_la = {LA_W{1'b0}};
      way_dir_state = `DMSC_DIR_I;
      way_line_state = `DMSC_LINE_INVALID;
      if (mode_cache && way < CACHE_WAYS) begin
        way_la = line_of_key({cache_tag[way*CTAG_W+:CTAG_W], cache_set}, CSET_W, slice_index);
        way_line_state = cache_state[way*LSTATE_W+:LSTATE_W];
      end else if (!mode_cache && way < DIR_WAYS) begin
        way_la = line_of_key({dir_tag[way*DTAG_W+:DTAG_W], dir_set}, DSET_W, slice_index);
        way_dir_state = dir_state[way*DSTATE_W+:DSTATE_W];
      end
      way_in_range = (way_la >= mode_start_la) & (way_la <= mode_end_la);
      row_la[way*LA_W+:LA_W] = way_la;
      if (mode_cache && way < CACHE_WAYS) begin
        want[way] = op_range & way_in_range & ((way_line_state == `DMSC_LINE_DIRTY) |
            (op_invalidate & (way_line_state != `DMSC_LINE_INVALID)));
      end else if (!mode_cache && way < DIR_WAYS) begin
        if (dir_tag_double[way]) begin
          want[way] = 1'b0;
        end else if (dir_state_double[way]) begin
          want[way] = ~op_range | way_in_range;
        end else if (op_remove) begin
          want[way] = (way_dir_state != `DMSC_DIR_I) &
              (way_dir_state != `DMSC_DIR_BROADCAST) &
              (|(expand(dir_pointers[way*POINTER_W+:POINTER_W]) & host_bit(mode_host)));
        end else begin
          want[way] = way_in_range & ((way_dir_state == `DMSC_DIR_EXCLUSIVE) |
              (op_invalidate & (way_dir_state != `DMSC_DIR_I)));
        end
      end
    end
  end

  assign scan_retry = ecc_replay;
  assign scan_ways  = ecc_replay ? {SCAN_WAYS{1'b0}} : want;
  assign scan_la    = row_la;

  // LINE ACTION
  wire [CWAY_W-1:0] hit_way;
  wire hit_found;
  wire [DWAY_W-1:0] entry_way = dir_match_index;
  wire entry_found = dir_match_found;

  dmsc_priority_encode #(
      .N(CACHE_WAYS)
  ) u_hit_encode (
      .request(cache_match),
      .index  (hit_way),
      .found  (hit_found)
  );

  wire [LSTATE_W-1:0] hit_state = cache_state[hit_way*LSTATE_W+:LSTATE_W];
  wire hit_dirty = hit_found & (hit_state == `DMSC_LINE_DIRTY);
  wire hit_pending = hit_found & cache_pending[hit_way];
  wire [DSTATE_W-1:0] entry_state = entry_found ? dir_state[entry_way*DSTATE_W+:DSTATE_W] :
      `DMSC_DIR_I;
  wire entry_lost = entry_found & dir_state_double[entry_way];
  wire [POINTER_W-1:0] entry_pointers = dir_pointers[entry_way*POINTER_W+:POINTER_W];
  wire [HOSTS-1:0] entry_holders = expand(entry_pointers);
  wire [POINTER_W-1:0] entry_without = remove(entry_pointers, mode_host);
  wire entry_exclusive = (entry_state == `DMSC_DIR_EXCLUSIVE);
  wire entry_broadcast = (entry_state == `DMSC_DIR_BROADCAST);
  wire entry_live = (entry_state != `DMSC_DIR_I);
  wire host_named = entry_found & (|(entry_holders & host_bit(mode_host)));
  wire [POINTER_W-1:0] requester_without = remove(entry_pointers, requester);
  wire requester_named = |(entry_holders & host_bit(requester));

  // The snoops of this pass go to an exclusive owner, whose answer may carry the only data.
  assign owner = entry_found & ~entry_lost & entry_exclusive;

  // A request from a removed host completes without changing the directory.
  wire requester_removed = request & ~ecc_replay & ~host_enable[requester];
  reg entry_cleared;  // this pass turns the entry to I
  reg record_entry;  // the record is the line's own entry

  // SNOOP OUTCOME OF A REMOVED REQUESTER
  // The snoops of such a request still go out, so when it snoops, its entry is written as
  // the request would leave it, without the requester. An entry left unwritten would keep
  // naming an owner that the request's SnpInv has invalidated. A request that snoops
  // nobody leaves the entry as it is, so an owner's entry stays for the walk to poison.
  // A lost entry is written to I as for any request, so that the rerun finds it in I and
  // completes instead of invalidating every host again. Every way forms its outcome from
  // the entry the request would leave there, and the match picks one at the end. P4 writes
  // the outcome over the row as read, because the way's write settles late, after the
  // directory's allocation, and a row select behind it missed the clock.
  reg [DIR_WAYS-1:0] outcome_way_write;
  reg [POINTER_W-1:0] outcome_pointers;
  reg [DSTATE_W-1:0] outcome_state;
  integer outcome_way;
  wire outcome_write = |outcome_way_write;

  always @* begin
    for (outcome_way = 0; outcome_way < DIR_WAYS; outcome_way = outcome_way + 1) begin
      outcome_state = base_next_state[outcome_way*DSTATE_W+:DSTATE_W];
      outcome_pointers = remove(base_next_pointers[outcome_way*POINTER_W+:POINTER_W], requester);
      outcome_way_write[outcome_way] = dir_match_lowest[outcome_way] &
          base_next_write[outcome_way] & (dir_state_double[outcome_way] |
          (base_next_snoops[outcome_way] & (outcome_state != `DMSC_DIR_BROADCAST)));
      if (expand(outcome_pointers) == {HOSTS{1'b0}}) begin
        dir_outcome_state[outcome_way*DSTATE_W+:DSTATE_W] = `DMSC_DIR_I;
        dir_outcome_pointers[outcome_way*POINTER_W+:POINTER_W] = {POINTER_W{1'b0}};
      end else begin
        dir_outcome_state[outcome_way*DSTATE_W+:DSTATE_W] = outcome_state;
        dir_outcome_pointers[outcome_way*POINTER_W+:POINTER_W] = outcome_pointers;
      end
    end
  end

  // LINE ACTION BY WAY
  // Every way forms the entry a line action would leave if it held the line, and the
  // entry's way picks one. A line with no entry writes no way, because whatever evicted
  // its entry has already invalidated the holders.
  reg [DIR_WAYS-1:0] action_way_write;
  reg [DIR_WAYS*DSTATE_W-1:0] action_state_row;
  reg [DIR_WAYS*POINTER_W-1:0] action_pointers_row;
  reg [DSTATE_W-1:0] action_state;
  reg [POINTER_W-1:0] action_pointers;
  reg [HOSTS-1:0] action_holders;
  reg [POINTER_W-1:0] action_requester_without;
  reg [POINTER_W-1:0] action_host_without;
  reg action_lost;
  reg action_entry;
  reg action_write;
  reg action_share;
  reg action_clear;
  integer action_way;

  always @* begin
    for (action_way = 0; action_way < DIR_WAYS; action_way = action_way + 1) begin
      action_entry = dir_match_lowest[action_way];
      action_state = action_entry ? dir_state[action_way*DSTATE_W+:DSTATE_W] : `DMSC_DIR_I;
      action_pointers = dir_pointers[action_way*POINTER_W+:POINTER_W];
      action_lost = action_entry & dir_state_double[action_way];
      action_holders = expand(action_pointers);
      action_requester_without = remove(action_pointers, requester);
      action_host_without = remove(action_pointers, mode_host);
      action_write = 1'b0;
      action_share = 1'b0;
      action_clear = 1'b0;
      action_pointers_row[action_way*POINTER_W+:POINTER_W] = action_pointers;
      if (forget) begin
        action_write = action_entry & ~action_lost & (action_state != `DMSC_DIR_BROADCAST) &
            (|(action_holders & host_bit(requester)));
        action_clear = (action_state == `DMSC_DIR_EXCLUSIVE) |
            (expand(action_requester_without) == {HOSTS{1'b0}});
        action_pointers_row[action_way*POINTER_W+:POINTER_W] = action_requester_without;
      end else if (!scan && mode_cache) begin
        action_write = 1'b0;
      end else if (!scan && action_lost) begin
        action_write = 1'b1;
        action_clear = 1'b1;
      end else if (!scan && op_flush && (action_state == `DMSC_DIR_EXCLUSIVE)) begin
        action_write = 1'b1;
        action_share = 1'b1;
      end else if (!scan && op_invalidate && (action_state != `DMSC_DIR_I)) begin
        action_write = 1'b1;
        action_clear = 1'b1;
      end else if (!scan && op_remove && (action_state != `DMSC_DIR_BROADCAST)) begin
        action_write = |(action_holders & host_bit(mode_host));
        action_clear = (action_state == `DMSC_DIR_EXCLUSIVE) |
            (expand(action_host_without) == {HOSTS{1'b0}});
        action_pointers_row[action_way*POINTER_W+:POINTER_W] = action_host_without;
      end
      action_way_write[action_way] = action_write & action_entry;
      action_state_row[action_way*DSTATE_W+:DSTATE_W] = action_share ? `DMSC_DIR_SHARED :
          dir_state[action_way*DSTATE_W+:DSTATE_W];
      if (action_clear) begin
        action_state_row[action_way*DSTATE_W+:DSTATE_W] = `DMSC_DIR_I;
        action_pointers_row[action_way*POINTER_W+:POINTER_W] = {POINTER_W{1'b0}};
      end
    end
  end

  always @* begin
    // PASS THROUGH
    replay          = base_replay;
    rerun           = base_rerun;
    targets         = base_targets;
    snoop_data      = base_snoop_data;
    broadcast       = base_broadcast;
    fill            = base_fill;
    read_data       = base_read_data;
    write_data      = base_write_data;
    rsp_valid       = base_rsp_valid;
    ack             = base_ack;
    record_valid    = base_record_valid;
    record_entry    = 1'b0;
    pending_valid   = base_pending_valid;
    evict_alloc     = base_evict_alloc;
    defer           = base_defer;
    probe_start     = base_probe_start;
    reserve         = base_reserve;
    poison          = 1'b0;
    entry_cleared   = 1'b0;
    cache_write     = base_cache_write;
    cache_state_row = base_cache_state_row;
    cache_tag_row   = base_cache_tag_row;
    cache_keep      = base_cache_keep;
    rrpv_row        = base_rrpv_row;
    dir_row_write   = base_dir_row_write;
    cmd_valid       = base_cmd_valid;
    cmd_way         = base_cmd_way;
    ctx_read        = base_ctx_read;
    ctx_victim      = base_ctx_victim;
    ctx_victim_la   = base_ctx_victim_la;
    ctx_update      = base_ctx_update;
    ctx_around      = base_ctx_around;
    bypass_ok       = base_bypass_ok;
    uses_victim     = base_uses_victim;
    hit_event       = base_hit_event;
    miss_event      = base_miss_event;
    evict_event     = base_evict_event;
    ecc_type        = base_ecc_type;
    ecc_directory   = base_ecc_directory;
    ecc_way         = base_ecc_way;

    if (requester_removed) begin
      dir_row_write = outcome_write;
      evict_alloc   = 1'b0;
      probe_start   = 1'b0;
    end

    if (take) begin
      // NO EFFECT UNLESS CHOSEN BELOW
      replay          = 1'b0;
      rerun           = 1'b0;
      targets         = {HOSTS{1'b0}};
      snoop_data      = 1'b0;
      broadcast       = 1'b0;
      fill            = 1'b0;
      read_data       = 1'b0;
      write_data      = 1'b0;
      rsp_valid       = 1'b0;
      ack             = 1'b0;
      record_valid    = 1'b0;
      pending_valid   = 1'b0;
      evict_alloc     = 1'b0;
      defer           = 1'b0;
      probe_start     = 1'b0;
      reserve         = 1'b0;
      cache_write     = 1'b0;
      cache_state_row = cache_state;
      cache_tag_row   = cache_tag;
      cache_keep      = {CACHE_WAYS{1'b0}};
      rrpv_row        = rrpv;
      dir_row_write   = 1'b0;
      cmd_valid       = 1'b0;
      cmd_way         = hit_way;
      ctx_read        = 1'b0;
      ctx_victim      = 1'b0;
      ctx_victim_la   = la;
      ctx_update      = 1'b0;
      ctx_around      = 1'b0;
      bypass_ok       = 1'b0;
      uses_victim     = 1'b0;
      hit_event       = 1'b0;
      miss_event      = 1'b0;
      evict_event     = 1'b0;
      ecc_type        = 4'd0;
      ecc_directory   = 1'b0;
      ecc_way         = 4'd0;

      if (forget) begin
        // REQUESTER FORGOTTEN
        // A shared request of a removed host ends as if it had not changed the entry. An
        // exclusive grant may have reached the host and been written, so its line is poisoned.
        if (entry_found && !entry_lost && !entry_broadcast && requester_named) begin
          dir_row_write = 1'b1;
          entry_cleared = entry_exclusive | (expand(requester_without) == {HOSTS{1'b0}});
          poison = entry_exclusive;
        end
      end else if (!scan && mode_cache && hit_pending) begin
        // A way still waiting for data is tried again.
        replay = 1'b1;
      end else if (!scan && mode_cache) begin
        // CACHE LINE
        // A dirty line goes to memory from the data array read, then stays clean or goes.
        if (hit_dirty && (op_flush || op_invalidate)) begin
          cmd_valid = 1'b1;
          ctx_victim = 1'b1;
          uses_victim = 1'b1;
          cache_write = 1'b1;
          cache_state_row[hit_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_CLEAN;
        end
        if (hit_found && op_invalidate) begin
          cache_write = 1'b1;
          evict_event = 1'b1;
          cache_state_row[hit_way*LSTATE_W+:LSTATE_W] = `DMSC_LINE_INVALID;
        end
      end else if (!scan && entry_lost) begin
        // LOST ENTRY
        // Every enabled host is invalidated and the entry goes to I.
        targets = host_enable;
        broadcast = 1'b1;
        entry_cleared = 1'b1;
        dir_row_write = 1'b1;
        ecc_type = ERROR_STATE;
        ecc_directory = 1'b1;
        ecc_way = log_dir_way(entry_way);
      end else if (!scan && op_flush && entry_exclusive) begin
        // FLUSH ENTRY
        // The owner is downgraded and stays named as a sharer whatever it answers.
        targets = entry_holders;
        snoop_data = 1'b1;
        record_valid = 1'b1;
        record_entry = 1'b1;
        dir_row_write = 1'b1;
      end else if (!scan && op_invalidate && entry_live) begin
        // INVALIDATE ENTRY
        targets = entry_broadcast ? host_enable : entry_holders;
        broadcast = entry_broadcast;
        entry_cleared = 1'b1;
        dir_row_write = 1'b1;
      end else if (!scan && op_remove && !entry_broadcast && host_named) begin
        // REMOVED HOST
        // A line the host owned may have been dirty, so it is poisoned by an update pass.
        dir_row_write = 1'b1;
        if (entry_exclusive || (expand(entry_without) == {HOSTS{1'b0}})) begin
          entry_cleared = 1'b1;
        end else begin
          record_valid = 1'b1;
          record_entry = 1'b1;
        end
        poison = entry_exclusive;
      end

      // RECORD OF A LIVE ENTRY
      // A line pass that leaves its entry live keeps it recorded until the tracker ends,
      // because a directory eviction of an unrecorded way would start a second chain on
      // the line.
      if (!scan && entry_found && !entry_lost && entry_live && !entry_cleared) begin
        record_valid = 1'b1;
        record_entry = 1'b1;
      end
    end
  end

  // The request decision's way arrives last, so it meets the entry's way in the final select.
  assign record_way = record_entry ? entry_way : base_record_way;

  // TAG AND NEXT ENTRY SELECTS
  // The rows leave out the new tags and the directory's next entries, which P4 puts in after
  // its registers. A line action or a removed requester writes neither.
  assign cache_key_ways = take ? {CACHE_WAYS{1'b0}} : base_cache_key_ways;
  assign dir_next_ways = base_next_write & ~{DIR_WAYS{take | requester_removed}};

  // DIRECTORY ROW
  // A line action or a removed requester writes only its chosen way over the row as read.
  // A removed requester's way is written at P4.
  assign dir_outcome_write = {DIR_WAYS{requester_removed & ~take}} & outcome_way_write;

  integer row_way;

  always @* begin
    dir_state_row    = base_dir_state_row;
    dir_pointers_row = base_dir_pointers_row;
    dir_tag_row      = base_dir_tag_row;
    dir_keep         = base_dir_keep;
    if (take || requester_removed) begin
      dir_state_row    = dir_state;
      dir_pointers_row = dir_pointers;
      dir_tag_row      = dir_tag;
      dir_keep         = dir_state_double;
      for (row_way = 0; row_way < DIR_WAYS; row_way = row_way + 1) begin
        if (take && action_way_write[row_way]) begin
          dir_keep[row_way] = 1'b0;
          dir_state_row[row_way*DSTATE_W+:DSTATE_W] = action_state_row[row_way*DSTATE_W+:DSTATE_W];
          dir_pointers_row[row_way*POINTER_W+:POINTER_W] =
              action_pointers_row[row_way*POINTER_W+:POINTER_W];
        end
      end
    end
  end

endmodule
