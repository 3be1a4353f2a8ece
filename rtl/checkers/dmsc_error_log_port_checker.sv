// Assertions on the error log's counts, records, overflow and causes, read at its ports.
`include "dmsc_defs.vh"

module dmsc_error_log_port_checker #(
    parameter SLICES = 8,
    parameter MEM_PORTS = 8,
    parameter HOSTS = 16
) (
    input                                              clk,
    input                                              rst,
    input                                              clear,
    input [           SLICES*`DMSC_ERROR_CHANNELS-1:0] slice_error_valid,
    input [         SLICES*`DMSC_ERROR_CHANNELS*4-1:0] slice_error_type,
    input [SLICES*`DMSC_ERROR_CHANNELS*`DMSC_LA_W-1:0] slice_error_la,
    input [         SLICES*`DMSC_ERROR_CHANNELS*8-1:0] slice_error_syndrome,
    input [        SLICES*`DMSC_ERROR_CHANNELS*16-1:0] slice_error_set,
    input [         SLICES*`DMSC_ERROR_CHANNELS*4-1:0] slice_error_way,
    input [                             MEM_PORTS-1:0] mem_error_read,
    input [                             MEM_PORTS-1:0] mem_error_write,
    input [                  MEM_PORTS*`DMSC_LA_W-1:0] mem_error_la,
    input [                             MEM_PORTS-1:0] mem_error_prefetch,
    input [                                 HOSTS-1:0] host_error_valid,
    input [                               HOSTS*4-1:0] host_error_cause,
    input [             HOSTS*`DMSC_HOST_ERRORS_W-1:0] host_error_count,
    input [                      HOSTS*`DMSC_LA_W-1:0] host_error_la,
    input                                              reg_error,
    input [                                      31:0] first_info,
    input [                            `DMSC_LA_W-1:0] first_la,
    input [                                       7:0] first_syndrome,
    input [                                      31:0] last_info,
    input [                            `DMSC_LA_W-1:0] last_la,
    input [                                       7:0] last_syndrome,
    input [                                      31:0] count_corrected,
    input [                                      31:0] count_uncorrected,
    input [                                      31:0] count_other,
    input                                              overflow,
    input                                              cause_corrected,
    input                                              cause_uncorrectable,
    input                                              cause_fatal,
    input                                              cause_memory,
    input                                              cause_protocol,
    input                                              cause_overflow
);

  localparam CHANNELS = `DMSC_ERROR_CHANNELS;
  localparam LA_W = `DMSC_LA_W;
  localparam RECORD_W = 32 + LA_W + 8;
  localparam COUNT_W = `DMSC_HOST_ERRORS_W;
  localparam REPORTS = SLICES * CHANNELS + 2 * MEM_PORTS + HOSTS + 1;
  localparam SUM_W = $clog2(REPORTS + 2 * SLICES + ((1 << COUNT_W) - 2) * HOSTS + 1);
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  // The register block reads these outputs as they stand, so they keep the register timing:
  // a cause one cycle after its report, the records and overflow two, the counts three.
  // A clear drops the reports of the cycles before it and keeps those of its own cycle.

  // REPORTS OF ONE CYCLE, IN LOG ORDER
  reg [   SUM_W-1:0] corrected_in;
  reg [   SUM_W-1:0] uncorrected_in;
  reg [   SUM_W-1:0] other_in;
  reg                any_in;
  reg [RECORD_W-1:0] earliest_in;
  reg [RECORD_W-1:0] latest_in;
  reg                corrected_seen;
  reg                uncorrectable_seen;
  reg                fatal_seen;
  reg                memory_seen;
  reg                protocol_seen;

  task automatic take(input [RECORD_W-1:0] record);
    if (!any_in) earliest_in = record;
    latest_in = record;
    any_in = 1'b1;
  endtask

  always @* begin
    corrected_in = '0;
    uncorrected_in = '0;
    other_in = '0;
    any_in = 1'b0;
    earliest_in = '0;
    latest_in = '0;
    corrected_seen = 1'b0;
    uncorrectable_seen = 1'b0;
    fatal_seen = 1'b0;
    memory_seen = 1'b0;
    protocol_seen = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        int source;
        logic [3:0] kind;
        source = slice * CHANNELS + channel;
        kind   = slice_error_type[source*4+:4];
        if (slice_error_valid[source]) begin
          take({
               slice_error_set[source*16+:16],
               4'd0,
               slice_error_way[source*4+:4],
               4'(slice),
               kind,
               slice_error_la[source*LA_W+:LA_W],
               slice_error_syndrome[source*8+:8]
               });
          if (kind >= 4'd1 && kind <= 4'd3) begin
            corrected_in   = corrected_in + 1'b1;
            corrected_seen = 1'b1;
          end else if (kind >= 4'd4 && kind <= 4'd7) begin
            uncorrected_in = uncorrected_in + 1'b1;
            if (kind == 4'd4) fatal_seen = 1'b1;
            else uncorrectable_seen = 1'b1;
          end else if (kind == 4'd10 && channel == CHANNELS - 1 &&
                       slice_error_syndrome[source*8+:2] > 2'd1) begin
            // a protocol channel report of 2 or 3 errors
            other_in = other_in + SUM_W'(slice_error_syndrome[source*8+:2]);
            protocol_seen = 1'b1;
          end else begin
            other_in = other_in + 1'b1;
            if (kind == 4'd10) protocol_seen = 1'b1;
          end
        end
      end
    end
    for (int port = 0; port < MEM_PORTS; port++) begin
      if (mem_error_read[port]) begin
        take({
             16'd0,
             3'd0,
             mem_error_prefetch[port],
             4'd0,
             4'(port),
             4'd8,
             mem_error_la[port*LA_W+:LA_W],
             8'd0
             });
        other_in = other_in + 1'b1;
        memory_seen = 1'b1;
      end
      if (mem_error_write[port]) begin
        take({16'd0, 8'd0, 4'(port), 4'd9, mem_error_la[port*LA_W+:LA_W], 8'd0});
        other_in = other_in + 1'b1;
        memory_seen = 1'b1;
      end
    end
    for (int host = 0; host < HOSTS; host++) begin
      logic [COUNT_W-1:0] errors;
      errors = host_error_count[host*COUNT_W+:COUNT_W];
      if (host_error_valid[host]) begin
        take({
             16'(host),
             12'd0,
             4'd10,
             host_error_la[host*LA_W+:LA_W],
             8'({errors, host_error_cause[host*4+:4]})
             });
        // a host report counts its errors, and one when it carries none
        other_in = other_in + ((errors == '0) ? SUM_W'(1) : SUM_W'(errors));
        protocol_seen = 1'b1;
      end
    end
    if (reg_error) begin
      take({16'hFFFF, 12'd0, 4'd10, {LA_W{1'b0}}, 8'd0});
      other_in = other_in + 1'b1;
      protocol_seen = 1'b1;
    end
  end

  // LOG STATE SINCE THE LAST CLEAR
  reg  logged_reg;
  reg  severe_reg;
  wire first_open = clear || !logged_reg;
  wire severe_before = !clear && severe_reg;
  wire overflow_in = severe_before ? uncorrected_in != '0 : uncorrected_in > 1;

  always @(posedge clk) begin
    if (rst) begin
      logged_reg <= 1'b0;
      severe_reg <= 1'b0;
    end else begin
      logged_reg <= (!clear && logged_reg) || any_in;
      severe_reg <= severe_before || uncorrected_in != '0;
    end
  end

  // HISTORY
  reg [         1:0] settled_reg;  // cycles out of reset, up to 3
  reg [         1:0] clear_history;
  reg [ 3*SUM_W-1:0] corrected_history;
  reg [ 3*SUM_W-1:0] uncorrected_history;
  reg [ 3*SUM_W-1:0] other_history;
  reg [         1:0] first_taken_history;
  reg [         1:0] last_taken_history;
  reg [RECORD_W-1:0] earliest_d1;
  reg [RECORD_W-1:0] earliest_d2;
  reg [RECORD_W-1:0] latest_d1;
  reg [RECORD_W-1:0] latest_d2;
  reg [         1:0] overflow_history;
  reg [         5:0] causes_next;
  reg [RECORD_W-1:0] first_previous;
  reg [RECORD_W-1:0] last_previous;
  reg [        31:0] corrected_previous;
  reg [        31:0] uncorrected_previous;
  reg [        31:0] other_previous;
  reg                overflow_previous;

  always @(posedge clk) begin
    settled_reg <= rst ? 2'd0 : (settled_reg == 2'd3) ? 2'd3 : settled_reg + 2'd1;
    clear_history <= {clear_history[0], clear};
    corrected_history <= {corrected_history[2*SUM_W-1:0], corrected_in};
    uncorrected_history <= {uncorrected_history[2*SUM_W-1:0], uncorrected_in};
    other_history <= {other_history[2*SUM_W-1:0], other_in};
    first_taken_history <= {first_taken_history[0], any_in && first_open};
    last_taken_history <= {last_taken_history[0], any_in};
    earliest_d1 <= earliest_in;
    earliest_d2 <= earliest_d1;
    latest_d1 <= latest_in;
    latest_d2 <= latest_d1;
    overflow_history <= {overflow_history[0], overflow_in};
    causes_next <= {
      corrected_seen, uncorrectable_seen, fatal_seen, memory_seen, protocol_seen, overflow_in
    };
    first_previous <= {first_info, first_la, first_syndrome};
    last_previous <= {last_info, last_la, last_syndrome};
    corrected_previous <= count_corrected;
    uncorrected_previous <= count_uncorrected;
    other_previous <= count_other;
    overflow_previous <= overflow;
  end

  function automatic [31:0] counted(input [31:0] previous, input [SUM_W-1:0] added, input cleared);
    logic [32:0] sum;
    sum = {1'b0, previous} + 33'(added);
    if (cleared) counted = '0;
    else if (sum > {1'b0, COUNT_MAX}) counted = COUNT_MAX;
    else counted = sum[31:0];
  endfunction

  function automatic [RECORD_W-1:0] recorded(input [RECORD_W-1:0] previous, input taken,
                                             input [RECORD_W-1:0] record, input cleared);
    if (cleared) recorded = '0;
    else if (taken) recorded = record;
    else recorded = previous;
  endfunction

  wire ready = settled_reg == 2'd3;
  wire count_cleared = clear_history[0] || clear_history[1];

  // COUNTS
  a_count_corrected :
  assert property (@(posedge clk) disable iff (rst) ready |-> count_corrected == counted(
      corrected_previous, corrected_history[3*SUM_W-1-:SUM_W], count_cleared
  ));

  a_count_uncorrected :
  assert property (@(posedge clk) disable iff (rst) ready |-> count_uncorrected == counted(
      uncorrected_previous, uncorrected_history[3*SUM_W-1-:SUM_W], count_cleared
  ));

  a_count_other :
  assert property (@(posedge clk) disable iff (rst) ready |-> count_other == counted(
      other_previous, other_history[3*SUM_W-1-:SUM_W], count_cleared
  ));

  // RECORDS AND OVERFLOW
  a_first_record :
  assert property (@(posedge clk) disable iff (rst) ready |->
      {first_info, first_la, first_syndrome} == recorded(
      first_previous, first_taken_history[1], earliest_d2, clear_history[0]
  ));

  a_last_record :
  assert property (@(posedge clk) disable iff (rst) ready |->
      {last_info, last_la, last_syndrome} == recorded(
      last_previous, last_taken_history[1], latest_d2, clear_history[0]
  ));

  a_overflow :
  assert property (@(posedge clk) disable iff (rst) ready |->
      overflow == (!clear_history[0] && (overflow_previous || overflow_history[1])));

  // CAUSES
  // A clear never drops a cause. The overflow cause of a report that a clear in the next cycle
  // drops from the log is raised all the same.
  a_causes :
  assert property (@(posedge clk) disable iff (rst) ready |->
      {cause_corrected, cause_uncorrectable, cause_fatal, cause_memory, cause_protocol, cause_overflow}
      == causes_next);

  // RESET
  a_reset_empties :
  assert property (@(posedge clk) $past(
      rst
  ) === 1'b1 && rst ===
      1'b0 |-> {first_info, first_la, first_syndrome, last_info, last_la, last_syndrome} == '0 &&
      count_corrected == '0 && count_uncorrected == '0 && count_other == '0 && !overflow);

  // COVERAGE
  c_count_saturated :
  cover property (@(posedge clk) disable iff (rst) ready && count_other == COUNT_MAX &&
      other_previous == COUNT_MAX && other_history[3*SUM_W-1-:SUM_W] != '0);

  c_overflow_in_one_cycle :
  cover property (@(posedge clk) disable iff (rst) !severe_before && uncorrected_in > 1);

endmodule

bind dmsc_error_log dmsc_error_log_port_checker #(
    .SLICES(SLICES),
    .MEM_PORTS(MEM_PORTS),
    .HOSTS(HOSTS)
) u_port_checker (.*);
