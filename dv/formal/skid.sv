// Proof harness that follows one chosen entry through the register slice.
module skid_proof #(
    parameter WIDTH = 4
) (
    input             clk,
    input             rst,
    input             s_valid,
    input [WIDTH-1:0] s_data,
    input             m_ready,
    input             choose
);

  localparam CAPACITY = 2;
  localparam COUNT_W = 3;

  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;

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

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // REFERENCE
  queue_reference #(
      .CAPACITY(CAPACITY),
      .COUNT_W (COUNT_W),
      .CHECK_W (WIDTH)
  ) u_reference (
      .clk    (clk),
      .rst    (rst),
      .started(started),
      .push   (s_valid & s_ready),
      .pop    (m_valid & m_ready),
      .choose (choose),
      .s_data (s_data[WIDTH-1:0]),
      .m_data (m_data[WIDTH-1:0]),
      .s_ready(s_ready),
      .m_valid(m_valid),
      .count  ()
  );

endmodule
