// Unit tests of the error log at several sizes, run side by side on one clock.
module tb;

  bit clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  localparam TESTS = 4;
  wire [TESTS-1:0] done;

  // The largest sizes carry every count past its limit in long bursts.
  tb_error_log #(
      .SLICES(16),
      .MEM_PORTS(16),
      .HOSTS(64),
      .SEED(301),
      .SATURATE(1)
  ) u_log_largest (
      .clk (clk),
      .done(done[0])
  );

  tb_error_log #(
      .SLICES(8),
      .MEM_PORTS(8),
      .HOSTS(16),
      .SEED(302)
  ) u_log_large (
      .clk (clk),
      .done(done[1])
  );

  tb_error_log #(
      .SLICES(2),
      .MEM_PORTS(2),
      .HOSTS(4),
      .SEED(303)
  ) u_log_small (
      .clk (clk),
      .done(done[2])
  );

  tb_error_log #(
      .SLICES(1),
      .MEM_PORTS(1),
      .HOSTS(2),
      .SEED(304)
  ) u_log_one (
      .clk (clk),
      .done(done[3])
  );

  // Every test clears its flag at time zero, where a random start value could end the run.
  initial begin
    @(posedge clk);
    wait (&done);
    $display("PASS error_log");
    $finish;
  end

endmodule
