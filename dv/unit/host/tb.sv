// Unit tests of the host ports, request router and channel crossbars on one clock.
module tb;

  bit clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  localparam TESTS = 12;
  wire [TESTS-1:0] done;

  // SLICE HASH AND ROUTER
  tb_slice_hash #(.SEED(51)) u_slice_hash (.done(done[0]));

  tb_request_router #(
      .HOSTS (5),
      .SLICES(3),
      .SEED  (52)
  ) u_router_5_3 (
      .clk (clk),
      .done(done[1])
  );


  tb_request_router #(
      .HOSTS (2),
      .SLICES(1),
      .SEED  (54)
  ) u_router_2_1 (
      .clk (clk),
      .done(done[2])
  );

  tb_request_router #(
      .HOSTS (6),
      .SLICES(16),
      .SEED  (55)
  ) u_router_6_16 (
      .clk (clk),
      .done(done[3])
  );


  // CROSSBARS
  tb_channel_xbar #(
      .INPUTS    (16),
      .OUTPUTS   (8),
      .OUTPUT_REG(1),
      .SEED      (61)
  ) u_xbar_host_to_slice (
      .clk (clk),
      .done(done[4])
  );

  tb_channel_xbar #(
      .INPUTS    (8),
      .OUTPUTS   (16),
      .OUTPUT_REG(0),
      .SEED      (62)
  ) u_xbar_slice_to_host (
      .clk (clk),
      .done(done[5])
  );

  tb_channel_xbar #(
      .INPUTS    (8),
      .OUTPUTS   (16),
      .OUTPUT_REG(0),
      .MULTICAST (1),
      .INPUT_SLOT(1),
      .SEED      (63)
  ) u_xbar_snoop (
      .clk (clk),
      .done(done[6])
  );

  tb_channel_xbar #(
      .INPUTS    (3),
      .OUTPUTS   (5),
      .OUTPUT_REG(1),
      .SEED      (64)
  ) u_xbar_3_5 (
      .clk (clk),
      .done(done[7])
  );

  tb_channel_xbar #(
      .INPUTS    (5),
      .OUTPUTS   (3),
      .OUTPUT_REG(0),
      .SEED      (65)
  ) u_xbar_5_3 (
      .clk (clk),
      .done(done[8])
  );




  tb_channel_xbar #(
      .INPUTS    (8),
      .OUTPUTS   (16),
      .OUTPUT_REG(0),
      .DATA_LAG  (1),
      .SEED      (66)
  ) u_xbar_line (
      .clk (clk),
      .done(done[11])
  );

  // HOST PORTS
  tb_host_port #(
      .SLICES     (3),
      .REQ_CREDITS(4),
      .RSP_CREDITS(6),
      .DAT_CREDITS(5),
      .SNOOP_TABLE(4),
      .SEED       (71)
  ) u_host_port_3 (
      .clk (clk),
      .done(done[9])
  );


  tb_host_port #(
      .SLICES     (16),
      .REQ_CREDITS(2),
      .RSP_CREDITS(1),
      .DAT_CREDITS(3),
      .SNOOP_TABLE(2),
      .SEED       (73)
  ) u_host_port_16 (
      .clk (clk),
      .done(done[10])
  );

  // COMPLETION
  // Every test clears its flag at time zero, where a random start value could end the run.
  initial begin
    @(posedge clk);
    for (int cycle = 0; cycle < 200000 && !(&done); cycle++) @(posedge clk);
    if (!(&done)) $fatal(1, "tb: time-out with done %b", done);
    $display("PASS host");
    $finish;
  end

endmodule
