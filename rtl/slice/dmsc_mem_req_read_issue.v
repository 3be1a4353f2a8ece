// Miss queue and memory read issue, with a side list for reads behind pending writes.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_mem_req_read_issue #(
    parameter TRACKERS      = `DMSC_CFG_TRACKERS,
    parameter WRITE_TABLE   = `DMSC_CFG_WRITE_TABLE,
    parameter BLOCKED_READS = 8
) (
    input clk,
    input rst,

    // MISSES
    input                        s_miss_valid,
    input [$clog2(TRACKERS)-1:0] s_miss_tracker,
    input [      `DMSC_LA_W-1:0] s_miss_la,
    input                        s_miss_prefetch,

    // PENDING-WRITE LOOKUP
    output [                                   `DMSC_LA_W-1:0] lookup_la,
    input                                                      lookup_blocked,
    input  [((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] lookup_wait_index,
    input                                                      free_valid,
    input  [((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] free_index,

    // MEMORY READS
    output                       m_mrd_valid,
    input                        m_mrd_ready,
    output [     `DMSC_LA_W-1:0] m_mrd_la,
    output [`DMSC_MEM_TAG_W-1:0] m_mrd_tag,
    output                       m_mrd_prefetch
);

  localparam TRACKER_W = $clog2(TRACKERS);
  localparam LA_W = `DMSC_LA_W;
  localparam WAIT_W = (WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1;
  localparam BLOCKED_W = (BLOCKED_READS > 1) ? $clog2(BLOCKED_READS) : 1;
  localparam ENTRY_W = 1 + TRACKER_W + LA_W;  // prefetch, tracker, line
  localparam LEVEL_W = $clog2(TRACKERS + 1);

  // MISS QUEUE
  // Every tracker has at most one miss, so a queue of TRACKERS entries never fills.
  wire               queue_valid;
  wire [ENTRY_W-1:0] queue_data;
  wire               queue_pop;
  // Ready and level are read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               queue_ready;
  wire [LEVEL_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(TRACKERS)
  ) u_miss_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_miss_valid),
      .s_ready(queue_ready),
      .s_data ({s_miss_prefetch, s_miss_tracker, s_miss_la}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .level  (queue_level)
  );

  // BLOCKED READS
  reg  [BLOCKED_READS-1:0] blocked_valid_reg;
  reg  [BLOCKED_READS-1:0] blocked_ready_reg;  // its write response has arrived
  reg  [BLOCKED_READS-1:0] blocked_prefetch_reg;
  reg  [    TRACKER_W-1:0] blocked_tracker_reg                                  [0:BLOCKED_READS-1];
  reg  [         LA_W-1:0] blocked_la_reg                                       [0:BLOCKED_READS-1];
  reg  [       WAIT_W-1:0] blocked_wait_reg                                     [0:BLOCKED_READS-1];

  wire [    BLOCKED_W-1:0] park_slot;
  wire                     park_room;
  wire [    BLOCKED_W-1:0] retry_slot;
  wire                     retry_found;

  dmsc_priority_encode #(
      .N(BLOCKED_READS)
  ) u_park_slot (
      .request(~blocked_valid_reg),
      .index  (park_slot),
      .found  (park_room)
  );

  dmsc_priority_encode #(
      .N(BLOCKED_READS)
  ) u_retry_slot (
      .request(blocked_valid_reg & blocked_ready_reg),
      .index  (retry_slot),
      .found  (retry_found)
  );

  // CANDIDATE
  // A read waiting behind a write leaves the candidate register for the side list, so
  // reads of other addresses keep flowing. It stalls here only when the list is full,
  // and then checks again every cycle.
  reg                  candidate_valid_reg;
  reg  [TRACKER_W-1:0] candidate_tracker_reg;
  reg  [     LA_W-1:0] candidate_la_reg;
  reg                  candidate_prefetch_reg;

  reg                  out_valid_reg;
  reg  [TRACKER_W-1:0] out_tracker_reg;
  reg  [     LA_W-1:0] out_la_reg;
  reg                  out_prefetch_reg;

  wire                 out_open = ~out_valid_reg | m_mrd_ready;
  wire                 candidate_issue = candidate_valid_reg & ~lookup_blocked & out_open;
  wire                 candidate_park = candidate_valid_reg & lookup_blocked & park_room;

  // The lookup settles last, so the candidate's release and the queue pop are formed for
  // either result and picked by it at the end, which keeps the compare short of the queue.
  wire                 open_if_blocked = ~candidate_valid_reg | park_room;
  wire                 open_if_clear = ~candidate_valid_reg | out_open;
  wire                 pop_if_blocked = open_if_blocked & ~retry_found & queue_valid;
  wire                 pop_if_clear = open_if_clear & ~retry_found & queue_valid;
  wire                 candidate_open = lookup_blocked ? open_if_blocked : open_if_clear;
  wire                 take_retry = candidate_open & retry_found;

  assign queue_pop = lookup_blocked ? pop_if_blocked : pop_if_clear;
  assign lookup_la = candidate_la_reg;

  always @(posedge clk) begin
    if (rst) begin
      candidate_valid_reg <= 1'b0;
    end else if (candidate_open) begin
      candidate_valid_reg <= retry_found | queue_valid;
    end
  end

  always @(posedge clk) begin
    if (take_retry) begin
      candidate_tracker_reg  <= blocked_tracker_reg[retry_slot];
      candidate_la_reg       <= blocked_la_reg[retry_slot];
      candidate_prefetch_reg <= blocked_prefetch_reg[retry_slot];
    end else if (queue_pop) begin
      candidate_tracker_reg  <= queue_data[LA_W+:TRACKER_W];
      candidate_la_reg       <= queue_data[LA_W-1:0];
      candidate_prefetch_reg <= queue_data[ENTRY_W-1];
    end
  end

  // SIDE LIST UPDATE
  wire [BLOCKED_READS-1:0] park_select;
  wire [BLOCKED_READS-1:0] retry_select;

  dmsc_decode #(
      .N(BLOCKED_READS)
  ) u_park_select (
      .valid (candidate_park),
      .index (park_slot),
      .select(park_select)
  );

  dmsc_decode #(
      .N(BLOCKED_READS)
  ) u_retry_select (
      .valid (take_retry),
      .index (retry_slot),
      .select(retry_select)
  );

  integer entry;

  always @(posedge clk) begin
    if (rst) begin
      blocked_valid_reg <= {BLOCKED_READS{1'b0}};
      blocked_ready_reg <= {BLOCKED_READS{1'b0}};
    end else begin
      for (entry = 0; entry < BLOCKED_READS; entry = entry + 1) begin
        if (park_select[entry]) begin
          blocked_valid_reg[entry] <= 1'b1;
          blocked_ready_reg[entry] <= 1'b0;
        end else if (retry_select[entry]) begin
          blocked_valid_reg[entry] <= 1'b0;
          blocked_ready_reg[entry] <= 1'b0;
        end else if (free_valid && blocked_wait_reg[entry] == free_index) begin
          blocked_ready_reg[entry] <= blocked_valid_reg[entry];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (candidate_park) begin
      blocked_tracker_reg[park_slot]  <= candidate_tracker_reg;
      blocked_la_reg[park_slot]       <= candidate_la_reg;
      blocked_wait_reg[park_slot]     <= lookup_wait_index;
      blocked_prefetch_reg[park_slot] <= candidate_prefetch_reg;
    end
  end

  // READ OUTPUT
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (out_open) begin
      out_valid_reg <= candidate_issue;
    end
  end

  always @(posedge clk) begin
    if (candidate_issue) begin
      out_tracker_reg  <= candidate_tracker_reg;
      out_la_reg       <= candidate_la_reg;
      out_prefetch_reg <= candidate_prefetch_reg;
    end
  end

  reg [`DMSC_MEM_TAG_W-1:0] read_tag;
  always @* begin
    read_tag = {`DMSC_MEM_TAG_W{1'b0}};
    read_tag[TRACKER_W-1:0] = out_tracker_reg;
  end

  assign m_mrd_valid = out_valid_reg;
  assign m_mrd_la    = out_la_reg;
  assign m_mrd_tag   = read_tag;
  assign m_mrd_prefetch = out_prefetch_reg;

endmodule
