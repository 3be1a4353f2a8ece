// Assertions on the tag pipeline's conflict rules and reserved resources.
`include "dmsc_defs.vh"
module dmsc_tag_pipe_checker #(
    parameter CACHE_SETS   = 4096,
    parameter DIR_SETS     = 4096,
    parameter TAG_BANKS    = 8,
    parameter VICTIM_LINES = 16
) (
    input                          clk,
    input                          rst,
    input                          init_done,
    input                          issue,
    input                          p1_valid_reg,
    input                          p2_valid_reg,
    input                          p3_valid_reg,
    input                          p4_valid_reg,
    input [        `DMSC_LA_W-1:0] p1_la_reg,
    input [        `DMSC_LA_W-1:0] p2_la_reg,
    input [        `DMSC_LA_W-1:0] p3_la_reg,
    input                          p4_write_cache_reg,
    input                          p4_write_dir_reg,
    input [$clog2(CACHE_SETS)-1:0] p4_cache_set_reg,
    input [  $clog2(DIR_SETS)-1:0] p4_dir_set_reg,
    input                          victim_available,
    input                          victim_reserve,
    input [                   2:0] victim_tokens_reg,
    input                          own_job,
    input                          evict_job,
    input                          m_victim_valid,
    input                          m_bwq_valid
);

  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam VICTIM_TOKENS = (VICTIM_LINES < 5) ? VICTIM_LINES : 5;

  // Only the set bits of an address are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_sets(logic [`DMSC_LA_W-1:0] first, logic [`DMSC_LA_W-1:0] second);
    return first[CSET_W-1:0] == second[CSET_W-1:0] || first[DSET_W-1:0] == second[DSET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SET CONFLICT
  // No two operations between P1 and P3 share a cache set or a directory set.
  a_sets_apart_p1_p2 :
  assert property (@(posedge clk) disable iff (rst) p1_valid_reg && p2_valid_reg |-> !same_sets(
      p1_la_reg, p2_la_reg
  ));

  a_sets_apart_p1_p3 :
  assert property (@(posedge clk) disable iff (rst) p1_valid_reg && p3_valid_reg |-> !same_sets(
      p1_la_reg, p3_la_reg
  ));

  a_sets_apart_p2_p3 :
  assert property (@(posedge clk) disable iff (rst) p2_valid_reg && p3_valid_reg |-> !same_sets(
      p2_la_reg, p3_la_reg
  ));

  // BANK CONFLICT
  // The P1 read and the P4 write never use one single-port bank in the same cycle.
  a_tag_bank_free :
  assert property (@(posedge clk) disable iff (rst)
      p1_valid_reg && p4_valid_reg && p4_write_cache_reg |->
      int'(p1_la_reg[CSET_W-1:0]) % TAG_BANKS != int'(p4_cache_set_reg) % TAG_BANKS);

  a_dir_bank_free :
  assert property (@(posedge clk) disable iff (rst)
      p1_valid_reg && p4_valid_reg && p4_write_dir_reg |->
      int'(p1_la_reg[DSET_W-1:0]) % TAG_BANKS != int'(p4_dir_set_reg) % TAG_BANKS);

  // RESOURCES
  a_issue_after_init :
  assert property (@(posedge clk) disable iff (rst) issue |-> init_done);

  a_reserve_available :
  assert property (@(posedge clk) disable iff (rst) victim_reserve |-> victim_available);

  a_tokens_bounded :
  assert property (@(posedge clk) disable iff (rst) int'(victim_tokens_reg) <= VICTIM_TOKENS);

  a_one_snoop_job :
  assert property (@(posedge clk) disable iff (rst) !(own_job && evict_job));

  // Cover the paths that the unit test must reach.
  c_victim_written :
  cover property (@(posedge clk) disable iff (rst) m_victim_valid);
  c_bank_update :
  cover property (@(posedge clk) disable iff (rst) m_bwq_valid);
  c_eviction_snoop :
  cover property (@(posedge clk) disable iff (rst) evict_job);

endmodule

bind dmsc_tag_pipe dmsc_tag_pipe_checker #(
    .CACHE_SETS(CACHE_SETS),
    .DIR_SETS(DIR_SETS),
    .TAG_BANKS(TAG_BANKS),
    .VICTIM_LINES(VICTIM_LINES)
) u_checker (.*);
