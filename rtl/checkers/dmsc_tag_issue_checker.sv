// Assertions on the tag pipeline's issue and its victim buffer tokens.
`include "dmsc_defs.vh"
module dmsc_tag_issue_checker #(
    parameter VICTIM_LINES = 16,
    parameter SLICES       = 8,
    parameter CACHE_SETS   = 4096,
    parameter DIR_SETS     = 4096,
    parameter TAG_BANKS    = 8
) (
    input                            clk,
    input                            rst,
    input                            init_done,
    input                            issue,
    input                            victim_available,
    input                            victim_reserve,
    input [                     2:0] victim_tokens_reg,
    input                            token_release,
    input                            token_release_reg,
    input                            pick_pf,
    input                            s_cont_valid,
    input                            s_maint_valid,
    input                            s_new_valid,
    input                            new_staged,
    input                            pick_cont,
    input                            pick_maint,
    input                            pick_new,
    input                            s_cont_ready,
    input                            s_maint_ready,
    input                            cont_resources,
    input                            maint_resources,
    input                            new_resources,
    input [                     2:0] held_valid,
    input [                     2:0] held_prefetch,
    input [                     2:0] kill_now,
    input [3*$clog2(CACHE_SETS)-1:0] held_cache_sets,
    input [  3*$clog2(DIR_SETS)-1:0] held_dir_sets,
    input [          `DMSC_LA_W-1:0] s_cont_la,
    input [          `DMSC_LA_W-1:0] s_maint_la,
    input [          `DMSC_LA_W-1:0] staged_la
);

  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);

  // The stages of P1 to P3 whose set an operation shares, with the bank of P3
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] shared_stages(logic [`DMSC_LA_W-1:0] address, logic [2:0] valid,
                                               logic [3*CSET_W-1:0] cache_sets,
                                               logic [3*DSET_W-1:0] dir_sets);
    logic [CSET_W-1:0] cache_set = address[SET_LSB+:CSET_W];
    logic [DSET_W-1:0] dir_set = address[SET_LSB+:DSET_W];
    for (int stage = 0; stage < 3; stage++) begin
      shared_stages[stage] = valid[stage] && (cache_sets[stage*CSET_W+:CSET_W] == cache_set ||
          dir_sets[stage*DSET_W+:DSET_W] == dir_set);
    end
    if (valid[2] && (int'(cache_sets[2*CSET_W+:CSET_W]) % TAG_BANKS == int'(cache_set) % TAG_BANKS ||
        int'(dir_sets[2*DSET_W+:DSET_W]) % TAG_BANKS == int'(dir_set) % TAG_BANKS))
      shared_stages[2] = 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [2:0] cont_shared = shared_stages(s_cont_la, held_valid, held_cache_sets, held_dir_sets);
  wire [2:0] maint_shared = shared_stages(s_maint_la, held_valid, held_cache_sets, held_dir_sets);
  wire [2:0] staged_shared = shared_stages(staged_la, held_valid, held_cache_sets, held_dir_sets);

  // PREFETCH PASSES HOLD NOTHING
  // An operation whose only conflicts are prefetch passes is not held at P0, and the passes
  // it conflicts with are killed.
  a_cont_not_held_by_prefetch :
  assert property (@(posedge clk) disable iff (rst)
      init_done && s_cont_valid && cont_resources && (cont_shared & ~held_prefetch) == '0 |->
      s_cont_ready || s_maint_ready);

  a_maint_not_held_by_prefetch :
  assert property (@(posedge clk) disable iff (rst)
      init_done && s_maint_valid && maint_resources && (maint_shared & ~held_prefetch) == '0 |->
      s_cont_ready || s_maint_ready);

  a_new_not_held_by_prefetch :
  assert property (@(posedge clk) disable iff (rst)
      init_done && new_staged && new_resources && (staged_shared & ~held_prefetch) == '0 |->
      issue);

  a_kill_cont :
  assert property (@(posedge clk) disable iff (rst) pick_cont |->
      kill_now == (cont_shared & held_prefetch));

  a_kill_maint :
  assert property (@(posedge clk) disable iff (rst) pick_maint |->
      kill_now == (maint_shared & held_prefetch));

  a_kill_needs_issue :
  assert property (@(posedge clk) disable iff (rst) kill_now != '0 |->
      pick_cont || pick_maint || pick_new);

  c_prefetch_killed :
  cover property (@(posedge clk) disable iff (rst) kill_now != '0);

  localparam VICTIM_TOKENS = (VICTIM_LINES < 5) ? VICTIM_LINES : 5;

  // RESOURCES
  a_issue_after_init :
  assert property (@(posedge clk) disable iff (rst) issue |-> init_done);

  // A prefetch issues only in a cycle that no other source offers.
  a_prefetch_idle_cycle :
  assert property (@(posedge clk) disable iff (rst) pick_pf |->
      !s_cont_valid && !s_maint_valid && !s_new_valid && !new_staged);

  a_reserve_available :
  assert property (@(posedge clk) disable iff (rst) victim_reserve |-> victim_available);

  a_tokens_bounded :
  assert property (@(posedge clk) disable iff (rst) int'(victim_tokens_reg) +
      int'(token_release_reg) <= VICTIM_TOKENS);

  // The pool with the registered release counts as the pool that took the release at P3.
  int free_tokens;

  always_ff @(posedge clk) begin
    if (rst) begin
      free_tokens <= 0;
    end else begin
      free_tokens <= free_tokens + int'(victim_reserve) + int'(token_release) - int'(issue);
    end
  end

  a_tokens_in_time :
  assert property (@(posedge clk) disable iff (rst) free_tokens ==
      int'(victim_tokens_reg) + int'(token_release_reg));

endmodule

bind dmsc_tag_issue dmsc_tag_issue_checker #(
    .VICTIM_LINES(VICTIM_LINES),
    .SLICES      (SLICES),
    .CACHE_SETS  (CACHE_SETS),
    .DIR_SETS    (DIR_SETS),
    .TAG_BANKS   (TAG_BANKS)
) u_checker (.*);
