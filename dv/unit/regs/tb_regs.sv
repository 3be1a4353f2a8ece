// Register block test by APB against a cycle model of the register map.
`include "dmsc_defs.vh"

module tb_regs #(
    parameter HOSTS = 16,
    parameter SLICES = 8,
    parameter MEM_PORTS = 8,
    parameter CLASSES = 16,
    parameter PREFETCH_STREAMS = 8,
    parameter PREFETCH_TRACKERS = 16,
    parameter SEED = 1,
    parameter CYCLES = 30000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  localparam LA_W = `DMSC_LA_W;
  localparam ERRORS_W = `DMSC_HOST_ERRORS_W;  // number of errors in a host report
  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam CW = HOST_W + 1;
  localparam POINTERS = 3;
  localparam CACHE_WAYS = 12;
  localparam CACHE_SETS = 2048;
  localparam DIR_WAYS = 6;
  localparam DIR_SETS = 512;
  localparam TRACKERS = 200;
  localparam EVICT_TRACKERS = 9;
  localparam MAINT_TRACKERS = 3;
  localparam EVENT_COUNTERS = 7;
  localparam PF_COUNTERS = 9;
  localparam COUNTERS = EVENT_COUNTERS + PF_COUNTERS;  // the prefetch counters follow
  localparam DROP_W = `DMSC_PF_DROP_W;
  localparam CLASS_W = `DMSC_CLASS_W;
  localparam CLASS_SLOTS = `DMSC_CLASS_MAX;
  localparam RATE_W = `DMSC_BW_RATE_W;
  localparam BURST_W = `DMSC_BW_BURST_W;

  // DUT
  logic                 rst;
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [         11:0] paddr;
  logic [         31:0] pwdata;
  logic [          3:0] pstrb;
  logic [          2:0] pprot;
  logic                 pready;
  logic [         31:0] prdata;
  logic                 pslverr;
  logic                 irq;
  logic [    HOSTS-1:0] host_enable;
  logic [    HOSTS-1:0] host_enable_next;
  logic [         31:0] scrub_interval;
  logic [   SLICES-1:0] init_done;
  logic                 maint_start;
  logic [          2:0] maint_op;
  logic [          5:0] maint_host;
  logic [         41:0] maint_start_la;
  logic [         41:0] maint_end_la;
  logic                 maint_busy;
  logic                 maint_done;
  logic                 maint_error;
  logic [    HOSTS-1:0] maint_fence;
  logic                 scrub_interval_write;
  logic [   SLICES-1:0] event_hit;
  logic [   SLICES-1:0] event_miss;
  logic [SLICES*CW-1:0] event_snoop;
  logic [SLICES*CW-1:0] event_broadcast;
  logic [SLICES*CW-1:0] event_back_invalidate;
  logic [   SLICES-1:0] event_evict;
  logic [   SLICES-1:0] event_poison_read;
  // Every slice reports on three channels: data, tag or directory, and protocol.
  localparam CHANNELS = 3;
  localparam SOURCES = SLICES * CHANNELS;
  logic [           SOURCES-1:0] error_valid;
  logic [         SOURCES*4-1:0] error_type;
  logic [      SOURCES*LA_W-1:0] error_la;
  logic [         SOURCES*8-1:0] error_syndrome;
  logic [        SOURCES*16-1:0] error_set;
  logic [         SOURCES*4-1:0] error_way;
  logic [         MEM_PORTS-1:0] mem_error_read;
  logic [         MEM_PORTS-1:0] mem_error_write;
  logic [    MEM_PORTS*LA_W-1:0] mem_error_la;
  logic [         MEM_PORTS-1:0] mem_error_prefetch;
  logic [             HOSTS-1:0] host_error_valid;
  logic [           HOSTS*4-1:0] host_error_cause;
  logic [    HOSTS*ERRORS_W-1:0] host_error_count;
  logic [        HOSTS*LA_W-1:0] host_error_la;
  logic [     HOSTS*CLASS_W-1:0] host_class;
  logic [CLASSES*CACHE_WAYS-1:0] class_way_mask;
  logic [           CLASSES-1:0] bw_enable;
  logic [    CLASSES*RATE_W-1:0] bw_rate;
  logic [   CLASSES*BURST_W-1:0] bw_burst;
  logic [        CLASSES*48-1:0] class_lines;
  logic                          class_counter_clear;
  logic [             HOSTS-1:0] prefetch_enable;
  logic [                   3:0] pf_region;
  logic                          pf_region_write;
  logic [                   2:0] pf_degree;
  logic [                   5:0] pf_distance;
  logic [             HOSTS-1:0] pf_issued;
  logic [      HOSTS*DROP_W-1:0] pf_drop_port;
  logic [            SLICES-1:0] pf_drop_router;
  logic [          SLICES*2-1:0] pf_drop_slice;
  logic [          SLICES*2-1:0] pf_drop_order;
  logic [            SLICES-1:0] pf_drop_outcome;
  logic [          SLICES*2-1:0] pf_filled;
  logic [            SLICES-1:0] pf_useful;
  logic [            SLICES-1:0] pf_unused;

  dmsc_regs #(
      .HOSTS            (HOSTS),
      .POINTERS         (POINTERS),
      .SLICES           (SLICES),
      .CACHE_WAYS       (CACHE_WAYS),
      .CACHE_SETS       (CACHE_SETS),
      .DIR_WAYS         (DIR_WAYS),
      .DIR_SETS         (DIR_SETS),
      .TRACKERS         (TRACKERS),
      .EVICT_TRACKERS   (EVICT_TRACKERS),
      .MAINT_TRACKERS   (MAINT_TRACKERS),
      .MEM_PORTS        (MEM_PORTS),
      .CLASSES          (CLASSES),
      .PREFETCH_STREAMS (PREFETCH_STREAMS),
      .PREFETCH_TRACKERS(PREFETCH_TRACKERS)
  ) u_dut (
      .clk                  (clk),
      .rst                  (rst),
      .s_apb_psel           (psel),
      .s_apb_penable        (penable),
      .s_apb_pwrite         (pwrite),
      .s_apb_paddr          (paddr),
      .s_apb_pwdata         (pwdata),
      .s_apb_pstrb          (pstrb),
      .s_apb_pprot          (pprot),
      .s_apb_pready         (pready),
      .s_apb_prdata         (prdata),
      .s_apb_pslverr        (pslverr),
      .irq                  (irq),
      .host_enable          (host_enable),
      .host_enable_next     (host_enable_next),
      .scrub_interval       (scrub_interval),
      .scrub_interval_write (scrub_interval_write),
      .init_done            (init_done),
      .maint_start          (maint_start),
      .maint_op             (maint_op),
      .maint_host           (maint_host),
      .maint_start_la       (maint_start_la),
      .maint_end_la         (maint_end_la),
      .maint_busy           (maint_busy),
      .maint_done           (maint_done),
      .maint_error          (maint_error),
      .maint_fence          (maint_fence),
      .event_hit            (event_hit),
      .event_miss           (event_miss),
      .event_snoop          (event_snoop),
      .event_broadcast      (event_broadcast),
      .event_back_invalidate(event_back_invalidate),
      .event_evict          (event_evict),
      .event_poison_read    (event_poison_read),
      .error_valid          (error_valid),
      .error_type           (error_type),
      .error_la             (error_la),
      .error_syndrome       (error_syndrome),
      .error_set            (error_set),
      .error_way            (error_way),
      .mem_error_read       (mem_error_read),
      .mem_error_write      (mem_error_write),
      .mem_error_la         (mem_error_la),
      .mem_error_prefetch   (mem_error_prefetch),
      .host_error_valid     (host_error_valid),
      .host_error_cause     (host_error_cause),
      .host_error_count     (host_error_count),
      .host_error_la        (host_error_la),
      .host_class           (host_class),
      .class_way_mask       (class_way_mask),
      .bw_enable            (bw_enable),
      .bw_rate              (bw_rate),
      .bw_burst             (bw_burst),
      .class_lines          (class_lines),
      .class_counter_clear  (class_counter_clear),
      .prefetch_enable      (prefetch_enable),
      .pf_region            (pf_region),
      .pf_region_write      (pf_region_write),
      .pf_degree            (pf_degree),
      .pf_distance          (pf_distance),
      .pf_issued            (pf_issued),
      .pf_drop_port         (pf_drop_port),
      .pf_drop_router       (pf_drop_router),
      .pf_drop_slice        (pf_drop_slice),
      .pf_drop_order        (pf_drop_order),
      .pf_drop_outcome      (pf_drop_outcome),
      .pf_filled            (pf_filled),
      .pf_useful            (pf_useful),
      .pf_unused            (pf_unused)
  );

  // ===========================================================================================
  // MODEL
  // ===========================================================================================
  // Written from the register description. A read returns the state at its setup phase.
  // An error is logged two cycles after its pulse and counted three cycles after it, an
  // event is counted three cycles after its pulse, and a clear drops whatever arrived
  // before the access phase of its write.

  typedef struct {
    logic [31:0] info;
    logic [41:0] la;
    logic [7:0]  syndrome;
  } record_t;

  typedef struct {
    record_t records[$];
    int corrected;
    int uncorrected;
    int other;
    int severe;
    logic [6:0] causes;  // interrupt causes except maintenance done and overflow
  } error_cycle_t;

  // configuration
  logic [63:0] model_host_enable;
  logic [63:0] model_fence;  // removal in progress, as the test's engine drives it
  logic [HOSTS-1:0] fence_next;  // raised by the engine in the cycle after the start
  bit expect_scrub_write;
  logic [31:0] model_scrub;
  logic [41:0] model_start_la;
  logic [41:0] model_end_la;
  logic [6:0] model_irq_status;
  logic [6:0] model_irq_enable;

  // maintenance
  bit model_pending;
  bit model_done_seen;
  bit model_error_seen;
  bit expect_start;
  logic [2:0] expect_op;
  logic [5:0] expect_host;

  // error log
  bit model_first_valid;
  record_t model_first;
  record_t model_last;
  bit model_severe_seen;
  longint model_count_corrected;
  longint model_count_uncorrected;
  longint model_count_other;

  // counters
  longint model_counter[COUNTERS];
  logic [15:0] model_shadow[COUNTERS];

  // classes, with the lines counts as the test drives them
  logic [CLASS_W-1:0] model_host_class[64];
  logic [CACHE_WAYS-1:0] model_way_mask[CLASS_SLOTS];
  bit model_bw_enable[CLASS_SLOTS];
  logic [RATE_W-1:0] model_bw_rate[CLASS_SLOTS];
  logic [BURST_W-1:0] model_bw_burst[CLASS_SLOTS];
  logic [15:0] model_lines_shadow[CLASS_SLOTS];

  // prefetch settings
  logic [63:0] model_prefetch_enable;
  logic [3:0] model_region;
  logic [2:0] model_degree;
  logic [5:0] model_distance;
  bit expect_region_write;

  // delay lines, index 0 is the cycle just driven
  error_cycle_t error_history[3];
  longint event_history[3][COUNTERS];
  bit log_clear_history[2];
  bit counter_clear_history[2];
  bit register_error_next;

  function automatic void model_reset();
    model_host_enable = '0;
    model_fence = '0;
    expect_scrub_write = 0;
    for (int host = 0; host < HOSTS; host++) model_host_enable[host] = 1'b1;
    model_scrub = '0;
    model_start_la = '0;
    model_end_la = '0;
    model_irq_status = '0;
    model_irq_enable = '0;
    model_pending = 0;
    model_done_seen = 0;
    model_error_seen = 0;
    expect_start = 0;
    model_first_valid = 0;
    model_first = '{0, 0, 0};
    model_last = '{0, 0, 0};
    model_severe_seen = 0;
    model_count_corrected = 0;
    model_count_uncorrected = 0;
    model_count_other = 0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      model_counter[counter] = 0;
      model_shadow[counter]  = '0;
    end
    for (int index = 0; index < 3; index++) begin
      error_history[index].records.delete();
      error_history[index].corrected = 0;
      error_history[index].uncorrected = 0;
      error_history[index].other = 0;
      error_history[index].severe = 0;
      error_history[index].causes = '0;
      for (int counter = 0; counter < COUNTERS; counter++) event_history[index][counter] = 0;
    end
    for (int host = 0; host < 64; host++) begin
      model_host_class[host] = host < HOSTS ? CLASS_W'(host % CLASSES) : '0;
    end
    for (int c = 0; c < CLASS_SLOTS; c++) begin
      model_way_mask[c] = c < CLASSES ? '1 : '0;
      model_bw_enable[c] = 0;
      model_bw_rate[c] = c < CLASSES ? RATE_W'(1024) : '0;
      model_bw_burst[c] = c < CLASSES ? BURST_W'(64) : '0;
      model_lines_shadow[c] = '0;
    end
    model_prefetch_enable = '0;
    model_region = 4'd0;
    model_degree = 3'd4;
    model_distance = 6'd16;
    expect_region_write = 0;
    log_clear_history = '{0, 0};
    counter_clear_history = '{0, 0};
    register_error_next = 0;
  endfunction

  function automatic bit model_busy();
    return maint_busy || (model_pending && !maint_done);
  endfunction

  // Read value and mapping of an address at the setup phase.
  function automatic void model_read(input logic [11:0] address, output logic [31:0] value,
                                     output bit mapped);
    value  = '0;
    mapped = 1;
    if (address >= 12'h100 && address < 12'h138 && address[1:0] == 2'b00) begin
      logic [3:0] counter = {1'b0, address[5:3]};
      if (address[2]) value = {16'd0, model_shadow[counter]};
      else begin
        value = model_counter[counter][31:0];
        model_shadow[counter] = model_counter[counter][47:32];
      end
      return;
    end
    if (address >= 12'h380 && address < 12'h3C8 && address[1:0] == 2'b00) begin
      logic [3:0] counter = 4'(EVENT_COUNTERS) + address[6:3];
      if (address[2]) value = {16'd0, model_shadow[counter]};
      else begin
        value = model_counter[counter][31:0];
        model_shadow[counter] = model_counter[counter][47:32];
      end
      return;
    end
    if (address >= 12'h200 && address < 12'h380 && address[1:0] == 2'b00) begin
      int index;
      if (address < 12'h220) begin
        index = int'(address[4:2]);
        for (int field = 0; field < 8; field++) begin
          value[field*4+:4] = model_host_class[index*8+field];
        end
        return;
      end
      if (address >= 12'h240 && address < 12'h280) begin
        value = 32'(model_way_mask[address[5:2]]);
        return;
      end
      if (address >= 12'h280 && address < 12'h2C0) begin
        index = int'(address[5:2]);
        value = {model_bw_enable[index], 3'd0, model_bw_burst[index], 5'd0, model_bw_rate[index]};
        return;
      end
      if (address >= 12'h300) begin
        index = int'(address[6:3]);
        if (index >= CLASSES) return;
        if (address[2]) value = {16'd0, model_lines_shadow[index]};
        else begin
          value = class_lines[index*48+:32];
          // a write to the read-only low word takes no sample
          if (!pwrite) model_lines_shadow[index] = class_lines[index*48+32+:16];
        end
        return;
      end
    end
    case (address)
      12'h000: value = 32'h444D5343;
      12'h004: value = 32'h00010200;
      12'h008: value = {8'(MEM_PORTS), 8'(SLICES), 8'(POINTERS), 8'(HOSTS)};
      12'h00C: value = {8'(9), 8'(11), 8'(DIR_WAYS), 8'(CACHE_WAYS)};
      12'h010: value = {8'(MAINT_TRACKERS), 8'(EVICT_TRACKERS), 16'(TRACKERS)};
      12'h014: value = {30'd0, model_busy(), &init_done};
      12'h018: value = {8'd0, 8'(PREFETCH_TRACKERS), 8'(PREFETCH_STREAMS), 8'(CLASSES)};
      12'h020: value = model_host_enable[31:0];
      12'h024: value = model_host_enable[63:32];
      12'h028: value = model_scrub;
      12'h030: value = 0;
      12'h034: value = model_start_la[31:0];
      12'h038: value = {22'd0, model_start_la[41:32]};
      12'h03C: value = model_end_la[31:0];
      12'h040: value = {22'd0, model_end_la[41:32]};
      12'h044:
      value = {
        29'd0,
        model_error_seen | (maint_done & maint_error),
        model_done_seen | maint_done,
        model_busy()
      };
      12'h050: value = {25'd0, model_irq_status};
      12'h054: value = {25'd0, model_irq_enable};
      12'h060: value = model_first.info;
      12'h064: value = model_first.la[31:0];
      12'h068: value = {22'd0, model_first.la[41:32]};
      12'h06C: value = {24'd0, model_first.syndrome};
      12'h070: value = model_last.info;
      12'h074: value = model_last.la[31:0];
      12'h078: value = {22'd0, model_last.la[41:32]};
      12'h07C: value = {24'd0, model_last.syndrome};
      12'h080: value = model_count_corrected[31:0];
      12'h084: value = model_count_uncorrected[31:0];
      12'h088: value = model_count_other[31:0];
      12'h08C: value = 0;
      12'h140: value = 0;
      12'h3D0: value = model_prefetch_enable[31:0];
      12'h3D4: value = model_prefetch_enable[63:32];
      12'h3D8: value = model_config_word();
      default: mapped = 0;
    endcase
  endfunction

  function automatic logic [31:0] model_config_word();
    return {10'd0, model_distance, 5'd0, model_degree, 4'd0, model_region};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe);
    logic [31:0] result = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobe[lane]) result[lane*8+:8] = new_value[lane*8+:8];
    end
    return result;
  endfunction

  // A field takes a write only of a class that the build has. Rates of 0 are stored as 1 and
  // rates above 1024 as 1024, after the byte lanes are merged.
  function automatic void model_write_class(logic [11:0] address, logic [31:0] data,
                                            logic [3:0] strobe);
    int index;
    // Only the fields of the merged word are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] merged;
    /* verilator lint_on UNUSEDSIGNAL */
    if (address >= 12'h200 && address < 12'h220) begin
      index = int'(address[4:2]);
      for (int field = 0; field < 8; field++) begin
        int host = index * 8 + field;
        if (host < HOSTS && strobe[field/2] && int'(data[field*4+:4]) < CLASSES) begin
          model_host_class[host] = data[field*4+:4];
        end
      end
    end else if (address >= 12'h240 && address < 12'h280) begin
      index = int'(address[5:2]);
      if (index < CLASSES) begin
        merged = merge(32'(model_way_mask[index]), data, strobe);
        model_way_mask[index] = merged[CACHE_WAYS-1:0];
      end
    end else if (address >= 12'h280 && address < 12'h2C0) begin
      index = int'(address[5:2]);
      if (index < CLASSES) begin
        merged = merge(
            {
              model_bw_enable[index], 3'd0, model_bw_burst[index], 5'd0, model_bw_rate[index]
            },
            data,
            strobe
        );
        model_bw_enable[index] = merged[31];
        model_bw_burst[index] = merged[27:16];
        if (merged[10:0] == 0) model_bw_rate[index] = 1;
        else if (merged[10:0] > 1024) model_bw_rate[index] = 1024;
        else model_bw_rate[index] = merged[10:0];
      end
    end
  endfunction

  // Enable bits of absent hosts, and every bit of a build without a detector, stay zero.
  localparam [63:0] PREFETCH_HOSTS = (PREFETCH_STREAMS > 0) ? ((HOSTS >= 64) ? '1 :
      ((64'd1 << HOSTS) - 64'd1)) : 64'd0;

  // Configuration fields are merged by byte lane and then clamped. Lane 0 counts as a region
  // write.
  task automatic model_write_prefetch(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    logic [3:0] region;
    logic [2:0] degree;
    logic [5:0] distance;
    if (address == 12'h3D0) begin
      model_prefetch_enable[31:0] = merge(model_prefetch_enable[31:0], data, strobe) &
          PREFETCH_HOSTS[31:0];
    end
    if (address == 12'h3D4) begin
      model_prefetch_enable[63:32] = merge(model_prefetch_enable[63:32], data, strobe) &
          PREFETCH_HOSTS[63:32];
    end
    if (address != 12'h3D8) return;
    region   = strobe[0] ? data[3:0] : model_region;
    degree   = strobe[1] ? data[10:8] : model_degree;
    distance = strobe[2] ? data[21:16] : model_distance;
    if (region > 4'd9) region = 4'd9;
    if (degree == 3'd0) degree = 3'd1;
    if (degree > 3'd4) degree = 3'd4;
    if (distance == 6'd0) distance = 6'd1;
    if (distance > 6'd32) distance = 6'd32;
    model_region   = region;
    model_degree   = degree;
    model_distance = distance;
    if (strobe[0]) expect_region_write = 1;
  endtask

  // Write effects at the clock edge that ends the access phase.
  logic [6:0] write_one_clear;
  bit log_clear_now;
  bit counter_clear_now;

  function automatic void model_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    logic [63:0] enable_mask = '0;
    for (int host = 0; host < HOSTS; host++) enable_mask[host] = 1'b1;
    case (address)
      12'h020: begin
        model_host_enable[31:0] |= merge(model_host_enable[31:0], data, strobe);
        model_host_enable &= enable_mask & ~model_fence;
      end
      12'h024: begin
        model_host_enable[63:32] |= merge(model_host_enable[63:32], data, strobe);
        model_host_enable &= enable_mask & ~model_fence;
      end
      12'h028: begin
        model_scrub = merge(model_scrub, data, strobe);
        expect_scrub_write = 1;
      end
      12'h030: begin
        logic [2:0] op = data[2:0] & {3{strobe[0]}};
        logic [5:0] host = data[13:8] & {6{strobe[1]}};
        bit legal = op >= 1 && op <= 5 && (op != 4 || int'(host) < HOSTS);
        if (legal && !model_busy()) begin
          expect_start = 1;
          expect_op = op;
          expect_host = host;
        end else begin
          register_error_next = 1;
        end
      end
      12'h034: model_start_la[31:0] = merge(model_start_la[31:0], data, strobe);
      12'h038: model_start_la[41:32] = 10'(merge({22'd0, model_start_la[41:32]}, data, strobe));
      12'h03C: model_end_la[31:0] = merge(model_end_la[31:0], data, strobe);
      12'h040: model_end_la[41:32] = 10'(merge({22'd0, model_end_la[41:32]}, data, strobe));
      12'h050: write_one_clear = data[6:0] & {7{strobe[0]}};
      12'h054: if (strobe[0]) model_irq_enable = data[6:0];
      12'h08C: log_clear_now = strobe[0] && data[0];
      12'h140: counter_clear_now = strobe[0] && data[0];
      default: model_write_class(address, data, strobe);
    endcase
  endfunction

  // ===========================================================================================
  // STIMULUS
  // ===========================================================================================
  int cycle;
  int error_percent;
  int event_percent;
  int maint_countdown;
  int maint_phase;  // 0 idle, 1 before busy, 2 busy
  error_cycle_t driven;

  function automatic logic [41:0] random_la();
    return {10'(random_word()), random_word()};
  endfunction

  // Slice reports of the next cycle in place of random ones.
  typedef struct {
    int slice;
    int channel;
    logic [3:0] kind;
  } directed_source_t;
  directed_source_t directed_sources[$];

  bit largest_events;  // the next cycle drives every event input at its largest value

  task automatic drive_largest_events();
    event_hit = '0;
    event_miss = '0;
    event_snoop = '0;
    event_broadcast = '0;
    event_back_invalidate = '0;
    event_evict = '0;
    event_poison_read = '0;
    pf_issued = '1;
    for (int host = 0; host < HOSTS; host++) pf_drop_port[host*DROP_W+:DROP_W] = DROP_W'(5);
    pf_drop_router = '1;
    pf_drop_slice = '1;
    pf_drop_order = '1;
    pf_drop_outcome = '1;
    pf_filled = '1;
    pf_useful = '1;
    pf_unused = '1;
  endtask

  // Drives the error and event inputs of one cycle and records them in slice order.
  task automatic drive_sources();
    driven.records.delete();
    driven.corrected = 0;
    driven.uncorrected = 0;
    driven.other = 0;
    driven.severe = 0;
    driven.causes = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        int source;
        logic [3:0] kind;
        source = slice * CHANNELS + channel;
        kind   = random_chance(90) ? 4'(1 + random_below(10)) : 4'(random_word());
        if (directed_sources.size() > 0) begin
          error_valid[source] = 1'b0;
          foreach (directed_sources[index]) begin
            if (directed_sources[index].slice == slice && directed_sources[index].channel == channel)
            begin
              error_valid[source] = 1'b1;
              kind = directed_sources[index].kind;
            end
          end
        end else begin
          error_valid[source] = random_chance(error_percent);
        end
        error_type[source*4+:4] = kind;
        error_la[source*LA_W+:LA_W] = random_la();
        error_syndrome[source*8+:8] = 8'(random_word());
        error_set[source*16+:16] = 16'(random_word());
        error_way[source*4+:4] = 4'(random_word());
        // Every slice report is logged as it is. Memory errors come from the memory ports, so
        // a slice report of type 8 or 9 counts as other and raises no memory cause.
        if (error_valid[source]) begin
          driven.records.push_back(
              '{{error_set[source*16+:16], 4'd0, error_way[source*4+:4], 4'(slice), kind},
              error_la[source*LA_W+:LA_W], error_syndrome[source*8+:8]});
          if (kind >= 1 && kind <= 3) begin
            driven.corrected++;
            driven.causes[0] = 1;
          end else if (kind >= 4 && kind <= 7) begin
            driven.uncorrected++;
            driven.severe++;
            if (kind == 4) driven.causes[2] = 1;
            else driven.causes[1] = 1;
          end else if (kind == 10 && channel == CHANNELS - 1 &&
                       error_syndrome[source*8+:2] > 2'd1) begin
            // a protocol channel report of 2 or 3 errors
            driven.other += int'(error_syndrome[source*8+:2]);
            driven.causes[4] = 1;
          end else begin
            driven.other++;
            if (kind == 10) driven.causes[4] = 1;
          end
        end
      end
    end
    directed_sources.delete();
    for (int port = 0; port < MEM_PORTS; port++) begin
      mem_error_read[port] = random_chance(error_percent / 2);
      mem_error_write[port] = random_chance(error_percent / 2);
      mem_error_la[port*LA_W+:LA_W] = random_la();
      mem_error_prefetch[port] = random_chance(50);
      if (mem_error_read[port]) begin
        driven.records.push_back('{{16'd0, 3'd0, mem_error_prefetch[port], 4'd0, 4'(port), 4'd8},
                                 mem_error_la[port*LA_W+:LA_W], 8'd0});
      end
      if (mem_error_write[port]) begin
        driven.records.push_back('{{16'd0, 4'd0, 4'd0, 4'(port), 4'd9},
                                 mem_error_la[port*LA_W+:LA_W], 8'd0});
      end
      if (mem_error_read[port] || mem_error_write[port]) begin
        driven.other += int'(mem_error_read[port]) + int'(mem_error_write[port]);
        driven.causes[3] = 1;
      end
    end
    for (int host = 0; host < HOSTS; host++) begin
      host_error_valid[host] = random_chance(error_percent / 4);
      host_error_cause[host*4+:4] = 4'(random_word());
      host_error_count[host*ERRORS_W+:ERRORS_W] = ERRORS_W'(1 + random_below(4));
      host_error_la[host*LA_W+:LA_W] = random_la();
      // a host report carries its 1 to 4 errors beside the cause, and counts each
      if (host_error_valid[host]) begin
        driven.records.push_back(
            '{{16'(host), 4'd0, 4'd0, 4'd0, 4'd10}, host_error_la[host*LA_W+:LA_W],
            8'({host_error_count[host*ERRORS_W+:ERRORS_W], host_error_cause[host*4+:4]})});
        driven.other += int'(host_error_count[host*ERRORS_W+:ERRORS_W]);
        driven.causes[4] = 1;
      end
    end
    // the register interface error of a command refused in the previous cycle
    if (register_error_next) begin
      driven.records.push_back('{{16'hFFFF, 4'd0, 4'd0, 4'd0, 4'd10}, 42'd0, 8'd0});
      driven.other++;
      driven.causes[4] = 1;
      register_error_next = 0;
    end

    if (largest_events) begin
      drive_largest_events();
      largest_events = 0;
      return;
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      event_hit[slice] = random_chance(event_percent);
      event_miss[slice] = random_chance(event_percent);
      event_snoop[slice*CW+:CW] = random_chance(event_percent) ? CW'(random_word()) : '0;
      event_broadcast[slice*CW+:CW] = random_chance(event_percent) ? CW'(random_word()) : '0;
      event_back_invalidate[slice*CW+:CW] = random_chance(event_percent) ? CW'(random_word()) : '0;
      event_evict[slice] = random_chance(event_percent);
      event_poison_read[slice] = random_chance(event_percent);
      pf_drop_router[slice] = random_chance(event_percent);
      pf_drop_slice[slice*2+:2] = random_chance(event_percent) ? 2'(random_word()) : 2'd0;
      pf_drop_order[slice*2+:2] = random_chance(event_percent) ? 2'(random_word()) : 2'd0;
      pf_drop_outcome[slice] = random_chance(event_percent);
      pf_filled[slice*2+:2] = random_chance(event_percent) ? 2'(random_word()) : 2'd0;
      pf_useful[slice] = random_chance(event_percent);
      pf_unused[slice] = random_chance(event_percent);
    end
    // a port drops at most the four candidates of an access and its aged head in a cycle
    for (int host = 0; host < HOSTS; host++) begin
      pf_issued[host] = random_chance(event_percent);
      pf_drop_port[host*DROP_W+:DROP_W] = random_chance(event_percent) ? DROP_W'(random_below(6)) :
          '0;
    end
  endtask

  function automatic void record_events();
    longint sums[COUNTERS];
    for (int counter = 0; counter < COUNTERS; counter++) sums[counter] = 0;
    for (int slice = 0; slice < SLICES; slice++) begin
      sums[0] += longint'(event_hit[slice]);
      sums[1] += longint'(event_miss[slice]);
      sums[2] += longint'(event_broadcast[slice*CW+:CW]);
      sums[3] += longint'(event_back_invalidate[slice*CW+:CW]);
      sums[4] += longint'(event_snoop[slice*CW+:CW]);
      sums[5] += longint'(event_evict[slice]);
      sums[6] += longint'(event_poison_read[slice]);
      sums[9] += longint'(pf_drop_router[slice]);
      sums[10] += longint'(pf_drop_slice[slice*2+:2]);
      sums[11] += longint'(pf_drop_order[slice*2+:2]);
      sums[12] += longint'(pf_drop_outcome[slice]);
      sums[13] += longint'(pf_filled[slice*2+:2]);
      sums[14] += longint'(pf_useful[slice]);
      sums[15] += longint'(pf_unused[slice]);
    end
    for (int host = 0; host < HOSTS; host++) begin
      sums[7] += longint'(pf_issued[host]);
      sums[8] += longint'(pf_drop_port[host*DROP_W+:DROP_W]);
    end
    for (int counter = 0; counter < COUNTERS; counter++) event_history[0][counter] = sums[counter];
  endfunction

  // The test's own maintenance engine, busy for a while after each start.
  task automatic drive_engine();
    if (fence_next != '0) maint_fence = fence_next;
    fence_next  = '0;
    maint_done  = 1'b0;
    maint_error = 1'b0;
    case (maint_phase)
      1: begin
        if (maint_countdown == 0) begin
          maint_phase = 2;
          maint_busy = 1'b1;
          maint_countdown = random_below(30);
        end else maint_countdown--;
      end
      2: begin
        if (maint_countdown == 0) begin
          maint_phase = 0;
          maint_busy  = 1'b0;
          maint_done  = 1'b1;
          maint_fence = '0;
          maint_error = random_chance(30);
        end else maint_countdown--;
      end
      default: ;
    endcase
  endtask

  // ===========================================================================================
  // APB MASTER
  // ===========================================================================================
  int apb_phase;  // 0 idle, 1 setup, 2 access
  logic [31:0] expected_read;
  bit expected_mapped;
  int reads_checked;
  int writes_done;
  int forced_read = -1;  // address of a read to start next, or -1
  int forced_write = -1;  // address of a write to start next, or -1
  logic [31:0] forced_data;
  logic [3:0] forced_strobe;

  function automatic logic [11:0] random_address();
    int choice = random_below(100);
    if (choice < 30) return 12'h100 + 12'(random_below(16) * 4);
    if (choice < 40) return 12'h380 + 12'(random_below(24) * 4);
    if (choice < 70) return 12'(random_below(36) * 4);
    if (choice < 75) return 12'h200 + 12'(random_below(8) * 4);
    if (choice < 93) return 12'h240 + 12'(random_below(96) * 4);
    if (choice < 97) return 12'(random_word());
    return 12'h140;
  endfunction

  task automatic drive_apb(int access_percent);
    if (apb_phase == 1) begin
      penable   = 1'b1;
      apb_phase = 2;
    end else if (forced_read >= 0) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = 12'(forced_read);
      pstrb = 4'h0;
      apb_phase = 1;
      forced_read = -1;
    end else if (forced_write >= 0) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = 12'(forced_write);
      pwdata = forced_data;
      pstrb = forced_strobe;
      apb_phase = 1;
      forced_write = -1;
    end else if ((apb_phase == 2 || apb_phase == 0) && random_chance(access_percent)) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = random_chance(40);
      paddr = random_address();
      pwdata = random_word();
      pstrb = pwrite ? (random_chance(70) ? 4'hF : 4'(random_word())) : 4'h0;
      pprot = 3'(random_word());
      // a read of a low word is followed often by its high word
      if (!pwrite && ((paddr >= 12'h100 && paddr < 12'h138) || (paddr >= 12'h300 && paddr < 12'h3C8))
          && random_chance(
              50
          )) begin
        paddr[2] = 1'b0;
      end
      // rates of 0 and above 1024 are stored as the nearest legal rate
      if (pwrite && paddr >= 12'h280 && paddr < 12'h2C0 && random_chance(60)) begin
        pwdata[10:0] = random_chance(50) ? 11'd0 : 11'(1 + random_below(1024));
      end
      // commands and clears are steered to useful values
      if (pwrite && paddr == 12'h030)
        pwdata = {18'd0, 6'(random_below(HOSTS + 2)), 5'd0, 3'(random_below(7))};
      if (pwrite && (paddr == 12'h08C || paddr == 12'h140)) pwdata = random_chance(20) ? 1 : 0;
      apb_phase = 1;
    end else begin
      psel = 1'b0;
      penable = 1'b0;
      apb_phase = 0;
    end
  endtask

  // ===========================================================================================
  // CYCLE
  // ===========================================================================================
  task automatic check_class_outputs();
    for (int host = 0; host < HOSTS; host++) begin
      if (host_class[host*CLASS_W+:CLASS_W] != model_host_class[host]) begin
        $fatal(1, "tb_regs: host %0d class %0d, model %0d", host,
               host_class[host*CLASS_W+:CLASS_W], model_host_class[host]);
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      if (class_way_mask[c*CACHE_WAYS+:CACHE_WAYS] != model_way_mask[c] ||
          bw_enable[c] != model_bw_enable[c] || bw_rate[c*RATE_W+:RATE_W] != model_bw_rate[c] ||
          bw_burst[c*BURST_W+:BURST_W] != model_bw_burst[c]) begin
        $fatal(1, "tb_regs: class %0d table outputs", c);
      end
    end
  endtask

  // Charged-line counts as the regulator would present them, with random high words.
  bit hold_class_lines;

  task automatic drive_class_lines();
    if (hold_class_lines) return;
    for (int c = 0; c < CLASSES; c++) begin
      if (random_chance(2)) class_lines[c*48+:48] = {16'(random_word()), random_word()};
      else class_lines[c*48+:48] += 48'(random_below(3));
    end
  endtask

  task automatic observe_and_update();
    error_cycle_t log_input;
    logic [6:0] irq_set;
    bit overflow_event;

    // the fence as the block sees it at this edge
    model_fence = '0;
    model_fence[HOSTS-1:0] = maint_fence;

    // outputs that show the state before this edge
    if (irq != |(model_irq_status & model_irq_enable)) begin
      $fatal(1, "tb_regs: irq %0b, status %h enable %h", irq, model_irq_status, model_irq_enable);
    end
    if (host_enable != model_host_enable[HOSTS-1:0]) $fatal(1, "tb_regs: host_enable");
    check_class_outputs();
    if (scrub_interval != model_scrub) $fatal(1, "tb_regs: scrub_interval");
    if (prefetch_enable != model_prefetch_enable[HOSTS-1:0]) $fatal(1, "tb_regs: prefetch_enable");
    if (pf_region != model_region || pf_degree != model_degree || pf_distance != model_distance)
    begin
      $fatal(1, "tb_regs: prefetch configuration %0d %0d %0d, model %0d %0d %0d", pf_region,
             pf_degree, pf_distance, model_region, model_degree, model_distance);
    end
    if (pf_region_write != expect_region_write) $fatal(1, "tb_regs: pf_region_write");
    expect_region_write = 0;
    expect_scrub_write  = 0;
    if (maint_start != expect_start) $fatal(1, "tb_regs: maint_start %0b", maint_start);
    if (maint_start) begin
      if (maint_op != expect_op || maint_host != expect_host ||
          maint_start_la != model_start_la || maint_end_la != model_end_la) begin
        $fatal(1, "tb_regs: maintenance command fields");
      end
      maint_phase = 1;
      maint_countdown = random_below(4);
      if (maint_op == 3'd4) fence_next = HOSTS'(1) << maint_host;
    end
    expect_start = 0;
    if (!pready) $fatal(1, "tb_regs: wait state");

    // APB
    write_one_clear = '0;
    log_clear_now = 0;
    counter_clear_now = 0;
    if (psel && !penable) begin
      model_read(paddr, expected_read, expected_mapped);
    end
    if (psel && penable) begin
      if (pslverr != !expected_mapped) begin
        $fatal(1, "tb_regs: pslverr %0b at %h", pslverr, paddr);
      end
      if (!pwrite) begin
        if (prdata != expected_read) begin
          $fatal(1, "tb_regs: read %h at %h, expected %h (cycle %0d)", prdata, paddr,
                 expected_read, cycle);
        end
        reads_checked++;
      end else begin
        if (expected_mapped) model_write(paddr, pwdata, pstrb);
        if (expected_mapped) model_write_prefetch(paddr, pwdata, pstrb);
        writes_done++;
      end
    end

    model_host_enable &= ~model_fence;
    if (host_enable_next != model_host_enable[HOSTS-1:0]) $fatal(1, "tb_regs: host_enable_next");
    if (class_counter_clear != counter_clear_now) $fatal(1, "tb_regs: class_counter_clear");

    // the scrub interval write shows in its access phase
    if (scrub_interval_write != expect_scrub_write) $fatal(1, "tb_regs: scrub_interval_write");

    // maintenance status at this edge
    if (expect_start) begin
      model_pending = 1;
      model_done_seen = 0;
      model_error_seen = 0;
    end else begin
      if (maint_busy || maint_done) model_pending = 0;
      if (maint_done) begin
        model_done_seen = 1;
        model_error_seen |= maint_error;
      end
    end

    // error log, one cycle behind the pulses
    log_input = error_history[1];
    overflow_event = 0;
    if (log_clear_now) begin
      model_first_valid = 0;
      model_first = '{0, 0, 0};
      model_last = '{0, 0, 0};
      model_severe_seen = 0;
    end else begin
      if (log_input.records.size() != 0) begin
        if (!model_first_valid) begin
          model_first_valid = 1;
          model_first = log_input.records[0];
        end
        model_last = log_input.records[log_input.records.size()-1];
      end
      overflow_event = log_input.severe >= 2 || (log_input.severe >= 1 && model_severe_seen);
      if (log_input.severe >= 1) model_severe_seen = 1;
    end

    // error counts, two cycles behind
    if (log_clear_now) begin
      model_count_corrected = 0;
      model_count_uncorrected = 0;
      model_count_other = 0;
    end else if (!log_clear_history[0]) begin
      model_count_corrected += longint'(error_history[2].corrected);
      model_count_uncorrected += longint'(error_history[2].uncorrected);
      model_count_other += longint'(error_history[2].other);
    end

    // counters, two cycles behind
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (counter_clear_now) model_counter[counter] = 0;
      else if (!counter_clear_history[0]) begin
        model_counter[counter] = (model_counter[counter] + event_history[2][counter]) &
            64'hFFFF_FFFF_FFFF;
      end
    end

    // interrupts
    irq_set = log_input.causes;
    irq_set[5] = maint_done;
    irq_set[6] = overflow_event;
    model_irq_status = (model_irq_status & ~write_one_clear) | irq_set;

    // history shifts
    error_history[2] = error_history[1];
    error_history[1] = error_history[0];
    for (int counter = 0; counter < COUNTERS; counter++) begin
      event_history[2][counter] = event_history[1][counter];
      event_history[1][counter] = event_history[0][counter];
    end
    log_clear_history[1] = log_clear_history[0];
    log_clear_history[0] = log_clear_now;
    counter_clear_history[1] = counter_clear_history[0];
    counter_clear_history[0] = counter_clear_now;
  endtask

  task automatic step(int access_percent);
    @(negedge clk);
    rst = 1'b0;
    drive_engine();
    drive_sources();
    error_history[0] = driven;
    record_events();
    drive_class_lines();
    drive_apb(access_percent);
    #1;
    observe_and_update();
    cycle++;
  endtask

  task automatic reset_dut(int cycles);
    rst = 1'b1;
    repeat (cycles) begin
      @(negedge clk);
      psel = random_chance(50);
      penable = random_chance(50);
      #1;
      if (pready) $fatal(1, "tb_regs: pready during reset");
      cycle++;
    end
    // reset falls at the next cycle's edge
    psel = 1'b0;
    penable = 1'b0;
    apb_phase = 0;
    maint_busy = 1'b0;
    maint_fence = '0;
    fence_next = '0;
    maint_phase = 0;
    model_reset();
  endtask

  record_t first_expected;
  record_t last_expected;

  // Reads one register through the checked APB master and returns the value.
  task automatic read_register(logic [11:0] address, output logic [31:0] value);
    forced_read = int'(address);
    step(0);
    step(0);
    value = prdata;
  endtask

  task automatic check_register(logic [11:0] address, logic [31:0] expected);
    logic [31:0] value;
    read_register(address, value);
    if (value !== expected) begin
      $fatal(1, "tb_regs: directed read %h at %h, expected %h", value, address, expected);
    end
  endtask

  // ERRORS OF SEVERAL CHANNELS IN ONE CYCLE
  // Slice 0 reports a corrected data word, a dropped tag and a protocol error in one cycle,
  // and the last slice an uncorrectable dirty word in the same cycle. Slice 0 then reports a
  // clean data error and a lost tag state together. Every one is counted, the records are
  // the first and the last in slice and channel order, and overflow is set. The protocol
  // report counts as the 1 to 3 errors in its syndrome.
  task automatic directed_channels();
    int severe;
    int other_expected;
    reset_dut(2);
    error_percent = 0;
    event_percent = 0;
    repeat (3) step(0);
    directed_sources.push_back('{0, 0, 4'd3});
    directed_sources.push_back('{0, 1, 4'd4});
    directed_sources.push_back('{0, 2, 4'd10});
    if (SLICES > 1) directed_sources.push_back('{SLICES - 1, 0, 4'd7});
    step(0);
    first_expected = driven.records[0];
    other_expected = driven.other;
    directed_sources.push_back('{0, 0, 4'd6});
    directed_sources.push_back('{0, 1, 4'd5});
    step(0);
    last_expected = driven.records[1];
    repeat (4) step(0);
    severe = (SLICES > 1) ? 4 : 3;
    check_register(12'h080, 32'd1);
    check_register(12'h084, 32'(severe));
    if (other_expected < 1 || other_expected > 3) $fatal(1, "tb_regs: protocol report count");
    check_register(12'h088, 32'(other_expected));
    check_register(12'h060, first_expected.info);
    check_register(12'h064, first_expected.la[31:0]);
    check_register(12'h06C, {24'd0, first_expected.syndrome});
    check_register(12'h070, last_expected.info);
    check_register(12'h074, last_expected.la[31:0]);
    check_register(12'h07C, {24'd0, last_expected.syndrome});
    if (first_expected.info[3:0] != 4'd3 || last_expected.info[3:0] != 4'd5)
      $fatal(1, "tb_regs: directed records out of order");
    // corrected, uncorrectable, fatal, protocol and overflow
    check_register(12'h050, 32'h57);
    $display("tb_regs: errors of several channels in one cycle counted and recorded");
    error_percent = 5;
    event_percent = 50;
  endtask

  // Writes one register through the checked APB master.
  task automatic write_register(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    forced_write  = int'(address);
    forced_data   = data;
    forced_strobe = strobe;
    step(0);
    step(0);
  endtask

  function automatic logic [31:0] reset_host_classes(int word);
    logic [31:0] value = '0;
    for (int field = 0; field < 8; field++) begin
      if (word * 8 + field < HOSTS) value[field*4+:4] = 4'((word * 8 + field) % CLASSES);
    end
    return value;
  endfunction

  // MAINT_STATUS AT THE END OF A COMMAND
  // Commands are written and MAINT_STATUS is read back to back until two reads show done, from
  // the first free cycle and from one cycle later, so that the setup phase of some read meets
  // the done pulse. Every read shows busy or done and never both.
  task automatic directed_maint_status();
    logic [31:0] value;
    int done_reads;
    int reads;
    int end_reads;
    reset_dut(2);
    end_reads = 0;
    for (int command = 0; command < 32; command++) begin
      write_register(12'h030, 32'd1, 4'hF);  // flush range
      if (command % 2 == 1) step(0);
      done_reads = 0;
      reads = 0;
      while (done_reads < 2) begin
        read_register(12'h044, value);
        if (value[0] == value[1]) begin
          $fatal(1, "tb_regs: MAINT_STATUS %h in read %0d after command %0d (cycle %0d)", value,
                 reads, command, cycle);
        end
        if (value[1]) done_reads++;
        if (value[1] && done_reads == 1 && reads > 0) end_reads++;
        reads++;
        if (reads > 100) $fatal(1, "tb_regs: maintenance command %0d did not end", command);
      end
    end
    if (end_reads == 0) $fatal(1, "tb_regs: no read met the end of a command");
    $display("tb_regs: MAINT_STATUS shows busy or done in every read around the end");
  endtask

  // CLASS REGISTERS
  // Reset values, every class value the build does not have in every host field, byte lanes,
  // stored rates, classes the build does not have, and the line counts with their shadows.
  task automatic directed_classes();
    logic [31:0] expected;
    reset_dut(2);
    repeat (2) step(0);
    check_register(12'h004, 32'h00010200);
    check_register(12'h018, {8'd0, 8'(PREFETCH_TRACKERS), 8'(PREFETCH_STREAMS), 8'(CLASSES)});
    for (int word = 0; word < 8; word++) begin
      check_register(12'h200 + 12'(word * 4), reset_host_classes(word));
    end
    for (int c = 0; c < CLASS_SLOTS; c++) begin
      check_register(12'h240 + 12'(c * 4), c < CLASSES ? 32'((64'd1 << CACHE_WAYS) - 1) : 32'd0);
      check_register(12'h280 + 12'(c * 4), c < CLASSES ? 32'h0040_0400 : 32'd0);
    end

    // every out-of-range value in every field of every word leaves the fields unchanged
    for (int value = CLASSES; value < 16; value++) begin
      for (int word = 0; word < 8; word++) begin
        write_register(12'h200 + 12'(word * 4), {8{4'(value)}}, 4'hF);
      end
      for (int word = 0; word < 8; word++) begin
        check_register(12'h200 + 12'(word * 4), reset_host_classes(word));
      end
    end

    // byte lane 0 holds hosts 0 and 1, and a word may mix legal and illegal fields
    write_register(12'h200, 32'h0000_0000, 4'h1);
    expected = reset_host_classes(0) & 32'hFFFF_FF00;
    check_register(12'h200, expected);
    write_register(12'h200, {24'd0, 4'hF, 4'(CLASSES - 1)}, 4'hF);
    expected[3:0] = 4'(CLASSES - 1);
    if (HOSTS > 1) expected[7:4] = (CLASSES == 16) ? 4'hF : expected[7:4];
    for (int field = 2; field < 8; field++) begin
      if (field < HOSTS) expected[field*4+:4] = 4'd0;
    end
    check_register(12'h200, expected);

    // stored rates and byte lanes of CLASS_BW0
    write_register(12'h280, 32'h8005_0000, 4'hF);
    check_register(12'h280, 32'h8005_0001);
    write_register(12'h280, 32'h0000_07FF, 4'hF);
    check_register(12'h280, 32'h0000_0400);
    write_register(12'h280, 32'h0000_0401, 4'hF);
    check_register(12'h280, 32'h0000_0400);
    write_register(12'h280, 32'h0FFF_03FF, 4'hF);
    check_register(12'h280, 32'h0FFF_03FF);
    write_register(12'h280, 32'hFFFF_FFFF, 4'h8);
    check_register(12'h280, 32'h8FFF_03FF);
    write_register(12'h280, 32'h0000_0000, 4'h2);
    check_register(12'h280, 32'h8FFF_00FF);

    // way mask bits above the ways read zero
    write_register(12'h240, 32'hFFFF_FFFF, 4'hF);
    check_register(12'h240, 32'((64'd1 << CACHE_WAYS) - 1));
    write_register(12'h240, 32'h0000_0000, 4'h1);
    check_register(12'h240, 32'((64'd1 << CACHE_WAYS) - 1) & 32'hFFFF_FF00);

    // classes the build does not have read zero and ignore writes, without an error
    for (int c = CLASSES; c < CLASS_SLOTS; c++) begin
      write_register(12'h240 + 12'(c * 4), 32'hFFFF_FFFF, 4'hF);
      write_register(12'h280 + 12'(c * 4), 32'hFFFF_FFFF, 4'hF);
      check_register(12'h240 + 12'(c * 4), 32'd0);
      check_register(12'h280 + 12'(c * 4), 32'd0);
      check_register(12'h300 + 12'(c * 8), 32'd0);
      check_register(12'h304 + 12'(c * 8), 32'd0);
    end

    // the high word is the sample of the last low word read
    hold_class_lines = 1;
    for (int c = 0; c < CLASSES; c++) class_lines[c*48+:48] = 48'h1234_89AB_CDEF + 48'(c);
    check_register(12'h304 + 12'((CLASSES - 1) * 8), 32'd0);
    check_register(12'h300 + 12'((CLASSES - 1) * 8), 32'h89AB_CDEF + 32'(CLASSES - 1));
    class_lines[(CLASSES-1)*48+:48] = 48'hFFFF_0000_0000;
    check_register(12'h304 + 12'((CLASSES - 1) * 8), 32'h0000_1234);
    check_register(12'h300 + 12'((CLASSES - 1) * 8), 32'h0000_0000);
    check_register(12'h304 + 12'((CLASSES - 1) * 8), 32'h0000_FFFF);
    hold_class_lines = 0;

    // the counter clear also goes to the regulator, checked in every cycle
    write_register(12'h140, 32'h0000_0001, 4'h1);
    $display("tb_regs: class registers checked at %0d classes", CLASSES);
  endtask

  // PREFETCH REGISTERS
  // Reset values, enable bits of present and absent hosts, the clamps and byte lanes of the
  // configuration, the region write pulse (checked in every cycle), and one cycle of every
  // prefetch event input at its largest value with the high word shadows.
  task automatic directed_prefetch();
    logic [63:0] present = '0;
    logic [31:0] pattern;
    longint expected[PF_COUNTERS];
    reset_dut(2);
    event_percent = 0;
    repeat (2) step(0);
    if (PREFETCH_STREAMS > 0) for (int host = 0; host < HOSTS; host++) present[host] = 1'b1;
    check_register(12'h3D0, 32'd0);
    check_register(12'h3D4, 32'd0);
    check_register(12'h3D8, 32'h0010_0400);
    for (int counter = 0; counter < PF_COUNTERS; counter++) begin
      check_register(12'h380 + 12'(counter * 8), 32'd0);
      check_register(12'h384 + 12'(counter * 8), 32'd0);
    end

    // enable bits go both ways, and absent hosts read zero
    write_register(12'h3D0, 32'hFFFF_FFFF, 4'hF);
    write_register(12'h3D4, 32'hFFFF_FFFF, 4'hF);
    check_register(12'h3D0, present[31:0]);
    check_register(12'h3D4, present[63:32]);
    pattern = 32'hA5C3_0F96;
    write_register(12'h3D0, pattern, 4'h5);
    check_register(12'h3D0, present[31:0] & {8'hFF, pattern[23:16], 8'hFF, pattern[7:0]});
    write_register(12'h3D0, 32'd0, 4'hF);
    write_register(12'h3D4, 32'd0, 4'hF);
    check_register(12'h3D0, 32'd0);
    check_register(12'h3D4, 32'd0);

    // clamps after the byte lanes are merged
    write_register(12'h3D8, 32'hFFFF_FFFF, 4'hF);
    check_register(12'h3D8, 32'h0020_0409);
    write_register(12'h3D8, 32'h0000_0000, 4'hF);
    check_register(12'h3D8, 32'h0001_0100);
    write_register(12'h3D8, 32'h0021_0505, 4'hF);
    check_register(12'h3D8, 32'h0020_0405);
    write_register(12'h3D8, 32'h0000_0300, 4'h2);
    check_register(12'h3D8, 32'h0020_0305);
    write_register(12'h3D8, 32'h0011_0000, 4'h4);
    check_register(12'h3D8, 32'h0011_0305);
    write_register(12'h3D8, 32'hFFFF_FF0A, 4'h9);
    check_register(12'h3D8, 32'h0011_0309);
    write_register(12'h3D8, 32'h0010_0400, 4'hF);
    check_register(12'h3D8, 32'h0010_0400);

    // every input at its largest value for one cycle
    largest_events = 1;
    step(0);
    expected = '{
        HOSTS,
        5 * HOSTS,
        SLICES,
        3 * SLICES,
        3 * SLICES,
        SLICES,
        3 * SLICES,
        SLICES,
        SLICES
    };
    repeat (3) step(0);
    for (int counter = 0; counter < PF_COUNTERS; counter++) begin
      check_register(12'h380 + 12'(counter * 8), 32'(expected[counter]));
      check_register(12'h384 + 12'(counter * 8), 32'd0);
    end
    write_register(12'h140, 32'h0000_0001, 4'h1);
    repeat (2) step(0);
    check_register(12'h3B0, 32'd0);
    event_percent = 50;
    $display("tb_regs: prefetch registers checked at %0d hosts and %0d streams", HOSTS,
             PREFETCH_STREAMS);
  endtask

  initial begin
    done = 1'b0;
    class_lines = '0;
    hold_class_lines = 0;
    largest_events = 0;
    random_seed();
    cycle = 0;
    reads_checked = 0;
    writes_done = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    maint_busy = 1'b0;
    maint_fence = '0;
    fence_next = '0;
    maint_done = 1'b0;
    maint_error = 1'b0;
    maint_phase = 0;
    init_done = '1;
    error_percent = 5;
    event_percent = 50;
    reset_dut(3);

    // An access in the first cycle after reset is served without a wait state.
    @(negedge clk);
    rst = 1'b0;
    drive_sources();
    error_history[0] = driven;
    record_events();
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = 12'h000;
    apb_phase = 1;
    #1;
    observe_and_update();
    cycle++;
    step(100);
    if (prdata != 32'h444D5343) $fatal(1, "tb_regs: ID read after reset");
    directed_channels();
    directed_classes();
    directed_prefetch();
    directed_maint_status();

    while (cycle < CYCLES) begin
      if (cycle % 1000 == 0) begin
        error_percent = random_chance(30) ? 40 : 3;
        event_percent = random_below(101);
        init_done = random_chance(80) ? '1 : SLICES'(random_word());
      end
      if (cycle % 9000 == 8999) reset_dut(1 + random_below(3));
      step(60);
    end

    if (reads_checked < CYCLES / 10 || writes_done < CYCLES / 20) begin
      $fatal(1, "tb_regs: too few accesses (%0d reads, %0d writes)", reads_checked, writes_done);
    end
    $display("PASS regs HOSTS=%0d SLICES=%0d MEM_PORTS=%0d (%0d reads, %0d writes)", HOSTS, SLICES,
             MEM_PORTS, reads_checked, writes_done);
    done = 1'b1;
  end

endmodule
