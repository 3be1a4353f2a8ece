// Memory crossbar test, routing by an independent port hash and by slice index.
`include "dmsc_defs.vh"

module tb_mem_xbar #(
    parameter SLICES = 8,
    parameter MEM_PORTS = 8,
    parameter SEED = 1,
    parameter CYCLES = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  localparam S = SLICES;
  localparam M = MEM_PORTS;
  localparam LA_W = `DMSC_LA_W;

  // DUT
  logic              rst;
  logic [     S-1:0] s_slice_rd_valid;
  logic [     S-1:0] s_slice_rd_ready;
  logic [S*LA_W-1:0] s_slice_rd_la;
  logic [   S*8-1:0] s_slice_rd_tag;
  logic [     S-1:0] s_slice_rd_prefetch;
  logic [     M-1:0] m_port_rd_valid;
  logic [     M-1:0] m_port_rd_ready;
  logic [   M*4-1:0] m_port_rd_slice;
  logic [   M*8-1:0] m_port_rd_tag;
  logic [M*LA_W-1:0] m_port_rd_la;
  logic [     M-1:0] m_port_rd_prefetch;
  logic [     M-1:0] s_port_ret_valid;
  logic [     M-1:0] s_port_ret_ready;
  logic [   M*4-1:0] s_port_ret_slice;
  logic [   M*8-1:0] s_port_ret_tag;
  logic [ M*512-1:0] s_port_ret_data;
  logic [   M*8-1:0] s_port_ret_poison;
  logic [     M-1:0] s_port_ret_error;
  logic [     S-1:0] m_slice_ret_valid;
  logic [     S-1:0] m_slice_ret_ready;
  logic [   S*8-1:0] m_slice_ret_tag;
  logic [ S*512-1:0] m_slice_ret_data;
  logic [   S*8-1:0] m_slice_ret_poison;
  logic [     S-1:0] m_slice_ret_error;

  logic [     S-1:0] s_slice_wr_valid;
  logic [     S-1:0] s_slice_wr_ready;
  logic [S*LA_W-1:0] s_slice_wr_la;
  logic [   S*8-1:0] s_slice_wr_tag;
  logic [ S*512-1:0] s_slice_wr_data;
  logic [  S*64-1:0] s_slice_wr_strb;
  logic [   S*8-1:0] s_slice_wr_poison;
  logic [     M-1:0] m_port_wr_valid;
  logic [     M-1:0] m_port_wr_ready;
  logic [   M*4-1:0] m_port_wr_slice;
  logic [   M*8-1:0] m_port_wr_tag;
  logic [M*LA_W-1:0] m_port_wr_la;
  logic [ M*512-1:0] m_port_wr_data;
  logic [  M*64-1:0] m_port_wr_strb;
  logic [   M*8-1:0] m_port_wr_poison;
  logic [     M-1:0] s_port_resp_valid;
  logic [     M-1:0] s_port_resp_ready;
  logic [   M*4-1:0] s_port_resp_slice;
  logic [   M*8-1:0] s_port_resp_tag;
  logic [     M-1:0] s_port_resp_error;
  logic [     S-1:0] m_slice_resp_valid;
  logic [   S*8-1:0] m_slice_resp_tag;
  logic [     S-1:0] m_slice_resp_error;

  dmsc_mem_xbar_read #(
      .SLICES   (S),
      .MEM_PORTS(M)
  ) u_read (
      .clk                (clk),
      .rst                (rst),
      .s_slice_rd_valid   (s_slice_rd_valid),
      .s_slice_rd_ready   (s_slice_rd_ready),
      .s_slice_rd_la      (s_slice_rd_la),
      .s_slice_rd_tag     (s_slice_rd_tag),
      .s_slice_rd_prefetch(s_slice_rd_prefetch),
      .m_port_rd_valid    (m_port_rd_valid),
      .m_port_rd_ready    (m_port_rd_ready),
      .m_port_rd_slice    (m_port_rd_slice),
      .m_port_rd_tag      (m_port_rd_tag),
      .m_port_rd_la       (m_port_rd_la),
      .m_port_rd_prefetch (m_port_rd_prefetch),
      .s_port_ret_valid   (s_port_ret_valid),
      .s_port_ret_ready   (s_port_ret_ready),
      .s_port_ret_slice   (s_port_ret_slice),
      .s_port_ret_tag     (s_port_ret_tag),
      .s_port_ret_data    (s_port_ret_data),
      .s_port_ret_poison  (s_port_ret_poison),
      .s_port_ret_error   (s_port_ret_error),
      .m_slice_ret_valid  (m_slice_ret_valid),
      .m_slice_ret_ready  (m_slice_ret_ready),
      .m_slice_ret_tag    (m_slice_ret_tag),
      .m_slice_ret_data   (m_slice_ret_data),
      .m_slice_ret_poison (m_slice_ret_poison),
      .m_slice_ret_error  (m_slice_ret_error)
  );

  dmsc_mem_xbar_write #(
      .SLICES   (S),
      .MEM_PORTS(M)
  ) u_write (
      .clk               (clk),
      .rst               (rst),
      .s_slice_wr_valid  (s_slice_wr_valid),
      .s_slice_wr_ready  (s_slice_wr_ready),
      .s_slice_wr_la     (s_slice_wr_la),
      .s_slice_wr_tag    (s_slice_wr_tag),
      .s_slice_wr_data   (s_slice_wr_data),
      .s_slice_wr_strb   (s_slice_wr_strb),
      .s_slice_wr_poison (s_slice_wr_poison),
      .m_port_wr_valid   (m_port_wr_valid),
      .m_port_wr_ready   (m_port_wr_ready),
      .m_port_wr_slice   (m_port_wr_slice),
      .m_port_wr_tag     (m_port_wr_tag),
      .m_port_wr_la      (m_port_wr_la),
      .m_port_wr_data    (m_port_wr_data),
      .m_port_wr_strb    (m_port_wr_strb),
      .m_port_wr_poison  (m_port_wr_poison),
      .s_port_resp_valid (s_port_resp_valid),
      .s_port_resp_ready (s_port_resp_ready),
      .s_port_resp_slice (s_port_resp_slice),
      .s_port_resp_tag   (s_port_resp_tag),
      .s_port_resp_error (s_port_resp_error),
      .m_slice_resp_valid(m_slice_resp_valid),
      .m_slice_resp_tag  (m_slice_resp_tag),
      .m_slice_resp_error(m_slice_resp_error)
  );

  // REFERENCE HASH
  // Written from the interface specification: fold, swap the bytes, scale by the count.
  function automatic int port_of(logic [LA_W-1:0] la);
    logic [15:0] fold;
    logic [15:0] swapped;
    fold = la[15:0] ^ la[31:16] ^ {6'b0, la[41:32]};
    swapped = {fold[7:0], fold[15:8]};
    return int'((longint'(swapped) * M) / 65536);
  endfunction

  function automatic logic [LA_W-1:0] random_la();
    return {10'(random_word()), random_word()};
  endfunction

  // A random address whose hash lands on the given port.
  function automatic logic [LA_W-1:0] la_for_port(int port);
    logic [LA_W-1:0] la;
    do la = random_la(); while (port_of(la) != port);
    return la;
  endfunction

  function automatic logic [511:0] random_line();
    logic [511:0] value;
    for (int word = 0; word < 16; word++) value = (value << 32) | 512'(random_word());
    return value;
  endfunction

  // MODELS
  // Requests leave each slice in order, and returns leave each port in order, so every
  // output must match the head of its source queue.
  typedef struct {
    logic [LA_W-1:0] la;
    logic [7:0]      tag;
    logic [511:0]    data;
    logic [63:0]     strb;
    logic [7:0]      poison;
    logic            prefetch;
  } request_t;

  typedef struct {
    logic [7:0]   tag;
    logic [511:0] data;
    logic [7:0]   poison;
    logic         error;
  } return_t;

  request_t read_queue                                                               [S] [$];
  request_t write_queue                                                              [S] [$];
  return_t  return_queue                                                             [M] [S] [$];
  return_t  response_queue                                                           [M] [S] [$];

  int       cycle;
  int       request_percent;
  int       ready_percent;
  int       mode;  // 0 random, 1 each slice to its own port, 2 every slice to port 0
  bit       issue;
  int       read_taken                                                               [S];
  int       write_taken                                                              [S];
  int       return_taken                                                             [M];
  int       response_taken                                                           [M];
  int       reads_routed;
  int       writes_routed;
  int       returns_routed;
  int       responses_routed;

  function automatic logic [LA_W-1:0] pick_la(int slice);
    if (mode == 1) return la_for_port(slice < M ? slice : 0);
    if (mode == 2) return la_for_port(0);
    return random_la();
  endfunction

  function automatic int pick_slice(int port);
    if (mode == 1) return port < S ? port : 0;
    if (mode == 2) return 0;
    return random_below(S);
  endfunction

  // In the private mode only slices with a port of their own send, and the reverse.
  function automatic bit may_send(int index, int outputs);
    return issue && (mode != 1 || index < outputs);
  endfunction

  task automatic drive();
    for (int slice = 0; slice < S; slice++) begin
      if (!s_slice_rd_valid[slice] || s_slice_rd_ready[slice]) begin
        s_slice_rd_valid[slice] = may_send(slice, M) && random_chance(request_percent);
        s_slice_rd_la[slice*LA_W+:LA_W] = pick_la(slice);
        s_slice_rd_tag[slice*8+:8] = 8'(random_word());
        s_slice_rd_prefetch[slice] = random_chance(50);
      end
      if (!s_slice_wr_valid[slice] || s_slice_wr_ready[slice]) begin
        s_slice_wr_valid[slice] = may_send(slice, M) && random_chance(request_percent);
        s_slice_wr_la[slice*LA_W+:LA_W] = pick_la(slice);
        s_slice_wr_tag[slice*8+:8] = 8'(random_word());
        s_slice_wr_data[slice*512+:512] = random_line();
        s_slice_wr_strb[slice*64+:64] = {random_word(), random_word()};
        s_slice_wr_poison[slice*8+:8] = 8'(random_word());
      end
      m_slice_ret_ready[slice] = random_chance(ready_percent);
    end
    for (int port = 0; port < M; port++) begin
      if (!s_port_ret_valid[port] || s_port_ret_ready[port]) begin
        s_port_ret_valid[port] = may_send(port, S) && random_chance(request_percent);
        s_port_ret_slice[port*4+:4] = 4'(pick_slice(port));
        s_port_ret_tag[port*8+:8] = 8'(random_word());
        s_port_ret_data[port*512+:512] = random_line();
        s_port_ret_poison[port*8+:8] = 8'(random_word());
        s_port_ret_error[port] = random_chance(50);
      end
      if (!s_port_resp_valid[port] || s_port_resp_ready[port]) begin
        s_port_resp_valid[port] = may_send(port, S) && random_chance(request_percent);
        s_port_resp_slice[port*4+:4] = 4'(pick_slice(port));
        s_port_resp_tag[port*8+:8] = 8'(random_word());
        s_port_resp_error[port] = random_chance(50);
      end
      m_port_rd_ready[port] = random_chance(ready_percent);
      m_port_wr_ready[port] = random_chance(ready_percent);
    end
  endtask

  task automatic observe();
    // inputs taken
    for (int slice = 0; slice < S; slice++) begin
      if (s_slice_rd_valid[slice] && s_slice_rd_ready[slice]) begin
        read_queue[slice].push_back('{s_slice_rd_la[slice*LA_W+:LA_W], s_slice_rd_tag[slice*8+:8],
                                    '0, '0, '0, s_slice_rd_prefetch[slice]});
        read_taken[slice]++;
      end
      if (s_slice_wr_valid[slice] && s_slice_wr_ready[slice]) begin
        write_queue[slice].push_back('{s_slice_wr_la[slice*LA_W+:LA_W], s_slice_wr_tag[slice*8+:8],
                                     s_slice_wr_data[slice*512+:512], s_slice_wr_strb[slice*64+:64],
                                     s_slice_wr_poison[slice*8+:8], 1'b0});
        write_taken[slice]++;
      end
    end
    for (int port = 0; port < M; port++) begin
      int slice;
      if (s_port_ret_valid[port] && s_port_ret_ready[port]) begin
        slice = int'(s_port_ret_slice[port*4+:4]);
        if (slice >= S) $fatal(1, "tb_mem_xbar: return for slice %0d taken", slice);
        return_queue[port][slice].push_back('{s_port_ret_tag[port*8+:8],
                                            s_port_ret_data[port*512+:512],
                                            s_port_ret_poison[port*8+:8], s_port_ret_error[port]});
        return_taken[port]++;
      end
      if (s_port_resp_valid[port] && s_port_resp_ready[port]) begin
        slice = int'(s_port_resp_slice[port*4+:4]);
        if (slice >= S) $fatal(1, "tb_mem_xbar: response for slice %0d taken", slice);
        response_queue[port][slice].push_back('{s_port_resp_tag[port*8+:8], '0, '0,
                                              s_port_resp_error[port]});
        response_taken[port]++;
      end
      if (s_port_ret_ready[port] && !s_port_ret_valid[port]) begin
        $fatal(1, "tb_mem_xbar: return ready without valid");
      end
    end

    // port outputs
    for (int port = 0; port < M; port++) begin
      if (m_port_rd_valid[port] && m_port_rd_ready[port]) begin
        int slice = int'(m_port_rd_slice[port*4+:4]);
        request_t expected;
        if (slice >= S || read_queue[slice].size() == 0) begin
          $fatal(1, "tb_mem_xbar: read at port %0d from idle slice %0d", port, slice);
        end
        expected = read_queue[slice].pop_front();
        if (m_port_rd_la[port*LA_W+:LA_W] != expected.la ||
            m_port_rd_tag[port*8+:8] != expected.tag ||
            m_port_rd_prefetch[port] != expected.prefetch) begin
          $fatal(1, "tb_mem_xbar: read at port %0d does not match slice %0d", port, slice);
        end
        if (port_of(expected.la) != port) begin
          $fatal(1, "tb_mem_xbar: read of %h at port %0d, hash gives %0d", expected.la, port,
                 port_of(expected.la));
        end
        reads_routed++;
      end
      if (m_port_wr_valid[port] && m_port_wr_ready[port]) begin
        int slice = int'(m_port_wr_slice[port*4+:4]);
        request_t expected;
        if (slice >= S || write_queue[slice].size() == 0) begin
          $fatal(1, "tb_mem_xbar: write at port %0d from idle slice %0d", port, slice);
        end
        expected = write_queue[slice].pop_front();
        if (m_port_wr_la[port*LA_W+:LA_W] != expected.la ||
            m_port_wr_tag[port*8+:8] != expected.tag ||
            m_port_wr_data[port*512+:512] != expected.data ||
            m_port_wr_strb[port*64+:64] != expected.strb ||
            m_port_wr_poison[port*8+:8] != expected.poison) begin
          $fatal(1, "tb_mem_xbar: write at port %0d does not match slice %0d", port, slice);
        end
        if (port_of(expected.la) != port) begin
          $fatal(1, "tb_mem_xbar: write of %h at port %0d, hash gives %0d", expected.la, port,
                 port_of(expected.la));
        end
        writes_routed++;
      end
    end

    // slice outputs, matched against the head of the queue of some port
    for (int slice = 0; slice < S; slice++) begin
      if (m_slice_ret_valid[slice] && m_slice_ret_ready[slice]) begin
        bit found = 0;
        for (int port = 0; port < M && !found; port++) begin
          if (return_queue[port][slice].size() != 0 &&
              return_queue[port][slice][0].tag == m_slice_ret_tag[slice*8+:8] &&
              return_queue[port][slice][0].data == m_slice_ret_data[slice*512+:512] &&
              return_queue[port][slice][0].poison == m_slice_ret_poison[slice*8+:8] &&
              return_queue[port][slice][0].error == m_slice_ret_error[slice]) begin
            void'(return_queue[port][slice].pop_front());
            found = 1;
          end
        end
        if (!found) $fatal(1, "tb_mem_xbar: return at slice %0d matches no port", slice);
        returns_routed++;
      end
      if (m_slice_resp_valid[slice]) begin
        bit found = 0;
        for (int port = 0; port < M && !found; port++) begin
          if (response_queue[port][slice].size() != 0 &&
              response_queue[port][slice][0].tag == m_slice_resp_tag[slice*8+:8] &&
              response_queue[port][slice][0].error == m_slice_resp_error[slice]) begin
            void'(response_queue[port][slice].pop_front());
            found = 1;
          end
        end
        if (!found) $fatal(1, "tb_mem_xbar: response at slice %0d matches no port", slice);
        responses_routed++;
      end
    end
  endtask

  function automatic void clear_models();
    for (int slice = 0; slice < S; slice++) begin
      read_queue[slice].delete();
      write_queue[slice].delete();
      for (int port = 0; port < M; port++) begin
        return_queue[port][slice].delete();
        response_queue[port][slice].delete();
      end
    end
  endfunction

  function automatic int queued();
    int total = 0;
    for (int slice = 0; slice < S; slice++) begin
      total += read_queue[slice].size() + write_queue[slice].size();
      for (int port = 0; port < M; port++) begin
        total += return_queue[port][slice].size() + response_queue[port][slice].size();
      end
    end
    return total;
  endfunction

  function automatic void clear_counts();
    for (int slice = 0; slice < S; slice++) begin
      read_taken[slice]  = 0;
      write_taken[slice] = 0;
    end
    for (int port = 0; port < M; port++) begin
      return_taken[port]   = 0;
      response_taken[port] = 0;
    end
  endfunction

  // PHASES
  // One loop drives and observes every cycle, so that each task is expanded once.
  localparam PHASE_RANDOM = 0;
  localparam PHASE_PRIVATE_WARM = 1;
  localparam PHASE_PRIVATE = 2;
  localparam PHASE_SHARED_WARM = 3;
  localparam PHASE_SHARED = 4;
  localparam PHASE_DRAIN = 5;
  localparam PHASE_DONE = 6;

  bit running;
  int phase;
  int phase_cycles;
  int reset_cycles;
  bit first_after_reset;

  task automatic check_private();
    // Each slice sends to its own port and each port returns to its own slice, so every
    // input that has a private output moves one item per cycle.
    for (int slice = 0; slice < S && slice < M; slice++) begin
      if (read_taken[slice] < 495 || write_taken[slice] < 495) begin
        $fatal(1, "tb_mem_xbar: slice %0d moved %0d reads, %0d writes in 500 cycles", slice,
               read_taken[slice], write_taken[slice]);
      end
    end
    for (int port = 0; port < M && port < S; port++) begin
      if (return_taken[port] < 495 || response_taken[port] < 495) begin
        $fatal(1, "tb_mem_xbar: port %0d moved %0d returns, %0d responses in 500 cycles", port,
               return_taken[port], response_taken[port]);
      end
    end
  endtask

  task automatic check_shared(int cycles);
    // Every slice sends to port 0 and every port returns to slice 0, so each input gets
    // an equal share of its one output.
    for (int slice = 0; slice < S; slice++) begin
      if (read_taken[slice] < cycles / S - 2 || write_taken[slice] < cycles / S - 2) begin
        $fatal(1, "tb_mem_xbar: slice %0d got %0d of port 0", slice, read_taken[slice]);
      end
    end
    for (int port = 0; port < M; port++) begin
      if (return_taken[port] < cycles / M - 2 || response_taken[port] < cycles / M - 2) begin
        $fatal(1, "tb_mem_xbar: port %0d got %0d of slice 0", port, return_taken[port]);
      end
    end
  endtask

  task automatic control();
    phase_cycles++;
    if (reset_cycles > 0) begin
      rst = 1'b1;
      reset_cycles--;
      if (reset_cycles == 0) first_after_reset = 1'b1;
      return;
    end
    rst = 1'b0;
    case (phase)
      PHASE_RANDOM: begin
        if (cycle % 500 == 0) begin
          mode = random_chance(70) ? 0 : 2;
          request_percent = 10 + random_below(91);
          ready_percent = 10 + random_below(91);
        end
        if (cycle % 7000 == 6999) reset_cycles = 1 + random_below(3);
        if (cycle >= CYCLES) begin
          mode = 1;
          request_percent = 100;
          ready_percent = 100;
          phase = PHASE_PRIVATE_WARM;
          phase_cycles = 0;
        end
      end
      PHASE_PRIVATE_WARM, PHASE_SHARED_WARM: begin
        if (phase_cycles == 50) begin
          clear_counts();
          phase = phase + 1;
          phase_cycles = 0;
        end
      end
      PHASE_PRIVATE: begin
        if (phase_cycles == 500) begin
          check_private();
          mode = 2;
          phase = PHASE_SHARED_WARM;
          phase_cycles = 0;
        end
      end
      PHASE_SHARED: begin
        if (phase_cycles == S * M * 40) begin
          check_shared(S * M * 40);
          issue = 1'b0;
          ready_percent = 100;
          phase = PHASE_DRAIN;
          phase_cycles = 0;
        end
      end
      PHASE_DRAIN: begin
        if (phase_cycles > 200 || queued() == 0) begin
          phase = PHASE_DONE;
          phase_cycles = 0;
        end
      end
      default: ;
    endcase
  endtask

  initial begin
    done = 1'b0;
    rst = 1'b1;
    running = 1'b0;
    random_seed();
    cycle = 0;
    reads_routed = 0;
    writes_routed = 0;
    returns_routed = 0;
    responses_routed = 0;
    s_slice_rd_valid = '0;
    s_slice_wr_valid = '0;
    s_port_ret_valid = '0;
    s_port_resp_valid = '0;
    issue = 1'b1;
    mode = 0;
    request_percent = 50;
    ready_percent = 50;
    phase = PHASE_RANDOM;
    phase_cycles = 0;
    reset_cycles = 3;
    first_after_reset = 1'b0;
    clear_counts();

    running = 1'b1;
  end

  // Inputs change at the falling edge and handshakes are sampled at the rising edge.
  // The models are updated in program order inside each edge, so blocking assignments
  // are intended here.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (running) begin
      control();
      if (!rst) begin
        // every input sends in the first cycle after reset, and is taken
        if (first_after_reset) request_percent = 100;
        drive();
      end
    end
  end

  always @(posedge clk) begin
    if (running) begin
      if (rst) begin
        // inputs keep whatever they held, and nothing may be taken
        if (s_slice_rd_ready != '0 || s_slice_wr_ready != '0 || s_port_ret_ready != '0 ||
            s_port_resp_ready != '0) begin
          $fatal(1, "tb_mem_xbar: ready during reset");
        end
        clear_models();
      end else begin
        if (first_after_reset && (m_port_rd_valid != '0 || m_slice_ret_valid != '0 ||
                                  m_slice_resp_valid != '0 || s_slice_rd_ready != '1 ||
                                  s_slice_wr_ready != '1)) begin
          $fatal(1, "tb_mem_xbar: not idle and ready after reset");
        end
        first_after_reset = 1'b0;
        observe();
      end
      cycle++;
      if (phase == PHASE_DONE && phase_cycles >= 10) begin
        running = 1'b0;
        if (queued() != 0) $fatal(1, "tb_mem_xbar: %0d items left", queued());
        $display(
            "PASS mem_xbar SLICES=%0d MEM_PORTS=%0d (%0d reads, %0d writes, %0d returns, %0d responses)",
            S, M, reads_routed, writes_routed, returns_routed, responses_routed);
        done = 1'b1;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
