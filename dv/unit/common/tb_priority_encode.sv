// Priority encoder test, exhaustive for small N and random with walking bits for large N.
module tb_priority_encode #(
    parameter N = 8,
    parameter SEED = 1
) (
    output bit done
);

  `include "tb_random.svh"

  localparam INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [      N-1:0] request;
  logic [INDEX_W-1:0] index;
  logic               found;

  dmsc_priority_encode #(
      .N(N)
  ) u_dut (
      .request(request),
      .index  (index),
      .found  (found)
  );

  int vectors;

  task automatic check_vector(logic [N-1:0] value);
    int lowest;
    request = value;
    #1;
    lowest = -1;
    for (int position = N - 1; position >= 0; position--) begin
      if (value[position]) lowest = position;
    end
    if (found != (lowest >= 0) || (lowest >= 0 && int'(index) != lowest)) begin
      $fatal(1, "tb_priority_encode N=%0d: request %b, index %0d found %0b, expected %0d", N,
             value, index, found, lowest);
    end
    vectors++;
  endtask

  initial begin
    logic [N-1:0] value;
    done = 1'b0;
    random_seed();
    vectors = 0;
    if (N <= 12) begin
      for (int pattern = 0; pattern < (1 << N); pattern++) check_vector(N'(pattern));
    end else begin
      check_vector('0);
      for (int position = 0; position < N; position++) begin
        check_vector(N'(1) << position);
        check_vector({N{1'b1}} << position);
      end
      for (int trial = 0; trial < 20000; trial++) begin
        for (int position = 0; position < N; position += 32) begin
          value = (value << 32) | N'(random_word());
        end
        value = value & ({N{1'b1}} << random_below(N));
        check_vector(value);
      end
    end
    $display("PASS priority_encode N=%0d (%0d vectors)", N, vectors);
    done = 1'b1;
  end

endmodule
