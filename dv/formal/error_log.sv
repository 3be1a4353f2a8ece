// Proof harness for the error log's counts, records, overflow and causes, read at its ports.
`include "dmsc_defs.vh"

module error_log_proof #(
    parameter SLICES = 2,
    parameter MEM_PORTS = 1,
    parameter HOSTS = 2,
    parameter GROUP = 0  // 1 counts, 2 records and overflow, 3 causes, 0 all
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
    input                                              reg_error
);

  localparam CHANNELS = `DMSC_ERROR_CHANNELS;
  localparam LA_W = `DMSC_LA_W;
  localparam RECORD_W = 32 + LA_W + 8;
  localparam COUNT_W = `DMSC_HOST_ERRORS_W;
  localparam REPORTS = SLICES * CHANNELS + 2 * MEM_PORTS + HOSTS + 1;
  localparam SUM_W = $clog2(REPORTS + 2 * SLICES + ((1 << COUNT_W) - 2) * HOSTS + 1);
  localparam CAUSES = 6;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  wire [      31:0] first_info;
  wire [LA_W - 1:0] first_la;
  wire [       7:0] first_syndrome;
  wire [      31:0] last_info;
  wire [LA_W - 1:0] last_la;
  wire [       7:0] last_syndrome;
  wire [      31:0] count_corrected;
  wire [      31:0] count_uncorrected;
  wire [      31:0] count_other;
  wire              overflow;
  wire [CAUSES-1:0] causes;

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
      .cause_corrected     (causes[5]),
      .cause_uncorrectable (causes[4]),
      .cause_fatal         (causes[3]),
      .cause_memory        (causes[2]),
      .cause_protocol      (causes[1]),
      .cause_overflow      (causes[0])
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // REPORTS OF ONE CYCLE, IN LOG ORDER
  reg [   SUM_W-1:0] corrected_in;
  reg [   SUM_W-1:0] uncorrected_in;
  reg [   SUM_W-1:0] other_in;
  reg                any_in;
  reg [RECORD_W-1:0] earliest_in;
  reg [RECORD_W-1:0] latest_in;
  reg [  CAUSES-1:0] seen_in;  // every cause but overflow, in the order of causes
  reg [RECORD_W-1:0] record;

  always @* begin
    corrected_in = '0;
    uncorrected_in = '0;
    other_in = '0;
    any_in = 1'b0;
    earliest_in = '0;
    latest_in = '0;
    seen_in = '0;
    record = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (slice_error_valid[slice*CHANNELS+channel]) begin
          record = {
            slice_error_set[(slice*CHANNELS+channel)*16+:16],
            4'd0,
            slice_error_way[(slice*CHANNELS+channel)*4+:4],
            4'(slice),
            slice_error_type[(slice*CHANNELS+channel)*4+:4],
            slice_error_la[(slice*CHANNELS+channel)*LA_W+:LA_W],
            slice_error_syndrome[(slice*CHANNELS+channel)*8+:8]
          };
          if (!any_in) earliest_in = record;
          latest_in = record;
          any_in = 1'b1;
          case (slice_error_type[(slice*CHANNELS+channel)*4+:4])
            4'd1, 4'd2, 4'd3: begin
              corrected_in = corrected_in + 1'b1;
              seen_in[5]   = 1'b1;
            end
            4'd4: begin
              uncorrected_in = uncorrected_in + 1'b1;
              seen_in[3] = 1'b1;
            end
            4'd5, 4'd6, 4'd7: begin
              uncorrected_in = uncorrected_in + 1'b1;
              seen_in[4] = 1'b1;
            end
            4'd10: begin
              // a protocol channel report counts its syndrome's 1 to 3 errors
              if (channel == CHANNELS - 1 &&
                  slice_error_syndrome[(slice*CHANNELS+channel)*8+:2] > 2'd1) begin
                other_in = other_in + SUM_W'(slice_error_syndrome[(slice*CHANNELS+channel)*8+:2]);
              end else begin
                other_in = other_in + 1'b1;
              end
              seen_in[1] = 1'b1;
            end
            default: other_in = other_in + 1'b1;
          endcase
        end
      end
    end
    for (int port = 0; port < MEM_PORTS; port++) begin
      if (mem_error_read[port]) begin
        record = {
          16'd0,
          3'd0,
          mem_error_prefetch[port],
          4'd0,
          4'(port),
          4'd8,
          mem_error_la[port*LA_W+:LA_W],
          8'd0
        };
        if (!any_in) earliest_in = record;
        latest_in = record;
        any_in = 1'b1;
        other_in = other_in + 1'b1;
        seen_in[2] = 1'b1;
      end
      if (mem_error_write[port]) begin
        record = {16'd0, 8'd0, 4'(port), 4'd9, mem_error_la[port*LA_W+:LA_W], 8'd0};
        if (!any_in) earliest_in = record;
        latest_in = record;
        any_in = 1'b1;
        other_in = other_in + 1'b1;
        seen_in[2] = 1'b1;
      end
    end
    for (int host = 0; host < HOSTS; host++) begin
      if (host_error_valid[host]) begin
        record = {
          16'(host),
          12'd0,
          4'd10,
          host_error_la[host*LA_W+:LA_W],
          8'({host_error_count[host*COUNT_W+:COUNT_W], host_error_cause[host*4+:4]})
        };
        if (!any_in) earliest_in = record;
        latest_in = record;
        any_in = 1'b1;
        // a host report counts its errors, and one when it carries none
        if (host_error_count[host*COUNT_W+:COUNT_W] == '0) begin
          other_in = other_in + 1'b1;
        end else begin
          other_in = other_in + SUM_W'(host_error_count[host*COUNT_W+:COUNT_W]);
        end
        seen_in[1] = 1'b1;
      end
    end
    if (reg_error) begin
      record = {16'hFFFF, 12'd0, 4'd10, {LA_W{1'b0}}, 8'd0};
      if (!any_in) earliest_in = record;
      latest_in = record;
      any_in = 1'b1;
      other_in = other_in + 1'b1;
      seen_in[1] = 1'b1;
    end
  end

  // LOG STATE SINCE THE LAST CLEAR
  // A clear drops the reports of the cycles before it and keeps those of its own cycle.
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
  // The register block reads the outputs as they stand, so they keep the register timing:
  // a cause one cycle after its report, the records and overflow two, the counts three.
  reg [         1:0] settled_reg;  // cycles out of reset, up to 3
  reg [         1:0] clear_pipe;
  reg [ 3*SUM_W-1:0] corrected_pipe;
  reg [ 3*SUM_W-1:0] uncorrected_pipe;
  reg [ 3*SUM_W-1:0] other_pipe;
  reg [         1:0] first_taken_pipe;
  reg [         1:0] last_taken_pipe;
  reg [RECORD_W-1:0] earliest_d1;
  reg [RECORD_W-1:0] earliest_d2;
  reg [RECORD_W-1:0] latest_d1;
  reg [RECORD_W-1:0] latest_d2;
  reg [         1:0] overflow_pipe;
  reg [  CAUSES-1:0] causes_next;  // kept by a clear in the next cycle
  reg [RECORD_W-1:0] first_prev;
  reg [RECORD_W-1:0] last_prev;
  reg [        31:0] corrected_prev;
  reg [        31:0] uncorrected_prev;
  reg [        31:0] other_prev;
  reg                overflow_prev;

  always @(posedge clk) begin
    settled_reg <= rst ? 2'd0 : (settled_reg == 2'd3) ? 2'd3 : settled_reg + 2'd1;
    clear_pipe <= {clear_pipe[0], clear};
    corrected_pipe <= {corrected_pipe[2*SUM_W-1:0], corrected_in};
    uncorrected_pipe <= {uncorrected_pipe[2*SUM_W-1:0], uncorrected_in};
    other_pipe <= {other_pipe[2*SUM_W-1:0], other_in};
    first_taken_pipe <= {first_taken_pipe[0], any_in && first_open};
    last_taken_pipe <= {last_taken_pipe[0], any_in};
    earliest_d1 <= earliest_in;
    earliest_d2 <= earliest_d1;
    latest_d1 <= latest_in;
    latest_d2 <= latest_d1;
    overflow_pipe <= {overflow_pipe[0], overflow_in};
    causes_next <= seen_in | {5'd0, overflow_in};
    first_prev <= {first_info, first_la, first_syndrome};
    last_prev <= {last_info, last_la, last_syndrome};
    corrected_prev <= count_corrected;
    uncorrected_prev <= count_uncorrected;
    other_prev <= count_other;
    overflow_prev <= overflow;
  end

  function automatic [31:0] counted(input [31:0] previous, input [SUM_W-1:0] added, input cleared);
    logic [32:0] sum;
    sum = {1'b0, previous} + 33'(added);
    if (cleared) counted = '0;
    else if (sum > {1'b0, COUNT_MAX}) counted = COUNT_MAX;
    else counted = sum[31:0];
  endfunction

  // PROPERTIES
  wire count_cleared = clear_pipe[0] || clear_pipe[1];
  wire ready = settled_reg == 2'd3 && !rst;

  always @(posedge clk) begin
    if (ready && (GROUP == 0 || GROUP == 1)) begin
      a_count_corrected :
      assert (count_corrected == counted(
          corrected_prev, corrected_pipe[3*SUM_W-1-:SUM_W], count_cleared
      ));
      a_count_uncorrected :
      assert (count_uncorrected == counted(
          uncorrected_prev, uncorrected_pipe[3*SUM_W-1-:SUM_W], count_cleared
      ));
      a_count_other :
      assert (count_other == counted(other_prev, other_pipe[3*SUM_W-1-:SUM_W], count_cleared));
    end
    if (ready && (GROUP == 0 || GROUP == 2)) begin
      a_first_record :
      assert ({first_info, first_la, first_syndrome} ==
              (clear_pipe[0] ? '0 : first_taken_pipe[1] ? earliest_d2 : first_prev));
      a_last_record :
      assert ({last_info, last_la, last_syndrome} ==
              (clear_pipe[0] ? '0 : last_taken_pipe[1] ? latest_d2 : last_prev));
      a_overflow : assert (overflow == (!clear_pipe[0] && (overflow_prev || overflow_pipe[1])));
    end
    if (ready && (GROUP == 0 || GROUP == 3)) begin
      a_causes : assert (causes == causes_next);
    end
  end

endmodule
