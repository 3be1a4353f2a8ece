// Assertions on the memory request unit handshakes, reservations and address rules.
module dmsc_mem_req_checker #(
    parameter TRACKERS     = 16,
    parameter VICTIM_LINES = 4,
    parameter WRITE_TABLE  = 8
) (
    input                                                     clk,
    input                                                     rst,
    input                                                     s_miss_valid,
    input [                             $clog2(TRACKERS)-1:0] s_miss_tracker,
    input [                                             41:0] s_miss_la,
    input                                                     s_miss_prefetch,
    input                                                     s_handover_valid,
    input [                             $clog2(TRACKERS)-1:0] s_handover_from,
    input [                             $clog2(TRACKERS)-1:0] s_handover_to,
    input                                                     victim_available,
    input                                                     victim_reserve,
    input                                                     s_victim_valid,
    input [                                             41:0] s_victim_la,
    input                                                     m_fill_valid,
    input                                                     m_fill_ready,
    input [                             $clog2(TRACKERS)-1:0] m_fill_tracker,
    input [                             $clog2(TRACKERS)-1:0] m_fill_origin,
    input [                                            511:0] m_fill_data,
    input [                                              7:0] m_fill_poison,
    input                                                     m_mrd_valid,
    input                                                     m_mrd_ready,
    input [                                             41:0] m_mrd_la,
    input [                                              7:0] m_mrd_tag,
    input                                                     m_mrd_prefetch,
    input                                                     s_mrd_valid,
    input                                                     s_mrd_ready,
    input [                                              7:0] s_mrd_tag,
    input [                                            511:0] s_mrd_data,
    input [                                              7:0] s_mrd_poison,
    input                                                     s_mrd_error,
    input                                                     m_mwr_valid,
    input                                                     m_mwr_ready,
    input [                                             41:0] m_mwr_la,
    input [                                              7:0] m_mwr_tag,
    input [                                            511:0] m_mwr_data,
    input [                                             63:0] m_mwr_strb,
    input [                                              7:0] m_mwr_poison,
    input                                                     s_mwr_valid,
    input [                                              7:0] s_mwr_tag,
    input [                     $clog2(VICTIM_LINES + 1)-1:0] victim_credit_reg,
    input [                      $clog2(WRITE_TABLE + 1)-1:0] table_credit_reg,
    input                                                     w1_valid_reg,
    input [((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] w1_index_reg,
    input                                                     w2_valid_reg,
    input [((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] w2_index_reg
);

  localparam TRACKER_W = $clog2(TRACKERS);

  // HANDSHAKES
  a_mrd_stable :
  assert property (@(posedge clk) disable iff (rst) m_mrd_valid && !m_mrd_ready |=> m_mrd_valid &&
      $stable(
      {m_mrd_la, m_mrd_tag, m_mrd_prefetch}
  ));

  a_mwr_stable :
  assert property (@(posedge clk) disable iff (rst) m_mwr_valid && !m_mwr_ready |=> m_mwr_valid &&
      $stable(
      {m_mwr_la, m_mwr_tag, m_mwr_data, m_mwr_strb, m_mwr_poison}
  ));

  // A handover may retarget a fill while it is offered, so only the target can change, in the
  // cycle after the handover.
  a_fill_stable :
  assert property (@(posedge clk) disable iff (rst) m_fill_valid && !m_fill_ready |=> m_fill_valid &&
      $stable(
      {m_fill_origin, m_fill_data, m_fill_poison}
  ));

  a_fill_target_stable :
  assert property (@(posedge clk) disable iff (rst) m_fill_valid && !m_fill_ready &&
      !(s_handover_valid && s_handover_from == m_fill_origin) |=> $stable(
      m_fill_tracker
  ));

  // The slice holds a fill back in the cycle of its own handover.
  a_fill_held_at_handover :
  assert property (@(posedge clk) disable iff (rst) s_handover_valid && m_fill_valid &&
      m_fill_origin == s_handover_from |-> !m_fill_ready);

  a_mrd_return_stable :
  assert property (@(posedge clk) disable iff (rst) s_mrd_valid && !s_mrd_ready |=> s_mrd_valid &&
      $stable(
      {s_mrd_tag, s_mrd_data, s_mrd_poison, s_mrd_error}
  ));

  a_reset_idle :
  assert property (@(posedge clk) rst |=> !m_mrd_valid && !m_mwr_valid && !m_fill_valid);

  // RESERVATIONS
  int reserved;

  always_ff @(posedge clk) begin
    if (rst) begin
      reserved <= 0;
    end else begin
      reserved <= reserved + int'(victim_reserve) - int'(s_victim_valid);
    end
  end

  a_reserve_available :
  assert property (@(posedge clk) disable iff (rst) victim_reserve |-> victim_available);

  a_victim_reserved :
  assert property (@(posedge clk) disable iff (rst) s_victim_valid |-> reserved > 0);

  a_reservations_not_negative :
  assert property (@(posedge clk) disable iff (rst) reserved >= 0);

  a_victim_credit_bound :
  assert property (@(posedge clk) disable iff (rst) int'(victim_credit_reg) <= VICTIM_LINES);

  a_table_credit_bound :
  assert property (@(posedge clk) disable iff (rst) int'(table_credit_reg) <= WRITE_TABLE);

  // WRITE RESPONSES
  // A response names a write that memory has accepted and that has not had its response.
  bit [255:0] awaiting_response;  // indexed by the whole tag

  always_ff @(posedge clk) begin
    if (rst) begin
      awaiting_response <= '0;
    end else begin
      if (m_mwr_valid && m_mwr_ready) begin
        awaiting_response[m_mwr_tag] <= 1'b1;
      end
      if (s_mwr_valid) begin
        awaiting_response[s_mwr_tag] <= 1'b0;
      end
    end
  end

  a_response_expected :
  assert property (@(posedge clk) disable iff (rst) s_mwr_valid |-> int'(s_mwr_tag) < WRITE_TABLE &&
      awaiting_response[s_mwr_tag] && !(w1_valid_reg && int'(w1_index_reg) == int'(s_mwr_tag)) &&
      !(w2_valid_reg && int'(w2_index_reg) == int'(s_mwr_tag)));

  // ADDRESS RULES
  // One read per address is outstanding, and the caller sends no write to an address
  // while a read of it is outstanding, so a read that waited for older writes is never
  // overtaken by a younger one.
  bit [41:0] read_la[TRACKERS];
  bit [TRACKERS-1:0] read_busy;
  bit [TRACKERS-1:0] read_prefetch;
  bit [TRACKERS-1:0] handed_over;
  bit [TRACKER_W-1:0] handed_to[TRACKERS];
  bit [TRACKERS-1:0] handover_target;  // a tracker that waits for another tracker's read
  logic read_conflict;
  logic write_conflict;

  always_comb begin
    read_conflict  = 1'b0;
    write_conflict = 1'b0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (read_busy[tracker] && read_la[tracker] == s_miss_la) read_conflict = 1'b1;
      if (read_busy[tracker] && read_la[tracker] == s_victim_la) write_conflict = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_busy <= '0;
      handed_over <= '0;
      handover_target <= '0;
    end else begin
      if (s_handover_valid) begin
        handed_over[s_handover_from] <= 1'b1;
        handed_to[s_handover_from] <= s_handover_to;
        handover_target[s_handover_to] <= 1'b1;
      end
      if (m_fill_valid && m_fill_ready) begin
        read_busy[m_fill_origin] <= 1'b0;
        handed_over[m_fill_origin] <= 1'b0;
        handover_target[m_fill_tracker] <= 1'b0;
      end
      if (s_miss_valid) begin
        read_busy[s_miss_tracker] <= 1'b1;
        read_la[s_miss_tracker] <= s_miss_la;
        read_prefetch[s_miss_tracker] <= s_miss_prefetch;
      end
    end
  end

  // The target that the fill on offer must carry.
  logic [TRACKER_W-1:0] expected_target;

  always_comb begin
    if (handed_over[m_fill_origin]) expected_target = handed_to[m_fill_origin];
    else expected_target = m_fill_origin;
  end

  a_miss_tracker_free :
  assert property (@(posedge clk) disable iff (rst) s_miss_valid |-> !read_busy[s_miss_tracker] &&
      !handover_target[s_miss_tracker]);

  a_one_read_per_address :
  assert property (@(posedge clk) disable iff (rst) s_miss_valid |-> !read_conflict);

  a_no_write_under_read :
  assert property (@(posedge clk) disable iff (rst) s_victim_valid |-> !write_conflict);

  a_fill_expected :
  assert property (@(posedge clk) disable iff (rst) m_fill_valid |-> read_busy[m_fill_origin]);

  a_mrd_prefetch :
  assert property (@(posedge clk) disable iff (rst) m_mrd_valid |->
      m_mrd_prefetch == read_prefetch[m_mrd_tag[TRACKER_W-1:0]]);

  // HANDOVER
  // A handover names a read that is outstanding or sent in the same cycle and not yet
  // handed over, to a tracker with no read and no handover of its own.
  a_handover_read :
  assert property (@(posedge clk) disable iff (rst) s_handover_valid |->
      (read_busy[s_handover_from] || (s_miss_valid && s_miss_tracker == s_handover_from)) &&
      !handed_over[s_handover_from] && s_handover_to != s_handover_from &&
      !read_busy[s_handover_to] && !handover_target[s_handover_to]);

  a_handover_target :
  assert property (@(posedge clk) disable iff (rst) m_fill_valid |-> m_fill_tracker == expected_target);

endmodule

bind dmsc_mem_req dmsc_mem_req_checker #(
    .TRACKERS    (TRACKERS),
    .VICTIM_LINES(VICTIM_LINES),
    .WRITE_TABLE (WRITE_TABLE)
) u_checker (.*);
