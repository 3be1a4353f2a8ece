// Per-tracker line buffer of two 256-bit halves with the fill and host data skids and the bank write path.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_line_buffer #(
    parameter TRACKERS   = `DMSC_CFG_TRACKERS,
    parameter CACHE_WAYS = `DMSC_CFG_CACHE_WAYS,
    parameter CACHE_SETS = `DMSC_CFG_CACHE_SETS
) (
    input clk,
    input rst,

    // P7 WRITE, FULL LINE
    input                        p7_write,
    input [$clog2(TRACKERS)-1:0] p7_index,
    input [    `DMSC_LINE_W-1:0] p7_data,
    input [`DMSC_LINE_WORDS-1:0] p7_poison,

    // HOST DATA BEATS
    input                           s_dat_valid,
    output                          s_dat_ready,
    input  [   `DMSC_HOST_ID_W-1:0] s_dat_host,
    input  [`DMSC_TRACKER_ID_W-1:0] s_dat_tracker,
    input                           s_dat_beat,
    input                           s_dat_kind,
    input  [  `DMSC_BEAT_WORDS-1:0] s_dat_poison,
    input  [ `DMSC_BEAT_MASK_W-1:0] s_dat_mask,
    input  [      `DMSC_BEAT_W-1:0] s_dat_data,
    output                          beat_head_valid,
    output [   `DMSC_HOST_ID_W-1:0] beat_head_host,
    output [`DMSC_TRACKER_ID_W-1:0] beat_head_tracker,
    output                          beat_head_beat,
    output                          beat_head_kind,
    input                           beat_head_ok,
    output                          beat_win,
    output                          beat_dropped,

    // MEMORY FILLS
    input                         s_fill_valid,
    output                        s_fill_ready,
    input  [$clog2(TRACKERS)-1:0] s_fill_tracker,
    input  [    `DMSC_LINE_W-1:0] s_fill_data,
    input  [`DMSC_LINE_WORDS-1:0] s_fill_poison,
    output                        fill_taken,
    output [$clog2(TRACKERS)-1:0] fill_index,
    output                        fill_to_cache,

    // PER-TRACKER STATE FOR FILLS AND FEEDS
    input [                   TRACKERS-1:0] tracker_prefetch,
    input [                   TRACKERS-1:0] tracker_locked,
    input [                   TRACKERS-1:0] tracker_fill_cache,
    input [TRACKERS*$clog2(CACHE_WAYS)-1:0] tracker_way,
    input [TRACKERS*$clog2(CACHE_SETS)-1:0] tracker_set,

    // READ PORT: P6 FIRST, THEN THE WRITEBACK FEEDER, THEN THE SEND SCHEDULER
    input                          p6_read,
    input  [ $clog2(TRACKERS)-1:0] p6_index,
    input                          feed_request,
    input  [ $clog2(TRACKERS)-1:0] feed_index,
    input                          send_request,
    input  [ $clog2(TRACKERS)-1:0] send_index,
    output                         send_grant,
    output [     `DMSC_LINE_W-1:0] read_data,
    output [`DMSC_LINE_MASK_W-1:0] read_mask,
    output [ `DMSC_LINE_WORDS-1:0] read_poison,

    // BANK WRITE QUEUE, P7 UPDATES AND FILLS OR FEEDS
    input                           p7_bwq_valid,
    input  [$clog2(CACHE_SETS)-1:0] p7_bwq_set,
    input  [$clog2(CACHE_WAYS)-1:0] p7_bwq_way,
    input  [  $clog2(TRACKERS)-1:0] p7_bwq_tag,
    input  [      `DMSC_LINE_W-1:0] p7_bwq_data,
    input  [  `DMSC_LINE_WORDS-1:0] p7_bwq_poison,
    output [                   3:0] update_free,
    output                          feed_pushed,
    output [  $clog2(TRACKERS)-1:0] feed_pushed_index,
    output                          m_bwq_valid,
    input                           m_bwq_ready,
    output [$clog2(CACHE_SETS)-1:0] m_bwq_set,
    output [$clog2(CACHE_WAYS)-1:0] m_bwq_way,
    output [  $clog2(TRACKERS)-1:0] m_bwq_tag,
    output [      `DMSC_LINE_W-1:0] m_bwq_data,
    output [  `DMSC_LINE_WORDS-1:0] m_bwq_poison
);

  localparam TRACKER_W = $clog2(TRACKERS);
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam BEAT_W = `DMSC_BEAT_W;
  localparam BEAT_MASK_W = `DMSC_BEAT_MASK_W;
  localparam BEAT_WORDS = `DMSC_BEAT_WORDS;
  localparam LINE_W = `DMSC_LINE_W;
  localparam WORDS = `DMSC_LINE_WORDS;
  localparam HALF_W = BEAT_W + BEAT_MASK_W + BEAT_WORDS;
  localparam DAT_W = `DMSC_HOST_ID_W + `DMSC_TRACKER_ID_W + 2 + BEAT_WORDS + BEAT_MASK_W + BEAT_W;
  localparam BWQ_W = CSET_W + CWAY_W + TRACKER_W + LINE_W + WORDS;
  localparam UPDATE_SLOTS = 8;
  localparam FILL_SLOTS = 2;

  // HOST DATA SKID
  // A beat that finds the skid empty is written straight from the crossbar, and only a beat
  // that cannot be written in its cycle is held. The ready stays registered.
  wire dat_held;
  wire [DAT_W-1:0] dat_held_data;
  wire dat_valid;
  wire [DAT_W-1:0] dat_head;
  wire dat_pop;
  wire [DAT_W-1:0] dat_in = {
    s_dat_host, s_dat_tracker, s_dat_beat, s_dat_kind, s_dat_poison, s_dat_mask, s_dat_data
  };

  dmsc_skid #(
      .WIDTH(DAT_W)
  ) u_dat_skid (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_dat_valid & ~(dat_pop & ~dat_held)),
      .s_ready(s_dat_ready),
      .s_data (dat_in),
      .m_valid(dat_held),
      .m_ready(dat_pop & dat_held),
      .m_data (dat_held_data)
  );

  assign dat_valid = dat_held | s_dat_valid;
  assign dat_head  = dat_held ? dat_held_data : dat_in;

  wire [     BEAT_W-1:0] dat_data = dat_head[BEAT_W-1:0];
  wire [BEAT_MASK_W-1:0] dat_mask = dat_head[BEAT_W+:BEAT_MASK_W];
  wire [ BEAT_WORDS-1:0] dat_poison = dat_head[BEAT_W+BEAT_MASK_W+:BEAT_WORDS];

  assign beat_head_kind    = dat_head[BEAT_W+BEAT_MASK_W+BEAT_WORDS];
  assign beat_head_beat    = dat_head[BEAT_W+BEAT_MASK_W+BEAT_WORDS+1];
  assign beat_head_tracker = dat_head[BEAT_W+BEAT_MASK_W+BEAT_WORDS+2+:`DMSC_TRACKER_ID_W];
  assign beat_head_host    = dat_head[DAT_W-1-:`DMSC_HOST_ID_W];
  assign beat_head_valid   = dat_valid;

  // FILLS
  // The memory request unit registers its fill output, so fills are taken from it directly.
  wire                 fill_valid = s_fill_valid;
  wire [TRACKER_W-1:0] fill_tracker = s_fill_tracker;
  wire [   LINE_W-1:0] fill_data = s_fill_data;
  wire [    WORDS-1:0] fill_poison = s_fill_poison;
  wire                 fill_pop;

  assign s_fill_ready = fill_pop;

  wire fill_locked = tracker_locked[fill_tracker];
  // A poisoned prefetch fill is not written into the cache. The poison comes late from the
  // memory request unit's failed-write lookup, so it only cancels the push, and such a fill
  // still waits for bank write queue space like any fill to the cache.
  wire fill_discard = tracker_prefetch[fill_tracker] & (|fill_poison);
  wire fill_cache_way = tracker_fill_cache[fill_tracker] & ~fill_locked;
  wire fill_cache = fill_cache_way & ~fill_discard;

  // BANK WRITE QUEUES
  wire fill_queue_ready;
  wire fill_queue_valid;
  wire [BWQ_W-1:0] fill_queue_head;
  // Space was reserved at P0, so the ready is read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire update_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire update_queue_valid;
  wire [BWQ_W-1:0] update_queue_head;
  wire [3:0] update_level;
  // Fills wait on the ready, not the level.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] fill_level;
  /* verilator lint_on UNUSEDSIGNAL */
  reg feed_data_reg;
  reg [TRACKER_W-1:0] feed_data_index_reg;

  // WRITE PORT
  // P7 owns the write port in its cycle. Host beats and fills alternate for the rest, and
  // a fill that must also reach the cache waits for bank write queue space.
  reg alternate_reg;
  wire fill_can = fill_valid & ~p7_write & ~feed_data_reg & (fill_queue_ready | ~fill_cache_way);
  wire dat_can = dat_valid & ~p7_write;
  wire dat_wins = dat_can & (~fill_can | alternate_reg);
  wire fill_wins = fill_can & ~dat_wins;

  assign dat_pop  = dat_wins;
  assign fill_pop = fill_wins;
  wire beat_taken = dat_wins & beat_head_ok;
  assign beat_win = dat_wins;
  assign beat_dropped = dat_wins & ~beat_head_ok;
  assign fill_taken = fill_wins;
  assign fill_index = fill_tracker;
  assign fill_to_cache = fill_cache;

  always @(posedge clk) begin
    if (rst) begin
      alternate_reg <= 1'b0;
    end else if (dat_wins || fill_wins) begin
      alternate_reg <= fill_wins;
    end
  end

  wire write_low = p7_write | (fill_wins & ~fill_locked) | (beat_taken & ~beat_head_beat);
  wire write_high = p7_write | (fill_wins & ~fill_locked) | (beat_taken & beat_head_beat);
  wire [TRACKER_W-1:0] write_index = p7_write ? p7_index : fill_wins ? fill_tracker :
      beat_head_tracker[TRACKER_W-1:0];
  wire [LINE_W-1:0] full_data = p7_write ? p7_data : fill_data;
  wire [WORDS-1:0] full_poison = p7_write ? p7_poison : fill_poison;
  wire full_line = p7_write | fill_wins;
  wire [HALF_W-1:0] low_half = full_line ?
      {full_poison[BEAT_WORDS-1:0], {BEAT_MASK_W{1'b1}}, full_data[BEAT_W-1:0]} :
      {dat_poison, dat_mask, dat_data};
  wire [HALF_W-1:0] high_half = full_line ?
      {full_poison[WORDS-1:BEAT_WORDS], {BEAT_MASK_W{1'b1}}, full_data[LINE_W-1:BEAT_W]} :
      {dat_poison, dat_mask, dat_data};

  // READ PORT
  // A feed pushes in the cycle after its grant, while the queue's ready still shows the slot
  // that push takes, so no feed is granted in the cycle of the previous feed's push.
  wire feed_go = feed_request & ~p6_read & fill_queue_ready & ~feed_data_reg &
      ~(fill_wins & fill_cache_way);
  wire send_go = send_request & ~p6_read & ~feed_go;
  wire read_enable = p6_read | feed_go | send_go;
  wire [TRACKER_W-1:0] read_index = p6_read ? p6_index : feed_go ? feed_index : send_index;

  assign send_grant = send_go;

  wire [HALF_W-1:0] low_read;
  wire [HALF_W-1:0] high_read;

  dmsc_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(TRACKERS)
  ) u_low (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_index),
      .read_data    (low_read),
      .write_enable (write_low),
      .write_address(write_index),
      .write_data   (low_half)
  );

  dmsc_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(TRACKERS)
  ) u_high (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_index),
      .read_data    (high_read),
      .write_enable (write_high),
      .write_address(write_index),
      .write_data   (high_half)
  );

  assign read_data   = {high_read[BEAT_W-1:0], low_read[BEAT_W-1:0]};
  assign read_mask   = {high_read[BEAT_W+:BEAT_MASK_W], low_read[BEAT_W+:BEAT_MASK_W]};
  assign read_poison = {high_read[HALF_W-1-:BEAT_WORDS], low_read[HALF_W-1-:BEAT_WORDS]};

  // WRITEBACK FEED
  // The line read for a feed is pushed toward the cache in the next cycle.
  // The index is reset because it also masks the feed request while no feed is pushed.
  always @(posedge clk) begin
    if (rst) begin
      feed_data_reg       <= 1'b0;
      feed_data_index_reg <= {TRACKER_W{1'b0}};
    end else begin
      feed_data_reg <= feed_go;
      if (feed_go) feed_data_index_reg <= feed_index;
    end
  end

  assign feed_pushed = feed_data_reg;
  assign feed_pushed_index = feed_data_index_reg;

  wire fill_push = fill_wins & fill_cache;
  wire [TRACKER_W-1:0] fill_queue_tag = feed_data_reg ? feed_data_index_reg : fill_tracker;
  wire [LINE_W-1:0] fill_queue_data = feed_data_reg ? read_data : fill_data;
  wire [WORDS-1:0] fill_queue_poison = feed_data_reg ? read_poison : fill_poison;

  dmsc_fifo #(
      .WIDTH(BWQ_W),
      .DEPTH(FILL_SLOTS)
  ) u_fill_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(fill_push | feed_data_reg),
      .s_ready(fill_queue_ready),
      .s_data({
        tracker_set[fill_queue_tag*CSET_W+:CSET_W],
        tracker_way[fill_queue_tag*CWAY_W+:CWAY_W],
        fill_queue_tag,
        fill_queue_poison,
        fill_queue_data
      }),
      .m_valid(fill_queue_valid),
      .m_ready(m_bwq_ready & ~update_queue_valid),
      .m_data(fill_queue_head),
      .level(fill_level)
  );

  dmsc_fifo #(
      .WIDTH(BWQ_W),
      .DEPTH(UPDATE_SLOTS)
  ) u_update_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(p7_bwq_valid),
      .s_ready(update_queue_ready),
      .s_data ({p7_bwq_set, p7_bwq_way, p7_bwq_tag, p7_bwq_poison, p7_bwq_data}),
      .m_valid(update_queue_valid),
      .m_ready(m_bwq_ready),
      .m_data (update_queue_head),
      .level  (update_level)
  );

  assign update_free = UPDATE_SLOTS[3:0] - update_level;

  wire [BWQ_W-1:0] bwq_head = update_queue_valid ? update_queue_head : fill_queue_head;

  assign m_bwq_valid  = update_queue_valid | fill_queue_valid;
  assign m_bwq_set    = bwq_head[BWQ_W-1-:CSET_W];
  assign m_bwq_way    = bwq_head[BWQ_W-CSET_W-1-:CWAY_W];
  assign m_bwq_tag    = bwq_head[LINE_W+WORDS+:TRACKER_W];
  assign m_bwq_poison = bwq_head[LINE_W+:WORDS];
  assign m_bwq_data   = bwq_head[LINE_W-1:0];

endmodule
