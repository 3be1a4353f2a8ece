// Assertions on the crossbar handshakes at every input and output.
module dmsc_channel_xbar_checker #(
    parameter INPUTS     = 8,
    parameter OUTPUTS    = 16,
    parameter WIDTH      = 64,
    parameter OUTPUT_REG = 0,
    parameter INPUT_SLOT = 0,
    parameter DATA_LAG   = 0
) (
    input                      clk,
    input                      rst,
    input [INPUTS*OUTPUTS-1:0] s_valid,
    input [INPUTS*OUTPUTS-1:0] s_ready,
    input [  INPUTS*WIDTH-1:0] s_data,
    input [       OUTPUTS-1:0] m_valid,
    input [       OUTPUTS-1:0] m_ready,
    input [ OUTPUTS*WIDTH-1:0] m_data
);

  // INPUTS
  // A source holds each offer and its payload until that pair has moved.
  genvar input_index;
  genvar output_index;
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_input
      wire  [OUTPUTS-1:0] valid = s_valid[input_index*OUTPUTS+:OUTPUTS];
      wire  [OUTPUTS-1:0] ready = s_ready[input_index*OUTPUTS+:OUTPUTS];
      wire  [  WIDTH-1:0] data = s_data[input_index*WIDTH+:WIDTH];

      // Offers left waiting in the last cycle, and the payload they carried
      logic [OUTPUTS-1:0] waiting_reg;
      logic [  WIDTH-1:0] data_reg;

      always @(posedge clk) begin
        if (rst) begin
          waiting_reg <= '0;
        end else begin
          waiting_reg <= valid & ~ready;
        end
        data_reg <= data;
      end

      a_offer_held :
      assert property (@(posedge clk) disable iff (rst) (waiting_reg & ~valid) == '0);

      a_payload_held :
      assert property (@(posedge clk) disable iff (rst) waiting_reg != '0 |-> data == data_reg);

      if (INPUT_SLOT == 0) begin : g_pass
        a_ready_needs_valid :
        assert property (@(posedge clk) disable iff (rst) (ready & ~valid) == '0);
      end
    end

    // OUTPUTS
    for (output_index = 0; output_index < OUTPUTS; output_index = output_index + 1) begin : g_output
      logic stalled_reg;

      always @(posedge clk) begin
        if (rst) begin
          stalled_reg <= 1'b0;
        end else begin
          stalled_reg <= m_valid[output_index] && !m_ready[output_index];
        end
      end

      if (DATA_LAG == 0) begin : g_same_cycle
        logic [WIDTH-1:0] offer_reg;

        always @(posedge clk) offer_reg <= m_data[output_index*WIDTH+:WIDTH];

        a_output_stable :
        assert property (@(posedge clk) disable iff (rst) stalled_reg |->
            m_valid[output_index] && m_data[output_index*WIDTH+:WIDTH] == offer_reg);
      end else begin : g_lag
        // The output shows, one cycle late, the payload its input offered at the handshake.
        logic             moved_reg;
        logic [WIDTH-1:0] moved_data_reg;
        logic [WIDTH-1:0] moved_data;

        always_comb begin
          moved_data = '0;
          for (int source = 0; source < INPUTS; source++) begin
            if (s_valid[source*OUTPUTS+output_index] && s_ready[source*OUTPUTS+output_index]) begin
              moved_data = s_data[source*WIDTH+:WIDTH];
            end
          end
        end

        always @(posedge clk) begin
          if (rst) begin
            moved_reg <= 1'b0;
          end else begin
            moved_reg <= m_valid[output_index] && m_ready[output_index];
          end
          moved_data_reg <= moved_data;
        end

        a_output_held :
        assert property (@(posedge clk) disable iff (rst) stalled_reg |-> m_valid[output_index]);

        a_lag_data :
        assert property (@(posedge clk) disable iff (rst) moved_reg |->
            m_data[output_index*WIDTH+:WIDTH] == moved_data_reg);
      end

      // Without slots, a ready goes only to the one input that moves through the output.
      if (INPUT_SLOT == 0) begin : g_pass
        wire [INPUTS-1:0] column;
        for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_column
          assign column[input_index] = s_ready[input_index*OUTPUTS+output_index];
        end

        a_one_grant :
        assert property (@(posedge clk) disable iff (rst) $onehot0(column));

        if (OUTPUT_REG == 0) begin : g_direct
          a_transfer :
          assert property (@(posedge clk) disable iff (rst)
              (m_valid[output_index] && m_ready[output_index]) == (column != '0));
        end
      end
    end
  endgenerate

  generate
    if (OUTPUT_REG != 0) begin : g_registered
      a_reset_quiet :
      assert property (@(posedge clk) rst |=> m_valid == '0);
    end
  endgenerate

endmodule

bind dmsc_channel_xbar dmsc_channel_xbar_checker #(
    .INPUTS    (INPUTS),
    .OUTPUTS   (OUTPUTS),
    .WIDTH     (WIDTH),
    .OUTPUT_REG(OUTPUT_REG),
    .INPUT_SLOT(INPUT_SLOT),
    .DATA_LAG  (DATA_LAG)
) u_checker (.*);
