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

    // WHOLE-LINE HOST WRITE
    input                  whole_valid,
    input [`DMSC_LA_W-1:0] whole_la,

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

  reg [ENTRIES-1:0] valid_reg;
  reg [   LA_W-1:0] la_reg          [0:ENTRIES-1];
  reg               overflow_reg;

  // UPDATE STAGE
  // The update is applied one cycle after it arrives, which keeps the write table read that
  // supplies its address off the table compare. Lookups see a staged add and ignore an entry
  // that a staged clear removes, so they answer as if the update had been applied at once.
  reg               stage_add_reg;
  reg               stage_clear_reg;
  reg [   LA_W-1:0] stage_la_reg;
  reg               stage_whole_reg;
  reg [   LA_W-1:0] whole_la_reg;

  always @(posedge clk) begin
    if (rst || release_all) begin
      stage_add_reg   <= 1'b0;
      stage_clear_reg <= 1'b0;
      stage_whole_reg <= 1'b0;
    end else begin
      stage_add_reg   <= add_valid;
      stage_clear_reg <= clear_valid;
      stage_whole_reg <= whole_valid;
    end
  end

  always @(posedge clk) begin
    if (add_valid || clear_valid) begin
      stage_la_reg <= update_la;
    end
    if (whole_valid) begin
      whole_la_reg <= whole_la;
    end
  end

  // A failure staged beside a host's whole-line write of its line belongs to an older write,
  // because the host's write is in the cache before any later write of the line leaves it.
  wire add_overtaken = stage_whole_reg & (whole_la_reg == stage_la_reg);
  wire stage_add = stage_add_reg & ~add_overtaken;

  // COMPARE
  wire [ENTRIES-1:0] update_match;
  wire [ENTRIES-1:0] whole_match;
  wire [ENTRIES-1:0] clear_select = (stage_clear_reg ? update_match : {ENTRIES{1'b0}}) |
      (stage_whole_reg ? whole_match : {ENTRIES{1'b0}});
  wire [ENTRIES-1:0] lookup_match;
  wire [ENTRIES-1:0] hit_match;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_compare
      assign update_match[entry] = valid_reg[entry] & (la_reg[entry] == stage_la_reg);
      assign whole_match[entry] = valid_reg[entry] & (la_reg[entry] == whole_la_reg);
      assign lookup_match[entry] = valid_reg[entry] & ~clear_select[entry] &
          (la_reg[entry] == lookup_la);
      assign hit_match[entry] = valid_reg[entry] & ~clear_select[entry] & (la_reg[entry] == hit_la);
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
  wire insert = stage_add & ~(|update_match) & free_found;
  wire spill = stage_add & ~(|update_match) & ~free_found;
  wire [ENTRIES-1:0] insert_select;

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
      la_reg[free_entry] <= stage_la_reg;
    end
  end

  wire stage_lookup = stage_add & (stage_la_reg == lookup_la);
  wire stage_hit = stage_add & (stage_la_reg == hit_la);

  assign lookup_poison = overflow_reg | spill | (|lookup_match) | stage_lookup;
  assign overflow = overflow_reg;

  // A line flushed to memory stays cached after its write fails, so hits are checked too.
  assign hit_failed = (|hit_match) | stage_hit;

endmodule
