// AXI4 master of one memory port, single-beat line reads and writes returned out of order.
`include "dmsc_defs.vh"

module dmsc_axi_master #(
    parameter SLICES = 8,
    parameter AXI_READS = 128,
    parameter AXI_WRITES = 128
) (
    input clk,
    input rst,

    // READS FROM THE CROSSBAR
    input                         s_rd_valid,
    output                        s_rd_ready,
    input  [`DMSC_SLICE_ID_W-1:0] s_rd_slice,
    input  [ `DMSC_MEM_TAG_W-1:0] s_rd_tag,
    input  [      `DMSC_LA_W-1:0] s_rd_la,
    input                         s_rd_prefetch,

    // READ RETURNS TO THE CROSSBAR
    output                        m_rd_valid,
    input                         m_rd_ready,
    output [`DMSC_SLICE_ID_W-1:0] m_rd_slice,
    output [ `DMSC_MEM_TAG_W-1:0] m_rd_tag,
    output [    `DMSC_LINE_W-1:0] m_rd_data,
    output [`DMSC_LINE_WORDS-1:0] m_rd_poison,
    output                        m_rd_error,

    // WRITES FROM THE CROSSBAR
    input                          s_wr_valid,
    output                         s_wr_ready,
    input  [ `DMSC_SLICE_ID_W-1:0] s_wr_slice,
    input  [  `DMSC_MEM_TAG_W-1:0] s_wr_tag,
    input  [       `DMSC_LA_W-1:0] s_wr_la,
    input  [     `DMSC_LINE_W-1:0] s_wr_data,
    input  [`DMSC_LINE_MASK_W-1:0] s_wr_strb,
    input  [ `DMSC_LINE_WORDS-1:0] s_wr_poison,

    // WRITE RESPONSES TO THE CROSSBAR
    output                        m_wresp_valid,
    input                         m_wresp_ready,
    output [`DMSC_SLICE_ID_W-1:0] m_wresp_slice,
    output [ `DMSC_MEM_TAG_W-1:0] m_wresp_tag,
    output                        m_wresp_error,

    // AXI WRITE ADDRESS
    output                      m_axi_awvalid,
    input                       m_axi_awready,
    output [`DMSC_AXI_ID_W-1:0] m_axi_awid,
    output [  `DMSC_ADDR_W-1:0] m_axi_awaddr,
    output [               7:0] m_axi_awlen,
    output [               2:0] m_axi_awsize,
    output [               1:0] m_axi_awburst,

    // AXI WRITE DATA
    output                        m_axi_wvalid,
    input                         m_axi_wready,
    output [`DMSC_AXI_DATA_W-1:0] m_axi_wdata,
    output [`DMSC_AXI_STRB_W-1:0] m_axi_wstrb,
    output                        m_axi_wlast,
    output [`DMSC_AXI_USER_W-1:0] m_axi_wuser,

    // AXI WRITE RESPONSE
    input                       m_axi_bvalid,
    output                      m_axi_bready,
    input  [`DMSC_AXI_ID_W-1:0] m_axi_bid,
    // Bit 1 alone marks SLVERR and DECERR, which are handled alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  [               1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI READ ADDRESS
    output                      m_axi_arvalid,
    input                       m_axi_arready,
    output [`DMSC_AXI_ID_W-1:0] m_axi_arid,
    output [  `DMSC_ADDR_W-1:0] m_axi_araddr,
    output [               7:0] m_axi_arlen,
    output [               2:0] m_axi_arsize,
    output [               1:0] m_axi_arburst,

    // AXI READ DATA
    input                         m_axi_rvalid,
    output                        m_axi_rready,
    input  [  `DMSC_AXI_ID_W-1:0] m_axi_rid,
    input  [`DMSC_AXI_DATA_W-1:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [                 1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Every burst is one beat, so RLAST carries nothing new. The checker asserts it.
    /* verilator lint_off UNUSEDSIGNAL */
    input                         m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [`DMSC_AXI_USER_W-1:0] m_axi_ruser,

    // ERROR PULSES
    output                  error_read,
    output                  error_write,
    output [`DMSC_LA_W-1:0] error_la,
    output                  error_prefetch  // with error_read, the read was a prefetch
);

  localparam READ_INDEX_W = (AXI_READS > 1) ? $clog2(AXI_READS) : 1;
  localparam WRITE_INDEX_W = (AXI_WRITES > 1) ? $clog2(AXI_WRITES) : 1;
  localparam SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam ENTRY_W = SLICE_W + `DMSC_MEM_TAG_W + `DMSC_LA_W;  // ID table entry
  localparam READ_ENTRY_W = 1 + ENTRY_W;  // with the prefetch flag
  localparam RETURN_DEPTH = 4;  // covers the loop from RREADY to the crossbar pop
  localparam WRITE_DEPTH = 4;  // W beats not yet taken
  localparam READ_DATA_W = `DMSC_LINE_W + `DMSC_LINE_WORDS + 1;
  localparam META_W = 1 + SLICE_W + `DMSC_MEM_TAG_W;
  localparam W_BEAT_W = `DMSC_LINE_W + `DMSC_LINE_MASK_W + `DMSC_LINE_WORDS;
  localparam [`DMSC_AXI_ID_W:0] READ_LIMIT = AXI_READS[`DMSC_AXI_ID_W:0];
  localparam [`DMSC_AXI_ID_W:0] WRITE_LIMIT = AXI_WRITES[`DMSC_AXI_ID_W:0];

  // ===========================================================================================
  // READ ISSUE
  // ===========================================================================================
  wire                    read_id_valid;
  wire [READ_INDEX_W-1:0] read_id;
  wire [   AXI_READS-1:0] read_outstanding;
  wire                    ar_space;
  wire                    read_accept = s_rd_valid & s_rd_ready;

  wire                    read_release;
  wire [READ_INDEX_W-1:0] read_release_id;

  assign s_rd_ready = read_id_valid & ar_space & ~rst;

  dmsc_axi_id_pool #(
      .COUNT(AXI_READS)
  ) u_read_ids (
      .clk        (clk),
      .rst        (rst),
      .m_valid    (read_id_valid),
      .m_ready    (read_accept),
      .m_index    (read_id),
      .s_valid    (read_release),
      .s_index    (read_release_id),
      .outstanding(read_outstanding)
  );

  // Slice indices stop below SLICES, so the upper bits of the field are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DMSC_SLICE_ID_W-1:0] read_slice_field = s_rd_slice;
  wire [`DMSC_SLICE_ID_W-1:0] write_slice_field = s_wr_slice;
  /* verilator lint_on UNUSEDSIGNAL */

  // READ ID TABLE
  wire                        read_lookup;
  wire [    READ_ENTRY_W-1:0] read_entry;

  dmsc_ram_1r1w #(
      .WIDTH(READ_ENTRY_W),
      .DEPTH(AXI_READS)
  ) u_read_table (
      .clk          (clk),
      .read_enable  (read_lookup),
      .read_address (m_axi_rid[READ_INDEX_W-1:0]),
      .read_data    (read_entry),
      .write_enable (read_accept),
      .write_address(read_id),
      .write_data   ({s_rd_prefetch, read_slice_field[SLICE_W-1:0], s_rd_tag, s_rd_la})
  );

  // AR CHANNEL
  // The AXI valids are masked while rst is high, because the registers behind them clear
  // only at the edge that samples it.
  wire                    ar_valid;
  wire [READ_INDEX_W-1:0] ar_id;
  wire [  `DMSC_LA_W-1:0] ar_la;

  dmsc_skid #(
      .WIDTH(READ_INDEX_W + `DMSC_LA_W)
  ) u_ar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_accept),
      .s_ready(ar_space),
      .s_data ({read_id, s_rd_la}),
      .m_valid(ar_valid),
      .m_ready(m_axi_arready),
      .m_data ({ar_id, ar_la})
  );

  assign m_axi_arvalid = ar_valid & ~rst;
  assign m_axi_arid = {{(`DMSC_AXI_ID_W - READ_INDEX_W) {1'b0}}, ar_id};
  assign m_axi_araddr = {ar_la, {`DMSC_OFFSET_W{1'b0}}};
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = `DMSC_AXI_SIZE_LINE;
  assign m_axi_arburst = `DMSC_AXI_BURST_INCR;

  // ===========================================================================================
  // READ RETURN
  // ===========================================================================================
  // The beat goes into the data queue at once, and its table entry follows a cycle later
  // into the meta queue. Both pop together.
  wire read_data_space;
  wire read_error_stall;
  wire r_fire = m_axi_rvalid & m_axi_rready;
  wire r_fault = m_axi_rresp[1];  // SLVERR or DECERR
  wire read_pop;

  assign m_axi_rready = read_data_space & ~read_error_stall & ~rst;
  assign read_lookup  = r_fire;

  reg                      r1_valid_reg;
  reg [`DMSC_AXI_ID_W-1:0] r1_id_reg;
  reg                      r1_fault_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
      r1_fault_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r_fire;
      r1_fault_reg <= r_fire & r_fault;
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      r1_id_reg <= m_axi_rid;
    end
  end

  // A beat whose ID is not outstanding, such as one left over from before a reset, is
  // dropped at the queue head.
  wire r1_known = ({1'b0, r1_id_reg} < READ_LIMIT) & read_outstanding[r1_id_reg[READ_INDEX_W-1:0]];
  wire r1_prefetch;
  wire [SLICE_W-1:0] r1_slice;
  wire [`DMSC_MEM_TAG_W-1:0] r1_tag;
  wire [`DMSC_LA_W-1:0] r1_la;

  assign {r1_prefetch, r1_slice, r1_tag, r1_la} = read_entry;
  assign read_release    = r1_valid_reg & r1_known;
  assign read_release_id = r1_id_reg[READ_INDEX_W-1:0];

  wire read_data_valid;
  wire [`DMSC_LINE_W-1:0] read_data_head;
  wire [`DMSC_LINE_WORDS-1:0] read_poison_head;
  wire read_error_head;
  wire read_meta_valid;
  wire read_drop_head;
  wire [SLICE_W-1:0] read_slice_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(RETURN_DEPTH+1)-1:0] read_data_level;
  wire [$clog2(RETURN_DEPTH+1)-1:0] read_meta_level;
  wire read_meta_space;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_fifo #(
      .WIDTH(READ_DATA_W),
      .DEPTH(RETURN_DEPTH)
  ) u_read_data (
      .clk    (clk),
      .rst    (rst),
      .s_valid(r_fire),
      .s_ready(read_data_space),
      .s_data ({m_axi_rdata, r_fault ? {`DMSC_LINE_WORDS{1'b1}} : m_axi_ruser, r_fault}),
      .m_valid(read_data_valid),
      .m_ready(read_pop),
      .m_data ({read_data_head, read_poison_head, read_error_head}),
      .level  (read_data_level)
  );

  dmsc_fifo #(
      .WIDTH(META_W),
      .DEPTH(RETURN_DEPTH)
  ) u_read_meta (
      .clk    (clk),
      .rst    (rst),
      .s_valid(r1_valid_reg),
      .s_ready(read_meta_space),
      .s_data ({~r1_known, r1_slice, r1_tag}),
      .m_valid(read_meta_valid),
      .m_ready(read_pop),
      .m_data ({read_drop_head, read_slice_head, m_rd_tag}),
      .level  (read_meta_level)
  );

  // The beat always reaches its queue a cycle ahead of its entry.
  wire read_head_valid = read_meta_valid & read_data_valid;

  assign read_pop    = read_head_valid & (read_drop_head | m_rd_ready);
  assign m_rd_valid  = read_head_valid & ~read_drop_head;
  assign m_rd_slice  = {{(`DMSC_SLICE_ID_W - SLICE_W) {1'b0}}, read_slice_head};
  assign m_rd_data   = read_data_head;
  assign m_rd_poison = read_poison_head;
  assign m_rd_error  = read_error_head;

  // ===========================================================================================
  // WRITE ISSUE
  // ===========================================================================================
  wire                     write_id_valid;
  wire [WRITE_INDEX_W-1:0] write_id;
  wire [   AXI_WRITES-1:0] write_outstanding;
  wire                     aw_space;
  wire                     w_space;
  wire                     write_accept = s_wr_valid & s_wr_ready;

  wire                     write_release;
  wire [WRITE_INDEX_W-1:0] write_release_id;

  assign s_wr_ready = write_id_valid & aw_space & w_space & ~rst;

  dmsc_axi_id_pool #(
      .COUNT(AXI_WRITES)
  ) u_write_ids (
      .clk        (clk),
      .rst        (rst),
      .m_valid    (write_id_valid),
      .m_ready    (write_accept),
      .m_index    (write_id),
      .s_valid    (write_release),
      .s_index    (write_release_id),
      .outstanding(write_outstanding)
  );

  // WRITE ID TABLE
  // The address stays with the ID so that a BRESP error can be logged with it.
  wire               b_fire;
  wire [ENTRY_W-1:0] write_entry;

  dmsc_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(AXI_WRITES)
  ) u_write_table (
      .clk          (clk),
      .read_enable  (b_fire),
      .read_address (m_axi_bid[WRITE_INDEX_W-1:0]),
      .read_data    (write_entry),
      .write_enable (write_accept),
      .write_address(write_id),
      .write_data   ({write_slice_field[SLICE_W-1:0], s_wr_tag, s_wr_la})
  );

  // AW CHANNEL
  wire                     aw_valid;
  wire [WRITE_INDEX_W-1:0] aw_id;
  wire [   `DMSC_LA_W-1:0] aw_la;

  dmsc_skid #(
      .WIDTH(WRITE_INDEX_W + `DMSC_LA_W)
  ) u_aw (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write_accept),
      .s_ready(aw_space),
      .s_data ({write_id, s_wr_la}),
      .m_valid(aw_valid),
      .m_ready(m_axi_awready),
      .m_data ({aw_id, aw_la})
  );

  assign m_axi_awvalid = aw_valid & ~rst;
  assign m_axi_awid = {{(`DMSC_AXI_ID_W - WRITE_INDEX_W) {1'b0}}, aw_id};
  assign m_axi_awaddr = {aw_la, {`DMSC_OFFSET_W{1'b0}}};
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = `DMSC_AXI_SIZE_LINE;
  assign m_axi_awburst = `DMSC_AXI_BURST_INCR;

  // W CHANNEL
  // A write enters the AW slice and the W queue in the same cycle and both leave in
  // order, so the beats keep the order of their addresses. Either channel may go first.
  wire                             w_head_valid;
  wire                             w_fire = m_axi_wvalid & m_axi_wready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(WRITE_DEPTH+1)-1:0] w_level;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_fifo #(
      .WIDTH(W_BEAT_W),
      .DEPTH(WRITE_DEPTH)
  ) u_w (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write_accept),
      .s_ready(w_space),
      .s_data ({s_wr_data, s_wr_strb, s_wr_poison}),
      .m_valid(w_head_valid),
      .m_ready(w_fire),
      .m_data ({m_axi_wdata, m_axi_wstrb, m_axi_wuser}),
      .level  (w_level)
  );

  assign m_axi_wvalid = w_head_valid & ~rst;
  assign m_axi_wlast  = 1'b1;

  // ===========================================================================================
  // WRITE RESPONSE
  // ===========================================================================================
  wire resp_status_space;
  wire write_error_stall;
  wire b_fault = m_axi_bresp[1];
  wire resp_pop;

  assign m_axi_bready = resp_status_space & ~write_error_stall & ~rst;
  assign b_fire       = m_axi_bvalid & m_axi_bready;

  reg                      b1_valid_reg;
  reg [`DMSC_AXI_ID_W-1:0] b1_id_reg;
  reg                      b1_fault_reg;

  always @(posedge clk) begin
    if (rst) begin
      b1_valid_reg <= 1'b0;
      b1_fault_reg <= 1'b0;
    end else begin
      b1_valid_reg <= b_fire;
      b1_fault_reg <= b_fire & b_fault;
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      b1_id_reg <= m_axi_bid;
    end
  end

  wire b1_known = ({1'b0, b1_id_reg} < WRITE_LIMIT) & write_outstanding[b1_id_reg[WRITE_INDEX_W-1:0]];
  wire [SLICE_W-1:0] b1_slice;
  wire [`DMSC_MEM_TAG_W-1:0] b1_tag;
  wire [`DMSC_LA_W-1:0] b1_la;

  assign {b1_slice, b1_tag, b1_la} = write_entry;
  assign write_release    = b1_valid_reg & b1_known;
  assign write_release_id = b1_id_reg[WRITE_INDEX_W-1:0];

  wire resp_meta_valid;
  wire resp_drop_head;
  wire [SLICE_W-1:0] resp_slice_head;
  wire resp_status_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire resp_meta_space;
  wire [$clog2(RETURN_DEPTH+1)-1:0] resp_status_level;
  wire [$clog2(RETURN_DEPTH+1)-1:0] resp_meta_level;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_fifo #(
      .WIDTH(1),
      .DEPTH(RETURN_DEPTH)
  ) u_resp_status (
      .clk    (clk),
      .rst    (rst),
      .s_valid(b_fire),
      .s_ready(resp_status_space),
      .s_data (b_fault),
      .m_valid(resp_status_valid),
      .m_ready(resp_pop),
      .m_data (m_wresp_error),
      .level  (resp_status_level)
  );

  dmsc_fifo #(
      .WIDTH(META_W),
      .DEPTH(RETURN_DEPTH)
  ) u_resp_meta (
      .clk    (clk),
      .rst    (rst),
      .s_valid(b1_valid_reg),
      .s_ready(resp_meta_space),
      .s_data ({~b1_known, b1_slice, b1_tag}),
      .m_valid(resp_meta_valid),
      .m_ready(resp_pop),
      .m_data ({resp_drop_head, resp_slice_head, m_wresp_tag}),
      .level  (resp_meta_level)
  );

  wire resp_head_valid = resp_meta_valid & resp_status_valid;

  assign resp_pop      = resp_head_valid & (resp_drop_head | m_wresp_ready);
  assign m_wresp_valid = resp_head_valid & ~resp_drop_head;
  assign m_wresp_slice = {{(`DMSC_SLICE_ID_W - SLICE_W) {1'b0}}, resp_slice_head};

  // ===========================================================================================
  // ERROR REPORT
  // ===========================================================================================
  // One address leaves per cycle. A read and a write error in the same cycle are reported
  // in turn, and each channel stops taking beats while its own report waits.
  wire                  read_event = r1_valid_reg & r1_known & r1_fault_reg;
  wire                  write_event = b1_valid_reg & b1_known & b1_fault_reg;

  reg                   read_held_reg;
  reg  [`DMSC_LA_W-1:0] read_held_la_reg;
  reg                   write_held_reg;
  reg  [`DMSC_LA_W-1:0] write_held_la_reg;
  reg                   prefer_write_reg;
  reg                   error_read_reg;
  reg                   error_write_reg;
  reg  [`DMSC_LA_W-1:0] error_la_reg;

  wire                  read_pending = read_held_reg | read_event;
  wire                  write_pending = write_held_reg | write_event;
  wire [`DMSC_LA_W-1:0] read_pending_la = read_held_reg ? read_held_la_reg : r1_la;
  wire [`DMSC_LA_W-1:0] write_pending_la = write_held_reg ? write_held_la_reg : b1_la;
  wire                  report_write = write_pending & (~read_pending | prefer_write_reg);
  wire                  report_read = read_pending & ~report_write;

  assign read_error_stall  = read_held_reg | r1_fault_reg;
  assign write_error_stall = write_held_reg | b1_fault_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_held_reg    <= 1'b0;
      write_held_reg   <= 1'b0;
      prefer_write_reg <= 1'b0;
      error_read_reg   <= 1'b0;
      error_write_reg  <= 1'b0;
    end else begin
      read_held_reg   <= read_pending & ~report_read;
      write_held_reg  <= write_pending & ~report_write;
      error_read_reg  <= report_read;
      error_write_reg <= report_write;
      if (read_pending && write_pending) begin
        prefer_write_reg <= ~report_write;
      end
    end
  end

  always @(posedge clk) begin
    if (read_event) begin
      read_held_la_reg <= r1_la;
    end
    if (write_event) begin
      write_held_la_reg <= b1_la;
    end
    if (report_read || report_write) begin
      error_la_reg <= report_write ? write_pending_la : read_pending_la;
    end
  end

  // PREFETCH FLAG
  reg  read_held_prefetch_reg;
  reg  error_prefetch_reg;

  wire read_pending_prefetch = read_held_reg ? read_held_prefetch_reg : r1_prefetch;

  always @(posedge clk) begin
    if (rst) begin
      error_prefetch_reg <= 1'b0;
    end else begin
      error_prefetch_reg <= report_read & read_pending_prefetch;
    end
  end

  always @(posedge clk) begin
    if (read_event) begin
      read_held_prefetch_reg <= r1_prefetch;
    end
  end

  assign error_read     = error_read_reg;
  assign error_write    = error_write_reg;
  assign error_la       = error_la_reg;
  assign error_prefetch = error_prefetch_reg;

endmodule
