// Request router against per-host, per-slice offers, the slice queues and the prefetch
// registers, with fairness, work conservation, host enables and the prefetch drops.
// Integer indices below use only their low bits.
`include "dmsc_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */
module tb_request_router #(
    parameter HOSTS = 5,
    parameter SLICES = 3,
    parameter CLASSES = 4,
    parameter SEED = 1,
    parameter CYCLES = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  typedef struct packed {
    logic [2:0]  op;
    logic [7:0]  rid;
    logic [41:0] la;
    logic [3:0]  request_class;
  } request_t;

  logic               rst;
  logic [  HOSTS-1:0] host_enable;
  logic [  HOSTS-1:0] prefetch_enable;
  logic [CLASSES-1:0] class_throttle;
  localparam OFFERS = HOSTS * SLICES;
  localparam AGE = `DMSC_PF_AGE;

  logic [   OFFERS-1:0] s_req_valid;
  wire  [   OFFERS-1:0] s_req_ready;
  logic [ OFFERS*3-1:0] s_req_op;
  logic [ OFFERS*8-1:0] s_req_rid;
  logic [OFFERS*42-1:0] s_req_la;
  logic [ OFFERS*4-1:0] s_req_class;
  wire  [    HOSTS-1:0] host_held;
  wire  [   SLICES-1:0] m_req_valid;
  logic [   SLICES-1:0] m_req_ready;
  wire  [ SLICES*6-1:0] m_req_host;
  wire  [ SLICES*3-1:0] m_req_op;
  wire  [   SLICES-1:0] m_req_prefetch;
  wire  [ SLICES*8-1:0] m_req_rid;
  wire  [SLICES*42-1:0] m_req_la;
  wire  [ SLICES*4-1:0] m_req_class;
  logic [   OFFERS-1:0] s_pf_valid;
  wire  [   OFFERS-1:0] s_pf_ready;
  logic [ HOSTS*42-1:0] s_pf_la;
  logic [  HOSTS*4-1:0] s_pf_class;
  wire  [   SLICES-1:0] pf_drop;

  dmsc_request_router #(
      .HOSTS  (HOSTS),
      .SLICES (SLICES),
      .CLASSES(CLASSES)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .host_enable    (host_enable),
      .prefetch_enable(prefetch_enable),
      .class_throttle (class_throttle),
      .s_pf_valid     (s_pf_valid),
      .s_pf_ready     (s_pf_ready),
      .s_pf_la        (s_pf_la),
      .s_pf_class     (s_pf_class),
      .pf_drop        (pf_drop),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_op       (s_req_op),
      .s_req_rid      (s_req_rid),
      .s_req_la       (s_req_la),
      .s_req_class    (s_req_class),
      .host_held      (host_held),
      .m_req_valid    (m_req_valid),
      .m_req_ready    (m_req_ready),
      .m_req_host     (m_req_host),
      .m_req_op       (m_req_op),
      .m_req_prefetch (m_req_prefetch),
      .m_req_rid      (m_req_rid),
      .m_req_la       (m_req_la),
      .m_req_class    (m_req_class)
  );

  `include "tb_slice_reference.svh"

  function automatic int reference_slice(logic [41:0] address);
    return slice_by_definition(address, SLICES);
  endfunction

  // MODEL
  request_t queue[HOSTS][SLICES][$];  // each host's requests for each slice, oldest first
  request_t routed[HOSTS][SLICES][$];  // taken by the router, not yet by the slice
  int slice_queue[SLICES][$];  // hosts of the requests queued at each slice, oldest first
  int waited[HOSTS][SLICES];  // grants to other hosts while this offer waited at its slice
  int ready_percent;
  int enable_percent;
  int arrive_percent;
  int delivered;
  int taken_count;
  int max_wait;
  bit enable_all;
  localparam QUEUE_DEPTH = 2;

  // Prefetch heads of the ports, which may vanish at any cycle, and the router's registers
  typedef struct {
    bit valid;
    int host;
    logic [41:0] la;
    logic [3:0] prefetch_class;
    int age;  // cycles in the register before this one
  } prefetch_t;
  prefetch_t pf_head[HOSTS];
  prefetch_t pf_register[SLICES];
  int pf_waited[HOSTS][SLICES];
  int pf_arrive_percent;
  int pf_offer_percent;
  int pf_toggle_percent;
  int throttle_percent;
  int pf_loaded;
  int pf_delivered;
  int pf_behind_demand;  // cycles a prefetch waited while the slice took demand
  int pf_dropped_stop;
  int pf_dropped_aged;

  function automatic request_t random_request(int target_slice);
    request_t request;
    logic [9:0] high;
    high = 10'(random_word());
    request.op = 3'(random_below(6));
    request.rid = 8'(random_word());
    request.la = {high, random_word()};
    request.request_class = 4'(random_word());
    // Steer some requests to one slice so that hosts meet there.
    if (target_slice >= 0) begin
      while (reference_slice(
          request.la
      ) != target_slice) begin
        high = 10'(random_word());
        request.la = {high, random_word()};
      end
    end
    return request;
  endfunction

  task automatic drive_heads();
    for (int h = 0; h < HOSTS; h++) begin
      for (int s = 0; s < SLICES; s++) begin
        int offer;
        offer = h * SLICES + s;
        s_req_valid[offer] = (queue[h][s].size() != 0);
        if (queue[h][s].size() != 0) begin
          s_req_op[offer*3+:3] = queue[h][s][0].op;
          s_req_rid[offer*8+:8] = queue[h][s][0].rid;
          s_req_la[offer*42+:42] = queue[h][s][0].la;
          s_req_class[offer*4+:4] = queue[h][s][0].request_class;
        end
      end
    end
  endtask

  function automatic int queued(int h);
    queued = 0;
    for (int s = 0; s < SLICES; s++) queued += queue[h][s].size();
  endfunction

  task automatic clear_model();
    for (int h = 0; h < HOSTS; h++) begin
      for (int s = 0; s < SLICES; s++) begin
        queue[h][s].delete();
        waited[h][s] = 0;
        routed[h][s].delete();
      end
    end
    for (int s = 0; s < SLICES; s++) slice_queue[s].delete();
    for (int h = 0; h < HOSTS; h++) begin
      pf_head[h].valid = 1'b0;
      for (int s = 0; s < SLICES; s++) pf_waited[h][s] = 0;
    end
    for (int s = 0; s < SLICES; s++) pf_register[s].valid = 1'b0;
  endtask

  task automatic drive_prefetch_offers(bit draining);
    s_pf_valid = '0;
    for (int h = 0; h < HOSTS; h++) begin
      if (!pf_head[h].valid && !draining && random_chance(pf_arrive_percent)) begin
        request_t request;
        request = random_request(random_chance(50) ? 0 : -1);
        pf_head[h].valid = 1'b1;
        pf_head[h].host = h;
        pf_head[h].la = request.la;
        pf_head[h].prefetch_class = 4'(random_below(CLASSES));
      end
      if (pf_head[h].valid && (draining || random_chance(pf_offer_percent))) begin
        s_pf_valid[h*SLICES+reference_slice(pf_head[h].la)] = 1'b1;
        s_pf_la[h*42+:42] = pf_head[h].la;
        s_pf_class[h*4+:4] = pf_head[h].prefetch_class;
      end else if (pf_head[h].valid && random_chance(10)) begin
        pf_head[h].valid = 1'b0;
      end
    end
  endtask

  // The prefetch lane of each slice, checked after the cycle's inputs are driven. The slice
  // takes demand first, and a register entry of a disabled host or throttled class is neither
  // offered nor kept.
  task automatic check_prefetch_lane();
    for (int s = 0; s < SLICES; s++) begin
      bit demand;
      bit stop;
      bit offer;
      bit take;
      bit aged;
      bit empty_next;
      int requesting;
      int taken;
      prefetch_t entry;
      entry = pf_register[s];
      demand = (slice_queue[s].size() != 0);
      stop = entry.valid && (!host_enable[entry.host] || !prefetch_enable[entry.host] ||
                             class_throttle[entry.prefetch_class%CLASSES]);
      offer = entry.valid && !stop;
      take = offer && !demand && m_req_ready[s];
      aged = offer && !take && entry.age == AGE - 1;
      empty_next = !entry.valid || take || stop || aged;
      if (m_req_valid[s] != (demand || offer)) begin
        $fatal(1, "tb_request_router: slice %0d valid %0b, demand %0b prefetch %0b", s,
               m_req_valid[s], demand, offer);
      end
      if (offer && !demand) begin
        if (int'(m_req_host[s*6+:6]) != entry.host || m_req_op[s*3+:3] != `DMSC_REQ_PREFETCH ||
            m_req_rid[s*8+:8] != 8'd0 || m_req_la[s*42+:42] != entry.la ||
            m_req_class[s*4+:4] != entry.prefetch_class) begin
          $fatal(
              1,
              "tb_request_router: slice %0d prefetch of host %0d la %h class %0d, got %0d %0d %h %0d",
              s, entry.host, entry.la, entry.prefetch_class, int'(m_req_host[s*6+:6]),
              m_req_op[s*3+:3], m_req_la[s*42+:42], m_req_class[s*4+:4]);
        end
      end
      if (m_req_valid[s] &&
          m_req_prefetch[s] != (m_req_op[s*3+:3] == `DMSC_REQ_PREFETCH)) begin
        $fatal(1, "tb_request_router: slice %0d prefetch flag %0b with op %0d", s,
               m_req_prefetch[s], m_req_op[s*3+:3]);
      end
      if (demand && m_req_op[s*3+:3] == `DMSC_REQ_PREFETCH) begin
        $fatal(1, "tb_request_router: slice %0d offers a prefetch over demand", s);
      end
      if (pf_drop[s] != (stop || aged)) begin
        $fatal(1, "tb_request_router: slice %0d pf_drop %0b, expected %0b (age %0d at %0t)", s,
               pf_drop[s], stop || aged, entry.age, $time);
      end

      requesting = 0;
      taken = 0;
      for (int h = 0; h < HOSTS; h++) begin
        if (s_pf_valid[h*SLICES+s]) requesting++;
        if (s_pf_ready[h*SLICES+s]) begin
          if (!s_pf_valid[h*SLICES+s]) begin
            $fatal(1, "tb_request_router: prefetch of host %0d taken at slice %0d unoffered", h, s);
          end
          taken++;
        end
      end
      if (taken > 1) $fatal(1, "tb_request_router: slice %0d took two prefetches", s);
      if (taken != 0 && !empty_next) begin
        $fatal(1, "tb_request_router: slice %0d loaded a prefetch over a kept entry", s);
      end
      if (taken == 0 && requesting != 0 && empty_next) begin
        $fatal(1, "tb_request_router: slice %0d left its prefetch register empty", s);
      end

      // round robin over the hosts that offer
      for (int h = 0; h < HOSTS; h++) begin
        if (s_pf_valid[h*SLICES+s] && !s_pf_ready[h*SLICES+s] && taken != 0) begin
          pf_waited[h][s]++;
          if (pf_waited[h][s] > HOSTS - 1) begin
            $fatal(1, "tb_request_router: prefetch of host %0d passed over %0d times at slice %0d",
                   h, pf_waited[h][s], s);
          end
        end else if (!s_pf_valid[h*SLICES+s] || s_pf_ready[h*SLICES+s]) begin
          pf_waited[h][s] = 0;
        end
      end

      // register update at the edge
      if (offer && demand) pf_behind_demand++;
      if (take) pf_delivered++;
      if (stop) pf_dropped_stop++;
      if (aged) pf_dropped_aged++;
      if (taken != 0) begin
        for (int h = 0; h < HOSTS; h++) begin
          if (s_pf_ready[h*SLICES+s]) begin
            pf_register[s] = pf_head[h];
            pf_register[s].age = 0;
            pf_head[h].valid = 1'b0;
            pf_loaded++;
          end
        end
      end else if (empty_next) begin
        pf_register[s].valid = 1'b0;
      end else begin
        pf_register[s].age++;
      end
    end
  endtask

  task automatic step(bit draining);
    int requesting [SLICES];
    int slice_taken[SLICES];
    @(negedge clk);

    // SLICE SIDE CHECK
    for (int s = 0; s < SLICES; s++) begin
      if (m_req_valid[s] && slice_queue[s].size() != 0) begin
        int h;
        request_t got;
        h = int'(m_req_host[s*6+:6]);
        got.op = m_req_op[s*3+:3];
        got.rid = m_req_rid[s*8+:8];
        got.la = m_req_la[s*42+:42];
        got.request_class = m_req_class[s*4+:4];
        if (h >= HOSTS || routed[h][s].size() == 0) begin
          $fatal(1, "tb_request_router: slice %0d offers a request of host %0d it never took", s,
                 h);
        end
        if (got != routed[h][s][0]) begin
          $fatal(1, "tb_request_router: slice %0d host %0d got %h, expected %h", s, h, got,
                 routed[h][s][0]);
        end
        if (reference_slice(got.la) != s) begin
          $fatal(1, "tb_request_router: la %h at slice %0d", got.la, s);
        end
      end
    end

    // SLICE QUEUES
    // A request taken into an empty queue is offered in the next cycle, and queued requests
    // leave in the order the router took them.
    for (int s = 0; s < SLICES; s++) begin
      if (!m_req_valid[s] && slice_queue[s].size() != 0) begin
        $fatal(1, "tb_request_router: slice %0d not valid with %0d queued", s,
               slice_queue[s].size());
      end
      if (m_req_valid[s] && slice_queue[s].size() != 0 &&
          int'(m_req_host[s*6+:6]) != slice_queue[s][0]) begin
        $fatal(1, "tb_request_router: slice %0d offers host %0d, expected host %0d", s,
               int'(m_req_host[s*6+:6]), slice_queue[s][0]);
      end
    end

    // A removal waits on the hosts that still have a request in a slice queue.
    for (int h = 0; h < HOSTS; h++) begin
      bit held;
      held = 1'b0;
      for (int s = 0; s < SLICES; s++) if (routed[h][s].size() != 0) held = 1'b1;
      if (host_held[h] != held) begin
        $fatal(1, "tb_request_router: host %0d held %0b, expected %0b", h, host_held[h], held);
      end
    end

    // STIMULUS
    if (draining) begin
      host_enable = '1;
      prefetch_enable = '1;
      class_throttle = '0;
      m_req_ready = '1;
    end else begin
      if (pf_toggle_percent == 0) prefetch_enable = '1;
      for (int h = 0; h < HOSTS; h++) begin
        if (random_chance(pf_toggle_percent)) prefetch_enable[h] = !prefetch_enable[h];
      end
      for (int c = 0; c < CLASSES; c++) begin
        class_throttle[c] = random_chance(throttle_percent);
      end
      // Inputs change only here, before the handshakes are sampled.
      if (enable_all) host_enable = '1;
      enable_all = 1'b0;
      for (int s = 0; s < SLICES; s++) m_req_ready[s] = random_chance(ready_percent);
      if (random_chance(enable_percent)) begin
        int toggled;
        toggled = random_below(HOSTS);
        for (int h = 0; h < HOSTS; h++) begin
          if (h == toggled) host_enable[h] = !host_enable[h];
        end
      end
      for (int h = 0; h < HOSTS; h++) begin
        if (queued(h) < 4 && random_chance(arrive_percent)) begin
          request_t request;
          request = random_request(random_chance(50) ? 0 : -1);
          queue[h][reference_slice(request.la)].push_back(request);
        end
      end
    end
    drive_heads();
    drive_prefetch_offers(draining);
    #1;
    check_prefetch_lane();

    // HOST SIDE CHECK
    for (int s = 0; s < SLICES; s++) begin
      requesting[s]  = 0;
      slice_taken[s] = 0;
    end
    for (int h = 0; h < HOSTS; h++) begin
      for (int s = 0; s < SLICES; s++) begin
        int offer;
        offer = h * SLICES + s;
        if (s_req_valid[offer] && host_enable[h]) requesting[s]++;
        if (s_req_ready[offer]) begin
          if (!s_req_valid[offer] || !host_enable[h]) begin
            $fatal(1, "tb_request_router: host %0d taken at slice %0d without an enabled offer", h,
                   s);
          end
          slice_taken[s]++;
        end
      end
    end
    for (int s = 0; s < SLICES; s++) begin
      bit open;
      open = (slice_queue[s].size() < QUEUE_DEPTH);
      if (slice_taken[s] > 1) $fatal(1, "tb_request_router: slice %0d took two offers", s);
      if (requesting[s] != 0 && open && slice_taken[s] == 0) begin
        $fatal(1, "tb_request_router: slice %0d idle with a request waiting", s);
      end
      if (slice_taken[s] != 0 && !open) begin
        $fatal(1, "tb_request_router: slice %0d took an offer with its queue full", s);
      end
    end

    // FAIRNESS
    for (int h = 0; h < HOSTS; h++) begin
      for (int s = 0; s < SLICES; s++) begin
        int offer;
        offer = h * SLICES + s;
        if (s_req_valid[offer] && host_enable[h]) begin
          if (s_req_ready[offer]) begin
            waited[h][s] = 0;
          end else if (slice_taken[s] != 0) begin
            waited[h][s]++;
            if (waited[h][s] > max_wait) max_wait = waited[h][s];
            if (waited[h][s] > HOSTS - 1) begin
              $fatal(1, "tb_request_router: host %0d passed over %0d times at slice %0d", h,
                     waited[h][s], s);
            end
          end
        end else begin
          waited[h][s] = 0;
        end
      end
    end

    // MODEL UPDATE
    for (int s = 0; s < SLICES; s++) begin
      if (m_req_valid[s] && m_req_ready[s] && slice_queue[s].size() != 0) begin
        void'(routed[int'(m_req_host[s*6+:6])][s].pop_front());
        void'(slice_queue[s].pop_front());
        delivered++;
      end
    end
    for (int h = 0; h < HOSTS; h++) begin
      for (int s = 0; s < SLICES; s++) begin
        if (s_req_ready[h*SLICES+s]) begin
          slice_queue[s].push_back(h);
          routed[h][s].push_back(queue[h][s].pop_front());
          taken_count++;
        end
      end
    end
  endtask

  initial begin
    done = 1'b0;
    random_seed();
    rst = 1'b1;
    host_enable = '1;
    prefetch_enable = '1;
    class_throttle = '0;
    s_pf_valid = '0;
    s_pf_la = '0;
    s_pf_class = '0;
    pf_arrive_percent = 50;
    pf_offer_percent = 90;
    pf_toggle_percent = 0;
    throttle_percent = 0;
    pf_loaded = 0;
    pf_delivered = 0;
    pf_behind_demand = 0;
    pf_dropped_stop = 0;
    pf_dropped_aged = 0;
    s_req_valid = '0;
    s_req_op = '0;
    s_req_rid = '0;
    s_req_la = '0;
    s_req_class = '0;
    m_req_ready = '0;
    ready_percent = 100;
    enable_percent = 0;
    arrive_percent = 100;
    delivered = 0;
    taken_count = 0;
    max_wait = 0;
    enable_all = 1'b0;
    clear_model();
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // The last 200 cycles drain, with every host enabled and every slice ready.
    for (int cycle = 0; cycle < CYCLES + 200; cycle++) begin
      // TRAFFIC PHASES
      if (cycle % 500 == 0 && cycle < CYCLES) begin
        pf_arrive_percent = random_below(101);
        pf_offer_percent  = 50 + random_below(51);
        pf_toggle_percent = random_chance(30) ? random_below(3) : 0;
        throttle_percent  = random_chance(30) ? random_below(10) : 0;
        case (random_below(
            5
        ))
          0: begin
            ready_percent = 100;
            enable_percent = 0;
            arrive_percent = 100;
            enable_all = 1'b1;
          end
          1: begin
            ready_percent  = 30;
            enable_percent = 0;
            arrive_percent = 100;
          end
          2: begin
            ready_percent  = 80;
            enable_percent = 5;
            arrive_percent = 60;
          end
          default: begin
            ready_percent  = 10 + random_below(91);
            enable_percent = random_below(3);
            arrive_percent = 10 + random_below(91);
          end
        endcase
      end

      // RESET IN TRAFFIC
      if (cycle % 7000 == 6999 && cycle < CYCLES) begin
        @(negedge clk);
        rst = 1'b1;
        clear_model();
        drive_heads();
        drive_prefetch_offers(1'b1);
        @(negedge clk);
        rst = 1'b0;
        if (m_req_valid != '0) $fatal(1, "tb_request_router: output valid after reset");
      end

      step(cycle >= CYCLES);
    end

    for (int h = 0; h < HOSTS; h++) begin
      if (queued(h) != 0) $fatal(1, "tb_request_router: host %0d not drained", h);
      for (int s = 0; s < SLICES; s++) begin
        if (routed[h][s].size() != 0) $fatal(1, "tb_request_router: request lost at slice %0d", s);
      end
    end
    if (delivered < CYCLES / 4) $fatal(1, "tb_request_router: only %0d delivered", delivered);
    if (HOSTS > 1 && max_wait == 0) $fatal(1, "tb_request_router: hosts never met at a slice");
    for (int s = 0; s < SLICES; s++) begin
      if (pf_register[s].valid) $fatal(1, "tb_request_router: prefetch left at slice %0d", s);
    end
    if (pf_delivered == 0 || pf_behind_demand == 0 || pf_dropped_stop == 0 || pf_dropped_aged == 0)
    begin
      $fatal(
          1,
          "tb_request_router: prefetch cases not reached (%0d delivered, %0d behind demand, %0d dropped, %0d aged)",
          pf_delivered, pf_behind_demand, pf_dropped_stop, pf_dropped_aged);
    end
    $display(
        "PASS request router %0d hosts %0d slices (%0d delivered, longest wait %0d; prefetches %0d loaded, %0d delivered, %0d cycles behind demand, %0d dropped for host or class, %0d aged)",
        HOSTS, SLICES, delivered, max_wait, pf_loaded, pf_delivered, pf_behind_demand,
        pf_dropped_stop, pf_dropped_aged);
    done = 1'b1;
  end

endmodule
