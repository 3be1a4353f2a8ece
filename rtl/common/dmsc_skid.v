// Two-entry register slice that registers both valid and ready.
module dmsc_skid #(
    parameter WIDTH = 8
) (
    input              clk,
    input              rst,
    input              s_valid,
    output             s_ready,
    input  [WIDTH-1:0] s_data,
    output             m_valid,
    input              m_ready,
    output [WIDTH-1:0] m_data
);

  reg              main_valid_reg;
  reg  [WIDTH-1:0] main_data_reg;
  reg              skid_valid_reg;  // also the inverse of s_ready
  reg  [WIDTH-1:0] skid_data_reg;

  wire             push = s_valid & ~skid_valid_reg;
  wire             pop = main_valid_reg & m_ready;
  wire             main_open = pop | ~main_valid_reg;

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (skid_valid_reg) begin
      if (pop) begin
        skid_valid_reg <= 1'b0;
      end
    end else if (push) begin
      main_valid_reg <= 1'b1;
      skid_valid_reg <= ~main_open;
    end else if (pop) begin
      main_valid_reg <= 1'b0;
    end
  end

  // DATA
  always @(posedge clk) begin
    if (skid_valid_reg) begin
      if (pop) begin
        main_data_reg <= skid_data_reg;
      end
    end else if (push) begin
      if (main_open) begin
        main_data_reg <= s_data;
      end else begin
        skid_data_reg <= s_data;
      end
    end
  end

  assign s_ready = ~skid_valid_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

endmodule
