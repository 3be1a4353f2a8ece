// Banked cache line store with SECDED and poison per word and a bank write queue.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_data_array #(
    parameter CACHE_WAYS        = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS        = `DMSC_CFG_CACHE_SETS,
    parameter DATA_BANKS        = 8,
    parameter TAG_W             = 8,
    parameter WRITE_QUEUE_DEPTH = 8,
    parameter TAG_GROUPS        = 1
) (
    input clk,
    input rst,

    // P4 COMMAND
    input                          s_cmd_valid,
    input                          s_cmd_write,
    input [$clog2(CACHE_SETS)-1:0] s_cmd_set,
    input [$clog2(CACHE_WAYS)-1:0] s_cmd_way,
    input [             TAG_W-1:0] s_cmd_tag,
    input [      `DMSC_LINE_W-1:0] s_cmd_data,
    input [  `DMSC_LINE_WORDS-1:0] s_cmd_poison,

    // P7 READ RESULT
    output                          m_rd_valid,
    output [             TAG_W-1:0] m_rd_tag,
    output [      `DMSC_LINE_W-1:0] m_rd_data,
    output [  `DMSC_LINE_WORDS-1:0] m_rd_poison,
    output [  `DMSC_LINE_WORDS-1:0] m_rd_single,
    output [  `DMSC_LINE_WORDS-1:0] m_rd_double,
    output [`DMSC_LINE_WORDS*8-1:0] m_rd_syndromes,

    // P7 DOUBLE-BIT FLAGS BY TAG GROUP
    output [TAG_GROUPS*`DMSC_LINE_WORDS-1:0] m_rd_double_group,

    // BANK WRITE QUEUE
    input                           s_bwq_valid,
    output                          s_bwq_ready,
    input  [$clog2(CACHE_SETS)-1:0] s_bwq_set,
    input  [$clog2(CACHE_WAYS)-1:0] s_bwq_way,
    input  [             TAG_W-1:0] s_bwq_tag,
    input  [      `DMSC_LINE_W-1:0] s_bwq_data,
    input  [  `DMSC_LINE_WORDS-1:0] s_bwq_poison,
    output                          m_bwq_done_valid,
    output [             TAG_W-1:0] m_bwq_done_tag
);

  localparam SET_W = $clog2(CACHE_SETS);
  localparam WAY_W = $clog2(CACHE_WAYS);
  localparam BANK_W = $clog2(DATA_BANKS);
  localparam BANK_INDEX_W = (DATA_BANKS > 1) ? BANK_W : 1;
  localparam ROW_W = SET_W - BANK_W;
  localparam BANK_DEPTH = (CACHE_SETS >> BANK_W) * CACHE_WAYS;
  localparam BANK_ADDRESS_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam WORDS = `DMSC_LINE_WORDS;
  localparam WORD_W = `DMSC_WORD_W;
  localparam LINE_W = `DMSC_LINE_W;

  // The code covers the poison bit with the data, so a flipped poison bit is corrected
  // like any other and never hides a poisoned word.
  localparam CODE_DATA_W = WORD_W + 1;
  localparam CHECK_W = 8;  // seven Hamming bits and one overall parity bit
  localparam STORE_WORD_W = CODE_DATA_W + CHECK_W;
  localparam STORE_LINE_W = STORE_WORD_W * WORDS;
  localparam QUEUE_W = TAG_W + SET_W + WAY_W + WORDS + LINE_W;
  localparam QUEUE_LEVEL_W = $clog2(WRITE_QUEUE_DEPTH + 1);

  // P4 BANK AND LINE
  wire [  BANK_INDEX_W-1:0] cmd_bank_next;
  wire [BANK_ADDRESS_W-1:0] cmd_address_next;

  // P5 COMMAND
  reg                       cmd_valid_reg;
  reg                       cmd_write_reg;
  reg  [  BANK_INDEX_W-1:0] cmd_bank_reg;
  reg  [         TAG_W-1:0] cmd_tag_reg;
  reg  [        LINE_W-1:0] cmd_data_reg;
  reg  [         WORDS-1:0] cmd_poison_reg;

  always @(posedge clk) begin
    if (rst) begin
      cmd_valid_reg <= 1'b0;
    end else begin
      cmd_valid_reg <= s_cmd_valid;
    end
  end

  always @(posedge clk) begin
    if (s_cmd_valid) begin
      cmd_write_reg  <= s_cmd_write;
      cmd_bank_reg   <= cmd_bank_next;
      cmd_tag_reg    <= s_cmd_tag;
      cmd_data_reg   <= s_cmd_data;
      cmd_poison_reg <= s_cmd_poison;
    end
  end

  wire [ BANK_INDEX_W-1:0] cmd_bank = cmd_bank_reg;

  // BANK WRITE QUEUE
  wire                     queue_valid;
  wire [      QUEUE_W-1:0] queue_data;
  wire                     queue_write;
  // The level is read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_LEVEL_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(WRITE_QUEUE_DEPTH)
  ) u_write_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_bwq_valid),
      .s_ready(s_bwq_ready),
      .s_data ({s_bwq_tag, s_bwq_set, s_bwq_way, s_bwq_poison, s_bwq_data}),
      .m_valid(queue_valid),
      .m_ready(queue_write),
      .m_data (queue_data),
      .level  (queue_level)
  );

  wire [         TAG_W-1:0] queue_tag = queue_data[QUEUE_W-1-:TAG_W];
  wire [         SET_W-1:0] queue_set = queue_data[WAY_W+WORDS+LINE_W+:SET_W];
  wire [         WAY_W-1:0] queue_way = queue_data[WORDS+LINE_W+:WAY_W];
  wire [         WORDS-1:0] queue_poison = queue_data[LINE_W+:WORDS];
  wire [        LINE_W-1:0] queue_line = queue_data[LINE_W-1:0];
  wire [  BANK_INDEX_W-1:0] queue_bank;
  wire [BANK_ADDRESS_W-1:0] queue_address;

  // BANK SELECT
  // The low set bits pick the bank. A line sits at row x CACHE_WAYS + way in its bank, so
  // a way count that is not a power of two leaves no hole. The product is by a constant and
  // reduces to a concatenation for a power of two.
  localparam PRODUCT_W = ROW_W + WAY_W + 1;
  localparam [WAY_W:0] WAY_COUNT = CACHE_WAYS[WAY_W:0];

  /* verilator lint_off UNUSEDSIGNAL */
  function [BANK_ADDRESS_W-1:0] line_address;
    input [ROW_W-1:0] row;
    input [WAY_W-1:0] way;
    reg [PRODUCT_W-1:0] wide;
    begin
      wide = {{(WAY_W + 1) {1'b0}}, row} * {{ROW_W{1'b0}}, WAY_COUNT} + {{(ROW_W + 1) {1'b0}}, way};
      line_address = wide[BANK_ADDRESS_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (DATA_BANKS > 1) begin : g_banked
      assign cmd_bank_next    = s_cmd_set[BANK_W-1:0];
      assign cmd_address_next = line_address(s_cmd_set[SET_W-1:BANK_W], s_cmd_way);
      assign queue_bank       = queue_set[BANK_W-1:0];
      assign queue_address    = line_address(queue_set[SET_W-1:BANK_W], queue_way);
    end else begin : g_single
      assign cmd_bank_next    = 1'b0;
      assign cmd_address_next = line_address(s_cmd_set, s_cmd_way);
      assign queue_bank       = 1'b0;
      assign queue_address    = line_address(queue_set, queue_way);
    end
  endgenerate

  // The head write takes its bank only when the P5 command does not use it.
  assign queue_write = queue_valid & ~(cmd_valid_reg & (queue_bank == cmd_bank));

  reg             done_valid_reg;
  reg [TAG_W-1:0] done_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= queue_write;
    end
  end

  always @(posedge clk) begin
    if (queue_write) begin
      done_tag_reg <= queue_tag;
    end
  end

  assign m_bwq_done_valid = done_valid_reg;
  assign m_bwq_done_tag   = done_tag_reg;

  // ENCODE
  wire [STORE_LINE_W-1:0] cmd_store;
  wire [STORE_LINE_W-1:0] queue_store;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_encode
      wire [CODE_DATA_W-1:0] cmd_word = {cmd_poison_reg[word], cmd_data_reg[word*WORD_W+:WORD_W]};
      wire [CODE_DATA_W-1:0] queue_word = {queue_poison[word], queue_line[word*WORD_W+:WORD_W]};
      wire [    CHECK_W-1:0] cmd_check;
      wire [    CHECK_W-1:0] queue_check;

      dmsc_secded_encode #(
          .DATA_W(CODE_DATA_W)
      ) u_cmd_encode (
          .data (cmd_word),
          .check(cmd_check)
      );

      dmsc_secded_encode #(
          .DATA_W(CODE_DATA_W)
      ) u_queue_encode (
          .data (queue_word),
          .check(queue_check)
      );

      assign cmd_store[word*STORE_WORD_W+:STORE_WORD_W]   = {cmd_check, cmd_word};
      assign queue_store[word*STORE_WORD_W+:STORE_WORD_W] = {queue_check, queue_word};
    end
  endgenerate

  // BANK COMMANDS
  // Each bank has its own copy of the P5 command, decoded at P4, since one shared
  // register would drive the controls of every bank macro.
  reg  [    DATA_BANKS-1:0] bank_hit_reg;
  reg  [    DATA_BANKS-1:0] bank_read_reg;
  reg  [BANK_ADDRESS_W-1:0] bank_address_reg[0:DATA_BANKS-1];
  wire [    DATA_BANKS-1:0] bank_select;

  genvar bank;
  generate
    for (bank = 0; bank < DATA_BANKS; bank = bank + 1) begin : g_select
      localparam [BANK_INDEX_W-1:0] BANK_ID = bank;
      assign bank_select[bank] = s_cmd_valid & (cmd_bank_next == BANK_ID);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      bank_hit_reg  <= {DATA_BANKS{1'b0}};
      bank_read_reg <= {DATA_BANKS{1'b0}};
    end else begin
      bank_hit_reg  <= bank_select;
      bank_read_reg <= bank_select & {DATA_BANKS{~s_cmd_write}};
    end
  end

  integer bank_index;

  always @(posedge clk) begin
    for (bank_index = 0; bank_index < DATA_BANKS; bank_index = bank_index + 1) begin
      if (bank_select[bank_index]) begin
        bank_address_reg[bank_index] <= cmd_address_next;
      end
    end
  end

  // BANKS
  wire [STORE_LINE_W-1:0] bank_read_data[0:DATA_BANKS-1];

  generate
    for (bank = 0; bank < DATA_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_INDEX_W-1:0] BANK_ID = bank;
      wire cmd_hit = bank_hit_reg[bank];
      wire queue_hit = queue_valid & (queue_bank == BANK_ID) & ~cmd_hit;

      dmsc_ram_sp #(
          .WIDTH(STORE_LINE_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk       (clk),
          .enable    (cmd_hit | queue_hit),
          .write     (~bank_read_reg[bank]),
          .address   (cmd_hit ? bank_address_reg[bank] : queue_address),
          .write_data(cmd_hit ? cmd_store : queue_store),
          .read_data (bank_read_data[bank])
      );
    end
  endgenerate

  // P6 READ
  reg                    read_valid_reg;
  reg [BANK_INDEX_W-1:0] read_bank_reg;
  reg [       TAG_W-1:0] read_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= cmd_valid_reg & ~cmd_write_reg;
    end
  end

  always @(posedge clk) begin
    if (cmd_valid_reg && !cmd_write_reg) begin
      read_bank_reg <= cmd_bank;
      read_tag_reg  <= cmd_tag_reg;
    end
  end

  wire [ STORE_LINE_W-1:0] read_store = bank_read_data[read_bank_reg];

  // P6 CORRECT
  wire [       LINE_W-1:0] correct_data;
  wire [        WORDS-1:0] correct_poison;
  wire [        WORDS-1:0] correct_single;
  wire [        WORDS-1:0] correct_double;
  wire [WORDS*CHECK_W-1:0] correct_syndromes;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_decode
      wire [STORE_WORD_W-1:0] stored = read_store[word*STORE_WORD_W+:STORE_WORD_W];
      wire [ CODE_DATA_W-1:0] corrected;

      dmsc_secded_decode #(
          .DATA_W(CODE_DATA_W)
      ) u_decode (
          .data        (stored[CODE_DATA_W-1:0]),
          .check       (stored[STORE_WORD_W-1:CODE_DATA_W]),
          .corrected   (corrected),
          .syndrome    (correct_syndromes[word*CHECK_W+:CHECK_W]),
          .single_error(correct_single[word]),
          .double_error(correct_double[word])
      );

      assign correct_data[word*WORD_W+:WORD_W] = corrected[WORD_W-1:0];
      assign correct_poison[word] = corrected[WORD_W];
    end
  endgenerate

  // P7 READ RESULT
  // The corrected line is registered before any consumer sees it, because the check and
  // correction fill P6.
  reg                     result_valid_reg;
  reg [        TAG_W-1:0] result_tag_reg;
  reg [       LINE_W-1:0] result_data_reg;
  reg [        WORDS-1:0] result_poison_reg;
  reg [        WORDS-1:0] result_single_reg;
  reg [        WORDS-1:0] result_double_reg;
  reg [WORDS*CHECK_W-1:0] result_syndromes_reg;

  always @(posedge clk) begin
    if (rst) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= read_valid_reg;
    end
  end

  // The classes are reset, so they are known before the first read.
  always @(posedge clk) begin
    if (rst) begin
      result_single_reg <= {WORDS{1'b0}};
      result_double_reg <= {WORDS{1'b0}};
    end else if (read_valid_reg) begin
      result_single_reg <= correct_single;
      result_double_reg <= correct_double;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg) begin
      result_tag_reg       <= read_tag_reg;
      result_data_reg      <= correct_data;
      result_poison_reg    <= correct_poison;
      result_syndromes_reg <= correct_syndromes;
    end
  end

  // P7 DOUBLE-BIT FLAGS BY TAG GROUP
  // The result's double-bit flags also mark the line's poison and drive over a hundred loads.
  // The decision at P7 and the tracker entries take this copy instead, one set of flags for
  // each group of tags, zero unless the read's tag is in the group, so no flag drives more
  // than one group's logic.
  localparam GROUP_W = `DMSC_TRACKER_GROUP_W;

  reg  [TAG_GROUPS*WORDS-1:0] result_double_group_reg;
  wire [      TAG_GROUPS-1:0] read_group;

  genvar group;
  generate
    for (group = 0; group < TAG_GROUPS; group = group + 1) begin : g_group
      if (TAG_GROUPS > 1) begin : g_tag
        localparam [TAG_W-1:0] GROUP_BASE = group << GROUP_W;
        assign read_group[group] = read_valid_reg &
            (read_tag_reg[TAG_W-1:GROUP_W] == GROUP_BASE[TAG_W-1:GROUP_W]);
      end else begin : g_all
        assign read_group[group] = read_valid_reg;
      end
    end
  endgenerate

  integer group_index;

  always @(posedge clk) begin
    if (rst) begin
      result_double_group_reg <= {(TAG_GROUPS * WORDS) {1'b0}};
    end else begin
      for (group_index = 0; group_index < TAG_GROUPS; group_index = group_index + 1) begin
        result_double_group_reg[group_index*WORDS+:WORDS] <=
            correct_double & {WORDS{read_group[group_index]}};
      end
    end
  end

  assign m_rd_valid        = result_valid_reg;
  assign m_rd_tag          = result_tag_reg;
  assign m_rd_data         = result_data_reg;
  assign m_rd_poison       = result_poison_reg;
  assign m_rd_single       = result_single_reg;
  assign m_rd_double       = result_double_reg;
  assign m_rd_syndromes    = result_syndromes_reg;
  assign m_rd_double_group = result_double_group_reg;

endmodule
