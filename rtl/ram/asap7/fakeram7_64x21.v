// Simulation model of the ASAP7 fakeram7_64x21 single-port macro.
module fakeram7_64x21 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 5:0] addr_in,
    input  [20:0] wd_in,
    output [20:0] rd_out
);

  // The platform gives no read-output behaviour for idle cycles. We assume the output
  // latch holds its last read word while ce_in is low and during a write.
  reg [20:0] memory[0:63];
  reg [20:0] read_data_reg;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end else begin
        read_data_reg <= memory[addr_in];
      end
    end
  end

  assign rd_out = read_data_reg;

endmodule
