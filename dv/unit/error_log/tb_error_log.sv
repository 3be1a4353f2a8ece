// Error log test against a cycle model written from the register description.
`include "dmsc_defs.vh"

module tb_error_log #(
    parameter SLICES = 8,
    parameter MEM_PORTS = 8,
    parameter HOSTS = 16,
    parameter SEED = 1,
    parameter CYCLES = 20000,
    parameter SATURATE = 0
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  localparam CHANNELS = `DMSC_ERROR_CHANNELS;
  localparam SOURCES = SLICES * CHANNELS;
  localparam LA_W = `DMSC_LA_W;
  localparam RECORD_W = 32 + LA_W + 8;
  localparam COUNT_W = `DMSC_HOST_ERRORS_W;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;

  // DUT
  logic                      rst;
  logic                      clear;
  logic [       SOURCES-1:0] slice_error_valid;
  logic [     SOURCES*4-1:0] slice_error_type;
  logic [  SOURCES*LA_W-1:0] slice_error_la;
  logic [     SOURCES*8-1:0] slice_error_syndrome;
  logic [    SOURCES*16-1:0] slice_error_set;
  logic [     SOURCES*4-1:0] slice_error_way;
  logic [     MEM_PORTS-1:0] mem_error_read;
  logic [     MEM_PORTS-1:0] mem_error_write;
  logic [MEM_PORTS*LA_W-1:0] mem_error_la;
  logic [     MEM_PORTS-1:0] mem_error_prefetch;
  logic [         HOSTS-1:0] host_error_valid;
  logic [       HOSTS*4-1:0] host_error_cause;
  logic [ HOSTS*COUNT_W-1:0] host_error_count;
  logic [    HOSTS*LA_W-1:0] host_error_la;
  logic                      reg_error;
  logic [              31:0] first_info;
  logic [          LA_W-1:0] first_la;
  logic [               7:0] first_syndrome;
  logic [              31:0] last_info;
  logic [          LA_W-1:0] last_la;
  logic [               7:0] last_syndrome;
  logic [              31:0] count_corrected;
  logic [              31:0] count_uncorrected;
  logic [              31:0] count_other;
  logic                      overflow;
  logic                      cause_corrected;
  logic                      cause_uncorrectable;
  logic                      cause_fatal;
  logic                      cause_memory;
  logic                      cause_protocol;
  logic                      cause_overflow;

  dmsc_error_log #(
      .SLICES   (SLICES),
      .MEM_PORTS(MEM_PORTS),
      .HOSTS    (HOSTS)
  ) u_dut (
      .clk                 (clk),
      .rst                 (rst),
      .clear               (clear),
      .slice_error_valid   (slice_error_valid),
      .slice_error_type    (slice_error_type),
      .slice_error_la      (slice_error_la),
      .slice_error_syndrome(slice_error_syndrome),
      .slice_error_set     (slice_error_set),
      .slice_error_way     (slice_error_way),
      .mem_error_read      (mem_error_read),
      .mem_error_write     (mem_error_write),
      .mem_error_la        (mem_error_la),
      .mem_error_prefetch  (mem_error_prefetch),
      .host_error_valid    (host_error_valid),
      .host_error_cause    (host_error_cause),
      .host_error_count    (host_error_count),
      .host_error_la       (host_error_la),
      .reg_error           (reg_error),
      .first_info          (first_info),
      .first_la            (first_la),
      .first_syndrome      (first_syndrome),
      .last_info           (last_info),
      .last_la             (last_la),
      .last_syndrome       (last_syndrome),
      .count_corrected     (count_corrected),
      .count_uncorrected   (count_uncorrected),
      .count_other         (count_other),
      .overflow            (overflow),
      .cause_corrected     (cause_corrected),
      .cause_uncorrectable (cause_uncorrectable),
      .cause_fatal         (cause_fatal),
      .cause_memory        (cause_memory),
      .cause_protocol      (cause_protocol),
      .cause_overflow      (cause_overflow)
  );

  // ===========================================================================================
  // MODEL
  // ===========================================================================================
  // The register block reads the log's outputs as they stand, so the register timing holds at
  // these ports: a cause shows one cycle after its report, the records and the overflow two
  // cycles after it and the counts three. A clear drops the reports of the cycles before it
  // and keeps those of its own cycle. A clear never drops a cause, so a report dropped by a
  // clear in the next cycle still raises its overflow cause.

  // Reports of one cycle, in log order
  typedef struct {
    bit any;
    logic [RECORD_W-1:0] earliest;
    logic [RECORD_W-1:0] latest;
    longint corrected;
    longint uncorrected;
    longint other;
    logic [4:0] causes;  // corrected, uncorrectable, fatal, memory, protocol
    bit clear;
  } reports_t;

  // Log state after the reports of one cycle
  typedef struct {
    bit first_valid;
    logic [RECORD_W-1:0] first;
    logic [RECORD_W-1:0] last;
    bit severe_seen;
    bit overflow;
    bit overflow_event;
    longint corrected;
    longint uncorrected;
    longint other;
  } log_t;

  reports_t driven;
  reports_t reports_history[3];  // index 0 is the cycle just sampled
  log_t log_history[3];
  log_t model;

  function automatic reports_t no_reports();
    reports_t empty;
    empty.any = 0;
    empty.earliest = '0;
    empty.latest = '0;
    empty.corrected = 0;
    empty.uncorrected = 0;
    empty.other = 0;
    empty.causes = '0;
    empty.clear = 0;
    return empty;
  endfunction

  function automatic log_t empty_log();
    log_t empty;
    empty.first_valid = 0;
    empty.first = '0;
    empty.last = '0;
    empty.severe_seen = 0;
    empty.overflow = 0;
    empty.overflow_event = 0;
    empty.corrected = 0;
    empty.uncorrected = 0;
    empty.other = 0;
    return empty;
  endfunction

  function automatic longint saturate(longint value);
    return value > COUNT_MAX ? COUNT_MAX : value;
  endfunction

  function automatic void take(inout reports_t reports, input logic [RECORD_W-1:0] record);
    if (!reports.any) reports.earliest = record;
    reports.latest = record;
    reports.any = 1;
  endfunction

  // Records and classes of the inputs as driven
  function automatic reports_t collect();
    reports_t reports = no_reports();
    reports.clear = clear;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        int source;
        logic [3:0] kind;
        source = slice * CHANNELS + channel;
        kind = slice_error_type[source*4+:4];
        if (slice_error_valid[source]) begin
          take(reports, {slice_error_set[source*16+:16], 4'd0, slice_error_way[source*4+:4], 4'(slice),
                         kind, slice_error_la[source*LA_W+:LA_W], slice_error_syndrome[source*8+:8]});
          if (kind >= 1 && kind <= 3) begin
            reports.corrected++;
            reports.causes[4] = 1;
          end else if (kind >= 4 && kind <= 7) begin
            reports.uncorrected++;
            if (kind == 4) reports.causes[2] = 1;
            else reports.causes[3] = 1;
          end else if (kind == 10 && channel == CHANNELS - 1 &&
                       slice_error_syndrome[source*8+:2] > 2'd1) begin
            // a protocol channel report of 2 or 3 errors
            reports.other += longint'(slice_error_syndrome[source*8+:2]);
            reports.causes[0] = 1;
          end else begin
            reports.other++;
            if (kind == 10) reports.causes[0] = 1;
          end
        end
      end
    end
    for (int port = 0; port < MEM_PORTS; port++) begin
      if (mem_error_read[port]) begin
        take(reports, {16'd0, 3'd0, mem_error_prefetch[port], 4'd0, 4'(port), 4'd8,
                       mem_error_la[port*LA_W+:LA_W], 8'd0});
        reports.other++;
        reports.causes[1] = 1;
      end
      if (mem_error_write[port]) begin
        take(reports, {16'd0, 8'd0, 4'(port), 4'd9, mem_error_la[port*LA_W+:LA_W], 8'd0});
        reports.other++;
        reports.causes[1] = 1;
      end
    end
    // A host report holds its number of errors beside the cause, and counts as one when it
    // holds none.
    for (int host = 0; host < HOSTS; host++) begin
      logic [COUNT_W-1:0] errors;
      errors = host_error_count[host*COUNT_W+:COUNT_W];
      if (host_error_valid[host]) begin
        take(reports, {16'(host), 12'd0, 4'd10, host_error_la[host*LA_W+:LA_W],
                       8'({errors, host_error_cause[host*4+:4]})});
        reports.other += (errors == '0) ? 1 : longint'(errors);
        reports.causes[0] = 1;
      end
    end
    if (reg_error) begin
      take(reports, {16'hFFFF, 12'd0, 4'd10, {LA_W{1'b0}}, 8'd0});
      reports.other++;
      reports.causes[0] = 1;
    end
    return reports;
  endfunction

  // The log after one cycle of reports
  function automatic log_t apply(log_t state, reports_t reports);
    log_t next = reports.clear ? empty_log() : state;
    next.overflow_event = reports.uncorrected > (next.severe_seen ? 0 : 1);
    if (reports.uncorrected > 0) next.severe_seen = 1;
    next.overflow = next.overflow || next.overflow_event;
    if (reports.any) begin
      if (!next.first_valid) next.first = reports.earliest;
      next.first_valid = 1;
      next.last = reports.latest;
    end
    next.corrected = saturate(next.corrected + reports.corrected);
    next.uncorrected = saturate(next.uncorrected + reports.uncorrected);
    next.other = saturate(next.other + reports.other);
    return next;
  endfunction

  // The same reports for cycles in a row. After two cycles only the counts still change.
  function automatic log_t apply_repeated(log_t state, reports_t reports, longint cycles);
    log_t next = state;
    reports_t again = reports;
    if (cycles <= 0) return state;
    next = apply(next, reports);
    if (cycles == 1) return next;
    again.clear = 0;
    next = apply(next, again);
    next.corrected = saturate(next.corrected + (cycles - 2) * reports.corrected);
    next.uncorrected = saturate(next.uncorrected + (cycles - 2) * reports.uncorrected);
    next.other = saturate(next.other + (cycles - 2) * reports.other);
    return next;
  endfunction

  function automatic void model_reset();
    model = empty_log();
    for (int index = 0; index < 3; index++) begin
      reports_history[index] = no_reports();
      log_history[index] = empty_log();
    end
  endfunction

  // Takes the reports that the last edge sampled.
  function automatic void model_step(reports_t reports);
    model = apply(model, reports);
    reports_history[2] = reports_history[1];
    reports_history[1] = reports_history[0];
    reports_history[0] = reports;
    log_history[2] = log_history[1];
    log_history[1] = log_history[0];
    log_history[0] = model;
  endfunction

  // ===========================================================================================
  // CHECKS
  // ===========================================================================================
  longint cycle;
  longint checks;
  longint held;

  function automatic string show(logic [RECORD_W-1:0] record);
    return $sformatf("info %h la %h syndrome %h", record[RECORD_W-1-:32], record[8+:LA_W], record[7:0]);
  endfunction

  // Outputs of the cycle whose inputs were just driven
  task automatic check_outputs(string where);
    log_t records;
    log_t counts;
    logic [5:0] causes_expected;
    logic [5:0] causes_seen;
    logic [RECORD_W-1:0] first_seen;
    logic [RECORD_W-1:0] last_seen;
    longint corrected_expected;
    longint uncorrected_expected;
    longint other_expected;

    records = reports_history[0].clear ? empty_log() : log_history[1];
    counts = (reports_history[0].clear || reports_history[1].clear) ? empty_log() : log_history[2];
    causes_expected = {reports_history[0].causes, log_history[0].overflow_event};
    causes_seen = {cause_corrected, cause_uncorrectable, cause_fatal, cause_memory, cause_protocol,
                   cause_overflow};
    first_seen = {first_info, first_la, first_syndrome};
    last_seen = {last_info, last_la, last_syndrome};
    corrected_expected = counts.corrected;
    uncorrected_expected = counts.uncorrected;
    other_expected = counts.other;

    if (causes_seen !== causes_expected) begin
      $fatal(1, "tb_error_log %0d: %s cycle %0d causes %b, expected %b", SEED, where, cycle, causes_seen,
             causes_expected);
    end
    if (first_seen !== (records.first_valid ? records.first : '0)) begin
      $fatal(1, "tb_error_log %0d: %s cycle %0d first record %s, expected %s", SEED, where, cycle,
             show(first_seen), show(records.first));
    end
    if (last_seen !== (records.first_valid ? records.last : '0)) begin
      $fatal(1, "tb_error_log %0d: %s cycle %0d last record %s, expected %s", SEED, where, cycle,
             show(last_seen), show(records.last));
    end
    if (overflow !== records.overflow) begin
      $fatal(1, "tb_error_log %0d: %s cycle %0d overflow %b, expected %b", SEED, where, cycle, overflow,
             records.overflow);
    end
    if ({count_corrected, count_uncorrected, count_other} !==
        {corrected_expected[31:0], uncorrected_expected[31:0], other_expected[31:0]}) begin
      $fatal(1, "tb_error_log %0d: %s cycle %0d counts %0d %0d %0d, expected %0d %0d %0d", SEED, where,
             cycle, count_corrected, count_uncorrected, count_other, corrected_expected,
             uncorrected_expected, other_expected);
    end
    checks++;
  endtask

  // ===========================================================================================
  // STIMULUS
  // ===========================================================================================
  function automatic logic [LA_W-1:0] random_la();
    return {10'(random_word()), random_word()};
  endfunction

  function automatic logic [3:0] random_kind();
    return random_chance(85) ? 4'(1 + random_below(10)) : 4'(random_word());
  endfunction

  function automatic void drive_idle();
    clear = 1'b0;
    slice_error_valid = '0;
    mem_error_read = '0;
    mem_error_write = '0;
    host_error_valid = '0;
    reg_error = 1'b0;
  endfunction

  // Random payloads everywhere, and each source reporting with the given chance
  function automatic void drive_random(int percent, int clear_percent);
    for (int source = 0; source < SOURCES; source++) begin
      slice_error_valid[source] = random_chance(percent);
      slice_error_type[source*4+:4] = random_kind();
      slice_error_la[source*LA_W+:LA_W] = random_la();
      slice_error_syndrome[source*8+:8] = 8'(random_word());
      slice_error_set[source*16+:16] = 16'(random_word());
      slice_error_way[source*4+:4] = 4'(random_word());
    end
    for (int port = 0; port < MEM_PORTS; port++) begin
      mem_error_read[port] = random_chance(percent);
      mem_error_write[port] = random_chance(percent);
      mem_error_la[port*LA_W+:LA_W] = random_la();
      mem_error_prefetch[port] = random_chance(50);
    end
    // A port reports 1 to 4 errors, and the other counts are kept apart by the log.
    for (int host = 0; host < HOSTS; host++) begin
      host_error_valid[host] = random_chance(percent);
      host_error_cause[host*4+:4] = 4'(random_word());
      host_error_count[host*COUNT_W+:COUNT_W] = random_chance(90) ? COUNT_W'(1 + random_below(4)) :
          COUNT_W'(random_word());
      host_error_la[host*LA_W+:LA_W] = random_la();
    end
    reg_error = random_chance(percent);
    clear = random_chance(clear_percent);
  endfunction

  // Every source at once, each slice channel with a type of the given class
  // (0 corrected, 1 uncorrectable or fatal, 2 other, 3 any).
  function automatic void drive_all(int class_index);
    drive_random(100, 0);
    for (int source = 0; source < SOURCES; source++) begin
      case (class_index)
        0: slice_error_type[source*4+:4] = 4'(1 + random_below(3));
        1: slice_error_type[source*4+:4] = 4'(4 + random_below(4));
        2: slice_error_type[source*4+:4] = random_chance(50) ? 4'd10 : 4'(random_chance(50) ? 0 : 8 + random_below(8));
        default: ;
      endcase
    end
  endfunction

  // Uncorrectable reports on the first slice channels and nothing else
  function automatic void drive_severe(int count);
    drive_idle();
    for (int source = 0; source < count; source++) begin
      slice_error_valid[source] = 1'b1;
      slice_error_type[source*4+:4] = 4'd5;
    end
  endfunction

  // One cycle: drive, check the outputs, and let the model take what the edge samples.
  task automatic step(string where);
    reports_t reports;
    #1;
    if (!rst) check_outputs(where);
    reports = collect();
    @(negedge clk);
    cycle++;
    if (rst) model_reset();
    else model_step(reports);
  endtask

  // Holds the inputs for many cycles with the model and the checks paused, then resumes
  // them. The bound checker still checks every cycle.
  task automatic hold(longint cycles);
    reports_t reports;
    log_t start;
    if (clear || cycles < 3) $fatal(1, "tb_error_log %0d: hold of %0d cycles with clear %b", SEED, cycles, clear);
    reports = collect();
    start = model;
    repeat (int'(cycles)) @(negedge clk);
    cycle += cycles;
    held += cycles;
    model = apply_repeated(start, reports, cycles);
    log_history[0] = model;
    log_history[1] = apply_repeated(start, reports, cycles - 1);
    log_history[2] = apply_repeated(start, reports, cycles - 2);
    reports_history[2] = reports;
    reports_history[1] = reports;
    reports_history[0] = reports;
  endtask

  // Cycles of bursts until the count of one class is a few short of its limit, then cycle by
  // cycle across the limit and on.
  task automatic saturate_class(int class_index);
    longint count;
    longint rate;
    longint cycles;
    drive_all(class_index);
    clear = 1'b0;
    driven = collect();
    count = class_index == 0 ? model.corrected : class_index == 1 ? model.uncorrected : model.other;
    rate = class_index == 0 ? driven.corrected : class_index == 1 ? driven.uncorrected : driven.other;
    cycles = (COUNT_MAX - count) / rate - 2;
    if (cycles > 3) hold(cycles);
    repeat (8) step("saturation");
    for (int index = 0; index < 40; index++) begin
      drive_random(random_chance(50) ? 100 : 30, 0);
      step("saturated");
    end
    count = class_index == 0 ? model.corrected : class_index == 1 ? model.uncorrected : model.other;
    if (count != COUNT_MAX) $fatal(1, "tb_error_log %0d: class %0d did not reach its limit", SEED, class_index);
  endtask

  initial begin
    done = 0;
    cycle = 0;
    checks = 0;
    held = 0;
    random_seed();
    model_reset();
    rst = 1'b1;
    drive_random(0, 0);
    drive_idle();
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // random mixtures, sparse to dense, with clears
    for (int segment = 0; segment < CYCLES / 200; segment++) begin
      int percent;
      int clear_percent;
      case (random_below(6))
        0: percent = 1;
        1: percent = 5;
        2: percent = 20;
        3: percent = 50;
        4: percent = 90;
        default: percent = 100;
      endcase
      clear_percent = random_chance(30) ? 10 : 1;
      for (int index = 0; index < 200; index++) begin
        drive_random(percent, clear_percent);
        if (random_chance(5)) drive_all(random_below(4));
        step("random");
      end

      // a reset in the middle of the run
      if (segment == CYCLES / 400) begin
        rst = 1'b1;
        drive_random(50, 0);
        repeat (3) step("reset");
        rst = 1'b0;
      end
    end

    // every source at once, in each class, around clears
    for (int class_index = 0; class_index < 4; class_index++) begin
      for (int gap = 0; gap < 5; gap++) begin
        drive_all(class_index);
        step("all sources");
        for (int index = 0; index < gap; index++) begin
          drive_idle();
          step("all sources");
        end
        drive_all(class_index);
        clear = 1'b1;
        step("all sources");
        drive_idle();
        repeat (4) step("all sources");
      end
    end

    // A second uncorrectable report in the cycle before a clear, alone or with the first in
    // one cycle. The clear drops both from the log and still raises the overflow cause.
    for (int together = 0; together < 2; together++) begin
      drive_idle();
      clear = 1'b1;
      step("overflow before clear");
      drive_idle();
      if (together == 0) begin
        drive_severe(1);
        step("overflow before clear");
        drive_idle();
        repeat (3) step("overflow before clear");
        drive_severe(1);
      end else begin
        drive_severe(2);
      end
      step("overflow before clear");
      drive_idle();
      clear = 1'b1;
      #1;
      if (cause_overflow !== 1'b1) begin
        $fatal(1, "tb_error_log %0d: cycle %0d overflow cause %b with a clear after the report", SEED,
               cycle, cause_overflow);
      end
      step("overflow before clear");
      drive_idle();
      repeat (4) step("overflow before clear");
      if (overflow !== 1'b0 || count_uncorrected !== 32'd0) begin
        $fatal(1, "tb_error_log %0d: cycle %0d overflow %b and %0d uncorrected after the clear", SEED,
               cycle, overflow, count_uncorrected);
      end
    end

    // A read error of a prefetch sets bit 12 of the info word, and a write error never does,
    // whatever the flag.
    for (int kind = 0; kind < 2; kind++) begin
      drive_idle();
      clear = 1'b1;
      step("prefetch flag");
      drive_idle();
      mem_error_read[MEM_PORTS-1] = kind == 0;
      mem_error_write[MEM_PORTS-1] = kind == 1;
      mem_error_prefetch = '1;
      step("prefetch flag");
      drive_idle();
      repeat (3) step("prefetch flag");
      if (first_info[12] !== (kind == 0) || last_info[12] !== (kind == 0) ||
          first_info[15:13] !== 3'd0) begin
        $fatal(1, "tb_error_log %0d: %s error of a prefetch logged with info %h", SEED,
               kind == 0 ? "read" : "write", first_info);
      end
    end

    // A protocol channel report of 1, 2 and 3 errors from the last slice, alone, and beside a
    // host error. ERR_COUNT_OTHER grows by the report's count, and the record keeps it.
    for (int errors = 1; errors <= 3; errors++) begin
      for (int with_host = 0; with_host < 2; with_host++) begin
        int source;
        source = SOURCES - 1;
        drive_idle();
        clear = 1'b1;
        step("protocol count");
        drive_idle();
        slice_error_valid[source] = 1'b1;
        slice_error_type[source*4+:4] = 4'd10;
        slice_error_syndrome[source*8+:8] = 8'(errors);
        host_error_valid[0] = with_host == 1;
        host_error_count[0+:COUNT_W] = COUNT_W'(1);
        step("protocol count");
        drive_idle();
        repeat (4) step("protocol count");
        if (count_other !== 32'(errors + with_host) || first_info[3:0] !== 4'd10 ||
            first_syndrome !== 8'(errors)) begin
          $fatal(1, "tb_error_log %0d: %0d protocol errors of one slice report%s counted %0d, record %h %h",
                 SEED, errors, with_host == 1 ? " and a host error" : "", count_other, first_info,
                 first_syndrome);
        end
      end
    end

    // Every host reports 1 to 4 errors in one cycle, beside a protocol report of 3 errors
    // from the last slice. Each error is counted, the first record holds the last slice's
    // report and the last record the last host's, with its cause and number.
    for (int round = 0; round < 4; round++) begin
      int expected;
      int source;
      logic [3:0] last_cause;
      logic [COUNT_W-1:0] last_count;
      source = SOURCES - 1;
      drive_idle();
      clear = 1'b1;
      step("host counts");
      drive_idle();
      slice_error_valid[source] = 1'b1;
      slice_error_type[source*4+:4] = 4'd10;
      slice_error_syndrome[source*8+:8] = 8'd3;
      expected = 3;
      for (int host = 0; host < HOSTS; host++) begin
        host_error_valid[host] = 1'b1;
        host_error_cause[host*4+:4] = 4'(1 + random_below(6));
        host_error_count[host*COUNT_W+:COUNT_W] = COUNT_W'(1 + (host + round) % 4);
        expected += 1 + (host + round) % 4;
      end
      last_cause = host_error_cause[(HOSTS-1)*4+:4];
      last_count = host_error_count[(HOSTS-1)*COUNT_W+:COUNT_W];
      step("host counts");
      drive_idle();
      repeat (4) step("host counts");
      if (count_other !== 32'(expected) || first_syndrome !== 8'd3 ||
          last_info[31:16] !== 16'(HOSTS - 1) || last_syndrome !== 8'({last_count, last_cause}))
      begin
        $fatal(1, "tb_error_log %0d: host reports of several errors counted %0d of %0d, records %h %h",
               SEED, count_other, expected, first_syndrome, last_syndrome);
      end
    end

    // The other count grows fastest, by every source at once, so it is the one carried past
    // its limit here. It still takes about 30 million cycles.
    if (SATURATE) begin
      saturate_class(2);
      drive_all(3);
      clear = 1'b1;
      step("clear after saturation");
      drive_idle();
      repeat (8) step("clear after saturation");
    end

    drive_idle();
    repeat (8) step("end");
    $display("tb_error_log %0d: %0d slices, %0d memory ports, %0d hosts, %0d cycles checked, %0d cycles held",
             SEED, SLICES, MEM_PORTS, HOSTS, checks, held);
    done = 1;
  end

endmodule
