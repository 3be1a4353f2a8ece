// Line address to slice index by folded multiply.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module dmsc_slice_hash #(
    parameter SLICES = `DMSC_CFG_SLICES
) (
    input  [      `DMSC_LA_W-1:0] la,
    output [`DMSC_SLICE_ID_W-1:0] slice
);

  localparam PRODUCT_W = `DMSC_FOLD_W + `DMSC_SLICE_ID_W;
  localparam [`DMSC_SLICE_ID_W:0] FACTOR = SLICES[`DMSC_SLICE_ID_W:0];

  // FOLD
  wire [`DMSC_FOLD_W-1:0] fold = la[15:0] ^ la[31:16] ^ {6'b0, la[41:32]};

  // SCALE
  // The upper bits give floor(fold * SLICES / 65536), which stays below SLICES. The lower
  // bits are the fraction that the hash drops.
  // verilator lint_off UNUSEDSIGNAL
  wire [   PRODUCT_W-1:0] product = {{`DMSC_SLICE_ID_W{1'b0}}, fold} *
      {{(PRODUCT_W - `DMSC_SLICE_ID_W - 1) {1'b0}}, FACTOR};

  // verilator lint_on UNUSEDSIGNAL

  assign slice = product[`DMSC_FOLD_W+:`DMSC_SLICE_ID_W];

endmodule
