// Assertions on request tracker allocation and per-line order, taken from the tracker's ports.
`include "dmsc_defs.vh"
module dmsc_tracker_order_checker #(
    parameter TRACKERS       = 128,
    parameter EVICT_TRACKERS = 16,
    parameter MAINT_TRACKERS = 4
) (
    input                          clk,
    input                          rst,
    input                          init_done,
    input                          s_req_valid,
    input                          s_req_ready,
    input                          m_new_valid,
    input                          m_new_ready,
    input [  $clog2(TRACKERS)-1:0] m_new_tracker,
    input [        `DMSC_LA_W-1:0] m_new_la,
    input                          m_pf_valid,
    input                          m_pf_ready,
    input [  $clog2(TRACKERS)-1:0] m_pf_tracker,
    input [        `DMSC_LA_W-1:0] m_pf_la,
    input                          age_drop,
    input                          pf_budget_drop,
    input                          order_valid,
    input                          order_takeover,
    input [  $clog2(TRACKERS)-1:0] order_tracker,
    input [  $clog2(TRACKERS)-1:0] order_predecessor,
    input [  $clog2(TRACKERS)-1:0] age_drop_tracker,
    input                          m_cont_valid,
    input [  $clog2(TRACKERS)-1:0] m_cont_tracker,
    input                          dec_valid,
    input [  $clog2(TRACKERS)-1:0] dec_tracker,
    input [          TRACKERS-1:0] send_rsp_ready,
    input [          TRACKERS-1:0] tracker_busy,
    input [          TRACKERS-1:0] tracker_prefetch,
    input                          order_drop,
    input [                   2:0] kill_valid,
    input [3*$clog2(TRACKERS)-1:0] kill_tracker
);

  localparam REQUEST_POOL = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;

  // ARRIVAL ORDER
  // New requests leave the tracker's queue in the order they were accepted. A request that
  // leaves records the live requests on its line, which are exactly those that arrived
  // before it, and its tracker is cleared from every other record, which may still name it
  // from an earlier allocation. Each order check is then a mask over the trackers. A
  // prefetch leaves its own slot at issue, in a cycle in which no new request leaves, and is
  // recorded the same way. One dropped for its age is freed without leaving.
  wire                         new_pop = m_new_valid && m_new_ready;
  wire                         pf_pop = m_pf_valid && m_pf_ready;
  wire                         pop = new_pop || pf_pop;
  wire  [$clog2(TRACKERS)-1:0] pop_tracker = new_pop ? m_new_tracker : m_pf_tracker;
  wire  [      `DMSC_LA_W-1:0] pop_la = new_pop ? m_new_la : m_pf_la;
  logic [        TRACKERS-1:0] busy_before;
  logic [        TRACKERS-1:0] popped;
  logic [      `DMSC_LA_W-1:0] line                                                 [TRACKERS];
  logic [        TRACKERS-1:0] older                                                [TRACKERS];
  logic [        TRACKERS-1:0] same_line;
  wire  [        TRACKERS-1:0] freed = busy_before & ~tracker_busy;
  logic [    REQUEST_POOL-1:0] aged_reg;
  logic [        TRACKERS-1:0] dropped;  // prefetch dropped at P2 or killed

  // Prefetch drops
  // A prefetch that meets a chained tail at P2, or whose pass is killed, is freed while the
  // earlier requests on its line are still busy. It has written nothing and sent nothing, so
  // its completion is left out of the line order. The tracker frees in the cycle after the
  // drop or the registered kill, when the bit below is already set.
  logic [        TRACKERS-1:0] drop_now;

  always_comb begin
    drop_now = '0;
    if (order_drop) drop_now[order_tracker] = 1'b1;
    for (int stage = 0; stage < 3; stage++) begin
      if (kill_valid[stage])
        drop_now[kill_tracker[stage*$clog2(TRACKERS)+:$clog2(TRACKERS)]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_before <= '0;
      popped      <= '0;
      aged_reg    <= '0;
      dropped     <= '0;
    end else begin
      busy_before <= tracker_busy;
      aged_reg    <= age_drop ? REQUEST_POOL'(1) << age_drop_tracker : '0;
      popped      <= popped & ~freed;
      dropped     <= (dropped & ~freed) | (drop_now & tracker_busy);
      if (pop) begin
        popped[pop_tracker] <= 1'b1;
        line[pop_tracker]   <= pop_la;
      end
    end
  end

  // Record at the pop
  always_comb begin
    same_line = '0;
    if (pop) begin
      for (int other = 0; other < REQUEST_POOL; other++) begin
        if (other != int'(pop_tracker) && popped[other] && line[other] == pop_la)
          same_line[other] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && pop) begin
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        older[tracker][pop_tracker] <= 1'b0;
      end
      older[pop_tracker] <= same_line;
    end
    // A read that takes a prefetch over no longer waits for it.
    if (!rst && order_valid && order_takeover) begin
      older[order_tracker][order_predecessor] <= 1'b0;
    end
  end

  // Whether a request that arrived earlier on the same line is busy in the given view
  function automatic bit older_busy(logic [$clog2(TRACKERS)-1:0] tracker,
                                    logic [TRACKERS-1:0] busy);
    return |(older[tracker] & popped & busy);
  endfunction

  function automatic bit early_completion(logic [TRACKERS-1:0] completed);
    for (int tracker = 0; tracker < REQUEST_POOL; tracker++) begin
      if (completed[tracker] && popped[tracker] && older_busy(
              $clog2(TRACKERS)'(tracker), busy_before
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit early_response(logic [TRACKERS-1:0] ready);
    for (int tracker = 0; tracker < REQUEST_POOL; tracker++) begin
      if (ready[tracker] && popped[tracker] && older_busy($clog2(TRACKERS)'(tracker), tracker_busy))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ALLOCATION
  a_allocate_free :
  assert property (@(posedge clk) disable iff (rst) pop |->
      int'(pop_tracker) < REQUEST_POOL && tracker_busy[pop_tracker] && !popped[pop_tracker]);

  a_one_pop :
  assert property (@(posedge clk) disable iff (rst) !(new_pop && pf_pop));

  // The free tracker is picked a cycle ahead, so a request is taken exactly when a tracker was
  // free in the cycle before and was not the one taken then.
  logic room_before;

  always @(posedge clk) begin
    room_before <= rst || ($countones(~tracker_busy[REQUEST_POOL-1:0]) >
                           int'(s_req_valid && s_req_ready && !pf_budget_drop));
  end

  a_room :
  assert property (@(posedge clk) disable iff (rst) s_req_ready == (init_done && room_before));

  a_room_free :
  assert property (@(posedge clk) disable iff (rst)
      s_req_ready |-> !(&tracker_busy[REQUEST_POOL-1:0]));

  a_none_lost :
  assert property (@(posedge clk) disable iff (rst) (freed[REQUEST_POOL-1:0] &
      ~popped[REQUEST_POOL-1:0] & ~aged_reg) == '0);

  a_aged_unissued :
  assert property (@(posedge clk) disable iff (rst) age_drop |->
      !popped[age_drop_tracker] && !(pf_pop && m_pf_tracker == age_drop_tracker));

  // LINE ORDER
  a_line_order :
  assert property (@(posedge clk) disable iff (rst) |freed[REQUEST_POOL-1:0] |-> !early_completion(
      freed & ~dropped
  ));

  // Only a prefetch is dropped at P2 or killed
  a_drop_prefetch :
  assert property (@(posedge clk) disable iff (rst) (drop_now & tracker_busy & ~tracker_prefetch) == '0);

  a_one_head_decides :
  assert property (@(posedge clk) disable iff (rst) dec_valid && int'(dec_tracker) < REQUEST_POOL &&
      popped[dec_tracker] |-> !older_busy(
      dec_tracker, tracker_busy
  ));

  // A successor may be offered in its predecessor's last cycle, once the CompAck is in.
  logic                        offered_reg;
  logic [$clog2(TRACKERS)-1:0] offered_tracker_reg;

  always @(posedge clk) begin
    if (rst) begin
      offered_reg <= 1'b0;
    end else begin
      offered_reg <= m_cont_valid && int'(m_cont_tracker) < REQUEST_POOL && popped[m_cont_tracker];
    end
    offered_tracker_reg <= m_cont_tracker;
  end

  a_one_head_continues :
  assert property (@(posedge clk) disable iff (rst) offered_reg |-> !older_busy(
      offered_tracker_reg, tracker_busy
  ));

  a_one_head_responds :
  assert property (@(posedge clk) disable iff (rst) |send_rsp_ready[REQUEST_POOL-1:0] |->
      !early_response(
      send_rsp_ready
  ));

endmodule

bind dmsc_tracker dmsc_tracker_order_checker #(
    .TRACKERS      (TRACKERS),
    .EVICT_TRACKERS(EVICT_TRACKERS),
    .MAINT_TRACKERS(MAINT_TRACKERS)
) u_order_checker (.*);
