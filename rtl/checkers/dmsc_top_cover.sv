// Cover points seen at the ports: WbCancel, maintenance under traffic and removals that owe messages.
`include "dmsc_defs.vh"

module dmsc_top_cover #(
    parameter HOSTS = 16
) (
    input                          clk,
    input                          rst,
    input [             HOSTS-1:0] s_req_valid,
    input [             HOSTS-1:0] s_rsp_valid,
    input [HOSTS*`DMSC_RSPI_W-1:0] s_rsp_msg,
    input [             HOSTS-1:0] s_dat_valid,
    input [HOSTS*`DMSC_DATI_W-1:0] s_dat_msg,
    input [             HOSTS-1:0] m_snp_valid,
    input [             HOSTS-1:0] m_rsp_valid,
    input [HOSTS*`DMSC_RSPO_W-1:0] m_rsp_msg,
    input [             HOSTS-1:0] m_dat_valid,
    input [HOSTS*`DMSC_DATO_W-1:0] m_dat_msg,
    input                          maint_start,
    input [  `DMSC_MAINT_OP_W-1:0] maint_op,
    input                          maint_busy,
    input [             HOSTS-1:0] maint_fence
);

  localparam COUNT_W = 10;
  localparam TRAFFIC_WINDOW = 16;
  localparam TRAFFIC_W = 5;

  // MESSAGE FIELDS
  logic [HOSTS-1:0] comp_ack_in;
  logic [HOSTS-1:0] snoop_answer_in;
  logic [HOSTS-1:0] snoop_data_promised;
  logic [HOSTS-1:0] last_beat_in;
  logic [HOSTS-1:0] write_grant_out;
  logic [HOSTS-1:0] wb_cancel_out;
  logic [HOSTS-1:0] read_done_out;

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic [`DMSC_RSPI_W-1:0] rsp_in;
      logic [`DMSC_RSPO_W-1:0] rsp_out;
      logic [`DMSC_DATO_W-1:0] dat_out;
      /* verilator lint_on UNUSEDSIGNAL */
      rsp_in = s_rsp_msg[host*`DMSC_RSPI_W+:`DMSC_RSPI_W];
      rsp_out = m_rsp_msg[host*`DMSC_RSPO_W+:`DMSC_RSPO_W];
      dat_out = m_dat_msg[host*`DMSC_DATO_W+:`DMSC_DATO_W];
      comp_ack_in[host] = s_rsp_valid[host] &&
          rsp_in[`DMSC_RSPI_OP_LSB+:`DMSC_RSPI_OP_W] == `DMSC_RSPI_COMP_ACK;
      snoop_answer_in[host] = s_rsp_valid[host] &&
          rsp_in[`DMSC_RSPI_OP_LSB+:`DMSC_RSPI_OP_W] == `DMSC_RSPI_SNP_RESP;
      snoop_data_promised[host] = snoop_answer_in[host] && rsp_in[`DMSC_RSPI_DATA_BIT];
      last_beat_in[host] = s_dat_valid[host] && s_dat_msg[host*`DMSC_DATI_W+`DMSC_DATI_BEAT_BIT];
      write_grant_out[host] = m_rsp_valid[host] &&
          rsp_out[`DMSC_RSPO_OP_LSB+:`DMSC_RSPO_OP_W] == `DMSC_RSPO_WRITE_GRANT;
      wb_cancel_out[host] = m_rsp_valid[host] &&
          rsp_out[`DMSC_RSPO_OP_LSB+:`DMSC_RSPO_OP_W] == `DMSC_RSPO_WB_CANCEL;
      read_done_out[host] = m_dat_valid[host] && dat_out[`DMSC_DATO_BEAT_BIT] &&
          dat_out[`DMSC_DATO_STATE_LSB+:`DMSC_STATE_W] != `DMSC_GRANT_I;
    end
  end

  // OWED PER HOST
  // The counts restart while a host is fenced, because its port then drops and answers
  // messages on its behalf.
  logic [COUNT_W-1:0] snoops_owed_reg[HOSTS];
  logic [COUNT_W-1:0] data_owed_reg  [HOSTS];
  logic [COUNT_W-1:0] acks_owed_reg  [HOSTS];
  logic [  HOSTS-1:0] fence_reg;

  always_ff @(posedge clk) begin
    for (int host = 0; host < HOSTS; host++) begin
      if (rst || maint_fence[host]) begin
        snoops_owed_reg[host] <= '0;
        data_owed_reg[host]   <= '0;
        acks_owed_reg[host]   <= '0;
      end else begin
        snoops_owed_reg[host] <= snoops_owed_reg[host] + COUNT_W'(m_snp_valid[host]) -
            COUNT_W'(snoop_answer_in[host]);
        data_owed_reg[host] <= data_owed_reg[host] + COUNT_W'(write_grant_out[host]) +
            COUNT_W'(snoop_data_promised[host]) - COUNT_W'(last_beat_in[host]);
        acks_owed_reg[host] <= acks_owed_reg[host] + COUNT_W'(read_done_out[host]) -
            COUNT_W'(comp_ack_in[host]);
      end
    end
    fence_reg <= rst ? '0 : maint_fence;
  end

  logic removal_owes_snoop;
  logic removal_owes_data;
  logic removal_owes_ack;

  always_comb begin
    removal_owes_snoop = 1'b0;
    removal_owes_data  = 1'b0;
    removal_owes_ack   = 1'b0;
    for (int host = 0; host < HOSTS; host++) begin
      if (maint_fence[host] && !fence_reg[host]) begin
        removal_owes_snoop = removal_owes_snoop || snoops_owed_reg[host] != '0;
        removal_owes_data  = removal_owes_data || data_owed_reg[host] != '0;
        removal_owes_ack   = removal_owes_ack || acks_owed_reg[host] != '0;
      end
    end
  end

  // RUNNING COMMAND
  logic [`DMSC_MAINT_OP_W-1:0] running_op_reg;

  always_ff @(posedge clk) begin
    if (rst) running_op_reg <= `DMSC_MAINT_NONE;
    else if (maint_start) running_op_reg <= maint_op;
  end

  // Traffic is a request at some port within the last TRAFFIC_WINDOW cycles, because a
  // release ends in the cycle after its command and seldom meets a request in that cycle.
  logic [TRAFFIC_W-1:0] quiet_reg;

  always_ff @(posedge clk) begin
    if (rst) quiet_reg <= TRAFFIC_W'(TRAFFIC_WINDOW);
    else if (s_req_valid != '0) quiet_reg <= '0;
    else if (quiet_reg != TRAFFIC_W'(TRAFFIC_WINDOW)) quiet_reg <= quiet_reg + 1'b1;
  end

  wire traffic = s_req_valid != '0 || quiet_reg != TRAFFIC_W'(TRAFFIC_WINDOW);
  wire running_flush = maint_busy && running_op_reg == `DMSC_MAINT_FLUSH;
  wire running_invalidate = maint_busy && running_op_reg == `DMSC_MAINT_INVALIDATE;
  wire running_scrub = maint_busy && running_op_reg == `DMSC_MAINT_SCRUB;
  wire running_removal = maint_busy && running_op_reg == `DMSC_MAINT_REMOVE;

  // SNOOP AGAINST WRITEBACK
  c_wb_cancel :
  cover property (@(posedge clk) disable iff (rst) wb_cancel_out != '0);

  // MAINTENANCE UNDER TRAFFIC
  c_flush_under_traffic :
  cover property (@(posedge clk) disable iff (rst) running_flush && traffic);
  c_invalidate_under_traffic :
  cover property (@(posedge clk) disable iff (rst) running_invalidate && traffic);
  c_scrub_under_traffic :
  cover property (@(posedge clk) disable iff (rst) running_scrub && traffic);
  c_removal_under_traffic :
  cover property (@(posedge clk) disable iff (rst) running_removal && traffic);
  c_release_under_traffic :
  cover property (@(posedge clk) disable iff (rst) maint_start &&
      maint_op == `DMSC_MAINT_RELEASE && traffic);

  // REMOVAL THAT OWES MESSAGES
  c_removal_owes_snoop :
  cover property (@(posedge clk) disable iff (rst) removal_owes_snoop);
  c_removal_owes_data :
  cover property (@(posedge clk) disable iff (rst) removal_owes_data);
  c_removal_owes_comp_ack :
  cover property (@(posedge clk) disable iff (rst) removal_owes_ack);

endmodule

bind dmsc_top dmsc_top_cover #(
    .HOSTS(HOSTS)
) u_cover (
    .clk        (clk),
    .rst        (rst),
    .s_req_valid(s_req_valid),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_msg  (s_rsp_msg),
    .s_dat_valid(s_dat_valid),
    .s_dat_msg  (s_dat_msg),
    .m_snp_valid(m_snp_valid),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_msg  (m_rsp_msg),
    .m_dat_valid(m_dat_valid),
    .m_dat_msg  (m_dat_msg),
    .maint_start(maint_start),
    .maint_op   (maint_op),
    .maint_busy (maint_busy),
    .maint_fence(maint_fence)
);
