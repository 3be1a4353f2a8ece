// Hsiao SECDED checker and single-bit corrector.
module dmsc_secded_decode #(
    parameter DATA_W = 64
) (
    input  [                         DATA_W-1:0] data,
    input  [dmsc_secded_check_width(DATA_W)-1:0] check,
    output [                         DATA_W-1:0] corrected,
    output [dmsc_secded_check_width(DATA_W)-1:0] syndrome,
    output                                       single_error,
    output                                       double_error
);

  `include "dmsc_secded.vh"

  localparam CHECK_W = dmsc_secded_check_width(DATA_W);

  // SYNDROME
  wire [CHECK_W-1:0] expected_check;

  dmsc_secded_encode #(
      .DATA_W(DATA_W)
  ) u_encode (
      .data (data),
      .check(expected_check)
  );

  assign syndrome = expected_check ^ check;

  // DATA CORRECTION
  wire [DATA_W-1:0] data_hit;

  genvar data_bit;
  generate
    for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_correct
      localparam integer COLUMN = dmsc_secded_column(CHECK_W, data_bit);
      assign data_hit[data_bit]  = (syndrome == COLUMN[CHECK_W-1:0]);
      assign corrected[data_bit] = data[data_bit] ^ data_hit[data_bit];
    end
  endgenerate

  // CLASSIFICATION
  // An odd syndrome that names no column comes from three or more flips, so it is reported
  // as uncorrectable rather than single.
  wire syndrome_nonzero = |syndrome;
  wire syndrome_odd = ^syndrome;
  wire check_hit = ((syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}});
  wire column_hit = (|data_hit) | check_hit;

  assign single_error = syndrome_nonzero & syndrome_odd & column_hit;
  assign double_error = syndrome_nonzero & ~(syndrome_odd & column_hit);

endmodule
