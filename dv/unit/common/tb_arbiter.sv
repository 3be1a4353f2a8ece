// Round-robin arbiter test against a pointer model.
module tb_arbiter #(
    parameter N = 4,
    parameter SEED = 1,
    parameter CYCLES = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  localparam INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic               rst;
  logic [      N-1:0] request;
  logic               advance;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;

  dmsc_rr_arbiter #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // First requester at or after the pointer, cyclically
  function automatic int model_winner(logic [N-1:0] requests, int pointer);
    for (int offset = 0; offset < N; offset++) begin
      if (requests[(pointer+offset)%N]) return (pointer + offset) % N;
    end
    return -1;
  endfunction

  int pointer;
  int winner;
  int density;
  int grants;
  int wins[N];

  initial begin
    done = 1'b0;
    random_seed();
    rst = 1'b1;
    request = '0;
    advance = 1'b0;
    pointer = 0;
    density = 50;
    grants = 0;
    for (int requester = 0; requester < N; requester++) wins[requester] = 0;
    repeat (2) @(negedge clk);
    rst = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 300 == 0) density = (random_below(4) == 0) ? 100 : 5 + random_below(95);

      // RESET IN TRAFFIC
      if (cycle % 7000 == 6999) begin
        rst = 1'b1;
        request = '1;
        advance = 1'b1;
        pointer = 0;
        @(negedge clk);
        rst = 1'b0;
      end

      for (int requester = 0; requester < N; requester++) begin
        request[requester] = random_chance(density);
      end
      advance = random_chance(70);
      #1;

      winner = model_winner(request, pointer);
      if (grant_valid != (winner >= 0)) begin
        $fatal(1, "tb_arbiter N=%0d: grant_valid %0b for request %b", N, grant_valid, request);
      end
      if (winner >= 0) begin
        if (grant != (N'(1) << winner) || int'(grant_index) != winner) begin
          $fatal(1, "tb_arbiter N=%0d: request %b pointer %0d, grant %b index %0d, expected %0d",
                 N, request, pointer, grant, grant_index, winner);
        end
        if (advance) begin
          pointer = (winner + 1) % N;
          wins[winner]++;
          grants++;
        end
      end else if (grant != '0) begin
        $fatal(1, "tb_arbiter N=%0d: grant %b with no request", N, grant);
      end
    end

    // FAIRNESS
    // All requesters held, every cycle advanced: each wins once in every N grants.
    @(negedge clk);
    request = '1;
    advance = 1'b1;
    for (int cycle = 0; cycle < 3 * N; cycle++) begin
      #1;
      if (int'(grant_index) != pointer) begin
        $fatal(1, "tb_arbiter N=%0d: full load grant %0d, expected %0d", N, grant_index, pointer);
      end
      pointer = (pointer + 1) % N;
      @(negedge clk);
    end

    for (int requester = 0; requester < N; requester++) begin
      if (wins[requester] == 0)
        $fatal(1, "tb_arbiter N=%0d: requester %0d never won", N, requester);
    end
    $display("PASS arbiter N=%0d (%0d advanced grants)", N, grants);
    done = 1'b1;
  end

endmodule
