// APB4 register block with configuration, maintenance commands, error log and counters.
`include "dmsc_defs.vh"

module dmsc_regs #(
    parameter HOSTS = 16,
    parameter POINTERS = 4,
    parameter SLICES = 8,
    parameter CACHE_WAYS = 16,
    parameter CACHE_SETS = 4096,
    parameter DIR_WAYS = 8,
    parameter DIR_SETS = 4096,
    parameter TRACKERS = 128,
    parameter EVICT_TRACKERS = 16,
    parameter MAINT_TRACKERS = 4,
    parameter MEM_PORTS = 8,
    parameter CLASSES = 16,
    parameter PREFETCH_STREAMS = 8,
    parameter PREFETCH_TRACKERS = 16
) (
    input clk,
    input rst,

    // APB4 SLAVE
    input                         s_apb_psel,
    input                         s_apb_penable,
    input                         s_apb_pwrite,
    input  [`DMSC_APB_ADDR_W-1:0] s_apb_paddr,
    input  [`DMSC_APB_DATA_W-1:0] s_apb_pwdata,
    input  [                 3:0] s_apb_pstrb,
    // Every access is served alike, so the protection bits are not decoded.
    /* verilator lint_off UNUSEDSIGNAL */
    input  [                 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output                        s_apb_pready,
    output [`DMSC_APB_DATA_W-1:0] s_apb_prdata,
    output                        s_apb_pslverr,

    output irq,

    // CONFIGURATION AND STATUS
    output [ HOSTS-1:0] host_enable,
    output [ HOSTS-1:0] host_enable_next,      // loads host_enable and its copies
    output [      31:0] scrub_interval,
    output              scrub_interval_write,
    input  [SLICES-1:0] init_done,

    // MAINTENANCE ENGINE
    output                       maint_start,
    output [                2:0] maint_op,
    output [`DMSC_HOST_ID_W-1:0] maint_host,
    output [     `DMSC_LA_W-1:0] maint_start_la,
    output [     `DMSC_LA_W-1:0] maint_end_la,
    input                        maint_busy,
    input                        maint_done,
    input                        maint_error,
    input  [          HOSTS-1:0] maint_fence,

    // EVENTS FROM THE SLICES
    input [                                      SLICES-1:0] event_hit,
    input [                                      SLICES-1:0] event_miss,
    input [SLICES*(((HOSTS > 1) ? $clog2(HOSTS) : 1)+1)-1:0] event_snoop,
    input [SLICES*(((HOSTS > 1) ? $clog2(HOSTS) : 1)+1)-1:0] event_broadcast,
    input [SLICES*(((HOSTS > 1) ? $clog2(HOSTS) : 1)+1)-1:0] event_back_invalidate,
    input [                                      SLICES-1:0] event_evict,
    input [                                      SLICES-1:0] event_poison_read,

    // SLICE ERRORS, ONE REPORT PER CHANNEL
    input [           SLICES*`DMSC_ERROR_CHANNELS-1:0] error_valid,
    input [         SLICES*`DMSC_ERROR_CHANNELS*4-1:0] error_type,
    input [SLICES*`DMSC_ERROR_CHANNELS*`DMSC_LA_W-1:0] error_la,
    input [         SLICES*`DMSC_ERROR_CHANNELS*8-1:0] error_syndrome,
    input [        SLICES*`DMSC_ERROR_CHANNELS*16-1:0] error_set,
    input [         SLICES*`DMSC_ERROR_CHANNELS*4-1:0] error_way,

    // MEMORY PORT ERRORS
    input [           MEM_PORTS-1:0] mem_error_read,
    input [           MEM_PORTS-1:0] mem_error_write,
    input [MEM_PORTS*`DMSC_LA_W-1:0] mem_error_la,
    input [           MEM_PORTS-1:0] mem_error_prefetch,

    // HOST PROTOCOL ERRORS
    input [                    HOSTS-1:0] host_error_valid,
    input [                  HOSTS*4-1:0] host_error_cause,
    input [HOSTS*`DMSC_HOST_ERRORS_W-1:0] host_error_count,
    input [         HOSTS*`DMSC_LA_W-1:0] host_error_la,

    // CLASSES
    output [     HOSTS*`DMSC_CLASS_W-1:0] host_class,
    output [      CLASSES*CACHE_WAYS-1:0] class_way_mask,
    output [                 CLASSES-1:0] bw_enable,
    output [ CLASSES*`DMSC_BW_RATE_W-1:0] bw_rate,
    output [CLASSES*`DMSC_BW_BURST_W-1:0] bw_burst,
    input  [              CLASSES*48-1:0] class_lines,
    output                                class_counter_clear,

    // PREFETCH SETTINGS
    output [              HOSTS-1:0] prefetch_enable,
    output [  `DMSC_PF_REGION_W-1:0] pf_region,
    output                           pf_region_write,
    output [  `DMSC_PF_DEGREE_W-1:0] pf_degree,
    output [`DMSC_PF_DISTANCE_W-1:0] pf_distance,

    // PREFETCH EVENTS FROM THE PORTS, THE ROUTER AND THE SLICES
    input [                HOSTS-1:0] pf_issued,
    input [HOSTS*`DMSC_PF_DROP_W-1:0] pf_drop_port,
    input [               SLICES-1:0] pf_drop_router,
    input [             SLICES*2-1:0] pf_drop_slice,
    input [             SLICES*2-1:0] pf_drop_order,
    input [               SLICES-1:0] pf_drop_outcome,
    input [             SLICES*2-1:0] pf_filled,
    input [               SLICES-1:0] pf_useful,
    input [               SLICES-1:0] pf_unused
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam EVENT_COUNT_W = HOST_W + 1;
  localparam COUNTERS = 7;
  localparam [`DMSC_HOST_ID_W:0] HOST_LIMIT = HOSTS[`DMSC_HOST_ID_W:0];

  // ADDRESS MAP
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_VERSION = 12'h004;
  localparam [11:0] ADDR_PARAM0 = 12'h008;
  localparam [11:0] ADDR_PARAM1 = 12'h00C;
  localparam [11:0] ADDR_PARAM2 = 12'h010;
  localparam [11:0] ADDR_STATUS = 12'h014;
  localparam [11:0] ADDR_PARAM3 = 12'h018;
  localparam [11:0] ADDR_HOST_ENABLE_LO = 12'h020;
  localparam [11:0] ADDR_HOST_ENABLE_HI = 12'h024;
  localparam [11:0] ADDR_SCRUB_INTERVAL = 12'h028;
  localparam [11:0] ADDR_MAINT_CMD = 12'h030;
  localparam [11:0] ADDR_MAINT_START_LO = 12'h034;
  localparam [11:0] ADDR_MAINT_START_HI = 12'h038;
  localparam [11:0] ADDR_MAINT_END_LO = 12'h03C;
  localparam [11:0] ADDR_MAINT_END_HI = 12'h040;
  localparam [11:0] ADDR_MAINT_STATUS = 12'h044;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h050;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h054;
  localparam [11:0] ADDR_ERR_FIRST_INFO = 12'h060;
  localparam [11:0] ADDR_ERR_FIRST_ADDR_LO = 12'h064;
  localparam [11:0] ADDR_ERR_FIRST_ADDR_HI = 12'h068;
  localparam [11:0] ADDR_ERR_FIRST_SYNDROME = 12'h06C;
  localparam [11:0] ADDR_ERR_LAST_INFO = 12'h070;
  localparam [11:0] ADDR_ERR_LAST_ADDR_LO = 12'h074;
  localparam [11:0] ADDR_ERR_LAST_ADDR_HI = 12'h078;
  localparam [11:0] ADDR_ERR_LAST_SYNDROME = 12'h07C;
  localparam [11:0] ADDR_ERR_COUNT_CORRECTED = 12'h080;
  localparam [11:0] ADDR_ERR_COUNT_UNCORRECTED = 12'h084;
  localparam [11:0] ADDR_ERR_COUNT_OTHER = 12'h088;
  localparam [11:0] ADDR_ERR_CONTROL = 12'h08C;
  localparam [11:0] ADDR_COUNTER_BASE = 12'h100;  // LO at base + 8k, HI at base + 8k + 4
  localparam [11:0] ADDR_COUNTER_CONTROL = 12'h140;
  localparam [11:0] ADDR_HOST_CLASS_BASE = 12'h200;  // eight hosts a word
  localparam [11:0] ADDR_CLASS_WAY_MASK_BASE = 12'h240;  // one word a class
  localparam [11:0] ADDR_CLASS_BW_BASE = 12'h280;  // one word a class
  localparam [11:0] ADDR_CLASS_LINES_BASE = 12'h300;  // LO at base + 8c, HI at base + 8c + 4
  localparam [11:0] ADDR_PF_COUNTER_BASE = 12'h380;  // LO at base + 8k, HI at base + 8k + 4
  localparam [11:0] ADDR_PREFETCH_ENABLE_LO = 12'h3D0;
  localparam [11:0] ADDR_PREFETCH_ENABLE_HI = 12'h3D4;
  localparam [11:0] ADDR_PREFETCH_CONFIG = 12'h3D8;

  // FIXED VALUES
  localparam [31:0] ID_VALUE = 32'h444D_5343;
  localparam [31:0] VERSION_VALUE = 32'h0001_0200;
  localparam [7:0] HOSTS_FIELD = HOSTS[7:0];
  localparam [7:0] POINTERS_FIELD = POINTERS[7:0];
  localparam [7:0] SLICES_FIELD = SLICES[7:0];
  localparam [7:0] MEM_PORTS_FIELD = MEM_PORTS[7:0];
  localparam [7:0] CACHE_WAYS_FIELD = CACHE_WAYS[7:0];
  localparam [7:0] DIR_WAYS_FIELD = DIR_WAYS[7:0];
  localparam integer CACHE_SETS_LOG = $clog2(CACHE_SETS);
  localparam integer DIR_SETS_LOG = $clog2(DIR_SETS);
  localparam [7:0] CACHE_SETS_LOG_FIELD = CACHE_SETS_LOG[7:0];
  localparam [7:0] DIR_SETS_LOG_FIELD = DIR_SETS_LOG[7:0];
  localparam [15:0] TRACKERS_FIELD = TRACKERS[15:0];
  localparam [7:0] EVICT_TRACKERS_FIELD = EVICT_TRACKERS[7:0];
  localparam [7:0] MAINT_TRACKERS_FIELD = MAINT_TRACKERS[7:0];
  localparam [7:0] CLASSES_FIELD = CLASSES[7:0];
  localparam [7:0] PF_STREAMS_FIELD = PREFETCH_STREAMS[7:0];
  localparam [7:0] PF_TRACKERS_FIELD = PREFETCH_TRACKERS[7:0];

  // MAINTENANCE OPCODES
  localparam [2:0] OP_FLUSH = 3'd1;
  localparam [2:0] OP_REMOVE_HOST = 3'd4;
  localparam [2:0] OP_RELEASE_FAILED = 3'd5;

  // INTERRUPT BITS
  localparam IRQ_BITS = 7;
  localparam IRQ_CORRECTED = 0;
  localparam IRQ_UNCORRECTABLE = 1;
  localparam IRQ_FATAL = 2;
  localparam IRQ_MEMORY = 3;
  localparam IRQ_PROTOCOL = 4;
  localparam IRQ_MAINT_DONE = 5;
  localparam IRQ_OVERFLOW = 6;

  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer lane;
    begin
      merge_bytes = old_value;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge_bytes[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
      end
    end
  endfunction

  // Line address bits 41:32 sit in byte lanes 0 and 1.
  function [9:0] merge_high;
    input [9:0] old_value;
    input [9:0] new_value;
    input [1:0] strobe;
    begin
      merge_high[7:0] = strobe[0] ? new_value[7:0] : old_value[7:0];
      merge_high[9:8] = strobe[1] ? new_value[9:8] : old_value[9:8];
    end
  endfunction

  // ===========================================================================================
  // APB HANDSHAKE
  // ===========================================================================================
  // Read data and the decode are registered in the setup phase, so the access phase
  // completes at once. A transfer held in the access phase through a reset is decoded again
  // on each reset cycle.
  wire capture = s_apb_psel & (~s_apb_penable | rst);
  wire write_access = s_apb_psel & s_apb_penable & s_apb_pwrite & ~rst;
  wire [11:0] address = s_apb_paddr;
  wire [31:0] write_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  // Only the command and interrupt fields of the masked word are decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] write_word = s_apb_pwdata & write_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // The access and address are arguments, because a function's reads of other signals do
  // not wake the blocks and assignments that call it.
  function write_hit;
    input access;
    input [11:0] access_address;
    input [11:0] target;
    begin
      write_hit = access & (access_address == target);
    end
  endfunction

  // ===========================================================================================
  // CONFIGURATION
  // ===========================================================================================
  reg [HOSTS-1:0] host_enable_reg;
  reg [     31:0] scrub_interval_reg;
  reg [     63:0] host_enable_view;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [     63:0] host_enable_written;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    host_enable_view = 64'd0;
    host_enable_view[HOSTS-1:0] = host_enable_reg;
    host_enable_written = host_enable_view;
    if (write_hit(write_access, address, ADDR_HOST_ENABLE_LO)) begin
      host_enable_written[31:0] = merge_bytes(host_enable_view[31:0], s_apb_pwdata, s_apb_pstrb);
    end
    if (write_hit(write_access, address, ADDR_HOST_ENABLE_HI)) begin
      host_enable_written[63:32] = merge_bytes(host_enable_view[63:32], s_apb_pwdata, s_apb_pstrb);
    end
  end

  // A write only sets enable bits, and a removal clears its host's bit and holds it.
  assign host_enable_next = (host_enable_reg | host_enable_written[HOSTS-1:0]) & ~maint_fence;

  always @(posedge clk) begin
    if (rst) begin
      host_enable_reg    <= {HOSTS{1'b1}};
      scrub_interval_reg <= 32'd0;
    end else begin
      host_enable_reg <= host_enable_next;
      if (write_hit(write_access, address, ADDR_SCRUB_INTERVAL)) begin
        scrub_interval_reg <= merge_bytes(scrub_interval_reg, s_apb_pwdata, s_apb_pstrb);
      end
    end
  end

  assign host_enable          = host_enable_reg;
  assign scrub_interval       = scrub_interval_reg;
  assign scrub_interval_write = write_hit(write_access, address, ADDR_SCRUB_INTERVAL);

  // ===========================================================================================
  // MAINTENANCE
  // ===========================================================================================
  reg [31:0] maint_start_lo_reg;
  reg [9:0] maint_start_hi_reg;
  reg [31:0] maint_end_lo_reg;
  reg [9:0] maint_end_hi_reg;
  reg maint_start_reg;
  reg [2:0] maint_op_reg;
  reg [`DMSC_HOST_ID_W-1:0] maint_host_reg;
  reg command_pending_reg;  // started, engine not yet busy
  reg maint_done_seen_reg;
  reg maint_error_seen_reg;
  reg command_error_reg;

  // Busy falls and done and write error rise in the cycle of the done pulse. A short command
  // can end while it is still pending.
  wire maint_busy_now = maint_busy | (command_pending_reg & ~maint_done);
  wire maint_done_now = maint_done | maint_done_seen_reg;
  wire maint_error_now = (maint_done & maint_error) | maint_error_seen_reg;
  wire [2:0] command_op = write_word[2:0];
  wire [`DMSC_HOST_ID_W-1:0] command_host = write_word[8+:`DMSC_HOST_ID_W];
  wire command_write = write_hit(write_access, address, ADDR_MAINT_CMD);
  wire        command_legal = (command_op >= OP_FLUSH) & (command_op <= OP_RELEASE_FAILED) &
      ((command_op != OP_REMOVE_HOST) | ({1'b0, command_host} < HOST_LIMIT));
  wire command_accept = command_write & command_legal & ~maint_busy_now;

  always @(posedge clk) begin
    if (rst) begin
      maint_start_lo_reg <= 32'd0;
      maint_start_hi_reg <= 10'd0;
      maint_end_lo_reg   <= 32'd0;
      maint_end_hi_reg   <= 10'd0;
    end else begin
      if (write_hit(write_access, address, ADDR_MAINT_START_LO)) begin
        maint_start_lo_reg <= merge_bytes(maint_start_lo_reg, s_apb_pwdata, s_apb_pstrb);
      end
      if (write_hit(write_access, address, ADDR_MAINT_START_HI)) begin
        maint_start_hi_reg <= merge_high(maint_start_hi_reg, s_apb_pwdata[9:0], s_apb_pstrb[1:0]);
      end
      if (write_hit(write_access, address, ADDR_MAINT_END_LO)) begin
        maint_end_lo_reg <= merge_bytes(maint_end_lo_reg, s_apb_pwdata, s_apb_pstrb);
      end
      if (write_hit(write_access, address, ADDR_MAINT_END_HI)) begin
        maint_end_hi_reg <= merge_high(maint_end_hi_reg, s_apb_pwdata[9:0], s_apb_pstrb[1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      maint_start_reg      <= 1'b0;
      maint_op_reg         <= 3'd0;
      maint_host_reg       <= {`DMSC_HOST_ID_W{1'b0}};
      command_pending_reg  <= 1'b0;
      maint_done_seen_reg  <= 1'b0;
      maint_error_seen_reg <= 1'b0;
      command_error_reg    <= 1'b0;
    end else begin
      maint_start_reg   <= command_accept;
      command_error_reg <= command_write & ~command_accept;
      if (command_accept) begin
        maint_op_reg   <= command_op;
        maint_host_reg <= command_host;
      end
      if (command_accept) begin
        command_pending_reg <= 1'b1;
      end else if (maint_busy || maint_done) begin
        command_pending_reg <= 1'b0;
      end
      if (command_accept) begin
        maint_done_seen_reg  <= 1'b0;
        maint_error_seen_reg <= 1'b0;
      end else if (maint_done) begin
        maint_done_seen_reg  <= 1'b1;
        maint_error_seen_reg <= maint_error_seen_reg | maint_error;
      end
    end
  end

  assign maint_start    = maint_start_reg;
  assign maint_op       = maint_op_reg;
  assign maint_host     = maint_host_reg;
  assign maint_start_la = {maint_start_hi_reg, maint_start_lo_reg};
  assign maint_end_la   = {maint_end_hi_reg, maint_end_lo_reg};

  // ===========================================================================================
  // ERROR LOG
  // ===========================================================================================
  wire [31:0] first_info;
  wire [`DMSC_LA_W-1:0] first_la;
  wire [7:0] first_syndrome;
  wire [31:0] last_info;
  wire [`DMSC_LA_W-1:0] last_la;
  wire [7:0] last_syndrome;
  wire [31:0] count_corrected;
  wire [31:0] count_uncorrected;
  wire [31:0] count_other;
  /* verilator lint_off UNUSEDSIGNAL */
  wire log_overflow;  // shown through its interrupt status bit
  /* verilator lint_on UNUSEDSIGNAL */
  wire cause_corrected;
  wire cause_uncorrectable;
  wire cause_fatal;
  wire cause_memory;
  wire cause_protocol;
  wire cause_overflow;
  wire log_clear = write_hit(
      write_access, address, ADDR_ERR_CONTROL
  ) & s_apb_pstrb[0] & s_apb_pwdata[0];

  dmsc_error_log #(
      .SLICES   (SLICES),
      .MEM_PORTS(MEM_PORTS),
      .HOSTS    (HOSTS)
  ) u_error_log (
      .clk                 (clk),
      .rst                 (rst),
      .clear               (log_clear),
      .slice_error_valid   (error_valid),
      .slice_error_type    (error_type),
      .slice_error_la      (error_la),
      .slice_error_syndrome(error_syndrome),
      .slice_error_set     (error_set),
      .slice_error_way     (error_way),
      .mem_error_read      (mem_error_read),
      .mem_error_write     (mem_error_write),
      .mem_error_la        (mem_error_la),
      .mem_error_prefetch  (mem_error_prefetch),
      .host_error_valid    (host_error_valid),
      .host_error_cause    (host_error_cause),
      .host_error_count    (host_error_count),
      .host_error_la       (host_error_la),
      .reg_error           (command_error_reg),
      .first_info          (first_info),
      .first_la            (first_la),
      .first_syndrome      (first_syndrome),
      .last_info           (last_info),
      .last_la             (last_la),
      .last_syndrome       (last_syndrome),
      .count_corrected     (count_corrected),
      .count_uncorrected   (count_uncorrected),
      .count_other         (count_other),
      .overflow            (log_overflow),
      .cause_corrected     (cause_corrected),
      .cause_uncorrectable (cause_uncorrectable),
      .cause_fatal         (cause_fatal),
      .cause_memory        (cause_memory),
      .cause_protocol      (cause_protocol),
      .cause_overflow      (cause_overflow)
  );

  // ===========================================================================================
  // INTERRUPTS
  // ===========================================================================================
  reg [IRQ_BITS-1:0] irq_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg [IRQ_BITS-1:0] irq_status_next;
  reg [IRQ_BITS-1:0] irq_enable_next;
  reg [IRQ_BITS-1:0] irq_set;
  reg                irq_reg;

  always @* begin
    irq_set = {IRQ_BITS{1'b0}};
    irq_set[IRQ_CORRECTED] = cause_corrected;
    irq_set[IRQ_UNCORRECTABLE] = cause_uncorrectable;
    irq_set[IRQ_FATAL] = cause_fatal;
    irq_set[IRQ_MEMORY] = cause_memory;
    irq_set[IRQ_PROTOCOL] = cause_protocol;
    irq_set[IRQ_MAINT_DONE] = maint_done;
    irq_set[IRQ_OVERFLOW] = cause_overflow;

    // A cause in the cycle of a write-one-to-clear keeps its bit set.
    irq_status_next = irq_status_reg;
    if (write_hit(write_access, address, ADDR_IRQ_STATUS)) begin
      irq_status_next = irq_status_reg & ~write_word[IRQ_BITS-1:0];
    end
    irq_status_next = irq_status_next | irq_set;

    irq_enable_next = irq_enable_reg;
    if (write_hit(write_access, address, ADDR_IRQ_ENABLE) && s_apb_pstrb[0]) begin
      irq_enable_next = s_apb_pwdata[IRQ_BITS-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {IRQ_BITS{1'b0}};
      irq_enable_reg <= {IRQ_BITS{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_reg;

  // ===========================================================================================
  // COUNTERS
  // ===========================================================================================
  // Counter k sits at ADDR_COUNTER_BASE + 8k in the order of this list.
  wire [COUNTERS*48-1:0] counters;
  wire counter_clear = write_hit(
      write_access, address, ADDR_COUNTER_CONTROL
  ) & s_apb_pstrb[0] & s_apb_pwdata[0];

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(1)
  ) u_hits (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(event_hit),
      .count (counters[0*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(1)
  ) u_misses (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(event_miss),
      .count (counters[1*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(EVENT_COUNT_W)
  ) u_broadcast_snoops (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(event_broadcast),
      .count (counters[2*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(EVENT_COUNT_W)
  ) u_back_invalidations (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(event_back_invalidate),
      .count (counters[3*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(EVENT_COUNT_W)
  ) u_snoops (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(event_snoop),
      .count (counters[4*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(1)
  ) u_evictions (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(event_evict),
      .count (counters[5*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(1)
  ) u_poisoned_reads (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(event_poison_read),
      .count (counters[6*48+:48])
  );

  // HIGH WORD SHADOWS
  // Reading a low word keeps the high word of the same sample for the next high read.
  wire        counter_window = (address[11:6] == ADDR_COUNTER_BASE[11:6]) &
      (address[5:3] != 3'd7) & (address[1:0] == 2'd0);
  wire [2:0] counter_index = address[5:3];
  wire counter_high = address[2];

  // The index has eight values for seven counters, so the last slot of the counters and of
  // their shadows reads zero.
  localparam COUNTER_SLOTS = 8;
  wire [COUNTER_SLOTS*48-1:0] counter_slots = {
    {((COUNTER_SLOTS - COUNTERS) * 48) {1'b0}}, counters
  };

  reg [15:0] shadow_reg[0:COUNTERS-1];
  integer counter;

  always @(posedge clk) begin
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      if (rst) begin
        shadow_reg[counter] <= 16'd0;
      end else if (capture && !s_apb_pwrite && counter_window && !counter_high &&
                   counter_index == counter[2:0]) begin
        shadow_reg[counter] <= counters[counter*48+32+:16];
      end
    end
  end

  wire [COUNTER_SLOTS*16-1:0] shadow_slots;
  genvar slot;
  generate
    for (slot = 0; slot < COUNTER_SLOTS; slot = slot + 1) begin : g_shadow_slot
      if (slot < COUNTERS) begin : g_counter
        assign shadow_slots[slot*16+:16] = shadow_reg[slot];
      end else begin : g_spare
        assign shadow_slots[slot*16+:16] = 16'd0;
      end
    end
  endgenerate

  // ===========================================================================================
  // PREFETCH
  // ===========================================================================================
  localparam REGION_W = `DMSC_PF_REGION_W;
  localparam DEGREE_W = `DMSC_PF_DEGREE_W;
  localparam DISTANCE_W = `DMSC_PF_DISTANCE_W;
  localparam PF_COUNTERS = 9;
  localparam PF_COUNTER_SLOTS = 16;
  localparam [REGION_W-1:0] REGION_MAX = `DMSC_PF_REGION_MAX;
  localparam [DEGREE_W-1:0] DEGREE_MAX = `DMSC_PF_DEGREE_MAX;
  localparam [DISTANCE_W-1:0] DISTANCE_MAX = `DMSC_PF_DISTANCE_MAX;
  localparam [31:0] PF_CONFIG_RESET = 32'h0010_0400;  // 4 KiB region, degree 4, distance 16

  // ENABLES
  // A build without a detector keeps every bit at zero.
  reg  [HOSTS-1:0] prefetch_enable_reg;
  reg  [     63:0] prefetch_enable_view;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [     63:0] prefetch_enable_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             prefetch_built = (PREFETCH_STREAMS > 0);

  always @* begin
    prefetch_enable_view = 64'd0;
    prefetch_enable_view[HOSTS-1:0] = prefetch_enable_reg;
    prefetch_enable_next = prefetch_enable_view;
    if (write_hit(write_access, address, ADDR_PREFETCH_ENABLE_LO)) begin
      prefetch_enable_next[31:0] =
          merge_bytes(prefetch_enable_view[31:0], s_apb_pwdata, s_apb_pstrb);
    end
    if (write_hit(write_access, address, ADDR_PREFETCH_ENABLE_HI)) begin
      prefetch_enable_next[63:32] =
          merge_bytes(prefetch_enable_view[63:32], s_apb_pwdata, s_apb_pstrb);
    end
  end

  always @(posedge clk) begin
    if (rst || !prefetch_built) begin
      prefetch_enable_reg <= {HOSTS{1'b0}};
    end else begin
      prefetch_enable_reg <= prefetch_enable_next[HOSTS-1:0];
    end
  end

  // CONFIGURATION
  // Each field is merged from its strobed byte and then clamped to its range.
  reg [REGION_W-1:0] pf_region_reg;
  reg [DEGREE_W-1:0] pf_degree_reg;
  reg [DISTANCE_W-1:0] pf_distance_reg;
  reg pf_region_write_reg;

  wire [31:0] pf_config_word = {10'd0, pf_distance_reg, 5'd0, pf_degree_reg, 4'd0, pf_region_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] pf_config_merged = merge_bytes(pf_config_word, s_apb_pwdata, s_apb_pstrb);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [REGION_W-1:0] region_written = pf_config_merged[0+:REGION_W];
  wire [DEGREE_W-1:0] degree_written = pf_config_merged[8+:DEGREE_W];
  wire [DISTANCE_W-1:0] distance_written = pf_config_merged[16+:DISTANCE_W];
  wire pf_config_write = write_hit(write_access, address, ADDR_PREFETCH_CONFIG);

  always @(posedge clk) begin
    if (rst) begin
      pf_region_reg       <= PF_CONFIG_RESET[0+:REGION_W];
      pf_degree_reg       <= PF_CONFIG_RESET[8+:DEGREE_W];
      pf_distance_reg     <= PF_CONFIG_RESET[16+:DISTANCE_W];
      pf_region_write_reg <= 1'b0;
    end else begin
      // Every write with byte lane 0 strobed clears the stream tables, even with the same code.
      pf_region_write_reg <= pf_config_write & s_apb_pstrb[0];
      if (pf_config_write) begin
        pf_region_reg <= (region_written > REGION_MAX) ? REGION_MAX : region_written;
        pf_degree_reg <= (degree_written == {DEGREE_W{1'b0}}) ? {{(DEGREE_W - 1) {1'b0}}, 1'b1} :
            (degree_written > DEGREE_MAX) ? DEGREE_MAX : degree_written;
        pf_distance_reg <= (distance_written == {DISTANCE_W{1'b0}}) ?
            {{(DISTANCE_W - 1) {1'b0}}, 1'b1} :
            (distance_written > DISTANCE_MAX) ? DISTANCE_MAX : distance_written;
      end
    end
  end

  assign prefetch_enable = prefetch_enable_reg;
  assign pf_region       = pf_region_reg;
  assign pf_region_write = pf_region_write_reg;
  assign pf_degree       = pf_degree_reg;
  assign pf_distance     = pf_distance_reg;

  // COUNTERS
  // Counter k sits at ADDR_PF_COUNTER_BASE + 8k, from PF_ISSUED to PF_UNUSED.
  wire [PF_COUNTERS*48-1:0] pf_counters;

  dmsc_event_counter #(
      .SLICES (HOSTS),
      .EVENT_W(1)
  ) u_pf_issued (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(pf_issued),
      .count (pf_counters[0*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (HOSTS),
      .EVENT_W(`DMSC_PF_DROP_W)
  ) u_pf_drop_port (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(pf_drop_port),
      .count (pf_counters[1*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(1)
  ) u_pf_drop_router (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(pf_drop_router),
      .count (pf_counters[2*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(2)
  ) u_pf_drop_slice (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(pf_drop_slice),
      .count (pf_counters[3*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(2)
  ) u_pf_drop_order (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(pf_drop_order),
      .count (pf_counters[4*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(1)
  ) u_pf_drop_outcome (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(pf_drop_outcome),
      .count (pf_counters[5*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(2)
  ) u_pf_filled (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(pf_filled),
      .count (pf_counters[6*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(1)
  ) u_pf_useful (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(pf_useful),
      .count (pf_counters[7*48+:48])
  );

  dmsc_event_counter #(
      .SLICES (SLICES),
      .EVENT_W(1)
  ) u_pf_unused (
      .clk   (clk),
      .rst   (rst),
      .clear (counter_clear),
      .events(pf_unused),
      .count (pf_counters[8*48+:48])
  );

  // PREFETCH COUNTER SHADOWS
  wire pf_counter_window = (address[11:7] == ADDR_PF_COUNTER_BASE[11:7]) &
      (address[6:3] < PF_COUNTERS[3:0]) & (address[1:0] == 2'd0);
  wire [3:0] pf_counter_index = address[6:3];

  // The slots past the last counter are never read, since the window stops at PF_UNUSED.
  wire [PF_COUNTER_SLOTS*48-1:0] pf_counter_slots = {
    {((PF_COUNTER_SLOTS - PF_COUNTERS) * 48) {1'b0}}, pf_counters
  };

  reg [15:0] pf_shadow_reg[0:PF_COUNTERS-1];
  integer pf_counter;

  always @(posedge clk) begin
    for (pf_counter = 0; pf_counter < PF_COUNTERS; pf_counter = pf_counter + 1) begin
      if (rst) begin
        pf_shadow_reg[pf_counter] <= 16'd0;
      end else if (capture && !s_apb_pwrite && pf_counter_window && !counter_high &&
                   pf_counter_index == pf_counter[3:0]) begin
        pf_shadow_reg[pf_counter] <= pf_counters[pf_counter*48+32+:16];
      end
    end
  end

  wire [PF_COUNTER_SLOTS*16-1:0] pf_shadow_slots;

  generate
    for (slot = 0; slot < PF_COUNTER_SLOTS; slot = slot + 1) begin : g_pf_shadow_slot
      if (slot < PF_COUNTERS) begin : g_counter
        assign pf_shadow_slots[slot*16+:16] = pf_shadow_reg[slot];
      end else begin : g_spare
        assign pf_shadow_slots[slot*16+:16] = 16'd0;
      end
    end
  endgenerate

  // ===========================================================================================
  // CLASSES
  // ===========================================================================================
  localparam CLASS_W = `DMSC_CLASS_W;
  localparam CLASS_SLOTS = `DMSC_CLASS_MAX;
  localparam RATE_W = `DMSC_BW_RATE_W;
  localparam BURST_W = `DMSC_BW_BURST_W;
  localparam HOST_SLOTS = 64;
  localparam [CLASS_W:0] CLASS_LIMIT = CLASSES[CLASS_W:0];
  localparam [RATE_W-1:0] RATE_MAX = 11'd1024;
  localparam [31:0] CLASS_BW_RESET = 32'h0040_0400;  // disabled, burst 64, rate 1024

  function [RATE_W-1:0] stored_rate;
    input [RATE_W-1:0] rate;
    begin
      if (rate == {RATE_W{1'b0}}) begin
        stored_rate = {{(RATE_W - 1) {1'b0}}, 1'b1};
      end else if (rate > RATE_MAX) begin
        stored_rate = RATE_MAX;
      end else begin
        stored_rate = rate;
      end
    end
  endfunction

  assign class_counter_clear = counter_clear;

  // Views padded to the largest map, so that hosts and classes the build does not have read 0
  reg [HOST_SLOTS*CLASS_W-1:0] host_class_view;
  reg [CLASS_SLOTS*32-1:0] way_mask_view;
  reg [CLASS_SLOTS*32-1:0] bw_view;
  reg [CLASS_SLOTS*48-1:0] lines_view;
  reg [CLASS_SLOTS*16-1:0] lines_shadow_view;
  integer class_slot;

  reg [HOSTS*CLASS_W-1:0] host_class_reg;
  reg [CLASSES*CACHE_WAYS-1:0] way_mask_reg;
  reg [CLASSES-1:0] bw_enable_reg;
  reg [CLASSES*RATE_W-1:0] bw_rate_reg;
  reg [CLASSES*BURST_W-1:0] bw_burst_reg;
  reg [CLASSES*16-1:0] lines_shadow_reg;

  wire lines_window = (address[11:7] == ADDR_CLASS_LINES_BASE[11:7]) & (address[1:0] == 2'd0);
  wire [3:0] lines_index = address[6:3];
  wire lines_high = address[2];

  genvar h;
  genvar c;

  generate
    // HOST CLASS FIELDS
    // A write of a class that the build does not have leaves the field unchanged.
    for (h = 0; h < HOSTS; h = h + 1) begin : g_host_class
      localparam integer RESET_INDEX = h % CLASSES;
      localparam [CLASS_W-1:0] RESET_CLASS = RESET_INDEX[CLASS_W-1:0];
      localparam [11:0] WORD_ADDRESS = ADDR_HOST_CLASS_BASE + 4 * (h / 8);
      localparam FIELD = CLASS_W * (h % 8);

      wire [CLASS_W-1:0] written = s_apb_pwdata[FIELD+:CLASS_W];
      wire write = write_hit(
          write_access, address, WORD_ADDRESS
      ) & s_apb_pstrb[FIELD/8] & ({1'b0, written} < CLASS_LIMIT);

      always @(posedge clk) begin
        if (rst) begin
          host_class_reg[h*CLASS_W+:CLASS_W] <= RESET_CLASS;
        end else if (write) begin
          host_class_reg[h*CLASS_W+:CLASS_W] <= written;
        end
      end
    end

    // WAY MASKS AND BANDWIDTH LIMITS
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      localparam [11:0] MASK_ADDRESS = ADDR_CLASS_WAY_MASK_BASE + 4 * c;
      localparam [11:0] BW_ADDRESS = ADDR_CLASS_BW_BASE + 4 * c;

      wire [31:0] mask_word = {{(32 - CACHE_WAYS) {1'b0}}, way_mask_reg[c*CACHE_WAYS+:CACHE_WAYS]};
      wire [31:0] bw_word = {
        bw_enable_reg[c],
        3'd0,
        bw_burst_reg[c*BURST_W+:BURST_W],
        5'd0,
        bw_rate_reg[c*RATE_W+:RATE_W]
      };
      // Only the way bits of the merged mask word are kept.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] mask_merged = merge_bytes(mask_word, s_apb_pwdata, s_apb_pstrb);
      wire [31:0] bw_merged = merge_bytes(bw_word, s_apb_pwdata, s_apb_pstrb);
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (rst) begin
          way_mask_reg[c*CACHE_WAYS+:CACHE_WAYS] <= {CACHE_WAYS{1'b1}};
          bw_enable_reg[c]                       <= CLASS_BW_RESET[31];
          bw_burst_reg[c*BURST_W+:BURST_W]       <= CLASS_BW_RESET[16+:BURST_W];
          bw_rate_reg[c*RATE_W+:RATE_W]          <= CLASS_BW_RESET[0+:RATE_W];
        end else begin
          if (write_hit(write_access, address, MASK_ADDRESS)) begin
            way_mask_reg[c*CACHE_WAYS+:CACHE_WAYS] <= mask_merged[CACHE_WAYS-1:0];
          end
          if (write_hit(write_access, address, BW_ADDRESS)) begin
            bw_enable_reg[c]                 <= bw_merged[31];
            bw_burst_reg[c*BURST_W+:BURST_W] <= bw_merged[16+:BURST_W];
            bw_rate_reg[c*RATE_W+:RATE_W]    <= stored_rate(bw_merged[0+:RATE_W]);
          end
        end
      end

      // Reading a low word keeps the high word of the same sample for the next high read.
      always @(posedge clk) begin
        if (rst) begin
          lines_shadow_reg[c*16+:16] <= 16'd0;
        end else if (capture && !s_apb_pwrite && lines_window && !lines_high &&
                     lines_index == c[3:0]) begin
          lines_shadow_reg[c*16+:16] <= class_lines[c*48+32+:16];
        end
      end
    end
  endgenerate

  // CLASS READ DECODE
  reg [31:0] class_read_value;
  reg        class_window;

  always @* begin
    host_class_view = {(HOST_SLOTS * CLASS_W) {1'b0}};
    host_class_view[HOSTS*CLASS_W-1:0] = host_class_reg;
    way_mask_view = {(CLASS_SLOTS * 32) {1'b0}};
    bw_view = {(CLASS_SLOTS * 32) {1'b0}};
    lines_view = {(CLASS_SLOTS * 48) {1'b0}};
    lines_shadow_view = {(CLASS_SLOTS * 16) {1'b0}};
    for (class_slot = 0; class_slot < CLASSES; class_slot = class_slot + 1) begin
      way_mask_view[class_slot*32+:CACHE_WAYS] = way_mask_reg[class_slot*CACHE_WAYS+:CACHE_WAYS];
      bw_view[class_slot*32+:32] = {
        bw_enable_reg[class_slot],
        3'd0,
        bw_burst_reg[class_slot*BURST_W+:BURST_W],
        5'd0,
        bw_rate_reg[class_slot*RATE_W+:RATE_W]
      };
    end
    lines_view[CLASSES*48-1:0] = class_lines;
    lines_shadow_view[CLASSES*16-1:0] = lines_shadow_reg;

    class_read_value = 32'd0;
    class_window = 1'b0;
    if (address[1:0] == 2'd0) begin
      if (address[11:5] == ADDR_HOST_CLASS_BASE[11:5]) begin
        class_window = 1'b1;
        class_read_value = host_class_view[address[4:2]*32+:32];
      end else if (address[11:6] == ADDR_CLASS_WAY_MASK_BASE[11:6]) begin
        class_window = 1'b1;
        class_read_value = way_mask_view[address[5:2]*32+:32];
      end else if (address[11:6] == ADDR_CLASS_BW_BASE[11:6]) begin
        class_window = 1'b1;
        class_read_value = bw_view[address[5:2]*32+:32];
      end else if (lines_window) begin
        class_window = 1'b1;
        class_read_value = lines_high ? {16'd0, lines_shadow_view[lines_index*16+:16]} :
            lines_view[lines_index*48+:32];
      end
    end
  end

  assign host_class     = host_class_reg;
  assign class_way_mask = way_mask_reg;
  assign bw_enable      = bw_enable_reg;
  assign bw_rate        = bw_rate_reg;
  assign bw_burst       = bw_burst_reg;

  // ===========================================================================================
  // READ DECODE
  // ===========================================================================================
  reg [31:0] read_value;
  reg        mapped;

  always @* begin
    read_value = 32'd0;
    mapped = 1'b1;
    if (counter_window) begin
      read_value = counter_high ? {16'd0, shadow_slots[counter_index*16+:16]} :
          counter_slots[counter_index*48+:32];
    end else if (pf_counter_window) begin
      read_value = counter_high ? {16'd0, pf_shadow_slots[pf_counter_index*16+:16]} :
          pf_counter_slots[pf_counter_index*48+:32];
    end else begin
      case (address)
        ADDR_ID: read_value = ID_VALUE;
        ADDR_VERSION: read_value = VERSION_VALUE;
        ADDR_PARAM0: read_value = {MEM_PORTS_FIELD, SLICES_FIELD, POINTERS_FIELD, HOSTS_FIELD};
        ADDR_PARAM1:
        read_value = {DIR_SETS_LOG_FIELD, CACHE_SETS_LOG_FIELD, DIR_WAYS_FIELD, CACHE_WAYS_FIELD};
        ADDR_PARAM2: read_value = {MAINT_TRACKERS_FIELD, EVICT_TRACKERS_FIELD, TRACKERS_FIELD};
        ADDR_STATUS: read_value = {30'd0, maint_busy_now, &init_done};
        ADDR_PARAM3: read_value = {8'd0, PF_TRACKERS_FIELD, PF_STREAMS_FIELD, CLASSES_FIELD};
        ADDR_HOST_ENABLE_LO: read_value = host_enable_view[31:0];
        ADDR_HOST_ENABLE_HI: read_value = host_enable_view[63:32];
        ADDR_SCRUB_INTERVAL: read_value = scrub_interval_reg;
        ADDR_MAINT_CMD: read_value = 32'd0;
        ADDR_MAINT_START_LO: read_value = maint_start_lo_reg;
        ADDR_MAINT_START_HI: read_value = {22'd0, maint_start_hi_reg};
        ADDR_MAINT_END_LO: read_value = maint_end_lo_reg;
        ADDR_MAINT_END_HI: read_value = {22'd0, maint_end_hi_reg};
        ADDR_MAINT_STATUS: read_value = {29'd0, maint_error_now, maint_done_now, maint_busy_now};
        ADDR_IRQ_STATUS: read_value = {{(32 - IRQ_BITS) {1'b0}}, irq_status_reg};
        ADDR_IRQ_ENABLE: read_value = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_reg};
        ADDR_ERR_FIRST_INFO: read_value = first_info;
        ADDR_ERR_FIRST_ADDR_LO: read_value = first_la[31:0];
        ADDR_ERR_FIRST_ADDR_HI: read_value = {22'd0, first_la[41:32]};
        ADDR_ERR_FIRST_SYNDROME: read_value = {24'd0, first_syndrome};
        ADDR_ERR_LAST_INFO: read_value = last_info;
        ADDR_ERR_LAST_ADDR_LO: read_value = last_la[31:0];
        ADDR_ERR_LAST_ADDR_HI: read_value = {22'd0, last_la[41:32]};
        ADDR_ERR_LAST_SYNDROME: read_value = {24'd0, last_syndrome};
        ADDR_ERR_COUNT_CORRECTED: read_value = count_corrected;
        ADDR_ERR_COUNT_UNCORRECTED: read_value = count_uncorrected;
        ADDR_ERR_COUNT_OTHER: read_value = count_other;
        ADDR_ERR_CONTROL: read_value = 32'd0;
        ADDR_COUNTER_CONTROL: read_value = 32'd0;
        ADDR_PREFETCH_ENABLE_LO: read_value = prefetch_enable_view[31:0];
        ADDR_PREFETCH_ENABLE_HI: read_value = prefetch_enable_view[63:32];
        ADDR_PREFETCH_CONFIG: read_value = pf_config_word;
        default: begin
          read_value = class_read_value;
          mapped = class_window;
        end
      endcase
    end
  end

  reg [31:0] prdata_reg;
  reg        pslverr_reg;

  always @(posedge clk) begin
    if (capture) begin
      prdata_reg  <= s_apb_pwrite ? 32'd0 : read_value;
      pslverr_reg <= ~mapped;
    end else if (rst) begin
      prdata_reg  <= 32'd0;
      pslverr_reg <= 1'b0;
    end
  end

  assign s_apb_pready  = ~rst;
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;

endmodule
