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
    input [FAILED_TABLE-1:0] valid_reg,
    input                    whole_valid,
    input [            41:0] whole_la,
    input [            41:0] hit_la,
    input                    hit_failed,
    input                    spill
);

  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (rst) overflow_reg && !release_all |=> overflow_reg);

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (rst) $rose(overflow_reg) |-> $past(valid_reg) == '1);

  a_release_clears :
  assert property (@(posedge clk) release_all |=> valid_reg == '0 && !overflow_reg);

  // A failure that arrives with a host's whole-line write of its line is older than the write.
  a_failed_poisons :
  assert property (@(posedge clk) disable iff (rst || release_all) add_valid && !clear_valid &&
      !(whole_valid && whole_la == update_la) ##1 lookup_la == $past(
      update_la
  ) |-> lookup_poison);

  // WHOLE-LINE HOST WRITES
  // From the cycle after a host's whole-line write, a hit on its line is no longer poisoned,
  // and a read from memory is poisoned only by the overflow flag.
  a_whole_clears_hit :
  assert property (@(posedge clk) disable iff (rst) whole_valid ##1 hit_la == $past(
      whole_la
  ) |-> !hit_failed);

  a_whole_clears_lookup :
  assert property (@(posedge clk) disable iff (rst) whole_valid ##1 lookup_la == $past(
      whole_la
  ) && !overflow_reg && !spill |-> !lookup_poison);

  // The update stage holds one address, so an add and a clear never arrive together.
  a_one_update :
  assert property (@(posedge clk) disable iff (rst) !(add_valid && clear_valid));

  a_overflow_poisons :
  assert property (@(posedge clk) disable iff (rst) overflow_reg |-> lookup_poison);

endmodule

bind dmsc_mem_req_failed_table dmsc_mem_req_failed_table_checker #(
    .FAILED_TABLE(FAILED_TABLE)
) u_checker (.*);
