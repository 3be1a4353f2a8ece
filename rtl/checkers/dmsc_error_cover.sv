// Cover points of the error log: every error type and class that reaches it.
`include "dmsc_defs.vh"

module dmsc_error_cover #(
    parameter HOSTS     = 16,
    parameter SLICES    = 8,
    parameter MEM_PORTS = 8
) (
    input                                     clk,
    input                                     rst,
    input [  SLICES*`DMSC_ERROR_CHANNELS-1:0] slice_error_valid,
    input [SLICES*`DMSC_ERROR_CHANNELS*4-1:0] slice_error_type,
    input [                    MEM_PORTS-1:0] mem_error_read,
    input [                    MEM_PORTS-1:0] mem_error_write,
    input [                        HOSTS-1:0] host_error_valid,
    input                                     reg_error,
    input                                     cause_corrected,
    input                                     cause_uncorrectable,
    input                                     cause_fatal,
    input                                     cause_memory,
    input                                     cause_protocol,
    input                                     cause_overflow
);

  localparam SOURCES = SLICES * `DMSC_ERROR_CHANNELS;

  // ERROR TYPES
  localparam [3:0] TYPE_TAG_CORRECTED = 4'd1;
  localparam [3:0] TYPE_DIRECTORY_CORRECTED = 4'd2;
  localparam [3:0] TYPE_DATA_CORRECTED = 4'd3;
  localparam [3:0] TYPE_TAG_ADDRESS = 4'd4;
  localparam [3:0] TYPE_STATE_UNCORRECTABLE = 4'd5;
  localparam [3:0] TYPE_DATA_CLEAN = 4'd6;
  localparam [3:0] TYPE_DATA_DIRTY = 4'd7;

  // REPORTS BY TYPE
  function automatic bit reported(input [SOURCES-1:0] valid, input [SOURCES*4-1:0] types,
                                  input [3:0] error_type);
    reported = 1'b0;
    for (int source = 0; source < SOURCES; source++) begin
      if (valid[source] && types[source*4+:4] == error_type) reported = 1'b1;
    end
  endfunction

  c_tag_corrected :
  cover property (@(posedge clk) disable iff (rst) reported(
      slice_error_valid, slice_error_type, TYPE_TAG_CORRECTED
  ));
  c_directory_corrected :
  cover property (@(posedge clk) disable iff (rst) reported(
      slice_error_valid, slice_error_type, TYPE_DIRECTORY_CORRECTED
  ));
  c_data_corrected :
  cover property (@(posedge clk) disable iff (rst) reported(
      slice_error_valid, slice_error_type, TYPE_DATA_CORRECTED
  ));
  c_tag_address_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) reported(
      slice_error_valid, slice_error_type, TYPE_TAG_ADDRESS
  ));
  c_state_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) reported(
      slice_error_valid, slice_error_type, TYPE_STATE_UNCORRECTABLE
  ));
  c_clean_data_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) reported(
      slice_error_valid, slice_error_type, TYPE_DATA_CLEAN
  ));
  c_dirty_data_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) reported(
      slice_error_valid, slice_error_type, TYPE_DATA_DIRTY
  ));
  c_memory_read :
  cover property (@(posedge clk) disable iff (rst) mem_error_read != '0);
  c_memory_write :
  cover property (@(posedge clk) disable iff (rst) mem_error_write != '0);
  c_host_protocol :
  cover property (@(posedge clk) disable iff (rst) host_error_valid != '0);
  c_register_protocol :
  cover property (@(posedge clk) disable iff (rst) reg_error);

  // CLASSES
  c_class_corrected :
  cover property (@(posedge clk) disable iff (rst) cause_corrected);
  c_class_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) cause_uncorrectable);
  c_class_fatal :
  cover property (@(posedge clk) disable iff (rst) cause_fatal);
  c_class_memory :
  cover property (@(posedge clk) disable iff (rst) cause_memory);
  c_class_protocol :
  cover property (@(posedge clk) disable iff (rst) cause_protocol);
  c_log_overflow :
  cover property (@(posedge clk) disable iff (rst) cause_overflow);

endmodule

bind dmsc_error_log dmsc_error_cover #(
    .HOSTS    (HOSTS),
    .SLICES   (SLICES),
    .MEM_PORTS(MEM_PORTS)
) u_cover (
    .clk                (clk),
    .rst                (rst),
    .slice_error_valid  (slice_error_valid),
    .slice_error_type   (slice_error_type),
    .mem_error_read     (mem_error_read),
    .mem_error_write    (mem_error_write),
    .host_error_valid   (host_error_valid),
    .reg_error          (reg_error),
    .cause_corrected    (cause_corrected),
    .cause_uncorrectable(cause_uncorrectable),
    .cause_fatal        (cause_fatal),
    .cause_memory       (cause_memory),
    .cause_protocol     (cause_protocol),
    .cause_overflow     (cause_overflow)
);
