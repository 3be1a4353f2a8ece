// Unit tests of the maintenance engine and walkers at several sizes, side by side.
module tb;

  bit clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  localparam TESTS = 3;
  wire [TESTS-1:0] done;
  wire [TESTS-1:0] passed;

  tb_maint #(
      .HOSTS         (4),
      .SLICES        (2),
      .CACHE_WAYS    (8),
      .CACHE_SETS    (64),
      .DIR_WAYS      (4),
      .DIR_SETS      (32),
      .TRACKERS      (24),
      .MAINT_TRACKERS(4),
      .SEED          (301)
  ) u_small (
      .clk(clk),
      .done(done[0]),
      .passed(passed[0])
  );

  tb_maint #(
      .HOSTS         (16),
      .SLICES        (3),
      .CACHE_WAYS    (4),
      .CACHE_SETS    (32),
      .DIR_WAYS      (16),
      .DIR_SETS      (64),
      .TRACKERS      (32),
      .MAINT_TRACKERS(2),
      .SEED          (302)
  ) u_wide_directory (
      .clk(clk),
      .done(done[1]),
      .passed(passed[1])
  );

  tb_maint #(
      .HOSTS         (2),
      .SLICES        (1),
      .CACHE_WAYS    (16),
      .CACHE_SETS    (16),
      .DIR_WAYS      (8),
      .DIR_SETS      (16),
      .TRACKERS      (16),
      .MAINT_TRACKERS(1),
      .SEED          (303)
  ) u_one_slice (
      .clk(clk),
      .done(done[2]),
      .passed(passed[2])
  );

  // Every test clears its flag at time zero, where a random start value could end the run.
  initial begin
    @(posedge clk);
    wait (&done);
    if (&passed) begin
      $display("PASS maint");
    end else begin
      $display("FAIL maint");
    end
    $finish;
  end

endmodule
