// Error log with the first and last error, per-class counts and the overflow flag.
`include "dmsc_defs.vh"

module dmsc_error_log #(
    parameter SLICES = 8,
    parameter MEM_PORTS = 8,
    parameter HOSTS = 16
) (
    input clk,
    input rst,
    input clear,

    // SLICE ERRORS, ONE REPORT PER CHANNEL
    input [           SLICES*`DMSC_ERROR_CHANNELS-1:0] slice_error_valid,
    input [         SLICES*`DMSC_ERROR_CHANNELS*4-1:0] slice_error_type,
    input [SLICES*`DMSC_ERROR_CHANNELS*`DMSC_LA_W-1:0] slice_error_la,
    input [         SLICES*`DMSC_ERROR_CHANNELS*8-1:0] slice_error_syndrome,
    input [        SLICES*`DMSC_ERROR_CHANNELS*16-1:0] slice_error_set,
    input [         SLICES*`DMSC_ERROR_CHANNELS*4-1:0] slice_error_way,

    // MEMORY PORT ERRORS
    input [           MEM_PORTS-1:0] mem_error_read,
    input [           MEM_PORTS-1:0] mem_error_write,
    input [MEM_PORTS*`DMSC_LA_W-1:0] mem_error_la,
    input [           MEM_PORTS-1:0] mem_error_prefetch, // the failed read was a prefetch

    // HOST PROTOCOL ERRORS, EACH REPORT WITH ITS NUMBER OF ERRORS
    input [                    HOSTS-1:0] host_error_valid,
    input [                  HOSTS*4-1:0] host_error_cause,
    input [HOSTS*`DMSC_HOST_ERRORS_W-1:0] host_error_count,
    input [         HOSTS*`DMSC_LA_W-1:0] host_error_la,

    // REGISTER INTERFACE ERROR
    input reg_error,

    // LOG
    output [          31:0] first_info,
    output [`DMSC_LA_W-1:0] first_la,
    output [           7:0] first_syndrome,
    output [          31:0] last_info,
    output [`DMSC_LA_W-1:0] last_la,
    output [           7:0] last_syndrome,
    output [          31:0] count_corrected,
    output [          31:0] count_uncorrected,
    output [          31:0] count_other,
    output                  overflow,

    // INTERRUPT CAUSES, ONE-CYCLE PULSES
    output cause_corrected,
    output cause_uncorrectable,
    output cause_fatal,
    output cause_memory,
    output cause_protocol,
    output cause_overflow
);

  // ERROR TYPES
  localparam [3:0] TYPE_DATA_CORRECTED = 4'd3;
  localparam [3:0] TYPE_TAG_ADDRESS = 4'd4;
  localparam [3:0] TYPE_DATA_DIRTY = 4'd7;
  localparam [3:0] TYPE_MEMORY_READ = 4'd8;
  localparam [3:0] TYPE_MEMORY_WRITE = 4'd9;
  localparam [3:0] TYPE_PROTOCOL = 4'd10;

  // RECORD FIELDS
  localparam RECORD_W = 1 + 4 + 4 + 4 + 16 + `DMSC_LA_W + 8;
  localparam CHANNELS = `DMSC_ERROR_CHANNELS;
  localparam SLICE_SOURCES = SLICES * CHANNELS;
  localparam MEM_SOURCES = 2 * MEM_PORTS;
  localparam SLICE_INDEX_W = $clog2(SLICE_SOURCES);
  localparam MEM_INDEX_W = (MEM_SOURCES > 1) ? $clog2(MEM_SOURCES) : 1;
  localparam HOST_INDEX_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam HOST_COUNT_W = `DMSC_HOST_ERRORS_W;
  localparam [15:0] REGISTER_SOURCE = 16'hFFFF;  // set field of a register interface error

  function [RECORD_W-1:0] record;
    input record_prefetch;
    input [3:0] record_type;
    input [3:0] record_source;
    input [3:0] record_way;
    input [15:0] record_set;
    input [`DMSC_LA_W-1:0] record_la;
    input [7:0] record_syndrome;
    begin
      record = {
        record_prefetch,
        record_type,
        record_source,
        record_way,
        record_set,
        record_la,
        record_syndrome
      };
    end
  endfunction

  function [SLICE_SOURCES-1:0] reverse_slices;
    input [SLICE_SOURCES-1:0] value;
    integer bit_index;
    begin
      reverse_slices = {SLICE_SOURCES{1'b0}};
      for (bit_index = 0; bit_index < SLICE_SOURCES; bit_index = bit_index + 1) begin
        reverse_slices[bit_index] = value[SLICE_SOURCES-1-bit_index];
      end
    end
  endfunction

  function [MEM_SOURCES-1:0] reverse_mem;
    input [MEM_SOURCES-1:0] value;
    integer bit_index;
    begin
      reverse_mem = {MEM_SOURCES{1'b0}};
      for (bit_index = 0; bit_index < MEM_SOURCES; bit_index = bit_index + 1) begin
        reverse_mem[bit_index] = value[MEM_SOURCES-1-bit_index];
      end
    end
  endfunction

  function [HOSTS-1:0] reverse_hosts;
    input [HOSTS-1:0] value;
    integer bit_index;
    begin
      reverse_hosts = {HOSTS{1'b0}};
      for (bit_index = 0; bit_index < HOSTS; bit_index = bit_index + 1) begin
        reverse_hosts[bit_index] = value[HOSTS-1-bit_index];
      end
    end
  endfunction

  // ===========================================================================================
  // STAGE 1, FIRST AND LAST OF EACH SOURCE GROUP
  // ===========================================================================================
  // Sources are ordered slice channels (slice by slice, data then tag then protocol), memory
  // ports (read then write per port), hosts, then the register interface. The lowest active
  // source of a cycle is its first error.

  // SLICES
  wire [SLICE_INDEX_W-1:0] slice_low;
  wire [SLICE_INDEX_W-1:0] slice_high_reversed;
  wire [SLICE_INDEX_W-1:0] slice_high = SLICE_SOURCES[SLICE_INDEX_W-1:0] - 1'b1 -
      slice_high_reversed;
  wire slice_any;
  /* verilator lint_off UNUSEDSIGNAL */
  wire slice_any_reversed;
  wire mem_any_reversed;
  wire host_any_reversed;
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_priority_encode #(
      .N(SLICE_SOURCES)
  ) u_slice_low (
      .request(slice_error_valid),
      .index  (slice_low),
      .found  (slice_any)
  );

  dmsc_priority_encode #(
      .N(SLICE_SOURCES)
  ) u_slice_high (
      .request(reverse_slices(slice_error_valid)),
      .index  (slice_high_reversed),
      .found  (slice_any_reversed)
  );

  // The source field of a slice channel's record is its slice number, fixed at elaboration.
  wire [SLICE_SOURCES*RECORD_W-1:0] slice_records;

  genvar source;
  generate
    for (source = 0; source < SLICE_SOURCES; source = source + 1) begin : g_slice_record
      localparam integer SLICE = source / CHANNELS;
      assign slice_records[source*RECORD_W+:RECORD_W] = record(
          1'b0,
          slice_error_type[source*4+:4],
          SLICE[3:0],
          slice_error_way[source*4+:4],
          slice_error_set[source*16+:16],
          slice_error_la[source*`DMSC_LA_W+:`DMSC_LA_W],
          slice_error_syndrome[source*8+:8]
      );
    end
  endgenerate

  // A priority encoder's index can pass the last channel, so the records are padded to every
  // index with zero records.
  localparam SLICE_SLOTS = 1 << SLICE_INDEX_W;
  wire [SLICE_SLOTS*RECORD_W-1:0] slice_slots;

  genvar slot;
  generate
    for (slot = 0; slot < SLICE_SLOTS; slot = slot + 1) begin : g_slice_slot
      if (slot < SLICE_SOURCES) begin : g_channel
        assign slice_slots[slot*RECORD_W+:RECORD_W] = slice_records[slot*RECORD_W+:RECORD_W];
      end else begin : g_spare
        assign slice_slots[slot*RECORD_W+:RECORD_W] = {RECORD_W{1'b0}};
      end
    end
  endgenerate

  // MEMORY PORTS
  reg [MEM_SOURCES-1:0] mem_sources;
  integer port;

  always @* begin
    for (port = 0; port < MEM_PORTS; port = port + 1) begin
      mem_sources[2*port]   = mem_error_read[port];
      mem_sources[2*port+1] = mem_error_write[port];
    end
  end

  wire [MEM_INDEX_W-1:0] mem_low;
  wire [MEM_INDEX_W-1:0] mem_high_reversed;
  wire [MEM_INDEX_W-1:0] mem_high = MEM_SOURCES[MEM_INDEX_W-1:0] - 1'b1 - mem_high_reversed;
  wire                   mem_any;

  dmsc_priority_encode #(
      .N(MEM_SOURCES)
  ) u_mem_low (
      .request(mem_sources),
      .index  (mem_low),
      .found  (mem_any)
  );

  dmsc_priority_encode #(
      .N(MEM_SOURCES)
  ) u_mem_high (
      .request(reverse_mem(mem_sources)),
      .index  (mem_high_reversed),
      .found  (mem_any_reversed)
  );

  function [RECORD_W-1:0] mem_record;
    input [MEM_INDEX_W-1:0] source_index;
    input [MEM_PORTS*`DMSC_LA_W-1:0] addresses;
    input [MEM_PORTS-1:0] prefetches;
    reg [ 4:0] wide_index;
    reg [15:0] wide_prefetches;
    begin
      wide_index = 5'd0;
      wide_index[MEM_INDEX_W-1:0] = source_index;
      wide_prefetches = 16'd0;
      wide_prefetches[MEM_PORTS-1:0] = prefetches;
      mem_record = record(
          ~wide_index[0] & wide_prefetches[wide_index[4:1]],
          wide_index[0] ? TYPE_MEMORY_WRITE : TYPE_MEMORY_READ,
          wide_index[4:1],
          4'd0,
          16'd0,
          addresses[wide_index[4:1]*`DMSC_LA_W+:`DMSC_LA_W],
          8'd0
      );
    end
  endfunction

  // HOSTS
  wire [HOST_INDEX_W-1:0] host_low;
  wire [HOST_INDEX_W-1:0] host_high_reversed;
  wire [HOST_INDEX_W-1:0] host_high = HOSTS[HOST_INDEX_W-1:0] - 1'b1 - host_high_reversed;
  wire                    host_any;

  dmsc_priority_encode #(
      .N(HOSTS)
  ) u_host_low (
      .request(host_error_valid),
      .index  (host_low),
      .found  (host_any)
  );

  dmsc_priority_encode #(
      .N(HOSTS)
  ) u_host_high (
      .request(reverse_hosts(host_error_valid)),
      .index  (host_high_reversed),
      .found  (host_any_reversed)
  );

  // The syndrome holds the lowest cause in bits 3:0 and the number of errors from bit 4.
  function [RECORD_W-1:0] host_record;
    input [HOST_INDEX_W-1:0] error_host;
    input [HOSTS*`DMSC_LA_W-1:0] addresses;
    input [HOSTS*4-1:0] causes;
    input [HOSTS*HOST_COUNT_W-1:0] counts;
    reg [15:0] set;
    reg [ 7:0] syndrome;
    begin
      set = 16'd0;
      set[HOST_INDEX_W-1:0] = error_host;
      syndrome = 8'd0;
      syndrome[3:0] = causes[error_host*4+:4];
      syndrome[4+:HOST_COUNT_W] = counts[error_host*HOST_COUNT_W+:HOST_COUNT_W];
      host_record = record(
          1'b0,
          TYPE_PROTOCOL,
          4'd0,
          4'd0,
          set,
          addresses[error_host*`DMSC_LA_W+:`DMSC_LA_W],
          syndrome
      );
    end
  endfunction

  // CLASSES PER SLICE CHANNEL
  reg [SLICE_SOURCES-1:0] slice_corrected;
  reg [SLICE_SOURCES-1:0] slice_fatal;
  reg [SLICE_SOURCES-1:0] slice_uncorrectable;
  reg [SLICE_SOURCES-1:0] slice_protocol;
  integer slice;

  always @* begin
    for (slice = 0; slice < SLICE_SOURCES; slice = slice + 1) begin
      slice_corrected[slice] = slice_error_valid[slice] &
          (slice_error_type[slice*4+:4] != 4'd0) &
          (slice_error_type[slice*4+:4] <= TYPE_DATA_CORRECTED);
      slice_fatal[slice] = slice_error_valid[slice] & (slice_error_type[slice*4+:4] == TYPE_TAG_ADDRESS);
      slice_uncorrectable[slice] = slice_error_valid[slice] &
          (slice_error_type[slice*4+:4] > TYPE_TAG_ADDRESS) &
          (slice_error_type[slice*4+:4] <= TYPE_DATA_DIRTY);
      slice_protocol[slice] = slice_error_valid[slice] & (slice_error_type[slice*4+:4] == TYPE_PROTOCOL);
    end
  end

  // A protocol channel report counts as the number of errors in its syndrome, 1 to 3. What
  // it adds beyond one comes here.
  reg [SLICES*2-1:0] slice_protocol_extra;

  always @* begin
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      slice_protocol_extra[slice*2+:2] = 2'd0;
      if (slice_protocol[slice*CHANNELS+CHANNELS-1] &&
          slice_error_syndrome[(slice*CHANNELS+CHANNELS-1)*8+:2] > 2'd1) begin
        slice_protocol_extra[slice*2+:2] =
            slice_error_syndrome[(slice*CHANNELS+CHANNELS-1)*8+:2] - 2'd1;
      end
    end
  end

  // A host report counts as the number of errors it carries, and as one if that is zero.
  reg [HOSTS*HOST_COUNT_W-1:0] host_counted;
  integer host;

  always @* begin
    for (host = 0; host < HOSTS; host = host + 1) begin
      host_counted[host*HOST_COUNT_W+:HOST_COUNT_W] = {HOST_COUNT_W{1'b0}};
      if (host_error_valid[host]) begin
        host_counted[host*HOST_COUNT_W+:HOST_COUNT_W] =
            (host_error_count[host*HOST_COUNT_W+:HOST_COUNT_W] == {HOST_COUNT_W{1'b0}}) ?
            {{(HOST_COUNT_W - 1) {1'b0}}, 1'b1} : host_error_count[host*HOST_COUNT_W+:HOST_COUNT_W];
      end
    end
  end

  // STAGE 1 REGISTERS
  reg [RECORD_W-1:0] slice_first_reg;
  reg [RECORD_W-1:0] slice_last_reg;
  reg [RECORD_W-1:0] mem_first_reg;
  reg [RECORD_W-1:0] mem_last_reg;
  reg [RECORD_W-1:0] host_first_reg;
  reg [RECORD_W-1:0] host_last_reg;
  reg slice_any_reg;
  reg mem_any_reg;
  reg host_any_reg;
  reg register_error_reg;
  reg [SLICE_SOURCES-1:0] corrected_reg;
  reg [SLICE_SOURCES-1:0] severe_reg;  // fatal or uncorrectable
  reg [SLICE_SOURCES-1:0] slice_other_reg;
  reg [SLICES*2-1:0] protocol_extra_reg;
  reg [MEM_SOURCES-1:0] mem_sources_reg;
  reg [HOSTS*HOST_COUNT_W-1:0] host_counted_reg;
  reg fatal_reg;
  reg uncorrectable_reg;
  reg memory_reg;
  reg protocol_reg;

  always @(posedge clk) begin
    if (rst) begin
      slice_any_reg      <= 1'b0;
      mem_any_reg        <= 1'b0;
      host_any_reg       <= 1'b0;
      register_error_reg <= 1'b0;
      corrected_reg      <= {SLICE_SOURCES{1'b0}};
      severe_reg         <= {SLICE_SOURCES{1'b0}};
      slice_other_reg    <= {SLICE_SOURCES{1'b0}};
      protocol_extra_reg <= {(SLICES * 2) {1'b0}};
      mem_sources_reg    <= {MEM_SOURCES{1'b0}};
      host_counted_reg   <= {(HOSTS * HOST_COUNT_W) {1'b0}};
      fatal_reg          <= 1'b0;
      uncorrectable_reg  <= 1'b0;
      memory_reg         <= 1'b0;
      protocol_reg       <= 1'b0;
    end else begin
      slice_any_reg <= slice_any;
      mem_any_reg <= mem_any;
      host_any_reg <= host_any;
      register_error_reg <= reg_error;
      corrected_reg <= slice_corrected;
      severe_reg <= slice_fatal | slice_uncorrectable;
      slice_other_reg <= slice_error_valid & ~slice_corrected & ~slice_fatal & ~slice_uncorrectable;
      protocol_extra_reg <= slice_protocol_extra;
      mem_sources_reg <= mem_sources;
      host_counted_reg <= host_counted;
      fatal_reg <= |slice_fatal;
      uncorrectable_reg <= |slice_uncorrectable;
      memory_reg <= mem_any;
      protocol_reg <= (|slice_protocol) | host_any | reg_error;
    end
  end

  always @(posedge clk) begin
    slice_first_reg <= slice_slots[slice_low*RECORD_W+:RECORD_W];
    slice_last_reg <= slice_slots[slice_high*RECORD_W+:RECORD_W];
    mem_first_reg <= mem_record(mem_low, mem_error_la, mem_error_prefetch);
    mem_last_reg <= mem_record(mem_high, mem_error_la, mem_error_prefetch);
    host_first_reg <= host_record(host_low, host_error_la, host_error_cause, host_error_count);
    host_last_reg <= host_record(host_high, host_error_la, host_error_cause, host_error_count);
  end

  assign cause_corrected     = |corrected_reg;
  assign cause_uncorrectable = uncorrectable_reg;
  assign cause_fatal         = fatal_reg;
  assign cause_memory        = memory_reg;
  assign cause_protocol      = protocol_reg;

  // ===========================================================================================
  // STAGE 2, LOG UPDATE
  // ===========================================================================================
  localparam [RECORD_W-1:0] REGISTER_RECORD = {
    1'b0, TYPE_PROTOCOL, 4'd0, 4'd0, REGISTER_SOURCE, {`DMSC_LA_W{1'b0}}, 8'd0
  };

  wire cycle_any = slice_any_reg | mem_any_reg | host_any_reg | register_error_reg;
  wire [RECORD_W-1:0] cycle_first = slice_any_reg ? slice_first_reg :
      mem_any_reg ? mem_first_reg : host_any_reg ? host_first_reg : REGISTER_RECORD;
  wire [RECORD_W-1:0] cycle_last = register_error_reg ? REGISTER_RECORD :
      host_any_reg ? host_last_reg : mem_any_reg ? mem_last_reg : slice_last_reg;

  // Overflow marks a second uncorrectable or fatal error since the log was cleared.
  wire severe_any = |severe_reg;
  wire severe_several = |(severe_reg & (severe_reg - 1'b1));

  reg first_valid_reg;
  reg [RECORD_W-1:0] first_reg;
  reg [RECORD_W-1:0] last_reg;
  reg severe_seen_reg;
  reg overflow_reg;

  // A clear in the same cycle empties the log but keeps the cause, so the interrupt of a
  // report that arrived just before the clear is not lost.
  wire overflow_event = severe_several | (severe_any & severe_seen_reg);

  always @(posedge clk) begin
    if (rst || clear) begin
      first_valid_reg <= 1'b0;
      first_reg       <= {RECORD_W{1'b0}};
      last_reg        <= {RECORD_W{1'b0}};
      severe_seen_reg <= 1'b0;
      overflow_reg    <= 1'b0;
    end else begin
      if (cycle_any && !first_valid_reg) begin
        first_valid_reg <= 1'b1;
        first_reg       <= cycle_first;
      end
      if (cycle_any) begin
        last_reg <= cycle_last;
      end
      severe_seen_reg <= severe_seen_reg | severe_any;
      overflow_reg    <= overflow_reg | overflow_event;
    end
  end

  assign cause_overflow = overflow_event;
  assign overflow = overflow_reg;

  // STAGE 2 COUNT SUMS
  // Reports that carry a number, the hosts' and what a slice protocol report adds beyond one,
  // are summed in a tree of their own.
  localparam WEIGHTED = SLICES + HOSTS;
  localparam WEIGHT_MAX = (1 << HOST_COUNT_W) - 1;
  localparam SLICE_COUNT_W = $clog2(SLICE_SOURCES + 1);
  localparam OTHER_COUNT_W = $clog2(SLICE_SOURCES + MEM_SOURCES + 2 + WEIGHTED * WEIGHT_MAX);

  wire [        SLICE_COUNT_W-1:0] corrected_sum;
  wire [        SLICE_COUNT_W-1:0] severe_sum;
  wire [        OTHER_COUNT_W-1:0] ones_sum;
  wire [        OTHER_COUNT_W-1:0] weighted_sum;
  wire [WEIGHTED*HOST_COUNT_W-1:0] weighted_values;

  genvar weighted;
  generate
    for (weighted = 0; weighted < SLICES; weighted = weighted + 1) begin : g_slice_extra
      assign weighted_values[weighted*HOST_COUNT_W+:HOST_COUNT_W] = {
        {(HOST_COUNT_W - 2) {1'b0}}, protocol_extra_reg[weighted*2+:2]
      };
    end
  endgenerate

  assign weighted_values[SLICES*HOST_COUNT_W+:HOSTS*HOST_COUNT_W] = host_counted_reg;

  dmsc_sum_tree #(
      .COUNT  (SLICE_SOURCES),
      .INPUT_W(1),
      .SUM_W  (SLICE_COUNT_W)
  ) u_corrected_sum (
      .values(corrected_reg),
      .sum   (corrected_sum)
  );

  dmsc_sum_tree #(
      .COUNT  (SLICE_SOURCES),
      .INPUT_W(1),
      .SUM_W  (SLICE_COUNT_W)
  ) u_severe_sum (
      .values(severe_reg),
      .sum   (severe_sum)
  );

  dmsc_sum_tree #(
      .COUNT  (SLICE_SOURCES + MEM_SOURCES + 1),
      .INPUT_W(1),
      .SUM_W  (OTHER_COUNT_W)
  ) u_other_sum (
      .values({register_error_reg, mem_sources_reg, slice_other_reg}),
      .sum   (ones_sum)
  );

  dmsc_sum_tree #(
      .COUNT  (WEIGHTED),
      .INPUT_W(HOST_COUNT_W),
      .SUM_W  (OTHER_COUNT_W)
  ) u_weighted_sum (
      .values(weighted_values),
      .sum   (weighted_sum)
  );

  reg [SLICE_COUNT_W-1:0] corrected_sum_reg;
  reg [SLICE_COUNT_W-1:0] severe_sum_reg;
  reg [OTHER_COUNT_W-1:0] other_sum_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      corrected_sum_reg <= {SLICE_COUNT_W{1'b0}};
      severe_sum_reg    <= {SLICE_COUNT_W{1'b0}};
      other_sum_reg     <= {OTHER_COUNT_W{1'b0}};
    end else begin
      corrected_sum_reg <= corrected_sum;
      severe_sum_reg    <= severe_sum;
      other_sum_reg     <= ones_sum + weighted_sum;
    end
  end

  // ===========================================================================================
  // STAGE 3, SATURATING COUNTS
  // ===========================================================================================
  function [31:0] saturate_add;
    input [31:0] count;
    input [31:0] increment;
    reg [32:0] sum;
    begin
      sum = {1'b0, count} + {1'b0, increment};
      saturate_add = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    end
  endfunction

  reg [31:0] corrected_count_reg;
  reg [31:0] uncorrected_count_reg;
  reg [31:0] other_count_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      corrected_count_reg   <= 32'd0;
      uncorrected_count_reg <= 32'd0;
      other_count_reg       <= 32'd0;
    end else begin
      corrected_count_reg <= saturate_add(
          corrected_count_reg, {{(32 - SLICE_COUNT_W) {1'b0}}, corrected_sum_reg}
      );
      uncorrected_count_reg <= saturate_add(
          uncorrected_count_reg, {{(32 - SLICE_COUNT_W) {1'b0}}, severe_sum_reg}
      );
      other_count_reg <= saturate_add(
          other_count_reg, {{(32 - OTHER_COUNT_W) {1'b0}}, other_sum_reg}
      );
    end
  end

  // OUTPUTS
  // Info word: set in 31:16, prefetch in 12, way in 11:8, source in 7:4, type in 3:0.
  assign first_info = {
    first_reg[RECORD_W-14-:16],
    3'd0,
    first_reg[RECORD_W-1],
    first_reg[RECORD_W-10-:4],
    first_reg[RECORD_W-6-:4],
    first_reg[RECORD_W-2-:4]
  };
  assign first_la = first_reg[8+:`DMSC_LA_W];
  assign first_syndrome = first_reg[7:0];
  assign last_info = {
    last_reg[RECORD_W-14-:16],
    3'd0,
    last_reg[RECORD_W-1],
    last_reg[RECORD_W-10-:4],
    last_reg[RECORD_W-6-:4],
    last_reg[RECORD_W-2-:4]
  };
  assign last_la = last_reg[8+:`DMSC_LA_W];
  assign last_syndrome = last_reg[7:0];
  assign count_corrected = corrected_count_reg;
  assign count_uncorrected = uncorrected_count_reg;
  assign count_other = other_count_reg;

endmodule
