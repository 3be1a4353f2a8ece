// Assertions on tracker allocation, address chains, wake-ups and sends.
`include "dmsc_defs.vh"
module dmsc_tracker_checker #(
    parameter TRACKERS       = 128,
    parameter EVICT_TRACKERS = 16,
    parameter MAINT_TRACKERS = 4
) (
    input                                 clk,
    input                                 rst,
    input                                 init_done,
    input                                 s_req_valid,
    input                                 s_req_ready,
    input                                 s_req_prefetch,
    input [           `DMSC_REQ_OP_W-1:0] s_req_op,
    input                                 request_accept,
    input [         $clog2(TRACKERS)-1:0] request_index,
    input [                 TRACKERS-1:0] request_alloc,
    input [                 TRACKERS-1:0] valid,
    input [                 TRACKERS-1:0] fresh,
    input [                 TRACKERS-1:0] done_last_reg,
    input                                 settle_valid,
    input [         $clog2(TRACKERS)-1:0] settle_index,
    input [                 TRACKERS-1:0] chained,
    input [                 TRACKERS-1:0] tail,
    input [                 TRACKERS-1:0] waiting,
    input [                 TRACKERS-1:0] wait_reserve,
    input [                 TRACKERS-1:0] hold_valid,
    input [                 TRACKERS-1:0] in_pipe,
    input [TRACKERS*$clog2(TRACKERS)-1:0] prev_index,
    input [      TRACKERS*`DMSC_LA_W-1:0] la,
    input                                 order_valid,
    input                                 order_join,
    input [         $clog2(TRACKERS)-1:0] order_predecessor,
    input                                 dec_valid,
    input [         $clog2(TRACKERS)-1:0] dec_tracker,
    input                                 dec_defer,
    input                                 dec_reserve,
    input                                 data_sent,
    input [         $clog2(TRACKERS)-1:0] data_sent_index,
    input                                 rsp_sent,
    input [         $clog2(TRACKERS)-1:0] rsp_sent_index,
    input [                 TRACKERS-1:0] send_data_ready,
    input [                 TRACKERS-1:0] send_rsp_ready,
    input                                 evict_alloc_valid,
    input [         $clog2(TRACKERS)-1:0] evict_alloc_index,
    input [                 TRACKERS-1:0] complete,
    input [                 TRACKERS-1:0] handoff,
    input [         $clog2(TRACKERS)-1:0] handoff_index,
    input                                 candidate_valid,
    input [         $clog2(TRACKERS)-1:0] m_cont_tracker,
    input [                 TRACKERS-1:0] cont_select,
    input [                 TRACKERS-1:0] ack_hit,
    input [                 TRACKERS-1:0] snoop_hit,
    input [                 TRACKERS-1:0] beat_hit
);

  localparam TRACKER_W = $clog2(TRACKERS);
  localparam LA_W = `DMSC_LA_W;
  localparam REQUEST_POOL = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;

  // CHAIN SHAPE
  // Two entries in one set that share a key are found through an open-addressed table per
  // set, so each entry is compared only with the few that hash to its slot. Comparing every
  // pair of entries took most of a top-level run's time.
  localparam TABLE_W = TRACKER_W + 1;
  localparam TABLE = 1 << TABLE_W;

  logic             two_heads;
  logic             two_tails;
  logic             shared_predecessor;
  logic             orphan;

  logic [TABLE-1:0] predecessor_seen;

  function automatic logic [TABLE_W-1:0] slot_of(logic [LA_W-1:0] line);
    logic [TABLE_W-1:0] slot;
    slot = '0;
    for (int bit_index = 0; bit_index < LA_W; bit_index += TABLE_W) begin
      slot ^= TABLE_W'(line >> bit_index);
    end
    return slot;
  endfunction

  // Chain heads and tails by line
  // Both searches share one pass over the entries and read the line addresses in place
  // instead of copying the address vector into a function argument.
  // A successor woken by a CompAck runs beside its predecessor's last cycle.
  wire [TRACKERS-1:0] heads = valid & chained & ~waiting & ~complete;
  wire [TRACKERS-1:0] tails = valid & tail;

  // Whether two heads, and whether two tails, are on one line
  function automatic logic [1:0] ends_shared();
    logic [TABLE-1:0] head_used;
    logic [TABLE-1:0] tail_used;
    logic [TRACKER_W-1:0] head_holder[TABLE];
    logic [TRACKER_W-1:0] tail_holder[TABLE];
    logic head_shared;
    logic tail_shared;
    head_used   = '0;
    tail_used   = '0;
    head_shared = 1'b0;
    tail_shared = 1'b0;
    for (int first = 0; first < TRACKERS; first++) begin
      if (heads[first] || tails[first]) begin
        logic [LA_W-1:0] line;
        logic [TABLE_W-1:0] start;
        logic [TABLE_W-1:0] slot;
        line  = la[first*LA_W+:LA_W];
        start = slot_of(line);

        // Heads
        slot  = start;
        for (int probe = 0; probe < TABLE && heads[first]; probe++) begin
          if (!head_used[slot]) begin
            head_used[slot]   = 1'b1;
            head_holder[slot] = TRACKER_W'(first);
            break;
          end
          if (la[int'(head_holder[slot])*LA_W+:LA_W] == line) begin
            head_shared = 1'b1;
            break;
          end
          slot = slot + 1'b1;
        end

        // Tails
        slot = start;
        for (int probe = 0; probe < TABLE && tails[first]; probe++) begin
          if (!tail_used[slot]) begin
            tail_used[slot]   = 1'b1;
            tail_holder[slot] = TRACKER_W'(first);
            break;
          end
          if (la[int'(tail_holder[slot])*LA_W+:LA_W] == line) begin
            tail_shared = 1'b1;
            break;
          end
          slot = slot + 1'b1;
        end
      end
    end
    return {head_shared, tail_shared};
  endfunction

  always_comb {two_heads, two_tails} = ends_shared();

  always_comb begin
    shared_predecessor = 1'b0;
    orphan = 1'b0;
    predecessor_seen = '0;
    for (int first = 0; first < TRACKERS; first++) begin
      int prev;
      logic [TABLE_W-1:0] key;
      logic [LA_W-1:0] line;
      prev = int'(prev_index[first*TRACKER_W+:TRACKER_W]);
      key  = {wait_reserve[first], prev_index[first*TRACKER_W+:TRACKER_W]};
      line = la[first*LA_W+:LA_W];
      // A request waiting for a deferred eviction to reserve a way names that eviction
      // tracker, which is ordered on another line and still holds the way. A waiter whose
      // predecessor completed in the last cycle wakes in this one, and a fresh waiter is a
      // deferred eviction that has no predecessor until it settles.
      if (waiting[first] && !wait_reserve[first] && !fresh[first] && !done_last_reg[prev] &&
          (!valid[prev] || !chained[prev] || prev == first || la[prev*LA_W+:LA_W] != line)) begin
        orphan = 1'b1;
      end
      if (waiting[first] && wait_reserve[first] &&
          (!valid[prev] || !hold_valid[prev] || prev < REQUEST_POOL)) begin
        orphan = 1'b1;
      end

      // Waiters on one predecessor
      if (waiting[first] && !fresh[first]) begin
        if (predecessor_seen[key]) shared_predecessor = 1'b1;
        predecessor_seen[key] = 1'b1;
      end
    end
  end

  a_one_head_per_line :
  assert property (@(posedge clk) disable iff (rst) !two_heads);

  a_one_tail_per_line :
  assert property (@(posedge clk) disable iff (rst) !two_tails);

  a_waiter_has_predecessor :
  assert property (@(posedge clk) disable iff (rst) !orphan);

  // A predecessor wakes exactly one successor, so no tracker is woken twice.
  a_single_successor :
  assert property (@(posedge clk) disable iff (rst) !shared_predecessor);

  // COMPACK HAND-OFF
  a_one_handoff :
  assert property (@(posedge clk) disable iff (rst) $onehot0(handoff));

  a_handoff_candidate :
  assert property (@(posedge clk) disable iff (rst) |handoff |=>
      candidate_valid && m_cont_tracker == $past(
      handoff_index
  ) && !waiting[m_cont_tracker]);

  a_candidate_select :
  assert property (@(posedge clk) disable iff (rst)
      cont_select == (candidate_valid ? TRACKERS'(1) << m_cont_tracker : '0));

  c_ack_handoff :
  cover property (@(posedge clk) disable iff (rst) |handoff);

  // MESSAGE CHECKS
  // Each entry checks a message against its own index, so at most one entry takes it.
  a_one_ack_taker :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ack_hit));

  a_one_snoop_taker :
  assert property (@(posedge clk) disable iff (rst) $onehot0(snoop_hit));

  a_one_beat_taker :
  assert property (@(posedge clk) disable iff (rst) $onehot0(beat_hit));

  // DEFERRED EVICTION
  a_defer_allocates :
  assert property (@(posedge clk) disable iff (rst) dec_valid && dec_defer |-> evict_alloc_valid);

  a_reserve_by_holder :
  assert property (@(posedge clk) disable iff (rst) dec_valid && dec_reserve |->
      hold_valid[dec_tracker] && int'(dec_tracker) >= REQUEST_POOL);

  c_reserve :
  cover property (@(posedge clk) disable iff (rst) dec_valid && dec_reserve);

  // The heads of held chains need an eviction tracker to issue, so one is never held.
  a_evict_not_all_held :
  assert property (@(posedge clk) disable iff (rst) !(&hold_valid[REQUEST_POOL+:EVICT_TRACKERS]));

  a_join_at_tail :
  assert property (@(posedge clk) disable iff (rst) order_valid && order_join |->
      valid[order_predecessor] && chained[order_predecessor] && tail[order_predecessor]);

  // The wake-up hand-off to an operation that joins a completing tail.
  c_handoff :
  cover property (@(posedge clk) disable iff (rst) order_valid && order_join &&
      complete[order_predecessor]);

  a_settle_fresh :
  assert property (@(posedge clk) disable iff (rst) settle_valid |->
      valid[settle_index] && fresh[settle_index] && waiting[settle_index] &&
      int'(settle_index) >= REQUEST_POOL && int'(settle_index) < REQUEST_POOL + EVICT_TRACKERS);

  // A fresh tracker waits only until its deferred eviction settles.
  a_fresh_waiter_settles :
  assert property (@(posedge clk) disable iff (rst)
      (fresh & waiting & valid) == (settle_valid ? TRACKERS'(1) << settle_index : '0));

  // ALLOCATION AND PASSES
  a_accept_after_init :
  assert property (@(posedge clk) disable iff (rst) s_req_ready |-> init_done);

  // The pick is made a cycle ahead, so the entry it names must still be free when taken.
  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(request_alloc));

  a_alloc_on_accept :
  assert property (@(posedge clk) disable iff (rst) request_accept == (request_alloc != '0));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) request_accept |->
      !valid[request_index] && int'(request_index) < REQUEST_POOL &&
      request_alloc == TRACKERS'(1) << request_index);

  a_decision_in_flight :
  assert property (@(posedge clk) disable iff (rst) dec_valid |->
      valid[dec_tracker] && in_pipe[dec_tracker]);

  // The prefetch flags of the trackers are loaded from the opcode, not from the bit.
  a_prefetch_bit :
  assert property (@(posedge clk) disable iff (rst)
      s_req_valid |-> s_req_prefetch == (s_req_op == `DMSC_REQ_PREFETCH));

  a_evict_from_free :
  assert property (@(posedge clk) disable iff (rst) evict_alloc_valid |->
      !valid[evict_alloc_index] && int'(evict_alloc_index) >= REQUEST_POOL &&
      int'(evict_alloc_index) < REQUEST_POOL + EVICT_TRACKERS);

  // SENDS
  // A tracker sends only from its own reserved line buffer entry while it is live.
  a_data_send_reserved :
  assert property (@(posedge clk) disable iff (rst) data_sent |->
      valid[data_sent_index] && send_data_ready[data_sent_index]);

  // A response pick reaches the tracker in the cycle after it was made.
  logic [TRACKERS-1:0] rsp_ready_before;

  always @(posedge clk) rsp_ready_before <= send_rsp_ready;

  a_response_send_live :
  assert property (@(posedge clk) disable iff (rst) rsp_sent |->
      valid[rsp_sent_index] && rsp_ready_before[rsp_sent_index]);

endmodule

bind dmsc_tracker dmsc_tracker_checker #(
    .TRACKERS(TRACKERS),
    .EVICT_TRACKERS(EVICT_TRACKERS),
    .MAINT_TRACKERS(MAINT_TRACKERS)
) u_checker (.*);
