// Slice and its surroundings shared by the slice unit tests.

  `include "dmsc_secded.vh"

  // The testbench keeps every build parameter and port in view but reads only some of them.
  // verilator lint_off UNUSEDPARAM
  // verilator lint_off UNUSEDSIGNAL

  // CONFIGURATION
  localparam HOSTS = `DMSC_CFG_HOSTS;
  localparam POINTERS = `DMSC_CFG_POINTERS;
  localparam SLICES = `DMSC_CFG_SLICES;
  localparam CACHE_WAYS = `DMSC_CFG_CACHE_WAYS;
  localparam CACHE_SETS = `DMSC_CFG_CACHE_SETS;
  localparam DIR_WAYS = `DMSC_CFG_DIR_WAYS;
  localparam DIR_SETS = `DMSC_CFG_DIR_SETS;
  localparam TRACKERS = `DMSC_CFG_TRACKERS;
  localparam EVICT_TRACKERS = `DMSC_CFG_EVICT_TRACKERS;
  localparam MAINT_TRACKERS = `DMSC_CFG_MAINT_TRACKERS;
  localparam TAG_BANKS = `DMSC_CFG_TAG_BANKS;
  localparam CLASSES = `DMSC_CFG_CLASSES;
  localparam EVENT_W = ((HOSTS > 1) ? $clog2(HOSTS) : 1) + 1;  // snoop counts per cycle
  localparam LINES = 96;
  localparam SET_GROUPS = 4;  // lines that share a cache set and a directory set
  localparam SET_LSB = (SLICES > 1) ? $clog2(SLICES) : 0;  // set index above the slice bits
  localparam STRIDE = 4096 << SET_LSB;  // above every build's set count
  localparam SLICE_HASHED = (SLICES > 1) && ((SLICES & (SLICES - 1)) == 0);
  localparam TAG_SLICE_BITS = SLICE_HASHED ? 0 : SET_LSB;  // slice bits kept in a tag
  localparam BENCH_SLICE = 0;
  localparam HIT_BUDGET = 9;  // slice acceptance to m_dat_valid, P0 to P7 and the send queue
  localparam WATCHDOG = 20000;

  localparam [2:0] OP_RS = `DMSC_REQ_READ_SHARED;
  localparam [2:0] OP_RO = `DMSC_REQ_READ_OWN;
  localparam [2:0] OP_ONCE = `DMSC_REQ_READ_ONCE;
  localparam [2:0] OP_WNS = `DMSC_REQ_WRITE_NO_SNOOP;
  localparam [2:0] OP_WB = `DMSC_REQ_WRITE_BACK;
  localparam [2:0] OP_CE = `DMSC_REQ_CLEAN_EVICT;

  typedef enum logic [1:0] {
    ST_I,
    ST_SC,
    ST_UC,
    ST_UD
  } line_state_t;

  // RANDOM
  int unsigned random_state = 32'h1234_5678;
  function automatic int unsigned rnd();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction
  function automatic int unsigned pick(int unsigned count);
    return rnd() % count;
  endfunction
  function automatic logic [511:0] random_line();
    logic [511:0] value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = rnd();
    return value;
  endfunction

  // CLOCK AND RESET
  logic   clk;
  logic   rst;
  longint cycle;
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // DUT PORTS
  logic s_req_valid = 0;
  wire s_req_ready;
  logic [5:0] s_req_host = 0;
  logic [2:0] s_req_op = 0;
  logic [7:0] s_req_rid = 0;
  logic [41:0] s_req_la = 0;
  logic [3:0] s_req_class = 0;
  logic s_ack_valid = 0;
  logic [5:0] s_ack_host = 0;
  logic [7:0] s_ack_tracker = 0;
  logic s_snprsp_valid = 0;
  logic [5:0] s_snprsp_host = 0;
  logic [7:0] s_snprsp_tracker = 0;
  logic s_snprsp_shared = 0;
  logic s_snprsp_data = 0;
  logic s_snprsp_removed = 0;
  logic s_dat_valid = 0;
  wire s_dat_ready;
  logic [5:0] s_dat_host = 0;
  logic [7:0] s_dat_tracker = 0;
  logic s_dat_beat = 0;
  logic s_dat_kind = 0;
  logic [3:0] s_dat_poison = 0;
  logic [31:0] s_dat_mask = 0;
  logic [255:0] s_dat_data = 0;
  wire [HOSTS-1:0] m_snp_valid;
  logic [HOSTS-1:0] m_snp_ready = 0;
  wire m_snp_op;
  wire [7:0] m_snp_tracker;
  wire [41:0] m_snp_la;
  wire m_rsp_valid;
  logic m_rsp_ready = 0;
  wire [5:0] m_rsp_host;
  wire [1:0] m_rsp_op;
  wire [7:0] m_rsp_rid;
  wire [7:0] m_rsp_tracker;
  wire m_dat_valid;
  logic m_dat_ready = 0;
  wire [5:0] m_dat_host;
  wire [7:0] m_dat_rid;
  wire [7:0] m_dat_tracker;
  wire [1:0] m_dat_state;
  wire [7:0] m_dat_poison;
  wire [511:0] m_dat_data;
  wire m_mrd_valid;
  logic m_mrd_ready = 0;
  wire [41:0] m_mrd_la;
  wire [7:0] m_mrd_tag;
  wire m_mrd_prefetch;
  logic s_mrd_valid = 0;
  wire s_mrd_ready;
  logic [7:0] s_mrd_tag = 0;
  logic [511:0] s_mrd_data = 0;
  logic [7:0] s_mrd_poison = 0;
  logic s_mrd_error = 0;
  wire m_mwr_valid;
  logic m_mwr_ready = 0;
  wire [41:0] m_mwr_la;
  wire [7:0] m_mwr_tag;
  wire [511:0] m_mwr_data;
  wire [63:0] m_mwr_strb;
  wire [7:0] m_mwr_poison;
  logic s_mwr_valid = 0;
  logic [7:0] s_mwr_tag = 0;
  logic s_mwr_error = 0;
  logic [HOSTS-1:0] host_enable_next = {HOSTS{1'b1}};
  logic release_failed = 0;
  // Every host is in class 0 and every class may use every way unless a test says otherwise.
  logic [3:0] host_class[64];  // indexed by the 6-bit host field
  logic [CLASSES*CACHE_WAYS-1:0] class_way_mask = {(CLASSES * CACHE_WAYS) {1'b1}};
  wire charge_valid;
  wire [3:0] charge_class;
  wire [1:0] charge_lines;
  initial for (int host = 0; host < 64; host++) host_class[host] = 4'd0;
  // Only the flush test of the slice unit test walks the cache, and only in its cache phase.
  logic [2:0] maint_op = 3'd0;
  logic [41:0] maint_start_la = 42'd0;
  logic [41:0] maint_end_la = 42'd0;
  logic walk_start = 1'b0;
  logic walk_cache = 1'b0;
  logic walk_done;
  logic drain_done;
  wire init_done;
  wire event_hit;
  wire event_miss;
  wire [EVENT_W-1:0] event_snoop;
  wire [EVENT_W-1:0] event_broadcast;
  wire [EVENT_W-1:0] event_back_invalidate;
  wire event_evict;
  wire event_poison_read;
  wire [1:0] pf_drop_slice;
  wire [1:0] pf_drop_order;
  wire [1:0] pf_filled;
  wire pf_drop_outcome;
  wire pf_useful;
  wire pf_unused;
  // Error channels: 0 data, 1 tag or directory, 2 protocol.
  localparam ERROR_CHANNELS = 3;
  wire [ERROR_CHANNELS-1:0] error_valid;
  wire [ERROR_CHANNELS*4-1:0] error_type;
  wire [ERROR_CHANNELS*42-1:0] error_la;
  wire [ERROR_CHANNELS*8-1:0] error_syndrome;
  wire [ERROR_CHANNELS*16-1:0] error_set;
  wire [ERROR_CHANNELS*4-1:0] error_way;

  dmsc_slice dut (
      .clk                  (clk),
      .rst                  (rst),
      .slice_index          ('0),
      .s_req_valid          (s_req_valid),
      .s_req_ready          (s_req_ready),
      .s_req_host           (s_req_host),
      .s_req_op             (s_req_op),
      .s_req_prefetch       (s_req_op == `DMSC_REQ_PREFETCH),
      .s_req_rid            (s_req_rid),
      .s_req_la             (s_req_la),
      .s_req_class          (s_req_class),
      .s_ack_valid          (s_ack_valid),
      .s_ack_host           (s_ack_host),
      .s_ack_tracker        (s_ack_tracker),
      .s_snprsp_valid       (s_snprsp_valid),
      .s_snprsp_host        (s_snprsp_host),
      .s_snprsp_tracker     (s_snprsp_tracker),
      .s_snprsp_shared      (s_snprsp_shared),
      .s_snprsp_data        (s_snprsp_data),
      .s_snprsp_removed     (s_snprsp_removed),
      .s_dat_valid          (s_dat_valid),
      .s_dat_ready          (s_dat_ready),
      .s_dat_host           (s_dat_host),
      .s_dat_tracker        (s_dat_tracker),
      .s_dat_beat           (s_dat_beat),
      .s_dat_kind           (s_dat_kind),
      .s_dat_poison         (s_dat_poison),
      .s_dat_mask           (s_dat_mask),
      .s_dat_data           (s_dat_data),
      .m_snp_valid          (m_snp_valid),
      .m_snp_ready          (m_snp_ready),
      .m_snp_op             (m_snp_op),
      .m_snp_tracker        (m_snp_tracker),
      .m_snp_la             (m_snp_la),
      .m_rsp_valid          (m_rsp_valid),
      .m_rsp_ready          (m_rsp_ready),
      .m_rsp_host           (m_rsp_host),
      .m_rsp_op             (m_rsp_op),
      .m_rsp_rid            (m_rsp_rid),
      .m_rsp_tracker        (m_rsp_tracker),
      .host_line_space      ({HOSTS{1'b1}}),
      .m_dat_valid          (m_dat_valid),
      .m_dat_ready          (m_dat_ready),
      .m_dat_host           (m_dat_host),
      .m_dat_rid            (m_dat_rid),
      .m_dat_tracker        (m_dat_tracker),
      .m_dat_state          (m_dat_state),
      .m_dat_poison         (m_dat_poison),
      .m_dat_data           (m_dat_data),
      .m_mrd_valid          (m_mrd_valid),
      .m_mrd_ready          (m_mrd_ready),
      .m_mrd_la             (m_mrd_la),
      .m_mrd_prefetch       (m_mrd_prefetch),
      .m_mrd_tag            (m_mrd_tag),
      .s_mrd_valid          (s_mrd_valid),
      .s_mrd_ready          (s_mrd_ready),
      .s_mrd_tag            (s_mrd_tag),
      .s_mrd_data           (s_mrd_data),
      .s_mrd_poison         (s_mrd_poison),
      .s_mrd_error          (s_mrd_error),
      .m_mwr_valid          (m_mwr_valid),
      .m_mwr_ready          (m_mwr_ready),
      .m_mwr_la             (m_mwr_la),
      .m_mwr_tag            (m_mwr_tag),
      .m_mwr_data           (m_mwr_data),
      .m_mwr_strb           (m_mwr_strb),
      .m_mwr_poison         (m_mwr_poison),
      .s_mwr_valid          (s_mwr_valid),
      .s_mwr_tag            (s_mwr_tag),
      .s_mwr_error          (s_mwr_error),
      .host_enable_next     (host_enable_next),
      .release_failed       (release_failed),
      .init_done            (init_done),
      .maint_op             (maint_op),
      .maint_host           (6'd0),
      .maint_start_la       (maint_start_la),
      .maint_end_la         (maint_end_la),
      .walk_start           (walk_start),
      .walk_cache           (walk_cache),
      .walk_done            (walk_done),
      .drain_start          (1'b0),
      .drain_done           (drain_done),
      .close_valid          (1'b0),
      .close_host           (6'd0),
      .class_way_mask       (class_way_mask),
      .charge_valid         (charge_valid),
      .charge_class         (charge_class),
      .charge_lines         (charge_lines),
      .event_hit            (event_hit),
      .event_miss           (event_miss),
      .event_snoop          (event_snoop),
      .event_broadcast      (event_broadcast),
      .event_back_invalidate(event_back_invalidate),
      .event_evict          (event_evict),
      .event_poison_read    (event_poison_read),
      .pf_drop_slice        (pf_drop_slice),
      .pf_drop_order        (pf_drop_order),
      .pf_filled            (pf_filled),
      .pf_drop_outcome      (pf_drop_outcome),
      .pf_useful            (pf_useful),
      .pf_unused            (pf_unused),
      .error_valid          (error_valid),
      .error_type           (error_type),
      .error_la             (error_la),
      .error_syndrome       (error_syndrome),
      .error_set            (error_set),
      .error_way            (error_way)
  );

  // ERRORS
  int errors = 0;
  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL slice: too many errors");
      $fatal(1);
    end
  endfunction

  // FOUR-STATE CHECKS
  // Out of reset every tracker entry's host, chain link, record way and live mask is known,
  // so the send admission is too. The pipeline's copies of the record way and live mask are
  // known in every valid stage, and the write queue head whenever the queue shows it. Only
  // the four-state run can fail these.
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : g_known_entry
    assert property (@(posedge clk) disable iff (rst) !$isunknown(
        {
          dut.u_tracker.g_entry[entry].u_entry.host_reg,
          dut.u_tracker.g_entry[entry].u_entry.prev_reg,
          dut.u_tracker.g_entry[entry].u_entry.record_way_reg,
          dut.u_tracker.g_entry[entry].u_entry.live_reg
        }
    ))
    else fail($sformatf("tracker %0d has an unknown host, link, record way or live mask", entry));
  end

  assert property (@(posedge clk) disable iff (rst) !$isunknown(dut.u_send.tracker_open_reg))
  else fail("send admission unknown");

  // The continuation pick is not reset, so its offer must be masked from the first cycle.
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {dut.u_tracker.m_new_valid, dut.u_tracker.m_cont_valid}
  ))
  else fail("tracker offer valid unknown");

  assert property (@(posedge clk) disable iff (rst) dut.u_tag_pipe.u_check.p2_valid_reg |->
      !$isunknown({dut.u_tag_pipe.u_check.p2_record_way_reg, dut.u_tag_pipe.u_check.p2_live_reg}))
  else fail("P2 record way or live mask unknown");

  assert property (@(posedge clk) disable iff (rst) dut.u_tag_pipe.u_check.p3_valid_reg |->
      !$isunknown({dut.u_tag_pipe.u_check.p3_record_way_reg, dut.u_tag_pipe.u_check.p3_live_reg}))
  else fail("P3 record way or live mask unknown");

  assert property (@(posedge clk) disable iff (rst) dut.u_data_array.queue_valid |->
      !$isunknown(dut.u_data_array.queue_data))
  else fail("bank write queue head unknown while valid");

  // ADDRESSES
  // Lines with one offset share their sets. With a power-of-two slice count the slice bits
  // below the set are those that hash the line to this slice. Otherwise they take the group's
  // low bits, so tags differ there too.
  function automatic logic [41:0] la_of(int line);
    int group;
    int offset;
    logic [41:0] upper;
    logic [41:0] low;
    group = line / SET_GROUPS;
    offset = line % SET_GROUPS;
    upper = (42'(offset) << SET_LSB) + 42'(group) * 42'(STRIDE);
    if (SLICE_HASHED) begin
      low = 42'(BENCH_SLICE);
      for (int lsb = SET_LSB; lsb < 42; lsb += SET_LSB) begin
        low ^= (upper >> lsb) & ((42'd1 << SET_LSB) - 1);
      end
    end else begin
      low = 42'(group % (1 << SET_LSB));
    end
    return upper | low;
  endfunction
  function automatic int line_of(logic [41:0] la);
    int line;
    line = int'((la % STRIDE) >> SET_LSB) + int'(la / STRIDE) * SET_GROUPS;
    if (line >= LINES || la_of(line) != la) begin
      fail($sformatf("address %h is not a test line", la));
      return 0;
    end
    return line;
  endfunction

  // Sets and tags as the interface document defines them
  function automatic int set_of(logic [41:0] la, int sets);
    return int'((la >> SET_LSB) % 42'(sets));
  endfunction
  function automatic logic [41:0] tag_of(logic [41:0] la, int sets);
    logic [41:0] slice_bits;
    slice_bits = la & ((42'd1 << TAG_SLICE_BITS) - 1);
    return ((la >> (SET_LSB + $clog2(sets))) << TAG_SLICE_BITS) | slice_bits;
  endfunction

  // MEMORY AND COHERENCE MODEL
  // The model holds the last write of each line in coherence order. A host's dirty data
  // enters it when the host sends that data, which is the moment the write is ordered.
  logic [511:0] memory_data[LINES];
  logic [7:0] memory_poison[LINES];
  logic [511:0] model_data[LINES];
  logic [7:0] model_poison[LINES];

  function automatic void merge(input logic [511:0] old_data, input logic [7:0] old_poison,
                                input logic [511:0] new_data, input logic [63:0] mask,
                                input logic [7:0] new_poison, output logic [511:0] data,
                                output logic [7:0] poison);
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      data[byte_index*8+:8] = mask[byte_index] ? new_data[byte_index*8+:8] :
          old_data[byte_index*8+:8];
    end
    for (int word = 0; word < 8; word++) begin
      if (&mask[word*8+:8]) poison[word] = new_poison[word];
      else poison[word] = old_poison[word] | ((|mask[word*8+:8]) & new_poison[word]);
    end
  endfunction

  // HOSTS
  line_state_t host_state[HOSTS][LINES];
  logic [511:0] host_data[HOSTS][LINES];
  logic [7:0] host_poison[HOSTS][LINES];
  bit busy[HOSTS][LINES];
  bit writeback_held[HOSTS][LINES];  // line in the writeback buffer, still answering snoops
  logic [511:0] writeback_data[HOSTS][LINES];
  logic [7:0] writeback_poison[HOSTS][LINES];

  typedef struct {
    bit valid;
    int line;
    logic [2:0] op;
    logic [511:0] data;
    logic [63:0] mask;
    logic [7:0] poison;
    longint issued;
  } request_t;
  request_t requests[HOSTS][256];
  int next_rid[HOSTS];
  int outstanding = 0;

  // INGRESS QUEUES
  typedef struct {
    logic [5:0]  host;
    logic [2:0]  op;
    logic [7:0]  rid;
    logic [41:0] la;
  } req_msg_t;
  typedef struct {
    logic [5:0] host;
    logic [7:0] tracker;
    int line;
    longint due;
  } ack_msg_t;
  typedef struct {
    logic [5:0] host;
    logic [7:0] tracker;
    bit shared;
    bit data;
    longint due;
  } snprsp_msg_t;
  typedef struct {
    logic [5:0] host;
    logic [7:0] tracker;
    bit beat;
    bit kind;
    logic [3:0] poison;
    logic [31:0] mask;
    logic [255:0] data;
    longint due;
  } dat_msg_t;
  typedef struct {
    bit op;
    logic [7:0] tracker;
    logic [41:0] la;
    longint due;
  } snoop_msg_t;
  typedef struct {
    logic [7:0] tag;
    logic [41:0] la;
    longint due;
  } mem_read_t;
  typedef struct {
    logic [7:0] tag;
    longint due;
    bit error;
  } mem_write_t;
