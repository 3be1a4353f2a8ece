// Reference count and one tracked entry for the proofs of the flow-through queues.
module queue_reference #(
    parameter CAPACITY = 4,
    parameter COUNT_W  = 4,
    parameter CHECK_W  = 4
) (
    input                clk,
    input                rst,
    input                started,
    input                push,
    input                pop,
    input                choose,
    input  [CHECK_W-1:0] s_data,
    input  [CHECK_W-1:0] m_data,
    input                s_ready,
    input                m_valid,
    output [COUNT_W-1:0] count
);

  // REFERENCE COUNT
  reg [COUNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  assign count = count_reg;

  // TRACKED ENTRY
  reg                tracking;
  reg  [COUNT_W-1:0] ahead;  // entries to leave before the tracked one
  reg  [CHECK_W-1:0] tracked_data;
  wire               start = push & choose & ~tracking;
  wire               leave = pop & tracking & (ahead == {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      tracking <= 1'b0;
      ahead    <= {COUNT_W{1'b0}};
    end else if (start) begin
      tracking     <= 1'b1;
      ahead        <= count_reg - {{(COUNT_W - 1) {1'b0}}, pop};
      tracked_data <= s_data;
    end else if (leave) begin
      tracking <= 1'b0;
    end else if (pop && tracking) begin
      ahead <= ahead - 1'b1;
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started && !rst) begin
      a_no_overflow : assert (count_reg <= CAPACITY);
      a_valid : assert (m_valid == (count_reg != 0));
      a_ready : assert (s_ready == (count_reg != CAPACITY));
      a_ahead : assert (!tracking || ahead < count_reg);
      a_order : assert (!leave || m_data == tracked_data);
    end
  end

endmodule
