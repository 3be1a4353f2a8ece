// Simulation model of the ASAP7 fakeregfile_64x64 one-read one-write macro.
module fakeregfile_64x64 (
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  // A read and a write of one address on the same edge return the old word. The output
  // is assumed to hold while ren_in is low.
  reg [63:0] memory[0:63];
  reg [63:0] read_data_reg;

  always @(posedge rclk) begin
    if (ren_in) begin
      read_data_reg <= memory[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  assign rdata_out = read_data_reg;

endmodule
