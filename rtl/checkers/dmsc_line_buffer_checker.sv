// Assertions on the line buffer ports and the bank write queues.
module dmsc_line_buffer_checker (
    input clk,
    input rst,
    input p7_write,
    input p6_read,
    input dat_wins,
    input fill_wins,
    input feed_go,
    input send_go,
    input p7_bwq_valid,
    input update_queue_ready,
    input fill_push,
    input feed_data_reg,
    input fill_queue_ready
);

  // PORTS
  a_one_writer :
  assert property (@(posedge clk) disable iff (rst) $onehot0({p7_write, dat_wins, fill_wins}));

  a_one_reader :
  assert property (@(posedge clk) disable iff (rst) $onehot0({p6_read, feed_go, send_go}));

  // BANK WRITE QUEUES
  // Update space is reserved at P0 and fill space is checked before a push, so no line is lost.
  a_update_space :
  assert property (@(posedge clk) disable iff (rst) p7_bwq_valid |-> update_queue_ready);

  a_fill_space :
  assert property (@(posedge clk) disable iff (rst) fill_push || feed_data_reg |-> fill_queue_ready);

  a_one_fill_push :
  assert property (@(posedge clk) disable iff (rst) !(fill_push && feed_data_reg));

endmodule

bind dmsc_line_buffer dmsc_line_buffer_checker u_checker (.*);
