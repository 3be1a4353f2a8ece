// Assertions on a host port's credit channels, handshakes and snoop table.
`include "dmsc_defs.vh"

module dmsc_host_port_checker #(
    parameter SLICES = 8,
    parameter REQ_CREDITS = 8,
    parameter RSP_CREDITS = 8,
    parameter DAT_CREDITS = 8,
    parameter EGRESS_CREDIT_MAX = 32,
    parameter SNOOP_TABLE = 16
) (
    input clk,
    input rst,
    input init_done,
    input fence,
    input fence_reg,
    input credit_enable,
    input throttle,

    // INGRESS CHANNELS
    input                             s_req_valid,
    input                             req_accept,
    input                             s_req_credit,
    input [$clog2(REQ_CREDITS+1)-1:0] req_level,
    input                             s_rsp_valid,
    input                             rsp_accept,
    input                             s_rsp_credit,
    input [$clog2(RSP_CREDITS+1)-1:0] rsp_level,
    input                             rsp_queue_valid,
    input                             rsp_head_valid_reg,
    input                             rsp_second_valid_reg,
    input                             s_dat_valid,
    input                             dat_accept,
    input                             s_dat_credit,
    input [$clog2(DAT_CREDITS+1)-1:0] dat_level,

    // EGRESS CHANNELS
    input                    m_snp_valid,
    input                    m_snp_credit,
    input                    m_rsp_valid,
    input                    m_rsp_credit,
    input                    m_dat_valid,
    // verilator lint_off UNUSEDSIGNAL
    input [`DMSC_DATO_W-1:0] m_dat_msg,     // beat and tag fields only
    // verilator lint_on UNUSEDSIGNAL
    input                    m_dat_credit,

    // TOWARD THE SLICES
    input [               SLICES-1:0] m_route_valid,
    input [               SLICES-1:0] m_route_ready,
    input [SLICES*`DMSC_REQ_OP_W-1:0] m_route_op,
    input [   SLICES*`DMSC_RID_W-1:0] m_route_rid,
    input [    SLICES*`DMSC_LA_W-1:0] m_route_la,
    input [ SLICES*`DMSC_CLASS_W-1:0] m_route_class,
    input [               SLICES-1:0] offer_held_reg,
    input                             req_head_valid,
    input                             req_head_illegal,
    input [        `DMSC_CLASS_W-1:0] class_reg,
    input                             m_ack_valid,
    input                             m_ack_ready,
    input [     `DMSC_SLICE_ID_W-1:0] m_ack_slice,
    input [   `DMSC_TRACKER_ID_W-1:0] m_ack_tracker,
    input                             m_snprsp_valid,
    input                             m_snprsp_ready,
    input [     `DMSC_SLICE_ID_W-1:0] m_snprsp_slice,
    input [   `DMSC_TRACKER_ID_W-1:0] m_snprsp_tracker,
    input                             m_wdat_valid,
    input                             m_wdat_ready,
    input [     `DMSC_SLICE_ID_W-1:0] m_wdat_slice,
    input [   `DMSC_TRACKER_ID_W-1:0] m_wdat_tracker,
    input [         `DMSC_BEAT_W-1:0] m_wdat_data,

    // SNOOP TABLE
    input [SNOOP_TABLE-1:0] table_valid_reg,
    input                   snoop_sent,
    input                   rsp_snoop_taken,
    input                   removed_taken,
    input                   removed_table,
    input                   m_snprsp_removed,
    input                   snoop_owed,

    // LINE QUEUE
    input line_head_valid,
    input line_head_ready,
    input beat_reg,

    // PROTOCOL ERRORS
    input                           error_valid,
    input [                    3:0] error_cause,
    input [`DMSC_HOST_ERRORS_W-1:0] error_count,
    input [                    6:1] error_event
);

  // CREDIT CHANNELS
  dmsc_ingress_credit_checker #(
      .CREDITS(REQ_CREDITS)
  ) u_req (
      .clk      (clk),
      .rst      (rst),
      .init_done(init_done),
      .enable   (credit_enable),
      .valid    (s_req_valid),
      .accept   (req_accept),
      .credit   (s_req_credit),
      .level    (req_level)
  );

  dmsc_ingress_credit_checker #(
      .CREDITS(RSP_CREDITS)
  ) u_rsp (
      .clk      (clk),
      .rst      (rst),
      .init_done(init_done),
      .enable   (credit_enable),
      .valid    (s_rsp_valid),
      .accept   (rsp_accept),
      .credit   (s_rsp_credit),
      .level    (rsp_level)
  );

  dmsc_ingress_credit_checker #(
      .CREDITS(DAT_CREDITS)
  ) u_dat (
      .clk      (clk),
      .rst      (rst),
      .init_done(init_done),
      .enable   (credit_enable),
      .valid    (s_dat_valid),
      .accept   (dat_accept),
      .credit   (s_dat_credit),
      .level    (dat_level)
  );

  dmsc_egress_credit_checker #(
      .MAX(EGRESS_CREDIT_MAX)
  ) u_snp (
      .clk   (clk),
      .rst   (rst),
      .fence (fence),
      .valid (m_snp_valid),
      .credit(m_snp_credit)
  );

  dmsc_egress_credit_checker #(
      .MAX(EGRESS_CREDIT_MAX)
  ) u_rsp_out (
      .clk   (clk),
      .rst   (rst),
      .fence (fence),
      .valid (m_rsp_valid),
      .credit(m_rsp_credit)
  );

  dmsc_egress_credit_checker #(
      .MAX(EGRESS_CREDIT_MAX)
  ) u_dat_out (
      .clk   (clk),
      .rst   (rst),
      .fence (fence),
      .valid (m_dat_valid),
      .credit(m_dat_credit)
  );

  // REQUESTS TO THE ROUTER
  // Slice of a line address, written from the interface document's definition
  function automatic int slice_of(logic [`DMSC_LA_W-1:0] la);
    int width;
    int fold;
    if (SLICES == 1) return 0;
    width = ((SLICES & (SLICES - 1)) == 0) ? $clog2(SLICES) : 8;
    fold  = 0;
    for (int lsb = 0; lsb < `DMSC_LA_W; lsb += width) begin
      fold = fold ^ int'((la >> lsb) & ((42'd1 << width) - 1));
    end
    return fold % SLICES;
  endfunction

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_route
      a_route_legal :
      assert property (@(posedge clk) disable iff (rst) m_route_valid[slice] |->
          m_route_op[slice*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W] <= `DMSC_REQ_CLEAN_EVICT &&
          slice_of(
          m_route_la[slice*`DMSC_LA_W+:`DMSC_LA_W]
      ) == slice);

      // OFFER HOLD
      // An offer stays up with its payload and class until the router takes it. Only the fence
      // of a host removal and an illegal oldest request, until its error answer is queued,
      // drop it.
      wire [`DMSC_REQ_OP_W+`DMSC_RID_W+`DMSC_LA_W+`DMSC_CLASS_W-1:0] payload = {
        m_route_op[slice*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W],
        m_route_rid[slice*`DMSC_RID_W+:`DMSC_RID_W],
        m_route_la[slice*`DMSC_LA_W+:`DMSC_LA_W],
        m_route_class[slice*`DMSC_CLASS_W+:`DMSC_CLASS_W]
      };

      // Last cycle's standing offer is kept in registers, because Verilator 5.052 gives $past
      // and $stable one history for every iteration of a generate loop.
      logic standing_reg;
      logic [`DMSC_REQ_OP_W+`DMSC_RID_W+`DMSC_LA_W+`DMSC_CLASS_W-1:0] payload_reg;

      always @(posedge clk) begin
        if (rst) begin
          standing_reg <= 1'b0;
        end else begin
          standing_reg <= m_route_valid[slice] && !m_route_ready[slice];
        end
        payload_reg <= payload;
      end

      a_offer_held :
      assert property (@(posedge clk) disable iff (rst) standing_reg |->
          fence || (req_head_valid && req_head_illegal) ||
          (m_route_valid[slice] && payload == payload_reg));

      // A request takes the host's class with its first offer.
      a_offer_class :
      assert property (@(posedge clk) disable iff (rst)
          m_route_valid[slice] && !offer_held_reg[slice] |->
          m_route_class[slice*`DMSC_CLASS_W+:`DMSC_CLASS_W] == class_reg);

      // The throttle holds back every offer that was not already up.
      a_throttle_gate :
      assert property (@(posedge clk) disable iff (rst)
          throttle && !offer_held_reg[slice] |-> !m_route_valid[slice]);
    end
  endgenerate

  // HANDSHAKES TOWARD THE SLICES
  a_ack_stable :
  assert property (@(posedge clk) disable iff (rst) m_ack_valid && !m_ack_ready |=>
      m_ack_valid && $stable(
      {m_ack_slice, m_ack_tracker}
  ));

  a_snprsp_stable :
  assert property (@(posedge clk) disable iff (rst) m_snprsp_valid && !m_snprsp_ready |=>
      m_snprsp_valid && $stable(
      {m_snprsp_slice, m_snprsp_tracker}
  ));

  a_wdat_stable :
  assert property (@(posedge clk) disable iff (rst) m_wdat_valid && !m_wdat_ready |=>
      m_wdat_valid && $stable(
      {m_wdat_slice, m_wdat_tracker, m_wdat_data}
  ));

  a_slices_known :
  assert property (@(posedge clk) disable iff (rst)
      (!m_ack_valid || int'(m_ack_slice) < SLICES) &&
      (!m_snprsp_valid || int'(m_snprsp_slice) < SLICES) &&
      (!m_wdat_valid || int'(m_wdat_slice) < SLICES));

  // SNOOP TABLE
  // Entries in use equal the snoops sent less the responses passed on.
  int outstanding;

  always @(posedge clk) begin
    if (rst) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(snoop_sent) - int'(rsp_snoop_taken) -
          int'(removed_taken && removed_table);
    end
  end

  a_table_count :
  assert property (@(posedge clk) disable iff (rst) $countones(
      table_valid_reg
  ) == outstanding && outstanding <= SNOOP_TABLE);

  a_snprsp_owed :
  assert property (@(posedge clk) disable iff (rst) m_snprsp_valid && !m_snprsp_removed |->
      snoop_owed);

  // RESPONSE HEAD STAGE
  // The queue holds a response only behind a full head, and the second entry only behind the
  // first, so the head is always the oldest response.
  a_rsp_stage_order :
  assert property (@(posedge clk) disable iff (rst)
      (!rsp_queue_valid || rsp_head_valid_reg) && (!rsp_second_valid_reg || rsp_head_valid_reg));

  // REMOVED HOST
  // The port acts on the fence one cycle after it arrives.
  a_fence_registered :
  assert property (@(posedge clk) disable iff (rst) ##1 fence_reg == $past(fence));

  // Only a fenced port answers for its host, and it sends the host nothing.
  a_removed_fenced :
  assert property (@(posedge clk) disable iff (rst) m_snprsp_removed |-> fence_reg);

  a_fenced_silent :
  assert property (@(posedge clk) disable iff (rst) fence_reg |-> !snoop_sent);

  // Nothing reaches the host from the second cycle after the fence arrives.
  a_fenced_egress_quiet :
  assert property (@(posedge clk) disable iff (rst) fence_reg && $past(
      fence_reg
  ) |-> !m_snp_valid && !m_rsp_valid && !m_dat_valid && !s_req_credit && !s_rsp_credit &&
      !s_dat_credit);

  // Lines already queued for the host are dropped one every two cycles.
  a_fenced_line_drop :
  assert property (@(posedge clk) disable iff (rst) fence_reg && line_head_valid && beat_reg |->
      line_head_ready);

  // DATA BEATS
  // Beat 1 follows beat 0 of the same line with no other data message between them. A fence
  // may cut a line after its beat 0, and the host's next line starts afresh.
  logic                                   beat_open;
  logic [`DMSC_RID_W+`DMSC_HOME_ID_W-1:0] beat_tag;

  always @(posedge clk) begin
    if (rst || fence_reg) begin
      beat_open <= 1'b0;
    end else if (m_dat_valid) begin
      beat_open <= !m_dat_msg[`DMSC_DATO_BEAT_BIT];
      beat_tag  <= m_dat_msg[`DMSC_DATO_RID_LSB+:`DMSC_RID_W+`DMSC_HOME_ID_W];
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (rst) m_dat_valid |->
      (m_dat_msg[`DMSC_DATO_BEAT_BIT] == beat_open) &&
      (!beat_open || m_dat_msg[`DMSC_DATO_RID_LSB+:`DMSC_RID_W+`DMSC_HOME_ID_W] == beat_tag));

  // ERRORS
  // The causes of one cycle are reported in the next, as the lowest and their number. The
  // response head raises at most one of causes 2 to 4, so a report holds at most four.
  function automatic logic [3:0] lowest_cause(input logic [6:1] causes);
    lowest_cause = 4'd0;
    for (int cause = 6; cause >= 1; cause--) if (causes[cause]) lowest_cause = 4'(cause);
  endfunction

  logic [6:1] raised_reg;  // causes of the last cycle, none in reset

  always @(posedge clk) raised_reg <= rst ? '0 : error_event;

  wire [3:0] cause_expected = lowest_cause(raised_reg);
  wire [`DMSC_HOST_ERRORS_W-1:0] count_expected = `DMSC_HOST_ERRORS_W'($countones(raised_reg));

  a_response_cause_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(error_event[4:2]));

  a_error_cause :
  assert property (@(posedge clk) disable iff (rst) error_valid |-> error_cause inside {[1 : 6]} &&
      error_count inside {[1 : 4]});

  a_error_report :
  assert property (@(posedge clk) disable iff (rst) error_valid == (raised_reg != '0) &&
      (!error_valid || (error_cause == cause_expected && error_count == count_expected)));

  c_error_several :
  cover property (@(posedge clk) disable iff (rst) error_valid && error_count > 1);

  c_error_three :
  cover property (@(posedge clk) disable iff (rst) error_valid && error_count > 2);

endmodule

bind dmsc_host_port dmsc_host_port_checker #(
    .SLICES(SLICES),
    .REQ_CREDITS(REQ_CREDITS),
    .RSP_CREDITS(RSP_CREDITS),
    .DAT_CREDITS(DAT_CREDITS),
    .EGRESS_CREDIT_MAX(EGRESS_CREDIT_MAX),
    .SNOOP_TABLE(SNOOP_TABLE)
) u_checker (.*);
