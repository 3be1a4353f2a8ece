// Pending-write table with an address CAM and per-address write chains.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_mem_req_write_table #(
    parameter WRITE_TABLE  = `DMSC_CFG_WRITE_TABLE,
    parameter VICTIM_LINES = `DMSC_CFG_VICTIM_LINES
) (
    input clk,
    input rst,

    // ALLOCATE
    input                                                        alloc_valid,
    input  [                                     `DMSC_LA_W-1:0] alloc_la,
    input  [((VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1)-1:0] alloc_slot,
    input                                                        alloc_full,
    output [  ((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] alloc_index,

    // READ LOOKUP
    input  [                                   `DMSC_LA_W-1:0] lookup_la,
    output                                                     lookup_blocked,
    output [((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] lookup_wait_index,

    // ISSUE
    input                                                        issue_enable,
    output                                                       issue_valid,
    output [  ((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] issue_index,
    output [((VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1)-1:0] issue_slot,
    output [                                     `DMSC_LA_W-1:0] issue_la,

    // FREE ON WRITE RESPONSE
    input                                                      free_valid,
    input  [((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] free_index,
    output [                                   `DMSC_LA_W-1:0] free_la,
    output                                                     free_full,

    // OCCUPANCY FOR MAINTENANCE DRAINS
    output [WRITE_TABLE-1:0] busy
);

  localparam ENTRIES = WRITE_TABLE;
  localparam INDEX_W = (WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1;
  localparam SLOT_W = (VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1;
  localparam LA_W = `DMSC_LA_W;

  // ENTRIES
  // An entry is valid from the victim's arrival to its write response. The newest entry
  // of each address is the tail, and an entry behind another one waits until its
  // predecessor is freed, so at most one write per address is issued at a time.
  reg  [ENTRIES-1:0] valid_reg;
  reg  [ENTRIES-1:0] issued_reg;
  reg  [ENTRIES-1:0] waiting_reg;
  reg  [ENTRIES-1:0] tail_reg;
  reg  [ENTRIES-1:0] full_reg;
  reg  [   LA_W-1:0] la_reg                                                           [0:ENTRIES-1];
  reg  [ SLOT_W-1:0] slot_reg                                                         [0:ENTRIES-1];
  reg  [INDEX_W-1:0] predecessor_reg                                                  [0:ENTRIES-1];

  // ADDRESS COMPARE
  // A tail freed in this cycle no longer counts, since nothing older for its address is
  // left behind it.
  wire [ENTRIES-1:0] free_select = {{(ENTRIES - 1) {1'b0}}, free_valid} << free_index;
  wire [ENTRIES-1:0] alloc_match;
  wire [ENTRIES-1:0] lookup_match;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_compare
      wire live_tail = valid_reg[entry] & tail_reg[entry] & ~free_select[entry];
      assign alloc_match[entry]  = live_tail & (la_reg[entry] == alloc_la);
      assign lookup_match[entry] = live_tail & (la_reg[entry] == lookup_la);
    end
  endgenerate

  // FREE ENTRY
  wire [INDEX_W-1:0] free_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               free_entry_found;  // always set by the reservation count
  /* verilator lint_on UNUSEDSIGNAL */

  dmsc_priority_encode #(
      .N(ENTRIES)
  ) u_free_entry (
      .request(~valid_reg),
      .index  (free_entry),
      .found  (free_entry_found)
  );

  assign alloc_index = free_entry;

  wire [INDEX_W-1:0] alloc_predecessor;
  wire               alloc_waits;

  dmsc_priority_encode #(
      .N(ENTRIES)
  ) u_alloc_predecessor (
      .request(alloc_match),
      .index  (alloc_predecessor),
      .found  (alloc_waits)
  );

  // READ LOOKUP
  // No write arrives for an address while a read of it is outstanding, so the read under
  // lookup needs no compare against this cycle's allocation.
  dmsc_priority_encode #(
      .N(ENTRIES)
  ) u_lookup_tail (
      .request(lookup_match),
      .index  (lookup_wait_index),
      .found  (lookup_blocked)
  );

  // ISSUE SELECT
  // The pick is registered a cycle before its issue, so the round-robin search and the
  // slot and address read fall in different cycles. A picked entry cannot change before
  // it fires, since only issued entries are freed and only free entries are allocated.
  reg                pick_valid_reg;
  reg  [INDEX_W-1:0] pick_index_reg;
  wire [ENTRIES-1:0] pick_select = {{(ENTRIES - 1) {1'b0}}, pick_valid_reg} << pick_index_reg;
  wire [ENTRIES-1:0] issue_request = valid_reg & ~issued_reg & ~waiting_reg & ~pick_select;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRIES-1:0] issue_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] grant_index;
  wire               grant_valid;
  wire               pick_load = ~pick_valid_reg | issue_enable;
  wire               issue_fire = pick_valid_reg & issue_enable;

  dmsc_rr_arbiter #(
      .N(ENTRIES)
  ) u_issue_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (issue_request),
      .advance    (pick_load),
      .grant      (issue_grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
    end else if (pick_load) begin
      pick_valid_reg <= grant_valid;
    end
  end

  always @(posedge clk) begin
    if (pick_load && grant_valid) begin
      pick_index_reg <= grant_index;
    end
  end

  assign issue_valid = pick_valid_reg;
  assign issue_index = pick_index_reg;

  assign issue_slot = slot_reg[issue_index];
  assign issue_la   = la_reg[issue_index];
  assign free_la    = la_reg[free_index];
  assign free_full  = full_reg[free_index];

  // CONTROL
  integer index;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {ENTRIES{1'b0}};
      issued_reg  <= {ENTRIES{1'b0}};
      waiting_reg <= {ENTRIES{1'b0}};
      tail_reg    <= {ENTRIES{1'b0}};
    end else begin
      for (index = 0; index < ENTRIES; index = index + 1) begin
        if (free_select[index]) begin
          valid_reg[index] <= 1'b0;
          tail_reg[index]  <= 1'b0;
        end else if (alloc_valid && alloc_match[index]) begin
          tail_reg[index] <= 1'b0;
        end

        if (waiting_reg[index] && free_valid && predecessor_reg[index] == free_index) begin
          waiting_reg[index] <= 1'b0;
        end

        if (issue_fire && issue_index == index[INDEX_W-1:0]) begin
          issued_reg[index] <= 1'b1;
        end
      end

      if (alloc_valid) begin
        valid_reg[free_entry]   <= 1'b1;
        issued_reg[free_entry]  <= 1'b0;
        waiting_reg[free_entry] <= alloc_waits;
        tail_reg[free_entry]    <= 1'b1;
      end
    end
  end

  // PAYLOAD
  always @(posedge clk) begin
    if (alloc_valid) begin
      full_reg[free_entry]        <= alloc_full;
      la_reg[free_entry]          <= alloc_la;
      slot_reg[free_entry]        <= alloc_slot;
      predecessor_reg[free_entry] <= alloc_predecessor;
    end
  end

  assign busy = valid_reg;

endmodule
