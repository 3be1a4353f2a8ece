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
    input  [                                  WRITE_TABLE-1:0] free_select,  // free_index one-hot
    output [                                   `DMSC_LA_W-1:0] free_la,
    output                                                     free_full,
    output                                                     free_stale,

    // WHOLE-LINE HOST WRITE
    input                  supersede_valid,
    input [`DMSC_LA_W-1:0] supersede_la,

    // OCCUPANCY FOR MAINTENANCE DRAINS
    output [WRITE_TABLE-1:0] busy
);

  localparam ENTRIES = WRITE_TABLE;
  localparam INDEX_W = (WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1;
  localparam SLOT_W = (VICTIM_LINES > 1) ? $clog2(VICTIM_LINES) : 1;
  localparam LA_W = `DMSC_LA_W;

  // Kogge-Stone inclusive prefix OR, bit i is the OR of bits 0 to i
  function [ENTRIES-1:0] prefix_or;
    input [ENTRIES-1:0] value;
    integer level;
    begin
      prefix_or = value;
      for (level = 0; level < $clog2(ENTRIES); level = level + 1) begin
        prefix_or = prefix_or | (prefix_or << (1 << level));
      end
    end
  endfunction

  function [2*ENTRIES-1:0] prefix_or_double;
    input [2*ENTRIES-1:0] value;
    integer level;
    begin
      prefix_or_double = value;
      for (level = 0; level < $clog2(2 * ENTRIES); level = level + 1) begin
        prefix_or_double = prefix_or_double | (prefix_or_double << (1 << level));
      end
    end
  endfunction

  // Index of the set bit of a one-hot vector
  function [INDEX_W-1:0] index_of;
    input [ENTRIES-1:0] select;
    integer entry_index;
    begin
      index_of = {INDEX_W{1'b0}};
      for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
        if (select[entry_index]) begin
          index_of = index_of | entry_index[INDEX_W-1:0];
        end
      end
    end
  endfunction

  // ENTRIES
  // An entry is valid from the victim's arrival to its write response. The newest entry
  // of each address is the tail, and an entry behind another one waits until its
  // predecessor is freed, so at most one write per address is issued at a time.
  reg  [ENTRIES-1:0] valid_reg;
  reg  [ENTRIES-1:0] issued_reg;
  reg  [ENTRIES-1:0] waiting_reg;
  reg  [ENTRIES-1:0] tail_reg;
  reg  [ENTRIES-1:0] full_reg;
  reg  [ENTRIES-1:0] superseded_reg;
  reg  [   LA_W-1:0] la_reg          [0:ENTRIES-1];
  reg  [ SLOT_W-1:0] slot_reg        [0:ENTRIES-1];
  reg  [INDEX_W-1:0] predecessor_reg [0:ENTRIES-1];

  // ADDRESS COMPARE
  // A tail freed in this cycle no longer counts, since nothing older for its address is
  // left behind it.
  wire [ENTRIES-1:0] alloc_match;
  wire [ENTRIES-1:0] lookup_match;
  wire [ENTRIES-1:0] supersede_match;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_compare
      wire live_tail = valid_reg[entry] & tail_reg[entry] & ~free_select[entry];
      assign alloc_match[entry] = live_tail & (la_reg[entry] == alloc_la);
      assign lookup_match[entry] = live_tail & (la_reg[entry] == lookup_la);

      assign supersede_match[entry] = supersede_valid & valid_reg[entry] &
          (la_reg[entry] == supersede_la);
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
  // The round-robin grant is registered as a one-hot vector and becomes the pick a cycle
  // later, so the search, the index encode and the slot and address read fall in different
  // cycles. The pointer follows the registered grant, one cycle behind it, which is safe
  // because the held grant and the held pick are both kept out of the search. A held entry
  // cannot change before it fires, since only issued entries are freed and only free
  // entries are allocated.
  reg grant_valid_reg;
  reg [ENTRIES-1:0] grant_select_reg;
  reg [ENTRIES-1:0] mask_reg;  // entries after the last grant
  reg pick_valid_reg;
  reg [ENTRIES-1:0] pick_select_reg;
  reg [INDEX_W-1:0] pick_index_reg;
  wire pick_load = ~pick_valid_reg | issue_enable;
  wire grant_load = ~grant_valid_reg | pick_load;
  wire issue_fire = pick_valid_reg & issue_enable;

  // The entries after the pointer form the low half of the search and all entries the high
  // half, so the first request of the doubled vector is the round-robin winner.
  wire [  ENTRIES-1:0] issue_request = valid_reg & ~issued_reg & ~waiting_reg &
      ~pick_select_reg & ~grant_select_reg;
  wire [2*ENTRIES-1:0] search = {issue_request, issue_request & mask_reg};
  wire [2*ENTRIES-1:0] search_prefix = prefix_or_double(search);
  wire [2*ENTRIES-1:0] search_first = search & ~(search_prefix << 1);
  wire [ENTRIES-1:0] grant_select = search_first[ENTRIES-1:0] | search_first[2*ENTRIES-1:ENTRIES];
  wire grant_found = search_prefix[2*ENTRIES-1];
  wire [ENTRIES-1:0] grant_prefix = prefix_or(grant_select_reg);
  wire [ENTRIES-1:0] mask_next = grant_prefix << 1;

  always @(posedge clk) begin
    if (rst) begin
      grant_valid_reg  <= 1'b0;
      grant_select_reg <= {ENTRIES{1'b0}};
      mask_reg         <= {ENTRIES{1'b1}};
      pick_valid_reg   <= 1'b0;
      pick_select_reg  <= {ENTRIES{1'b0}};
      pick_index_reg   <= {INDEX_W{1'b0}};
    end else begin
      if (grant_load) begin
        grant_valid_reg  <= grant_found;
        grant_select_reg <= grant_select;
      end
      if (grant_valid_reg) begin
        mask_reg <= mask_next;
      end
      if (pick_load) begin
        pick_valid_reg  <= grant_valid_reg;
        pick_select_reg <= grant_select_reg;
        pick_index_reg  <= index_of(grant_select_reg);
      end
    end
  end

  assign issue_valid = pick_valid_reg;
  assign issue_index = pick_index_reg;

  assign issue_slot = slot_reg[issue_index];
  assign issue_la   = la_reg[issue_index];
  assign free_la    = la_reg[free_index];
  assign free_full  = full_reg[free_index];

  // SUPERSEDED WRITES
  // Every write of the line still in the table is older than a host's whole-line write, so
  // its failure no longer poisons the line. A write allocated in the same cycle is newer.
  assign free_stale = superseded_reg[free_index];

  // CONTROL
  integer index;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg      <= {ENTRIES{1'b0}};
      issued_reg     <= {ENTRIES{1'b0}};
      waiting_reg    <= {ENTRIES{1'b0}};
      tail_reg       <= {ENTRIES{1'b0}};
      superseded_reg <= {ENTRIES{1'b0}};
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

        if (supersede_match[index]) begin
          superseded_reg[index] <= 1'b1;
        end
      end

      if (alloc_valid) begin
        valid_reg[free_entry]      <= 1'b1;
        issued_reg[free_entry]     <= 1'b0;
        waiting_reg[free_entry]    <= alloc_waits;
        tail_reg[free_entry]       <= 1'b1;
        superseded_reg[free_entry] <= 1'b0;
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
