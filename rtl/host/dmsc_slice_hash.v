// Line address to slice index, interleaved one line at a time.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_slice_hash #(
    parameter SLICES = `DMSC_CFG_SLICES
) (
    // verilator lint_off UNUSEDSIGNAL
    input  [      `DMSC_LA_W-1:0] la,    // unused with one slice
    // verilator lint_on UNUSEDSIGNAL
    output [`DMSC_SLICE_ID_W-1:0] slice
);

  localparam LA_W = `DMSC_LA_W;
  localparam SLICE_W = `DMSC_SLICE_ID_W;
  localparam SLICE_BITS = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam POWER_OF_TWO = ((SLICES & (SLICES - 1)) == 0);
  localparam RESIDUE_FOLD_W = 8;
  localparam RESIDUES = 1 << RESIDUE_FOLD_W;
  localparam integer GROUP_ONES = (1 << SLICE_BITS) - 1;
  localparam [SLICE_W-1:0] GROUP_MASK = GROUP_ONES[SLICE_W-1:0];

  // XOR of the address taken SLICE_BITS at a time from bit 0, the last group zero-padded
  function [SLICE_W-1:0] xor_fold;
    input [LA_W-1:0] line;
    reg [LA_W+SLICE_W-1:0] rest;
    integer group;
    begin
      xor_fold = {SLICE_W{1'b0}};
      rest = {{SLICE_W{1'b0}}, line};
      for (group = 0; group * SLICE_BITS < LA_W; group = group + 1) begin
        xor_fold = xor_fold ^ (rest[SLICE_W-1:0] & GROUP_MASK);
        rest = rest >> SLICE_BITS;
      end
    end
  endfunction

  // Residue of every 8-bit fold modulo SLICES. The table is filled by counting at elaboration,
  // so synthesis sees a constant and builds no divider.
  function [RESIDUES*SLICE_W-1:0] residue_table;
    input integer count;
    integer index;
    integer residue;
    begin
      residue_table = {(RESIDUES * SLICE_W) {1'b0}};
      residue = 0;
      for (index = 0; index < RESIDUES; index = index + 1) begin
        residue_table[index*SLICE_W+:SLICE_W] = residue[SLICE_W-1:0];
        residue = (residue == count - 1) ? 0 : residue + 1;
      end
    end
  endfunction

  localparam [RESIDUES*SLICE_W-1:0] RESIDUE_TABLE = residue_table(SLICES);

  generate
    if (SLICES == 1) begin : g_one
      assign slice = {SLICE_W{1'b0}};
    end else if (POWER_OF_TWO) begin : g_power
      // Every aligned run of SLICES lines, at any power-of-two stride, meets every slice once.
      assign slice = xor_fold(la);
    end else begin : g_residue
      wire [RESIDUE_FOLD_W-1:0] byte_fold = la[7:0] ^ la[15:8] ^ la[23:16] ^ la[31:24] ^
          la[39:32] ^ {6'b0, la[41:40]};

      assign slice = RESIDUE_TABLE[byte_fold*SLICE_W+:SLICE_W];
    end
  endgenerate

endmodule
