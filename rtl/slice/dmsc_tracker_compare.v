// Address compares of the trackers against a request at P1 and P2 and against a victim line at P4 and P5.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tracker_compare #(
    parameter SLICES     = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS   = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS   = `DMSC_CFG_DIR_SETS,
    parameter TRACKERS   = `DMSC_CFG_TRACKERS
) (
    input clk,
    input rst,

    // ENTRY STATE
    input [                   TRACKERS-1:0] valid,
    input [                   TRACKERS-1:0] fresh,
    input [                   TRACKERS-1:0] chained,
    input [                   TRACKERS-1:0] tail,
    input [                   TRACKERS-1:0] complete,
    input [                   TRACKERS-1:0] pending_valid,
    input [                   TRACKERS-1:0] prefetch,
    input [                   TRACKERS-1:0] takeable,
    input [                   TRACKERS-1:0] record_valid,
    input [                   TRACKERS-1:0] hold_valid,
    input [TRACKERS*$clog2(CACHE_WAYS)-1:0] pending_way,
    input [  TRACKERS*$clog2(DIR_WAYS)-1:0] record_way,
    input [  TRACKERS*$clog2(DIR_WAYS)-1:0] hold_way,
    input [        TRACKERS*`DMSC_LA_W-1:0] la,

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

    // VICTIM LINE TAIL, P4 TO P5
    input                         evict_alloc_valid,
    input                         evict_alloc_defer,
    input  [$clog2(TRACKERS)-1:0] evict_alloc_index,
    input  [      `DMSC_LA_W-1:0] evict_alloc_la,
    output                        settle_valid,
    output [$clog2(TRACKERS)-1:0] settle_index,
    output                        victim_found,
    output [$clog2(TRACKERS)-1:0] victim_tail_index,
    output                        settle_wait
);

  localparam TRACKER_W = $clog2(TRACKERS);
  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam DWAY_W = $clog2(DIR_WAYS);
  localparam LA_W = `DMSC_LA_W;

  // ADDRESS COMPARE
  // Equality is registered at P1 and qualified with the current chain and record state at
  // P2. Entries allocated between the two halves are masked, since their old address was
  // compared.
  reg [TRACKERS-1:0] line_equal_reg;
  reg [TRACKERS-1:0] cache_set_equal_reg;
  reg [TRACKERS-1:0] dir_set_equal_reg;
  integer entry;

  always @(posedge clk) begin
    if (p1_valid) begin
      for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
        line_equal_reg[entry] <= (la[entry*LA_W+:LA_W] == p1_la);
        cache_set_equal_reg[entry] <= (la[entry*LA_W+SET_LSB+:CSET_W] == p1_la[SET_LSB+:CSET_W]);
        dir_set_equal_reg[entry] <= (la[entry*LA_W+SET_LSB+:DSET_W] == p1_la[SET_LSB+:DSET_W]);
      end
    end
  end

  wire [  TRACKERS-1:0] chain_match = line_equal_reg & chained & tail & ~fresh;
  wire [  TRACKERS-1:0] pending_match = cache_set_equal_reg & pending_valid & ~fresh;
  wire [  TRACKERS-1:0] record_match = dir_set_equal_reg & record_valid & ~fresh;
  // A held way stays open only to the victim line that the eviction tracker is ordered on.
  wire [  TRACKERS-1:0] hold_match = dir_set_equal_reg & hold_valid & ~fresh;
  wire [  TRACKERS-1:0] hold_other = hold_match & ~line_equal_reg;
  reg  [CACHE_WAYS-1:0] pending_mask;
  reg  [CACHE_WAYS-1:0] prefetch_pending_mask;
  reg  [  DIR_WAYS-1:0] record_mask;
  reg  [  DIR_WAYS-1:0] held_mask;
  reg  [  DIR_WAYS-1:0] held_other_mask;

  always @* begin
    pending_mask = {CACHE_WAYS{1'b0}};
    prefetch_pending_mask = {CACHE_WAYS{1'b0}};
    record_mask  = {DIR_WAYS{1'b0}};
    held_mask    = {DIR_WAYS{1'b0}};
    held_other_mask = {DIR_WAYS{1'b0}};
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      if (pending_match[entry]) begin
        pending_mask = pending_mask |
            ({{(CACHE_WAYS - 1) {1'b0}}, 1'b1} << pending_way[entry*CWAY_W+:CWAY_W]);
      end
      if (pending_match[entry] && prefetch[entry]) begin
        prefetch_pending_mask = prefetch_pending_mask |
            ({{(CACHE_WAYS - 1) {1'b0}}, 1'b1} << pending_way[entry*CWAY_W+:CWAY_W]);
      end
      if (record_match[entry]) begin
        record_mask = record_mask |
            ({{(DIR_WAYS - 1) {1'b0}}, 1'b1} << record_way[entry*DWAY_W+:DWAY_W]);
      end
      if (hold_match[entry]) begin
        held_mask = held_mask | ({{(DIR_WAYS - 1) {1'b0}}, 1'b1} << hold_way[entry*DWAY_W+:DWAY_W]);
      end
      if (hold_other[entry]) begin
        held_other_mask = held_other_mask |
            ({{(DIR_WAYS - 1) {1'b0}}, 1'b1} << hold_way[entry*DWAY_W+:DWAY_W]);
      end
    end
  end

  dmsc_onehot_encode #(
      .N(TRACKERS)
  ) u_chain_encode (
      .onehot(chain_match),
      .index (p2_chain_index)
  );

  // VICTIM LINE TAIL, P4 AND P5
  // A deferred eviction tracker is allocated at P4 still waiting, and settles at P5 behind the
  // tail of its victim line's chain. The address compare is registered at P4. A tail that
  // completes at P4 hands its record over at P5. The set conflict check keeps P2 ordering on
  // that directory set out of both cycles.
  reg                  settle_valid_reg;
  reg  [TRACKER_W-1:0] settle_index_reg;
  reg  [ TRACKERS-1:0] victim_equal_reg;
  reg  [ TRACKERS-1:0] victim_done_reg;
  wire                 settle_start = evict_alloc_valid & evict_alloc_defer;

  always @(posedge clk) begin
    if (rst) begin
      settle_valid_reg <= 1'b0;
    end else begin
      settle_valid_reg <= settle_start;
    end
  end

  always @(posedge clk) begin
    if (settle_start) begin
      settle_index_reg <= evict_alloc_index;
      victim_done_reg  <= complete & chained & tail;
      for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
        victim_equal_reg[entry] <= (la[entry*LA_W+:LA_W] == evict_alloc_la);
      end
    end
  end

  wire [ TRACKERS-1:0] victim_tail_match = victim_equal_reg &
      ((valid & chained & tail & ~fresh) | victim_done_reg);

  dmsc_onehot_encode #(
      .N(TRACKERS)
  ) u_victim_encode (
      .onehot(victim_tail_match),
      .index (victim_tail_index)
  );

  wire victim_done = victim_done_reg[victim_tail_index];

  assign victim_found        = |victim_tail_match;
  assign settle_wait         = victim_found & ~victim_done;
  assign settle_valid        = settle_valid_reg;
  assign settle_index        = settle_index_reg;

  // P2 RESULTS
  assign p2_chain_hit        = |chain_match;
  assign p2_chain_takeable   = |(chain_match & takeable);
  assign p2_takeable_tail    = chain_match & takeable;
  assign p2_prefetch_pending = prefetch_pending_mask;
  assign p2_cache_pending    = pending_mask;
  assign p2_dir_recorded     = record_mask | held_other_mask;
  assign p2_dir_held         = held_mask;

endmodule
