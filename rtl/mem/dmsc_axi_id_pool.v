// Free list of AXI IDs, fresh IDs counted out after reset and returned IDs queued.
module dmsc_axi_id_pool #(
    parameter COUNT = 128
) (
    input clk,
    input rst,

    // ALLOCATE
    output                                         m_valid,
    input                                          m_ready,
    output [((COUNT > 1) ? $clog2(COUNT) : 1)-1:0] m_index,

    // RELEASE
    input                                         s_valid,
    input [((COUNT > 1) ? $clog2(COUNT) : 1)-1:0] s_index,

    output [COUNT-1:0] outstanding
);

  localparam INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1;
  localparam FRESH_W = $clog2(COUNT + 1);
  localparam [FRESH_W-1:0] FRESH_LIMIT = COUNT[FRESH_W-1:0];

  // FRESH IDS
  // IDs are handed out in order until each has been used once, so the list needs no
  // initialization pass after reset.
  reg  [FRESH_W-1:0] fresh_reg;
  wire               fresh_available = (fresh_reg != FRESH_LIMIT);
  wire               allocate = m_valid & m_ready;

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg <= {FRESH_W{1'b0}};
    end else if (allocate && fresh_available) begin
      fresh_reg <= fresh_reg + 1'b1;
    end
  end

  // RETURNED IDS
  // At most COUNT IDs are out, so the queue never refuses a release.
  wire                       recycled_valid;
  wire [        INDEX_W-1:0] recycled_index;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       recycled_space;
  wire [$clog2(COUNT+1)-1:0] recycled_level;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(COUNT)
  ) u_recycled (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(recycled_space),
      .s_data (s_index),
      .m_valid(recycled_valid),
      .m_ready(allocate & ~fresh_available),
      .m_data (recycled_index),
      .level  (recycled_level)
  );

  assign m_valid = fresh_available | recycled_valid;
  assign m_index = fresh_available ? fresh_reg[INDEX_W-1:0] : recycled_index;

  // OUTSTANDING IDS
  reg [COUNT-1:0] outstanding_reg;
  integer id;

  always @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= {COUNT{1'b0}};
    end else begin
      for (id = 0; id < COUNT; id = id + 1) begin
        if (allocate && m_index == id[INDEX_W-1:0]) begin
          outstanding_reg[id] <= 1'b1;
        end else if (s_valid && s_index == id[INDEX_W-1:0]) begin
          outstanding_reg[id] <= 1'b0;
        end
      end
    end
  end

  assign outstanding = outstanding_reg;

endmodule
