// Register slice test against a queue model with random backpressure.
module tb_skid #(
    parameter WIDTH  = 8,
    parameter SEED   = 1,
    parameter CYCLES = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  logic             rst;
  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;

  dmsc_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  logic [WIDTH-1:0] model[$];
  int push_percent;
  int pop_percent;
  int transfers;
  int streaming;

  initial begin
    done = 1'b0;
    random_seed();
    rst = 1'b1;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    push_percent = 50;
    pop_percent = 50;
    transfers = 0;
    repeat (2) @(negedge clk);
    rst = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (model.size() > 2) $fatal(1, "tb_skid: %0d entries held", model.size());
      if (m_valid != (model.size() != 0)) begin
        $fatal(1, "tb_skid: m_valid %0b with %0d entries", m_valid, model.size());
      end
      if (s_ready != (model.size() < 2)) begin
        $fatal(1, "tb_skid: s_ready %0b with %0d entries", s_ready, model.size());
      end
      if (m_valid && m_data !== model[0]) begin
        $fatal(1, "tb_skid: m_data %h, expected %h", m_data, model[0]);
      end

      if (cycle % 300 == 0) begin
        push_percent = (random_below(3) == 0) ? 100 : 10 + random_below(90);
        pop_percent  = (random_below(3) == 0) ? 100 : 10 + random_below(90);
      end

      // RESET IN TRAFFIC
      if (cycle % 6000 == 5999) begin
        rst = 1'b1;
        model.delete();
        @(negedge clk);
        rst = 1'b0;
        if (m_valid || !s_ready) $fatal(1, "tb_skid: not empty after reset");
      end

      s_valid = random_chance(push_percent);
      s_data  = WIDTH'(random_word());
      m_ready = random_chance(pop_percent);
      if (m_valid && m_ready) begin
        void'(model.pop_front());
        transfers++;
      end
      if (s_valid && s_ready) model.push_back(s_data);
    end

    // THROUGHPUT
    streaming = 0;
    for (int cycle = 0; cycle < 100; cycle++) begin
      @(negedge clk);
      if (m_valid && m_data !== model[0])
        $fatal(1, "tb_skid: m_data %h, expected %h", m_data, model[0]);
      s_valid = 1'b1;
      s_data  = WIDTH'(random_word());
      m_ready = 1'b1;
      if (m_valid && m_ready) begin
        void'(model.pop_front());
        streaming++;
      end
      if (s_valid && s_ready) model.push_back(s_data);
    end
    if (streaming < 97) $fatal(1, "tb_skid: %0d transfers in 100 streaming cycles", streaming);

    $display("PASS skid WIDTH=%0d (%0d transfers)", WIDTH, transfers);
    done = 1'b1;
  end

endmodule
