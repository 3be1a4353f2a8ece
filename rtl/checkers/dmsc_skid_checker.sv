// Assertions on the register slice handshakes.
module dmsc_skid_checker #(
    parameter WIDTH = 8
) (
    input             clk,
    input             rst,
    input             s_valid,
    input             s_ready,
    input [WIDTH-1:0] s_data,
    input             m_valid,
    input             m_ready,
    input [WIDTH-1:0] m_data
);

  localparam CAPACITY = 2;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // REFERENCE COUNT
  logic [1:0] count;

  always @(posedge clk) begin
    if (rst) begin
      count <= '0;
    end else begin
      count <= count + 2'(push) - 2'(pop);
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= CAPACITY);

  a_valid_count :
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != 0));

  a_ready_count :
  assert property (@(posedge clk) disable iff (rst) s_ready == (count != CAPACITY));

  // TRACKED ENTRY
  logic             tracking;
  logic [      1:0] ahead;
  logic [WIDTH-1:0] tracked_data;
  wire              leave = pop && tracking && (ahead == 0);

  always @(posedge clk) begin
    if (rst) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (push && !tracking) begin
      tracking     <= 1'b1;
      ahead        <= count - 2'(pop);
      tracked_data <= s_data;
    end else if (leave) begin
      tracking <= 1'b0;
    end else if (pop && tracking) begin
      ahead <= ahead - 1'b1;
    end
  end

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (rst) tracking |-> ahead < count);

  a_tracked_order :
  assert property (@(posedge clk) disable iff (rst) leave |-> m_data === tracked_data);

  // HANDSHAKES
  a_reset_empty :
  assert property (@(posedge clk) rst |=> !m_valid && s_ready);

  a_accept_shows :
  assert property (@(posedge clk) disable iff (rst) s_valid && s_ready |=> m_valid);

  a_output_stable :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  // Ready drops only while the output is stalled, which bounds the slice at two entries.
  a_ready_drop :
  assert property (@(posedge clk) disable iff (rst) $fell(s_ready) |-> m_valid && !$past(m_ready));

endmodule

bind dmsc_skid dmsc_skid_checker #(.WIDTH(WIDTH)) u_checker (.*);
