// Assertions on one tracker entry: passes, snoop counting and bank writes.
`include "dmsc_defs.vh"
module dmsc_tracker_entry_checker #(
    parameter HOSTS  = 16,
    parameter HOST_W = 4
) (
    input             clk,
    input             rst,
    input             valid_reg,
    input             in_pipe,
    input             waiting_reg,
    input             new_reg,
    input             issue,
    input             alloc,
    input             drop,
    input             order,
    input             order_join,
    input             p6_done,
    input             wake,
    input             complete,
    input             dec,
    input             dec_replay,
    input [HOSTS-1:0] dec_snoop_targets,
    input [HOSTS-1:0] targets_reg,
    input             snoop_response,
    input             snoop_bit,
    input [      1:0] bank_reg,
    input             bank_up,
    input             bank_done,
    input             snoop_data_reg,
    input             snoop_data_announced,
    input             refetch_reg,
    input             update_reg,
    input             p6_refetch,
    input             p6_data,
    input             send_data_ready,
    input             send_fill_ready,
    input             probe_reg,
    input             dirty_reg,
    input             ack_last,
    input             wait_reserve_reg,
    input             wake_record_valid,
    input             record_valid_reg,
    input             ack,
    input             close_host,
    input             rsp_sent,
    input             rsp_reg,
    input             rsp_after_reg,
    input             send_rsp_ready,
    input             snoop_done,

    input [         HOST_W-1:0] host_reg,
    input [    `DMSC_RID_W-1:0] rid_reg,
    input [`DMSC_RSPO_OP_W-1:0] rsp_op_reg
);

  // PASSES
  a_issue_when_quiet :
  assert property (@(posedge clk) disable iff (rst) issue |->
      valid_reg && !in_pipe && !waiting_reg);

  // The entry registers an issue before its pipeline flag takes it. The flag it shows must
  // still follow the issue in the next cycle, as if the issue had set it at once.
  logic in_pipe_model;

  always_ff @(posedge clk) begin
    if (rst || alloc || drop) begin
      in_pipe_model <= 1'b0;
    end else if (!complete) begin
      if (issue) in_pipe_model <= 1'b1;
      if (order && order_join) in_pipe_model <= 1'b0;
      if (p6_done) in_pipe_model <= 1'b0;
    end
  end

  a_in_pipe_model :
  assert property (@(posedge clk) disable iff (rst) in_pipe == in_pipe_model);

  a_wake_only_waiting :
  assert property (@(posedge clk) disable iff (rst) wake |-> valid_reg && waiting_reg && !new_reg);

  a_complete_out_of_pipe :
  assert property (@(posedge clk) disable iff (rst) complete |-> !in_pipe && !waiting_reg);

  a_reservation_wakes :
  assert property (@(posedge clk) disable iff (rst) waiting_reg && wait_reserve_reg &&
      wake_record_valid |-> wake);

  // A waiter on a predecessor holds no record of its own, since it copies the predecessor's.
  a_waiter_without_record :
  assert property (@(posedge clk) disable iff (rst) waiting_reg && !wait_reserve_reg |->
      !record_valid_reg);

  // The successor is woken when the CompAck arrives, on the promise of this completion.
  a_ack_last_completes :
  assert property (@(posedge clk) disable iff (rst) ack_last && ack && !close_host |=> complete);

  // REFETCH
  // A refetch keeps the update pass that carries it requested. One that a rewrite pass asks
  // for can come after the read's line reached the buffer or the host.
  a_refetch_pass :
  assert property (@(posedge clk) disable iff (rst) refetch_reg |-> valid_reg && update_reg);

  a_refetch_drops_data :
  assert property (@(posedge clk) disable iff (rst) p6_refetch |-> !p6_data);

  // A read leaves from the line buffer or with its fill, never both.
  a_one_read_source :
  assert property (@(posedge clk) disable iff (rst) !(send_data_ready && send_fill_ready));

  // OVERFLOW PROBE
  // Only sharers are probed, so no data comes back, and the result pass stays requested.
  a_probe_result_pending :
  assert property (@(posedge clk) disable iff (rst) probe_reg |-> update_reg && !dirty_reg);

  // SNOOP COUNT
  // A new snoop phase starts only when the last one has ended, and a response is taken only
  // for a target still pending, so the count can neither be lost nor underflow.
  a_targets_not_overwritten :
  assert property (@(posedge clk) disable iff (rst)
      dec && !dec_replay && dec_snoop_targets != '0 |-> targets_reg == '0 && !snoop_data_reg);

  a_response_to_target :
  assert property (@(posedge clk) disable iff (rst) snoop_response |-> snoop_bit);

  a_one_data_response :
  assert property (@(posedge clk) disable iff (rst) snoop_data_announced |-> !snoop_data_reg);

  // RESPONSES
  a_response_after_snoops :
  assert property (@(posedge clk) disable iff (rst) send_rsp_ready && rsp_after_reg |-> snoop_done);

  // The send unit reads the fields in the cycle after its pick, when the tracker hears of it.
  a_response_fields_held :
  assert property (@(posedge clk) disable iff (rst) rsp_sent |-> rsp_reg && $stable(
      host_reg
  ) && $stable(
      rid_reg
  ) && $stable(
      rsp_op_reg
  ));

  // BANK WRITES
  a_bank_no_underflow :
  assert property (@(posedge clk) disable iff (rst) bank_done |-> bank_reg != 2'd0 || bank_up);

  a_bank_no_overflow :
  assert property (@(posedge clk) disable iff (rst) bank_up && !bank_done |-> bank_reg != 2'd3);

endmodule

bind dmsc_tracker_entry dmsc_tracker_entry_checker #(
    .HOSTS (HOSTS),
    .HOST_W(HOST_W)
) u_checker (.*);
