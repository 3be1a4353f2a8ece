// Proof harness for the stride detector with free accesses, settings, throttle and takes.
`include "dmsc_defs.vh"

module prefetcher_proof #(
    parameter STREAMS = 2,
    parameter SLICES  = 2
) (
    input                           clk,
    input                           rst,
    input                           prefetch_enable,
    input                           host_enable,
    input                           fence,
    input [  `DMSC_PF_REGION_W-1:0] region_code,
    input                           region_write,
    input [  `DMSC_PF_DEGREE_W-1:0] degree,
    input [`DMSC_PF_DISTANCE_W-1:0] distance,
    input [      `DMSC_CLASS_W-1:0] host_class,
    input                           throttle,
    input                           s_train_valid,
    input [     `DMSC_REQ_OP_W-1:0] s_train_op,
    input [         `DMSC_LA_W-1:0] s_train_la,
    input [             SLICES-1:0] m_pf_ready,
    input                           choose,
    input [                    1:0] choose_step
);

  localparam LA_W = `DMSC_LA_W;
  localparam QUEUE = `DMSC_PF_QUEUE;
  localparam SLICE_W = `DMSC_SLICE_ID_W;
  localparam SLICE_INDEX_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam LOW_W = `DMSC_PF_REGION_LINES_LOG2 + `DMSC_PF_REGION_MAX;

  wire [         SLICES-1:0] m_pf_valid;
  wire [           LA_W-1:0] m_pf_la;
  wire [  `DMSC_CLASS_W-1:0] m_pf_class;
  wire                       issued;
  wire [`DMSC_PF_DROP_W-1:0] dropped;

  dmsc_prefetcher #(
      .STREAMS(STREAMS),
      .SLICES (SLICES)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .prefetch_enable(prefetch_enable),
      .host_enable    (host_enable),
      .fence          (fence),
      .region_code    (region_code),
      .region_write   (region_write),
      .degree         (degree),
      .distance       (distance),
      .host_class     (host_class),
      .throttle       (throttle),
      .s_train_valid  (s_train_valid),
      .s_train_op     (s_train_op),
      .s_train_la     (s_train_la),
      .m_pf_valid     (m_pf_valid),
      .m_pf_ready     (m_pf_ready),
      .m_pf_la        (m_pf_la),
      .m_pf_class     (m_pf_class),
      .issued         (issued),
      .dropped        (dropped)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // REGION CODE
  // The code changes only with a region write, whose clear empties the detector.
  wire enabled = prefetch_enable & host_enable & ~fence & ~region_write;
  reg enabled_before;
  reg [`DMSC_PF_REGION_W-1:0] region_before;

  always @(posedge clk) begin
    enabled_before <= enabled;
    region_before  <= region_code;
  end

  always @* begin
    if (started && !rst && enabled && enabled_before) assume (region_code == region_before);
  end

  wire [LA_W-1:0] region_mask = ~{{(LA_W - LOW_W) {1'b0}}, u_dut.offset_mask};

  // ACCESSES TWO CYCLES BACK
  // Candidates reach the queue two cycles after their access, with the degree of its cycle.
  reg [LA_W-1:0] la_before;
  reg [LA_W-1:0] la_earlier;
  reg [`DMSC_PF_DEGREE_W-1:0] degree_before;
  reg [`DMSC_PF_DEGREE_W-1:0] degree_earlier;

  reg valid_before;
  reg valid_earlier;

  always @(posedge clk) begin
    valid_before   <= s_train_valid;
    valid_earlier  <= valid_before;
    la_before      <= s_train_la;
    la_earlier     <= la_before;
    degree_before  <= degree;
    degree_earlier <= degree_before;
  end

  wire [2:0] made = u_dut.push_count_reg;
  wire [LA_W-1:0] candidate[0:QUEUE-1];

  assign candidate[0] = u_dut.candidate_la[0];
  assign candidate[1] = u_dut.candidate_la[1];
  assign candidate[2] = u_dut.candidate_la[2];
  assign candidate[3] = u_dut.candidate_la[3];

  // REFERENCE QUEUE
  // Count and head age of the queue from the candidates made, the takes and the clears.
  reg [3:0] count_reg;
  reg [4:0] age_reg;
  wire [3:0] room = QUEUE - count_reg;
  wire [3:0] pushed = !enabled ? 4'd0 : ({1'b0, made} < room) ? {1'b0, made} : room;
  wire head_valid = (count_reg != 0);
  wire aged = enabled & head_valid & (age_reg == `DMSC_PF_AGE - 1) & ~issued;
  wire leave = issued | aged;
  wire [3:0] expected_drop = enabled ? {1'b0, made} - pushed + {3'd0, aged} : count_reg;

  always @(posedge clk) begin
    if (rst || !enabled) begin
      count_reg <= 4'd0;
    end else begin
      count_reg <= count_reg - {3'd0, leave} + pushed;
    end
  end

  always @(posedge clk) begin
    if (rst || !enabled || leave || !head_valid) begin
      age_reg <= 5'd0;
    end else begin
      age_reg <= age_reg + 1'b1;
    end
  end

  // TRACKED ENTRY
  // One pushed candidate, chosen freely, must leave the head in its turn with its own line.
  reg tracking;
  reg [3:0] ahead;
  reg [LA_W-1:0] tracked_la;
  wire start = enabled & choose & ~tracking & ({2'b00, choose_step} < pushed);
  wire tracked_leaves = tracking & leave & (ahead == 4'd0);

  always @(posedge clk) begin
    if (rst || !enabled) begin
      tracking <= 1'b0;
      ahead    <= 4'd0;
    end else if (start) begin
      tracking   <= 1'b1;
      ahead      <= count_reg - {3'd0, leave} + {2'b00, choose_step};
      tracked_la <= candidate[choose_step];
    end else if (tracked_leaves) begin
      tracking <= 1'b0;
    end else if (tracking && leave) begin
      ahead <= ahead - 1'b1;
    end
  end

  wire [1:0] tracked_slot = u_dut.queue_head_reg + ahead[1:0];

  // SLICE OF THE HEAD
  wire [SLICE_W-1:0] head_slice;

  dmsc_slice_hash #(
      .SLICES(SLICES)
  ) u_slice_hash (
      .la   (m_pf_la),
      .slice(head_slice)
  );

  wire [SLICES-1:0] head_onehot = {{(SLICES - 1) {1'b0}}, 1'b1} << head_slice;

  // Every queued entry holds the slice of its line.
  genvar slot;

  for (slot = 0; slot < QUEUE; slot = slot + 1) begin : g_slot
    wire [1:0] position = slot - u_dut.queue_head_reg;
    wire [SLICE_W-1:0] slice;

    dmsc_slice_hash #(
        .SLICES(SLICES)
    ) u_slot_hash (
        .la   (u_dut.queue_la_reg[slot]),
        .slice(slice)
    );

    always @(posedge clk) begin
      if (started && !rst) begin
        a_slot_slice :
        assert ({2'b00, position} >= count_reg ||
                               u_dut.queue_slice_reg[slot] == slice[SLICE_INDEX_W-1:0]);
      end
    end
  end

  // PROPERTIES
  reg outside_region;
  integer step;

  always @* begin
    outside_region = 1'b0;
    for (step = 0; step < QUEUE; step = step + 1) begin
      if (step < made && ((candidate[step] ^ la_earlier) & region_mask) != 0) begin
        outside_region = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (started && !rst) begin
      // Nothing is pushed or offered while not enabled.
      a_quiet : assert (enabled || (m_pf_valid == 0 && u_dut.push_count == 0 && !issued));

      // Every candidate lies in the region of its access, and no access makes more than the
      // degree.
      a_made_bound : assert (made <= 4 && made <= degree_earlier);
      a_made_by_access : assert (made == 0 || valid_earlier);
      a_region : assert (!enabled || !outside_region);

      // The queue holds at most four and counts its drops.
      a_bound : assert (count_reg <= QUEUE);
      a_count : assert (u_dut.queue_count_reg == count_reg[2:0]);
      a_age : assert (age_reg < `DMSC_PF_AGE && u_dut.head_age_reg == age_reg[3:0]);
      a_dropped : assert ({1'b0, dropped} == expected_drop);
      a_offer : assert ((m_pf_valid != 0) == (enabled && !throttle && head_valid));
      a_offer_slice : assert (m_pf_valid == 0 || m_pf_valid == head_onehot);
      a_issued : assert (issued == ((m_pf_valid & m_pf_ready) != 0));

      // The tracked entry keeps its place and its line until it leaves the head.
      a_tracked_place : assert (!tracking || ahead < count_reg);
      a_tracked_line : assert (!tracking || u_dut.queue_la_reg[tracked_slot] == tracked_la);
      a_tracked_leaves : assert (!tracked_leaves || m_pf_la == tracked_la);
    end
  end

  // COVERS
  // The region and degree bounds are met by accesses that make candidates, not only by an
  // idle detector.
  always @(posedge clk) begin
    if (started && !rst) begin
      c_made_degree : cover (enabled && made == 3'd4 && degree_earlier == 3'd4);
      c_made_below_degree : cover (enabled && made != 3'd0 && made < degree_earlier);
      c_tracked_leaves : cover (tracked_leaves && issued);
      c_disabled_with_queue : cover (!enabled && count_reg != 4'd0);
    end
  end

endmodule
