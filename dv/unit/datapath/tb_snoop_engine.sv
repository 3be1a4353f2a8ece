// Snoop engine test: random jobs and host readiness against per-host order queues.
module tb;

  parameter HOSTS = 4;
  parameter TRACKERS = 16;
  parameter SEED = 1;
  parameter CYCLES = 40000;

  `include "tb_random.svh"

  localparam TRACKER_W = $clog2(TRACKERS);
  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;

  bit clk;
  initial forever #5 clk = ~clk;

  logic                 rst;
  logic                 s_job_valid;
  logic [TRACKER_W-1:0] s_job_tracker;
  logic                 s_job_op;
  logic [         41:0] s_job_la;
  logic [    HOSTS-1:0] s_job_targets;
  logic                 s_job_broadcast;
  logic                 s_job_back_invalidate;
  logic [    HOSTS-1:0] m_snp_valid;
  logic [    HOSTS-1:0] m_snp_ready;
  logic                 m_snp_op;
  logic [          7:0] m_snp_tracker;
  logic [         41:0] m_snp_la;
  logic [     HOST_W:0] event_snoop_sent;
  logic [     HOST_W:0] event_broadcast_sent;
  logic [     HOST_W:0] event_back_invalidate_sent;

  dmsc_snoop_engine #(
      .HOSTS   (HOSTS),
      .TRACKERS(TRACKERS)
  ) dut (
      .clk                       (clk),
      .rst                       (rst),
      .s_job_valid               (s_job_valid),
      .s_job_tracker             (s_job_tracker),
      .s_job_op                  (s_job_op),
      .s_job_la                  (s_job_la),
      .s_job_targets             (s_job_targets),
      .s_job_broadcast           (s_job_broadcast),
      .s_job_back_invalidate     (s_job_back_invalidate),
      .m_snp_valid               (m_snp_valid),
      .m_snp_ready               (m_snp_ready),
      .m_snp_op                  (m_snp_op),
      .m_snp_tracker             (m_snp_tracker),
      .m_snp_la                  (m_snp_la),
      .event_snoop_sent          (event_snoop_sent),
      .event_broadcast_sent      (event_broadcast_sent),
      .event_back_invalidate_sent(event_back_invalidate_sent)
  );

  // MODEL
  typedef struct {
    int        job;
    int        tracker;
    bit        op;
    bit [41:0] la;
    bit        broadcast;
    bit        back_invalidate;
  } snoop_t;

  snoop_t             expected                   [   HOSTS] [$];
  int                 job_remaining              [int];
  bit                 tracker_busy               [TRACKERS];
  int                 next_job;
  int                 snoops_sent;
  int                 snoops_expected;
  int                 jobs_done;
  int                 sent_last_cycle;
  int                 broadcast_last_cycle;
  int                 back_invalidate_last_cycle;
  int                 job_percent;
  int                 ready_percent;
  logic   [HOSTS-1:0] held_offer;
  int                 broadcast_percent;

  function automatic logic [HOSTS-1:0] random_targets();
    logic [HOSTS-1:0] targets;
    targets = '0;
    if (random_chance(broadcast_percent)) begin
      targets = '1;
    end else if (random_chance(3)) begin
      targets = '0;
    end else begin
      for (int pointer = 0; pointer < 4; pointer++) begin
        if (pointer == 0 || random_chance(50)) targets[random_below(HOSTS)] = 1'b1;
      end
    end
    return targets;
  endfunction

  function automatic int free_tracker();
    int start;
    start = random_below(TRACKERS);
    for (int step = 0; step < TRACKERS; step++) begin
      if (!tracker_busy[(start+step)%TRACKERS]) return (start + step) % TRACKERS;
    end
    return -1;
  endfunction

  task automatic clear_model();
    for (int host = 0; host < HOSTS; host++) expected[host].delete();
    job_remaining.delete();
    held_offer = '0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) tracker_busy[tracker] = 1'b0;
  endtask

  // Inputs are driven after the falling edge and outputs checked a step later, so the
  // check sees the transfers of the coming rising edge.
  task automatic check_outputs();
    int sent;
    int broadcast;
    int back_invalidate;
    sent = 0;
    broadcast = 0;
    back_invalidate = 0;
    if (int'(event_snoop_sent) != sent_last_cycle) begin
      $fatal(1, "event_snoop_sent %0d, expected %0d", event_snoop_sent, sent_last_cycle);
    end
    if (int'(event_broadcast_sent) != broadcast_last_cycle) begin
      $fatal(1, "event_broadcast_sent %0d, expected %0d", event_broadcast_sent,
             broadcast_last_cycle);
    end
    if (int'(event_back_invalidate_sent) != back_invalidate_last_cycle) begin
      $fatal(1, "event_back_invalidate_sent %0d, expected %0d", event_back_invalidate_sent,
             back_invalidate_last_cycle);
    end
    for (int host = 0; host < HOSTS; host++) begin
      if (held_offer[host] && !m_snp_valid[host]) begin
        $fatal(1, "snoop offer to host %0d withdrawn", host);
      end
      if (m_snp_valid[host] && m_snp_ready[host]) begin
        snoop_t head;
        if (expected[host].size() == 0) $fatal(1, "unexpected snoop to host %0d", host);
        head = expected[host].pop_front();
        if (int'(m_snp_tracker) != head.tracker || m_snp_op != head.op || m_snp_la != head.la) begin
          $fatal(
              1, "host %0d got tracker %0d op %0d la %h, expected job %0d tracker %0d op %0d la %h",
              host, m_snp_tracker, m_snp_op, m_snp_la, head.job, head.tracker, head.op, head.la);
        end
        job_remaining[head.job]--;
        if (job_remaining[head.job] == 0) begin
          tracker_busy[head.tracker] = 1'b0;
          job_remaining.delete(head.job);
          jobs_done++;
        end
        sent++;
        broadcast += head.broadcast;
        back_invalidate += head.back_invalidate;
      end
    end
    held_offer = m_snp_valid & ~m_snp_ready;
    broadcast_last_cycle = broadcast;
    back_invalidate_last_cycle = back_invalidate;
    snoops_sent += sent;
    sent_last_cycle = sent;
  endtask

  task automatic drive_job(input logic [HOSTS-1:0] targets);
    int tracker;
    tracker = free_tracker();
    s_job_valid = 1'b0;
    if (tracker < 0) return;
    s_job_valid           = 1'b1;
    s_job_tracker         = TRACKER_W'(tracker);
    s_job_op              = random_word() % 2 == 1;
    s_job_la              = {random_word() [9:0], random_word()};
    s_job_targets         = targets;
    s_job_broadcast       = random_word() % 4 == 0;
    s_job_back_invalidate = random_word() % 4 == 0;
    tracker_busy[tracker] = 1'b1;
    if (targets == '0) begin
      // An empty job retires with no snoop, so its tracker is free again at once.
      tracker_busy[tracker] = 1'b0;
      return;
    end
    job_remaining[next_job] = $countones(targets);
    for (int host = 0; host < HOSTS; host++) begin
      if (targets[host]) begin
        expected[host].push_back('{next_job, tracker, s_job_op, s_job_la, s_job_broadcast,
                                 s_job_back_invalidate});
        snoops_expected++;
      end
    end
    next_job++;
  endtask

  task automatic drive_ready();
    for (int host = 0; host < HOSTS; host++) m_snp_ready[host] = random_chance(ready_percent);
  endtask

  initial begin
    random_seed();
    rst = 1'b1;
    s_job_valid = 1'b0;
    s_job_tracker = '0;
    s_job_op = 1'b0;
    s_job_la = '0;
    s_job_targets = '0;
    s_job_broadcast = 1'b0;
    s_job_back_invalidate = 1'b0;
    m_snp_ready = '0;
    next_job = 0;
    snoops_sent = 0;
    snoops_expected = 0;
    jobs_done = 0;
    sent_last_cycle = 0;
    broadcast_last_cycle = 0;
    back_invalidate_last_cycle = 0;
    job_percent = 50;
    ready_percent = 50;
    broadcast_percent = 10;
    clear_model();
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // RANDOM TRAFFIC
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (cycle % 1000 == 0) begin
        job_percent = 20 + random_below(80);
        ready_percent = (random_below(4) == 0) ? 100 : 5 + random_below(95);
        broadcast_percent = random_below(30);
      end

      if (cycle == CYCLES / 2) begin
        // Reset in traffic, then a job in the first cycle after it.
        rst = 1'b1;
        s_job_valid = random_chance(50);
        drive_ready();
        @(negedge clk);
        rst = 1'b0;
        clear_model();
        sent_last_cycle = 0;
        broadcast_last_cycle = 0;
        back_invalidate_last_cycle = 0;
        broadcast_last_cycle = 0;
        back_invalidate_last_cycle = 0;
        drive_job(random_targets());
        m_snp_ready = '1;
        #1;
        if (m_snp_valid != '0) $fatal(1, "snoop in the cycle after reset");
        continue;
      end

      if (random_chance(job_percent)) drive_job(random_targets());
      else s_job_valid = 1'b0;
      drive_ready();
      #1;
      check_outputs();
    end

    // DRAIN
    for (int cycle = 0; cycle < 40 * TRACKERS + 100; cycle++) begin
      @(negedge clk);
      s_job_valid = 1'b0;
      drive_ready();
      #1;
      check_outputs();
    end
    m_snp_ready = '1;
    repeat (TRACKERS + 4) begin
      @(negedge clk);
      #1;
      check_outputs();
    end
    for (int host = 0; host < HOSTS; host++) begin
      if (expected[host].size() != 0) begin
        $fatal(1, "host %0d still owed %0d snoops", host, expected[host].size());
      end
    end

    // BROADCAST IN ONE CYCLE
    // With every host ready, a job to all hosts goes out in one cycle.
    @(negedge clk);
    drive_job('1);
    #1;
    check_outputs();
    for (int cycle = 0; cycle < 4 && expected[0].size() != 0; cycle++) begin
      @(negedge clk);
      s_job_valid = 1'b0;
      #1;
      if (m_snp_valid != '0 && m_snp_valid != '1) begin
        $fatal(1, "broadcast split with all hosts ready: %b", m_snp_valid);
      end
      check_outputs();
    end
    if (expected[0].size() != 0) $fatal(1, "broadcast not sent");

    // BACK-TO-BACK JOBS
    // Jobs to disjoint hosts with all hosts ready retire one per cycle.
    if (HOSTS >= 2) begin
      int first_cycle;
      int last_cycle;
      first_cycle = -1;
      last_cycle  = -1;
      for (int cycle = 0; cycle < 3 * TRACKERS; cycle++) begin
        @(negedge clk);
        if (cycle < TRACKERS) drive_job(HOSTS'(1) << (cycle % HOSTS));
        else s_job_valid = 1'b0;
        #1;
        if (m_snp_valid != '0) begin
          if (first_cycle < 0) first_cycle = cycle;
          last_cycle = cycle;
        end
        check_outputs();
      end
      if (last_cycle - first_cycle != TRACKERS - 1) begin
        $fatal(1, "%0d jobs took %0d cycles", TRACKERS, last_cycle - first_cycle + 1);
      end
    end

    repeat (4) begin
      @(negedge clk);
      s_job_valid = 1'b0;
      #1;
      check_outputs();
    end
    if (snoops_sent == 0 || jobs_done < CYCLES / 10) begin
      $fatal(1, "too little traffic: %0d snoops, %0d jobs", snoops_sent, jobs_done);
    end
    $display("PASS snoop_engine HOSTS=%0d TRACKERS=%0d SEED=%0d (%0d jobs, %0d snoops)", HOSTS,
             TRACKERS, SEED, jobs_done, snoops_sent);
    $finish;
  end

endmodule
