// Maintenance engine and walkers against a model of the slices' pipelines and trackers.
`include "dmsc_defs.vh"

// The models keep their bookkeeping in blocking assignments inside clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_maint #(
    parameter HOSTS = 4,
    parameter SLICES = 2,
    parameter CACHE_WAYS = 8,
    parameter CACHE_SETS = 64,
    parameter DIR_WAYS = 4,
    parameter DIR_SETS = 32,
    parameter TRACKERS = 24,
    parameter MAINT_TRACKERS = 4,
    parameter WRITE_SLOTS = 8,
    parameter SEED = 1,
    parameter COMMANDS = 40
) (
    input      clk,
    output bit done,
    output bit passed
);

  `include "tb_random.svh"

  localparam LA_W = `DMSC_LA_W;
  localparam TRACKER_W = $clog2(TRACKERS);
  localparam SCAN_WAYS = (CACHE_WAYS > DIR_WAYS) ? CACHE_WAYS : DIR_WAYS;
  localparam SET_W = (CACHE_SETS > DIR_SETS) ? $clog2(CACHE_SETS) : $clog2(DIR_SETS);
  localparam SET_LSB = (SLICES > 1) ? $clog2(SLICES) : 0;  // set index above the slice bits
  localparam MAINT_BASE = TRACKERS - MAINT_TRACKERS;
  localparam PIPE_DEPTH = 4;  // P0 issue to the scan result at P4

  // ENGINE
  logic              rst;
  logic              maint_start;
  logic [       2:0] maint_op;
  logic [       5:0] maint_host;
  logic [  LA_W-1:0] maint_start_la;
  logic [  LA_W-1:0] maint_end_la;
  logic              maint_busy;
  logic              maint_done;
  logic              maint_error;
  logic [      31:0] scrub_interval;
  logic              scrub_interval_write;
  logic              write_error;
  logic [ HOSTS-1:0] fence;
  logic [ HOSTS-1:0] port_drained;
  logic [ HOSTS-1:0] router_holds;
  logic              close_valid;
  logic [       5:0] close_host;
  logic              release_failed;
  logic [       2:0] walk_op;
  logic [       5:0] walk_host;
  logic [  LA_W-1:0] walk_start_la;
  logic [  LA_W-1:0] walk_end_la;
  logic              walk_start;
  logic              walk_cache;
  logic [SLICES-1:0] walk_done;
  logic              drain_start;
  logic [SLICES-1:0] drain_done;

  dmsc_maint #(
      .HOSTS (HOSTS),
      .SLICES(SLICES)
  ) u_engine (
      .clk                 (clk),
      .rst                 (rst),
      .maint_start         (maint_start),
      .maint_op            (maint_op),
      .maint_host          (maint_host),
      .maint_start_la      (maint_start_la),
      .maint_end_la        (maint_end_la),
      .maint_busy          (maint_busy),
      .maint_done          (maint_done),
      .maint_error         (maint_error),
      .scrub_interval      (scrub_interval),
      .scrub_interval_write(scrub_interval_write),
      .write_error         (write_error),
      .fence               (fence),
      .port_drained        (port_drained),
      .router_holds        (router_holds),
      .close_valid         (close_valid),
      .close_host          (close_host),
      .release_failed      (release_failed),
      .walk_op             (walk_op),
      .walk_host           (walk_host),
      .walk_start_la       (walk_start_la),
      .walk_end_la         (walk_end_la),
      .walk_start          (walk_start),
      .walk_cache          (walk_cache),
      .walk_done           (walk_done),
      .drain_start         (drain_start),
      .drain_done          (drain_done)
  );

  // SLICE MODELS
  // Each slice has a row of random line addresses per set and way, and a random set of
  // ways that want an action in each walk. The pipeline returns every scan four cycles after
  // issue and sometimes asks for one more scan of a set, as an error correction does.
  int errors;
  int actions_seen;
  int scans_seen;
  int retries_seen;
  bit in_cache_walk;
  logic [LA_W-1:0] row_la[SLICES][2][CACHE_SETS > DIR_SETS ? CACHE_SETS : DIR_SETS][SCAN_WAYS];
  bit want[SLICES][2][CACHE_SETS > DIR_SETS ? CACHE_SETS : DIR_SETS][SCAN_WAYS];
  bit acted[SLICES][2][CACHE_SETS > DIR_SETS ? CACHE_SETS : DIR_SETS][SCAN_WAYS];
  int scanned[SLICES][2][CACHE_SETS > DIR_SETS ? CACHE_SETS : DIR_SETS];
  bit retry_owed[SLICES][2][CACHE_SETS > DIR_SETS ? CACHE_SETS : DIR_SETS];
  int busy_until[SLICES][TRACKERS];  // request trackers and maintenance trackers
  int write_until[SLICES][WRITE_SLOTS];
  int drain_wait[SLICES][TRACKERS];  // a tracker busy at the last drain, not yet idle
  int drain_write_wait[SLICES][WRITE_SLOTS];
  int cycle;

  function automatic void error(string what);
    errors++;
    if (errors < 10) $display("ERROR tb_maint SEED=%0d cycle %0d: %s", SEED, cycle, what);
  endfunction

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      logic                      walk_phase;
      logic                      op_valid;
      logic                      op_ready;
      logic                      op_scan;
      logic [     TRACKER_W-1:0] op_tracker;
      logic [          LA_W-1:0] op_la;
      logic                      scan_valid;
      logic                      scan_retry;
      logic [         SET_W-1:0] scan_set;
      logic [     SCAN_WAYS-1:0] scan_ways;
      logic [SCAN_WAYS*LA_W-1:0] scan_la;
      logic [MAINT_TRACKERS-1:0] maint_free;
      logic                      alloc_valid;
      logic [     TRACKER_W-1:0] alloc_index;
      logic [          LA_W-1:0] alloc_la;
      logic [      TRACKERS-1:0] tracker_busy;
      logic [   WRITE_SLOTS-1:0] write_busy;
      logic [    PIPE_DEPTH-1:0] pipe_valid;
      logic [         SET_W-1:0] pipe_set                                       [PIPE_DEPTH];
      logic [      TRACKERS-1:0] allocated;  // allocated, action not yet issued
      logic [          LA_W-1:0] allocated_la                                   [  TRACKERS];

      dmsc_maint_walker #(
          .SLICES        (SLICES),
          .CACHE_WAYS    (CACHE_WAYS),
          .CACHE_SETS    (CACHE_SETS),
          .DIR_WAYS      (DIR_WAYS),
          .DIR_SETS      (DIR_SETS),
          .TRACKERS      (TRACKERS),
          .MAINT_TRACKERS(MAINT_TRACKERS),
          .WRITE_SLOTS   (WRITE_SLOTS)
      ) u_walker (
          .clk          (clk),
          .rst          (rst),
          .walk_start   (walk_start),
          .walk_cache   (walk_cache),
          .walk_done    (walk_done[slice]),
          .walk_phase   (walk_phase),
          .drain_start  (drain_start),
          .drain_done   (drain_done[slice]),
          .m_op_valid   (op_valid),
          .m_op_ready   (op_ready),
          .m_op_scan    (op_scan),
          .m_op_tracker (op_tracker),
          .m_op_la      (op_la),
          .s_scan_valid (scan_valid),
          .s_scan_retry (scan_retry),
          .s_scan_set   (scan_set),
          .s_scan_ways  (scan_ways),
          .s_scan_la    (scan_la),
          .maint_free   (maint_free),
          .m_alloc_valid(alloc_valid),
          .m_alloc_index(alloc_index),
          .m_alloc_la   (alloc_la),
          .tracker_busy (tracker_busy),
          .write_busy   (write_busy)
      );

      always_comb begin
        for (int t = 0; t < TRACKERS; t++) tracker_busy[t] = busy_until[slice][t] > cycle;
        for (int w = 0; w < WRITE_SLOTS; w++) write_busy[w] = write_until[slice][w] > cycle;
        for (int m = 0; m < MAINT_TRACKERS; m++) begin
          maint_free[m] = !tracker_busy[MAINT_BASE+m] && !allocated[MAINT_BASE+m];
        end
      end

      // PIPELINE
      // The maintenance share is granted at random, as continuations take their cycles.
      always @(posedge clk) begin
        if (rst) begin
          op_ready   <= 1'b0;
          pipe_valid <= '0;
          scan_valid <= 1'b0;
          allocated  <= '0;
        end else begin
          op_ready   <= random_chance(60);
          pipe_valid <= {pipe_valid[PIPE_DEPTH-2:0], op_valid & op_ready & op_scan};
          for (int stage = PIPE_DEPTH - 1; stage > 0; stage--) pipe_set[stage] <= pipe_set[stage-1];
          pipe_set[0] <= op_la[SET_LSB+:SET_W];

          // SCAN RESULT
          scan_valid  <= pipe_valid[PIPE_DEPTH-2];
          if (op_valid && walk_phase != in_cache_walk) error("walk phase differs from the walk");
          if (pipe_valid[PIPE_DEPTH-2]) begin
            automatic int set = int'(pipe_set[PIPE_DEPTH-2]);
            automatic int phase = int'(in_cache_walk);
            automatic bit retry = !retry_owed[slice][phase][set] && random_chance(8);
            scan_set   <= SET_W'(set);
            scan_retry <= retry;
            scanned[slice][phase][set]++;
            scans_seen++;
            retry_owed[slice][phase][set] <= retry;
            if (retry) retries_seen++;
            for (int way = 0; way < SCAN_WAYS; way++) begin
              scan_ways[way] <= !retry && want[slice][phase][set][way];
              scan_la[way*LA_W+:LA_W] <= row_la[slice][phase][set][way];
            end
          end

          // ALLOCATION AND ACTIONS
          if (alloc_valid) begin
            if (int'(alloc_index) < MAINT_BASE) error("allocation outside the maintenance pool");
            else if (!maint_free[alloc_index-MAINT_BASE]) error("allocation of a busy tracker");
            allocated[alloc_index] <= 1'b1;
            allocated_la[alloc_index] <= alloc_la;
          end
          if (op_valid && op_ready && !op_scan) begin
            automatic int phase = int'(in_cache_walk);
            automatic int set = int'(op_la[SET_LSB+:SET_W]) % (phase != 0 ? CACHE_SETS : DIR_SETS);
            automatic bit found = 1'b0;
            if (!allocated[op_tracker]) error("action on a tracker that was not allocated");
            if (allocated_la[op_tracker] != op_la) error("action line differs from its allocation");
            allocated[op_tracker] <= 1'b0;
            busy_until[slice][op_tracker] = cycle + 1 + random_below(40);
            for (int way = 0; way < SCAN_WAYS; way++) begin
              if (!found && want[slice][phase][set][way] && !acted[slice][phase][set][way] &&
                  row_la[slice][phase][set][way] == op_la) begin
                acted[slice][phase][set][way] = 1'b1;
                found = 1'b1;
              end
            end
            if (!found) error($sformatf("action on line %0h that wants none", op_la));
            actions_seen++;
          end

          // DRAIN BOOKKEEPING
          if (drain_start) begin
            for (int t = 0; t < TRACKERS; t++) drain_wait[slice][t] = int'(tracker_busy[t]);
            for (int w = 0; w < WRITE_SLOTS; w++) drain_write_wait[slice][w] = int'(write_busy[w]);
          end else begin
            for (int t = 0; t < TRACKERS; t++) if (!tracker_busy[t]) drain_wait[slice][t] = 0;
            for (int w = 0; w < WRITE_SLOTS; w++)
            if (!write_busy[w]) drain_write_wait[slice][w] = 0;
          end

          // REQUEST TRAFFIC
          // Request trackers and writes come and go while maintenance runs.
          for (int t = 0; t < MAINT_BASE; t++) begin
            if (busy_until[slice][t] <= cycle && random_chance(3)) begin
              busy_until[slice][t] = cycle + 2 + random_below(60);
            end
          end
          for (int w = 0; w < WRITE_SLOTS; w++) begin
            if (write_until[slice][w] <= cycle && random_chance(2)) begin
              write_until[slice][w] = cycle + 2 + random_below(80);
            end
          end
        end
      end
    end
  endgenerate

  // WALK SETUP AND CHECKS
  // At each walk start the model draws the rows and the wanted ways, and at each walk end
  // it checks that every set was scanned once, plus once for each retry, and that every
  // wanted way got exactly one action.
  function automatic void draw_walk(bit phase);
    int sets = phase ? CACHE_SETS : DIR_SETS;
    int ways = phase ? CACHE_WAYS : DIR_WAYS;
    for (int s = 0; s < SLICES; s++) begin
      for (int set = 0; set < sets; set++) begin
        scanned[s][phase][set] = 0;
        retry_owed[s][phase][set] = 1'b0;
        for (int way = 0; way < SCAN_WAYS; way++) begin
          row_la[s][phase][set][way] = LA_W'({random_word(), random_word()});
          row_la[s][phase][set][way][SET_LSB+:SET_W] = SET_W'(set);
          want[s][phase][set][way] = (way < ways) && random_chance(15);
          acted[s][phase][set][way] = 1'b0;
        end
      end
    end
  endfunction

  function automatic void check_walk(bit phase);
    int sets = phase ? CACHE_SETS : DIR_SETS;
    for (int s = 0; s < SLICES; s++) begin
      for (int set = 0; set < sets; set++) begin
        // A retried set is scanned twice and its owed flag is cleared by the second scan.
        if (scanned[s][phase][set] < 1 || scanned[s][phase][set] > 2) begin
          error($sformatf("slice %0d set %0d scanned %0d times", s, set, scanned[s][phase][set]));
        end
        if (retry_owed[s][phase][set])
          error($sformatf("slice %0d set %0d retry not taken", s, set));
        for (int way = 0; way < SCAN_WAYS; way++) begin
          if (want[s][phase][set][way] != acted[s][phase][set][way]) begin
            error($sformatf(
                  "slice %0d set %0d way %0d wanted %0b acted %0b",
                  s,
                  set,
                  way,
                  want[s][phase][set][way],
                  acted[s][phase][set][way]
                  ));
          end
        end
      end
    end
  endfunction

  function automatic bit drains_clear();
    for (int s = 0; s < SLICES; s++) begin
      for (int t = 0; t < TRACKERS; t++) if (drain_wait[s][t] != 0) return 1'b0;
      for (int w = 0; w < WRITE_SLOTS; w++) if (drain_write_wait[s][w] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit maint_idle();
    for (int s = 0; s < SLICES; s++) begin
      for (int m = MAINT_BASE; m < TRACKERS; m++) if (busy_until[s][m] > cycle) return 1'b0;
    end
    return 1'b1;
  endfunction

  // COMMAND SEQUENCE
  typedef enum int {
    EXPECT_DIR,
    EXPECT_DRAIN_AFTER_DIR,
    EXPECT_CACHE,
    EXPECT_DRAIN_AFTER_CACHE,
    EXPECT_DONE,
    EXPECT_FENCE_DRAIN,
    EXPECT_NOTHING
  } expect_t;

  expect_t expect_next;
  int walks_open;
  bit walking_phase;
  bit error_expected;
  int dir_walks;
  int cache_walks;
  int commands_done;
  int background_scrubs;
  logic [2:0] command_op;
  logic [LA_W-1:0] cmd_first;
  logic [LA_W-1:0] cmd_last;
  int command_host;
  bit drained_seen;
  int port_drain_at;
  int router_clear_at;
  bit background_open;
  int walk_age;
  int scrub_off_cycles;  // cycles since the scrub interval went to zero

  task automatic start_command(input logic [2:0] op, input int host, input logic [LA_W-1:0] first,
                               input logic [LA_W-1:0] last);
    @(negedge clk);
    maint_start     = 1'b1;
    maint_op        = op;
    maint_host      = 6'(host);
    maint_start_la  = first;
    maint_end_la    = last;
    command_op      = op;
    cmd_first       = first;
    cmd_last        = last;
    command_host    = host;
    error_expected  = 1'b0;
    port_drain_at   = cycle + random_below(50);
    router_clear_at = cycle + random_below(80);
    @(negedge clk);
    maint_start = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst) begin
      cycle <= cycle + 1;

      // ENGINE INPUTS
      write_error <= maint_busy && random_chance(1);
      if (write_error && maint_busy) error_expected = 1'b1;
      for (int h = 0; h < HOSTS; h++) begin
        port_drained[h] <= !(fence[h] && cycle < port_drain_at);
        router_holds[h] <= fence[h] ? (cycle < router_clear_at) : random_chance(30);
      end

      // WALKS
      if (walk_start && maint_busy) begin
        if (walk_op != command_op) error("walk for another command");
        if (walk_start_la != cmd_first || walk_end_la != cmd_last) error("walk range");
        if (command_op == `DMSC_MAINT_REMOVE && int'(walk_host) != command_host) error("walk host");
      end
      if (walk_start && !maint_busy && walk_op != `DMSC_MAINT_SCRUB)
        error("background walk not a scrub");

      // SCRUB TIMER
      // A scrub already due when the interval goes to zero can still start two cycles later.
      if (scrub_interval == 32'd0) scrub_off_cycles++;
      else scrub_off_cycles = 0;
      if (walk_start && !maint_busy && scrub_off_cycles > 4)
        error("background scrub while the scrub timer is off");
      if (close_valid && int'(close_host) != command_host) error("waits closed for another host");
      if (walk_start) begin
        if (walk_cache) begin
          if (command_op != `DMSC_MAINT_FLUSH && command_op != `DMSC_MAINT_INVALIDATE) begin
            error("cache walk for a command without one");
          end
          if (!drains_clear()) error("cache walk before the directory drain");
          if (!maint_idle()) error("cache walk while directory actions are open");
          cache_walks++;
        end else begin
          if (fence != '0) begin
            if (!port_drained[command_host]) error("walk before the port drained");
            if (router_holds[command_host]) error("walk while the router holds a request");
            if (!drains_clear()) error("walk before trackers busy at the fence finished");
            if (!close_valid) error("walk before the host's waits are closed");
          end
          if (!maint_busy) begin
            background_open = 1'b1;
          end
          dir_walks++;
        end
        walks_open++;
        walking_phase = walk_cache;
        in_cache_walk = walk_cache;
        draw_walk(walk_cache);
      end
      // A walk ends when every walker reports done, from the second cycle after its start.
      if (walk_start) begin
        walk_age = 0;
      end else begin
        walk_age++;
      end
      if (walks_open > 0 && walk_age >= 1 && (&walk_done)) begin
        check_walk(walking_phase);
        walks_open--;
        if (background_open) background_scrubs++;
        background_open = 1'b0;
      end
      if (close_valid && !port_drained[command_host]) error("waits closed before the port drained");

      // END OF A COMMAND
      if (maint_done) begin
        if (command_op != `DMSC_MAINT_RELEASE) begin
          if (walks_open > 0) error("done before the walk ended");
          if (!drains_clear()) error("done before the last drain");
        end
        if (maint_error != error_expected) begin
          error($sformatf(
                "maint_error %0b, expected %0b, op %0d", maint_error, error_expected, command_op));
        end
        commands_done++;
      end
      if (release_failed && !maint_done) error("release without done");
    end
  end

  // STIMULUS
  initial begin
    done = 1'b0;
    random_seed();
    errors = 0;
    actions_seen = 0;
    scans_seen = 0;
    retries_seen = 0;
    cycle = 0;
    walks_open = 0;
    dir_walks = 0;
    cache_walks = 0;
    commands_done = 0;
    background_scrubs = 0;
    scrub_off_cycles = 0;
    rst = 1'b1;
    maint_start = 1'b0;
    maint_op = 3'd0;
    maint_host = 6'd0;
    maint_start_la = '0;
    maint_end_la = '0;
    scrub_interval = 32'd0;
    scrub_interval_write = 1'b0;
    write_error = 1'b0;
    port_drained = '1;
    router_holds = '0;
    for (int s = 0; s < SLICES; s++) begin
      for (int t = 0; t < TRACKERS; t++) begin
        busy_until[s][t] = 0;
        drain_wait[s][t] = 0;
      end
      for (int w = 0; w < WRITE_SLOTS; w++) begin
        write_until[s][w] = 0;
        drain_write_wait[s][w] = 0;
      end
    end
    repeat (5) @(posedge clk);
    #1 rst = 1'b0;

    for (int command = 0; command < COMMANDS; command++) begin
      automatic int pick = random_below(100);
      automatic
      logic [2:0]
      op = pick < 30 ? `DMSC_MAINT_FLUSH : pick < 55 ? `DMSC_MAINT_INVALIDATE :
          pick < 70 ? `DMSC_MAINT_SCRUB : pick < 90 ? `DMSC_MAINT_REMOVE : `DMSC_MAINT_RELEASE;
      automatic int host = random_below(HOSTS);
      automatic int count_before = commands_done;
      automatic logic [LA_W-1:0] range_first = LA_W'({random_word(), random_word()});
      automatic logic [LA_W-1:0] range_last = LA_W'({random_word(), random_word()});
      automatic int waited = 0;

      // A background scrub runs through some of the commands.
      if (command == COMMANDS / 2) begin
        @(negedge clk);
        scrub_interval = 32'd1;
        scrub_interval_write = 1'b1;
        @(negedge clk);
        scrub_interval_write = 1'b0;
      end

      while (maint_busy) @(negedge clk);
      start_command(op, host, range_first, range_last);
      if (!maint_busy && op != `DMSC_MAINT_RELEASE) error("not busy after a start");
      while (commands_done == count_before && waited < 200000) begin
        @(negedge clk);
        waited++;
        if (commands_done == count_before && !maint_busy && !maint_done)
          error("busy fell before done");
        if ((fence & ~(HOSTS'(1) << host)) != '0) error("fence on a host not being removed");
      end
      // A stuck engine ends the run here rather than at the run's time limit.
      if (waited >= 200000) begin
        error("command never finished");
        break;
      end
      if (op != `DMSC_MAINT_REMOVE && fence != '0) error("fence without a removal");
      repeat (random_below(20)) @(negedge clk);
    end
    scrub_interval = 32'd0;
    repeat (2000) @(negedge clk);

    if (dir_walks == 0 || cache_walks == 0 || actions_seen == 0 || retries_seen == 0) begin
      error($sformatf(
            "coverage: %0d directory walks, %0d cache walks, %0d actions, %0d retries",
            dir_walks,
            cache_walks,
            actions_seen,
            retries_seen
            ));
    end
    if (background_scrubs == 0) error("no background scrub ran");
    passed = (errors == 0);
    if (errors == 0) begin
      $display(
          "ok   maint SEED=%0d (%0d commands, %0d directory walks, %0d cache walks, %0d scans, %0d actions, %0d background scrubs)",
          SEED, commands_done, dir_walks, cache_walks, scans_seen, actions_seen, background_scrubs);
    end
    done = 1'b1;
  end

endmodule
