// Slice hash against a reference division for every slice count.
module tb_slice_hash #(
    parameter SEED = 1,
    parameter SAMPLES = 4000
) (
    output bit done
);

  `include "tb_random.svh"

  localparam COUNTS = 16;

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

  function automatic int reference_slice(logic [41:0] address, int slices);
    logic [15:0] folded;
    longint fold;
    folded = address[15:0] ^ address[31:16] ^ {6'b0, address[41:32]};
    fold   = longint'(folded);
    return int'((fold * slices) / 65536);
  endfunction

  int hits[1:COUNTS][0:COUNTS-1];
  logic [9:0] high;

  initial begin
    done = 1'b0;
    random_seed();
    for (int c = 1; c <= COUNTS; c++) begin
      for (int s = 0; s < COUNTS; s++) hits[c][s] = 0;
    end

    for (int sample = 0; sample < SAMPLES; sample ++) begin
      case (sample)
        0: la = '0;
        1: la = '1;
        2: la = 42'h000_0000_ffff;
        3: la = 42'h3ff_0000_0000;
        default: begin
          high = 10'(random_word());
          la   = {high[9:0], random_word()};
        end
      endcase
      #1;
      for (int c = 1; c <= COUNTS; c++) begin
        if (int'(slice[c]) != reference_slice(la, c)) begin
          $fatal(1, "tb_slice_hash: la %h with %0d slices gives %0d, expected %0d", la, c,
                 slice[c], reference_slice(la, c));
        end
        hits[c][slice[c]]++;
      end
    end

    // Random addresses must reach every slice of every count.
    for (int c = 1; c <= COUNTS; c++) begin
      for (int s = 0; s < c; s++) begin
        if (hits[c][s] == 0) $fatal(1, "tb_slice_hash: slice %0d of %0d never chosen", s, c);
      end
    end
    $display("PASS slice hash, %0d addresses for 1 to %0d slices", SAMPLES, COUNTS);
    done = 1'b1;
  end

endmodule
