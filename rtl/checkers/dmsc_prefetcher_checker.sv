// Assertions on the stride detector's table, candidates, queue and offer.
`include "dmsc_defs.vh"

module dmsc_prefetcher_checker #(
    parameter STREAMS = 8,
    parameter SLICES  = 8
) (
    input clk,
    input rst,
    input enabled,
    input throttle,
    input [`DMSC_PF_REGION_W-1:0] region_code,
    input [`DMSC_PF_REGION_LINES_LOG2+`DMSC_PF_REGION_MAX-1:0] offset_mask,

    // TABLE
    input [STREAMS-1:0] entry_valid_reg,
    input [`DMSC_LA_W-1:0] entry_line_reg[0:STREAMS-1],
    input [`DMSC_PF_STRIDE_W-1:0] entry_stride_reg[0:STREAMS-1],
    input [`DMSC_PF_DISTANCE_W-1:0] entry_ahead_reg[0:STREAMS-1],
    input [`DMSC_PF_REGION_LINES_LOG2+`DMSC_PF_REGION_MAX-1:0] entry_asked_reg[0:STREAMS-1],
    input [STREAMS-1:0] lookup_match,

    // UPDATE
    input update_valid_reg,
    input [`DMSC_LA_W-1:0] update_la_reg,
    input [`DMSC_PF_DEGREE_W-1:0] update_degree_reg,
    input [`DMSC_PF_DISTANCE_W-1:0] update_distance_reg,
    input [`DMSC_PF_STRIDE_W-1:0] update_stride_reg,
    input confirmed,
    input [`DMSC_PF_DEGREE_MAX-1:0] candidate_taken,
    input [2:0] candidate_count,
    input [`DMSC_PF_REGION_LINES_LOG2+`DMSC_PF_REGION_MAX+1:0] candidate_sum[0:`DMSC_PF_DEGREE_MAX-1],

    // PUSH AND QUEUE
    input [2:0] push_count_reg,
    input [2:0] push_count,
    input [`DMSC_LA_W-1:0] candidate_la[0:`DMSC_PF_DEGREE_MAX-1],
    input [2:0] queue_count_reg,
    input head_valid,
    input head_aged,

    // OFFER
    input [SLICES-1:0] m_pf_valid,
    input [SLICES-1:0] m_pf_ready,
    input [`DMSC_LA_W-1:0] m_pf_la,
    input [`DMSC_CLASS_W-1:0] m_pf_class,
    input issued,
    input [`DMSC_PF_DROP_W-1:0] dropped
);

  localparam LOW_W = `DMSC_PF_REGION_LINES_LOG2 + `DMSC_PF_REGION_MAX;
  localparam CANDIDATES = `DMSC_PF_DEGREE_MAX;

  // Slice of a line address, written from the interface document's definition
  function automatic int slice_of(logic [`DMSC_LA_W-1:0] la);
    int width;
    int fold;
    if (SLICES == 1) return 0;
    width = ((SLICES & (SLICES - 1)) == 0) ? $clog2(SLICES) : 8;
    fold  = 0;
    for (int lsb = 0; lsb < `DMSC_LA_W; lsb += width) begin
      fold = fold ^ int'((la >> lsb) & ((42'd1 << width) - 1));
    end
    return fold % SLICES;
  endfunction

  // Lines of the region, from the code as the port sees it
  function automatic longint region_lines(logic [`DMSC_PF_REGION_W-1:0] code);
    return longint'(1) << (`DMSC_PF_REGION_LINES_LOG2 + ((code > `DMSC_PF_REGION_MAX) ?
        `DMSC_PF_REGION_MAX : int'(code)));
  endfunction

  // Two low line values in one region of the current code
  function automatic bit same_region(longint first, longint second);
    longint lines;
    lines = region_lines(region_code);
    return first >= 0 && first < (longint'(1) << LOW_W) && first / lines == second / lines;
  endfunction

  wire [`DMSC_LA_W-1:0] region_mask = ~{{(`DMSC_LA_W - LOW_W) {1'b0}}, offset_mask};

  // SETTINGS
  // The region code changes only with the clear of a region write, so no entry or access in
  // flight outlives its code.
  logic enabled_before;
  logic [`DMSC_PF_REGION_W-1:0] region_before;

  always_ff @(posedge clk) begin
    enabled_before <= enabled;
    region_before  <= region_code;
  end

  a_region_held :
  assert property (@(posedge clk) disable iff (rst)
      enabled && enabled_before |-> region_code == region_before);

  // CLEARS
  a_quiet_disabled :
  assert property (@(posedge clk) disable iff (rst) !enabled |-> m_pf_valid == '0 && push_count == 0);

  a_cleared :
  assert property (@(posedge clk) disable iff (rst) !enabled |=>
      entry_valid_reg == '0 && !update_valid_reg && push_count_reg == 0 && queue_count_reg == 0);

  // TABLE
  // The table is read under the code it was written with, so these checks skip the cycle of a
  // new code, whose clear empties the table. Valid entries hold distinct regions, and an entry ahead of its stream has asked for the
  // line that many strides past its last line, in its region. The last line asked for is
  // held in the low line bits, region bits included.
  logic duplicate_region;
  logic asked_wrong;

  always_comb begin
    logic [LOW_W-1:0] last_low;
    longint expected;
    duplicate_region = 1'b0;
    asked_wrong = 1'b0;
    for (int first = 0; first < STREAMS; first++) begin
      last_low = entry_line_reg[first][LOW_W-1:0];
      expected = longint'(last_low) +
          longint'(entry_ahead_reg[first]) * longint'($signed(entry_stride_reg[first]));
      for (int second = first + 1; second < STREAMS; second++) begin
        if (entry_valid_reg[first] && entry_valid_reg[second] &&
            ((entry_line_reg[first] ^ entry_line_reg[second]) & region_mask) == '0) begin
          duplicate_region = 1'b1;
        end
      end
      if (entry_valid_reg[first] && entry_ahead_reg[first] != 0 &&
          (expected != longint'(entry_asked_reg[first]) ||
           !same_region(
              expected, longint'(last_low)
          ))) begin
        asked_wrong = 1'b1;
      end
    end
  end

  a_one_entry_per_region :
  assert property (@(posedge clk) disable iff (rst) $stable(region_code) |-> !duplicate_region);

  a_one_match :
  assert property (@(posedge clk) disable iff (rst) enabled |-> $onehot0(lookup_match));

  a_asked_ahead :
  assert property (@(posedge clk) disable iff (rst) $stable(region_code) |-> !asked_wrong);

  // CANDIDATES
  // Each candidate of an access is a whole number of strides from 1 to the distance past its
  // line, inside its region, and no access makes more than the degree.
  logic candidate_wrong;

  always_comb begin
    logic [LOW_W-1:0] line_low;
    longint stride;
    longint step_lines;
    line_low = update_la_reg[LOW_W-1:0];
    stride = longint'($signed(update_stride_reg));
    candidate_wrong = 1'b0;
    for (int step = 0; step < CANDIDATES; step++) begin
      step_lines = longint'($signed(candidate_sum[step])) - longint'(line_low);
      if (candidate_taken[step]) begin
        if (!same_region(
                longint'($signed(candidate_sum[step])), longint'(line_low)
            ) || stride == 0 || step_lines % stride != 0 || step_lines / stride < 1 ||
                step_lines / stride > longint'(update_distance_reg)) begin
          candidate_wrong = 1'b1;
        end
      end
    end
  end

  a_candidate_line :
  assert property (@(posedge clk) disable iff (rst) enabled |-> !candidate_wrong);

  a_candidate_degree :
  assert property (@(posedge clk) disable iff (rst)
      candidate_count <= update_degree_reg && (candidate_count == 0 || confirmed));

  a_candidate_prefix :
  assert property (@(posedge clk) disable iff (rst) candidate_count == 3'($countones(
      candidate_taken
  )) && (candidate_taken & (candidate_taken + 1'b1)) == '0);

  // The lines pushed lie in the region of the access that made them. A cycle that is not
  // enabled pushes nothing, and its candidates can belong to an access already cleared.
  logic [`DMSC_LA_W-1:0] update_la_before;
  logic pushed_outside;

  always_ff @(posedge clk) begin
    update_la_before <= update_la_reg;
  end

  always_comb begin
    pushed_outside = 1'b0;
    for (int step = 0; step < CANDIDATES; step++) begin
      if (enabled && step < int'(push_count_reg) &&
          ((candidate_la[step] ^ update_la_before) & region_mask) != '0) begin
        pushed_outside = 1'b1;
      end
    end
  end

  a_pushed_in_region :
  assert property (@(posedge clk) disable iff (rst) !pushed_outside);

  // QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) queue_count_reg <= `DMSC_PF_QUEUE);

  a_queue_count :
  assert property (@(posedge clk) disable iff (rst) enabled |=> queue_count_reg == $past(
      queue_count_reg
  ) - 3'($past(
      issued
  )) - 3'($past(
      head_aged
  )) + $past(
      push_count
  ));

  a_dropped_bound :
  assert property (@(posedge clk) disable iff (rst) dropped <= 5);

  a_dropped_count :
  assert property (@(posedge clk) disable iff (rst)
      dropped == (enabled ? push_count_reg - push_count + 3'(head_aged) : queue_count_reg));

  // OFFER
  a_offer_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_pf_valid));

  a_offer_rule :
  assert property (@(posedge clk) disable iff (rst)
      (m_pf_valid != '0) == (enabled && !throttle && head_valid));

  a_offer_slice :
  assert property (@(posedge clk) disable iff (rst)
      m_pf_valid != '0 |-> m_pf_valid == SLICES'(1) << slice_of(
      m_pf_la
  ));

  a_issued :
  assert property (@(posedge clk) disable iff (rst) issued == ((m_pf_valid & m_pf_ready) != '0));

  a_aged_not_taken :
  assert property (@(posedge clk) disable iff (rst) head_aged |-> !issued && head_valid);

  a_offer_stable :
  assert property (@(posedge clk) disable iff (rst)
      (m_pf_valid != '0 && !issued && !head_aged) ##1 m_pf_valid != '0 |->
      $stable(
      m_pf_valid
  ) && $stable(
      m_pf_la
  ) && $stable(
      m_pf_class
  ));

  a_head_stays :
  assert property (@(posedge clk) disable iff (rst)
      enabled && head_valid && !issued && !head_aged |=>
      !enabled || (head_valid && $stable(
      m_pf_la
  )));

  // HEAD AGE
  // A head not taken leaves at the end of its 16th cycle at the head, offered or not.
  logic [5:0] cycles_at_head;

  always_ff @(posedge clk) begin
    if (rst || !enabled || issued || head_aged || !head_valid) begin
      cycles_at_head <= '0;
    end else begin
      cycles_at_head <= cycles_at_head + 1'b1;
    end
  end

  a_head_age :
  assert property (@(posedge clk) disable iff (rst)
      head_aged == (enabled && head_valid && !issued && cycles_at_head == `DMSC_PF_AGE - 1));

endmodule

bind dmsc_prefetcher dmsc_prefetcher_checker #(
    .STREAMS(STREAMS),
    .SLICES (SLICES)
) u_checker (.*);
