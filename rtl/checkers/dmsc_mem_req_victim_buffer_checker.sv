// Assertions on the victim buffer slot list.
module dmsc_mem_req_victim_buffer_checker #(
    parameter VICTIM_LINES = 4
) (
    input                                                       clk,
    input                                                       rst,
    input                                                       write_valid,
    input                                                       slot_found,
    input                                                       read_enable,
    input [((VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1)-1:0] read_slot,
    input                                                       free_valid,
    input [((VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1)-1:0] free_slot,
    input [                                   VICTIM_LINES-1:0] used_reg
);

  a_write_room :
  assert property (@(posedge clk) disable iff (rst) write_valid |-> slot_found);

  a_read_used :
  assert property (@(posedge clk) disable iff (rst) read_enable |-> used_reg[read_slot]);

  a_free_used :
  assert property (@(posedge clk) disable iff (rst) free_valid |-> used_reg[free_slot]);

endmodule

bind dmsc_mem_req_victim_buffer dmsc_mem_req_victim_buffer_checker #(
    .VICTIM_LINES(VICTIM_LINES)
) u_checker (.*);
