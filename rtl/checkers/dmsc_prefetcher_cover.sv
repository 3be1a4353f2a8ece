// Cover points of the stride detector: confirmed streams and the three kinds of port drop.
`include "dmsc_defs.vh"

module dmsc_prefetcher_cover (
    input       clk,
    input       rst,
    input       enabled,
    input       confirmed,
    input [2:0] push_count_reg,
    input [2:0] push_count,
    input [2:0] queue_count_reg,
    input       head_aged
);

  c_stream_confirmed :
  cover property (@(posedge clk) disable iff (rst) confirmed);

  c_queue_full_drop :
  cover property (@(posedge clk) disable iff (rst) enabled && push_count_reg > push_count);

  c_head_aged_drop :
  cover property (@(posedge clk) disable iff (rst) head_aged);

  c_port_clear_drop :
  cover property (@(posedge clk) disable iff (rst) !enabled && queue_count_reg != '0);

endmodule

bind dmsc_prefetcher dmsc_prefetcher_cover u_cover (.*);
