// Tag pipeline P0: conflict check, resource reservation, source select and the P1 registers.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tag_issue #(
    parameter HOSTS          = `DMSC_CFG_HOSTS,
    parameter SLICES         = `DMSC_CFG_SLICES,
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
    input init_done,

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
    input                                          s_cont_rewrite,
    input                                          s_cont_probe,
    input                                          s_cont_poison,
    input                                          s_cont_forget,
    input  [                            HOSTS-1:0] s_cont_live,

    // MAINTENANCE SHARE
    input                         s_maint_valid,
    output                        s_maint_ready,
    input                         s_maint_scan,
    input  [$clog2(TRACKERS)-1:0] s_maint_tracker,
    input  [      `DMSC_LA_W-1:0] s_maint_la,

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

    // RESOURCES
    input                            victim_available,
    output                           victim_reserve,
    input  [     EVICT_TRACKERS-1:0] evict_free,
    input  [     EVICT_TRACKERS-1:0] evict_held,
    input  [$clog2(BWQ_SLOTS+1)-1:0] bwq_free,

    // LATER STAGES
    input                          p2_valid,
    input                          p2_hold,
    input                          p2_prefetch,
    input [  $clog2(TRACKERS)-1:0] p2_tracker,
    input [$clog2(CACHE_SETS)-1:0] p2_cache_set,
    input [  $clog2(DIR_SETS)-1:0] p2_dir_set,
    input                          p2_kind,
    input                          p2_evict_claim,
    input                          p3_valid,
    input                          p3_hold,
    input                          p3_prefetch,
    input [  $clog2(TRACKERS)-1:0] p3_tracker,
    input [$clog2(CACHE_SETS)-1:0] p3_cache_set,
    input [  $clog2(DIR_SETS)-1:0] p3_dir_set,
    input                          p3_kind,
    input                          p3_evict_claim,
    input                          token_release,
    input                          p4_valid,
    input                          p4_evict_claim,
    input                          p4_evict_defer,
    input                          p4_update,
    input                          p5_valid,
    input                          p5_update,
    input                          p6_valid,
    input                          p6_update,
    input                          p7_valid,
    input                          p7_update,

    // P1 OPERATION
    output                                         p1_valid,
    output                                         p1_kind,
    output [                 $clog2(TRACKERS)-1:0] p1_tracker,
    output [                   `DMSC_REQ_OP_W-1:0] p1_op,
    output                                         p1_evict,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] p1_host,
    output [                       `DMSC_LA_W-1:0] p1_la,
    output                                         p1_new,
    output                                         p1_record_valid,
    output [                 $clog2(DIR_WAYS)-1:0] p1_record_way,
    output                                         p1_merge,
    output                                         p1_refetch,
    output                                         p1_rewrite,
    output                                         p1_probe,
    output [                            HOSTS-1:0] p1_live,
    output                                         p1_evict_claim,
    output                                         p1_maint,
    output                                         p1_forget,
    output                                         p1_scan,
    output                                         p1_poison,

    // PREFETCH PASSES KILLED AT P0
    output [                   2:0] kill_now,
    output [                   2:0] kill_valid,
    output [3*$clog2(TRACKERS)-1:0] kill_tracker,

    // DEFERRAL ROOM AT P3
    output defer_room
);

  // WIDTHS
  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam DWAY_W = $clog2(DIR_WAYS);
  localparam LA_W = `DMSC_LA_W;
  localparam OP_W = `DMSC_REQ_OP_W;
  localparam BANK_W = $clog2(TAG_BANKS);
  localparam BANK_IW = (TAG_BANKS > 1) ? BANK_W : 1;
  localparam EVICT_COUNT_W = $clog2(EVICT_TRACKERS + 1);
  localparam VICTIM_TOKENS = (VICTIM_LINES < 5) ? VICTIM_LINES : 5;
  localparam TOKEN_W = 3;
  localparam BWQ_W = $clog2(BWQ_SLOTS + 1);
  localparam KIND_FIRST = 1'b0;
  localparam KIND_UPDATE = 1'b1;
  localparam MAINT_BASE = TRACKERS - MAINT_TRACKERS;

  // Banks are taken from the low set bits, and every set is in bank 0 of a single bank.
  function [BANK_IW-1:0] bank_of;
    input [BANK_IW-1:0] set_low;
    begin
      bank_of = (TAG_BANKS > 1) ? set_low : {BANK_IW{1'b0}};
    end
  endfunction

  // P1 REGISTERS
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
  reg                  p1_rewrite_reg;
  reg                  p1_probe_reg;
  reg  [    HOSTS-1:0] p1_live_reg;
  reg                  p1_evict_claim_reg;
  reg                  p1_maint_reg;  // first pass of maintenance, a scan included
  reg                  p1_forget_reg;  // a removed requester leaves the entry
  reg                  p1_scan_reg;
  reg                  p1_poison_reg;
  reg                  p1_prefetch_reg;  // first pass of a prefetch

  wire [   CSET_W-1:0] p1_cache_set = p1_la_reg[SET_LSB+:CSET_W];
  wire [   DSET_W-1:0] p1_dir_set = p1_la_reg[SET_LSB+:DSET_W];

  // P0 CONFLICT CHECK
  // Sets held by P1 to P3, with P3 in the top field. A prefetch pass killed at P0 holds no
  // set on its way out, because it writes nothing.
  localparam HELD = 3;
  wire [HELD-1:0] held_valid = {p3_hold, p2_hold, p1_valid_reg};
  wire [HELD-1:0] held_prefetch = {p3_prefetch, p2_prefetch, p1_valid_reg & p1_prefetch_reg};
  wire [HELD*CSET_W-1:0] held_cache_sets = {p3_cache_set, p2_cache_set, p1_cache_set};
  wire [HELD*DSET_W-1:0] held_dir_sets = {p3_dir_set, p2_dir_set, p1_dir_set};

  // The stages whose set, or for P3 whose bank, the operation would share
  function [HELD-1:0] conflict_stages;
    input [CSET_W-1:0] cache_set;
    input [DSET_W-1:0] dir_set;
    input [HELD-1:0] valid;
    input [HELD*CSET_W-1:0] cache_sets;
    input [HELD*DSET_W-1:0] dir_sets;
    reg [BANK_IW-1:0] p3_cache_bank;
    reg [BANK_IW-1:0] p3_dir_bank;
    integer stage;
    begin
      for (stage = 0; stage < HELD; stage = stage + 1) begin
        conflict_stages[stage] = valid[stage] &
            ((cache_sets[stage*CSET_W+:CSET_W] == cache_set) |
             (dir_sets[stage*DSET_W+:DSET_W] == dir_set));
      end

      // P3 also holds its tag banks
      p3_cache_bank = cache_sets[(HELD-1)*CSET_W+:BANK_IW];
      p3_dir_bank = dir_sets[(HELD-1)*DSET_W+:BANK_IW];
      conflict_stages[HELD-1] = conflict_stages[HELD-1] |
          (valid[HELD-1] & ((bank_of(p3_cache_bank) == bank_of(cache_set[BANK_IW-1:0])) |
                            (bank_of(p3_dir_bank) == bank_of(dir_set[BANK_IW-1:0]))));
    end
  endfunction

  wire [HELD-1:0] cont_stages = conflict_stages(
      s_cont_la[SET_LSB+:CSET_W],
      s_cont_la[SET_LSB+:DSET_W],
      held_valid,
      held_cache_sets,
      held_dir_sets
  );
  wire [HELD-1:0] maint_stages = conflict_stages(
      s_maint_la[SET_LSB+:CSET_W],
      s_maint_la[SET_LSB+:DSET_W],
      held_valid,
      held_cache_sets,
      held_dir_sets
  );
  wire [HELD-1:0] direct_stages = conflict_stages(
      s_new_la[SET_LSB+:CSET_W],
      s_new_la[SET_LSB+:DSET_W],
      held_valid,
      held_cache_sets,
      held_dir_sets
  );
  wire [HELD-1:0] pf_stages = conflict_stages(
      s_pf_la[SET_LSB+:CSET_W], s_pf_la[SET_LSB+:DSET_W], held_valid, held_cache_sets, held_dir_sets
  );

  // P0 RESOURCES
  // Every pass holds a victim buffer token from P0 to P3, and every first pass of a request
  // holds an eviction tracker claim from P0 to P4, so nothing after P0 can stall.
  reg [TOKEN_W-1:0] victim_tokens_reg;
  reg token_release_reg;
  wire [EVICT_COUNT_W-1:0] evict_free_count;
  reg [EVICT_COUNT_W-1:0] evict_count_sum;
  integer evict_bit;

  always @* begin
    evict_count_sum = {EVICT_COUNT_W{1'b0}};
    for (evict_bit = 0; evict_bit < EVICT_TRACKERS; evict_bit = evict_bit + 1) begin
      evict_count_sum = evict_count_sum + {{(EVICT_COUNT_W - 1) {1'b0}}, evict_free[evict_bit]};
    end
  end

  assign evict_free_count = evict_count_sum;

  wire [2:0] evict_claims = {2'b00, p1_valid_reg & p1_evict_claim_reg} +
      {2'b00, p2_valid & p2_evict_claim} + {2'b00, p3_valid & p3_evict_claim} +
      {2'b00, p4_valid & p4_evict_claim};
  wire evict_ok = ({3'b000, evict_free_count} > {{EVICT_COUNT_W{1'b0}}, evict_claims});

  wire [BWQ_W-1:0] update_claims = {{(BWQ_W - 1) {1'b0}}, p1_valid_reg & p1_kind_reg} +
      {{(BWQ_W - 1) {1'b0}}, p2_valid & p2_kind} +
      {{(BWQ_W - 1) {1'b0}}, p3_valid & p3_kind} +
      {{(BWQ_W - 1) {1'b0}}, p4_valid & p4_update} +
      {{(BWQ_W - 1) {1'b0}}, p5_valid & p5_update} +
      {{(BWQ_W - 1) {1'b0}}, p6_valid & p6_update} +
      {{(BWQ_W - 1) {1'b0}}, p7_valid & p7_update};
  wire bwq_ok = (bwq_free > update_claims);

  wire victim_ok = (victim_tokens_reg != {TOKEN_W{1'b0}}) | token_release_reg;

  // DEFERRAL ROOM
  // A first pass may defer only while the eviction trackers held in chains, its own
  // included, stay below EVICT_TRACKERS. The heads of those chains then always find an
  // eviction tracker that is free or busy with an eviction that ends on its own. The count is
  // registered a cycle ahead with the deferral then at P4, and the deferral now at P4 picks
  // between the two registered compares, so P3 reads only registers.
  localparam [EVICT_COUNT_W+1:0] EVICT_LIMIT = EVICT_TRACKERS;
  localparam [EVICT_COUNT_W+1:0] ONE_MORE = 1;
  localparam [EVICT_COUNT_W+1:0] TWO_MORE = 2;

  reg [EVICT_COUNT_W-1:0] held_sum;
  integer held_bit;

  always @* begin
    held_sum = {EVICT_COUNT_W{1'b0}};
    for (held_bit = 0; held_bit < EVICT_TRACKERS; held_bit = held_bit + 1) begin
      held_sum = held_sum + {{(EVICT_COUNT_W - 1) {1'b0}}, evict_held[held_bit]};
    end
  end

  wire p4_deferral = p4_valid & p4_evict_defer;
  wire [EVICT_COUNT_W+1:0] held_next = {2'b00, held_sum} +
      {{(EVICT_COUNT_W + 1) {1'b0}}, p4_deferral};
  reg room_one_reg;  // room for one more deferral
  reg room_two_reg;  // room for two more

  always @(posedge clk) begin
    if (rst) begin
      room_one_reg <= 1'b0;
      room_two_reg <= 1'b0;
    end else begin
      room_one_reg <= (held_next + ONE_MORE < EVICT_LIMIT);
      room_two_reg <= (held_next + TWO_MORE < EVICT_LIMIT);
    end
  end

  assign defer_room = p4_deferral ? room_two_reg : room_one_reg;

  // P0 NEW REQUEST STAGE
  // New requests are registered ahead of P0, so the set compare starts from a register and
  // not from the tracker's queue read. A request goes straight to P0 only when nothing is
  // staged and P1 to P3 are empty, since it then has no set to compare. A hit on an idle
  // slice keeps its latency that way.
  localparam NEW_W = TRACKER_W + OP_W + HOST_W + LA_W;

  wire                 new_staged;
  wire                 new_stage_ready;
  wire [    NEW_W-1:0] staged;
  wire [TRACKER_W-1:0] staged_tracker = staged[NEW_W-1-:TRACKER_W];
  wire [     OP_W-1:0] staged_op = staged[LA_W+HOST_W+:OP_W];
  wire [   HOST_W-1:0] staged_host = staged[LA_W+:HOST_W];
  wire [     LA_W-1:0] staged_la = staged[LA_W-1:0];
  // A new request goes straight to P0 also past prefetch passes, which it kills on a conflict.
  wire                 pipe_quiet = ~(|(held_valid & ~held_prefetch));
  wire                 new_direct = s_new_valid & ~new_staged & pipe_quiet;
  wire                 pick_direct;
  wire                 pick_new;

  dmsc_skid #(
      .WIDTH(NEW_W)
  ) u_new_stage (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_new_valid & ~pick_direct),
      .s_ready(new_stage_ready),
      .s_data ({s_new_tracker, s_new_op, s_new_host, s_new_la}),
      .m_valid(new_staged),
      .m_ready(pick_new),
      .m_data (staged)
  );

  wire [TRACKER_W-1:0] new_tracker = new_staged ? staged_tracker : s_new_tracker;
  wire [OP_W-1:0] new_op = new_staged ? staged_op : s_new_op;
  wire [HOST_W-1:0] new_host = new_staged ? staged_host : s_new_host;
  wire [LA_W-1:0] new_la = new_staged ? staged_la : s_new_la;
  wire [HELD-1:0] staged_stages = conflict_stages(
      staged_la[SET_LSB+:CSET_W],
      staged_la[SET_LSB+:DSET_W],
      held_valid,
      held_cache_sets,
      held_dir_sets
  );

  // P0 SOURCE SELECT
  // Continuations first, then the maintenance share, then new requests. Maintenance gets
  // every fourth cycle that continuations would otherwise take.
  reg [1:0] maint_starve_reg;
  wire maint_turn = (maint_starve_reg == 2'd3);

  // Maintenance passes never allocate an eviction tracker, so they claim none.
  wire cont_maint = (s_cont_tracker >= MAINT_BASE[TRACKER_W-1:0]);
  wire cont_resources = victim_ok & ((s_cont_kind == KIND_UPDATE) ? bwq_ok :
      (s_cont_evict | cont_maint | s_cont_forget | evict_ok));
  wire new_resources = victim_ok & evict_ok;
  wire maint_resources = victim_ok;
  // A conflict only with prefetch passes holds nothing.
  wire cont_go = init_done & s_cont_valid & cont_resources & ~(|(cont_stages & ~held_prefetch));
  wire maint_go = init_done & s_maint_valid & maint_resources & ~(|(maint_stages & ~held_prefetch));
  wire new_go = init_done & new_resources &
      (new_staged ? ~(|(staged_stages & ~held_prefetch)) : new_direct);
  wire pick_maint = maint_go & (maint_turn | ~cont_go);
  wire pick_cont = cont_go & ~pick_maint;
  assign pick_new = new_go & ~cont_go & ~maint_go;

  // The prefetch slot is served only in a cycle in which no other source offers, so it never
  // takes a cycle from another operation. It claims no eviction tracker.
  wire others_offer = s_cont_valid | s_maint_valid | s_new_valid | new_staged;
  wire pick_pf = init_done & s_pf_valid & ~others_offer & victim_ok & ~(|pf_stages);
  wire issue = pick_cont | pick_maint | pick_new | pick_pf;

  // PREFETCH KILL
  // The operation that issues kills the prefetch passes it conflicts with. The kill reaches
  // P2 and P3 at once, and the tracker array a cycle later from registers, which keeps the
  // conflict compare off the entries' state.
  wire [HELD-1:0] kill = held_prefetch & (
      ({HELD{pick_cont}} & cont_stages) | ({HELD{pick_maint}} & maint_stages) |
      ({HELD{pick_new & new_staged}} & staged_stages) |
      ({HELD{pick_new & ~new_staged}} & direct_stages));
  reg [HELD-1:0] kill_reg;
  reg [HELD*TRACKER_W-1:0] kill_tracker_reg;

  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= {HELD{1'b0}};
    end else begin
      kill_reg <= kill;
    end
  end

  always @(posedge clk) begin
    if (|kill) begin
      kill_tracker_reg <= {p3_tracker, p2_tracker, p1_tracker_reg};
    end
  end

  assign kill_now = kill;
  assign kill_valid = kill_reg;
  assign kill_tracker = kill_tracker_reg;

  assign s_cont_ready  = pick_cont;
  assign s_maint_ready = pick_maint;
  assign s_new_ready   = s_new_valid & new_stage_ready;
  assign s_pf_ready    = pick_pf;
  assign pick_direct   = pick_new & ~new_staged;

  always @(posedge clk) begin
    if (rst) begin
      maint_starve_reg <= 2'd0;
    end else if (pick_maint || !s_maint_valid) begin
      maint_starve_reg <= 2'd0;
    end else if (pick_cont && maint_starve_reg != 2'd3) begin
      maint_starve_reg <= maint_starve_reg + 2'd1;
    end
  end

  // TOKEN ACCOUNTING
  // The release comes from the P3 decision, so the count takes it from a register a cycle
  // later. The registered release counts as a free token meanwhile, so no issue or
  // reservation waits for it.
  wire [TOKEN_W-1:0] token_held = victim_tokens_reg +
      {{(TOKEN_W - 1) {1'b0}}, token_release_reg} + {{(TOKEN_W - 1) {1'b0}}, p1_valid_reg} +
      {{(TOKEN_W - 1) {1'b0}}, p2_valid} + {{(TOKEN_W - 1) {1'b0}}, p3_valid};
  wire reserve = victim_available & (token_held < VICTIM_TOKENS[TOKEN_W-1:0]);

  assign victim_reserve = reserve;

  always @(posedge clk) begin
    if (rst) begin
      victim_tokens_reg <= {TOKEN_W{1'b0}};
      token_release_reg <= 1'b0;
    end else begin
      victim_tokens_reg <= victim_tokens_reg + {{(TOKEN_W - 1) {1'b0}}, reserve} +
          {{(TOKEN_W - 1) {1'b0}}, token_release_reg} - {{(TOKEN_W - 1) {1'b0}}, issue};
      token_release_reg <= token_release;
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
      p1_prefetch_reg <= pick_pf;
      if (pick_cont) begin
        p1_kind_reg <= s_cont_kind;
        p1_tracker_reg <= s_cont_tracker;
        p1_op_reg <= s_cont_op;
        p1_evict_reg <= s_cont_evict;
        p1_host_reg <= s_cont_host;
        p1_la_reg <= s_cont_la;
        p1_new_reg <= 1'b0;
        p1_record_valid_reg <= s_cont_record_valid;
        p1_record_way_reg <= s_cont_record_way;
        p1_merge_reg <= s_cont_merge;
        p1_refetch_reg <= s_cont_refetch;
        p1_rewrite_reg <= s_cont_rewrite;
        p1_probe_reg <= s_cont_probe;
        p1_live_reg <= s_cont_live;
        p1_evict_claim_reg  <= (s_cont_kind == KIND_FIRST) & ~s_cont_evict & ~cont_maint &
            ~s_cont_forget;
        p1_maint_reg <= (s_cont_kind == KIND_FIRST) & (cont_maint | s_cont_forget);
        p1_forget_reg <= (s_cont_kind == KIND_FIRST) & s_cont_forget;
        p1_scan_reg <= 1'b0;
        p1_poison_reg <= s_cont_poison;
      end else if (pick_maint) begin
        p1_kind_reg         <= KIND_FIRST;
        p1_tracker_reg      <= s_maint_tracker;
        p1_op_reg           <= `DMSC_REQ_READ_ONCE;
        p1_evict_reg        <= 1'b0;
        p1_host_reg         <= {HOST_W{1'b0}};
        p1_la_reg           <= s_maint_la;
        p1_new_reg          <= ~s_maint_scan;
        p1_maint_reg        <= 1'b1;
        p1_forget_reg       <= 1'b0;
        p1_scan_reg         <= s_maint_scan;
        p1_poison_reg       <= 1'b0;
        p1_record_valid_reg <= 1'b0;
        p1_record_way_reg   <= {DWAY_W{1'b0}};
        p1_merge_reg        <= 1'b0;
        p1_refetch_reg      <= 1'b0;
        p1_rewrite_reg      <= 1'b0;
        p1_probe_reg        <= 1'b0;
        p1_live_reg         <= {HOSTS{1'b0}};
        p1_evict_claim_reg  <= 1'b0;
      end else if (pick_pf) begin
        p1_kind_reg         <= KIND_FIRST;
        p1_tracker_reg      <= s_pf_tracker;
        p1_op_reg           <= `DMSC_REQ_PREFETCH;
        p1_evict_reg        <= 1'b0;
        p1_host_reg         <= s_pf_host;
        p1_la_reg           <= s_pf_la;
        p1_new_reg          <= 1'b1;
        p1_record_valid_reg <= 1'b0;
        p1_record_way_reg   <= {DWAY_W{1'b0}};
        p1_merge_reg        <= 1'b0;
        p1_refetch_reg      <= 1'b0;
        p1_rewrite_reg      <= 1'b0;
        p1_probe_reg        <= 1'b0;
        p1_live_reg         <= {HOSTS{1'b0}};
        p1_evict_claim_reg  <= 1'b0;
        p1_maint_reg        <= 1'b0;
        p1_forget_reg       <= 1'b0;
        p1_scan_reg         <= 1'b0;
        p1_poison_reg       <= 1'b0;
      end else begin
        p1_kind_reg         <= KIND_FIRST;
        p1_tracker_reg      <= new_tracker;
        p1_op_reg           <= new_op;
        p1_evict_reg        <= 1'b0;
        p1_host_reg         <= new_host;
        p1_la_reg           <= new_la;
        p1_new_reg          <= 1'b1;
        p1_record_valid_reg <= 1'b0;
        p1_record_way_reg   <= {DWAY_W{1'b0}};
        p1_merge_reg        <= 1'b0;
        p1_refetch_reg      <= 1'b0;
        p1_rewrite_reg      <= 1'b0;
        p1_probe_reg        <= 1'b0;
        p1_live_reg         <= {HOSTS{1'b0}};
        p1_evict_claim_reg  <= 1'b1;
        p1_maint_reg        <= 1'b0;
        p1_forget_reg       <= 1'b0;
        p1_scan_reg         <= 1'b0;
        p1_poison_reg       <= 1'b0;
      end
    end
  end

  assign p1_valid        = p1_valid_reg;
  assign p1_kind         = p1_kind_reg;
  assign p1_tracker      = p1_tracker_reg;
  assign p1_op           = p1_op_reg;
  assign p1_evict        = p1_evict_reg;
  assign p1_host         = p1_host_reg;
  assign p1_la           = p1_la_reg;
  assign p1_new          = p1_new_reg;
  assign p1_record_valid = p1_record_valid_reg;
  assign p1_record_way   = p1_record_way_reg;
  assign p1_merge        = p1_merge_reg;
  assign p1_refetch      = p1_refetch_reg;
  assign p1_rewrite      = p1_rewrite_reg;
  assign p1_probe        = p1_probe_reg;
  assign p1_live         = p1_live_reg;
  assign p1_evict_claim  = p1_evict_claim_reg;
  assign p1_maint        = p1_maint_reg;
  assign p1_forget       = p1_forget_reg;
  assign p1_scan         = p1_scan_reg;
  assign p1_poison       = p1_poison_reg;

endmodule
