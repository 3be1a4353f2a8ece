// Request tracker allocation and the new, continuation and prefetch sources that feed P0.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tracker_issue #(
    parameter HOSTS             = `DMSC_CFG_HOSTS,
    parameter DIR_WAYS          = `DMSC_CFG_DIR_WAYS,
    parameter TRACKERS          = `DMSC_CFG_TRACKERS,
    parameter EVICT_TRACKERS    = `DMSC_CFG_EVICT_TRACKERS,
    parameter MAINT_TRACKERS    = `DMSC_CFG_MAINT_TRACKERS,
    parameter PREFETCH_TRACKERS = `DMSC_CFG_PREFETCH_TRACKERS
) (
    input clk,
    input rst,
    input init_done,

    // REQUEST ALLOCATION
    input                                          s_req_valid,
    output                                         s_req_ready,
    input                                          s_req_prefetch,
    input  [                   `DMSC_REQ_OP_W-1:0] s_req_op,
    input  [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] s_req_host,
    input  [                       `DMSC_LA_W-1:0] s_req_la,
    output                                         request_accept,
    output [                 $clog2(TRACKERS)-1:0] request_index,
    output [                         TRACKERS-1:0] request_pick,
    output [                         TRACKERS-1:0] prefetch,
    output                                         budget_drop,

    // ENTRY STATE
    input [    TRACKERS-EVICT_TRACKERS-MAINT_TRACKERS-1:0] request_valid,
    input [                                  TRACKERS-1:0] ready_first,
    input [                                  TRACKERS-1:0] ready_update,
    input [                                  TRACKERS-1:0] handoff,
    input [                                  TRACKERS-1:0] record_valid,
    input [                                  TRACKERS-1:0] hold_valid,
    input [                                  TRACKERS-1:0] merge,
    input [                                  TRACKERS-1:0] refetch,
    input [                                  TRACKERS-1:0] rewrite,
    input [                                  TRACKERS-1:0] probe,
    input [                                  TRACKERS-1:0] poison,
    input [                                  TRACKERS-1:0] forget,
    input [                            TRACKERS*HOSTS-1:0] live,
    input [                 TRACKERS*$clog2(DIR_WAYS)-1:0] record_way,
    input [                 TRACKERS*$clog2(DIR_WAYS)-1:0] hold_way,
    input [                   TRACKERS*`DMSC_REQ_OP_W-1:0] op,
    input [TRACKERS*((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] host,
    input [                       TRACKERS*`DMSC_LA_W-1:0] la,

    // NEW REQUEST SOURCE
    output                                         m_new_valid,
    input                                          m_new_ready,
    output [                 $clog2(TRACKERS)-1:0] m_new_tracker,
    output [                   `DMSC_REQ_OP_W-1:0] m_new_op,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] m_new_host,
    output [                       `DMSC_LA_W-1:0] m_new_la,

    // CONTINUATION SOURCE
    output                                         candidate_valid,
    output [                 $clog2(TRACKERS)-1:0] handoff_index,
    output                                         m_cont_valid,
    output [                         TRACKERS-1:0] cont_select,
    output [                 $clog2(TRACKERS)-1:0] m_cont_tracker,
    output                                         m_cont_kind,
    output [                   `DMSC_REQ_OP_W-1:0] m_cont_op,
    output                                         m_cont_evict,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] m_cont_host,
    output [                       `DMSC_LA_W-1:0] m_cont_la,
    output                                         m_cont_record_valid,
    output [                 $clog2(DIR_WAYS)-1:0] m_cont_record_way,
    output                                         m_cont_merge,
    output                                         m_cont_refetch,
    output                                         m_cont_rewrite,
    output                                         m_cont_probe,
    output                                         m_cont_poison,
    output                                         m_cont_forget,
    output [                            HOSTS-1:0] m_cont_live,

    // PREFETCH SOURCE
    output                                         m_pf_valid,
    input                                          m_pf_ready,
    output [                 $clog2(TRACKERS)-1:0] m_pf_tracker,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] m_pf_host,
    output [                       `DMSC_LA_W-1:0] m_pf_la,
    output                                         age_expired,
    output                                         age_drop,
    output [                 $clog2(TRACKERS)-1:0] age_drop_tracker
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam REQUEST_POOL = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;
  localparam REQUEST_W = (REQUEST_POOL > 1) ? $clog2(REQUEST_POOL) : 1;
  localparam MAINT_BASE = TRACKERS - MAINT_TRACKERS;
  localparam DWAY_W = $clog2(DIR_WAYS);
  localparam LA_W = `DMSC_LA_W;
  localparam OP_W = `DMSC_REQ_OP_W;
  localparam KIND_FIRST = 1'b0;
  localparam KIND_UPDATE = 1'b1;

  // REQUEST ALLOCATION
  // The next free request tracker is picked a cycle ahead from the registered valid vector, so
  // the ready and every entry's allocate enable come from registers and s_req_valid. A tracker
  // that frees is therefore offered from the second cycle after its valid falls.
  reg [REQUEST_POOL-1:0] pick_reg;  // one-hot, zero while every request tracker is busy
  reg [REQUEST_W-1:0] pick_index_reg;
  reg pick_found_reg;
  wire [REQUEST_POOL-1:0] free = ~request_valid;
  wire [REQUEST_POOL-1:0] free_after_accept = free & ~pick_reg;
  wire [REQUEST_W-1:0] free_index;
  wire free_found;
  wire [REQUEST_W-1:0] spare_index;
  wire spare_found;
  wire [REQUEST_POOL-1:0] free_onehot;
  wire [REQUEST_POOL-1:0] spare_onehot;
  wire new_fifo_ready;

  dmsc_priority_encode #(
      .N(REQUEST_POOL)
  ) u_free_encode (
      .request(free),
      .index  (free_index),
      .found  (free_found)
  );

  dmsc_priority_encode #(
      .N(REQUEST_POOL)
  ) u_spare_encode (
      .request(free_after_accept),
      .index  (spare_index),
      .found  (spare_found)
  );

  dmsc_decode #(
      .N(REQUEST_POOL)
  ) u_free_decode (
      .valid (free_found),
      .index (free_index),
      .select(free_onehot)
  );

  dmsc_decode #(
      .N(REQUEST_POOL)
  ) u_spare_decode (
      .valid (spare_found),
      .index (spare_index),
      .select(spare_onehot)
  );

  // Every tracker is free after reset, so the first pick is tracker 0.
  always @(posedge clk) begin
    if (rst) begin
      pick_reg       <= {{(REQUEST_POOL - 1) {1'b0}}, 1'b1};
      pick_index_reg <= {REQUEST_W{1'b0}};
      pick_found_reg <= 1'b1;
    end else if (request_accept) begin
      pick_reg       <= spare_onehot;
      pick_index_reg <= spare_index;
      pick_found_reg <= spare_found;
    end else begin
      pick_reg       <= free_onehot;
      pick_index_reg <= free_index;
      pick_found_reg <= free_found;
    end
  end

  // A prefetch over the budget is taken from the router and dropped, with no tracker.
  reg  budget_open_reg;
  wire request_taken = s_req_valid & s_req_ready;

  assign s_req_ready = init_done & pick_found_reg & new_fifo_ready;
  assign budget_drop = request_taken & s_req_prefetch & ~budget_open_reg;
  assign request_accept = request_taken & ~budget_drop;
  assign request_index = {{(TRACKER_W - REQUEST_W) {1'b0}}, pick_index_reg};
  assign request_pick = {{(TRACKERS - REQUEST_POOL) {1'b0}}, pick_reg};

  // NEW REQUEST ORDER
  // New requests enter the pipeline in acceptance order, so two requests of one host to one
  // line keep the order the host sent them in.
  // The queue holds one slot per request tracker, so its level is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(REQUEST_POOL+1)-1:0] new_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRACKER_W-1:0] new_head;

  dmsc_fifo #(
      .WIDTH(TRACKER_W),
      .DEPTH(REQUEST_POOL)
  ) u_new_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(request_accept & ~s_req_prefetch),
      .s_ready(new_fifo_ready),
      .s_data (request_index),
      .m_valid(m_new_valid),
      .m_ready(m_new_ready),
      .m_data (new_head),
      .level  (new_level)
  );

  assign m_new_tracker = new_head;
  assign m_new_op      = op[new_head*OP_W+:OP_W];
  assign m_new_host    = host[new_head*HOST_W+:HOST_W];
  assign m_new_la      = la[new_head*LA_W+:LA_W];

  // CONTINUATION SELECT
  // The arbiter's pick is registered and offered to P0 in the next cycle, which keeps the
  // arbiter off the issue path. A pick that P0 does not take goes back into the pool. A
  // successor woken by its predecessor's CompAck takes the candidate in place of the pick. The
  // arbiter still moves on, because the CompAck arrives too late in the cycle to hold it, so
  // the displaced pick waits for its next turn.
  reg cand_valid_reg;
  reg [TRACKER_W-1:0] cand_reg;
  reg [TRACKERS-1:0] cand_onehot_reg;  // the candidate, zero while cand_valid_reg is low
  wire handoff_found = |handoff;
  wire [TRACKERS-1:0] cont_request = ready_first | ready_update;
  wire [TRACKERS-1:0] cont_grant;
  wire [TRACKER_W-1:0] cont_grant_index;
  wire cont_grant_valid;

  dmsc_rr_arbiter #(
      .N(TRACKERS)
  ) u_cont_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (cont_request & ~cand_onehot_reg),
      .advance    (1'b1),
      .grant      (cont_grant),
      .grant_index(cont_grant_index),
      .grant_valid(cont_grant_valid)
  );

  always @(posedge clk) begin
    if (rst) begin
      cand_valid_reg <= 1'b0;
    end else begin
      cand_valid_reg <= cont_grant_valid | handoff_found;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cand_onehot_reg <= {TRACKERS{1'b0}};
    end else begin
      cand_onehot_reg <= handoff_found ? handoff : cont_grant;
    end
  end

  // A chain has one waiter per predecessor, so at most one tracker is handed off in a cycle.
  dmsc_onehot_encode #(
      .N(TRACKERS)
  ) u_handoff_encode (
      .onehot(handoff),
      .index (handoff_index)
  );

  always @(posedge clk) begin
    if (handoff_found) begin
      cand_reg <= handoff_index;
    end else if (cont_grant_valid) begin
      cand_reg <= cont_grant_index;
    end
  end

  // CANDIDATE FIELDS
  // The fields are taken by AND-OR over the one-hot candidate rather than by decoding
  // cand_reg, because the continuation ready that P0 forms from them gates every entry's issue.
  reg [OP_W-1:0] cand_op;
  reg [HOST_W-1:0] cand_host;
  reg [LA_W-1:0] cand_la;
  reg [DWAY_W-1:0] cand_record_way;
  reg [DWAY_W-1:0] cand_hold_way;
  reg [HOSTS-1:0] cand_live;
  integer tracker;

  always @* begin
    cand_op = {OP_W{1'b0}};
    cand_host = {HOST_W{1'b0}};
    cand_la = {LA_W{1'b0}};
    cand_record_way = {DWAY_W{1'b0}};
    cand_hold_way = {DWAY_W{1'b0}};
    cand_live = {HOSTS{1'b0}};
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      cand_op = cand_op | (op[tracker*OP_W+:OP_W] & {OP_W{cand_onehot_reg[tracker]}});
      cand_host = cand_host | (host[tracker*HOST_W+:HOST_W] & {HOST_W{cand_onehot_reg[tracker]}});
      cand_la = cand_la | (la[tracker*LA_W+:LA_W] & {LA_W{cand_onehot_reg[tracker]}});
      cand_record_way = cand_record_way |
          (record_way[tracker*DWAY_W+:DWAY_W] & {DWAY_W{cand_onehot_reg[tracker]}});
      cand_hold_way = cand_hold_way |
          (hold_way[tracker*DWAY_W+:DWAY_W] & {DWAY_W{cand_onehot_reg[tracker]}});
      cand_live = cand_live | (live[tracker*HOSTS+:HOSTS] & {HOSTS{cand_onehot_reg[tracker]}});
    end
  end

  wire cand_hold = |(hold_valid & cand_onehot_reg);

  assign m_cont_valid = |(cont_request & cand_onehot_reg);
  assign cont_select = cand_onehot_reg;
  assign m_cont_tracker = cand_reg;
  assign m_cont_kind = |(ready_update & cand_onehot_reg) ? KIND_UPDATE : KIND_FIRST;
  assign m_cont_op = cand_op;
  assign m_cont_evict = (cand_reg >= REQUEST_POOL[TRACKER_W-1:0]) &
      (cand_reg < MAINT_BASE[TRACKER_W-1:0]);
  assign m_cont_host = cand_host;
  assign m_cont_la = cand_la;
  // A deferred eviction passes its held way in place of a record.
  assign m_cont_record_valid = |((record_valid | hold_valid) & cand_onehot_reg);
  assign m_cont_record_way = cand_hold ? cand_hold_way : cand_record_way;
  assign m_cont_merge = |(merge & cand_onehot_reg);
  assign m_cont_refetch = |(refetch & cand_onehot_reg);
  assign m_cont_rewrite = |(rewrite & cand_onehot_reg);
  assign m_cont_probe = |(probe & cand_onehot_reg);
  assign m_cont_poison = |(poison & cand_onehot_reg);
  assign m_cont_forget = |(forget & cand_onehot_reg);
  assign m_cont_live = cand_live;

  assign candidate_valid = cand_valid_reg;

  // PREFETCH FLAGS AND BUDGET
  // The budget is registered from the flags of the trackers still valid and the prefetch
  // taken in the cycle, so a freed prefetch tracker is seen from the second cycle after its
  // valid falls, as in the free-tracker pick.
  localparam PF_COUNT_W = $clog2(REQUEST_POOL + 2);
  localparam [PF_COUNT_W-1:0] PF_LIMIT = PREFETCH_TRACKERS;

  reg [REQUEST_POOL-1:0] prefetch_reg;
  wire [REQUEST_POOL-1:0] prefetch_busy = prefetch_reg & request_valid;
  reg [PF_COUNT_W-1:0] prefetch_count;
  integer pf_bit;

  always @* begin
    prefetch_count = {{(PF_COUNT_W - 1) {1'b0}}, request_accept & s_req_prefetch};
    for (pf_bit = 0; pf_bit < REQUEST_POOL; pf_bit = pf_bit + 1) begin
      prefetch_count = prefetch_count + {{(PF_COUNT_W - 1) {1'b0}}, prefetch_busy[pf_bit]};
    end
  end

  // The flags take a decode of the opcode, which equals the prefetch bit, so the bit itself
  // reaches only the acceptance, the budget and the queues. The router drives it from a select,
  // and a load in every tracker made it late for the allocation enable.
  wire op_prefetch = (s_req_op == `DMSC_REQ_PREFETCH);

  always @(posedge clk) begin
    if (rst) begin
      prefetch_reg    <= {REQUEST_POOL{1'b0}};
      budget_open_reg <= (PREFETCH_TRACKERS > 0);
    end else begin
      if (request_accept) begin
        prefetch_reg <= (prefetch_reg & ~pick_reg) | (pick_reg & {REQUEST_POOL{op_prefetch}});
      end
      budget_open_reg <= (prefetch_count < PF_LIMIT);
    end
  end

  assign prefetch = {{(TRACKERS - REQUEST_POOL) {1'b0}}, prefetch_reg};

  // PREFETCH SLOT
  // Prefetches wait for their first pass in acceptance order, so the head is always the
  // oldest and the only one that can reach the age limit. Each entry keeps the cycle stamp
  // of its acceptance, and the head's age is the distance to the running stamp. The entry
  // also holds the line and host, so the P0 conflict check does not wait for a select over
  // every tracker.
  localparam STAMP_W = 5;
  localparam SLOT_W = TRACKER_W + HOST_W + LA_W + STAMP_W;
  localparam SLOT_DEPTH = (PREFETCH_TRACKERS > 0) ? PREFETCH_TRACKERS : 1;
  localparam [STAMP_W-1:0] AGE_LIMIT = `DMSC_PF_AGE;

  reg [STAMP_W-1:0] stamp_reg;
  wire slot_valid;
  wire [SLOT_W-1:0] slot_head;
  // The budget keeps the slot from filling, so neither its ready nor its level is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire slot_ready;
  wire [$clog2(SLOT_DEPTH+1)-1:0] slot_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRACKER_W-1:0] slot_tracker = slot_head[SLOT_W-1-:TRACKER_W];
  wire [HOST_W-1:0] slot_host = slot_head[LA_W+STAMP_W+:HOST_W];
  wire [LA_W-1:0] slot_la = slot_head[STAMP_W+:LA_W];
  wire [STAMP_W-1:0] slot_age = stamp_reg - slot_head[STAMP_W-1:0];
  wire slot_expired = slot_valid & (slot_age == AGE_LIMIT) & ~m_pf_ready;

  always @(posedge clk) begin
    if (rst) begin
      stamp_reg <= {STAMP_W{1'b0}};
    end else begin
      stamp_reg <= stamp_reg + 1'b1;
    end
  end

  dmsc_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOT_DEPTH)
  ) u_prefetch_slot (
      .clk    (clk),
      .rst    (rst),
      .s_valid(request_accept & s_req_prefetch),
      .s_ready(slot_ready),
      .s_data ({request_index, s_req_host, s_req_la, stamp_reg}),
      .m_valid(slot_valid),
      .m_ready(m_pf_ready | slot_expired),
      .m_data (slot_head),
      .level  (slot_level)
  );

  // The drop reaches the tracker entry a cycle later from registers, because the expiry
  // follows the P0 issue decision of the same cycle.
  reg age_drop_reg;
  reg [TRACKER_W-1:0] age_drop_tracker_reg;

  always @(posedge clk) begin
    if (rst) begin
      age_drop_reg <= 1'b0;
    end else begin
      age_drop_reg <= slot_expired;
    end
  end

  always @(posedge clk) begin
    if (slot_expired) begin
      age_drop_tracker_reg <= slot_tracker;
    end
  end

  assign m_pf_valid       = slot_valid;
  assign m_pf_tracker     = slot_tracker;
  assign m_pf_host        = slot_host;
  assign m_pf_la          = slot_la;
  assign age_expired      = slot_expired;
  assign age_drop         = age_drop_reg;
  assign age_drop_tracker = age_drop_tracker_reg;

endmodule
