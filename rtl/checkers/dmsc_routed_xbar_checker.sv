// Assertions on the destinations offered to a routed crossbar.
module dmsc_routed_xbar_checker #(
    parameter INPUTS  = 16,
    parameter OUTPUTS = 8,
    parameter DEST_W  = 4
) (
    input                     clk,
    input                     rst,
    input [       INPUTS-1:0] s_valid,
    input [       INPUTS-1:0] s_ready,
    input [INPUTS*DEST_W-1:0] s_dest
);

  // An offer to an output that does not exist would wait forever.
  genvar input_index;
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_input
      a_dest_known :
      assert property (@(posedge clk) disable iff (rst) s_valid[input_index] |->
          int'(s_dest[input_index*DEST_W+:DEST_W]) < OUTPUTS);

      a_dest_stable :
      assert property (@(posedge clk) disable iff (rst) s_valid[input_index] &&
          !s_ready[input_index] |=> s_valid[input_index] &&
          $stable(
          s_dest[input_index*DEST_W+:DEST_W]
      ));
    end
  endgenerate

endmodule

bind dmsc_routed_xbar dmsc_routed_xbar_checker #(
    .INPUTS (INPUTS),
    .OUTPUTS(OUTPUTS),
    .DEST_W (DEST_W)
) u_checker (.*);
