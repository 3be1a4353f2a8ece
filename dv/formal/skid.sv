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

  // REFERENCE COUNT
  wire               push = s_valid & s_ready;
  wire               pop = m_valid & m_ready;
  reg  [COUNT_W-1:0] count;

  always @(posedge clk) begin
    if (rst) begin
      count <= {COUNT_W{1'b0}};
    end else begin
      count <= count + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  // TRACKED ENTRY
  reg                tracking;
  reg  [COUNT_W-1:0] ahead;  // entries to leave before the tracked one
  reg  [  WIDTH-1:0] tracked_data;
  wire               start = push & choose & ~tracking;
  wire               leave = pop & tracking & (ahead == {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      tracking <= 1'b0;
      ahead    <= {COUNT_W{1'b0}};
    end else if (start) begin
      tracking     <= 1'b1;
      ahead        <= count - {{(COUNT_W - 1) {1'b0}}, pop};
      tracked_data <= s_data;
    end else if (leave) begin
      tracking <= 1'b0;
    end else if (pop && tracking) begin
      ahead <= ahead - 1'b1;
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started && !rst) begin
      a_no_overflow : assert (count <= CAPACITY);
      a_valid : assert (m_valid == (count != 0));
      a_ready : assert (s_ready == (count != CAPACITY));
      a_ahead : assert (!tracking || ahead < count);
      a_order : assert (!leave || m_data == tracked_data);
    end
  end

endmodule
