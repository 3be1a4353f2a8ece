// Crossbar with a request line per input and output pair and round-robin at every output.
module dmsc_channel_xbar #(
    parameter INPUTS     = 8,
    parameter OUTPUTS    = 16,
    parameter WIDTH      = 64,
    parameter OUTPUT_REG = 0,
    parameter INPUT_SLOT = 0,
    parameter DATA_LAG   = 0
) (
    input clk,
    input rst,

    // Bit input * OUTPUTS + output of s_valid and s_ready belongs to one pair.
    input  [INPUTS*OUTPUTS-1:0] s_valid,
    output [INPUTS*OUTPUTS-1:0] s_ready,
    input  [  INPUTS*WIDTH-1:0] s_data,

    output [      OUTPUTS-1:0] m_valid,
    input  [      OUTPUTS-1:0] m_ready,
    output [OUTPUTS*WIDTH-1:0] m_data
);

  localparam INDEX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1;

  // INPUT DATA REGISTERS
  // With DATA_LAG set, an unregistered crossbar moves the data of each transfer in the cycle
  // after its handshake, from a register per input, under the grant of the handshake cycle.
  // The arbitration and the data select then sit in different cycles.
  // The registered form takes its data from the slots and leaves this unused.
  // verilator lint_off UNUSEDSIGNAL
  wire [INPUTS*WIDTH-1:0] lag_data;
  // verilator lint_on UNUSEDSIGNAL

  genvar lag_index;
  generate
    if (DATA_LAG != 0) begin : g_lag
      for (lag_index = 0; lag_index < INPUTS; lag_index = lag_index + 1) begin : g_input
        reg [WIDTH-1:0] data_reg;

        always @(posedge clk) begin
          if (|s_valid[lag_index*OUTPUTS+:OUTPUTS]) begin
            data_reg <= s_data[lag_index*WIDTH+:WIDTH];
          end
        end

        assign lag_data[lag_index*WIDTH+:WIDTH] = data_reg;
      end
    end else begin : g_no_lag
      assign lag_data = s_data;
    end
  endgenerate

  genvar output_index;
  genvar input_index;
  generate
    for (output_index = 0; output_index < OUTPUTS; output_index = output_index + 1) begin : g_output
      wire [ INPUTS-1:0] request;
      wire [ INPUTS-1:0] arbiter_request;
      wire [ INPUTS-1:0] grant;
      // verilator lint_off UNUSEDSIGNAL
      wire [INDEX_W-1:0] grant_index;  // the one-hot grant drives the select
      // verilator lint_on UNUSEDSIGNAL
      wire               grant_valid;
      wire               advance;
      wire               open;
      wire [  WIDTH-1:0] offer_data                                          [0:INPUTS-1];
      wire [  WIDTH-1:0] data_select                                         [  0:INPUTS];

      for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_request
        localparam PAIR = input_index * OUTPUTS + output_index;

        if (INPUT_SLOT != 0) begin : g_slot
          // PAIR SLOT
          // A slot per pair makes s_ready independent of s_valid, for sources that offer
          // only where they see ready.
          reg              slot_valid_reg;
          reg  [WIDTH-1:0] slot_data_reg;
          wire             drain = grant[input_index] & open;
          wire             fill = s_valid[PAIR] & s_ready[PAIR];

          assign s_ready[PAIR] = ~slot_valid_reg | drain;

          always @(posedge clk) begin
            if (rst) begin
              slot_valid_reg <= 1'b0;
            end else if (fill) begin
              slot_valid_reg <= 1'b1;
            end else if (drain) begin
              slot_valid_reg <= 1'b0;
            end
          end

          always @(posedge clk) begin
            if (fill) begin
              slot_data_reg <= s_data[input_index*WIDTH+:WIDTH];
            end
          end

          assign request[input_index]    = slot_valid_reg;
          assign offer_data[input_index] = slot_data_reg;
        end else begin : g_pass
          assign s_ready[PAIR]           = grant[input_index] & open;
          assign request[input_index]    = s_valid[PAIR];
          assign offer_data[input_index] = lag_data[input_index*WIDTH+:WIDTH];
        end
      end

      dmsc_rr_arbiter #(
          .N(INPUTS)
      ) u_arbiter (
          .clk        (clk),
          .rst        (rst),
          .request    (arbiter_request),
          .advance    (advance),
          .grant      (grant),
          .grant_index(grant_index),
          .grant_valid(grant_valid)
      );

      // DATA SELECT
      wire [INPUTS-1:0] select;

      if (DATA_LAG != 0) begin : g_lag_select
        reg [INPUTS-1:0] moved_reg;  // one-hot input of last cycle's transfer

        always @(posedge clk) begin
          if (rst) begin
            moved_reg <= {INPUTS{1'b0}};
          end else begin
            moved_reg <= advance ? grant : {INPUTS{1'b0}};
          end
        end

        assign select = moved_reg;
      end else begin : g_grant_select
        assign select = grant;
      end

      assign data_select[0] = {WIDTH{1'b0}};
      for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_select
        assign data_select[input_index+1] = data_select[input_index] |
            ({WIDTH{select[input_index]}} & offer_data[input_index]);
      end

      if (OUTPUT_REG != 0) begin : g_register
        // OUTPUT REGISTER
        reg             valid_reg;
        reg [WIDTH-1:0] data_reg;

        assign arbiter_request = request;
        assign open = ~valid_reg | m_ready[output_index];
        assign advance = grant_valid & open;

        always @(posedge clk) begin
          if (rst) begin
            valid_reg <= 1'b0;
          end else if (advance) begin
            valid_reg <= 1'b1;
          end else if (m_ready[output_index]) begin
            valid_reg <= 1'b0;
          end
        end

        always @(posedge clk) begin
          if (advance) begin
            data_reg <= data_select[INPUTS];
          end
        end

        assign m_valid[output_index] = valid_reg;
        assign m_data[output_index*WIDTH+:WIDTH] = data_reg;
      end else begin : g_direct
        // GRANT LOCK
        // A stalled output keeps its grant, so its payload holds until the transfer.
        reg              lock_reg;
        reg [INPUTS-1:0] lock_grant_reg;

        assign arbiter_request = lock_reg ? (request & lock_grant_reg) : request;
        assign open = m_ready[output_index];
        assign advance = grant_valid & open;

        always @(posedge clk) begin
          if (rst) begin
            lock_reg <= 1'b0;
          end else begin
            lock_reg <= grant_valid & ~open;
          end
        end

        always @(posedge clk) begin
          lock_grant_reg <= grant;
        end

        assign m_valid[output_index] = grant_valid;
        assign m_data[output_index*WIDTH+:WIDTH] = data_select[INPUTS];
      end
    end
  endgenerate

endmodule
