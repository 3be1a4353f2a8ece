// Assertions on the AXI master handshakes, ID use and write ordering.
`include "dmsc_defs.vh"

module dmsc_axi_master_checker #(
    parameter SLICES = 8,
    parameter AXI_READS = 128,
    parameter AXI_WRITES = 128
) (
    input clk,
    input rst,

    input                         s_rd_valid,
    input [ `DMSC_SLICE_ID_W-1:0] s_rd_slice,
    input                         s_wr_valid,
    input                         s_wr_ready,
    input [ `DMSC_SLICE_ID_W-1:0] s_wr_slice,
    input [       `DMSC_LA_W-1:0] s_wr_la,
    input [     `DMSC_LINE_W-1:0] s_wr_data,
    input [`DMSC_LINE_MASK_W-1:0] s_wr_strb,
    input [ `DMSC_LINE_WORDS-1:0] s_wr_poison,

    input                        m_rd_valid,
    input                        m_rd_ready,
    input [`DMSC_SLICE_ID_W-1:0] m_rd_slice,
    input [ `DMSC_MEM_TAG_W-1:0] m_rd_tag,
    input [    `DMSC_LINE_W-1:0] m_rd_data,
    input [`DMSC_LINE_WORDS-1:0] m_rd_poison,
    input                        m_rd_error,
    input                        m_wresp_valid,
    input                        m_wresp_ready,
    input [`DMSC_SLICE_ID_W-1:0] m_wresp_slice,
    input [ `DMSC_MEM_TAG_W-1:0] m_wresp_tag,
    input                        m_wresp_error,

    input                        m_axi_awvalid,
    input                        m_axi_awready,
    input [  `DMSC_AXI_ID_W-1:0] m_axi_awid,
    input [    `DMSC_ADDR_W-1:0] m_axi_awaddr,
    input [                 7:0] m_axi_awlen,
    input [                 2:0] m_axi_awsize,
    input [                 1:0] m_axi_awburst,
    input                        m_axi_wvalid,
    input                        m_axi_wready,
    input [`DMSC_AXI_DATA_W-1:0] m_axi_wdata,
    input [`DMSC_AXI_STRB_W-1:0] m_axi_wstrb,
    input                        m_axi_wlast,
    input [`DMSC_AXI_USER_W-1:0] m_axi_wuser,
    input                        m_axi_bvalid,
    input                        m_axi_bready,
    input [  `DMSC_AXI_ID_W-1:0] m_axi_bid,
    input                        m_axi_arvalid,
    input                        m_axi_arready,
    input [  `DMSC_AXI_ID_W-1:0] m_axi_arid,
    input [    `DMSC_ADDR_W-1:0] m_axi_araddr,
    input [                 7:0] m_axi_arlen,
    input [                 2:0] m_axi_arsize,
    input [                 1:0] m_axi_arburst,
    input                        m_axi_rvalid,
    input                        m_axi_rready,
    input [  `DMSC_AXI_ID_W-1:0] m_axi_rid,
    input                        m_axi_rlast,

    input error_read,
    input error_write,
    input error_prefetch
);

  localparam IDS = 1 << `DMSC_AXI_ID_W;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // HANDSHAKES TOWARD MEMORY
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wuser}
  ));

  a_single_beat :
  assert property (@(posedge clk) disable iff (rst)
      (m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_arsize == `DMSC_AXI_SIZE_LINE &&
      m_axi_arburst == `DMSC_AXI_BURST_INCR && m_axi_araddr[`DMSC_OFFSET_W-1:0] == '0) and
      (m_axi_awvalid |-> m_axi_awlen == 8'd0 && m_axi_awsize == `DMSC_AXI_SIZE_LINE &&
      m_axi_awburst == `DMSC_AXI_BURST_INCR && m_axi_awaddr[`DMSC_OFFSET_W-1:0] == '0) and
      (m_axi_wvalid |-> m_axi_wlast));

  a_rlast :
  assert property (@(posedge clk) disable iff (rst) m_axi_rvalid |-> m_axi_rlast);

  // Idle in every cycle of a reset and in the first cycle after it
  wire axi_idle = !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid;

  a_idle_in_reset :
  assert property (@(posedge clk) rst |-> axi_idle ##1 axi_idle);

  a_no_return_ready_in_reset :
  assert property (@(posedge clk) rst |-> !m_axi_rready && !m_axi_bready);

  // HANDSHAKES TOWARD THE CROSSBAR
  a_read_return_stable :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid && !m_rd_ready |=>
      m_rd_valid && $stable(
      {m_rd_slice, m_rd_tag, m_rd_data, m_rd_poison, m_rd_error}
  ));

  a_write_response_stable :
  assert property (@(posedge clk) disable iff (rst) m_wresp_valid && !m_wresp_ready |=>
      m_wresp_valid && $stable(
      {m_wresp_slice, m_wresp_tag, m_wresp_error}
  ));

  a_slice_in_range :
  assert property (@(posedge clk) disable iff (rst)
      (s_rd_valid |-> int'(s_rd_slice) < SLICES) and (s_wr_valid |-> int'(s_wr_slice) < SLICES) and
      (m_rd_valid |-> int'(m_rd_slice) < SLICES) and (m_wresp_valid |-> int'(m_wresp_slice) < SLICES));

  a_error_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst) !(error_read && error_write));

  a_prefetch_flag_on_read :
  assert property (@(posedge clk) disable iff (rst) error_prefetch |-> error_read);

  // ID USE
  logic [IDS-1:0] read_outstanding;
  logic [IDS-1:0] write_outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_outstanding  <= '0;
      write_outstanding <= '0;
    end else begin
      if (ar_fire) read_outstanding[m_axi_arid] <= 1'b1;
      if (r_fire) read_outstanding[m_axi_rid] <= 1'b0;
      if (aw_fire) write_outstanding[m_axi_awid] <= 1'b1;
      if (b_fire) write_outstanding[m_axi_bid] <= 1'b0;
    end
  end

  a_read_id_free :
  assert property (@(posedge clk) disable iff (rst) ar_fire |->
      !read_outstanding[m_axi_arid] && int'(m_axi_arid) < AXI_READS);

  a_write_id_free :
  assert property (@(posedge clk) disable iff (rst) aw_fire |->
      !write_outstanding[m_axi_awid] && int'(m_axi_awid) < AXI_WRITES);

  a_read_return_outstanding :
  assert property (@(posedge clk) disable iff (rst) r_fire |-> read_outstanding[m_axi_rid]);

  a_write_response_outstanding :
  assert property (@(posedge clk) disable iff (rst) b_fire |-> write_outstanding[m_axi_bid]);

  // W ORDER
  // Each channel carries the writes in the order they were taken from the crossbar, so
  // the n-th beat belongs to the n-th address whichever of the two is taken first.
  localparam W_BEAT_W = `DMSC_LINE_W + `DMSC_LINE_MASK_W + `DMSC_LINE_WORDS;

  logic [`DMSC_LA_W-1:0] aw_owed        [$];
  logic [  W_BEAT_W-1:0] w_owed         [$];
  logic                  aw_order_error;
  logic                  w_order_error;

  always_comb begin
    aw_order_error = aw_fire &&
        (aw_owed.size() == 0 || aw_owed[0] != m_axi_awaddr[`DMSC_ADDR_W-1:`DMSC_OFFSET_W]);
    w_order_error = w_fire &&
        (w_owed.size() == 0 || w_owed[0] != {m_axi_wdata, m_axi_wstrb, m_axi_wuser});
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_owed.delete();
      w_owed.delete();
    end else begin
      if (aw_fire && aw_owed.size() != 0) begin
        void'(aw_owed.pop_front());
      end
      if (w_fire && w_owed.size() != 0) begin
        void'(w_owed.pop_front());
      end
      if (s_wr_valid && s_wr_ready) begin
        aw_owed.push_back(s_wr_la);
        w_owed.push_back({s_wr_data, s_wr_strb, s_wr_poison});
      end
    end
  end

  a_aw_in_order :
  assert property (@(posedge clk) disable iff (rst) !aw_order_error);

  a_w_in_order :
  assert property (@(posedge clk) disable iff (rst) !w_order_error);

  // The address of the beat's write has not been taken yet.
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (rst)
      w_fire && !aw_fire && aw_owed.size() >= w_owed.size());

  // PROGRESS
  c_read_round_trip :
  cover property (@(posedge clk) disable iff (rst) r_fire && m_rd_valid && m_rd_ready);

endmodule

bind dmsc_axi_master dmsc_axi_master_checker #(
    .SLICES(SLICES),
    .AXI_READS(AXI_READS),
    .AXI_WRITES(AXI_WRITES)
) u_checker (.*);
