// Assertions on the data array pipeline and the bank write queue.
`include "dmsc_defs.vh"
module dmsc_data_array_checker #(
    parameter CACHE_WAYS        = 4,
    parameter CACHE_SETS        = 64,
    parameter DATA_BANKS        = 8,
    parameter TAG_W             = 8,
    parameter WRITE_QUEUE_DEPTH = 8,
    parameter TAG_GROUPS        = 1
) (
    input                                                   clk,
    input                                                   rst,
    input                                                   s_cmd_valid,
    input                                                   s_cmd_write,
    input [                         $clog2(CACHE_SETS)-1:0] s_cmd_set,
    input [                         $clog2(CACHE_WAYS)-1:0] s_cmd_way,
    input [                                      TAG_W-1:0] s_cmd_tag,
    input                                                   m_rd_valid,
    input [                                      TAG_W-1:0] m_rd_tag,
    input [                                            7:0] m_rd_double,
    input [                               TAG_GROUPS*8-1:0] m_rd_double_group,
    input                                                   s_bwq_valid,
    input                                                   s_bwq_ready,
    input [                         $clog2(CACHE_SETS)-1:0] s_bwq_set,
    input [                         $clog2(CACHE_WAYS)-1:0] s_bwq_way,
    input [                                      TAG_W-1:0] s_bwq_tag,
    input [                                          511:0] s_bwq_data,
    input [                                            7:0] s_bwq_poison,
    input                                                   m_bwq_done_valid,
    input                                                   cmd_valid_reg,
    input                                                   cmd_write_reg,
    input [((DATA_BANKS > 1) ? $clog2(DATA_BANKS) : 1)-1:0] cmd_bank,
    input                                                   queue_valid,
    input                                                   queue_write,
    input [((DATA_BANKS > 1) ? $clog2(DATA_BANKS) : 1)-1:0] queue_bank,
    input [                         $clog2(CACHE_SETS)-1:0] queue_set,
    input [                         $clog2(CACHE_WAYS)-1:0] queue_way,
    input [                                 DATA_BANKS-1:0] bank_hit_reg,
    input [                                 DATA_BANKS-1:0] bank_read_reg
);

  localparam LINE_W = $clog2(CACHE_SETS) + $clog2(CACHE_WAYS);

  // BANK WRITE QUEUE HANDSHAKE
  a_bwq_stable :
  assert property (@(posedge clk) disable iff (rst) s_bwq_valid && !s_bwq_ready |=> s_bwq_valid &&
      $stable(
      {s_bwq_set, s_bwq_way, s_bwq_tag, s_bwq_data, s_bwq_poison}
  ));

  // BANK SHARING
  a_bank_free :
  assert property (@(posedge clk) disable iff (rst) queue_write |-> !(cmd_valid_reg &&
      queue_bank == cmd_bank));

  // BANK COMMAND COPIES
  a_bank_hit_copy :
  assert property (@(posedge clk) disable iff (rst) bank_hit_reg == (cmd_valid_reg ?
      DATA_BANKS'(1) << cmd_bank : '0));

  a_bank_read_copy :
  assert property (@(posedge clk) disable iff (rst) bank_read_reg == (cmd_write_reg ? '0 :
      bank_hit_reg));

  a_bank_idle_used :
  assert property (@(posedge clk) disable iff (rst) queue_valid && !cmd_valid_reg |-> queue_write);

  a_done_follows_write :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> m_bwq_done_valid == $past(
      queue_write
  ));

  // FIXED READ LATENCY
  a_read_latency :
  assert property (@(posedge clk) disable iff (rst) s_cmd_valid && !s_cmd_write |-> ##3 m_rd_valid &&
      m_rd_tag == $past(
      s_cmd_tag, 3
  ));

  a_read_only_from_command :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid |-> $past(
      s_cmd_valid && !s_cmd_write, 3
  ));

  // DOUBLE-BIT FLAGS BY TAG GROUP
  function automatic logic [TAG_GROUPS*8-1:0] double_by_group(
      input logic valid, input logic [TAG_W-1:0] tag, input logic [7:0] double);
    double_by_group = '0;
    for (int group = 0; group < TAG_GROUPS; group++) begin
      if (valid && (TAG_GROUPS == 1 || (int'(tag) >> `DMSC_TRACKER_GROUP_W) == group)) begin
        double_by_group[group*8+:8] = double;
      end
    end
  endfunction

  a_double_group :
  assert property (@(posedge clk) disable iff (rst) m_rd_double_group == double_by_group(
      m_rd_valid, m_rd_tag, m_rd_double
  ));

  // LINE HAZARD
  // The array does not forward queued writes, so the caller must not send a P4 command to
  // a line whose queued write is not yet done.
  logic [LINE_W-1:0] queued_line       [$];
  logic              command_hazard;
  logic              queue_order_error;

  always_comb begin
    command_hazard = 1'b0;
    for (int entry = 0; entry < queued_line.size(); entry++) begin
      if (queued_line[entry] == {s_cmd_set, s_cmd_way} && !(entry == 0 && queue_write)) begin
        command_hazard = 1'b1;
      end
    end
    if (s_bwq_valid && s_bwq_ready && {s_bwq_set, s_bwq_way} == {s_cmd_set, s_cmd_way}) begin
      command_hazard = 1'b1;
    end
    queue_order_error = queue_write &&
        (queued_line.size() == 0 || queued_line[0] != {queue_set, queue_way});
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      queued_line.delete();
    end else begin
      if (queue_write && queued_line.size() != 0) begin
        void'(queued_line.pop_front());
      end
      if (s_bwq_valid && s_bwq_ready) begin
        queued_line.push_back({s_bwq_set, s_bwq_way});
      end
    end
  end

  a_no_line_hazard :
  assert property (@(posedge clk) disable iff (rst) s_cmd_valid |-> !command_hazard);

  a_queue_in_order :
  assert property (@(posedge clk) disable iff (rst) !queue_order_error);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) queued_line.size() <= WRITE_QUEUE_DEPTH);

endmodule

bind dmsc_data_array dmsc_data_array_checker #(
    .CACHE_WAYS       (CACHE_WAYS),
    .CACHE_SETS       (CACHE_SETS),
    .DATA_BANKS       (DATA_BANKS),
    .TAG_W            (TAG_W),
    .WRITE_QUEUE_DEPTH(WRITE_QUEUE_DEPTH),
    .TAG_GROUPS       (TAG_GROUPS)
) u_checker (.*);
