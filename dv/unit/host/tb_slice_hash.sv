// Slice hash against the interface definition, and its spread over streams, for every slice count.
module tb_slice_hash #(
    parameter SEED = 1,
    parameter SAMPLES = 4000
) (
    output bit done
);

  `include "tb_random.svh"

  localparam COUNTS = 16;
  localparam LINES_PER_SLICE = 1024;  // stream length is this times the slice count
  localparam STREAM_LINES = LINES_PER_SLICE * COUNTS;
  localparam real POWER_TOLERANCE = 0.01;
  localparam real RESIDUE_TOLERANCE = 0.08;
  localparam STRIDES = 7;
  localparam CHECKED_STRIDES = 6;  // a stride of 3 is reported and not checked
  localparam int STRIDE[STRIDES] = '{1, 2, 4, 8, 64, 8192, 3};

  logic [41:0] la;
  wire  [ 3:0] slice[1:COUNTS];

  genvar count;
  generate
    for (count = 1; count <= COUNTS; count = count + 1) begin : g_count
      dmsc_slice_hash #(
          .SLICES(count)
      ) u_dut (
          .la   (la),
          .slice(slice[count])
      );
    end
  endgenerate

  `include "tb_slice_reference.svh"

  function automatic int reference_slice(logic [41:0] address, int slices);
    return slice_by_definition(address, slices);
  endfunction

  function automatic logic [41:0] random_address();
    logic [9:0] high;
    high = 10'(random_word());
    return {high, random_word()};
  endfunction

  task automatic check_address();
    #1;
    for (int c = 1; c <= COUNTS; c++) begin
      if (int'(slice[c]) != reference_slice(la, c)) begin
        $fatal(1, "tb_slice_hash: la %h with %0d slices gives %0d, expected %0d", la, c, slice[c],
               reference_slice(la, c));
      end
    end
  endtask

  int hits[1:COUNTS][0:COUNTS-1];
  real worst[1:COUNTS];
  real worst_unchecked[1:COUNTS];

  initial begin
    done = 1'b0;
    random_seed();
    for (int c = 1; c <= COUNTS; c++) begin
      worst[c] = 0.0;
      worst_unchecked[c] = 0.0;
    end

    // SINGLE ADDRESSES
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      case (sample)
        0: la = '0;
        1: la = '1;
        2: la = 42'h000_0000_ffff;
        3: la = 42'h3ff_0000_0000;
        default: la = random_address();
      endcase
      check_address();
    end

    // STREAMS
    // Each count sees the first LINES_PER_SLICE lines per slice of every stream, from a random
    // start, and every slice must take its share within the tolerance.
    for (int stride_index = 0; stride_index < STRIDES; stride_index++) begin
      logic [41:0] base;
      base = random_address();
      for (int c = 1; c <= COUNTS; c++) begin
        for (int s = 0; s < COUNTS; s++) hits[c][s] = 0;
      end
      for (int line = 0; line < STREAM_LINES; line++) begin
        la = base + 42'(line) * 42'(STRIDE[stride_index]);
        check_address();
        for (int c = 1; c <= COUNTS; c++) begin
          if (line < LINES_PER_SLICE * c) hits[c][slice[c]]++;
        end
      end
      for (int c = 1; c <= COUNTS; c++) begin
        real tolerance;
        tolerance = ((c & (c - 1)) == 0) ? POWER_TOLERANCE : RESIDUE_TOLERANCE;
        for (int s = 0; s < c; s++) begin
          real deviation;
          deviation = (hits[c][s] > LINES_PER_SLICE) ? real'(hits[c][s] - LINES_PER_SLICE) :
              real'(LINES_PER_SLICE - hits[c][s]);
          deviation = deviation / real'(LINES_PER_SLICE);
          if (stride_index >= CHECKED_STRIDES) begin
            if (deviation > worst_unchecked[c]) worst_unchecked[c] = deviation;
          end else if (deviation > worst[c]) begin
            worst[c] = deviation;
          end
          if (stride_index < CHECKED_STRIDES && deviation > tolerance) begin
            $fatal(1, "tb_slice_hash: stride %0d from %h, slice %0d of %0d takes %0d of %0d lines",
                   STRIDE[stride_index], base, s, c, hits[c][s], LINES_PER_SLICE * c);
          end
        end
      end
    end

    for (int c = 1; c <= COUNTS; c++) begin
      $display(
          "tb_slice_hash: %0d slices, worst slice %.1f%% from its share over strides 1 to 8192, %.1f%% at stride 3",
          c, 100.0 * worst[c], 100.0 * worst_unchecked[c]);
    end
    $display("PASS slice hash, %0d addresses and %0d streams for 1 to %0d slices", SAMPLES,
             CHECKED_STRIDES, COUNTS);
    done = 1'b1;
  end

endmodule
