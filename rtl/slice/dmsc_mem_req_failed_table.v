// Addresses whose memory write failed, read back as poison until rewritten in full.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_mem_req_failed_table #(
    parameter FAILED_TABLE = `DMSC_CFG_FAILED_TABLE
) (
    input clk,
    input rst,

    // UPDATE
    input                  add_valid,
    input                  clear_valid,
    input [`DMSC_LA_W-1:0] update_la,
    input                  release_all,

    // LOOKUP
    input  [`DMSC_LA_W-1:0] lookup_la,
    output                  lookup_poison,
    output                  overflow,

    // LOOKUP OF A CACHE HIT
    input  [`DMSC_LA_W-1:0] hit_la,
    output                  hit_failed
);

  localparam ENTRIES = FAILED_TABLE;
  localparam INDEX_W = (FAILED_TABLE > 1) ? $clog2(FAILED_TABLE) : 1;
  localparam LA_W = `DMSC_LA_W;

  reg  [ENTRIES-1:0] valid_reg;
  reg  [   LA_W-1:0] la_reg       [0:ENTRIES-1];
  reg                overflow_reg;

  // COMPARE
  wire [ENTRIES-1:0] update_match;
  wire [ENTRIES-1:0] lookup_match;
  wire [ENTRIES-1:0] hit_match;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_compare
      assign update_match[entry] = valid_reg[entry] & (la_reg[entry] == update_la);
      assign lookup_match[entry] = valid_reg[entry] & (la_reg[entry] == lookup_la);
      assign hit_match[entry] = valid_reg[entry] & (la_reg[entry] == hit_la);
    end
  endgenerate

  wire [INDEX_W-1:0] free_entry;
  wire               free_found;

  dmsc_priority_encode #(
      .N(ENTRIES)
  ) u_free_entry (
      .request(~valid_reg),
      .index  (free_entry),
      .found  (free_found)
  );

  // An address already present is not entered twice.
  wire insert = add_valid & ~(|update_match) & free_found;
  wire spill = add_valid & ~(|update_match) & ~free_found;
  wire [ENTRIES-1:0] insert_select;
  wire [ENTRIES-1:0] clear_select = clear_valid ? update_match : {ENTRIES{1'b0}};

  dmsc_decode #(
      .N(ENTRIES)
  ) u_insert_select (
      .valid (insert),
      .index (free_entry),
      .select(insert_select)
  );

  // UPDATE
  always @(posedge clk) begin
    if (rst || release_all) begin
      valid_reg    <= {ENTRIES{1'b0}};
      overflow_reg <= 1'b0;
    end else begin
      valid_reg <= (valid_reg | insert_select) & ~clear_select;
      if (spill) begin
        overflow_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (insert) begin
      la_reg[free_entry] <= update_la;
    end
  end

  assign lookup_poison = overflow_reg | (|lookup_match);
  assign overflow = overflow_reg;

  // A line flushed to memory stays cached after its write fails, so hits are checked too.
  assign hit_failed = |hit_match;

endmodule
