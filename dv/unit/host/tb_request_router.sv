// Request router against per-host queues, with fairness, work conservation and host enables.
module tb_request_router #(
    parameter HOSTS  = 5,
    parameter SLICES = 3,
    parameter SEED   = 1,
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
  } request_t;

  logic                 rst;
  logic [    HOSTS-1:0] host_enable;
  logic [    HOSTS-1:0] s_req_valid;
  wire  [    HOSTS-1:0] s_req_ready;
  wire  [  HOSTS*4-1:0] s_req_slice;
  logic [  HOSTS*3-1:0] s_req_op;
  logic [  HOSTS*8-1:0] s_req_rid;
  logic [ HOSTS*42-1:0] s_req_la;
  wire  [   SLICES-1:0] m_req_valid;
  logic [   SLICES-1:0] m_req_ready;
  wire  [ SLICES*6-1:0] m_req_host;
  wire  [ SLICES*3-1:0] m_req_op;
  wire  [ SLICES*8-1:0] m_req_rid;
  wire  [SLICES*42-1:0] m_req_la;

  // HASH IN FRONT OF THE ROUTER, AS IN THE HOST PORT
  genvar host;
  generate
    for (host = 0; host < HOSTS; host = host + 1) begin : g_hash
      dmsc_slice_hash #(
          .SLICES(SLICES)
      ) u_hash (
          .la   (s_req_la[host*42+:42]),
          .slice(s_req_slice[host*4+:4])
      );
    end
  endgenerate

  dmsc_request_router #(
      .HOSTS (HOSTS),
      .SLICES(SLICES)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .host_enable(host_enable),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_slice(s_req_slice),
      .s_req_op   (s_req_op),
      .s_req_rid  (s_req_rid),
      .s_req_la   (s_req_la),
      .m_req_valid(m_req_valid),
      .m_req_ready(m_req_ready),
      .m_req_host (m_req_host),
      .m_req_op   (m_req_op),
      .m_req_rid  (m_req_rid),
      .m_req_la   (m_req_la)
  );

  `include "tb_slice_reference.svh"

  function automatic int reference_slice(logic [41:0] address);
    return slice_by_definition(address, SLICES);
  endfunction

  // MODEL
  request_t queue[HOSTS][$];  // host queue, head first
  request_t routed[HOSTS][SLICES][$];  // taken by the router, not yet by the slice
  int waited[HOSTS];  // grants to other hosts while this head waited at its slice
  int ready_percent;
  int enable_percent;
  int arrive_percent;
  int delivered;
  int taken_count;
  int max_wait;
  bit enable_all;
  bit taken_valid[SLICES];  // the slice took a head last cycle, which it must offer now
  int taken_host[SLICES];
  request_t taken_request[SLICES];

  function automatic request_t random_request(int target_slice);
    request_t request;
    logic [9:0] high;
    high = 10'(random_word());
    request.op = 3'(random_below(6));
    request.rid = 8'(random_word());
    request.la = {high, random_word()};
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
      s_req_valid[h] = (queue[h].size() != 0);
      if (queue[h].size() != 0) begin
        s_req_op[h*3+:3]   = queue[h][0].op;
        s_req_rid[h*8+:8]  = queue[h][0].rid;
        s_req_la[h*42+:42] = queue[h][0].la;
      end
    end
  endtask

  task automatic clear_model();
    for (int h = 0; h < HOSTS; h++) begin
      queue[h].delete();
      waited[h] = 0;
      for (int s = 0; s < SLICES; s++) routed[h][s].delete();
    end
    for (int s = 0; s < SLICES; s++) taken_valid[s] = 1'b0;
  endtask

  task automatic step(bit draining);
    int requesting [SLICES];
    int slice_taken[SLICES];
    @(negedge clk);

    // SLICE SIDE CHECK
    for (int s = 0; s < SLICES; s++) begin
      if (m_req_valid[s]) begin
        int h;
        request_t got;
        h = int'(m_req_host[s*6+:6]);
        got.op = m_req_op[s*3+:3];
        got.rid = m_req_rid[s*8+:8];
        got.la = m_req_la[s*42+:42];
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

    // ONE CYCLE THROUGH THE ROUTER
    for (int s = 0; s < SLICES; s++) begin
      if (taken_valid[s] && (!m_req_valid[s] || int'(m_req_host[s*6+:6]) != taken_host[s] ||
                             m_req_la[s*42+:42] != taken_request[s].la)) begin
        $fatal(1, "tb_request_router: slice %0d does not offer last cycle's request", s);
      end
      taken_valid[s] = 1'b0;
    end

    // STIMULUS
    if (draining) begin
      host_enable = '1;
      m_req_ready = '1;
    end else begin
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
        if (queue[h].size() < 4 && random_chance(arrive_percent)) begin
          queue[h].push_back(random_request(random_chance(50) ? 0 : -1));
        end
      end
    end
    drive_heads();
    #1;

    // HOST SIDE CHECK
    for (int s = 0; s < SLICES; s++) begin
      requesting[s]  = 0;
      slice_taken[s] = 0;
    end
    for (int h = 0; h < HOSTS; h++) begin
      if (s_req_valid[h] && host_enable[h]) requesting[reference_slice(queue[h][0].la)]++;
      if (s_req_ready[h]) begin
        if (!s_req_valid[h] || !host_enable[h]) begin
          $fatal(1, "tb_request_router: host %0d taken without an enabled request", h);
        end
        slice_taken[reference_slice(queue[h][0].la)]++;
      end
    end
    for (int s = 0; s < SLICES; s++) begin
      if (slice_taken[s] > 1) $fatal(1, "tb_request_router: slice %0d took two heads", s);
      if (requesting[s] != 0 && (!m_req_valid[s] || m_req_ready[s]) && slice_taken[s] == 0) begin
        $fatal(1, "tb_request_router: slice %0d idle with a request waiting", s);
      end
    end

    // FAIRNESS
    for (int h = 0; h < HOSTS; h++) begin
      if (s_req_valid[h] && host_enable[h]) begin
        if (s_req_ready[h]) begin
          waited[h] = 0;
        end else if (slice_taken[reference_slice(queue[h][0].la)] != 0) begin
          waited[h]++;
          if (waited[h] > max_wait) max_wait = waited[h];
          if (waited[h] > HOSTS - 1) begin
            $fatal(1, "tb_request_router: host %0d passed over %0d times", h, waited[h]);
          end
        end
      end else begin
        waited[h] = 0;
      end
    end

    // MODEL UPDATE
    for (int s = 0; s < SLICES; s++) begin
      if (m_req_valid[s] && m_req_ready[s]) begin
        void'(routed[int'(m_req_host[s*6+:6])][s].pop_front());
        delivered++;
      end
    end
    for (int h = 0; h < HOSTS; h++) begin
      if (s_req_ready[h]) begin
        taken_valid[reference_slice(queue[h][0].la)] = 1'b1;
        taken_host[reference_slice(queue[h][0].la)] = h;
        taken_request[reference_slice(queue[h][0].la)] = queue[h][0];
        routed[h][reference_slice(queue[h][0].la)].push_back(queue[h].pop_front());
        taken_count++;
      end
    end
  endtask

  initial begin
    random_seed();
    rst = 1'b1;
    host_enable = '1;
    s_req_valid = '0;
    s_req_op = '0;
    s_req_rid = '0;
    s_req_la = '0;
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
        @(negedge clk);
        rst = 1'b0;
        if (m_req_valid != '0) $fatal(1, "tb_request_router: output valid after reset");
      end

      step(cycle >= CYCLES);
    end

    for (int h = 0; h < HOSTS; h++) begin
      if (queue[h].size() != 0) $fatal(1, "tb_request_router: host %0d not drained", h);
      for (int s = 0; s < SLICES; s++) begin
        if (routed[h][s].size() != 0) $fatal(1, "tb_request_router: request lost at slice %0d", s);
      end
    end
    if (delivered < CYCLES / 4) $fatal(1, "tb_request_router: only %0d delivered", delivered);
    if (HOSTS > 1 && max_wait == 0) $fatal(1, "tb_request_router: hosts never met at a slice");
    $display("PASS request router %0d hosts %0d slices (%0d delivered, longest wait %0d)", HOSTS,
             SLICES, delivered, max_wait);
    done = 1'b1;
  end

endmodule
