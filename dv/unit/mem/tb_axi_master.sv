// AXI master test against a reordering memory model with stalls, errors and resets.
// The model may also hold AWREADY until it sees WVALID, or WREADY until it sees AWVALID.
`include "dmsc_defs.vh"

module tb_axi_master #(
    parameter SLICES = 8,
    parameter AXI_READS = 128,
    parameter AXI_WRITES = 128,
    parameter SEED = 1,
    parameter CYCLES = 40000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  // DUT
  logic         rst;
  logic         s_rd_valid;
  logic         s_rd_ready;
  logic [  3:0] s_rd_slice;
  logic [  7:0] s_rd_tag;
  logic [ 41:0] s_rd_la;
  logic         s_rd_prefetch;
  logic         m_rd_valid;
  logic         m_rd_ready;
  logic [  3:0] m_rd_slice;
  logic [  7:0] m_rd_tag;
  logic [511:0] m_rd_data;
  logic [  7:0] m_rd_poison;
  logic         m_rd_error;
  logic         s_wr_valid;
  logic         s_wr_ready;
  logic [  3:0] s_wr_slice;
  logic [  7:0] s_wr_tag;
  logic [ 41:0] s_wr_la;
  logic [511:0] s_wr_data;
  logic [ 63:0] s_wr_strb;
  logic [  7:0] s_wr_poison;
  logic         m_wresp_valid;
  logic         m_wresp_ready;
  logic [  3:0] m_wresp_slice;
  logic [  7:0] m_wresp_tag;
  logic         m_wresp_error;
  logic         awvalid;
  logic         awready;
  logic [  7:0] awid;
  logic [ 47:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         wvalid;
  logic         wready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic [  7:0] wuser;
  logic         bvalid;
  logic         bready;
  logic [  7:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [  7:0] arid;
  logic [ 47:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         rvalid;
  logic         rready;
  logic [  7:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic [  7:0] ruser;
  logic         error_read;
  logic         error_write;
  logic [ 41:0] error_la;
  logic         error_prefetch;

  dmsc_axi_master #(
      .SLICES    (SLICES),
      .AXI_READS (AXI_READS),
      .AXI_WRITES(AXI_WRITES)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .s_rd_valid    (s_rd_valid),
      .s_rd_ready    (s_rd_ready),
      .s_rd_slice    (s_rd_slice),
      .s_rd_tag      (s_rd_tag),
      .s_rd_la       (s_rd_la),
      .s_rd_prefetch (s_rd_prefetch),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_slice    (m_rd_slice),
      .m_rd_tag      (m_rd_tag),
      .m_rd_data     (m_rd_data),
      .m_rd_poison   (m_rd_poison),
      .m_rd_error    (m_rd_error),
      .s_wr_valid    (s_wr_valid),
      .s_wr_ready    (s_wr_ready),
      .s_wr_slice    (s_wr_slice),
      .s_wr_tag      (s_wr_tag),
      .s_wr_la       (s_wr_la),
      .s_wr_data     (s_wr_data),
      .s_wr_strb     (s_wr_strb),
      .s_wr_poison   (s_wr_poison),
      .m_wresp_valid (m_wresp_valid),
      .m_wresp_ready (m_wresp_ready),
      .m_wresp_slice (m_wresp_slice),
      .m_wresp_tag   (m_wresp_tag),
      .m_wresp_error (m_wresp_error),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_wuser   (wuser),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (bready),
      .m_axi_bid     (bid),
      .m_axi_bresp   (bresp),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready),
      .m_axi_rid     (rid),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .m_axi_ruser   (ruser),
      .error_read    (error_read),
      .error_write   (error_write),
      .error_la      (error_la),
      .error_prefetch(error_prefetch)
  );

  // SCOREBOARD TYPES
  typedef struct {
    logic [3:0]  slice;
    logic [7:0]  tag;
    logic [41:0] la;
    logic        prefetch;
  } read_t;

  typedef struct {
    logic [3:0]   slice;
    logic [7:0]   tag;
    logic [41:0]  la;
    logic [511:0] data;
    logic [63:0]  strb;
    logic [7:0]   poison;
  } write_t;

  typedef struct {
    logic [3:0]   slice;
    logic [7:0]   tag;
    logic [511:0] data;
    logic [7:0]   poison;
    logic         error;
  } read_return_t;

  typedef struct {
    logic [3:0] slice;
    logic [7:0] tag;
    logic       error;
  } write_response_t;

  typedef struct {
    int id;
    int due;
  } pending_t;

  read_t                  reads_accepted     [$];
  write_t                 writes_for_aw      [$];
  write_t                 writes_for_w       [$];
  read_t                  read_by_id         [int];
  write_t                 write_by_id        [int];
  int                     writes_without_data[$];
  pending_t               reads_pending      [$];
  pending_t               writes_pending     [$];
  read_return_t           read_returns       [$];
  write_response_t        write_responses    [$];
  logic            [41:0] read_error_la      [$];
  logic            [41:0] write_error_la     [$];
  logic                   read_error_prefetch[$];

  function automatic logic [511:0] random_line();
    logic [511:0] value;
    for (int word = 0; word < 16; word++) value = (value << 32) | 512'(random_word());
    return value;
  endfunction

  function automatic logic [1:0] random_response(int error_percent);
    if (!random_chance(error_percent)) return random_chance(50) ? 2'b00 : 2'b01;
    return random_chance(50) ? `DMSC_AXI_RESP_SLVERR : `DMSC_AXI_RESP_DECERR;
  endfunction

  // CHANNEL BALANCE
  int w_ahead;  // W beats taken whose AW has not been
  int aw_ahead;  // AWs taken whose W has not been

  function automatic void clear_models();
    reads_accepted.delete();
    writes_for_aw.delete();
    writes_for_w.delete();
    w_ahead  = 0;
    aw_ahead = 0;
    read_by_id.delete();
    write_by_id.delete();
    writes_without_data.delete();
    reads_pending.delete();
    writes_pending.delete();
    read_returns.delete();
    write_responses.delete();
    read_error_la.delete();
    write_error_la.delete();
    read_error_prefetch.delete();
  endfunction

  function automatic bit models_empty();
    return reads_accepted.size() == 0 && writes_for_aw.size() == 0 &&
        writes_for_w.size() == 0 && w_ahead == 0 &&
        read_by_id.num() == 0 && write_by_id.num() == 0 && writes_without_data.size() == 0 &&
        read_returns.size() == 0 && write_responses.size() == 0 &&
        read_error_la.size() == 0 && write_error_la.size() == 0 && !rvalid && !bvalid;
  endfunction

  // SLAVE MODES
  localparam SLAVE_FREE = 0;
  localparam SLAVE_AW_WAITS_W = 1;
  localparam SLAVE_W_WAITS_AW = 2;
  localparam SLAVE_MODES = 3;

  int   slave_mode;
  logic aw_offer;
  logic w_offer;

  // A waiting channel also opens once the other channel has run ahead of it, as a slave
  // that has buffered the other half of the write would.
  wire  aw_gate = slave_mode != SLAVE_AW_WAITS_W || wvalid || w_ahead != 0;
  wire  w_gate = slave_mode != SLAVE_W_WAITS_AW || awvalid || aw_ahead != 0;

  assign awready = aw_offer && aw_gate;
  assign wready  = w_offer && w_gate;

  // STIMULUS SETTINGS
  int cycle;
  int request_percent;
  int ready_percent;
  int axi_ready_percent;
  int error_percent;
  int latency_max;
  bit issue;

  // COUNTS
  int reads_done;
  int writes_done;
  int read_faults;
  int prefetch_faults;  // read faults of prefetch reads
  int write_faults;
  int read_stalls;
  int write_stalls;
  int aw_waited;  // AWs taken by a slave that waits for WVALID
  int w_waited;  // W beats taken by a slave that waits for AWVALID
  int w_first;  // writes whose W was taken before their AW
  int ar_idle;  // cycles with an address owed on AR and none taken
  int aw_idle;
  int w_idle;

  task automatic drive();
    // slice-side requests hold until taken
    if (!s_rd_valid || s_rd_ready) begin
      s_rd_valid = issue && random_chance(request_percent);
      s_rd_slice = 4'(random_below(SLICES));
      s_rd_tag   = 8'(random_word());
      s_rd_la    = {10'(random_word()), random_word()};
      s_rd_prefetch = random_chance(50);
    end
    if (!s_wr_valid || s_wr_ready) begin
      s_wr_valid  = issue && random_chance(request_percent);
      s_wr_slice  = 4'(random_below(SLICES));
      s_wr_tag    = 8'(random_word());
      s_wr_la     = {10'(random_word()), random_word()};
      s_wr_data   = random_line();
      s_wr_strb   = {random_word(), random_word()};
      s_wr_poison = 8'(random_word());
    end
    m_rd_ready    = random_chance(ready_percent);
    m_wresp_ready = random_chance(ready_percent);
    arready       = !memory_hold && random_chance(axi_ready_percent);
    aw_offer      = !memory_hold && random_chance(axi_ready_percent);
    w_offer       = !memory_hold && random_chance(axi_ready_percent);

    // memory model answers in any order once a request is due
    if (!rvalid || rready) begin
      rvalid = 1'b0;
      if (reads_pending.size() != 0) begin
        int pick = random_below(reads_pending.size());
        if (reads_pending[pick].due <= cycle) begin
          rvalid = 1'b1;
          rid    = 8'(reads_pending[pick].id);
          rdata  = random_line();
          rresp  = random_response(error_percent);
          ruser  = 8'(random_word());
          reads_pending.delete(pick);
        end
      end
    end
    if (!bvalid || bready) begin
      bvalid = 1'b0;
      if (writes_pending.size() != 0) begin
        int pick = random_below(writes_pending.size());
        if (writes_pending[pick].due <= cycle) begin
          bvalid = 1'b1;
          bid    = 8'(writes_pending[pick].id);
          bresp  = random_response(error_percent);
          writes_pending.delete(pick);
        end
      end
    end
  endtask

  task automatic observe();
    // requests taken from the crossbar side
    if (s_rd_valid && s_rd_ready) begin
      reads_accepted.push_back('{s_rd_slice, s_rd_tag, s_rd_la, s_rd_prefetch});
    end
    if (s_wr_valid && s_wr_ready) begin
      write_t request = '{s_wr_slice, s_wr_tag, s_wr_la, s_wr_data, s_wr_strb, s_wr_poison};
      writes_for_aw.push_back(request);
      writes_for_w.push_back(request);
    end
    if (s_rd_valid && !s_rd_ready) read_stalls++;
    if (s_wr_valid && !s_wr_ready) write_stalls++;

    // addresses leave in acceptance order
    if (arvalid && arready) begin
      read_t request = reads_accepted.pop_front();
      if (araddr != {request.la, 6'd0}) $fatal(1, "tb_axi_master: AR address %h", araddr);
      if (arlen != 8'd0 || arsize != 3'd6 || arburst != 2'b01) $fatal(1, "tb_axi_master: AR burst");
      if (read_by_id.exists(int'(arid))) $fatal(1, "tb_axi_master: read ID %0d reused", arid);
      if (int'(arid) >= AXI_READS) $fatal(1, "tb_axi_master: read ID %0d out of range", arid);
      read_by_id[int'(arid)] = request;
      reads_pending.push_back('{int'(arid), cycle + 1 + random_below(latency_max)});
    end
    if (awvalid && awready && slave_mode == SLAVE_AW_WAITS_W) aw_waited++;
    if (wvalid && wready && slave_mode == SLAVE_W_WAITS_AW) w_waited++;

    // AW and W each leave in acceptance order, and the n-th beat completes the n-th AW
    if (awvalid && awready) begin
      write_t request;
      if (writes_for_aw.size() == 0) $fatal(1, "tb_axi_master: AW with no write taken");
      request = writes_for_aw.pop_front();
      if (awaddr != {request.la, 6'd0}) $fatal(1, "tb_axi_master: AW address %h", awaddr);
      if (awlen != 8'd0 || awsize != 3'd6 || awburst != 2'b01) $fatal(1, "tb_axi_master: AW burst");
      if (write_by_id.exists(int'(awid))) $fatal(1, "tb_axi_master: write ID %0d reused", awid);
      if (int'(awid) >= AXI_WRITES) $fatal(1, "tb_axi_master: write ID %0d out of range", awid);
      write_by_id[int'(awid)] = request;
      if (w_ahead != 0) begin
        w_ahead--;
        w_first++;
        writes_pending.push_back('{int'(awid), cycle + 1 + random_below(latency_max)});
      end else begin
        writes_without_data.push_back(int'(awid));
        aw_ahead++;
      end
    end
    if (wvalid && wready) begin
      write_t request;
      if (writes_for_w.size() == 0) $fatal(1, "tb_axi_master: W with no write taken");
      request = writes_for_w.pop_front();
      if (wdata != request.data || wstrb != request.strb || wuser != request.poison || !wlast) begin
        $fatal(1, "tb_axi_master: W payload of the write to %h", {request.la, 6'd0});
      end
      if (aw_ahead != 0) begin
        int id = writes_without_data.pop_front();
        aw_ahead--;
        writes_pending.push_back('{id, cycle + 1 + random_below(latency_max)});
      end else begin
        w_ahead++;
      end
    end

    // returns from memory
    if (rvalid && rready) begin
      read_t request;
      bit fault = rresp[1];
      if (!read_by_id.exists(int'(rid))) $fatal(1, "tb_axi_master: model sent stale R");
      request = read_by_id[int'(rid)];
      read_by_id.delete(int'(rid));
      read_returns.push_back('{request.slice, request.tag, rdata, fault ? 8'hFF : ruser, fault});
      if (fault) begin
        read_error_la.push_back(request.la);
        read_error_prefetch.push_back(request.prefetch);
        read_faults++;
        if (request.prefetch) prefetch_faults++;
      end
    end
    if (bvalid && bready) begin
      write_t request;
      bit fault = bresp[1];
      request = write_by_id[int'(bid)];
      write_by_id.delete(int'(bid));
      write_responses.push_back('{request.slice, request.tag, fault});
      if (fault) begin
        write_error_la.push_back(request.la);
        write_faults++;
      end
    end

    // returns to the crossbar in the order memory gave them
    if (m_rd_valid && m_rd_ready) begin
      read_return_t expected;
      if (read_returns.size() == 0) $fatal(1, "tb_axi_master: read return with none due");
      expected = read_returns.pop_front();
      if (m_rd_slice != expected.slice || m_rd_tag != expected.tag ||
          m_rd_data != expected.data || m_rd_poison != expected.poison ||
          m_rd_error != expected.error) begin
        $fatal(
            1,
            "tb_axi_master: read return slice %0d tag %0d poison %h error %0b, expected %0d %0d %h %0b",
            m_rd_slice, m_rd_tag, m_rd_poison, m_rd_error, expected.slice, expected.tag,
            expected.poison, expected.error);
      end
      reads_done++;
    end
    if (m_wresp_valid && m_wresp_ready) begin
      write_response_t expected;
      if (write_responses.size() == 0) $fatal(1, "tb_axi_master: write response with none due");
      expected = write_responses.pop_front();
      if (m_wresp_slice != expected.slice || m_wresp_tag != expected.tag ||
          m_wresp_error != expected.error) begin
        $fatal(1, "tb_axi_master: write response slice %0d tag %0d error %0b", m_wresp_slice,
               m_wresp_tag, m_wresp_error);
      end
      writes_done++;
    end

    // error pulses carry the address kept with the ID
    if (error_read) begin
      if (read_error_la.size() == 0) $fatal(1, "tb_axi_master: unexpected read error pulse");
      if (error_la != read_error_la.pop_front()) $fatal(1, "tb_axi_master: read error address");
      if (error_prefetch != read_error_prefetch.pop_front()) begin
        $fatal(1, "tb_axi_master: read error prefetch flag %0b", error_prefetch);
      end
    end else if (error_prefetch) begin
      $fatal(1, "tb_axi_master: prefetch flag without a read error");
    end
    if (error_write) begin
      if (write_error_la.size() == 0) $fatal(1, "tb_axi_master: unexpected write error pulse");
      if (error_la != write_error_la.pop_front()) $fatal(1, "tb_axi_master: write error address");
    end
  endtask

  // PHASES
  // One loop drives and observes every cycle, so that each task is expanded once.
  localparam PHASE_RANDOM = 0;
  localparam PHASE_WARM = 1;
  localparam PHASE_MEASURE = 2;
  localparam PHASE_DRAIN = 3;
  localparam PHASE_DONE = 4;

  bit running;
  int phase;
  int phase_cycles;
  int reset_cycles;  // cycles of reset still to run
  bit first_after_reset;
  bit memory_hold;  // AR, AW and W are held back so that the reset finds them waiting
  bit reset_check;  // the next reset cycle is the first of a reset in traffic
  int resets_waiting;  // resets in traffic that found a read, an address and a beat waiting
  int read_accepts;
  int write_accepts;

  task automatic control();
    phase_cycles++;
    if (reset_cycles > 0) begin
      rst = 1'b1;
      reset_cycles--;
      if (reset_cycles == 0) first_after_reset = 1'b1;
      return;
    end
    rst = 1'b0;
    memory_hold = 1'b0;
    case (phase)
      PHASE_RANDOM: begin
        if (cycle % 1000 == 0) begin
          request_percent = 20 + random_below(81);
          ready_percent = 10 + random_below(91);
          axi_ready_percent = 10 + random_below(91);
          latency_max = 1 + random_below(200);
          error_percent = random_chance(20) ? 50 : 5;
          slave_mode = random_below(SLAVE_MODES);
        end
        // The memory takes no address or beat for 300 cycles before a reset in traffic.
        memory_hold = (cycle % 13000 >= 12700);
        if (cycle % 13000 == 12999) begin
          reset_cycles = 1 + random_below(3);
          reset_check  = 1'b1;
        end
        if (cycle >= CYCLES) begin
          // With every ready high and a short memory latency, a read and a write are
          // taken on every cycle as long as the IDs cover the round trip.
          request_percent = 100;
          ready_percent = 100;
          axi_ready_percent = 100;
          error_percent = 0;
          latency_max = 1;
          slave_mode = SLAVE_FREE;
          phase = (AXI_READS >= 16 && AXI_WRITES >= 16) ? PHASE_WARM : PHASE_DRAIN;
          phase_cycles = 0;
        end
      end
      PHASE_WARM: begin
        if (phase_cycles == 300) begin
          phase = PHASE_MEASURE;
          phase_cycles = 0;
          read_accepts = 0;
          write_accepts = 0;
        end
      end
      PHASE_MEASURE: begin
        if (phase_cycles == 1000) begin
          if (read_accepts < 990 || write_accepts < 990) begin
            $fatal(1,
                   "tb_axi_master: %0d reads and %0d writes taken in 1000 cycles, slave mode %0d",
                   read_accepts, write_accepts, slave_mode);
          end
          // each slave mode is measured in turn
          phase_cycles  = 0;
          read_accepts  = 0;
          write_accepts = 0;
          if (slave_mode + 1 < SLAVE_MODES) slave_mode++;
          else phase = PHASE_DRAIN;
        end
      end
      PHASE_DRAIN: begin
        issue = 1'b0;
        ready_percent = 100;
        axi_ready_percent = 100;
        if (phase_cycles > 3000 || (models_empty() && !s_rd_valid && !s_wr_valid)) begin
          phase = PHASE_DONE;
          phase_cycles = 0;
        end
      end
      default: ;
    endcase
  endtask

  task automatic drive_reset();
    s_rd_valid = random_chance(50);
    s_rd_slice = 4'(random_below(SLICES));
    s_wr_valid = random_chance(50);
    s_wr_slice = 4'(random_below(SLICES));
    rvalid = 1'b0;
    bvalid = 1'b0;
    m_rd_ready = random_chance(50);
    m_wresp_ready = random_chance(50);
  endtask

  initial begin
    done = 1'b0;
    rst = 1'b1;
    running = 1'b0;
    random_seed();
    cycle = 0;
    reads_done = 0;
    writes_done = 0;
    read_faults = 0;
    prefetch_faults = 0;
    write_faults = 0;
    read_stalls = 0;
    write_stalls = 0;
    aw_waited = 0;
    w_waited = 0;
    w_first = 0;
    ar_idle = 0;
    aw_idle = 0;
    w_idle = 0;
    slave_mode = SLAVE_FREE;
    s_rd_valid = 1'b0;
    s_wr_valid = 1'b0;
    // A request left valid by the reset driver is taken in the first cycle after reset, so
    // its fields are defined from the start.
    s_rd_tag = '0;
    s_rd_la = '0;
    s_rd_prefetch = 1'b0;
    s_wr_tag = '0;
    s_wr_la = '0;
    s_wr_data = '0;
    s_wr_strb = '0;
    s_wr_poison = '0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    rlast = 1'b1;
    issue = 1'b1;
    request_percent = 60;
    ready_percent = 70;
    axi_ready_percent = 70;
    error_percent = 5;
    latency_max = 40;
    phase = PHASE_RANDOM;
    phase_cycles = 0;
    reset_cycles = 3;
    first_after_reset = 1'b0;
    memory_hold = 1'b0;
    reset_check = 1'b0;
    resets_waiting = 0;
    read_accepts = 0;
    write_accepts = 0;

    running = 1'b1;
  end

  // Inputs change at the falling edge and handshakes are sampled at the rising edge.
  // The models are updated in program order inside each edge, so blocking assignments
  // are intended here.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (running) begin
      control();
      if (rst) drive_reset();
      else begin
        drive();
        // an access in the first cycle after reset is taken at once
        if (first_after_reset) begin
          s_rd_valid = 1'b1;
          s_wr_valid = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (running) begin
      if (rst) begin
        if (rready || bready || s_rd_ready || s_wr_ready) begin
          $fatal(1, "tb_axi_master: ready during reset");
        end
        if (arvalid || awvalid || wvalid) begin
          $fatal(1, "tb_axi_master: AXI valid during reset, AR %0b AW %0b W %0b", arvalid, awvalid,
                 wvalid);
        end
        if (reset_check) begin
          if (reads_accepted.size() == 0 || writes_for_aw.size() == 0 ||
              writes_for_w.size() == 0) begin
            $fatal(1, "tb_axi_master: %0d reads, %0d addresses and %0d beats waiting at reset",
                   reads_accepted.size(), writes_for_aw.size(), writes_for_w.size());
          end
          resets_waiting++;
          reset_check = 1'b0;
        end
        clear_models();
        ar_idle = 0;
        aw_idle = 0;
        w_idle  = 0;
      end else begin
        if (first_after_reset && (!s_rd_ready || !s_wr_ready)) begin
          $fatal(1, "tb_axi_master: not ready after reset");
        end
        first_after_reset = 1'b0;
        if (phase == PHASE_MEASURE) begin
          read_accepts += int'(s_rd_valid && s_rd_ready);
          write_accepts += int'(s_wr_valid && s_wr_ready);
        end
        observe();
        watchdog();
      end
      cycle++;
      if (phase == PHASE_DONE && phase_cycles >= 10) begin
        running = 1'b0;
        finish();
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // WATCHDOG
  // Each channel is watched alone, so that reads going on cannot hide a write hang.
  localparam WATCHDOG_CYCLES = 500;

  task automatic watchdog();
    ar_idle = (reads_accepted.size() != 0 && !(arvalid && arready)) ? ar_idle + 1 : 0;
    aw_idle = (writes_for_aw.size() != 0 && !(awvalid && awready)) ? aw_idle + 1 : 0;
    w_idle  = (writes_for_w.size() != 0 && !(wvalid && wready)) ? w_idle + 1 : 0;
    if (ar_idle >= WATCHDOG_CYCLES || aw_idle >= WATCHDOG_CYCLES || w_idle >= WATCHDOG_CYCLES) begin
      $fatal(1, "tb_axi_master: hang for %0d cycles, AR %0d AW %0d W %0d idle, slave mode %0d",
             WATCHDOG_CYCLES, ar_idle, aw_idle, w_idle, slave_mode);
    end
  endtask

  task automatic finish();
    if (!models_empty()) begin
      $fatal(1, "tb_axi_master: left over, %0d reads, %0d writes, %0d returns", read_by_id.num(),
             write_by_id.num(), read_returns.size());
    end
    if (read_faults == 0 || write_faults == 0 || read_stalls == 0 || write_stalls == 0 ||
        aw_waited == 0 || w_waited == 0 || w_first == 0 || prefetch_faults == 0 ||
        prefetch_faults == read_faults || resets_waiting == 0) begin
      $fatal(1, "tb_axi_master: a case was never reached, %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             read_faults, write_faults, read_stalls, write_stalls, aw_waited, w_waited, w_first,
             prefetch_faults, resets_waiting);
    end
    $display(
        "PASS axi_master READS=%0d WRITES=%0d (%0d reads, %0d writes, %0d/%0d errors, %0d W before AW, %0d resets with AR, AW and W waiting)",
        AXI_READS, AXI_WRITES, reads_done, writes_done, read_faults, write_faults, w_first,
        resets_waiting);
    done = 1'b1;
  endtask

endmodule
