// Assertions on the error log, whose first record holds until a clear.
`include "dmsc_defs.vh"

module dmsc_error_log_checker #(
    parameter SLICES = 8
) (
    input                                   clk,
    input                                   rst,
    input [SLICES*`DMSC_ERROR_CHANNELS-1:0] slice_error_valid,
    input                                   clear,
    input                                   first_valid_reg,
    input [                           31:0] first_info,
    input [                 `DMSC_LA_W-1:0] first_la,
    input [                            7:0] first_syndrome,
    input                                   overflow,
    input [                           31:0] count_corrected,
    input [                           31:0] count_uncorrected,
    input [                           31:0] count_other
);

  a_first_held :
  assert property (@(posedge clk) disable iff (rst) first_valid_reg && !clear |=>
      first_valid_reg && $stable(
      {first_info, first_la, first_syndrome}
  ));

  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (rst) overflow && !clear |=> overflow);

  a_counts_grow :
  assert property (@(posedge clk) disable iff (rst) !clear |=> count_corrected >= $past(
      count_corrected
  ) && count_uncorrected >= $past(
      count_uncorrected
  ) && count_other >= $past(
      count_other
  ));

  a_clear_empties :
  assert property (@(posedge clk) disable iff (rst) clear |=>
      !first_valid_reg && !overflow && count_corrected == '0 && count_uncorrected == '0 &&
      count_other == '0);

  // Reports of several channels of one slice in one cycle reach the log.
  function automatic bit several_in_a_slice(input [SLICES*`DMSC_ERROR_CHANNELS-1:0] valid);
    several_in_a_slice = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      if ($countones(valid[slice*`DMSC_ERROR_CHANNELS+:`DMSC_ERROR_CHANNELS]) > 1) begin
        several_in_a_slice = 1'b1;
      end
    end
  endfunction

  c_one_slice_channels :
  cover property (@(posedge clk) disable iff (rst) several_in_a_slice(slice_error_valid));

endmodule

bind dmsc_error_log dmsc_error_log_checker #(.SLICES(SLICES)) u_checker (.*);
