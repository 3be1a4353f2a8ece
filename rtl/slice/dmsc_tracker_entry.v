// One transaction tracker entry: request, chain links, snoop and data waits, and completion.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_tracker_entry #(
    parameter HOSTS      = `DMSC_CFG_HOSTS,
    parameter TRACKERS   = `DMSC_CFG_TRACKERS,
    parameter CACHE_WAYS = `DMSC_CFG_CACHE_WAYS,
    parameter DIR_WAYS   = `DMSC_CFG_DIR_WAYS,
    parameter EVICT      = 0
) (
    input clk,
    input rst,

    // ALLOCATION
    input                                         alloc,
    input [                   `DMSC_REQ_OP_W-1:0] alloc_op,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] alloc_host,
    input [                      `DMSC_RID_W-1:0] alloc_rid,
    input [                       `DMSC_LA_W-1:0] alloc_la,
    input [                            HOSTS-1:0] alloc_targets,
    input                                         alloc_owner,
    input                                         alloc_defer,
    // Only an eviction tracker stores the way it is allocated with.
    /* verilator lint_off UNUSEDSIGNAL */
    input [                 $clog2(DIR_WAYS)-1:0] alloc_way,
    /* verilator lint_on UNUSEDSIGNAL */

    // PIPELINE
    input                          issue,
    input                          drop,
    input                          order,
    input                          order_join,
    input [  $clog2(TRACKERS)-1:0] predecessor,
    input                          settle,
    input [  $clog2(TRACKERS)-1:0] settle_prev,
    input                          joined_behind,
    input                          dec,
    input                          dec_kind,
    input                          dec_replay,
    input                          dec_rerun,
    input [             HOSTS-1:0] dec_snoop_targets,
    input                          dec_fill,
    input                          dec_read_data,
    input [     `DMSC_STATE_W-1:0] dec_grant,
    input                          dec_rsp_valid,
    input [   `DMSC_RSPO_OP_W-1:0] dec_rsp_op,
    input                          dec_rsp_after,
    input                          dec_write_data,
    input                          dec_write_feed,
    input                          dec_write_merge,
    input                          dec_ack,
    input                          dec_record_valid,
    input [  $clog2(DIR_WAYS)-1:0] dec_record_way,
    input                          dec_pending_valid,
    input [$clog2(CACHE_WAYS)-1:0] dec_pending_way,
    input                          dec_defer,
    input                          dec_probe,
    input                          dec_owner,
    input                          dec_poison,
    input [  $clog2(TRACKERS)-1:0] defer_prev,
    input                          p6_done,
    input                          p6_data,
    input                          p6_refetch,
    input                          p6_rewrite,
    input                          bypass_sent,

    // WAKE
    input                        wake,
    input                        wake_record_valid,
    input [$clog2(DIR_WAYS)-1:0] wake_record_way,

    // HOST MESSAGES
    input                                         snoop_response,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] snoop_host,
    input                                         snoop_data_follows,
    input                                         snoop_shared,
    input                                         snoop_removed,
    input                                         beat,
    input                                         beat_kind,
    input                                         beat_index,
    input                                         ack,

    // HOST REMOVAL
    input close_host,  // the requester is removed
    input close_data,  // the host that promised snoop data is removed

    // MEMORY AND CACHE WRITES
    input fill_done,
    input fill_poisoned,
    input unchain,  // a read took this prefetch over at P2
    input handover,  // the read took the prefetch's way and fill at P4
    input origin_done,  // the handed-over fill was taken by the read
    input bank_push,
    input bank_done,
    input feed_done,

    // SENDS
    input data_sent,
    input data_delivered,
    input rsp_sent,
    input rsp_delivered,

    // STATE
    output                                         valid,
    output                                         is_new,
    output                                         fresh,
    output                                         chained,
    output                                         tail,
    output [                 $clog2(TRACKERS)-1:0] prev_index,
    output                                         complete,
    output                                         ack_last,
    output                                         ready_first,
    output                                         ready_update,
    output                                         merge,
    output                                         refetch,
    output                                         rewrite,
    output                                         probe,
    output                                         poison,
    output                                         forget,
    output [                            HOSTS-1:0] live,
    output                                         hold_valid,
    output [                 $clog2(DIR_WAYS)-1:0] hold_way,
    output                                         wait_reserve,
    output                                         send_data_ready,
    output                                         send_fill_ready,
    output                                         send_rsp_ready,
    output                                         feed_ready,
    output                                         locked,
    output                                         fill_cache,
    output [                   `DMSC_REQ_OP_W-1:0] op,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] host,
    output [                      `DMSC_RID_W-1:0] rid,
    output [                       `DMSC_LA_W-1:0] la,
    output [                    `DMSC_STATE_W-1:0] grant,
    output [                  `DMSC_RSPO_OP_W-1:0] rsp_op,
    output                                         record_valid,
    output                                         record_kept,
    output [                 $clog2(DIR_WAYS)-1:0] record_way,
    output                                         pending_valid,
    output [               $clog2(CACHE_WAYS)-1:0] pending_way,
    output                                         expect_snoop_data,
    output [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] data_host,
    output                                         expect_write,
    output                                         expect_ack,
    output                                         in_pipe,
    output [                            HOSTS-1:0] targets,
    output                                         waiting,
    output                                         takeable
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam DWAY_W = $clog2(DIR_WAYS);
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam KIND_UPDATE = 1'b1;
  localparam DEFERRABLE = (EVICT != 0);

  // Deferred eviction fields apply to eviction trackers only.
  wire defer_alloc = DEFERRABLE & alloc_defer;

  // REQUEST
  reg valid_reg;
  reg [`DMSC_REQ_OP_W-1:0] op_reg;
  reg [HOST_W-1:0] host_reg;
  reg [`DMSC_RID_W-1:0] rid_reg;
  reg [`DMSC_LA_W-1:0] la_reg;
  reg new_reg;  // not yet ordered at P2
  reg fresh_reg;  // allocated in the previous cycle

  // CHAIN
  reg chained_reg;
  reg tail_reg;
  reg waiting_reg;  // also set for the cycle before a deferred eviction settles
  reg [TRACKER_W-1:0] prev_reg;
  reg record_valid_reg;
  reg [DWAY_W-1:0] record_way_reg;
  reg wait_reserve_reg;  // waiting for a deferred eviction to reserve a way

  // PASSES
  reg in_pipe_reg;
  reg issued_reg;  // issued in the previous cycle
  reg first_reg;
  reg update_reg;
  reg merge_reg;
  reg refetch_reg;  // clean line with a data error, read again from memory
  reg rewrite_reg;  // corrected or poisoned line, written back to its way
  reg probe_reg;  // overflow probe out, its result pass still to come
  reg [HOSTS-1:0] live_reg;  // probed hosts that answered shared
  reg poison_reg;  // the line lost its dirty data to a removed host
  reg forget_reg;  // a removed requester's CompAck never came, so its entry is undone
  reg owner_reg;  // the snoop targets hold the line exclusive
  reg named_owner_reg;  // the requester was already the exclusive owner

  // SNOOPS
  reg [HOSTS-1:0] targets_reg;
  reg snoop_data_reg;
  reg [HOST_W-1:0] data_host_reg;
  reg [1:0] snoop_beats_reg;
  reg dirty_reg;  // the line buffer holds dirty snoop data

  // DATA AND RESPONSES
  reg fill_reg;
  reg fill_cache_reg;
  reg [1:0] bank_reg;
  reg write_reg;
  reg [1:0] write_beats_reg;
  reg write_feed_reg;
  reg write_merge_reg;
  reg feed_reg;
  reg read_reg;
  reg [`DMSC_STATE_W-1:0] grant_reg;
  reg line_ready_reg;
  reg data_leaving_reg;  // sent, not yet taken at the slice output
  reg rsp_reg;
  reg rsp_leaving_reg;
  reg snoop_done_reg;  // snoop phase over in the cycle before
  reg [`DMSC_RSPO_OP_W-1:0] rsp_op_reg;
  reg rsp_after_reg;
  reg ack_reg;
  reg pending_valid_reg;
  reg handed_reg;  // the fill belongs to the read that took the prefetch over
  reg [CWAY_W-1:0] pending_way_reg;

  // STATUS
  wire is_prefetch = (op_reg == `DMSC_REQ_PREFETCH);
  wire snoop_done = (targets_reg == {HOSTS{1'b0}}) & ~snoop_data_reg;
  // An issue is registered before it sets in_pipe_reg, and counts as in the pipeline meanwhile.
  // The continuation's acceptance at P0 then loads one flop per entry instead of its flags.
  wire in_pipe_now = in_pipe_reg | issued_reg;
  wire quiet = valid_reg & ~new_reg & ~in_pipe_now & ~waiting_reg;
  wire settled = snoop_done & ~fill_reg & (bank_reg == 2'd0);
  wire snoop_bit = targets_reg[snoop_host];
  wire snoop_beat = beat & (beat_kind == `DMSC_DATI_KIND_SNOOP);
  wire write_beat = beat & (beat_kind == `DMSC_DATI_KIND_WRITE);
  // Snoop data may arrive before the response that announces it, since the two travel on
  // different channels. Beats are counted from the start, and the response completes them.
  wire [1:0] snoop_beats_next = snoop_beats_reg | (snoop_beat ? (beat_index ? 2'b10 : 2'b01) : 2'b00);
  wire snoop_data_announced = snoop_response & snoop_bit & snoop_data_follows;
  wire snoop_beats_done = (snoop_data_reg | snoop_data_announced) & (snoop_beats_next == 2'b11);
  wire write_beats_done = write_beat & write_reg &
      ((write_beats_reg | (beat_index ? 2'b10 : 2'b01)) == 2'b11);
  wire bank_up = bank_push | feed_done;

  // A tracker completes only once its first response has left the slice, so the next request
  // to the line cannot overtake it on another output.
  wire done_but_ack = quiet & ~first_reg & ~update_reg & settled & ~write_reg & ~feed_reg &
      ~read_reg & ~rsp_reg & ~data_leaving_reg & ~rsp_leaving_reg;
  assign complete = done_but_ack & ~ack_reg;
  // Only the CompAck is missing, so the tracker completes in the cycle after it arrives.
  assign ack_last = done_but_ack & ack_reg;
  assign ready_first = quiet & first_reg & settled;
  assign ready_update = quiet & update_reg & settled;
  // The read of an overflow probe leaves at once, since the probe only thins the pointers.
  assign send_data_ready = valid_reg & read_reg & line_ready_reg & (snoop_done | probe_reg) &
      ~first_reg;
  // A miss that waits only for its fill, with no line in the buffer, may send the fill at once.
  assign send_fill_ready = valid_reg & read_reg & fill_reg & ~line_ready_reg & snoop_done &
      ~first_reg & ~dirty_reg & (snoop_beats_reg == 2'b00);
  // A response held for the snoops reads their end from a register, which keeps the target
  // count off the send unit's arbiter. New targets are only set by a pass, so the register
  // is stale only while that pass is in the pipeline.
  assign send_rsp_ready = valid_reg & rsp_reg & (~rsp_after_reg |
      (snoop_done_reg & ~fill_reg & (bank_reg == 2'd0) & ~update_reg & ~in_pipe_now));
  assign feed_ready = valid_reg & feed_reg & ~in_pipe_now;

  // LOST DATA
  // A CompAck from a removed requester is taken as given. Write data or promised snoop data
  // that will never come, a removed owner's answer, and a removed host's owned line leave the
  // line poisoned by an update pass.
  wire close_write = close_host & write_reg;
  wire close_snoop_data = close_data & snoop_data_reg & ~snoop_beats_done;
  wire close_owned = close_host & ack_reg & named_owner_reg;
  wire poison_now = (dec & ~dec_replay & dec_poison) |
      (snoop_response & snoop_bit & snoop_removed & owner_reg) | close_write | close_snoop_data |
      close_owned;

  // CONTROL STATE
  always @(posedge clk) begin
    if (rst) begin
      valid_reg         <= 1'b0;
      new_reg           <= 1'b0;
      fresh_reg         <= 1'b0;
      chained_reg       <= 1'b0;
      tail_reg          <= 1'b0;
      waiting_reg       <= 1'b0;
      record_valid_reg  <= 1'b0;
      wait_reserve_reg  <= 1'b0;
      in_pipe_reg       <= 1'b0;
      issued_reg        <= 1'b0;
      first_reg         <= 1'b0;
      update_reg        <= 1'b0;
      merge_reg         <= 1'b0;
      refetch_reg       <= 1'b0;
      rewrite_reg       <= 1'b0;
      probe_reg         <= 1'b0;
      poison_reg        <= 1'b0;
      forget_reg        <= 1'b0;
      owner_reg         <= 1'b0;
      named_owner_reg   <= 1'b0;
      live_reg          <= {HOSTS{1'b0}};
      targets_reg       <= {HOSTS{1'b0}};
      snoop_data_reg    <= 1'b0;
      snoop_beats_reg   <= 2'b00;
      dirty_reg         <= 1'b0;
      fill_reg          <= 1'b0;
      fill_cache_reg    <= 1'b0;
      bank_reg          <= 2'd0;
      write_reg         <= 1'b0;
      write_beats_reg   <= 2'b00;
      write_feed_reg    <= 1'b0;
      write_merge_reg   <= 1'b0;
      feed_reg          <= 1'b0;
      read_reg          <= 1'b0;
      line_ready_reg    <= 1'b0;
      rsp_reg           <= 1'b0;
      rsp_after_reg     <= 1'b0;
      ack_reg           <= 1'b0;
      pending_valid_reg <= 1'b0;
      data_leaving_reg  <= 1'b0;
      rsp_leaving_reg   <= 1'b0;
      snoop_done_reg    <= 1'b0;
      handed_reg        <= 1'b0;
    end else begin
      fresh_reg      <= alloc;
      issued_reg     <= issue;
      snoop_done_reg <= snoop_done;

      if (alloc) begin
        // ALLOCATE
        valid_reg         <= 1'b1;
        new_reg           <= (EVICT == 0);
        chained_reg       <= (EVICT != 0);
        tail_reg          <= (EVICT != 0) & ~defer_alloc;
        waiting_reg       <= defer_alloc;
        record_valid_reg  <= 1'b0;
        wait_reserve_reg  <= 1'b0;
        in_pipe_reg       <= 1'b0;
        first_reg         <= (EVICT == 0) | defer_alloc;
        update_reg        <= 1'b0;
        merge_reg         <= 1'b0;
        refetch_reg       <= 1'b0;
        rewrite_reg       <= 1'b0;
        probe_reg         <= 1'b0;
        poison_reg        <= 1'b0;
        forget_reg        <= 1'b0;
        owner_reg         <= DEFERRABLE & ~defer_alloc & alloc_owner;
        named_owner_reg   <= 1'b0;
        targets_reg       <= ((EVICT != 0) && !defer_alloc) ? alloc_targets : {HOSTS{1'b0}};
        snoop_data_reg    <= 1'b0;
        snoop_beats_reg   <= 2'b00;
        dirty_reg         <= 1'b0;
        fill_reg          <= 1'b0;
        fill_cache_reg    <= 1'b0;
        bank_reg          <= 2'd0;
        write_reg         <= 1'b0;
        write_beats_reg   <= 2'b00;
        write_feed_reg    <= 1'b0;
        write_merge_reg   <= 1'b0;
        feed_reg          <= 1'b0;
        read_reg          <= 1'b0;
        line_ready_reg    <= 1'b0;
        rsp_reg           <= 1'b0;
        rsp_after_reg     <= 1'b0;
        ack_reg           <= 1'b0;
        pending_valid_reg <= 1'b0;
        data_leaving_reg  <= 1'b0;
        rsp_leaving_reg   <= 1'b0;
        handed_reg        <= 1'b0;
      end else if (drop) begin
        // DROPPED PREFETCH
        // A prefetch is dropped before it is ordered, or killed with no successor behind it,
        // so it has no chain to hand over.
        valid_reg         <= 1'b0;
        new_reg           <= 1'b0;
        chained_reg       <= 1'b0;
        tail_reg          <= 1'b0;
        in_pipe_reg       <= 1'b0;
        first_reg         <= 1'b0;
        pending_valid_reg <= 1'b0;
      end else if (complete) begin
        // COMPLETE
        // The record bit stays set, because a successor that joined in this cycle takes the
        // record in the next one.
        valid_reg         <= 1'b0;
        chained_reg       <= 1'b0;
        tail_reg          <= 1'b0;
        wait_reserve_reg  <= 1'b0;
        pending_valid_reg <= 1'b0;
        dirty_reg         <= 1'b0;
        poison_reg        <= 1'b0;
        forget_reg        <= 1'b0;
      end else begin
        // ORDERING
        if (issued_reg) in_pipe_reg <= 1'b1;
        if (order) begin
          new_reg     <= 1'b0;
          chained_reg <= 1'b1;
          tail_reg    <= 1'b1;
          if (order_join) begin
            in_pipe_reg <= 1'b0;
            waiting_reg <= 1'b1;
          end
        end
        if (settle) tail_reg <= 1'b1;
        if (joined_behind) tail_reg <= 1'b0;
        if (wake) begin
          waiting_reg      <= 1'b0;
          wait_reserve_reg <= 1'b0;
        end
        if (wake && wake_record_valid) begin
          record_valid_reg <= 1'b1;
        end

        // DECISION AT P4
        if (dec) begin
          if (dec_kind == KIND_UPDATE) begin
            update_reg  <= dec_replay;
            refetch_reg <= refetch_reg & dec_replay;
            rewrite_reg <= rewrite_reg & dec_replay;
            probe_reg   <= probe_reg & dec_replay;
          end else begin
            first_reg <= dec_replay | dec_rerun;
            if (!dec_replay) forget_reg <= 1'b0;
            // An exclusive entry with nobody to snoop names the requester as its owner.
            if (!dec_replay && !forget_reg) begin
              named_owner_reg <= dec_owner & (dec_snoop_targets == {HOSTS{1'b0}});
            end
          end
          if (!dec_replay) begin
            if (dec_snoop_targets != {HOSTS{1'b0}}) begin
              targets_reg <= dec_snoop_targets;
              owner_reg   <= dec_owner;
            end
            if (dec_fill) begin
              fill_reg       <= 1'b1;
              fill_cache_reg <= dec_pending_valid;
            end
            if (dec_read_data) begin
              read_reg  <= 1'b1;
              grant_reg <= dec_grant;
            end
            if (dec_rsp_valid) begin
              rsp_reg       <= 1'b1;
              rsp_op_reg    <= dec_rsp_op;
              rsp_after_reg <= dec_rsp_after;
            end
            if (dec_write_data) begin
              write_reg       <= 1'b1;
              write_beats_reg <= 2'b00;
              write_feed_reg  <= dec_write_feed;
              write_merge_reg <= dec_write_merge;
            end
            if (dec_ack) ack_reg <= 1'b1;
            record_valid_reg <= dec_record_valid;
            if (dec_pending_valid) pending_valid_reg <= 1'b1;
            if (dec_probe) begin
              probe_reg  <= 1'b1;
              update_reg <= 1'b1;
              live_reg   <= {HOSTS{1'b0}};
            end
            if (dec_defer) begin
              waiting_reg      <= 1'b1;
              wait_reserve_reg <= 1'b1;
            end
          end
        end
        if (p6_done) in_pipe_reg <= 1'b0;
        if (p6_data && !dirty_reg) line_ready_reg <= 1'b1;
        // Dirty snoop data, if any arrives, replaces the refetch as the line's source.
        if (p6_refetch && !dirty_reg) begin
          refetch_reg <= 1'b1;
          update_reg  <= 1'b1;
        end
        if (p6_rewrite && !dirty_reg && !poison_reg) begin
          rewrite_reg <= 1'b1;
          update_reg  <= 1'b1;
        end
        if (bypass_sent) begin
          read_reg         <= 1'b0;
          data_leaving_reg <= 1'b1;
        end

        // SNOOP RESPONSES AND DATA
        if (snoop_response && snoop_bit) begin
          targets_reg[snoop_host] <= 1'b0;
          if (probe_reg && snoop_shared) live_reg[snoop_host] <= 1'b1;
        end
        if (snoop_data_announced) begin
          snoop_data_reg <= 1'b1;
          data_host_reg  <= snoop_host;
        end
        if (snoop_beat) begin
          snoop_beats_reg <= snoop_beats_next;
        end
        if (snoop_beats_done) begin
          snoop_data_reg  <= 1'b0;
          snoop_beats_reg <= 2'b00;
          dirty_reg       <= 1'b1;
          line_ready_reg  <= 1'b1;
          update_reg      <= 1'b1;
          merge_reg       <= 1'b0;
          refetch_reg     <= 1'b0;
          rewrite_reg     <= 1'b0;
        end

        // WRITE DATA
        if (write_beat && write_reg) begin
          write_beats_reg <= write_beats_reg | (beat_index ? 2'b10 : 2'b01);
        end
        if (write_beats_done) begin
          write_reg <= 1'b0;
          if (write_feed_reg) begin
            feed_reg <= 1'b1;
          end else begin
            update_reg <= 1'b1;
            merge_reg  <= write_merge_reg;
          end
        end
        if (feed_done) feed_reg <= 1'b0;

        // MEMORY AND BANK WRITES
        if (fill_done) begin
          fill_reg <= 1'b0;
          if (!dirty_reg) line_ready_reg <= 1'b1;
        end
        // A poisoned prefetch fill is not written. An invalidate pass, which is the refetch
        // pass without its read, takes the way back.
        if (fill_done && fill_poisoned && is_prefetch) begin
          refetch_reg <= 1'b1;
          update_reg  <= 1'b1;
        end

        // PREFETCH TAKEN OVER
        // The read is the line's tail from its P2 on and owns the way from its P4 on. The
        // prefetch's own tracker holds the memory tag of the read, so it stays until the fill
        // has been taken by the read.
        if (unchain) begin
          chained_reg <= 1'b0;
          tail_reg    <= 1'b0;
        end
        if (handover) begin
          handed_reg        <= 1'b1;
          pending_valid_reg <= 1'b0;
          record_valid_reg  <= 1'b0;
        end
        if (origin_done) fill_reg <= 1'b0;
        if (bank_up && !bank_done) bank_reg <= bank_reg + 2'd1;
        if (bank_done && !bank_up) bank_reg <= bank_reg - 2'd1;

        // SENDS AND ACKNOWLEDGE
        if (data_sent) begin
          read_reg         <= 1'b0;
          data_leaving_reg <= 1'b1;
        end
        if (data_delivered) data_leaving_reg <= 1'b0;
        if (rsp_sent) begin
          rsp_reg         <= 1'b0;
          rsp_leaving_reg <= 1'b1;
        end
        if (rsp_delivered) rsp_leaving_reg <= 1'b0;
        if (ack) ack_reg <= 1'b0;

        // WAITS ON A REMOVED HOST
        // A CompAck that never comes is taken as given, and a pass takes the requester out
        // of the entry again. That pass also poisons the line of an exclusive grant, whose
        // data may already have been written at the host. A requester that owned the line
        // before its request is poisoned here instead, because its ReadShared has already
        // turned the entry to shared, where the walk would not poison.
        if (close_host && ack_reg) begin
          ack_reg <= 1'b0;
          if (!named_owner_reg) begin
            forget_reg <= 1'b1;
            first_reg  <= 1'b1;
          end
        end
        if (close_write) write_reg <= 1'b0;
        if (close_snoop_data) begin
          snoop_data_reg  <= 1'b0;
          snoop_beats_reg <= 2'b00;
        end
        // Write data that has arrived stays merged over the poisoned line.
        if (poison_now) begin
          poison_reg  <= 1'b1;
          update_reg  <= 1'b1;
          rewrite_reg <= 1'b0;
        end
        if (close_write) merge_reg <= 1'b0;
      end
    end
  end

  // REQUEST, RECORD AND WAY FIELDS
  always @(posedge clk) begin
    if (alloc) begin
      op_reg   <= alloc_op;
      host_reg <= alloc_host;
      rid_reg  <= alloc_rid;
      la_reg   <= alloc_la;
    end
    if (order && order_join) begin
      prev_reg <= predecessor;
    end else if (settle) begin
      prev_reg <= settle_prev;
    end else if (dec && !dec_replay && dec_defer) begin
      prev_reg <= defer_prev;
    end
    // A waiter copies its predecessor's record way in every cycle, so the load does not wait
    // for a wake that a CompAck brings late in the cycle. The way is read only with the bit. A
    // waiter on a reservation takes the reserved way when it is woken, which is when the
    // reservation is offered.
    if (waiting_reg && (!wait_reserve_reg || wake_record_valid)) begin
      record_way_reg <= wake_record_way;
    end else if (dec && !dec_replay && dec_record_valid) begin
      record_way_reg <= dec_record_way;
    end
    if (dec && !dec_replay && dec_pending_valid) pending_way_reg <= dec_pending_way;

    // The host, chain link and record way are reset, because the send admission and the
    // tracker's wake and record muxes read them for idle entries too.
    if (rst) begin
      host_reg       <= {HOST_W{1'b0}};
      prev_reg       <= {TRACKER_W{1'b0}};
      record_way_reg <= {DWAY_W{1'b0}};
    end
  end

  // DEFERRED EVICTION HOLD
  // Only an eviction tracker can defer, so the other entries have no hold registers.
  generate
    if (DEFERRABLE) begin : g_hold
      reg hold_valid_reg;  // deferred eviction holding its way for the victim line
      reg [DWAY_W-1:0] hold_way_reg;

      always @(posedge clk) begin
        if (rst) begin
          hold_valid_reg <= 1'b0;
        end else if (alloc) begin
          hold_valid_reg <= defer_alloc;
        end else if (complete) begin
          hold_valid_reg <= 1'b0;
        end else if (dec && !dec_replay && (dec_kind != KIND_UPDATE)) begin
          hold_valid_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (alloc) begin
          hold_way_reg <= alloc_way;
        end
      end

      assign hold_valid = hold_valid_reg;
      assign hold_way   = hold_way_reg;
    end else begin : g_no_hold
      assign hold_valid = 1'b0;
      assign hold_way   = {DWAY_W{1'b0}};
    end
  endgenerate

  // OUTPUTS
  assign valid             = valid_reg;
  assign is_new            = new_reg;
  assign fresh             = fresh_reg;
  assign chained           = chained_reg;
  assign tail              = tail_reg;
  assign prev_index        = prev_reg;
  assign merge             = merge_reg;
  assign refetch           = refetch_reg;
  assign rewrite           = rewrite_reg;
  assign probe             = probe_reg;
  assign poison            = poison_reg;
  assign forget            = forget_reg;
  assign live              = live_reg;
  assign wait_reserve      = wait_reserve_reg;
  assign locked            = dirty_reg | (snoop_beats_reg != 2'b00);
  assign fill_cache        = fill_cache_reg;
  assign op                = op_reg;
  assign host              = host_reg;
  assign rid               = rid_reg;
  assign la                = la_reg;
  assign grant             = grant_reg;
  assign rsp_op            = rsp_op_reg;
  assign record_valid      = valid_reg & record_valid_reg;
  assign record_kept       = record_valid_reg;
  assign record_way        = record_way_reg;
  assign pending_valid     = pending_valid_reg;
  assign pending_way       = pending_way_reg;
  assign expect_snoop_data = snoop_data_reg;
  assign data_host         = data_host_reg;
  assign expect_write      = write_reg;
  assign expect_ack        = ack_reg;
  assign in_pipe           = in_pipe_now;
  assign targets           = targets_reg;
  assign waiting           = waiting_reg;
  assign takeable          = is_prefetch & valid_reg & fill_reg & pending_valid_reg & ~handed_reg;

endmodule
