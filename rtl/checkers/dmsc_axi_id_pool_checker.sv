// Assertions on the AXI ID free list against the IDs the master holds.
module dmsc_axi_id_pool_checker #(
    parameter COUNT = 128
) (
    input                                         clk,
    input                                         rst,
    input                                         m_valid,
    input                                         m_ready,
    input [((COUNT > 1) ? $clog2(COUNT) : 1)-1:0] m_index,
    input                                         s_valid,
    input [((COUNT > 1) ? $clog2(COUNT) : 1)-1:0] s_index,
    input [                            COUNT-1:0] outstanding
);

  // IDS HELD BY THE MASTER
  logic [COUNT-1:0] held;

  always @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      if (s_valid && int'(s_index) < COUNT) held[s_index] <= 1'b0;
      if (m_valid && m_ready) held[m_index] <= 1'b1;
    end
  end

  // PROTOCOL
  a_release_held :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> int'(s_index) < COUNT && held[s_index]);

  a_no_reuse :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> int'(m_index) < COUNT && !held[m_index]);

  a_outstanding :
  assert property (@(posedge clk) disable iff (rst) outstanding == held);

  // Every ID that is not held is offered at once, so none can be lost.
  a_none_lost :
  assert property (@(posedge clk) disable iff (rst) m_valid == !(&held));

endmodule

bind dmsc_axi_id_pool dmsc_axi_id_pool_checker #(.COUNT(COUNT)) u_checker (.*);
