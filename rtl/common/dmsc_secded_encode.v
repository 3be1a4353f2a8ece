// Hsiao SECDED check-bit generator.
module dmsc_secded_encode #(
    parameter DATA_W = 64
) (
    input  [                         DATA_W-1:0] data,
    output [dmsc_secded_check_width(DATA_W)-1:0] check
);

  `include "dmsc_secded.vh"

  localparam CHECK_W = dmsc_secded_check_width(DATA_W);

  // PARITY-CHECK ROWS
  wire [DATA_W-1:0] row_select[0:CHECK_W-1];

  genvar data_bit;
  genvar check_bit;
  generate
    for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_column
      localparam integer COLUMN = dmsc_secded_column(CHECK_W, data_bit);
      for (check_bit = 0; check_bit < CHECK_W; check_bit = check_bit + 1) begin : g_row
        assign row_select[check_bit][data_bit] = COLUMN[check_bit];
      end
    end

    for (check_bit = 0; check_bit < CHECK_W; check_bit = check_bit + 1) begin : g_check
      assign check[check_bit] = ^(data & row_select[check_bit]);
    end
  endgenerate

endmodule
