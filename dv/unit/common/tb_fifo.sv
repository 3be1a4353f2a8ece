// FIFO test against a queue model with random backpressure and resets.
module tb_fifo #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 4,
    parameter SEED   = 1,
    parameter CYCLES = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  localparam LEVEL_W = $clog2(DEPTH + 1);

  logic               rst;
  logic               s_valid;
  logic               s_ready;
  logic [  WIDTH-1:0] s_data;
  logic               m_valid;
  logic               m_ready;
  logic [  WIDTH-1:0] m_data;
  logic [LEVEL_W-1:0] level;

  dmsc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (level)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int position = 0; position < WIDTH; position += 32) begin
      value = (value << 32) | WIDTH'(random_word());
    end
    return value;
  endfunction

  logic [WIDTH-1:0] model[$];
  int push_percent;
  int pop_percent;
  int pushes;
  int pops;
  int streak_pops;
  int full_cycles;

  initial begin
    done = 1'b0;
    random_seed();
    rst = 1'b1;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    push_percent = 50;
    pop_percent = 50;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    repeat (3) @(negedge clk);
    rst = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // OUTPUT CHECK
      if (int'(level) != model.size()) begin
        $fatal(1, "tb_fifo %0d/%0d: level %0d, model %0d", WIDTH, DEPTH, level, model.size());
      end
      if (m_valid != (model.size() != 0)) begin
        $fatal(1, "tb_fifo %0d/%0d: m_valid %0b with %0d entries", WIDTH, DEPTH, m_valid,
               model.size());
      end
      if (s_ready != (model.size() < DEPTH)) begin
        $fatal(1, "tb_fifo %0d/%0d: s_ready %0b with %0d entries", WIDTH, DEPTH, s_ready,
               model.size());
      end
      if (m_valid && m_data !== model[0]) begin
        $fatal(1, "tb_fifo %0d/%0d: m_data %h, expected %h", WIDTH, DEPTH, m_data, model[0]);
      end

      if (!s_ready) full_cycles++;

      // TRAFFIC PHASES
      if (cycle % 400 == 0) begin
        case (random_below(
            6
        ))
          0: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          1: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          2: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          3: begin
            push_percent = 100;
            pop_percent  = 0;
          end
          default: begin
            push_percent = 10 + random_below(90);
            pop_percent  = 10 + random_below(90);
          end
        endcase
      end

      // RESET IN TRAFFIC
      if (cycle % 5000 == 4999) begin
        rst = 1'b1;
        s_valid = random_chance(50);
        m_ready = random_chance(50);
        model.delete();
        @(negedge clk);
        rst = 1'b0;
        s_valid = 1'b1;
        s_data = random_data();
        m_ready = 1'b1;
        if (int'(level) != 0 || m_valid || !s_ready) begin
          $fatal(1, "tb_fifo %0d/%0d: not empty after reset", WIDTH, DEPTH);
        end
      end else begin
        s_valid = random_chance(push_percent);
        s_data  = random_data();
        m_ready = random_chance(pop_percent);
      end

      // MODEL UPDATE
      if (m_valid && m_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
        pushes++;
      end
    end

    // THROUGHPUT
    // A FIFO deeper than one entry, fed without a gap and drained without a stall,
    // must pop on every cycle once its head is valid.
    if (DEPTH > 1) begin
      streak_pops = 0;
      for (int cycle = 0; cycle < 2 * DEPTH + 200; cycle++) begin
        @(negedge clk);
        if (m_valid && m_data !== model[0]) begin
          $fatal(1, "tb_fifo %0d/%0d: m_data %h, expected %h", WIDTH, DEPTH, m_data, model[0]);
        end
        if (cycle >= 8 && !m_valid) begin
          $fatal(1, "tb_fifo %0d/%0d: bubble in streaming cycle %0d", WIDTH, DEPTH, cycle);
        end
        s_valid = 1'b1;
        s_data  = random_data();
        m_ready = (cycle >= 8);
        if (m_valid && m_ready) begin
          void'(model.pop_front());
          streak_pops++;
        end
        if (s_valid && s_ready) model.push_back(s_data);
      end
      if (streak_pops != 2 * DEPTH + 200 - 8) begin
        $fatal(1, "tb_fifo %0d/%0d: %0d pops in %0d streaming cycles", WIDTH, DEPTH, streak_pops,
               2 * DEPTH + 200 - 8);
      end
    end

    if (full_cycles == 0) begin
      $fatal(1, "tb_fifo %0d/%0d: never full", WIDTH, DEPTH);
    end
    if (pushes < CYCLES / 10 || pops < CYCLES / 10) begin
      $fatal(1, "tb_fifo %0d/%0d: too little traffic (%0d pushes, %0d pops)", WIDTH, DEPTH, pushes,
             pops);
    end
    $display("PASS fifo WIDTH=%0d DEPTH=%0d (%0d pushes, %0d pops, %0d full cycles)", WIDTH, DEPTH,
             pushes, pops, full_cycles);
    done = 1'b1;
  end

endmodule
