// Tag pipeline unit test: back-to-back update passes into a nearly full update bank write queue.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module tb;

  // The testbench leaves open or ties off the ports that update passes do not use.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off PINCONNECTEMPTY

  // CONFIGURATION
  localparam HOSTS = `DMSC_CFG_HOSTS;
  localparam CACHE_SETS = `DMSC_CFG_CACHE_SETS;
  localparam DIR_WAYS = `DMSC_CFG_DIR_WAYS;
  localparam TRACKERS = `DMSC_CFG_TRACKERS;
  localparam EVICT_TRACKERS = `DMSC_CFG_EVICT_TRACKERS;
  localparam CACHE_WAYS = `DMSC_CFG_CACHE_WAYS;
  localparam SLOTS = 8;  // update bank write queue of a slice
  localparam FREE_AT_BURST = 3;  // slots left when the burst starts
  localparam BURST = 6;  // update passes offered back to back
  localparam HOLD = 40;  // cycles without a drain after the burst
  localparam WATCHDOG = 20000;

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam SET_LSB = (`DMSC_CFG_SLICES > 1) ? $clog2(`DMSC_CFG_SLICES) : 0;
  localparam CWAY_W = $clog2(CACHE_WAYS);
  localparam LEVEL_W = $clog2(SLOTS + 1);
  localparam QUEUE_W = CSET_W + CWAY_W + TRACKER_W;
  localparam KIND_UPDATE = 1'b1;

  // CLOCK AND RESET
  logic   clk;
  logic   rst;
  longint cycle;
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // CONTINUATIONS
  logic                  cont_valid = 0;
  wire                   cont_ready;
  logic [ TRACKER_W-1:0] cont_tracker = 0;
  logic [`DMSC_LA_W-1:0] cont_la = 0;

  // UPDATE BANK WRITE QUEUE
  wire                   bwq_push;
  wire                   queue_ready;
  wire                   queue_valid;
  logic                  queue_drain = 0;
  wire  [   LEVEL_W-1:0] queue_level;
  wire  [   QUEUE_W-1:0] queue_head;
  wire  [    CSET_W-1:0] bwq_set;
  wire  [    CWAY_W-1:0] bwq_way;
  wire  [ TRACKER_W-1:0] bwq_tag;
  wire  [   LEVEL_W-1:0] bwq_free = LEVEL_W'(SLOTS) - queue_level;

  wire                   init_done;

  dmsc_tag_pipe #(
      .BWQ_SLOTS(SLOTS)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .slice_index          ('0),
      .host_enable_next     ({HOSTS{1'b1}}),
      .init_done            (init_done),
      .s_cont_valid         (cont_valid),
      .s_cont_ready         (cont_ready),
      .s_cont_tracker       (cont_tracker),
      .s_cont_kind          (KIND_UPDATE),
      .s_cont_op            (`DMSC_REQ_WRITE_BACK),
      .s_cont_evict         (1'b0),
      .s_cont_poison        (1'b0),
      .s_cont_forget        (1'b0),
      .p1_failed            (1'b0),
      .failed_overflow      (1'b0),
      .s_cont_host          (HOST_W'(0)),
      .s_cont_la            (cont_la),
      .s_cont_record_valid  (1'b0),
      .s_cont_record_way    ($clog2(DIR_WAYS)'(0)),
      .s_cont_merge         (1'b0),
      .s_cont_refetch       (1'b0),
      .s_cont_rewrite       (1'b0),
      .s_cont_probe         (1'b0),
      .s_cont_live          ({HOSTS{1'b0}}),
      .s_maint_valid        (1'b0),
      .s_maint_ready        (),
      .s_maint_tracker      (TRACKER_W'(0)),
      .s_maint_scan         (1'b0),
      .s_maint_la           (`DMSC_LA_W'(0)),
      .maint_op             (`DMSC_MAINT_OP_W'(0)),
      .maint_cache          (1'b0),
      .maint_host           (HOST_W'(0)),
      .maint_start_la       (`DMSC_LA_W'(0)),
      .maint_end_la         (`DMSC_LA_W'(0)),
      .invalidate_busy      (1'b0),
      .m_whole_valid        (),
      .m_whole_la           (),
      .m_scan_valid         (),
      .m_scan_retry         (),
      .m_scan_set           (),
      .m_scan_ways          (),
      .m_scan_la            (),
      .s_new_valid          (1'b0),
      .s_new_ready          (),
      .s_new_tracker        (TRACKER_W'(0)),
      .s_new_op             (`DMSC_REQ_OP_W'(0)),
      .s_new_host           (HOST_W'(0)),
      .s_new_la             (`DMSC_LA_W'(0)),
      .s_pf_valid           (1'b0),
      .s_pf_ready           (),
      .s_pf_tracker         (TRACKER_W'(0)),
      .s_pf_host            (HOST_W'(0)),
      .s_pf_la              (`DMSC_LA_W'(0)),
      .class_way_mask       ({(`DMSC_CFG_CLASSES * CACHE_WAYS) {1'b1}}),
      .victim_available     (1'b1),
      .victim_reserve       (),
      .evict_free           ({EVICT_TRACKERS{1'b1}}),
      .evict_held           ({EVICT_TRACKERS{1'b0}}),
      .bwq_free             (bwq_free),
      .p1_valid             (),
      .p1_la                (),
      .p1_tracker           (),
      .p2_chain_hit         (1'b0),
      .p2_chain_index       (TRACKER_W'(0)),
      .p2_chain_takeable    (1'b0),
      .p2_prefetch_pending  ({CACHE_WAYS{1'b0}}),
      .p2_cache_pending     ({CACHE_WAYS{1'b0}}),
      .p2_dir_recorded      ({DIR_WAYS{1'b0}}),
      .p2_dir_held          ({DIR_WAYS{1'b0}}),
      .p2_class             (`DMSC_CLASS_W'(0)),
      .p2_no_allocate       (1'b0),
      .order_valid          (),
      .order_tracker        (),
      .order_join           (),
      .order_predecessor    (),
      .order_drop           (),
      .p3_order_dropped     (),
      .kill_valid           (),
      .kill_tracker         (),
      .order_takeover       (),
      .p2_read_first        (),
      .handover_valid       (),
      .handover_from        (),
      .handover_to          (),
      .fill_hold_valid      (),
      .fill_hold_tracker    (),
      .dec_valid            (),
      .dec_tracker          (),
      .dec_kind             (),
      .dec_replay           (),
      .dec_rerun            (),
      .dec_snoop_targets    (),
      .dec_fill             (),
      .dec_read_data        (),
      .dec_grant            (),
      .dec_rsp_valid        (),
      .dec_rsp_op           (),
      .dec_rsp_after        (),
      .dec_write_data       (),
      .dec_write_feed       (),
      .dec_write_merge      (),
      .dec_ack              (),
      .dec_owner            (),
      .dec_poison           (),
      .dec_no_allocate      (),
      .dec_record_valid     (),
      .dec_record_way       (),
      .dec_pending_valid    (),
      .dec_pending_way      (),
      .dec_defer            (),
      .dec_probe            (),
      .dec_reserve          (),
      .dec_reserve_way      (),
      .evict_alloc_valid    (),
      .evict_alloc_index    (),
      .evict_alloc_la       (),
      .evict_alloc_targets  (),
      .evict_alloc_owner    (),
      .evict_alloc_defer    (),
      .evict_alloc_way      (),
      .evict_alloc_class    (),
      .m_job_valid          (),
      .m_job_tracker        (),
      .m_job_op             (),
      .m_job_la             (),
      .m_job_targets        (),
      .m_job_broadcast      (),
      .m_job_back_invalidate(),
      .m_miss_valid         (),
      .m_miss_tracker       (),
      .m_miss_la            (),
      .charge_valid         (),
      .charge_class         (),
      .charge_lines         (),
      .m_cmd_valid          (),
      .m_cmd_write          (),
      .m_cmd_set            (),
      .m_cmd_way            (),
      .m_cmd_tag            (),
      .s_rd_valid           (1'b1),
      .s_rd_data            (`DMSC_LINE_W'(0)),
      .s_rd_poison          (`DMSC_LINE_WORDS'(0)),
      .s_rd_single          (`DMSC_LINE_WORDS'(0)),
      .s_rd_double          (`DMSC_LINE_WORDS'(0)),
      .s_rd_syndromes       (64'd0),
      .s_rd_double_group    ('0),
      .lb_read_valid        (),
      .lb_read_index        (),
      .lb_read_data         (`DMSC_LINE_W'(0)),
      .lb_read_mask         (`DMSC_LINE_MASK_W'(0)),
      .lb_read_poison       (`DMSC_LINE_WORDS'(0)),
      .p7_done_valid        (),
      .p7_done_tracker      (),
      .p7_data_valid        (),
      .p7_bypass            (),
      .p7_data_group        (),
      .p7_refetch_group     (),
      .p7_rewrite_group     (),
      .p7_data              (),
      .p7_poison            (),
      .m_victim_valid       (),
      .m_victim_la          (),
      .m_victim_data        (),
      .m_victim_strb        (),
      .m_victim_poison      (),
      .m_bwq_valid          (bwq_push),
      .m_bwq_set            (bwq_set),
      .m_bwq_way            (bwq_way),
      .m_bwq_tag            (bwq_tag),
      .m_bwq_data           (),
      .m_bwq_poison         (),
      .event_hit            (),
      .event_miss           (),
      .event_evict          (),
      .event_pf_drop        (),
      .event_pf_useful      (),
      .event_pf_unused      (),
      .error_valid          (),
      .error_type           (),
      .error_la             (),
      .error_syndrome       (),
      .error_set            (),
      .error_way            ()
  );

  // The queue holds set, way and tracker only, since the test checks room and order.
  dmsc_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(SLOTS)
  ) u_update_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(bwq_push),
      .s_ready(queue_ready),
      .s_data ({bwq_set, bwq_way, bwq_tag}),
      .m_valid(queue_valid),
      .m_ready(queue_drain),
      .m_data (queue_head),
      .level  (queue_level)
  );

  // QUEUE MONITOR
  // A push into a full queue is lost, which is the fault this test looks for.
  int pushes;
  int lost;
  int max_level;
  always @(posedge clk) begin
    if (rst) begin
      pushes    <= 0;
      lost      <= 0;
      max_level <= 0;
    end else if (bwq_push) begin
      pushes <= pushes + 1;
      if (!queue_ready) begin
        lost <= lost + 1;
        $display("ERROR cycle %0d: push of tracker %0d into a full update queue", cycle, bwq_tag);
      end
    end
    if (!rst && int'(queue_level) > max_level) max_level <= int'(queue_level);
  end

  // STIMULUS
  // Each pass goes to its own cache set, one bank apart from the last, so the pipeline can
  // take a pass in every cycle. Ready is sampled at the falling edge, before P0 takes it.
  task automatic offer_burst(input int first, input int count);
    bit taken;
    for (int index = first; index < first + count; index++) begin
      cont_valid   <= 1'b1;
      cont_tracker <= TRACKER_W'(index);
      cont_la      <= `DMSC_LA_W'(index + 16) << SET_LSB;
      do begin
        @(negedge clk);
        taken = cont_ready;
        @(posedge clk);
      end while (!taken);
    end
    cont_valid <= 1'b0;
  endtask

  int failures;

  initial begin
    failures = 0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    wait (init_done);
    @(posedge clk);

    // FILL THE QUEUE TO NEARLY FULL
    for (int index = 0; index < SLOTS - FREE_AT_BURST; index++) begin
      offer_burst(index, 1);
      repeat (8) @(posedge clk);
    end
    repeat (12) @(posedge clk);
    if (int'(queue_level) != SLOTS - FREE_AT_BURST) begin
      $display("ERROR queue holds %0d lines before the burst, expected %0d", queue_level,
               SLOTS - FREE_AT_BURST);
      failures++;
    end

    // BURST WITHOUT A DRAIN
    // Only as many passes as there are free slots may start until the queue drains.
    fork
      offer_burst(SLOTS - FREE_AT_BURST, BURST);
      begin
        repeat (HOLD) @(posedge clk);
        if (pushes != SLOTS) begin
          $display("ERROR %0d pushes before the drain, expected %0d", pushes, SLOTS);
          failures++;
        end
        queue_drain <= 1'b1;
      end
    join

    // DRAIN
    repeat (40) @(posedge clk);
    if (pushes != SLOTS - FREE_AT_BURST + BURST) begin
      $display("ERROR %0d pushes in all, expected %0d", pushes, SLOTS - FREE_AT_BURST + BURST);
      failures++;
    end
    if (lost != 0) begin
      $display("ERROR %0d pushes into a full queue, deepest level %0d", lost, max_level);
      failures++;
    end
    if (failures == 0) begin
      $display("PASS slice/bank_queue");
      $finish;
    end else begin
      $display("FAIL slice/bank_queue: %0d errors", failures);
      $fatal(1);
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL slice/bank_queue: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
