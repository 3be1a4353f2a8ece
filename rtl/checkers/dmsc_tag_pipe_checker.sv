// Assertions on the tag pipeline's set and bank conflict rules.
`include "dmsc_defs.vh"
module dmsc_tag_pipe_checker #(
    parameter SLICES     = 8,
    parameter CACHE_SETS = 4096,
    parameter DIR_SETS   = 4096,
    parameter TAG_BANKS  = 8
) (
    input                          clk,
    input                          rst,
    input                          p1_valid,
    input                          p2_hold,
    input                          p3_hold,
    input [        `DMSC_LA_W-1:0] p1_la,
    input [        `DMSC_LA_W-1:0] p2_la,
    input [$clog2(CACHE_SETS)-1:0] p3_cache_set,
    input [  $clog2(DIR_SETS)-1:0] p3_dir_set,
    input                          write_cache,
    input                          write_dir,
    input [$clog2(CACHE_SETS)-1:0] write_cache_set,
    input [  $clog2(DIR_SETS)-1:0] write_dir_set
);

  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);

  // Only the set bits of an address are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_sets(logic [`DMSC_LA_W-1:0] first, logic [`DMSC_LA_W-1:0] second);
    return first[SET_LSB+:CSET_W] == second[SET_LSB+:CSET_W] ||
        first[SET_LSB+:DSET_W] == second[SET_LSB+:DSET_W];
  endfunction

  // The P3 sets are arguments, because simulators disagree on whether a signal read inside a
  // function body is sampled.
  function automatic logic near_p3(logic [`DMSC_LA_W-1:0] address, logic [CSET_W-1:0] cache_set,
                                   logic [DSET_W-1:0] dir_set);
    return address[SET_LSB+:CSET_W] == cache_set || address[SET_LSB+:DSET_W] == dir_set;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SET CONFLICT
  // No two operations between P1 and P3 share a cache set or a directory set. A prefetch pass
  // killed at P0 is on its way out and holds no set.
  a_sets_apart_p1_p2 :
  assert property (@(posedge clk) disable iff (rst) p1_valid && p2_hold |-> !same_sets(
      p1_la, p2_la
  ));

  a_sets_apart_p1_p3 :
  assert property (@(posedge clk) disable iff (rst) p1_valid && p3_hold |-> !near_p3(
      p1_la, p3_cache_set, p3_dir_set
  ));

  a_sets_apart_p2_p3 :
  assert property (@(posedge clk) disable iff (rst) p2_hold && p3_hold |-> !near_p3(
      p2_la, p3_cache_set, p3_dir_set
  ));

  // BANK CONFLICT
  // The P1 read and the P4 write never use one single-port bank in the same cycle.
  a_tag_bank_free :
  assert property (@(posedge clk) disable iff (rst) p1_valid && write_cache |->
      int'(p1_la[SET_LSB+:CSET_W]) % TAG_BANKS != int'(write_cache_set) % TAG_BANKS);

  a_dir_bank_free :
  assert property (@(posedge clk) disable iff (rst) p1_valid && write_dir |->
      int'(p1_la[SET_LSB+:DSET_W]) % TAG_BANKS != int'(write_dir_set) % TAG_BANKS);

endmodule

bind dmsc_tag_pipe dmsc_tag_pipe_checker #(
    .SLICES    (SLICES),
    .CACHE_SETS(CACHE_SETS),
    .DIR_SETS  (DIR_SETS),
    .TAG_BANKS (TAG_BANKS)
) u_checker (.*);
