// Memory request unit of a slice: misses, victim writes, write ordering and fills.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_mem_req #(
    parameter TRACKERS      = `DMSC_CFG_TRACKERS,
    parameter VICTIM_LINES  = `DMSC_CFG_VICTIM_LINES,
    parameter WRITE_TABLE   = `DMSC_CFG_WRITE_TABLE,
    parameter FAILED_TABLE  = `DMSC_CFG_FAILED_TABLE,
    parameter BLOCKED_READS = 8
) (
    input clk,
    input rst,

    // MISSES FROM P4
    input                        s_miss_valid,
    input [$clog2(TRACKERS)-1:0] s_miss_tracker,
    input [      `DMSC_LA_W-1:0] s_miss_la,
    input                        s_miss_prefetch,

    // READ HANDOVER
    input                        s_handover_valid,
    input [$clog2(TRACKERS)-1:0] s_handover_from,
    input [$clog2(TRACKERS)-1:0] s_handover_to,

    // VICTIM RESERVATION AT P0
    output victim_available,
    input  victim_reserve,

    // VICTIM AND WRITE-AROUND DATA
    input                         s_victim_valid,
    input [       `DMSC_LA_W-1:0] s_victim_la,
    input [     `DMSC_LINE_W-1:0] s_victim_data,
    input [`DMSC_LINE_MASK_W-1:0] s_victim_strb,
    input [ `DMSC_LINE_WORDS-1:0] s_victim_poison,

    // FILLS
    output                        m_fill_valid,
    input                         m_fill_ready,
    output [$clog2(TRACKERS)-1:0] m_fill_tracker,
    output [$clog2(TRACKERS)-1:0] m_fill_origin,   // the tracker that sent the read
    output [    `DMSC_LINE_W-1:0] m_fill_data,
    output [`DMSC_LINE_WORDS-1:0] m_fill_poison,

    // MEMORY READS
    output                       m_mrd_valid,
    input                        m_mrd_ready,
    output [     `DMSC_LA_W-1:0] m_mrd_la,
    output [`DMSC_MEM_TAG_W-1:0] m_mrd_tag,
    output                       m_mrd_prefetch,

    input                         s_mrd_valid,
    output                        s_mrd_ready,
    // Tags above the tracker or table index are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  [ `DMSC_MEM_TAG_W-1:0] s_mrd_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [    `DMSC_LINE_W-1:0] s_mrd_data,
    input  [`DMSC_LINE_WORDS-1:0] s_mrd_poison,
    input                         s_mrd_error,

    // MEMORY WRITES
    output                         m_mwr_valid,
    input                          m_mwr_ready,
    output [       `DMSC_LA_W-1:0] m_mwr_la,
    output [  `DMSC_MEM_TAG_W-1:0] m_mwr_tag,
    output [     `DMSC_LINE_W-1:0] m_mwr_data,
    output [`DMSC_LINE_MASK_W-1:0] m_mwr_strb,
    output [ `DMSC_LINE_WORDS-1:0] m_mwr_poison,

    input                       s_mwr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input [`DMSC_MEM_TAG_W-1:0] s_mwr_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input                       s_mwr_error,

    // FAILED-WRITE RELEASE
    input  release_all,
    output failed_overflow,

    // WHOLE-LINE HOST WRITES INTO THE CACHE
    input                  s_whole_valid,
    input [`DMSC_LA_W-1:0] s_whole_la,

    // WRITES OUTSTANDING, FOR MAINTENANCE DRAINS
    output [WRITE_TABLE-1:0] write_busy,

    // FAILED WRITE OF A LINE THE PIPELINE READS
    input  [`DMSC_LA_W-1:0] hit_la,
    output                  hit_failed
);

  localparam TRACKER_W = $clog2(TRACKERS);
  localparam LA_W = `DMSC_LA_W;
  localparam LINE_W = `DMSC_LINE_W;
  localparam MASK_W = `DMSC_LINE_MASK_W;
  localparam WORDS = `DMSC_LINE_WORDS;
  localparam TAG_W = `DMSC_MEM_TAG_W;
  localparam INDEX_W = (WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1;
  localparam SLOT_W = (VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1;
  localparam VICTIM_COUNT_W = $clog2(VICTIM_LINES + 1);
  localparam TABLE_COUNT_W = $clog2(WRITE_TABLE + 1);
  localparam FILL_W = TRACKER_W + WORDS + LINE_W;

  // WRITE RESPONSE STAGE
  reg                    b_valid_reg;
  reg  [    INDEX_W-1:0] b_index_reg;
  reg  [WRITE_TABLE-1:0] b_select_reg;  // one-hot of the index while a response is taken
  reg                    b_error_reg;

  wire [WRITE_TABLE-1:0] response_select;

  dmsc_decode #(
      .N(WRITE_TABLE)
  ) u_response_select (
      .valid (s_mwr_valid),
      .index (s_mwr_tag[INDEX_W-1:0]),
      .select(response_select)
  );

  // The index is reset because it also forms the table's release mask while no response is
  // taken. The response is also registered one-hot, because the decode of the index lay on
  // the read lookup's path into the miss queue.
  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg  <= 1'b0;
      b_index_reg  <= {INDEX_W{1'b0}};
      b_select_reg <= {WRITE_TABLE{1'b0}};
    end else begin
      b_valid_reg  <= s_mwr_valid;
      b_select_reg <= response_select;
      if (s_mwr_valid) b_index_reg <= s_mwr_tag[INDEX_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (s_mwr_valid) begin
      b_error_reg <= s_mwr_error;
    end
  end

  wire                      write_failed = b_valid_reg & b_error_reg;

  // RESERVATIONS
  // A reservation takes a victim slot, freed when memory accepts the write, and a table
  // entry, freed by the write response.
  reg  [VICTIM_COUNT_W-1:0] victim_credit_reg;
  reg  [ TABLE_COUNT_W-1:0] table_credit_reg;
  wire                      write_accept = m_mwr_valid & m_mwr_ready;

  always @(posedge clk) begin
    if (rst) begin
      victim_credit_reg <= VICTIM_LINES[VICTIM_COUNT_W-1:0];
      table_credit_reg  <= WRITE_TABLE[TABLE_COUNT_W-1:0];
    end else begin
      victim_credit_reg <= victim_credit_reg - {{(VICTIM_COUNT_W - 1) {1'b0}}, victim_reserve}
          + {{(VICTIM_COUNT_W - 1) {1'b0}}, write_accept};
      table_credit_reg <= table_credit_reg - {{(TABLE_COUNT_W - 1) {1'b0}}, victim_reserve}
          + {{(TABLE_COUNT_W - 1) {1'b0}}, b_valid_reg};
    end
  end

  assign victim_available = (victim_credit_reg != {VICTIM_COUNT_W{1'b0}}) &
      (table_credit_reg != {TABLE_COUNT_W{1'b0}});

  // VICTIM BUFFER
  wire [SLOT_W-1:0] victim_slot;
  wire              buffer_read;
  wire [SLOT_W-1:0] buffer_read_slot;
  wire [LINE_W-1:0] buffer_data;
  wire [MASK_W-1:0] buffer_strb;
  wire [ WORDS-1:0] buffer_poison;
  reg               w2_valid_reg;
  reg  [SLOT_W-1:0] w2_slot_reg;

  dmsc_mem_req_victim_buffer #(
      .VICTIM_LINES(VICTIM_LINES)
  ) u_victim_buffer (
      .clk         (clk),
      .rst         (rst),
      .write_valid (s_victim_valid),
      .write_data  (s_victim_data),
      .write_strb  (s_victim_strb),
      .write_poison(s_victim_poison),
      .write_slot  (victim_slot),
      .read_enable (buffer_read),
      .read_slot   (buffer_read_slot),
      .read_data   (buffer_data),
      .read_strb   (buffer_strb),
      .read_poison (buffer_poison),
      .free_valid  (write_accept),
      .free_slot   (w2_slot_reg)
  );

  // PENDING-WRITE TABLE
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INDEX_W-1:0] alloc_index;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   LA_W-1:0] lookup_la;
  wire               lookup_blocked;
  wire [INDEX_W-1:0] lookup_wait_index;
  wire               issue_enable;
  wire               issue_valid;
  wire [INDEX_W-1:0] issue_index;
  wire [   LA_W-1:0] issue_la;
  wire [   LA_W-1:0] free_la;
  wire               free_full;
  wire               free_stale;

  dmsc_mem_req_write_table #(
      .WRITE_TABLE (WRITE_TABLE),
      .VICTIM_LINES(VICTIM_LINES)
  ) u_write_table (
      .clk              (clk),
      .rst              (rst),
      .alloc_valid      (s_victim_valid),
      .alloc_la         (s_victim_la),
      .alloc_slot       (victim_slot),
      .alloc_full       (&s_victim_strb),
      .alloc_index      (alloc_index),
      .lookup_la        (lookup_la),
      .lookup_blocked   (lookup_blocked),
      .lookup_wait_index(lookup_wait_index),
      .issue_enable     (issue_enable),
      .issue_valid      (issue_valid),
      .issue_index      (issue_index),
      .issue_slot       (buffer_read_slot),
      .issue_la         (issue_la),
      .free_valid       (b_valid_reg),
      .free_index       (b_index_reg),
      .free_select      (b_select_reg),
      .free_la          (free_la),
      .free_full        (free_full),
      .free_stale       (free_stale),
      .supersede_valid  (s_whole_valid),
      .supersede_la     (s_whole_la),
      .busy             (write_busy)
  );

  // WRITE ISSUE
  // Stage one reads the victim buffer and stage two holds the write for memory. A new
  // read starts only when stage one moves on, so the buffer output holds while it waits.
  reg                w1_valid_reg;
  reg  [INDEX_W-1:0] w1_index_reg;
  reg  [ SLOT_W-1:0] w1_slot_reg;
  reg  [   LA_W-1:0] w1_la_reg;
  reg  [INDEX_W-1:0] w2_index_reg;
  reg  [   LA_W-1:0] w2_la_reg;
  reg  [ LINE_W-1:0] w2_data_reg;
  reg  [ MASK_W-1:0] w2_strb_reg;
  reg  [  WORDS-1:0] w2_poison_reg;

  wire               w2_open = ~w2_valid_reg | m_mwr_ready;
  wire               w1_move = w1_valid_reg & w2_open;
  wire               issue_fire = issue_valid & issue_enable;

  assign issue_enable = ~w1_valid_reg | w1_move;
  assign buffer_read  = issue_fire;

  // The slots are reset because the second one also forms the buffer's release mask while
  // no write is accepted.
  always @(posedge clk) begin
    if (rst) begin
      w1_valid_reg <= 1'b0;
      w2_valid_reg <= 1'b0;
      w1_slot_reg  <= {SLOT_W{1'b0}};
      w2_slot_reg  <= {SLOT_W{1'b0}};
    end else begin
      if (issue_enable) begin
        w1_valid_reg <= issue_valid;
      end
      if (w2_open) begin
        w2_valid_reg <= w1_valid_reg;
      end
      if (issue_fire) begin
        w1_slot_reg <= buffer_read_slot;
      end
      if (w1_move) begin
        w2_slot_reg <= w1_slot_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_fire) begin
      w1_index_reg <= issue_index;
      w1_la_reg    <= issue_la;
    end
    if (w1_move) begin
      w2_index_reg  <= w1_index_reg;
      w2_la_reg     <= w1_la_reg;
      w2_data_reg   <= buffer_data;
      w2_strb_reg   <= buffer_strb;
      w2_poison_reg <= buffer_poison;
    end
  end

  reg [TAG_W-1:0] write_tag;
  always @* begin
    write_tag = {TAG_W{1'b0}};
    write_tag[INDEX_W-1:0] = w2_index_reg;
  end

  assign m_mwr_valid  = w2_valid_reg;
  assign m_mwr_la     = w2_la_reg;
  assign m_mwr_tag    = write_tag;
  assign m_mwr_data   = w2_data_reg;
  assign m_mwr_strb   = w2_strb_reg;
  assign m_mwr_poison = w2_poison_reg;

  // READ ISSUE
  dmsc_mem_req_read_issue #(
      .TRACKERS     (TRACKERS),
      .WRITE_TABLE  (WRITE_TABLE),
      .BLOCKED_READS(BLOCKED_READS)
  ) u_read_issue (
      .clk              (clk),
      .rst              (rst),
      .s_miss_valid     (s_miss_valid),
      .s_miss_tracker   (s_miss_tracker),
      .s_miss_la        (s_miss_la),
      .s_miss_prefetch  (s_miss_prefetch),
      .lookup_la        (lookup_la),
      .lookup_blocked   (lookup_blocked),
      .lookup_wait_index(lookup_wait_index),
      .free_valid       (b_valid_reg),
      .free_index       (b_index_reg),
      .m_mrd_valid      (m_mrd_valid),
      .m_mrd_ready      (m_mrd_ready),
      .m_mrd_la         (m_mrd_la),
      .m_mrd_tag        (m_mrd_tag),
      .m_mrd_prefetch   (m_mrd_prefetch)
  );

  // MISS ADDRESSES
  // The fill path looks up its address by tracker for the failed table and the log.
  wire [LA_W-1:0] fill_la;
  wire            fill_accept = s_mrd_valid & s_mrd_ready;

  dmsc_ram_1r1w #(
      .WIDTH(LA_W),
      .DEPTH(TRACKERS)
  ) u_miss_address (
      .clk          (clk),
      .read_enable  (fill_accept),
      .read_address (s_mrd_tag[TRACKER_W-1:0]),
      .read_data    (fill_la),
      .write_enable (s_miss_valid),
      .write_address(s_miss_tracker),
      .write_data   (s_miss_la)
  );

  // FAILED-WRITE TABLE
  // A whole-line write by a host ends the poisoning of its line as a successful write of the
  // whole line does, and an older write of the line that fails afterwards is not entered.
  wire fill_failed;

  dmsc_mem_req_failed_table #(
      .FAILED_TABLE(FAILED_TABLE)
  ) u_failed_table (
      .clk          (clk),
      .rst          (rst),
      .add_valid    (write_failed & ~free_stale),
      .clear_valid  (b_valid_reg & ~b_error_reg & free_full),
      .update_la    (free_la),
      .release_all  (release_all),
      .whole_valid  (s_whole_valid),
      .whole_la     (s_whole_la),
      .lookup_la    (fill_la),
      .lookup_poison(fill_failed),
      .overflow     (failed_overflow),
      .hit_la       (hit_la),
      .hit_failed   (hit_failed)
  );

  // READ HANDOVER
  // A handover names the read of tracker from, whose fill then goes to tracker to. The entry
  // stays until that fill is taken, so a handover may come before the read returns.
  reg  [ TRACKERS-1:0] handover_valid_reg;
  reg  [TRACKER_W-1:0] handover_to_reg    [0:TRACKERS-1];
  wire [ TRACKERS-1:0] handover_select;
  wire [ TRACKERS-1:0] taken_select;
  wire                 fill_taken;

  assign fill_taken = m_fill_valid & m_fill_ready;

  dmsc_decode #(
      .N(TRACKERS)
  ) u_handover_select (
      .valid (s_handover_valid),
      .index (s_handover_from),
      .select(handover_select)
  );

  dmsc_decode #(
      .N(TRACKERS)
  ) u_taken_select (
      .valid (fill_taken),
      .index (m_fill_origin),
      .select(taken_select)
  );

  always @(posedge clk) begin
    if (rst) begin
      handover_valid_reg <= {TRACKERS{1'b0}};
    end else begin
      handover_valid_reg <= (handover_valid_reg | handover_select) & ~taken_select;
    end
  end

  always @(posedge clk) begin
    if (s_handover_valid) begin
      handover_to_reg[s_handover_from] <= s_handover_to;
    end
  end

  // The target of a returning read is looked up as it enters the fill stage. A fill that is
  // already past the lookup compares its origin with the handover of the cycle, and the result
  // is registered, so a fill on offer is retargeted from the cycle after the handover. The
  // handover's own cycle is kept off the fill output because the slice holds that fill back
  // then, and the compare would otherwise lie on the path into the tracker entries.
  wire [TRACKER_W-1:0] return_origin = s_mrd_tag[TRACKER_W-1:0];
  wire [TRACKER_W-1:0] return_target;

  assign return_target = (s_handover_valid && s_handover_from == return_origin) ? s_handover_to :
      handover_valid_reg[return_origin] ? handover_to_reg[return_origin] : return_origin;

  // FILL STAGE
  // A read error waits one cycle when a write error takes the log port in the same cycle.
  reg                  f1_valid_reg;
  reg  [TRACKER_W-1:0] f1_tracker_reg;  // origin
  reg  [TRACKER_W-1:0] f1_target_reg;
  reg  [   LINE_W-1:0] f1_data_reg;
  reg  [    WORDS-1:0] f1_poison_reg;
  reg                  f1_error_reg;

  wire                 hold_ready;
  wire                 f1_conflict = f1_error_reg & write_failed;
  wire                 f1_move = f1_valid_reg & ~f1_conflict & hold_ready;
  wire [    WORDS-1:0] f1_poison = (f1_error_reg | fill_failed) ? {WORDS{1'b1}} : f1_poison_reg;
  wire [TRACKER_W-1:0] f1_target;

  assign f1_target = (s_handover_valid && s_handover_from == f1_tracker_reg) ? s_handover_to :
      f1_target_reg;
  assign s_mrd_ready = ~f1_valid_reg | f1_move;

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
    end else if (s_mrd_ready) begin
      f1_valid_reg <= s_mrd_valid;
    end
  end

  always @(posedge clk) begin
    if (fill_accept) begin
      f1_tracker_reg <= return_origin;
      f1_target_reg  <= return_target;
      f1_data_reg    <= s_mrd_data;
      f1_poison_reg  <= s_mrd_poison;
      f1_error_reg   <= s_mrd_error;
    end else begin
      f1_target_reg <= f1_target;
    end
  end

  // FILL OUTPUT
  // A fill that finds the output stage empty is offered straight from the fill stage, and is
  // held only if the line buffer does not take it in that cycle. The stage is the two-entry
  // skid of dmsc_skid written out, so that a handover can retarget a fill held in it.
  reg                  held_valid_reg;
  reg  [   FILL_W-1:0] held_fill_reg;  // origin, poison, data
  reg  [TRACKER_W-1:0] held_target_reg;
  reg                  spare_valid_reg;  // also the inverse of the stage's ready
  reg  [   FILL_W-1:0] spare_fill_reg;
  reg  [TRACKER_W-1:0] spare_target_reg;

  wire                 f1_offer = f1_valid_reg & ~f1_conflict;
  wire [   FILL_W-1:0] f1_fill = {f1_tracker_reg, f1_poison, f1_data_reg};
  wire                 f1_direct = f1_offer & ~held_valid_reg & m_fill_ready;
  wire                 hold_push = f1_offer & ~f1_direct & ~spare_valid_reg;
  wire                 hold_pop = held_valid_reg & m_fill_ready;
  wire                 held_open = hold_pop | ~held_valid_reg;
  wire [TRACKER_W-1:0] held_origin = held_fill_reg[FILL_W-1-:TRACKER_W];
  wire [TRACKER_W-1:0] spare_origin = spare_fill_reg[FILL_W-1-:TRACKER_W];
  wire [TRACKER_W-1:0] held_target;
  wire [TRACKER_W-1:0] spare_target;

  assign held_target = (s_handover_valid && s_handover_from == held_origin) ? s_handover_to :
      held_target_reg;
  assign spare_target = (s_handover_valid && s_handover_from == spare_origin) ? s_handover_to :
      spare_target_reg;
  assign hold_ready = ~spare_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else if (spare_valid_reg) begin
      if (hold_pop) begin
        spare_valid_reg <= 1'b0;
      end
    end else if (hold_push) begin
      held_valid_reg  <= 1'b1;
      spare_valid_reg <= ~held_open;
    end else if (hold_pop) begin
      held_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (spare_valid_reg && hold_pop) begin
      held_fill_reg   <= spare_fill_reg;
      held_target_reg <= spare_target;
    end else if (hold_push && held_open) begin
      held_fill_reg   <= f1_fill;
      held_target_reg <= f1_target;
    end else begin
      held_target_reg <= held_target;
    end
  end

  always @(posedge clk) begin
    if (hold_push && !held_open) begin
      spare_fill_reg   <= f1_fill;
      spare_target_reg <= f1_target;
    end else begin
      spare_target_reg <= spare_target;
    end
  end

  wire [FILL_W-1:0] fill_out = held_valid_reg ? held_fill_reg : f1_fill;

  assign m_fill_valid   = held_valid_reg | f1_offer;
  assign m_fill_tracker = held_valid_reg ? held_target_reg : f1_target_reg;
  assign m_fill_origin  = fill_out[FILL_W-1-:TRACKER_W];
  assign m_fill_poison  = fill_out[LINE_W+:WORDS];
  assign m_fill_data    = fill_out[LINE_W-1:0];

endmodule
