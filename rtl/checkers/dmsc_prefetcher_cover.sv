// Cover points of the stride detector: confirmed streams and the three kinds of port drop.
`include "dmsc_defs.vh"

module dmsc_prefetcher_cover (
    input       clk,
    input       rst,
    input       enabled,
    input       train,
    input       follow,
    input       confirmed,
    input [2:0] push_count_reg,
    input [2:0] push_count,
    input [2:0] queue_count_reg,
    input       head_aged
);

  c_stream_confirmed :
  cover property (@(posedge clk) disable iff (rst) confirmed);

  // The next access of the same stream arrives while this one is updated
  c_confirmed_back_to_back :
  cover property (@(posedge clk) disable iff (rst) confirmed && train && follow);

  c_queue_full_drop :
  cover property (@(posedge clk) disable iff (rst) enabled && push_count_reg > push_count);

  c_head_age_drop :
  cover property (@(posedge clk) disable iff (rst) head_aged);

  c_clear_full_queue :
  cover property (@(posedge clk) disable iff (rst) !enabled && queue_count_reg == `DMSC_PF_QUEUE);

endmodule

bind dmsc_prefetcher dmsc_prefetcher_cover u_cover (.*);
