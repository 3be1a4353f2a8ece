// Memory side unit test top, one configuration per build chosen by parameters.
module tb #(
    parameter XBAR = 0,
    parameter SLICES = 8,
    parameter MEM_PORTS = 8,
    parameter AXI_READS = 128,
    parameter AXI_WRITES = 128,
    parameter SEED = 1
);

  bit  clk;
  wire done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  generate
    if (XBAR) begin : g_xbar
      tb_mem_xbar #(
          .SLICES   (SLICES),
          .MEM_PORTS(MEM_PORTS),
          .SEED     (SEED)
      ) u_test (
          .clk (clk),
          .done(done)
      );
    end else begin : g_axi_master
      tb_axi_master #(
          .SLICES    (SLICES),
          .AXI_READS (AXI_READS),
          .AXI_WRITES(AXI_WRITES),
          .SEED      (SEED)
      ) u_test (
          .clk (clk),
          .done(done)
      );
    end
  endgenerate

  // The test clears done at time zero, where its random start value could end the run.
  initial begin
    @(posedge clk);
    wait (done);
    $display("PASS mem");
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "tb: time-out");
  end

endmodule
