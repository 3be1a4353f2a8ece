// Assertions on the request router's hash, host enables, slice handshakes and prefetch lane.
`include "dmsc_defs.vh"

module dmsc_request_router_checker #(
    parameter HOSTS  = 16,
    parameter SLICES = 8
) (
    input                              clk,
    input                              rst,
    input [                 HOSTS-1:0] host_enable,
    input [          HOSTS*SLICES-1:0] s_req_valid,
    input [          HOSTS*SLICES-1:0] s_req_ready,
    input [          HOSTS*SLICES-1:0] s_pf_valid,
    input [          HOSTS*SLICES-1:0] s_pf_ready,
    input [                SLICES-1:0] pf_drop,
    input [                SLICES-1:0] m_req_valid,
    input [                SLICES-1:0] m_req_ready,
    input [SLICES*`DMSC_HOST_ID_W-1:0] m_req_host,
    input [ SLICES*`DMSC_REQ_OP_W-1:0] m_req_op,
    input [    SLICES*`DMSC_RID_W-1:0] m_req_rid,
    input [     SLICES*`DMSC_LA_W-1:0] m_req_la,
    input [  SLICES*`DMSC_CLASS_W-1:0] m_req_class
);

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

  // HOST SIDE
  logic [HOSTS*SLICES-1:0] enabled_offers;

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      enabled_offers[host*SLICES+:SLICES] = s_req_valid[host*SLICES+:SLICES] &
          {SLICES{host_enable[host]}};
    end
  end

  a_ready_needs_request :
  assert property (@(posedge clk) disable iff (rst) (s_req_ready & ~enabled_offers) == '0);

  a_reset_quiet :
  assert property (@(posedge clk) rst |=> m_req_valid == '0);

  // PREFETCH LANE
  a_prefetch_ready_needs_offer :
  assert property (@(posedge clk) disable iff (rst) (s_pf_ready & ~s_pf_valid) == '0);

  // SLICE SIDE
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [`DMSC_HOST_ID_W-1:0] host = m_req_host[slice*`DMSC_HOST_ID_W+:`DMSC_HOST_ID_W];
      wire [`DMSC_LA_W-1:0] la = m_req_la[slice*`DMSC_LA_W+:`DMSC_LA_W];
      wire [`DMSC_REQ_OP_W+`DMSC_RID_W+`DMSC_CLASS_W-1:0] tag = {
        m_req_op[slice*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W],
        m_req_rid[slice*`DMSC_RID_W+:`DMSC_RID_W],
        m_req_class[slice*`DMSC_CLASS_W+:`DMSC_CLASS_W]
      };

      wire is_prefetch = (m_req_op[slice*`DMSC_REQ_OP_W+:`DMSC_REQ_OP_W] == `DMSC_REQ_PREFETCH);
      logic [HOSTS-1:0] pf_taken_here;

      always_comb begin
        for (int source = 0; source < HOSTS; source++) begin
          pf_taken_here[source] = s_pf_ready[source*SLICES+slice];
        end
      end

      a_prefetch_one_take :
      assert property (@(posedge clk) disable iff (rst) $onehot0(pf_taken_here));

      a_prefetch_rid_zero :
      assert property (@(posedge clk) disable iff (rst) m_req_valid[slice] && is_prefetch |->
          m_req_rid[slice*`DMSC_RID_W+:`DMSC_RID_W] == '0);

      // A dropped entry is not offered, unless it drops for age after its last offer.
      a_prefetch_drop_not_taken :
      assert property (@(posedge clk) disable iff (rst) pf_drop[slice] && m_req_valid[slice] &&
          is_prefetch |-> !m_req_ready[slice]);

      a_hash :
      assert property (@(posedge clk) disable iff (rst) m_req_valid[slice] |-> slice_of(
          la
      ) == slice && int'(host) < HOSTS);

      // Last cycle's stalled demand offer. A prefetch offer may give way to demand or drop.
      logic waiting_reg;
      logic [`DMSC_HOST_ID_W+`DMSC_LA_W+`DMSC_REQ_OP_W+`DMSC_RID_W+`DMSC_CLASS_W-1:0] offer_reg;

      always @(posedge clk) begin
        if (rst) begin
          waiting_reg <= 1'b0;
        end else begin
          waiting_reg <= m_req_valid[slice] && !m_req_ready[slice] && !is_prefetch;
        end
        offer_reg <= {host, la, tag};
      end

      a_stable :
      assert property (@(posedge clk) disable iff (rst) waiting_reg |->
          m_req_valid[slice] && {host, la, tag} == offer_reg);
    end
  endgenerate

endmodule

bind dmsc_request_router dmsc_request_router_checker #(
    .HOSTS (HOSTS),
    .SLICES(SLICES)
) u_checker (.*);
