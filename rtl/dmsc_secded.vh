// SECDED code width and parity-check columns, included inside a module.

// Lint waived for the functions below: the linter sees each module's copy as hiding the
// copy in an instantiating module that includes this file too, although each module has
// its own scope.
/* verilator lint_off VARHIDDEN */

// Hamming bits r with 2^r >= data + r + 1, plus one overall parity bit
function integer dmsc_secded_check_width;
  input integer data_width;
  integer hamming_bits;
  begin
    hamming_bits = 1;
    while ((1 << hamming_bits) < data_width + hamming_bits + 1) hamming_bits = hamming_bits + 1;
    dmsc_secded_check_width = hamming_bits + 1;
  end
endfunction

// Binomial coefficient for the column ranking below
function integer dmsc_secded_binomial;
  input integer n;
  input integer k;
  integer step;
  integer result;
  begin
    result = (k > n) ? 0 : 1;
    for (step = 0; step < k && k <= n; step = step + 1) result = result * (n - step) / (step + 1);
    dmsc_secded_binomial = result;
  end
endfunction

// Hsiao column of a data bit: odd weights from 3 upward, ascending value within a weight.
// Check bit j has the weight-one column with only bit j set.
function integer dmsc_secded_column;
  input integer check_width;
  input integer data_index;
  integer weight;
  integer remaining;
  integer ones;
  integer position;
  integer result;
  begin
    remaining = data_index;
    weight = 3;
    while (weight <= check_width && remaining >= dmsc_secded_binomial(
        check_width, weight
    )) begin
      remaining = remaining - dmsc_secded_binomial(check_width, weight);
      weight = weight + 2;
    end

    result = 0;
    ones   = weight;
    for (position = check_width - 1; position >= 0; position = position - 1) begin
      if (ones > 0 && remaining >= dmsc_secded_binomial(position, ones)) begin
        result = result | (1 << position);
        remaining = remaining - dmsc_secded_binomial(position, ones);
        ones = ones - 1;
      end
    end
    dmsc_secded_column = result;
  end
endfunction
/* verilator lint_on VARHIDDEN */
