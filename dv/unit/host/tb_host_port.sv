// Host port against a host model and slice-side models, with credit, order and error checks.
`include "dmsc_defs.vh"

module tb_host_port #(
    parameter SLICES = 3,
    parameter REQ_CREDITS = 4,
    parameter RSP_CREDITS = 6,
    parameter DAT_CREDITS = 5,
    parameter SNOOP_TABLE = 4,
    parameter SEED = 1,
    parameter CYCLES = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  localparam EGRESS_CREDIT_MAX = 32;
  localparam CAUSES = 6;
  localparam CAUSE_REQUEST_OP = 1;
  localparam CAUSE_RESPONSE_HOME = 2;
  localparam CAUSE_RESPONSE_OP = 3;
  localparam CAUSE_SNOOP_RESPONSE = 4;
  localparam CAUSE_DATA_HOME = 5;
  localparam BOGUS_TRACKER = 200;  // snoops use trackers below 128

  // DUT SIGNALS
  logic                    rst;
  logic                    init_done;
  logic                    fence;
  logic                    host_enable;
  logic [             3:0] host_class;
  logic                    throttle;
  logic                    s_req_valid;
  logic [ `DMSC_REQ_W-1:0] s_req_msg;
  wire                     s_req_credit;
  logic                    s_rsp_valid;
  logic [`DMSC_RSPI_W-1:0] s_rsp_msg;
  wire                     s_rsp_credit;
  logic                    s_dat_valid;
  logic [`DMSC_DATI_W-1:0] s_dat_msg;
  wire                     s_dat_credit;
  wire                     m_snp_valid;
  wire  [ `DMSC_SNP_W-1:0] m_snp_msg;
  logic                    m_snp_credit;
  wire                     m_rsp_valid;
  wire  [`DMSC_RSPO_W-1:0] m_rsp_msg;
  logic                    m_rsp_credit;
  wire                     m_dat_valid;
  wire  [`DMSC_DATO_W-1:0] m_dat_msg;
  logic                    m_dat_credit;
  wire  [      SLICES-1:0] m_route_valid;
  logic [      SLICES-1:0] m_route_ready;
  wire  [    SLICES*3-1:0] m_route_op;
  wire  [    SLICES*8-1:0] m_route_rid;
  wire  [   SLICES*42-1:0] m_route_la;
  wire  [    SLICES*4-1:0] m_route_class;
  wire                     m_ack_valid;
  logic                    m_ack_ready;
  wire  [             3:0] m_ack_slice;
  wire  [             7:0] m_ack_tracker;
  wire                     m_snprsp_valid;
  logic                    m_snprsp_ready;
  wire  [             3:0] m_snprsp_slice;
  wire  [             7:0] m_snprsp_tracker;
  wire                     m_snprsp_shared;
  wire                     m_snprsp_data;
  // Only the removal case fences the port, so only there does it answer for its host.
  wire                     m_snprsp_removed;
  wire                     ingress_drained;
  wire                     m_wdat_valid;
  logic                    m_wdat_ready;
  wire  [             3:0] m_wdat_slice;
  wire  [             7:0] m_wdat_tracker;
  wire                     m_wdat_beat;
  wire                     m_wdat_kind;
  wire  [             3:0] m_wdat_poison;
  wire  [            31:0] m_wdat_mask;
  wire  [           255:0] m_wdat_data;
  logic                    s_snoop_valid;
  wire                     s_snoop_ready;
  logic [ `DMSC_SNP_W-1:0] s_snoop_msg;
  logic                    s_comp_valid;
  wire                     s_comp_ready;
  logic [`DMSC_RSPO_W-1:0] s_comp_msg;
  logic                    s_line_valid;
  wire                     s_line_ready;
  logic [             7:0] s_line_rid;
  logic [            11:0] s_line_home;
  logic [             1:0] s_line_state;
  logic [             7:0] s_line_poison;
  logic [           511:0] s_line_data;
  wire                     error_valid;
  wire  [             3:0] error_cause;
  wire  [             2:0] error_count;
  wire  [            41:0] error_la;
  wire                     line_space;
  logic                    prefetch_enable;
  logic                    pf_region_write;
  wire  [      SLICES-1:0] m_pf_valid;
  logic [      SLICES-1:0] m_pf_ready;
  wire  [            41:0] m_pf_la;
  wire  [             3:0] m_pf_class;
  wire                     pf_issued;
  wire  [             2:0] pf_dropped;

  dmsc_host_port #(
      .SLICES           (SLICES),
      .REQ_CREDITS      (REQ_CREDITS),
      .RSP_CREDITS      (RSP_CREDITS),
      .DAT_CREDITS      (DAT_CREDITS),
      .EGRESS_CREDIT_MAX(EGRESS_CREDIT_MAX),
      .SNOOP_TABLE      (SNOOP_TABLE),
      .PREFETCH_STREAMS (4)
  ) u_dut (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .fence           (fence),
      .host_class      (host_class),
      .throttle        (throttle),
      .host_enable     (host_enable),
      .prefetch_enable (prefetch_enable),
      .pf_region       (4'd0),
      .pf_region_write (pf_region_write),
      .pf_degree       (3'd4),
      .pf_distance     (6'd16),
      .m_pf_valid      (m_pf_valid),
      .m_pf_ready      (m_pf_ready),
      .m_pf_la         (m_pf_la),
      .m_pf_class      (m_pf_class),
      .pf_issued       (pf_issued),
      .pf_dropped      (pf_dropped),
      .s_req_valid     (s_req_valid),
      .s_req_msg       (s_req_msg),
      .s_req_credit    (s_req_credit),
      .s_rsp_valid     (s_rsp_valid),
      .s_rsp_msg       (s_rsp_msg),
      .s_rsp_credit    (s_rsp_credit),
      .s_dat_valid     (s_dat_valid),
      .s_dat_msg       (s_dat_msg),
      .s_dat_credit    (s_dat_credit),
      .m_snp_valid     (m_snp_valid),
      .m_snp_msg       (m_snp_msg),
      .m_snp_credit    (m_snp_credit),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_msg       (m_rsp_msg),
      .m_rsp_credit    (m_rsp_credit),
      .m_dat_valid     (m_dat_valid),
      .m_dat_msg       (m_dat_msg),
      .m_dat_credit    (m_dat_credit),
      .m_route_valid   (m_route_valid),
      .m_route_ready   (m_route_ready),
      .m_route_op      (m_route_op),
      .m_route_rid     (m_route_rid),
      .m_route_la      (m_route_la),
      .m_route_class   (m_route_class),
      .m_ack_valid     (m_ack_valid),
      .m_ack_ready     (m_ack_ready),
      .m_ack_slice     (m_ack_slice),
      .m_ack_tracker   (m_ack_tracker),
      .m_snprsp_valid  (m_snprsp_valid),
      .m_snprsp_ready  (m_snprsp_ready),
      .m_snprsp_slice  (m_snprsp_slice),
      .m_snprsp_tracker(m_snprsp_tracker),
      .m_snprsp_shared (m_snprsp_shared),
      .m_snprsp_data   (m_snprsp_data),
      .m_snprsp_removed(m_snprsp_removed),
      .ingress_drained (ingress_drained),
      .m_wdat_valid    (m_wdat_valid),
      .m_wdat_ready    (m_wdat_ready),
      .m_wdat_slice    (m_wdat_slice),
      .m_wdat_tracker  (m_wdat_tracker),
      .m_wdat_beat     (m_wdat_beat),
      .m_wdat_kind     (m_wdat_kind),
      .m_wdat_poison   (m_wdat_poison),
      .m_wdat_mask     (m_wdat_mask),
      .m_wdat_data     (m_wdat_data),
      .s_snoop_valid   (s_snoop_valid),
      .s_snoop_ready   (s_snoop_ready),
      .s_snoop_msg     (s_snoop_msg),
      .s_comp_valid    (s_comp_valid),
      .s_comp_ready    (s_comp_ready),
      .s_comp_msg      (s_comp_msg),
      .s_line_valid    (s_line_valid),
      .s_line_ready    (s_line_ready),
      .s_line_rid      (s_line_rid),
      .s_line_home     (s_line_home),
      .s_line_state    (s_line_state),
      .s_line_poison   (s_line_poison),
      .s_line_data     (s_line_data),
      .line_space      (line_space),
      .error_valid     (error_valid),
      .error_cause     (error_cause),
      .error_count     (error_count),
      .error_la        (error_la)
  );

  // RANDOM FIELDS
  function automatic logic [41:0] random_la();
    logic [9:0] high;
    high = 10'(random_word());
    return {high, random_word()};
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] value;
    for (int word = 0; word < 8; word++) value[word*32+:32] = random_word();
    return value;
  endfunction

  `include "tb_slice_reference.svh"

  function automatic int reference_slice(logic [41:0] address);
    return slice_by_definition(address, SLICES);
  endfunction

  // EXPECTED MESSAGES
  typedef struct packed {
    logic [3:0]  slice;
    logic [2:0]  op;
    logic [7:0]  rid;
    logic [41:0] la;
    logic [3:0]  request_class;
  } route_t;

  typedef struct packed {
    logic [3:0] slice;
    logic [7:0] tracker;
    logic       shared;
    logic       data;
  } answer_t;

  typedef struct packed {
    logic [3:0]   slice;
    logic [7:0]   tracker;
    logic         beat;
    logic         kind;
    logic [3:0]   poison;
    logic [31:0]  mask;
    logic [255:0] data;
  } wdat_t;

  typedef struct packed {
    logic [7:0]   rid;
    logic [11:0]  home;
    logic [1:0]   state;
    logic [7:0]   poison;
    logic [511:0] data;
  } line_t;

  typedef struct {
    logic [11:0] home;
    int          due;
  } owed_t;

  route_t route_queue[$];
  logic [7:0] error_rid_queue[$];
  answer_t ack_queue[$];
  answer_t snprsp_queue[$];
  wdat_t wdat_queue[$];
  logic [`DMSC_SNP_W-1:0] snoop_queue[$];
  logic [`DMSC_RSPO_W-1:0] comp_queue[$];
  line_t line_queue[$];
  owed_t answers[$];  // snoops the host still has to answer
  logic [41:0] illegal_la[$];
  int snoop_sent_cycle[$];
  int route_sent_cycle[$];
  int ack_sent_cycle[$];
  int snprsp_sent_cycle[$];
  int line_sent_cycle[$];

  // HOST AND SLICE MODEL STATE
  int cycle;
  int req_credits;
  int rsp_credits;
  int dat_credits;
  int snp_given;
  int rsp_given;
  int dat_given;
  int snp_owed;
  int rsp_owed;
  int dat_owed;
  int snp_initial;
  int rsp_initial;
  int dat_initial;
  bit busy_home[4096];
  int at_host;  // snoops received and not yet answered
  bit line_beat_one;
  int expected_errors[CAUSES+1];
  int observed_errors[CAUSES+1];  // reports by their lowest cause
  int expected_total;
  int observed_total;  // errors reported, by the count of each report
  int total_errors[CAUSES+1];
  line_t current_line;
  bit snoop_offer;
  bit comp_offer;
  bit line_offer;
  line_t offered_line;
  logic [`DMSC_DATO_W-1:0] beat_expected;
  bit beat_check;
  line_t arriving_line;
  bit line_arriving;  // the line taken last cycle, whose data the port reads now

  // Traffic knobs
  int send_percent;
  int ready_percent;
  int return_percent;
  int offer_percent;
  int error_percent;
  bit block_data;
  int blocked_since;
  bit hold_host;  // the host sends nothing while its initial credits are counted
  int class_change_percent;
  int throttle_percent;  // chance per cycle that the throttle flips
  bit throttle_directed;  // the throttle follows the directed hold pattern
  logic [3:0] port_class;  // the class the port gives an offer first made this cycle
  logic [SLICES-1:0] offer_up;  // offers left standing at the end of the last cycle
  route_t offer_payload[SLICES];
  bit draining_now;  // only snoop answers leave the host, every ready is high

  // Counts for the report
  int requests_routed;
  int requests_passed;  // routed ahead of an older request for another slice
  int snoops_delivered;
  int lines_delivered;
  int blocked_snoops;
  int worst_snoop_latency;
  int fastest_route;  // cycles from the host's send to the router taking the request
  int fastest_line;  // cycles from the slice offering a line to its first beat at the host
  int fastest_response;  // cycles from the host's send to a slice taking the response
  int response_run;  // cycles in a row in which a slice took a response of the host
  int longest_response_run;
  int classes_seen;  // first offers with a class other than 0
  int throttled_waits;  // cycles a slice had a request queued and the throttle held it back
  int held_rises;  // offers standing when the throttle rose
  int held_taken;  // offers taken while the throttle was high
  bit throttle_last;

  task automatic clear_model();
    route_queue.delete();
    error_rid_queue.delete();
    ack_queue.delete();
    snprsp_queue.delete();
    wdat_queue.delete();
    snoop_queue.delete();
    comp_queue.delete();
    line_queue.delete();
    answers.delete();
    illegal_la.delete();
    snoop_sent_cycle.delete();
    route_sent_cycle.delete();
    line_sent_cycle.delete();
    ack_sent_cycle.delete();
    snprsp_sent_cycle.delete();
    response_run = 0;
    req_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    snp_given = 0;
    rsp_given = 0;
    dat_given = 0;
    snp_owed = 0;
    rsp_owed = 0;
    dat_owed = 0;
    snp_initial = 3 + random_below(6);
    rsp_initial = 2 + random_below(6);
    dat_initial = 2 + random_below(8);
    for (int home = 0; home < 4096; home++) busy_home[home] = 1'b0;
    at_host = 0;
    line_beat_one = 1'b0;
    for (int cause = 0; cause <= CAUSES; cause++) begin
      expected_errors[cause] = 0;
      observed_errors[cause] = 0;
    end
    expected_total = 0;
    observed_total = 0;
    snoop_offer = 1'b0;
    comp_offer = 1'b0;
    line_offer = 1'b0;
    line_arriving = 1'b0;
    beat_check = 1'b0;
    offer_up = '0;
    throttle = 1'b0;
    throttle_last = 1'b0;
  endtask

  function automatic int max_cycle(int first, int second);
    return (first > second) ? first : second;
  endfunction

  // OUTPUT CHECKS AT THE NEGATIVE EDGE
  task automatic check_host_side();
    if (m_snprsp_removed) $fatal(1, "tb_host_port: removed answer from a port not fenced");
    if (m_snp_valid) begin
      logic [11:0] home;
      owed_t answer;
      if (snp_given == 0) $fatal(1, "tb_host_port: snoop sent without a credit");
      snp_given--;
      if (snoop_queue.size() == 0) $fatal(1, "tb_host_port: unexpected snoop %h", m_snp_msg);
      if (m_snp_msg != snoop_queue[0]) begin
        $fatal(1, "tb_host_port: snoop %h, expected %h", m_snp_msg, snoop_queue[0]);
      end
      void'(snoop_queue.pop_front());
      // Only the wait inside the blocked segment counts, since a snoop taken before it may
      // have waited on the earlier segment's slow credit returns.
      if (block_data && cycle - max_cycle(snoop_sent_cycle[0], blocked_since) > 40) begin
        $fatal(1, "tb_host_port: snoop took %0d cycles while data was blocked", cycle - max_cycle(
               snoop_sent_cycle[0], blocked_since));
      end
      if (cycle - snoop_sent_cycle[0] > worst_snoop_latency) begin
        worst_snoop_latency = cycle - snoop_sent_cycle[0];
      end
      void'(snoop_sent_cycle.pop_front());
      home = m_snp_msg[`DMSC_SNP_HOME_LSB+:`DMSC_HOME_ID_W];
      answer.home = home;
      answer.due = cycle + 1 + random_below(block_data ? 3 : 12);
      answers.push_back(answer);
      at_host++;
      if (at_host > SNOOP_TABLE) $fatal(1, "tb_host_port: %0d snoops at the host", at_host);
      snp_owed++;
      snoops_delivered++;
      if (block_data) blocked_snoops++;
    end

    if (m_rsp_valid) begin
      if (rsp_given == 0) $fatal(1, "tb_host_port: response sent without a credit");
      rsp_given--;
      // Slice-side responses in this test never use the Error opcode.
      if (m_rsp_msg[`DMSC_RSPO_OP_LSB+:2] == `DMSC_RSPO_ERROR) begin
        if (error_rid_queue.size() == 0 || m_rsp_msg[`DMSC_RSPO_HOME_LSB+:12] != '0 ||
            m_rsp_msg[`DMSC_RSPO_RID_LSB+:8] != error_rid_queue[0]) begin
          $fatal(1, "tb_host_port: error response rid %h, expected %h",
                 m_rsp_msg[`DMSC_RSPO_RID_LSB+:8],
                 (error_rid_queue.size() != 0) ? error_rid_queue[0] : 8'h0);
        end
        void'(error_rid_queue.pop_front());
      end else begin
        if (comp_queue.size() == 0 || m_rsp_msg != comp_queue[0]) begin
          $fatal(1, "tb_host_port: response %h not expected", m_rsp_msg);
        end
        void'(comp_queue.pop_front());
      end
      rsp_owed++;
    end

    if (m_dat_valid) begin
      logic [`DMSC_DATO_W-1:0] expected;
      if (dat_given == 0) $fatal(1, "tb_host_port: data beat sent without a credit");
      dat_given--;
      if (!line_beat_one) begin
        if (line_queue.size() == 0) $fatal(1, "tb_host_port: unexpected data beat");
        current_line = line_queue.pop_front();
        if (cycle - line_sent_cycle[0] < fastest_line) fastest_line = cycle - line_sent_cycle[0];
        void'(line_sent_cycle.pop_front());
      end
      expected = '0;
      expected[`DMSC_DATO_RID_LSB+:8] = current_line.rid;
      expected[`DMSC_DATO_HOME_LSB+:12] = current_line.home;
      expected[`DMSC_DATO_BEAT_BIT] = line_beat_one;
      expected[`DMSC_DATO_STATE_LSB+:2] = current_line.state;
      expected[`DMSC_DATO_POISON_LSB+:4] = line_beat_one ? current_line.poison[7:4] :
          current_line.poison[3:0];
      expected[`DMSC_DATO_DATA_LSB+:256] = line_beat_one ? current_line.data[511:256] :
          current_line.data[255:0];
      // The message is compared once the line inputs of this cycle are driven, since a first
      // beat can come straight from the crossbar's data.
      beat_expected = expected;
      beat_check = 1'b1;
      if (line_beat_one) lines_delivered++;
      line_beat_one = !line_beat_one;
      dat_owed++;
    end

    // A report names the lowest cause of its cycle and counts every error of the cycle.
    if (error_valid) begin
      int cause;
      cause = int'(error_cause);
      if (cause < 1 || cause > CAUSES) $fatal(1, "tb_host_port: error cause %0d", cause);
      observed_errors[cause]++;
      total_errors[cause]++;
      observed_total += int'(error_count);
      if (observed_errors[cause] > expected_errors[cause]) begin
        $fatal(1, "tb_host_port: error cause %0d reported %0d times, %0d expected", cause,
               observed_errors[cause], expected_errors[cause]);
      end
      expected_total = 0;
      for (int counted = 1; counted <= CAUSES; counted++) begin
        expected_total += expected_errors[counted];
      end
      if (observed_total > expected_total) begin
        $fatal(1, "tb_host_port: %0d errors reported, %0d expected", observed_total,
               expected_total);
      end
      if (cause == CAUSE_REQUEST_OP) begin
        bit found;
        found = 1'b0;
        foreach (illegal_la[index]) if (illegal_la[index] == error_la) found = 1'b1;
        if (!found) $fatal(1, "tb_host_port: error address %h was no illegal request", error_la);
      end else if (error_la != '0) begin
        $fatal(1, "tb_host_port: error cause %0d with address %h", cause, error_la);
      end
    end
  endtask

  // PREFETCH OFFERS
  // Part of the requests follow one sequential stream, so the detector offers the lines ahead
  // of it. Each offer goes to the slice of its line, only while the detector is enabled and
  // the throttle is low, and the router's take is reported as issued.
  localparam logic [41:0] STREAM_START = 42'h155_0000_0000;
  int stride_percent;
  logic [41:0] stream_la;
  int pf_offers;
  int pf_issued_count;
  int pf_dropped_count;
  bit pf_offered_last;
  logic [3:0] pf_class_last;

  task automatic drive_prefetch();
    if (random_chance(1)) prefetch_enable = !prefetch_enable;
    if (draining_now) prefetch_enable = 1'b1;
    pf_region_write = random_chance(1);
    for (int slice = 0; slice < SLICES; slice++) m_pf_ready[slice] = random_chance(ready_percent);
  endtask

  task automatic check_prefetch();
    int offered_slice;
    if (!$onehot0(m_pf_valid)) $fatal(1, "tb_host_port: prefetch offered to two slices");
    if (m_pf_valid != '0) begin
      offered_slice = $clog2(m_pf_valid);
      if (reference_slice(m_pf_la) != offered_slice) begin
        $fatal(1, "tb_host_port: prefetch of %h offered to slice %0d", m_pf_la, offered_slice);
      end
      if (!prefetch_enable || pf_region_write || throttle) begin
        $fatal(1, "tb_host_port: prefetch offered while disabled or throttled");
      end
      if (m_pf_la <= STREAM_START || m_pf_la > stream_la + 42'd16) begin
        $fatal(1, "tb_host_port: prefetch of %h outside the stream ahead of %h", m_pf_la,
               stream_la);
      end
      // A new offer takes the class registered from the last cycle, and a standing one keeps
      // its class.
      if (m_pf_class != port_class && !(pf_offered_last && m_pf_class == pf_class_last)) begin
        $fatal(1, "tb_host_port: prefetch offer class %0d, host class %0d", m_pf_class, port_class);
      end
      pf_offers++;
    end
    pf_offered_last = (m_pf_valid != '0);
    pf_class_last   = m_pf_class;
    if (pf_issued != |(m_pf_valid & m_pf_ready)) $fatal(1, "tb_host_port: pf_issued");
    pf_issued_count += int'(pf_issued);
    pf_dropped_count += int'(pf_dropped);
  endtask

  // HOST SENDS
  // Credits seen in this cycle's pulses are counted after the sends, so a credit is used
  // from the cycle after its pulse.
  task automatic host_send();
    s_req_valid = 1'b0;
    s_rsp_valid = 1'b0;
    s_dat_valid = 1'b0;
    if (hold_host) return;

    if (req_credits > 0 && !draining_now && random_chance(send_percent)) begin
      route_t route;
      logic [2:0] op;
      op = random_chance(error_percent) ? 3'(6 + random_below(2)) : 3'(random_below(6));
      route.op = op;
      route.rid = 8'(random_word());
      route.la = random_la();
      if (random_chance(stride_percent)) begin
        route.la = stream_la;
        stream_la++;
      end
      route.slice = 4'(reference_slice(route.la));
      route.request_class = 4'd0;  // taken at the first offer
      s_req_msg = '0;
      s_req_msg[`DMSC_REQ_OP_LSB+:3] = op;
      s_req_msg[`DMSC_REQ_RID_LSB+:8] = route.rid;
      s_req_msg[`DMSC_REQ_LA_LSB+:42] = route.la;
      s_req_valid = 1'b1;
      req_credits--;
      if (op > 3'd5) begin
        error_rid_queue.push_back(route.rid);
        illegal_la.push_back(route.la);
        expected_errors[CAUSE_REQUEST_OP]++;
      end else begin
        route_queue.push_back(route);
        route_sent_cycle.push_back(cycle);
      end
    end

    if (rsp_credits > 0) begin
      answer_t answer;
      logic [1:0] op;
      logic [11:0] home;
      bit send;
      send = 1'b0;
      op = `DMSC_RSPI_COMP_ACK;
      home = '0;
      answer = '0;
      if (answers.size() != 0 && answers[0].due <= cycle) begin
        owed_t owed;
        owed = answers.pop_front();
        at_host--;
        op = `DMSC_RSPI_SNP_RESP;
        home = owed.home;
        answer.slice = home[11:8];
        answer.tracker = home[7:0];
        answer.shared = random_chance(50);
        answer.data = random_chance(50);
        snprsp_queue.push_back(answer);
        snprsp_sent_cycle.push_back(cycle);
        send = 1'b1;
      end else if (!draining_now && random_chance(send_percent)) begin
        send = 1'b1;
        answer.shared = random_chance(50);
        answer.data = random_chance(50);
        if (random_chance(error_percent)) begin
          case (random_below(
              3
          ) + ((SLICES == 16) ? 1 : 0))
            0: begin
              op   = 2'(random_below(4));
              home = {4'(SLICES + random_below(16 - SLICES)), 8'(random_word())};
              expected_errors[CAUSE_RESPONSE_HOME]++;
            end
            1: begin
              op   = 2'(2 + random_below(2));
              home = {4'(random_below(SLICES)), 8'(random_word())};
              expected_errors[CAUSE_RESPONSE_OP]++;
            end
            default: begin
              op   = `DMSC_RSPI_SNP_RESP;
              home = {4'(random_below(SLICES)), 8'(BOGUS_TRACKER + random_below(50))};
              expected_errors[CAUSE_SNOOP_RESPONSE]++;
            end
          endcase
        end else begin
          home = {4'(random_below(SLICES)), 8'(random_word())};
          answer.slice = home[11:8];
          answer.tracker = home[7:0];
          ack_queue.push_back(answer);
          ack_sent_cycle.push_back(cycle);
        end
      end
      if (send) begin
        s_rsp_msg = '0;
        s_rsp_msg[`DMSC_RSPI_OP_LSB+:2] = op;
        s_rsp_msg[`DMSC_RSPI_HOME_LSB+:12] = home;
        s_rsp_msg[`DMSC_RSPI_STATE_BIT] = answer.shared;
        s_rsp_msg[`DMSC_RSPI_DATA_BIT] = answer.data;
        s_rsp_valid = 1'b1;
        rsp_credits--;
      end
    end

    if (dat_credits > 0 && !draining_now && random_chance(send_percent)) begin
      wdat_t beat;
      logic [11:0] home;
      beat.tracker = 8'(random_word());
      beat.beat = random_chance(50);
      beat.kind = random_chance(50);
      beat.poison = 4'(random_word());
      beat.mask = random_word();
      beat.data = random_beat();
      if (SLICES < 16 && random_chance(error_percent)) begin
        beat.slice = 4'(SLICES + random_below(16 - SLICES));
        expected_errors[CAUSE_DATA_HOME]++;
      end else begin
        beat.slice = 4'(random_below(SLICES));
        wdat_queue.push_back(beat);
      end
      home = {beat.slice, beat.tracker};
      s_dat_msg = '0;
      s_dat_msg[`DMSC_DATI_HOME_LSB+:12] = home;
      s_dat_msg[`DMSC_DATI_BEAT_BIT] = beat.beat;
      s_dat_msg[`DMSC_DATI_KIND_BIT] = beat.kind;
      s_dat_msg[`DMSC_DATI_POISON_LSB+:4] = beat.poison;
      s_dat_msg[`DMSC_DATI_MASK_LSB+:32] = beat.mask;
      s_dat_msg[`DMSC_DATI_DATA_LSB+:256] = beat.data;
      s_dat_valid = 1'b1;
      dat_credits--;
    end
  endtask

  // EGRESS CREDIT RETURN BY THE HOST
  task automatic host_return();
    m_snp_credit = 1'b0;
    m_rsp_credit = 1'b0;
    m_dat_credit = 1'b0;
    if (snp_initial > 0) begin
      m_snp_credit = 1'b1;
      snp_initial--;
    end else if (snp_owed > 0 && random_chance(return_percent)) begin
      m_snp_credit = 1'b1;
      snp_owed--;
    end
    if (rsp_initial > 0) begin
      m_rsp_credit = 1'b1;
      rsp_initial--;
    end else if (rsp_owed > 0 && random_chance(return_percent)) begin
      m_rsp_credit = 1'b1;
      rsp_owed--;
    end
    if (dat_initial > 0) begin
      m_dat_credit = 1'b1;
      dat_initial--;
    end else if (dat_owed > 0 && !block_data && random_chance(return_percent)) begin
      m_dat_credit = 1'b1;
      dat_owed--;
    end
    snp_given += int'(m_snp_credit);
    rsp_given += int'(m_rsp_credit);
    dat_given += int'(m_dat_credit);
  endtask

  // SLICE-SIDE SOURCES
  // Each source holds its offer until it is taken.
  task automatic slice_offer(bit draining);
    if (!snoop_offer && !draining && random_chance(offer_percent)) begin
      logic [11:0] home;
      home = {4'(random_below(SLICES)), 8'(random_below(128))};
      if (!busy_home[home]) begin
        s_snoop_msg = '0;
        s_snoop_msg[`DMSC_SNP_OP_LSB] = random_chance(50);
        s_snoop_msg[`DMSC_SNP_HOME_LSB+:12] = home;
        s_snoop_msg[`DMSC_SNP_LA_LSB+:42] = random_la();
        snoop_offer = 1'b1;
      end
    end
    if (!comp_offer && !draining && random_chance(offer_percent)) begin
      s_comp_msg = '0;
      s_comp_msg[`DMSC_RSPO_OP_LSB+:2] = 2'(random_below(3));
      s_comp_msg[`DMSC_RSPO_RID_LSB+:8] = 8'(random_word());
      s_comp_msg[`DMSC_RSPO_HOME_LSB+:12] = {4'(random_below(SLICES)), 8'(random_word())};
      comp_offer = 1'b1;
    end
    if (!line_offer && !draining && random_chance(offer_percent)) begin
      offered_line.rid = 8'(random_word());
      offered_line.home = {4'(random_below(SLICES)), 8'(random_word())};
      offered_line.state = 2'(random_below(3));
      offered_line.poison = 8'(random_word());
      offered_line.data = {random_beat(), random_beat()};
      line_offer = 1'b1;
    end
    // A line's data follows its handshake by one cycle, and is noise in any other cycle.
    if (line_arriving) begin
      s_line_rid = arriving_line.rid;
      s_line_home = arriving_line.home;
      s_line_state = arriving_line.state;
      s_line_poison = arriving_line.poison;
      s_line_data = arriving_line.data;
    end else begin
      s_line_rid = 8'(random_word());
      s_line_home = 12'(random_word());
      s_line_state = 2'(random_word());
      s_line_poison = 8'(random_word());
      s_line_data = {random_beat(), random_beat()};
    end
    line_arriving = 1'b0;
    s_snoop_valid = snoop_offer;
    s_comp_valid  = comp_offer;
    s_line_valid  = line_offer;
  endtask

  // HANDSHAKES AFTER THE INPUTS SETTLE
  task automatic take_handshakes();
    if (s_snoop_valid && s_snoop_ready) begin
      snoop_queue.push_back(s_snoop_msg);
      snoop_sent_cycle.push_back(cycle);
      busy_home[s_snoop_msg[`DMSC_SNP_HOME_LSB+:12]] = 1'b1;
      snoop_offer = 1'b0;
    end
    if (s_comp_valid && s_comp_ready) begin
      comp_queue.push_back(s_comp_msg);
      comp_offer = 1'b0;
    end
    if (s_line_valid && s_line_ready) begin
      line_queue.push_back(offered_line);
      arriving_line = offered_line;
      line_arriving = 1'b1;
      line_sent_cycle.push_back(cycle);
      line_offer = 1'b0;
    end

    // THROTTLE AND HELD OFFERS
    // An offer left standing stays with its payload until it is taken, and while the throttle
    // is high no other offer goes up.
    for (int slice = 0; slice < SLICES; slice++) begin
      route_t offered;
      offered.slice = 4'(slice);
      offered.op = m_route_op[slice*3+:3];
      offered.rid = m_route_rid[slice*8+:8];
      offered.la = m_route_la[slice*42+:42];
      offered.request_class = m_route_class[slice*4+:4];
      // An illegal request still waiting for its error answer may hold back every offer.
      if (offer_up[slice] && m_route_valid[slice] && offered != offer_payload[slice]) begin
        $fatal(1, "tb_host_port: offer to slice %0d changed before it was taken", slice);
      end
      if (offer_up[slice] && !m_route_valid[slice] && error_rid_queue.size() == 0) begin
        $fatal(1, "tb_host_port: offer to slice %0d withdrawn before it was taken", slice);
      end
      if (m_route_valid[slice] && !offer_up[slice]) begin
        if (offered.request_class != port_class) begin
          $fatal(1, "tb_host_port: first offer to slice %0d has class %0d, the port's is %0d",
                 slice, offered.request_class, port_class);
        end
        if (port_class != 4'd0) classes_seen++;
      end
      if (throttle && !offer_up[slice] && m_route_valid[slice]) begin
        $fatal(1, "tb_host_port: new offer to slice %0d under the throttle", slice);
      end
      if (throttle && !offer_up[slice]) begin
        foreach (route_queue[index]) begin
          if (int'(route_queue[index].slice) == slice && route_sent_cycle[index] < cycle) begin
            throttled_waits++;
            break;
          end
        end
      end
      if (offer_up[slice] && throttle && !throttle_last) held_rises++;
      if (offer_up[slice] && throttle && m_route_ready[slice]) held_taken++;
      offer_payload[slice] = offered;
    end
    offer_up = m_route_valid & ~m_route_ready;
    throttle_last = throttle;

    // A request waits only for its own slice, unless an illegal request holds every offer or
    // the throttle holds back new ones.
    if (error_rid_queue.size() == 0 && !throttle) begin
      foreach (route_queue[index]) begin
        if (route_sent_cycle[index] < cycle && !m_route_valid[int'(route_queue[index].slice)]) begin
          $fatal(1, "tb_host_port: no offer to slice %0d, which has a request waiting",
                 route_queue[index].slice);
        end
      end
    end

    // Each slice takes the oldest request queued for it, and several slices can take one in
    // the same cycle.
    for (int slice = 0; slice < SLICES; slice++) begin
      if (m_route_valid[slice] && m_route_ready[slice]) begin
        route_t route;
        int oldest;
        route.slice = 4'(slice);
        route.op = m_route_op[slice*3+:3];
        route.rid = m_route_rid[slice*8+:8];
        route.la = m_route_la[slice*42+:42];
        route.request_class = 4'd0;
        oldest = -1;
        for (int index = 0; index < route_queue.size() && oldest < 0; index++) begin
          if (int'(route_queue[index].slice) == slice) oldest = index;
        end
        if (oldest < 0 || route != route_queue[oldest]) begin
          $fatal(1, "tb_host_port: request %h routed to slice %0d not expected", route, slice);
        end
        if (oldest != 0) requests_passed++;
        route_queue.delete(oldest);
        if (cycle - route_sent_cycle[oldest] < fastest_route) begin
          fastest_route = cycle - route_sent_cycle[oldest];
        end
        route_sent_cycle.delete(oldest);
        requests_routed++;
      end
    end
    if (m_ack_valid && m_ack_ready) begin
      if (ack_queue.size() == 0 || m_ack_slice != ack_queue[0].slice ||
          m_ack_tracker != ack_queue[0].tracker) begin
        $fatal(1, "tb_host_port: CompAck %h/%h not expected", m_ack_slice, m_ack_tracker);
      end
      void'(ack_queue.pop_front());
      if (cycle - ack_sent_cycle[0] < fastest_response) begin
        fastest_response = cycle - ack_sent_cycle[0];
      end
      void'(ack_sent_cycle.pop_front());
    end
    if (m_snprsp_valid && m_snprsp_ready) begin
      answer_t answer;
      answer.slice = m_snprsp_slice;
      answer.tracker = m_snprsp_tracker;
      answer.shared = m_snprsp_shared;
      answer.data = m_snprsp_data;
      if (snprsp_queue.size() == 0 || answer != snprsp_queue[0]) begin
        $fatal(1, "tb_host_port: snoop response %h not expected", answer);
      end
      void'(snprsp_queue.pop_front());
      if (cycle - snprsp_sent_cycle[0] < fastest_response) begin
        fastest_response = cycle - snprsp_sent_cycle[0];
      end
      void'(snprsp_sent_cycle.pop_front());
      busy_home[{m_snprsp_slice, m_snprsp_tracker}] = 1'b0;
    end
    if ((m_ack_valid && m_ack_ready) || (m_snprsp_valid && m_snprsp_ready)) begin
      response_run++;
      if (response_run > longest_response_run) longest_response_run = response_run;
    end else begin
      response_run = 0;
    end
    if (m_wdat_valid && m_wdat_ready) begin
      wdat_t beat;
      beat.slice = m_wdat_slice;
      beat.tracker = m_wdat_tracker;
      beat.beat = m_wdat_beat;
      beat.kind = m_wdat_kind;
      beat.poison = m_wdat_poison;
      beat.mask = m_wdat_mask;
      beat.data = m_wdat_data;
      if (wdat_queue.size() == 0 || beat != wdat_queue[0]) begin
        $fatal(1, "tb_host_port: data beat for %h/%h not expected", m_wdat_slice, m_wdat_tracker);
      end
      void'(wdat_queue.pop_front());
    end
  endtask

  // THROTTLE PATTERN
  // The directed pattern stalls the router with offers standing, raises the throttle under
  // them, then lets the router take them while the throttle stays high. The throttle changes
  // only here, after the negative edge, so the model sees every offer the router can take.
  int directed_cycle;

  task automatic drive_throttle();
    if (draining_now || (throttle_percent == 0 && !throttle_directed)) begin
      throttle = 1'b0;
    end else if (throttle_directed) begin
      throttle = (directed_cycle % 60) >= 15 && (directed_cycle % 60) < 50;
      directed_cycle++;
    end else if (random_chance(throttle_percent)) begin
      throttle = !throttle;
    end
  endtask

  task automatic step();
    bit req_pulse;
    bit rsp_pulse;
    bit dat_pulse;
    @(negedge clk);
    cycle++;
    check_host_side();
    req_pulse = s_req_credit;
    rsp_pulse = s_rsp_credit;
    dat_pulse = s_dat_credit;
    if (!init_done && (req_pulse || rsp_pulse || dat_pulse)) begin
      $fatal(1, "tb_host_port: ingress credit before init done");
    end

    // The port registers the class, so an offer first made in this cycle carries the value
    // driven in the last one.
    port_class = host_class;
    if (random_chance(class_change_percent)) host_class = 4'(random_word());
    drive_throttle();

    host_send();
    if (draining_now) begin
      m_route_ready  = '1;
      m_ack_ready    = 1'b1;
      m_snprsp_ready = 1'b1;
      m_wdat_ready   = 1'b1;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        m_route_ready[slice] = !block_data && random_chance(ready_percent) &&
            !(throttle_directed && ((directed_cycle - 1) % 60) < 25);
      end
      m_wdat_ready   = !block_data && random_chance(ready_percent);
      m_ack_ready    = block_data || random_chance(ready_percent);
      m_snprsp_ready = block_data || random_chance(ready_percent);
    end
    host_return();
    slice_offer(draining_now);
    drive_prefetch();
    #1;
    check_prefetch();
    if (beat_check && m_dat_msg != beat_expected) begin
      $fatal(1, "tb_host_port: data beat %0d of rid %h differs",
             beat_expected[`DMSC_DATO_BEAT_BIT], beat_expected[`DMSC_DATO_RID_LSB+:8]);
    end
    beat_check = 1'b0;
    take_handshakes();

    req_credits += int'(req_pulse);
    rsp_credits += int'(rsp_pulse);
    dat_credits += int'(dat_pulse);
    if (req_credits > REQ_CREDITS || rsp_credits > RSP_CREDITS || dat_credits > DAT_CREDITS) begin
      $fatal(1, "tb_host_port: more ingress credits than the queues hold");
    end
  endtask

  // HOST REMOVAL WITH CREDITS HELD
  // The host holds the most egress credits a channel allows when its port is fenced. A snoop
  // taken in the cycle the fence rises still leaves, and the fenced port answers it for its
  // host. Ten cycles after the fence falls the next host returns one credit per channel, and
  // the port then sends exactly one message on each while the slices offer more.
  localparam FENCE_CYCLES = 16;
  localparam logic [11:0] FENCE_HOME = 12'h005;

  int removal_snoops;
  int removal_responses;
  int removal_beats;
  int removal_answers;

  function automatic logic [`DMSC_SNP_W-1:0] removal_snoop(logic [11:0] home);
    logic [`DMSC_SNP_W-1:0] message;
    message = '0;
    message[`DMSC_SNP_HOME_LSB+:12] = home;
    message[`DMSC_SNP_LA_LSB+:42] = random_la();
    return message;
  endfunction

  task automatic removal_cycle();
    @(negedge clk);
    cycle++;
    m_snp_credit = 1'b0;
    m_rsp_credit = 1'b0;
    m_dat_credit = 1'b0;
    removal_snoops += int'(m_snp_valid);
    removal_responses += int'(m_rsp_valid);
    removal_beats += int'(m_dat_valid);
    #1;
    if (m_snprsp_valid) begin
      if (!m_snprsp_removed || {m_snprsp_slice, m_snprsp_tracker} != FENCE_HOME) begin
        $fatal(1, "tb_host_port: answer %h/%h from the removed port", m_snprsp_slice,
               m_snprsp_tracker);
      end
      removal_answers++;
    end
  endtask

  // No message offered on either side, and every slice-side output taken at once.
  task automatic idle_messages();
    s_req_valid = 1'b0;
    s_rsp_valid = 1'b0;
    s_dat_valid = 1'b0;
    s_snoop_valid = 1'b0;
    s_comp_valid = 1'b0;
    s_line_valid = 1'b0;
    m_route_ready = '1;
    m_ack_ready = 1'b1;
    m_snprsp_ready = 1'b1;
    m_wdat_ready = 1'b1;
  endtask

  task automatic removal_case();
    bit snoop_taken;
    bit comp_taken;
    bit line_taken;
    logic [`DMSC_SNP_W-1:0] fence_snoop;
    logic [`DMSC_SNP_W-1:0] next_snoop;
    logic [`DMSC_RSPO_W-1:0] next_comp;

    hold_host = 1'b1;
    idle_messages();
    removal_snoops = 0;
    removal_responses = 0;
    removal_beats = 0;
    removal_answers = 0;

    // Credits up to the limit on every channel
    for (int pulse = 0; pulse < EGRESS_CREDIT_MAX; pulse++) begin
      removal_cycle();
      m_snp_credit = (snp_given < EGRESS_CREDIT_MAX);
      m_rsp_credit = (rsp_given < EGRESS_CREDIT_MAX);
      m_dat_credit = (dat_given < EGRESS_CREDIT_MAX);
      snp_given += int'(m_snp_credit);
      rsp_given += int'(m_rsp_credit);
      dat_given += int'(m_dat_credit);
    end
    removal_cycle();
    removal_cycle();
    if (snp_given != EGRESS_CREDIT_MAX || rsp_given != EGRESS_CREDIT_MAX ||
        dat_given != EGRESS_CREDIT_MAX || removal_snoops + removal_responses + removal_beats != 0)
    begin
      $fatal(1, "tb_host_port: egress credits %0d/%0d/%0d before the removal", snp_given,
             rsp_given, dat_given);
    end

    // Fence with a snoop taken as it rises
    fence = 1'b1;
    host_enable = 1'b0;
    fence_snoop = removal_snoop(FENCE_HOME);
    s_snoop_msg = fence_snoop;
    s_snoop_valid = 1'b1;
    #1;
    if (!s_snoop_ready) $fatal(1, "tb_host_port: snoop not taken as the fence rose");
    removal_cycle();
    s_snoop_valid = 1'b0;
    if (removal_snoops != 1 || m_snp_msg != fence_snoop) begin
      $fatal(1, "tb_host_port: snoop taken as the fence rose did not leave");
    end
    for (int wait_cycle = 1; wait_cycle < FENCE_CYCLES; wait_cycle++) removal_cycle();
    if (removal_snoops + removal_responses + removal_beats != 1 || removal_answers != 1) begin
      $fatal(1, "tb_host_port: %0d messages sent and %0d snoops answered while fenced",
             removal_snoops + removal_responses + removal_beats, removal_answers);
    end

    // Next host with one credit per channel
    fence = 1'b0;
    host_enable = 1'b1;
    for (int wait_cycle = 0; wait_cycle < 10; wait_cycle++) removal_cycle();
    if (removal_snoops + removal_responses + removal_beats != 1) begin
      $fatal(1, "tb_host_port: message sent before the next host returned a credit");
    end
    removal_snoops = 0;
    m_snp_credit = 1'b1;
    m_rsp_credit = 1'b1;
    m_dat_credit = 1'b1;

    // Slices offer two snoops, two responses and a line
    next_snoop = removal_snoop(FENCE_HOME + 12'd1);
    next_comp = '0;
    next_comp[`DMSC_RSPO_OP_LSB+:2] = 2'(random_below(3));
    next_comp[`DMSC_RSPO_RID_LSB+:8] = 8'(random_word());
    s_snoop_msg = next_snoop;
    s_snoop_valid = 1'b1;
    s_comp_msg = next_comp;
    s_comp_valid = 1'b1;
    offered_line.rid = 8'(random_word());
    offered_line.home = {4'd0, 8'(random_word())};
    offered_line.state = 2'(random_below(3));
    offered_line.poison = 8'(random_word());
    offered_line.data = {random_beat(), random_beat()};
    s_line_rid = offered_line.rid;
    s_line_home = offered_line.home;
    s_line_state = offered_line.state;
    s_line_poison = offered_line.poison;
    s_line_data = offered_line.data;
    s_line_valid = 1'b1;
    for (int offer = 0; offer < 40; offer++) begin
      #1;
      snoop_taken = s_snoop_valid && s_snoop_ready;
      comp_taken  = s_comp_valid && s_comp_ready;
      line_taken  = s_line_valid && s_line_ready;
      removal_cycle();
      if (snoop_taken) begin
        s_snoop_valid = (s_snoop_msg == next_snoop);
        s_snoop_msg   = removal_snoop(FENCE_HOME + 12'd2);
      end
      if (comp_taken) begin
        s_comp_valid = (s_comp_msg == next_comp);
        s_comp_msg[`DMSC_RSPO_RID_LSB+:8] = s_comp_msg[`DMSC_RSPO_RID_LSB+:8] + 8'd1;
      end
      if (line_taken) s_line_valid = 1'b0;
      if (m_dat_valid && (m_dat_msg[`DMSC_DATO_BEAT_BIT] ||
          m_dat_msg[`DMSC_DATO_RID_LSB+:8] != offered_line.rid)) begin
        $fatal(1, "tb_host_port: first beat after the removal is not beat 0 of the line");
      end
      if (m_snp_valid && m_snp_msg != next_snoop) begin
        $fatal(1, "tb_host_port: snoop after the removal differs");
      end
      if (m_rsp_valid && m_rsp_msg != next_comp) begin
        $fatal(1, "tb_host_port: response after the removal differs");
      end
    end
    if (removal_snoops != 1 || removal_responses != 1 || removal_beats != 1) begin
      $fatal(1, "tb_host_port: %0d snoops, %0d responses and %0d beats sent on one credit each",
             removal_snoops, removal_responses, removal_beats);
    end
    s_snoop_valid = 1'b0;
    s_comp_valid  = 1'b0;
  endtask

  // ERRORS OF SEVERAL CHANNELS IN ONE CYCLE
  // From a reset the host sends a response with opcode 2 or 3 and a data beat for the slice
  // the build does not have, together in each of n cycles in a row. Every error must be
  // reported, 2n in all. Then an illegal request heads a full request window while its
  // Error response waits for an egress credit, and for six cycles the host sends a request
  // without a credit, a response error and a data error in every cycle. The credit given in
  // the second of them releases the illegal request, so one cycle holds an error on every
  // channel, and every error of the six cycles must be reported.
  localparam BURST_CYCLES = 6;

  int burst_reported;  // errors reported, by the count of each report
  int burst_largest;  // most errors in one report
  logic [41:0] burst_largest_la;
  logic [3:0] burst_largest_cause;
  bit burst_all_channels;  // every channel raised an error in one cycle
  int burst_no_credit;  // requests sent without a credit

  // One cycle of the directed cases. Sends are driven for this cycle, and the credits seen in
  // it are counted afterwards, so they are used from the next cycle.
  task automatic burst_cycle(bit request, bit request_illegal, bit errors, bit rsp_credit);
    @(negedge clk);
    cycle++;
    if (error_valid) begin
      burst_reported += int'(error_count);
      if (int'(error_count) > burst_largest) begin
        burst_largest = int'(error_count);
        burst_largest_cause = error_cause;
        burst_largest_la = error_la;
      end
    end
    s_req_valid = request;
    if (request) begin
      s_req_msg = '0;
      s_req_msg[`DMSC_REQ_OP_LSB+:3] = request_illegal ? 3'(6 + random_below(2)) :
          3'(random_below(6));
      s_req_msg[`DMSC_REQ_RID_LSB+:8] = 8'(random_word());
      s_req_msg[`DMSC_REQ_LA_LSB+:42] = random_la();
      if (req_credits > 0) begin
        req_credits--;
        if (request_illegal) illegal_la.push_back(s_req_msg[`DMSC_REQ_LA_LSB+:42]);
      end else begin
        burst_no_credit++;
      end
    end
    s_rsp_valid = errors;
    s_dat_valid = errors;
    if (errors) begin
      if (rsp_credits == 0 || dat_credits == 0) begin
        $fatal(1, "tb_host_port: host out of credits in the error cycles (%0d %0d)", rsp_credits,
               dat_credits);
      end
      rsp_credits--;
      dat_credits--;
      s_rsp_msg = '0;
      s_rsp_msg[`DMSC_RSPI_OP_LSB+:2] = 2'(2 + random_below(2));
      s_rsp_msg[`DMSC_RSPI_HOME_LSB+:12] = {4'(random_below(SLICES)), 8'(random_word())};
      s_dat_msg = '0;
      s_dat_msg[`DMSC_DATI_HOME_LSB+:12] = {4'(SLICES), 8'(random_word())};
      s_dat_msg[`DMSC_DATI_DATA_LSB+:256] = random_beat();
    end
    m_rsp_credit = rsp_credit;
    #1;
    if (u_dut.error_event[1] && |u_dut.error_event[4:2] && u_dut.error_event[5] &&
        u_dut.error_event[6]) begin
      burst_all_channels = 1'b1;
    end
    req_credits += int'(s_req_credit);
    rsp_credits += int'(s_rsp_credit);
    dat_credits += int'(s_dat_credit);
  endtask

  task automatic burst_idle(int cycles);
    for (int index = 0; index < cycles; index++) burst_cycle(1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic burst_reset();
    rst = 1'b1;
    init_done = 1'b0;
    fence = 1'b0;
    host_enable = 1'b1;
    throttle = 1'b0;
    idle_messages();
    m_snp_credit = 1'b0;
    m_rsp_credit = 1'b0;
    m_dat_credit = 1'b0;
    m_pf_ready = '0;
    prefetch_enable = 1'b0;
    illegal_la.delete();
    repeat (3) @(negedge clk);
    rst = 1'b0;
    init_done = 1'b1;
    req_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    burst_idle(16);
    if (req_credits != REQ_CREDITS || rsp_credits != RSP_CREDITS || dat_credits != DAT_CREDITS) begin
      $fatal(1, "tb_host_port: %0d/%0d/%0d credits before the error cycles", req_credits,
             rsp_credits, dat_credits);
    end
  endtask

  task automatic burst_case();
    int expected;
    logic [41:0] held_la;
    int lengths[3] = '{1, 2, BURST_CYCLES};

    // A response error and a data error in each of n cycles
    burst_reset();
    foreach (lengths[index]) begin
      int rounds;
      rounds = lengths[index];
      burst_reported = 0;
      burst_largest = 0;
      for (int round = 0; round < rounds; round++) burst_cycle(1'b0, 1'b0, 1'b1, 1'b0);
      burst_idle(10);
      if (burst_reported != 2 * rounds || burst_largest != 2) begin
        $fatal(1, "tb_host_port: %0d error cycles reported %0d errors, %0d expected, %0d at most",
               rounds, burst_reported, 2 * rounds, burst_largest);
      end
    end

    // An illegal request at the head of a full window, held while its Error response waits.
    // Only the first two answers fit the response queue, and every request behind the third
    // waits with it, so the host's request credits run out.
    burst_reset();
    burst_reported = 0;
    for (int index = 0; index < 4 * REQ_CREDITS; index++) begin
      burst_cycle(req_credits > 0, 1'b1, 1'b0, 1'b0);
    end
    burst_idle(6);
    if (req_credits != 0 || burst_reported != 2 || illegal_la.size() < 3) begin
      $fatal(1, "tb_host_port: %0d request credits left and %0d errors reported", req_credits,
             burst_reported);
    end
    held_la = illegal_la[2];

    // Errors on every channel. The credit makes room in the response queue, and the held
    // request's error arrives within the six cycles. The host sends a request whenever it
    // holds no credit, which stops once the dropped request's credit is back.
    $assertoff(0, u_dut.u_checker.u_req.a_send_with_credit);
    burst_reported = 0;
    burst_largest = 0;
    burst_all_channels = 1'b0;
    burst_no_credit = 0;
    for (int round = 0; round < BURST_CYCLES; round++) begin
      burst_cycle(req_credits == 0, 1'b0, 1'b1, round == 1);
    end
    burst_idle(10);
    $asserton(0, u_dut.u_checker.u_req.a_send_with_credit);
    expected = 2 * BURST_CYCLES + burst_no_credit + 1;
    if (!burst_all_channels) $fatal(1, "tb_host_port: no cycle had an error on every channel");
    if (burst_reported != expected || burst_largest != 4 ||
        burst_largest_cause != 4'(CAUSE_REQUEST_OP) || burst_largest_la != held_la) begin
      $fatal(1, "tb_host_port: %0d errors reported, %0d expected, %0d at most (cause %0d, %h, %h)",
             burst_reported, expected, burst_largest, burst_largest_cause, burst_largest_la,
             held_la);
    end
    rst = 1'b1;
    $display("tb_host_port %0d slices: %0d errors in %0d cycles on every channel all reported",
             SLICES, burst_reported, BURST_CYCLES);
  endtask

  // TEST PLAN
  // The plan is a list of segments run by one loop, so the cycle task is expanded once.
  typedef enum {
    SEGMENT_RESET,
    SEGMENT_INIT_WAIT,
    SEGMENT_INIT_COUNT,
    SEGMENT_TRAFFIC,
    SEGMENT_BLOCKED,
    SEGMENT_DRAIN
  } segment_kind_t;

  typedef struct {
    segment_kind_t kind;
    int cycles;
    int style;
  } segment_t;

  segment_t plan[$];
  int req_seen;
  int rsp_seen;
  int dat_seen;
  int snoops_before;

  // RESET IN TRAFFIC
  // The host's own reset acts at the same edge as the port's, so in the first cycle of the
  // reset the host keeps this cycle's sends and sends on every channel where it still holds
  // a credit. The port takes none of them and returns no credit in any cycle of the reset.
  int reset_sends;  // first cycles of a reset in which the host sent

  task automatic host_into_reset();
    if (!s_req_valid && req_credits > 0) begin
      s_req_msg = '0;
      s_req_msg[`DMSC_REQ_OP_LSB+:3] = 3'(random_below(6));
      s_req_msg[`DMSC_REQ_RID_LSB+:8] = 8'(random_word());
      s_req_msg[`DMSC_REQ_LA_LSB+:42] = random_la();
      s_req_valid = 1'b1;
    end
    if (!s_rsp_valid && rsp_credits > 0) begin
      s_rsp_msg = '0;
      s_rsp_msg[`DMSC_RSPI_OP_LSB+:2] = `DMSC_RSPI_COMP_ACK;
      s_rsp_msg[`DMSC_RSPI_HOME_LSB+:12] = {4'(random_below(SLICES)), 8'(random_word())};
      s_rsp_valid = 1'b1;
    end
    if (!s_dat_valid && dat_credits > 0) begin
      s_dat_msg = '0;
      s_dat_msg[`DMSC_DATI_HOME_LSB+:12] = {4'(random_below(SLICES)), 8'(random_word())};
      s_dat_msg[`DMSC_DATI_DATA_LSB+:256] = random_beat();
      s_dat_valid = 1'b1;
    end
    reset_sends += int'(s_req_valid || s_rsp_valid || s_dat_valid);
  endtask

  task automatic check_reset_cycle();
    #1;
    if (u_dut.req_accept || u_dut.rsp_accept || u_dut.dat_accept) begin
      $fatal(1, "tb_host_port: message taken during reset (%0b %0b %0b)", u_dut.req_accept,
             u_dut.rsp_accept, u_dut.dat_accept);
    end
    if (s_req_credit || s_rsp_credit || s_dat_credit) begin
      $fatal(1, "tb_host_port: ingress credit during reset");
    end
  endtask

  task automatic add_segment(segment_kind_t kind, int cycles, int style);
    segment_t segment;
    segment.kind   = kind;
    segment.cycles = cycles;
    segment.style  = style;
    plan.push_back(segment);
  endtask

  // Credits must start in the cycle after init done and come one per cycle.
  task automatic add_reset(int reset_cycles, int init_cycles);
    add_segment(SEGMENT_RESET, reset_cycles, 0);
    add_segment(SEGMENT_INIT_WAIT, init_cycles, 0);
    add_segment(SEGMENT_INIT_COUNT, 12, 0);
  endtask

  task automatic set_style(int style);
    class_change_percent = (style == 2) ? 0 : 5;
    throttle_percent = (style == 1 || style == 3) ? 4 : 0;
    throttle_directed = (style == 5);
    directed_cycle = 0;
    case (style)
      0: begin
        send_percent   = 100;
        ready_percent  = 100;
        return_percent = 100;
        offer_percent  = 100;
        error_percent  = 2;
      end
      1: begin
        send_percent   = 80;
        ready_percent  = 30;
        return_percent = 40;
        offer_percent  = 80;
        error_percent  = 10;
      end
      2: begin
        send_percent   = 100;
        ready_percent  = 100;
        return_percent = 100;
        offer_percent  = 100;
        error_percent  = 0;
      end
      default: begin
        send_percent   = 10 + random_below(91);
        ready_percent  = 10 + random_below(91);
        return_percent = 10 + random_below(91);
        offer_percent  = 10 + random_below(91);
        error_percent  = random_below(15);
      end
    endcase
  endtask

  task automatic begin_segment(segment_t segment);
    block_data   = 1'b0;
    draining_now = 1'b0;
    case (segment.kind)
      SEGMENT_RESET: begin
        rst = 1'b1;
        init_done = 1'b0;
        host_into_reset();
        clear_model();
        s_snoop_valid = 1'b0;
        s_comp_valid  = 1'b0;
        s_line_valid  = 1'b0;
        m_snp_credit  = 1'b0;
        m_rsp_credit  = 1'b0;
        m_dat_credit  = 1'b0;
      end
      SEGMENT_INIT_WAIT: begin
        // Slice-side traffic starts in the first cycle after reset, the host waits for credits.
        rst = 1'b0;
        hold_host = 1'b1;
      end
      SEGMENT_INIT_COUNT: begin
        init_done = 1'b1;
        req_seen  = 0;
        rsp_seen  = 0;
        dat_seen  = 0;
      end
      SEGMENT_TRAFFIC: set_style(segment.style);
      SEGMENT_BLOCKED: begin
        // Data path blocked, the snoop path must keep moving.
        set_style(2);
        block_data = 1'b1;
        blocked_since = cycle;
        snoops_before = blocked_snoops;
      end
      default: begin
        return_percent = 100;
        draining_now = 1'b1;
        throttle_directed = 1'b0;
      end
    endcase
  endtask

  task automatic within_segment(segment_t segment, int index);
    if (segment.kind == SEGMENT_INIT_COUNT) begin
      if (s_req_credit != (index < REQ_CREDITS) || s_rsp_credit != (index < RSP_CREDITS) ||
          s_dat_credit != (index < DAT_CREDITS)) begin
        $fatal(1, "tb_host_port: initial credits wrong %0d cycles after init done", index + 1);
      end
      req_seen += int'(s_req_credit);
      rsp_seen += int'(s_rsp_credit);
      dat_seen += int'(s_dat_credit);
    end
  endtask

  task automatic end_segment(segment_t segment);
    case (segment.kind)
      SEGMENT_INIT_COUNT: begin
        if (req_seen != REQ_CREDITS || rsp_seen != RSP_CREDITS || dat_seen != DAT_CREDITS) begin
          $fatal(1, "tb_host_port: %0d/%0d/%0d initial credits", req_seen, rsp_seen, dat_seen);
        end
        hold_host = 1'b0;
      end
      SEGMENT_BLOCKED: begin
        if (s_line_ready) $fatal(1, "tb_host_port: data path was not blocked");
        if (blocked_snoops - snoops_before < segment.cycles / 8) begin
          $fatal(1, "tb_host_port: %0d snoops while data was blocked",
                 blocked_snoops - snoops_before);
        end
      end
      SEGMENT_DRAIN: check_drained();
      default: ;
    endcase
  endtask

  task automatic check_drained();
    if (route_queue.size() != 0 || error_rid_queue.size() != 0 || ack_queue.size() != 0 ||
        snprsp_queue.size() != 0 || wdat_queue.size() != 0 || snoop_queue.size() != 0 ||
        comp_queue.size() != 0 || line_queue.size() != 0 || answers.size() != 0 ||
        snoop_offer || comp_offer || line_offer || line_beat_one) begin
      $fatal(1, "tb_host_port: not drained (%0d %0d %0d %0d %0d %0d %0d %0d %0d)",
             route_queue.size(), error_rid_queue.size(), ack_queue.size(), snprsp_queue.size(),
             wdat_queue.size(), snoop_queue.size(), comp_queue.size(), line_queue.size(),
             answers.size());
    end
    if (!line_space) $fatal(1, "tb_host_port: a drained port shows no line space");
    if (req_credits != REQ_CREDITS || rsp_credits != RSP_CREDITS || dat_credits != DAT_CREDITS)
    begin
      $fatal(1, "tb_host_port: host holds %0d/%0d/%0d credits after draining", req_credits,
             rsp_credits, dat_credits);
    end
    expected_total = 0;
    for (int cause = 1; cause <= CAUSES; cause++) begin
      if (expected_errors[cause] != 0 && observed_errors[cause] == 0) begin
        $fatal(1, "tb_host_port: error cause %0d never reported", cause);
      end
      expected_total += expected_errors[cause];
    end
    if (observed_total != expected_total) begin
      $fatal(1, "tb_host_port: %0d errors reported after draining, %0d expected", observed_total,
             expected_total);
    end
  endtask

  initial begin
    done = 1'b0;
    random_seed();
    cycle = 0;
    requests_routed = 0;
    requests_passed = 0;
    snoops_delivered = 0;
    lines_delivered = 0;
    blocked_snoops = 0;
    worst_snoop_latency = 0;
    fastest_route = 1000;
    fastest_line = 1000;
    fastest_response = 1000;
    longest_response_run = 0;
    classes_seen = 0;
    throttled_waits = 0;
    held_rises = 0;
    held_taken = 0;
    class_change_percent = 5;
    throttle_percent = 0;
    throttle_directed = 1'b0;
    directed_cycle = 0;
    host_class = 4'd0;
    port_class = 4'd0;
    throttle = 1'b0;
    throttle_last = 1'b0;
    offer_up = '0;
    for (int cause = 0; cause <= CAUSES; cause++) total_errors[cause] = 0;
    send_percent = 50;
    ready_percent = 50;
    return_percent = 50;
    offer_percent = 50;
    error_percent = 5;
    block_data = 1'b0;
    hold_host = 1'b0;
    draining_now = 1'b0;
    rst = 1'b1;
    init_done = 1'b0;
    fence = 1'b0;
    host_enable = 1'b1;
    reset_sends = 0;
    s_req_msg = '0;
    prefetch_enable = 1'b1;
    pf_region_write = 1'b0;
    m_pf_ready = '0;
    stride_percent = 30;
    stream_la = STREAM_START;
    pf_offers = 0;
    pf_issued_count = 0;
    pf_dropped_count = 0;
    pf_offered_last = 1'b0;
    pf_class_last = '0;
    s_rsp_msg = '0;
    s_dat_msg = '0;
    s_snoop_msg = '0;
    s_comp_msg = '0;
    s_line_rid = '0;
    s_line_home = '0;
    s_line_state = '0;
    s_line_poison = '0;
    s_line_data = '0;
    m_route_ready = '0;
    m_ack_ready = 1'b0;
    m_snprsp_ready = 1'b0;
    m_wdat_ready = 1'b0;

    // PLAN
    add_reset(3, 20);
    for (int round = 0; round < CYCLES / 1000; round++) begin
      if (round % 5 == 2) begin
        add_segment(SEGMENT_BLOCKED, 1000, 0);
        add_segment(SEGMENT_DRAIN, 400, 0);
      end else if (round % 7 == 6) begin
        // Reset in traffic
        add_segment(SEGMENT_TRAFFIC, 300 + random_below(300), round % 5);
        add_reset(1 + random_below(3), random_below(30));
        add_segment(SEGMENT_TRAFFIC, 400, round % 5);
      end else if (round % 5 == 4) begin
        add_segment(SEGMENT_TRAFFIC, 600, 5);
        add_segment(SEGMENT_TRAFFIC, 400, round % 5);
      end else begin
        add_segment(SEGMENT_TRAFFIC, 1000, round % 5);
      end
    end
    add_segment(SEGMENT_DRAIN, 400, 0);

    // RUN
    foreach (plan[number]) begin
      begin_segment(plan[number]);
      for (int index = 0; index < plan[number].cycles; index++) begin
        if (plan[number].kind == SEGMENT_RESET) begin
          check_reset_cycle();
          @(negedge clk);
          s_req_valid = 1'b0;
          s_rsp_valid = 1'b0;
          s_dat_valid = 1'b0;
        end else begin
          step();
        end
        within_segment(plan[number], index);
      end
      end_segment(plan[number]);
    end
    removal_case();
    // Data for an absent slice needs a build with fewer than 16 slices, and a response in
    // every cycle needs three response credits.
    if (SLICES < 16 && RSP_CREDITS >= 3 && DAT_CREDITS >= 3) burst_case();

    if (CYCLES >= 7000 && reset_sends == 0) begin
      $fatal(1, "tb_host_port: the host never sent in the first cycle of a reset");
    end
    if (SLICES > 1 && requests_passed == 0) begin
      $fatal(1, "tb_host_port: no request passed an older one for another slice");
    end
    if (requests_routed < CYCLES / 10 || snoops_delivered < CYCLES / 10 ||
        lines_delivered < CYCLES / 20) begin
      $fatal(1, "tb_host_port: too little traffic (%0d requests, %0d snoops, %0d lines)",
             requests_routed, snoops_delivered, lines_delivered);
    end
    // CLASS AND THROTTLE
    if (classes_seen == 0 || throttled_waits == 0 || held_rises == 0 || held_taken == 0) begin
      $fatal(1, "tb_host_port: class or throttle not exercised (%0d %0d %0d %0d)", classes_seen,
             throttled_waits, held_rises, held_taken);
    end

    if (pf_offers == 0 || pf_issued_count == 0 || pf_dropped_count == 0) begin
      $fatal(1, "tb_host_port: prefetch lane not exercised (%0d offers, %0d issued, %0d dropped)",
             pf_offers, pf_issued_count, pf_dropped_count);
    end

    // LATENCY
    // Ingress takes one cycle to the router, and a line that finds the line queue empty leaves
    // as its first beat one cycle after the slice offers it.
    if (fastest_route != 1 || fastest_line != 1) begin
      $fatal(1, "tb_host_port: fastest request %0d cycles, fastest line %0d cycles", fastest_route,
             fastest_line);
    end

    // A response reaches the slices in the cycle after the host sends it. Three credits cover
    // the loop from a send to the credit it returns, so with three or more the slices take one
    // response per cycle for as long as the host sends one per cycle.
    if (fastest_response != 1) begin
      $fatal(1, "tb_host_port: fastest response %0d cycles", fastest_response);
    end
    if (RSP_CREDITS >= 3 && CYCLES >= 3000 && longest_response_run < 100) begin
      $fatal(1, "tb_host_port: at most %0d responses taken in consecutive cycles",
             longest_response_run);
    end

    // Every response and data beat has left the ingress queues by now.
    if (!ingress_drained) $fatal(1, "tb_host_port: ingress not drained at the end");

    // Sending without a credit is a host fault that the bound checker rejects, so cause 6
    // is not provoked here.
    for (int cause = 1; cause <= CAUSES - 1; cause++) begin
      bit reachable;
      reachable = (SLICES < 16) || (cause != CAUSE_RESPONSE_HOME && cause != CAUSE_DATA_HOME);
      if (reachable && total_errors[cause] == 0) begin
        $fatal(1, "tb_host_port: error cause %0d never seen", cause);
      end
    end
    $display(
        "PASS host port %0d slices, table %0d (%0d requests, %0d snoops, %0d lines, snoop latency up to %0d, %0d responses in a row, %0d offers held under a rising throttle)",
        SLICES, SNOOP_TABLE, requests_routed, snoops_delivered, lines_delivered,
        worst_snoop_latency, longest_response_run, held_rises);
    $display("tb_host_port %0d slices: %0d prefetch offers, %0d issued, %0d dropped at the port",
             SLICES, pf_offers, pf_issued_count, pf_dropped_count);
    $display("tb_host_port %0d slices: host sent in %0d first cycles of a reset", SLICES,
             reset_sends);
    done = 1'b1;
  end

endmodule
