// Reports every directory way written by the tag pipeline to the testbench.
`include "dmsc_defs.vh"

module dmsc_directory_monitor #(
    parameter HOSTS    = 16,
    parameter POINTERS = 4,
    parameter SLICES   = 8,
    parameter DIR_WAYS = 8,
    parameter DIR_SETS = 4096
) (
    input clk,
    input rst,
    input [`DMSC_SLICE_ID_W-1:0] slice_index,
    input write_dir,
    input [$clog2(DIR_SETS)-1:0] write_dir_set,
    input [DIR_WAYS-1:0] write_dir_keep,
    input [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] write_dir_state,
    input [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] write_dir_pointers,
    input [DIR_WAYS*`DMSC_TAG_W(SLICES, DIR_SETS)-1:0] write_dir_tag
);

  import "DPI-C" function void dmsc_monitor_dir_write(
    input string where,
    input int set,
    input int way,
    input longint unsigned la,
    input int state,
    input longint unsigned holders
  );

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam SLOT_W = HOST_W + 1;
  localparam VECTOR_MODE = (POINTERS >= HOSTS);
  localparam POINTER_W = VECTOR_MODE ? HOSTS : POINTERS * SLOT_W;
  localparam SET_LSB = `DMSC_SET_LSB(SLICES);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam DTAG_W = `DMSC_TAG_W(SLICES, DIR_SETS);
  localparam KEPT_W = `DMSC_TAG_SLICE_W(SLICES);  // slice bits kept in the tag
  localparam STATE_W = `DMSC_DIR_STATE_W;

  // Line address of a directory entry: the tag holds the bits above the set, then any slice
  // bits kept below it. Slice bits left out are the slice index XOR the groups above them.
  function automatic longint unsigned line_of(logic [DTAG_W-1:0] tag, logic [DSET_W-1:0] set);
    longint unsigned upper;
    longint unsigned slice_bits;
    longint unsigned key;
    upper = longint'(tag) >> KEPT_W;
    slice_bits = longint'(tag) & ((longint'(1) << KEPT_W) - 1);
    if (KEPT_W == 0 && SET_LSB > 0) begin
      key = (upper << DSET_W) | longint'(set);
      slice_bits = longint'(slice_index);
      for (int lsb = 0; lsb < `DMSC_LA_W; lsb += SET_LSB) begin
        slice_bits ^= (key >> lsb) & ((longint'(1) << SET_LSB) - 1);
      end
    end
    return (upper << (SET_LSB + DSET_W)) | (longint'(set) << SET_LSB) | slice_bits;
  endfunction

  // HOLDERS OF AN ENTRY
  function automatic longint unsigned holders_of(logic [STATE_W-1:0] state,
                                                 logic [POINTER_W-1:0] pointers);
    longint unsigned holders;
    holders = 0;
    if (state == `DMSC_DIR_SHARED || state == `DMSC_DIR_EXCLUSIVE) begin
      if (VECTOR_MODE) begin
        for (int host = 0; host < HOSTS; host++) begin
          if (pointers[host]) holders |= longint'(1) << host;
        end
      end else begin
        for (int slot = 0; slot < POINTERS; slot++) begin
          logic [SLOT_W-1:0] entry;
          entry = pointers[slot*SLOT_W+:SLOT_W];
          if (entry[HOST_W]) holders |= longint'(1) << entry[HOST_W-1:0];
        end
      end
    end
    return holders;
  endfunction

  // DELAYED REPORT
  // The write is reported one edge late, so that it and the trackers' covered hosts, which
  // are sampled from registers, describe the state after the same edge.
  logic                           pending_reg;
  logic  [            DSET_W-1:0] set_reg;
  logic  [          DIR_WAYS-1:0] keep_reg;
  logic  [  DIR_WAYS*STATE_W-1:0] state_reg;
  logic  [DIR_WAYS*POINTER_W-1:0] pointers_reg;
  logic  [   DIR_WAYS*DTAG_W-1:0] tag_reg;
  string                          where;

  // The slice instance, three levels up from this monitor
  function automatic string slice_path(string path);
    int levels;
    levels = 0;
    for (int index = path.len() - 1; index > 0; index--) begin
      if (path.getc(index) == "." && ++levels == 3) return path.substr(0, index - 1);
    end
    return path;
  endfunction

  initial where = slice_path($sformatf("%m"));

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
    end else begin
      if (pending_reg) begin
        for (int way = 0; way < DIR_WAYS; way++) begin
          if (!keep_reg[way]) begin
            longint unsigned la;
            logic [STATE_W-1:0] state;
            longint unsigned holders;
            la = line_of(tag_reg[way*DTAG_W+:DTAG_W], set_reg);
            state = state_reg[way*STATE_W+:STATE_W];
            holders = holders_of(state, pointers_reg[way*POINTER_W+:POINTER_W]);
            dmsc_monitor_dir_write(where, int'(set_reg), way, la, int'(state), holders);
          end
        end
      end
      pending_reg  <= write_dir;
      set_reg      <= write_dir_set;
      keep_reg     <= write_dir_keep;
      state_reg    <= write_dir_state;
      pointers_reg <= write_dir_pointers;
      tag_reg      <= write_dir_tag;
    end
  end

endmodule

bind dmsc_tag_arrays dmsc_directory_monitor #(
    .HOSTS   (HOSTS),
    .POINTERS(POINTERS),
    .SLICES  (SLICES),
    .DIR_WAYS(DIR_WAYS),
    .DIR_SETS(DIR_SETS)
) u_directory_monitor (.*);
