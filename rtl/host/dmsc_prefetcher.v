// Stride detector of one host port, with its stream table and prefetch queue.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_prefetcher #(
    parameter STREAMS = `DMSC_CFG_PREFETCH_STREAMS,
    parameter SLICES  = `DMSC_CFG_SLICES
) (
    input clk,
    input rst,

    // SETTINGS
    input                           prefetch_enable,
    input                           host_enable,
    input                           fence,
    input [  `DMSC_PF_REGION_W-1:0] region_code,
    input                           region_write,
    input [  `DMSC_PF_DEGREE_W-1:0] degree,
    input [`DMSC_PF_DISTANCE_W-1:0] distance,
    input [      `DMSC_CLASS_W-1:0] host_class,
    input                           throttle,

    // TRAINING
    input                      s_train_valid,
    input [`DMSC_REQ_OP_W-1:0] s_train_op,
    input [    `DMSC_LA_W-1:0] s_train_la,

    // OFFER
    output [       SLICES-1:0] m_pf_valid,
    input  [       SLICES-1:0] m_pf_ready,
    output [   `DMSC_LA_W-1:0] m_pf_la,
    output [`DMSC_CLASS_W-1:0] m_pf_class,

    // EVENTS
    output                       issued,
    output [`DMSC_PF_DROP_W-1:0] dropped
);

  localparam LA_W = `DMSC_LA_W;
  localparam STRIDE_W = `DMSC_PF_STRIDE_W;
  localparam DEGREE_W = `DMSC_PF_DEGREE_W;
  localparam DISTANCE_W = `DMSC_PF_DISTANCE_W;
  localparam AHEAD_W = DISTANCE_W;
  localparam SLICE_W = `DMSC_SLICE_ID_W;
  localparam SLICE_INDEX_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam ENTRY_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam SMALL_LOG2 = `DMSC_PF_REGION_LINES_LOG2;
  localparam LOW_W = SMALL_LOG2 + `DMSC_PF_REGION_MAX;
  localparam SUM_W = LOW_W + 2;  // sign and carry past the largest region
  localparam STEP_W = `DMSC_PF_STRIDE_W + 2;  // four strides and the sign
  localparam HIGH_W = SUM_W - STEP_W + 1;
  localparam CANDIDATES = `DMSC_PF_DEGREE_MAX;
  localparam COUNT_W = 3;
  localparam QUEUE = `DMSC_PF_QUEUE;
  localparam QUEUE_INDEX_W = 2;
  localparam QUEUE_COUNT_W = 3;
  localparam AGE_W = 4;
  localparam integer LAST_AGE_COUNT = `DMSC_PF_AGE - 1;
  localparam integer LAST_ENTRY_INDEX = STREAMS - 1;
  localparam [AGE_W-1:0] LAST_AGE = LAST_AGE_COUNT[AGE_W-1:0];
  localparam [ENTRY_W-1:0] LAST_ENTRY = LAST_ENTRY_INDEX[ENTRY_W-1:0];

  // ENABLE
  // Every cycle that is not enabled clears the table, the pipeline and the queue.
  wire enabled = prefetch_enable & host_enable & ~fence & ~region_write;

  // REGION
  // Codes above the largest region are taken as the largest. Lines are compared and stepped
  // in their low bits, as many as the offset in the largest region, so the region code
  // enters only the match and the region check.
  wire [`DMSC_PF_REGION_W-1:0] region_clamped = (region_code > `DMSC_PF_REGION_MAX) ?
      `DMSC_PF_REGION_MAX : region_code;
  wire [LOW_W-1:0] offset_mask;
  wire [LA_W-1:0] region_mask = ~{{(LA_W - LOW_W) {1'b0}}, offset_mask};

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < LOW_W; bit_index = bit_index + 1) begin : g_offset_mask
      if (bit_index < SMALL_LOG2) begin : g_always
        assign offset_mask[bit_index] = 1'b1;
      end else begin : g_coded
        localparam [`DMSC_PF_REGION_W-1:0] FIRST_CODE = bit_index - SMALL_LOG2 + 1;
        assign offset_mask[bit_index] = (region_clamped >= FIRST_CODE);
      end
    end
  endgenerate

  // STREAM TABLE
  reg  [ STREAMS-1:0] entry_valid_reg;
  reg  [    LA_W-1:0] entry_line_reg  [0:STREAMS-1];
  reg  [STRIDE_W-1:0] entry_stride_reg[0:STREAMS-1];
  reg  [ AHEAD_W-1:0] entry_ahead_reg [0:STREAMS-1];
  reg  [   LOW_W-1:0] entry_asked_reg [0:STREAMS-1];
  reg  [ ENTRY_W-1:0] pointer_reg;
  wire [ STREAMS-1:0] pointer_onehot;

  dmsc_decode #(
      .N(STREAMS)
  ) u_pointer_decode (
      .valid (1'b1),
      .index (pointer_reg),
      .select(pointer_onehot)
  );

  // LOOKUP
  wire train_read = (s_train_op == `DMSC_REQ_READ_SHARED) |
      (s_train_op == `DMSC_REQ_READ_OWN) | (s_train_op == `DMSC_REQ_READ_ONCE);
  wire train = enabled & s_train_valid & train_read;

  // Access in the update stage, whose entry is written at the end of this cycle
  reg update_valid_reg;
  reg [LA_W-1:0] update_la_reg;
  reg update_hit_reg;
  reg [STREAMS-1:0] update_match_reg;
  reg [DEGREE_W-1:0] update_degree_reg;
  reg [DISTANCE_W-1:0] update_distance_reg;
  reg [LOW_W-1:0] update_last_low_reg;
  reg [STRIDE_W-1:0] update_stride_reg;
  reg [AHEAD_W-1:0] update_ahead_reg;
  reg [LOW_W-1:0] update_asked_reg;
  reg [LOW_W-1:0] update_base_reg;
  reg [STRIDE_W+1:0] update_triple_reg;  // three strides
  wire [STRIDE_W-1:0] written_stride;
  wire [AHEAD_W-1:0] written_ahead;
  wire [LOW_W-1:0] written_asked;

  wire [STREAMS-1:0] update_entry = update_hit_reg ? update_match_reg : pointer_onehot;
  wire [STREAMS-1:0] update_write = update_valid_reg ? update_entry : {STREAMS{1'b0}};
  wire [STREAMS-1:0] update_replace = (update_valid_reg & ~update_hit_reg) ? pointer_onehot :
      {STREAMS{1'b0}};

  // MATCH
  // An access in the same region as the one being updated takes that entry and its new
  // fields, so back-to-back accesses of one stream see each other in order. The entry that
  // the update replaces cannot match any other region.
  wire [STREAMS-1:0] table_match;
  wire follow = update_valid_reg & ~|((update_la_reg ^ s_train_la) & region_mask);

  genvar entry;
  generate
    for (entry = 0; entry < STREAMS; entry = entry + 1) begin : g_match
      assign table_match[entry] = entry_valid_reg[entry] & ~update_replace[entry] &
          ~|((entry_line_reg[entry] ^ s_train_la) & region_mask);
    end
  endgenerate

  wire    [ STREAMS-1:0] lookup_match = follow ? update_write : table_match;

  // ENTRY READ
  reg     [   LOW_W-1:0] table_last_low;
  reg     [STRIDE_W-1:0] table_stride;
  reg     [ AHEAD_W-1:0] table_ahead;
  reg     [   LOW_W-1:0] table_asked;
  integer                read_index;

  always @* begin
    table_last_low = {LOW_W{1'b0}};
    table_stride = {STRIDE_W{1'b0}};
    table_ahead = {AHEAD_W{1'b0}};
    table_asked = {LOW_W{1'b0}};
    for (read_index = 0; read_index < STREAMS; read_index = read_index + 1) begin
      if (table_match[read_index]) begin
        table_last_low = table_last_low | entry_line_reg[read_index][LOW_W-1:0];
        table_stride = table_stride | entry_stride_reg[read_index];
        table_ahead = table_ahead | entry_ahead_reg[read_index];
        table_asked = table_asked | entry_asked_reg[read_index];
      end
    end
  end

  always @(posedge clk) begin
    if (rst || !enabled) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= train;
    end
  end

  // The base of the candidates is chosen here, to keep the select out of the update's add.
  // The stream continues from the last line asked for while it stays ahead after this access,
  // and from this access otherwise.
  wire [LOW_W-1:0] train_low = s_train_la[LOW_W-1:0];
  wire written_far;
  wire [LOW_W-1:0] follow_base = written_far ? written_asked : train_low;
  wire [LOW_W-1:0] table_base = (table_ahead > 1) ? table_asked : train_low;
  wire [STRIDE_W+1:0] follow_triple = {{2{written_stride[STRIDE_W-1]}}, written_stride} +
      {written_stride[STRIDE_W-1], written_stride, 1'b0};
  wire [STRIDE_W+1:0] table_triple = {{2{table_stride[STRIDE_W-1]}}, table_stride} +
      {table_stride[STRIDE_W-1], table_stride, 1'b0};

  // Degree and distance are taken with the access, so a change applies from the next access.
  always @(posedge clk) begin
    update_la_reg <= s_train_la;
    update_hit_reg <= |lookup_match;
    update_match_reg <= lookup_match;
    update_degree_reg <= degree;
    update_distance_reg <= distance;
    if (follow) begin
      update_last_low_reg <= update_la_reg[LOW_W-1:0];
      update_stride_reg   <= written_stride;
      update_ahead_reg    <= written_ahead;
      update_asked_reg    <= written_asked;
      update_base_reg     <= follow_base;
      update_triple_reg   <= follow_triple;
    end else begin
      update_last_low_reg <= table_last_low;
      update_stride_reg   <= table_stride;
      update_ahead_reg    <= table_ahead;
      update_asked_reg    <= table_asked;
      update_base_reg     <= table_base;
      update_triple_reg   <= table_triple;
    end
  end

  // UPDATE
  wire [LOW_W-1:0] update_low = update_la_reg[LOW_W-1:0];

  // STRIDE MATCH
  // The lines of a hit share their region bits, so the difference of their low bits is the
  // difference of their offsets. It is a stride when it lies from -63 to 63 and is not 0.
  wire [LOW_W:0] difference = {1'b0, update_low} - {1'b0, update_last_low_reg};
  wire [LOW_W-STRIDE_W+1:0] difference_high = difference[LOW_W:STRIDE_W-1];
  wire difference_zero = (difference == {(LOW_W + 1) {1'b0}});
  wire difference_short = ((difference_high == {(LOW_W - STRIDE_W + 2) {1'b0}}) |
                           (difference_high == {(LOW_W - STRIDE_W + 2) {1'b1}})) &
      (difference[STRIDE_W-2:0] != {(STRIDE_W - 1) {1'b0}});
  wire [STRIDE_W-1:0] difference_stride = difference[STRIDE_W-1:0];

  wire hit = update_valid_reg & update_hit_reg;
  wire confirmed = hit & (update_stride_reg != {STRIDE_W{1'b0}}) & difference_short &
      (difference_stride == update_stride_reg);
  wire same_line = hit & difference_zero;

  // CANDIDATES
  // A step is at most four strides, so it fits STEP_W bits with its sign. Each sum adds only the
  // bits below the sign, and its high part is the base's high part, one above it or one below it,
  // chosen by the carry and the sign. The three high parts are matched against the access's
  // region from registers, so the region check waits only for the short add.
  wire [AHEAD_W-1:0] ahead_less = (update_ahead_reg == {AHEAD_W{1'b0}}) ? {AHEAD_W{1'b0}} :
      update_ahead_reg - 1'b1;
  wire [SUM_W-1:0] outside_mask = ~{2'b00, offset_mask};
  wire [SUM_W-1:0] candidate_sum[0:CANDIDATES-1];
  wire [CANDIDATES-1:0] candidate_allowed;
  wire [CANDIDATES-1:0] candidate_taken;
  wire [AHEAD_W:0] ahead_room = {1'b0, update_distance_reg} - {1'b0, ahead_less};
  wire [STEP_W-1:0] candidate_step[0:CANDIDATES-1];

  assign candidate_step[0] = {
    {(STEP_W - STRIDE_W) {update_stride_reg[STRIDE_W-1]}}, update_stride_reg
  };
  assign candidate_step[1] = {update_stride_reg[STRIDE_W-1], update_stride_reg, 1'b0};
  assign candidate_step[2] = update_triple_reg;
  assign candidate_step[3] = {update_stride_reg, 2'b00};

  wire [HIGH_W-1:0] base_high = {2'b00, update_base_reg[LOW_W-1:STEP_W-1]};
  wire [HIGH_W-1:0] base_high_up = base_high + 1'b1;
  wire [HIGH_W-1:0] base_high_down = base_high - 1'b1;
  wire [HIGH_W-1:0] high_mask = outside_mask[SUM_W-1:STEP_W-1];
  wire [HIGH_W-1:0] low_high = {2'b00, update_low[LOW_W-1:STEP_W-1]};
  wire high_match = ~|((base_high ^ low_high) & high_mask);
  wire high_match_up = ~|((base_high_up ^ low_high) & high_mask);
  wire high_match_down = ~|((base_high_down ^ low_high) & high_mask);

  genvar step;
  generate
    for (step = 0; step < CANDIDATES; step = step + 1) begin : g_candidate
      localparam [DEGREE_W-1:0] STEP_DEGREE = step + 1;
      localparam [AHEAD_W:0] STEP_AHEAD = step + 1;
      wire [STEP_W-1:0] part = {1'b0, update_base_reg[STEP_W-2:0]} +
          {1'b0, candidate_step[step][STEP_W-2:0]};
      wire carry = part[STEP_W-1];
      wire negative = candidate_step[step][STEP_W-1];
      wire [HIGH_W-1:0] high = (carry == negative) ? base_high : carry ? base_high_up :
          base_high_down;
      wire part_match = ~|((part[STEP_W-2:0] ^ update_low[STEP_W-2:0]) & outside_mask[STEP_W-2:0]);
      wire high_in_region = (carry == negative) ? high_match : carry ? high_match_up :
          high_match_down;

      assign candidate_sum[step] = {high, part[STEP_W-2:0]};
      assign candidate_allowed[step] = part_match & high_in_region &
          (update_degree_reg >= STEP_DEGREE) & ~ahead_room[AHEAD_W] & (ahead_room >= STEP_AHEAD);
    end
  endgenerate

  // Only a prefix of the four steps is taken. pick[n] is set when exactly n are taken by a
  // confirmed access, so the new fields are chosen in one level after the region checks.
  wire [CANDIDATES:0] pick;

  assign candidate_taken[0] = confirmed & candidate_allowed[0];
  assign candidate_taken[1] = confirmed & (&candidate_allowed[1:0]);
  assign candidate_taken[2] = confirmed & (&candidate_allowed[2:0]);
  assign candidate_taken[3] = confirmed & (&candidate_allowed[3:0]);

  assign pick[0] = confirmed & ~candidate_allowed[0];
  assign pick[1] = confirmed & candidate_allowed[0] & ~candidate_allowed[1];
  assign pick[2] = confirmed & (&candidate_allowed[1:0]) & ~candidate_allowed[2];
  assign pick[3] = confirmed & (&candidate_allowed[2:0]) & ~candidate_allowed[3];
  assign pick[4] = candidate_taken[3];

  wire [COUNT_W-1:0] candidate_count = {2'b00, candidate_taken[0]} +
      {2'b00, candidate_taken[1]} + {2'b00, candidate_taken[2]} + {2'b00, candidate_taken[3]};

  // NEW ENTRY FIELDS
  assign written_stride = (confirmed | same_line) ? update_stride_reg :
      (hit & difference_short) ? difference_stride : {STRIDE_W{1'b0}};

  // The sums of the new ahead count are formed beside the candidates. A confirmed access is
  // never on the same line.
  wire [ AHEAD_W-1:0] ahead_after[0:CANDIDATES];
  wire [CANDIDATES:0] far_after;

  generate
    for (step = 0; step <= CANDIDATES; step = step + 1) begin : g_ahead
      localparam [AHEAD_W-1:0] STEP_COUNT = step;
      assign ahead_after[step] = ahead_less + STEP_COUNT;
      assign far_after[step]   = (ahead_after[step] > 1);
    end
  endgenerate

  assign written_ahead = ({AHEAD_W{same_line}} & update_ahead_reg) |
      ({AHEAD_W{pick[0]}} & ahead_after[0]) | ({AHEAD_W{pick[1]}} & ahead_after[1]) |
      ({AHEAD_W{pick[2]}} & ahead_after[2]) | ({AHEAD_W{pick[3]}} & ahead_after[3]) |
      ({AHEAD_W{pick[4]}} & ahead_after[4]);
  assign written_far = (same_line & (update_ahead_reg > 1)) | (pick[0] & far_after[0]) |
      (pick[1] & far_after[1]) | (pick[2] & far_after[2]) | (pick[3] & far_after[3]) |
      (pick[4] & far_after[4]);
  assign written_asked = ({LOW_W{~candidate_taken[0]}} & update_asked_reg) |
      ({LOW_W{pick[1]}} & candidate_sum[0][LOW_W-1:0]) |
      ({LOW_W{pick[2]}} & candidate_sum[1][LOW_W-1:0]) |
      ({LOW_W{pick[3]}} & candidate_sum[2][LOW_W-1:0]) |
      ({LOW_W{pick[4]}} & candidate_sum[3][LOW_W-1:0]);

  // TABLE WRITE
  generate
    for (entry = 0; entry < STREAMS; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (rst || !enabled) begin
          entry_valid_reg[entry] <= 1'b0;
        end else if (update_write[entry]) begin
          entry_valid_reg[entry] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (update_write[entry]) begin
          entry_line_reg[entry]   <= update_la_reg;
          entry_stride_reg[entry] <= written_stride;
          entry_ahead_reg[entry]  <= written_ahead;
          entry_asked_reg[entry]  <= written_asked;
        end
      end
    end
  endgenerate

  // The replacement pointer advances once for every new entry.
  always @(posedge clk) begin
    if (rst || !enabled) begin
      pointer_reg <= {ENTRY_W{1'b0}};
    end else if (update_valid_reg && !update_hit_reg) begin
      pointer_reg <= (pointer_reg == LAST_ENTRY) ? {ENTRY_W{1'b0}} : pointer_reg + 1'b1;
    end
  end

  // PUSH
  reg [COUNT_W-1:0] push_count_reg;
  reg [LA_W-LOW_W-1:0] push_high_reg;
  reg [LOW_W-1:0] push_low_reg[0:CANDIDATES-1];

  always @(posedge clk) begin
    if (rst || !enabled) begin
      push_count_reg <= {COUNT_W{1'b0}};
    end else begin
      push_count_reg <= candidate_count;
    end
  end

  integer candidate_index;

  always @(posedge clk) begin
    push_high_reg <= update_la_reg[LA_W-1:LOW_W];
    for (
        candidate_index = 0; candidate_index < CANDIDATES; candidate_index = candidate_index + 1
    ) begin
      push_low_reg[candidate_index] <= candidate_sum[candidate_index][LOW_W-1:0];
    end
  end

  // CANDIDATE LINES
  wire [LA_W-1:0] candidate_la[0:CANDIDATES-1];
  wire [SLICE_INDEX_W-1:0] candidate_slice[0:CANDIDATES-1];

  generate
    for (step = 0; step < CANDIDATES; step = step + 1) begin : g_line
      // verilator lint_off UNUSEDSIGNAL
      wire [SLICE_W-1:0] slice;  // bits above the slice index are 0
      // verilator lint_on UNUSEDSIGNAL

      assign candidate_la[step] = {push_high_reg, push_low_reg[step]};

      dmsc_slice_hash #(
          .SLICES(SLICES)
      ) u_slice_hash (
          .la   (candidate_la[step]),
          .slice(slice)
      );

      assign candidate_slice[step] = slice[SLICE_INDEX_W-1:0];
    end
  endgenerate

  // ROOM
  // Only entries free at the start of the cycle take candidates, and the rest are dropped.
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;
  reg [QUEUE_INDEX_W-1:0] queue_head_reg;
  wire [QUEUE_COUNT_W-1:0] queue_room = QUEUE[QUEUE_COUNT_W-1:0] - queue_count_reg;
  wire [      COUNT_W-1:0] push_count = !enabled ? {COUNT_W{1'b0}} :
      (push_count_reg < queue_room) ? push_count_reg : queue_room;
  wire [COUNT_W-1:0] push_overflow = enabled ? push_count_reg - push_count : {COUNT_W{1'b0}};
  wire [QUEUE_INDEX_W-1:0] queue_tail = queue_head_reg + queue_count_reg[QUEUE_INDEX_W-1:0];

  // QUEUE
  reg [LA_W-1:0] queue_la_reg[0:QUEUE-1];
  reg [SLICE_INDEX_W-1:0] queue_slice_reg[0:QUEUE-1];

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin : g_slot
      localparam [QUEUE_INDEX_W-1:0] SLOT_ID = slot;
      wire [QUEUE_INDEX_W-1:0] position = SLOT_ID - queue_tail;

      always @(posedge clk) begin
        if ({1'b0, position} < push_count) begin
          queue_la_reg[slot]    <= candidate_la[position];
          queue_slice_reg[slot] <= candidate_slice[position];
        end
      end
    end
  endgenerate

  // HEAD
  reg [AGE_W-1:0] head_age_reg;
  wire head_valid = (queue_count_reg != {QUEUE_COUNT_W{1'b0}});
  wire [LA_W-1:0] head_la = queue_la_reg[queue_head_reg];
  wire [SLICE_INDEX_W-1:0] head_slice = queue_slice_reg[queue_head_reg];
  wire offer = enabled & ~throttle & head_valid;

  dmsc_decode #(
      .N(SLICES)
  ) u_offer_decode (
      .valid (offer),
      .index (head_slice),
      .select(m_pf_valid)
  );

  wire head_taken = |(m_pf_valid & m_pf_ready);
  wire head_aged = enabled & head_valid & (head_age_reg == LAST_AGE) & ~head_taken;
  wire head_leave = head_taken | head_aged;

  always @(posedge clk) begin
    if (rst || !enabled) begin
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
      queue_head_reg  <= {QUEUE_INDEX_W{1'b0}};
    end else begin
      queue_count_reg <= queue_count_reg - {{(QUEUE_COUNT_W - 1) {1'b0}}, head_leave} + push_count;
      queue_head_reg  <= queue_head_reg + {{(QUEUE_INDEX_W - 1) {1'b0}}, head_leave};
    end
  end

  // A head counts every cycle it spends at the head, offered or not.
  always @(posedge clk) begin
    if (rst || !enabled || head_leave || !head_valid) begin
      head_age_reg <= {AGE_W{1'b0}};
    end else begin
      head_age_reg <= head_age_reg + 1'b1;
    end
  end

  // CLASS OF THE OFFER
  // The head takes the host's class in the first cycle of an offer and keeps it while the
  // offer stays up.
  reg offer_held_reg;
  reg [`DMSC_CLASS_W-1:0] offer_class_reg;

  always @(posedge clk) begin
    if (rst) begin
      offer_held_reg <= 1'b0;
    end else begin
      offer_held_reg <= offer & ~head_leave;
    end
  end

  always @(posedge clk) begin
    if (offer && !offer_held_reg) begin
      offer_class_reg <= host_class;
    end
  end

  assign m_pf_la = head_la;
  assign m_pf_class = offer_held_reg ? offer_class_reg : host_class;

  // EVENTS
  // A cleared queue counts its entries, and an enabled cycle counts the candidates that found
  // no room and an aged head.
  assign issued = head_taken;
  assign dropped = !enabled ? queue_count_reg : push_overflow + {{(COUNT_W - 1) {1'b0}}, head_aged};

endmodule
