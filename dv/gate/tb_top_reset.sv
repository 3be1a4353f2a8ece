// Top-level netlist started from unknown values, checked to leave reset with its control outputs known.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module tb;

  localparam HOSTS = `DMSC_CFG_HOSTS;
  localparam MEM_PORTS = `DMSC_CFG_MEM_PORTS;
  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 2048;  // past the tag and directory array clear
  localparam CONTROLS = 6 * HOSTS + 6 * MEM_PORTS + 3;

  // DUT SIGNALS
  logic                                  clk = 1'b0;
  logic                                  rst;
  wire  [                     HOSTS-1:0] s_req_credit;
  wire  [                     HOSTS-1:0] s_rsp_credit;
  wire  [                     HOSTS-1:0] s_dat_credit;
  wire  [                     HOSTS-1:0] m_snp_valid;
  wire  [         HOSTS*`DMSC_SNP_W-1:0] m_snp_msg;
  wire  [                     HOSTS-1:0] m_rsp_valid;
  wire  [        HOSTS*`DMSC_RSPO_W-1:0] m_rsp_msg;
  wire  [                     HOSTS-1:0] m_dat_valid;
  wire  [        HOSTS*`DMSC_DATO_W-1:0] m_dat_msg;
  wire  [                 MEM_PORTS-1:0] m_axi_awvalid;
  wire  [  MEM_PORTS*`DMSC_AXI_ID_W-1:0] m_axi_awid;
  wire  [    MEM_PORTS*`DMSC_ADDR_W-1:0] m_axi_awaddr;
  wire  [               MEM_PORTS*8-1:0] m_axi_awlen;
  wire  [               MEM_PORTS*3-1:0] m_axi_awsize;
  wire  [               MEM_PORTS*2-1:0] m_axi_awburst;
  wire  [                 MEM_PORTS-1:0] m_axi_wvalid;
  wire  [MEM_PORTS*`DMSC_AXI_DATA_W-1:0] m_axi_wdata;
  wire  [MEM_PORTS*`DMSC_AXI_STRB_W-1:0] m_axi_wstrb;
  wire  [                 MEM_PORTS-1:0] m_axi_wlast;
  wire  [MEM_PORTS*`DMSC_AXI_USER_W-1:0] m_axi_wuser;
  wire  [                 MEM_PORTS-1:0] m_axi_bready;
  wire  [                 MEM_PORTS-1:0] m_axi_arvalid;
  wire  [  MEM_PORTS*`DMSC_AXI_ID_W-1:0] m_axi_arid;
  wire  [    MEM_PORTS*`DMSC_ADDR_W-1:0] m_axi_araddr;
  wire  [               MEM_PORTS*8-1:0] m_axi_arlen;
  wire  [               MEM_PORTS*3-1:0] m_axi_arsize;
  wire  [               MEM_PORTS*2-1:0] m_axi_arburst;
  wire  [                 MEM_PORTS-1:0] m_axi_rready;
  wire                                   s_apb_pready;
  wire  [          `DMSC_APB_DATA_W-1:0] s_apb_prdata;
  wire                                   s_apb_pslverr;
  wire                                   irq;

  always #5 clk = ~clk;

  // Every input other than the reset is held idle and known.
  dmsc_top u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_req_valid  ({HOSTS{1'b0}}),
      .s_req_msg    ({HOSTS * `DMSC_REQ_W{1'b0}}),
      .s_req_credit (s_req_credit),
      .s_rsp_valid  ({HOSTS{1'b0}}),
      .s_rsp_msg    ({HOSTS * `DMSC_RSPI_W{1'b0}}),
      .s_rsp_credit (s_rsp_credit),
      .s_dat_valid  ({HOSTS{1'b0}}),
      .s_dat_msg    ({HOSTS * `DMSC_DATI_W{1'b0}}),
      .s_dat_credit (s_dat_credit),
      .m_snp_valid  (m_snp_valid),
      .m_snp_msg    (m_snp_msg),
      .m_snp_credit ({HOSTS{1'b0}}),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_msg    (m_rsp_msg),
      .m_rsp_credit ({HOSTS{1'b0}}),
      .m_dat_valid  (m_dat_valid),
      .m_dat_msg    (m_dat_msg),
      .m_dat_credit ({HOSTS{1'b0}}),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready({MEM_PORTS{1'b1}}),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready ({MEM_PORTS{1'b1}}),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_bvalid ({MEM_PORTS{1'b0}}),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    ({MEM_PORTS * `DMSC_AXI_ID_W{1'b0}}),
      .m_axi_bresp  ({MEM_PORTS * 2{1'b0}}),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready({MEM_PORTS{1'b1}}),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid ({MEM_PORTS{1'b0}}),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    ({MEM_PORTS * `DMSC_AXI_ID_W{1'b0}}),
      .m_axi_rdata  ({MEM_PORTS * `DMSC_AXI_DATA_W{1'b0}}),
      .m_axi_rresp  ({MEM_PORTS * 2{1'b0}}),
      .m_axi_rlast  ({MEM_PORTS{1'b0}}),
      .m_axi_ruser  ({MEM_PORTS * `DMSC_AXI_USER_W{1'b0}}),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  ({`DMSC_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata ({`DMSC_APB_DATA_W{1'b0}}),
      .s_apb_pstrb  (4'b0000),
      .s_apb_pprot  (3'b000),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // CONTROL OUTPUTS
  wire [CONTROLS-1:0] controls = {
    s_req_credit,
    s_rsp_credit,
    s_dat_credit,
    m_snp_valid,
    m_rsp_valid,
    m_dat_valid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  // RESET AND CHECK
  int unknown_cycles = 0;

  initial begin
    rst = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 1'b0;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) $error("control outputs unknown after reset: %b", controls);
      end
    end
    if (unknown_cycles == 0)
      $display("PASS every control output known for %0d cycles after reset", CHECK_CYCLES);
    else $display("FAIL control outputs unknown in %0d cycles", unknown_cycles);
    $finish;
  end

endmodule
