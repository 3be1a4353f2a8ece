// Assertions on the register slice handshakes.
module dmsc_skid_checker #(
    parameter WIDTH = 8
) (
    input             clk,
    input             rst,
    input             s_valid,
    input             s_ready,
    input             m_valid,
    input             m_ready,
    input [WIDTH-1:0] m_data
);

  a_reset_empty :
  assert property (@(posedge clk) rst |=> !m_valid && s_ready);

  a_accept_shows :
  assert property (@(posedge clk) disable iff (rst) s_valid && s_ready |=> m_valid);

  a_output_stable :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  // Ready drops only while the output is stalled, which bounds the slice at two entries.
  a_ready_drop :
  assert property (@(posedge clk) disable iff (rst) $fell(s_ready) |-> m_valid && !$past(m_ready));

endmodule

bind dmsc_skid dmsc_skid_checker #(.WIDTH(WIDTH)) u_checker (.*);
