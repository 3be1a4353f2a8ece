// Assertions on the FIFO level and handshakes.
module dmsc_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input                       clk,
    input                       rst,
    input                       s_valid,
    input                       s_ready,
    input [          WIDTH-1:0] s_data,
    input                       m_valid,
    input                       m_ready,
    input [          WIDTH-1:0] m_data,
    input [$clog2(DEPTH+1)-1:0] level
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // LEVEL
  a_reset_empty :
  assert property (@(posedge clk) rst |=> (level == 0) && !m_valid && s_ready);

  a_level_bound :
  assert property (@(posedge clk) disable iff (rst) int'(level) <= DEPTH);

  a_level_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> int'(level) == int'($past(
      level
  )) + int'($past(
      push
  )) - int'($past(
      pop
  )));

  // FLAGS
  a_valid_level :
  assert property (@(posedge clk) disable iff (rst) m_valid == (level != 0));

  a_ready_level :
  assert property (@(posedge clk) disable iff (rst) s_ready == (int'(level) != DEPTH));

  // TRACKED ENTRY
  // The next entry pushed while none is tracked is followed to the head, where it must leave
  // with its own data after exactly the entries that were ahead of it.
  localparam LEVEL_W = $clog2(DEPTH + 1);

  logic               tracking;
  logic [LEVEL_W-1:0] ahead;
  logic [  WIDTH-1:0] tracked_data;
  wire                leave = pop && tracking && (ahead == 0);

  always @(posedge clk) begin
    if (rst) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (push && !tracking) begin
      tracking     <= 1'b1;
      ahead        <= level - LEVEL_W'(pop);
      tracked_data <= s_data;
    end else if (leave) begin
      tracking <= 1'b0;
    end else if (pop && tracking) begin
      ahead <= ahead - 1'b1;
    end
  end

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (rst) tracking |-> ahead < level);

  a_tracked_order :
  assert property (@(posedge clk) disable iff (rst) leave |-> m_data === tracked_data);

  // HEAD
  a_head_stable :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

endmodule

bind dmsc_fifo dmsc_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (.*);
