// Unit tests of the register block at several sizes, run side by side on one clock.
module tb;

  bit clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  localparam TESTS = 5;
  wire [TESTS-1:0] done;

  tb_regs #(
      .HOSTS(16),
      .SLICES(8),
      .MEM_PORTS(8),
      .CLASSES(16),
      .PREFETCH_STREAMS(8),
      .PREFETCH_TRACKERS(16),
      .SEED(201)
  ) u_regs_large (
      .clk (clk),
      .done(done[0])
  );

  tb_regs #(
      .HOSTS(4),
      .SLICES(2),
      .MEM_PORTS(2),
      .CLASSES(4),
      .PREFETCH_STREAMS(8),
      .PREFETCH_TRACKERS(8),
      .SEED(202)
  ) u_regs_small (
      .clk (clk),
      .done(done[1])
  );

  tb_regs #(
      .HOSTS(64),
      .SLICES(2),
      .MEM_PORTS(2),
      .CLASSES(16),
      .PREFETCH_STREAMS(4),
      .PREFETCH_TRACKERS(8),
      .SEED(203)
  ) u_regs_wide (
      .clk (clk),
      .done(done[2])
  );

  tb_regs #(
      .HOSTS(2),
      .SLICES(1),
      .MEM_PORTS(1),
      .CLASSES(1),
      .PREFETCH_STREAMS(0),
      .PREFETCH_TRACKERS(2),
      .SEED(204)
  ) u_regs_one (
      .clk (clk),
      .done(done[3])
  );

  tb_regs #(
      .HOSTS(6),
      .SLICES(16),
      .MEM_PORTS(16),
      .CLASSES(3),
      .PREFETCH_STREAMS(8),
      .PREFETCH_TRACKERS(2),
      .SEED(205)
  ) u_regs_many (
      .clk (clk),
      .done(done[4])
  );

  // Every test clears its flag at time zero, where a random start value could end the run.
  initial begin
    @(posedge clk);
    wait (&done);
    $display("PASS regs");
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "tb: time-out, done %b", done);
  end

endmodule
