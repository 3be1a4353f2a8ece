// Victim line store in two one-read one-write halves with a slot free list.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_mem_req_victim_buffer #(
    parameter VICTIM_LINES = `DMSC_CFG_VICTIM_LINES
) (
    input clk,
    input rst,

    // WRITE INTO A FREE SLOT
    input                                                        write_valid,
    input  [                                   `DMSC_LINE_W-1:0] write_data,
    input  [                              `DMSC_LINE_MASK_W-1:0] write_strb,
    input  [                               `DMSC_LINE_WORDS-1:0] write_poison,
    output [((VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1)-1:0] write_slot,

    // READ, DATA IN THE NEXT CYCLE
    input                                                        read_enable,
    input  [((VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1)-1:0] read_slot,
    output [                                   `DMSC_LINE_W-1:0] read_data,
    output [                              `DMSC_LINE_MASK_W-1:0] read_strb,
    output [                               `DMSC_LINE_WORDS-1:0] read_poison,

    // RELEASE
    input                                                       free_valid,
    input [((VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1)-1:0] free_slot
);

  localparam HALF_DATA_W = `DMSC_BEAT_W;
  localparam HALF_MASK_W = `DMSC_BEAT_MASK_W;
  localparam HALF_WORDS = `DMSC_BEAT_WORDS;
  localparam HALF_W = HALF_WORDS + HALF_MASK_W + HALF_DATA_W;

  // SLOT FREE LIST
  reg  [VICTIM_LINES-1:0] used_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    slot_found;  // always set by the reservation count
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_priority_encode #(
      .N(VICTIM_LINES)
  ) u_free_slot (
      .request(~used_reg),
      .index  (write_slot),
      .found  (slot_found)
  );

  wire [VICTIM_LINES-1:0] write_select;
  wire [VICTIM_LINES-1:0] free_select;

  dmsc_decode #(
      .N(VICTIM_LINES)
  ) u_write_select (
      .valid (write_valid),
      .index (write_slot),
      .select(write_select)
  );

  dmsc_decode #(
      .N(VICTIM_LINES)
  ) u_free_select (
      .valid (free_valid),
      .index (free_slot),
      .select(free_select)
  );

  always @(posedge clk) begin
    if (rst) begin
      used_reg <= {VICTIM_LINES{1'b0}};
    end else begin
      used_reg <= (used_reg | write_select) & ~free_select;
    end
  end

  // HALVES
  wire [HALF_W-1:0] low_write = {
    write_poison[HALF_WORDS-1:0], write_strb[HALF_MASK_W-1:0], write_data[HALF_DATA_W-1:0]
  };
  wire [HALF_W-1:0] high_write = {
    write_poison[2*HALF_WORDS-1:HALF_WORDS],
    write_strb[2*HALF_MASK_W-1:HALF_MASK_W],
    write_data[2*HALF_DATA_W-1:HALF_DATA_W]
  };
  wire [HALF_W-1:0] low_read;
  wire [HALF_W-1:0] high_read;

  dmsc_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(VICTIM_LINES)
  ) u_low_half (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_slot),
      .read_data    (low_read),
      .write_enable (write_valid),
      .write_address(write_slot),
      .write_data   (low_write)
  );

  dmsc_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(VICTIM_LINES)
  ) u_high_half (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_slot),
      .read_data    (high_read),
      .write_enable (write_valid),
      .write_address(write_slot),
      .write_data   (high_write)
  );

  assign read_data   = {high_read[HALF_DATA_W-1:0], low_read[HALF_DATA_W-1:0]};
  assign read_strb   = {high_read[HALF_DATA_W+:HALF_MASK_W], low_read[HALF_DATA_W+:HALF_MASK_W]};
  assign read_poison = {high_read[HALF_W-1-:HALF_WORDS], low_read[HALF_W-1-:HALF_WORDS]};

endmodule
