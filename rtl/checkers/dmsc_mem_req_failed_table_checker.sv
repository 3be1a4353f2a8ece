// Assertions on the failed-write table and its overflow flag.
module dmsc_mem_req_failed_table_checker #(
    parameter FAILED_TABLE = 4
) (
    input                    clk,
    input                    rst,
    input                    release_all,
    input                    add_valid,
    input                    clear_valid,
    input [            41:0] update_la,
    input [            41:0] lookup_la,
    input                    lookup_poison,
    input                    overflow_reg,
    input [FAILED_TABLE-1:0] valid_reg
);

  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (rst) overflow_reg && !release_all |=> overflow_reg);

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (rst) $rose(overflow_reg) |-> $past(valid_reg) == '1);

  a_release_clears :
  assert property (@(posedge clk) release_all |=> valid_reg == '0 && !overflow_reg);

  a_failed_poisons :
  assert property (@(posedge clk) disable iff (rst || release_all) add_valid && !clear_valid ##1
      lookup_la == $past(
      update_la
  ) |-> lookup_poison);

  // The update stage holds one address, so an add and a clear never arrive together.
  a_one_update :
  assert property (@(posedge clk) disable iff (rst) !(add_valid && clear_valid));

  a_overflow_poisons :
  assert property (@(posedge clk) disable iff (rst) overflow_reg |-> lookup_poison);

endmodule

bind dmsc_mem_req_failed_table dmsc_mem_req_failed_table_checker #(
    .FAILED_TABLE(FAILED_TABLE)
) u_checker (.*);
