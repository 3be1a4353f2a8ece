// Unit tests of the stride detector at the builds' sizes, run side by side on one clock.
module tb;

  bit clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  localparam TESTS = 5;
  wire [TESTS-1:0] done;

  // Small and layout builds
  tb_prefetcher #(
      .STREAMS(8),
      .SLICES (2),
      .SEED   (401)
  ) u_prefetcher_small (
      .clk (clk),
      .done(done[0])
  );

  // Large build
  tb_prefetcher #(
      .STREAMS(8),
      .SLICES (8),
      .SEED   (402)
  ) u_prefetcher_large (
      .clk (clk),
      .done(done[1])
  );

  // 64-host build
  tb_prefetcher #(
      .STREAMS(4),
      .SLICES (2),
      .SEED   (403)
  ) u_prefetcher_wide (
      .clk (clk),
      .done(done[2])
  );

  // One entry, and a slice count that is not a power of two
  tb_prefetcher #(
      .STREAMS(1),
      .SLICES (3),
      .SEED   (404)
  ) u_prefetcher_one (
      .clk (clk),
      .done(done[3])
  );

  // Many-slice build
  tb_prefetcher #(
      .STREAMS(8),
      .SLICES (16),
      .SEED   (405)
  ) u_prefetcher_manyslice (
      .clk (clk),
      .done(done[4])
  );

  // Every test clears its flag at time zero, where a random start value could end the run.
  initial begin
    @(posedge clk);
    wait (&done);
    $display("PASS prefetcher");
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "tb: time-out, done %b", done);
  end

endmodule
