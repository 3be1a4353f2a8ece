// Memory port of a line address, the folded address scaled by the port count.
`include "dmsc_defs.vh"

module dmsc_mem_port_hash #(
    parameter MEM_PORTS = 8
) (
    input  [                               `DMSC_LA_W-1:0] la,
    output [((MEM_PORTS > 1) ? $clog2(MEM_PORTS) : 1)-1:0] port
);

  localparam PORT_W = (MEM_PORTS > 1) ? $clog2(MEM_PORTS) : 1;
  localparam PRODUCT_W = `DMSC_FOLD_W + 5;
  localparam [4:0] PORT_COUNT = MEM_PORTS[4:0];

  // FOLD
  wire [`DMSC_FOLD_W-1:0] fold_slice = la[15:0] ^ la[31:16] ^ {6'b0, la[41:32]};
  wire [`DMSC_FOLD_W-1:0] fold_port = {fold_slice[7:0], fold_slice[15:8]};

  // SCALE
  // The count is a constant, so the product is a few shifted adds and never a divider.
  // Only the bits up to the count's range survive the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   PRODUCT_W-1:0] product = {5'b0, fold_port} * {{(PRODUCT_W - 5) {1'b0}}, PORT_COUNT};
  /* verilator lint_on UNUSEDSIGNAL */

  assign port = product[`DMSC_FOLD_W+:PORT_W];

endmodule
