// Assertions across the units of the top: the slices' copies of HOST_ENABLE.
module dmsc_top_checker #(
    parameter HOSTS  = 16,
    parameter SLICES = 8
) (
    input             clk,
    input             rst,
    input [HOSTS-1:0] host_enable
);

  // HOST ENABLE COPIES
  // Each tag pipeline loads its copy from the register block's next value, so the copy and the
  // register agree in every cycle after reset.
  for (genvar s = 0; s < SLICES; s++) begin : g_slice_copy
    a_host_enable_copy :
    assert property (@(posedge clk) disable iff (rst)
        g_slice[s].u_slice.u_tag_pipe.host_enable_reg == host_enable);
  end

endmodule

bind dmsc_top dmsc_top_checker #(
    .HOSTS (HOSTS),
    .SLICES(SLICES)
) u_top_checker (
    .clk        (clk),
    .rst        (rst),
    .host_enable(host_enable)
);
