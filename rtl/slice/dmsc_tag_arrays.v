// Banked tag, RRPV and directory arrays with two SECDED codes per entry and the init walker.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tag_arrays #(
    parameter HOSTS      = `DMSC_CFG_HOSTS,
    parameter POINTERS   = `DMSC_CFG_POINTERS,
    parameter SLICES     = `DMSC_CFG_SLICES,
    parameter CACHE_WAYS = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS = `DMSC_CFG_CACHE_SETS,
    parameter DIR_WAYS   = `DMSC_CFG_DIR_WAYS,
    parameter DIR_SETS   = `DMSC_CFG_DIR_SETS,
    parameter TAG_BANKS  = `DMSC_CFG_TAG_BANKS
) (
    input clk,
    input rst,
    /* verilator lint_off UNUSEDSIGNAL */
    input [`DMSC_SLICE_ID_W-1:0] slice_index,  // read by the bound directory monitor
    /* verilator lint_on UNUSEDSIGNAL */

    // INIT
    output init_done,

    // P1 READ
    input                          read_valid,
    input [$clog2(CACHE_SETS)-1:0] read_cache_set,
    input [  $clog2(DIR_SETS)-1:0] read_dir_set,

    // P2 COMPARE
    input [`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] compare_cache_tag,
    input [`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] compare_dir_tag,
    output [CACHE_WAYS-1:0] cache_match,
    output [CACHE_WAYS-1:0] cache_valid,
    output [CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] cache_state,
    output [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] cache_tag,
    output [CACHE_WAYS-1:0] cache_single,
    output [CACHE_WAYS-1:0] cache_tag_double,
    output [CACHE_WAYS-1:0] cache_state_double,
    output [CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] cache_state_corrected,
    output [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] cache_tag_corrected,
    output [CACHE_WAYS*`DMSC_RRPV_W-1:0] rrpv,
    output [DIR_WAYS-1:0] dir_match,
    output [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] dir_state,
    output [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] dir_pointers,
    output [DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] dir_tag,
    output [DIR_WAYS-1:0] dir_single,
    output [DIR_WAYS-1:0] dir_tag_double,
    output [DIR_WAYS-1:0] dir_state_double,
    output [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] dir_state_corrected,
    output [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] dir_pointers_corrected,
    output [DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] dir_tag_corrected,
    output [(CACHE_WAYS+DIR_WAYS)*8-1:0] way_syndromes,  // cache ways, then directory ways

    // P3 WRITE BANKS
    input early_write_valid,
    input early_write_cache,
    input early_write_dir,
    /* verilator lint_off UNUSEDSIGNAL */
    input [$clog2(CACHE_SETS)-1:0] early_write_cache_set,  // bank bits only
    input [$clog2(DIR_SETS)-1:0] early_write_dir_set,  // bank bits only
    /* verilator lint_on UNUSEDSIGNAL */

    // P4 WRITE
    /* verilator lint_off UNUSEDSIGNAL */
    input write_cache,  // read by the bound checker
    input write_dir,  // read by the bound directory monitor
    input [$clog2(CACHE_SETS)-1:0] write_cache_set,
    input [$clog2(DIR_SETS)-1:0] write_dir_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input [CACHE_WAYS-1:0] write_cache_keep,
    input [CACHE_WAYS*`DMSC_LINE_STATE_W-1:0] write_cache_state,
    input [CACHE_WAYS*`DMSC_TAG_W(SLICES, CACHE_SETS)-1:0] write_cache_tag,
    input [CACHE_WAYS*`DMSC_RRPV_W-1:0] write_rrpv,
    input [DIR_WAYS-1:0] write_dir_keep,
    input [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] write_dir_state,
    input [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] write_dir_pointers,
    input [DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] write_dir_tag
);

  `include "dmsc_secded.vh"

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam POINTER_W = (POINTERS >= HOSTS) ? HOSTS : POINTERS * (HOST_W + 1);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam CTAG_W = `DMSC_TAG_W(SLICES, CACHE_SETS);
  localparam DTAG_W = `DMSC_TAG_W(SLICES, DIR_SETS);
  localparam LSTATE_W = `DMSC_LINE_STATE_W;
  localparam DSTATE_W = `DMSC_DIR_STATE_W;
  localparam PAYLOAD_W = POINTER_W + DSTATE_W;
  localparam CTAG_CHECK_W = dmsc_secded_check_width(CTAG_W);
  localparam LSTATE_CHECK_W = dmsc_secded_check_width(LSTATE_W);
  localparam DTAG_CHECK_W = dmsc_secded_check_width(DTAG_W);
  localparam PAYLOAD_CHECK_W = dmsc_secded_check_width(PAYLOAD_W);
  localparam CENTRY_W = CTAG_W + CTAG_CHECK_W + LSTATE_W + LSTATE_CHECK_W;
  localparam DENTRY_W = DTAG_W + DTAG_CHECK_W + PAYLOAD_W + PAYLOAD_CHECK_W;
  localparam RRPV_W = `DMSC_RRPV_W;
  localparam BANK_W = $clog2(TAG_BANKS);
  localparam BANK_IW = (TAG_BANKS > 1) ? BANK_W : 1;
  localparam CROWS = CACHE_SETS / TAG_BANKS;
  localparam DROWS = DIR_SETS / TAG_BANKS;
  localparam CROW_W = (CROWS > 1) ? $clog2(CROWS) : 1;
  localparam DROW_W = (DROWS > 1) ? $clog2(DROWS) : 1;
  localparam WALK_ROWS = (CROWS > DROWS) ? CROWS : DROWS;
  localparam WALK_W = $clog2(WALK_ROWS + 1);

  localparam [WALK_W-1:0] CACHE_WALK_ROWS = CROWS[WALK_W-1:0];
  localparam [WALK_W-1:0] DIR_WALK_ROWS = DROWS[WALK_W-1:0];
  localparam [WALK_W-1:0] LAST_WALK_ROW = WALK_ROWS[WALK_W-1:0] - 1'b1;

  // Banks are taken from the low set bits, rows from the rest.
  function [BANK_IW-1:0] bank_of;
    input [BANK_IW-1:0] set_low;
    begin
      bank_of = (TAG_BANKS > 1) ? set_low : {BANK_IW{1'b0}};
    end
  endfunction

  wire [ CROW_W-1:0] read_cache_row = read_cache_set[CSET_W-1:BANK_W];
  wire [ CROW_W-1:0] write_cache_row = write_cache_set[CSET_W-1:BANK_W];
  wire [ DROW_W-1:0] read_dir_row = read_dir_set[DSET_W-1:BANK_W];
  wire [ DROW_W-1:0] write_dir_row = write_dir_set[DSET_W-1:BANK_W];
  wire [BANK_IW-1:0] read_cache_bank = bank_of(read_cache_set[BANK_IW-1:0]);
  wire [BANK_IW-1:0] read_dir_bank = bank_of(read_dir_set[BANK_IW-1:0]);
  wire [BANK_IW-1:0] early_cache_bank = bank_of(early_write_cache_set[BANK_IW-1:0]);
  wire [BANK_IW-1:0] early_dir_bank = bank_of(early_write_dir_set[BANK_IW-1:0]);

  // INIT WALKER
  // All-zero entries decode as invalid with clean codes, so the walk writes zeros.
  reg  [ WALK_W-1:0] walk_row_reg;
  reg                walk_done_reg;
  wire               walking = ~walk_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      walk_row_reg  <= {WALK_W{1'b0}};
      walk_done_reg <= 1'b0;
    end else if (walking) begin
      walk_row_reg <= walk_row_reg + 1'b1;
      if (walk_row_reg == LAST_WALK_ROW) walk_done_reg <= 1'b1;
    end
  end

  assign init_done = walk_done_reg;

  // WRITE BANK SELECT
  // The banks that write in the next cycle, the walk included, are decoded from the P3 set and
  // the walker and registered, so each bank's address select comes straight from a flop. Taken
  // from the P4 set or the walker's done flag, the select missed the clock in front of the flop
  // arrays' read decode.
  localparam [TAG_BANKS-1:0] FIRST_BANK = 1;

  reg  [TAG_BANKS-1:0] cache_write_bank_reg;
  reg  [TAG_BANKS-1:0] dir_write_bank_reg;
  wire [TAG_BANKS-1:0] early_cache_onehot = FIRST_BANK << early_cache_bank;
  wire [TAG_BANKS-1:0] early_dir_onehot = FIRST_BANK << early_dir_bank;
  wire                 walk_next = walking & (walk_row_reg != LAST_WALK_ROW);
  wire [   WALK_W-1:0] walk_row_next = walk_row_reg + 1'b1;
  wire                 walk_cache_next = walk_next & (walk_row_next < CACHE_WALK_ROWS);
  wire                 walk_dir_next = walk_next & (walk_row_next < DIR_WALK_ROWS);

  // The walk starts on row 0, which every array has.
  always @(posedge clk) begin
    if (rst) begin
      cache_write_bank_reg <= {TAG_BANKS{1'b1}};
      dir_write_bank_reg   <= {TAG_BANKS{1'b1}};
    end else begin
      cache_write_bank_reg <= {TAG_BANKS{walk_cache_next}} |
          (early_cache_onehot & {TAG_BANKS{early_write_valid & early_write_cache}});
      dir_write_bank_reg <= {TAG_BANKS{walk_dir_next}} |
          (early_dir_onehot & {TAG_BANKS{early_write_valid & early_write_dir}});
    end
  end

  // WRITE ENCODE
  reg  [CACHE_WAYS*CENTRY_W-1:0] cache_write_row;
  reg  [  DIR_WAYS*DENTRY_W-1:0] dir_write_row;
  reg  [CACHE_WAYS*CENTRY_W-1:0] cache_raw_p3_reg;
  reg  [CACHE_WAYS*CENTRY_W-1:0] cache_raw_p4_reg;
  reg  [  DIR_WAYS*DENTRY_W-1:0] dir_raw_p3_reg;
  reg  [  DIR_WAYS*DENTRY_W-1:0] dir_raw_p4_reg;
  wire [CACHE_WAYS*CENTRY_W-1:0] cache_encoded;
  wire [  DIR_WAYS*DENTRY_W-1:0] dir_encoded;

  genvar way;
  generate
    for (way = 0; way < CACHE_WAYS; way = way + 1) begin : g_cache_encode
      wire [  CTAG_CHECK_W-1:0] tag_check;
      wire [LSTATE_CHECK_W-1:0] state_check;
      wire [        CTAG_W-1:0] tag_value = write_cache_tag[way*CTAG_W+:CTAG_W];
      wire [      LSTATE_W-1:0] state_value = write_cache_state[way*LSTATE_W+:LSTATE_W];

      dmsc_secded_encode #(
          .DATA_W(CTAG_W)
      ) u_tag_encode (
          .data (tag_value),
          .check(tag_check)
      );

      dmsc_secded_encode #(
          .DATA_W(LSTATE_W)
      ) u_state_encode (
          .data (state_value),
          .check(state_check)
      );

      assign cache_encoded[way*CENTRY_W+:CENTRY_W] = {
        state_check, state_value, tag_check, tag_value
      };
    end

    for (way = 0; way < DIR_WAYS; way = way + 1) begin : g_dir_encode
      wire [DTAG_CHECK_W-1:0] tag_check;
      wire [PAYLOAD_CHECK_W-1:0] payload_check;
      wire [DTAG_W-1:0] tag_value = write_dir_tag[way*DTAG_W+:DTAG_W];
      wire [PAYLOAD_W-1:0] payload_value = {
        write_dir_pointers[way*POINTER_W+:POINTER_W], write_dir_state[way*DSTATE_W+:DSTATE_W]
      };

      dmsc_secded_encode #(
          .DATA_W(DTAG_W)
      ) u_tag_encode (
          .data (tag_value),
          .check(tag_check)
      );

      dmsc_secded_encode #(
          .DATA_W(PAYLOAD_W)
      ) u_payload_encode (
          .data (payload_value),
          .check(payload_check)
      );

      assign dir_encoded[way*DENTRY_W+:DENTRY_W] = {
        payload_check, payload_value, tag_check, tag_value
      };
    end
  endgenerate

  // An entry with an uncorrectable code that nobody handles this pass keeps its stored bits,
  // so the error is still seen by the pass that handles it.
  integer keep_way;
  always @* begin
    for (keep_way = 0; keep_way < CACHE_WAYS; keep_way = keep_way + 1) begin
      cache_write_row[keep_way*CENTRY_W+:CENTRY_W] = write_cache_keep[keep_way] ?
          cache_raw_p4_reg[keep_way*CENTRY_W+:CENTRY_W] : cache_encoded[keep_way*CENTRY_W+:CENTRY_W];
    end
    for (keep_way = 0; keep_way < DIR_WAYS; keep_way = keep_way + 1) begin
      dir_write_row[keep_way*DENTRY_W+:DENTRY_W] = write_dir_keep[keep_way] ?
          dir_raw_p4_reg[keep_way*DENTRY_W+:DENTRY_W] : dir_encoded[keep_way*DENTRY_W+:DENTRY_W];
    end
  end

  // BANKS
  reg [BANK_IW-1:0] read_cache_bank_reg;
  reg [BANK_IW-1:0] read_dir_bank_reg;
  wire [CACHE_WAYS*CENTRY_W-1:0] cache_bank_data[0:TAG_BANKS-1];
  wire [CACHE_WAYS*RRPV_W-1:0] rrpv_bank_data[0:TAG_BANKS-1];
  wire [DIR_WAYS*DENTRY_W-1:0] dir_bank_data[0:TAG_BANKS-1];

  always @(posedge clk) begin
    if (read_valid) begin
      read_cache_bank_reg <= read_cache_bank;
      read_dir_bank_reg   <= read_dir_bank;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < TAG_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_IW-1:0] BANK_ID = bank;
      wire cache_read = read_valid & (read_cache_bank == BANK_ID);
      wire cache_write = cache_write_bank_reg[bank];
      wire dir_read = read_valid & (read_dir_bank == BANK_ID);
      wire dir_write = dir_write_bank_reg[bank];
      wire [CROW_W-1:0] walk_cache_row = walk_row_reg[CROW_W-1:0];
      wire [DROW_W-1:0] walk_dir_row = walk_row_reg[DROW_W-1:0];
      wire [CROW_W-1:0] cache_write_address = walking ? walk_cache_row : write_cache_row;
      wire [DROW_W-1:0] dir_write_address = walking ? walk_dir_row : write_dir_row;
      wire [CROW_W-1:0] cache_address = cache_write ? cache_write_address : read_cache_row;
      wire [DROW_W-1:0] dir_address = dir_write ? dir_write_address : read_dir_row;

      dmsc_ram_sp #(
          .WIDTH(CACHE_WAYS * CENTRY_W),
          .DEPTH(CROWS)
      ) u_tag_ram (
          .clk       (clk),
          .enable    (cache_read | cache_write),
          .write     (cache_write),
          .address   (cache_address),
          .write_data(walking ? {(CACHE_WAYS * CENTRY_W) {1'b0}} : cache_write_row),
          .read_data (cache_bank_data[bank])
      );

      dmsc_ram_sp #(
          .WIDTH(CACHE_WAYS * RRPV_W),
          .DEPTH(CROWS)
      ) u_rrpv_ram (
          .clk       (clk),
          .enable    (cache_read | cache_write),
          .write     (cache_write),
          .address   (cache_address),
          .write_data(walking ? {(CACHE_WAYS * RRPV_W) {1'b0}} : write_rrpv),
          .read_data (rrpv_bank_data[bank])
      );

      dmsc_ram_sp #(
          .WIDTH(DIR_WAYS * DENTRY_W),
          .DEPTH(DROWS)
      ) u_dir_ram (
          .clk       (clk),
          .enable    (dir_read | dir_write),
          .write     (dir_write),
          .address   (dir_address),
          .write_data(walking ? {(DIR_WAYS * DENTRY_W) {1'b0}} : dir_write_row),
          .read_data (dir_bank_data[bank])
      );
    end
  endgenerate

  wire [CACHE_WAYS*CENTRY_W-1:0] cache_row_data = cache_bank_data[read_cache_bank_reg];
  wire [  DIR_WAYS*DENTRY_W-1:0] dir_row_data = dir_bank_data[read_dir_bank_reg];

  assign rrpv = rrpv_bank_data[read_cache_bank_reg];

  always @(posedge clk) begin
    cache_raw_p3_reg <= cache_row_data;
    cache_raw_p4_reg <= cache_raw_p3_reg;
    dir_raw_p3_reg   <= dir_row_data;
    dir_raw_p4_reg   <= dir_raw_p3_reg;
  end

  // P2 RAW COMPARE AND SYNDROMES
  wire [CACHE_WAYS*8-1:0] cache_syndromes;
  wire [  DIR_WAYS*8-1:0] dir_syndromes;

  generate
    for (way = 0; way < CACHE_WAYS; way = way + 1) begin : g_cache_check
      wire [CENTRY_W-1:0] entry = cache_row_data[way*CENTRY_W+:CENTRY_W];
      wire [CTAG_W-1:0] tag_raw = entry[CTAG_W-1:0];
      wire [CTAG_CHECK_W-1:0] tag_check = entry[CTAG_W+:CTAG_CHECK_W];
      wire [LSTATE_W-1:0] state_raw = entry[CTAG_W+CTAG_CHECK_W+:LSTATE_W];
      wire [LSTATE_CHECK_W-1:0] state_check = entry[CENTRY_W-1-:LSTATE_CHECK_W];
      wire [CTAG_CHECK_W-1:0] tag_syndrome;
      wire [LSTATE_CHECK_W-1:0] state_syndrome;
      wire tag_single;
      wire tag_double;
      wire state_single;
      wire state_double;

      dmsc_secded_decode #(
          .DATA_W(CTAG_W)
      ) u_tag_decode (
          .data        (tag_raw),
          .check       (tag_check),
          .corrected   (cache_tag_corrected[way*CTAG_W+:CTAG_W]),
          .syndrome    (tag_syndrome),
          .single_error(tag_single),
          .double_error(tag_double)
      );

      dmsc_secded_decode #(
          .DATA_W(LSTATE_W)
      ) u_state_decode (
          .data        (state_raw),
          .check       (state_check),
          .corrected   (cache_state_corrected[way*LSTATE_W+:LSTATE_W]),
          .syndrome    (state_syndrome),
          .single_error(state_single),
          .double_error(state_double)
      );

      assign cache_valid[way] = (state_raw != `DMSC_LINE_INVALID);
      assign cache_match[way] = cache_valid[way] & (tag_raw == compare_cache_tag);
      assign cache_state[way*LSTATE_W+:LSTATE_W] = state_raw;
      assign cache_tag[way*CTAG_W+:CTAG_W] = tag_raw;
      assign cache_single[way] = tag_single | state_single;
      assign cache_tag_double[way] = tag_double;
      assign cache_state_double[way] = state_double;
      wire [7:0] state_field;
      if (LSTATE_CHECK_W < 8) begin : g_state_field_pad
        assign state_field = {{(8 - LSTATE_CHECK_W) {1'b0}}, state_syndrome};
      end else begin : g_state_field_full
        assign state_field = state_syndrome;
      end
      wire [7:0] tag_field;
      if (CTAG_CHECK_W < 8) begin : g_tag_field_pad
        assign tag_field = {{(8 - CTAG_CHECK_W) {1'b0}}, tag_syndrome};
      end else begin : g_tag_field_full
        assign tag_field = tag_syndrome;
      end
      assign cache_syndromes[way*8+:8] = state_field | tag_field;
    end

    for (way = 0; way < DIR_WAYS; way = way + 1) begin : g_dir_check
      wire [DENTRY_W-1:0] entry = dir_row_data[way*DENTRY_W+:DENTRY_W];
      wire [DTAG_W-1:0] tag_raw = entry[DTAG_W-1:0];
      wire [DTAG_CHECK_W-1:0] tag_check = entry[DTAG_W+:DTAG_CHECK_W];
      wire [PAYLOAD_W-1:0] payload_raw = entry[DTAG_W+DTAG_CHECK_W+:PAYLOAD_W];
      wire [PAYLOAD_CHECK_W-1:0] payload_check = entry[DENTRY_W-1-:PAYLOAD_CHECK_W];
      wire [PAYLOAD_W-1:0] payload_corrected;
      wire [DTAG_CHECK_W-1:0] tag_syndrome;
      wire [PAYLOAD_CHECK_W-1:0] payload_syndrome;
      wire tag_single;
      wire tag_double;
      wire payload_single;
      wire payload_double;

      dmsc_secded_decode #(
          .DATA_W(DTAG_W)
      ) u_tag_decode (
          .data        (tag_raw),
          .check       (tag_check),
          .corrected   (dir_tag_corrected[way*DTAG_W+:DTAG_W]),
          .syndrome    (tag_syndrome),
          .single_error(tag_single),
          .double_error(tag_double)
      );

      dmsc_secded_decode #(
          .DATA_W(PAYLOAD_W)
      ) u_payload_decode (
          .data        (payload_raw),
          .check       (payload_check),
          .corrected   (payload_corrected),
          .syndrome    (payload_syndrome),
          .single_error(payload_single),
          .double_error(payload_double)
      );

      wire [DSTATE_W-1:0] state_raw = payload_raw[DSTATE_W-1:0];

      // An entry whose state is unreadable still belongs to its line, so it matches on the tag.
      assign dir_match[way] = ((state_raw != `DMSC_DIR_I) | payload_double) &
          (tag_raw == compare_dir_tag);
      assign dir_state[way*DSTATE_W+:DSTATE_W] = state_raw;
      assign dir_pointers[way*POINTER_W+:POINTER_W] = payload_raw[PAYLOAD_W-1:DSTATE_W];
      assign dir_tag[way*DTAG_W+:DTAG_W] = tag_raw;
      assign dir_single[way] = tag_single | payload_single;
      assign dir_tag_double[way] = tag_double;
      assign dir_state_double[way] = payload_double;
      assign dir_state_corrected[way*DSTATE_W+:DSTATE_W] = payload_corrected[DSTATE_W-1:0];
      assign dir_pointers_corrected[way*POINTER_W+:POINTER_W] = payload_corrected[PAYLOAD_W-1:DSTATE_W];
      wire [7:0] payload_field;
      if (PAYLOAD_CHECK_W < 8) begin : g_payload_field_pad
        assign payload_field = {{(8 - PAYLOAD_CHECK_W) {1'b0}}, payload_syndrome};
      end else begin : g_payload_field_full
        assign payload_field = payload_syndrome;
      end
      wire [7:0] tag_field;
      if (DTAG_CHECK_W < 8) begin : g_tag_field_pad
        assign tag_field = {{(8 - DTAG_CHECK_W) {1'b0}}, tag_syndrome};
      end else begin : g_tag_field_full
        assign tag_field = tag_syndrome;
      end
      assign dir_syndromes[way*8+:8] = payload_field | tag_field;
    end
  endgenerate

  // The error record takes the syndrome of the entry it names, picked at P4.
  assign way_syndromes = {dir_syndromes, cache_syndromes};

endmodule
