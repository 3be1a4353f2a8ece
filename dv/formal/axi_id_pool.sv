// Proof harness for the AXI ID pool against a master that releases only IDs it holds.
module axi_id_pool_proof #(
    parameter COUNT = 4
) (
    input                                         clk,
    input                                         rst,
    input                                         m_ready,
    input                                         s_valid,
    input [((COUNT > 1) ? $clog2(COUNT) : 1)-1:0] s_index
);

  localparam INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1;

  wire               m_valid;
  wire [INDEX_W-1:0] m_index;
  wire [  COUNT-1:0] outstanding;

  dmsc_axi_id_pool #(
      .COUNT(COUNT)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_index    (m_index),
      .s_valid    (s_valid),
      .s_index    (s_index),
      .outstanding(outstanding)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // IDS HELD BY THE MASTER
  wire                allocate = m_valid & m_ready;
  reg     [COUNT-1:0] held;
  integer             id;

  always @(posedge clk) begin
    if (rst) begin
      held <= {COUNT{1'b0}};
    end else begin
      for (id = 0; id < COUNT; id = id + 1) begin
        if (allocate && m_index == id[INDEX_W-1:0]) begin
          held[id] <= 1'b1;
        end else if (s_valid && s_index == id[INDEX_W-1:0]) begin
          held[id] <= 1'b0;
        end
      end
    end
  end

  wire index_in_range = ({1'b0, s_index} < COUNT);
  wire release_held = index_in_range & (held >> s_index) & 1'b1;

  always @* begin
    if (started && !rst) begin
      assume (!s_valid || release_held);
    end
  end

  // PROPERTIES
  // Every ID not held is ready for the master at once, so none can be lost.
  wire given_free = ({1'b0, m_index} < COUNT) && !((held >> m_index) & 1'b1);

  always @(posedge clk) begin
    if (started && !rst) begin
      a_no_reuse : assert (!m_valid || given_free);
      a_outstanding : assert (outstanding == held);
      a_none_lost : assert (m_valid == (held != {COUNT{1'b1}}));
    end
  end

endmodule
