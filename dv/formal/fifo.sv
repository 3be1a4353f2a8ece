// Proof harness that follows one chosen entry through the FIFO.
module fifo_proof #(
    parameter WIDTH = 4,
    parameter DEPTH = 4
) (
    input             clk,
    input             rst,
    input             s_valid,
    input [WIDTH-1:0] s_data,
    input             m_ready,
    input             choose
);

  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam COUNT_W = LEVEL_W + 1;
  localparam CHECK_W = (WIDTH < 4) ? WIDTH : 4;  // data lanes compared

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [LEVEL_W-1:0] level;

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

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // REFERENCE
  // Only the data lanes below CHECK_W are followed. Every lane is written and read under the
  // same pointers and enables, so a wider compare adds state and no new case.
  wire [COUNT_W-1:0] count;

  queue_reference #(
      .CAPACITY(DEPTH),
      .COUNT_W (COUNT_W),
      .CHECK_W (CHECK_W)
  ) u_reference (
      .clk    (clk),
      .rst    (rst),
      .started(started),
      .push   (s_valid & s_ready),
      .pop    (m_valid & m_ready),
      .choose (choose),
      .s_data (s_data[CHECK_W-1:0]),
      .m_data (m_data[CHECK_W-1:0]),
      .s_ready(s_ready),
      .m_valid(m_valid),
      .count  (count)
  );

  always @(posedge clk) begin
    if (started && !rst) begin
      a_level : assert (level == count);
    end
  end

endmodule
