// Assertions on the tag arrays' registered write bank select.
module dmsc_tag_arrays_checker #(
    parameter CACHE_SETS = 4096,
    parameter DIR_SETS   = 4096,
    parameter TAG_BANKS  = 2,
    parameter WALK_W     = 12
) (
    input                          clk,
    input                          rst,
    input                          write_cache,
    input                          write_dir,
    /* verilator lint_off UNUSEDSIGNAL */
    input [$clog2(CACHE_SETS)-1:0] write_cache_set,       // bank bits only
    input [  $clog2(DIR_SETS)-1:0] write_dir_set,         // bank bits only
    /* verilator lint_on UNUSEDSIGNAL */
    input [         TAG_BANKS-1:0] cache_write_bank_reg,
    input [         TAG_BANKS-1:0] dir_write_bank_reg,
    input                          walking,
    input [            WALK_W-1:0] walk_row_reg
);

  localparam BANK_W = (TAG_BANKS > 1) ? $clog2(TAG_BANKS) : 1;
  localparam CROWS = CACHE_SETS / TAG_BANKS;
  localparam DROWS = DIR_SETS / TAG_BANKS;
  localparam [WALK_W-1:0] CACHE_WALK_ROWS = CROWS[WALK_W-1:0];
  localparam [WALK_W-1:0] DIR_WALK_ROWS = DROWS[WALK_W-1:0];

  // Every bank writes while the walk is on one of its rows.
  wire walk_cache = walking && (walk_row_reg < CACHE_WALK_ROWS);
  wire walk_dir = walking && (walk_row_reg < DIR_WALK_ROWS);

  // EXPECTED SELECT
  // The P3 decode must name the bank of the P4 write it feeds, and no other bank outside the
  // walk.
  function automatic [TAG_BANKS-1:0] bank_select(input valid, input [BANK_W-1:0] set_low);
    bank_select = '0;
    if (valid) bank_select[(TAG_BANKS>1)?set_low : 0] = 1'b1;
  endfunction

  a_cache_write_bank :
  assert property (@(posedge clk) disable iff (rst) cache_write_bank_reg == (bank_select(
      write_cache, write_cache_set[BANK_W-1:0]
  ) | {TAG_BANKS{walk_cache}}));

  a_dir_write_bank :
  assert property (@(posedge clk) disable iff (rst) dir_write_bank_reg == (bank_select(
      write_dir, write_dir_set[BANK_W-1:0]
  ) | {TAG_BANKS{walk_dir}}));

endmodule

bind dmsc_tag_arrays dmsc_tag_arrays_checker #(
    .CACHE_SETS(CACHE_SETS),
    .DIR_SETS  (DIR_SETS),
    .TAG_BANKS (TAG_BANKS),
    .WALK_W    (WALK_W)
) u_tag_arrays_checker (.*);
