// Crossbar whose inputs each name one output in a destination field.
module dmsc_routed_xbar #(
    parameter INPUTS     = 16,
    parameter OUTPUTS    = 8,
    parameter WIDTH      = 64,
    parameter DEST_W     = 4,
    parameter OUTPUT_REG = 1,
    parameter DATA_LAG   = 0
) (
    input clk,
    input rst,

    input  [       INPUTS-1:0] s_valid,
    output [       INPUTS-1:0] s_ready,
    input  [INPUTS*DEST_W-1:0] s_dest,
    input  [ INPUTS*WIDTH-1:0] s_data,

    output [      OUTPUTS-1:0] m_valid,
    input  [      OUTPUTS-1:0] m_ready,
    output [OUTPUTS*WIDTH-1:0] m_data
);

  wire [INPUTS*OUTPUTS-1:0] pair_valid;
  wire [INPUTS*OUTPUTS-1:0] pair_ready;

  // DESTINATION DECODE
  genvar input_index;
  genvar output_index;
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_input
      for (output_index = 0; output_index < OUTPUTS; output_index = output_index + 1) begin : g_pair
        localparam [DEST_W-1:0] DEST = output_index;
        assign pair_valid[input_index*OUTPUTS+output_index] = s_valid[input_index] &
            (s_dest[input_index*DEST_W+:DEST_W] == DEST);
      end
      assign s_ready[input_index] = |pair_ready[input_index*OUTPUTS+:OUTPUTS];
    end
  endgenerate

  dmsc_channel_xbar #(
      .INPUTS    (INPUTS),
      .OUTPUTS   (OUTPUTS),
      .WIDTH     (WIDTH),
      .OUTPUT_REG(OUTPUT_REG),
      .DATA_LAG  (DATA_LAG)
  ) u_xbar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pair_valid),
      .s_ready(pair_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

endmodule
