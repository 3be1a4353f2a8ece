// SECDED test against a brute-force parity-check model, with every single and double flip.
module tb_secded #(
    parameter DATA_W = 64,
    parameter EXPECTED_CHECK_W = 8,
    parameter SEED = 1,
    parameter WORDS = 24
) (
    output bit done
);

  `include "tb_random.svh"

  // THE CODE
  // Hamming bits r are the least with 2^r >= DATA_W + r + 1, and one more bit makes the
  // code SEC-DED. Check bit j has column 1 << j. Data bit i has the i-th column among the
  // values of odd weight three or more, taken by weight and then by ascending value.
  // A word of zeros has check bits of zeros.
  function automatic int hamming_bits();
    int bits = 1;
    while ((1 << bits) < DATA_W + bits + 1) bits++;
    return bits;
  endfunction

  localparam int CODE_CHECK_W = hamming_bits() + 1;
  localparam TOTAL_W = DATA_W + CODE_CHECK_W;

  logic [      DATA_W-1:0] data;
  logic [CODE_CHECK_W-1:0] check;
  logic [CODE_CHECK_W-1:0] encoded;
  logic [      DATA_W-1:0] corrected;
  logic [CODE_CHECK_W-1:0] syndrome;
  logic                    single_error;
  logic                    double_error;
  logic [CODE_CHECK_W-1:0] column       [TOTAL_W];

  dmsc_secded_encode #(
      .DATA_W(DATA_W)
  ) u_encode (
      .data (data),
      .check(encoded)
  );

  dmsc_secded_decode #(
      .DATA_W(DATA_W)
  ) u_decode (
      .data        (data),
      .check       (check),
      .corrected   (corrected),
      .syndrome    (syndrome),
      .single_error(single_error),
      .double_error(double_error)
  );

  function automatic void build_columns();
    int next = 0;
    for (int weight = 3; weight <= CODE_CHECK_W; weight += 2) begin
      for (int value = 0; value < (1 << CODE_CHECK_W); value++) begin
        if ($countones(value) == weight && next < DATA_W) begin
          column[next] = CODE_CHECK_W'(value);
          next++;
        end
      end
    end
    if (next != DATA_W) $fatal(1, "tb_secded: only %0d columns for %0d data bits", next, DATA_W);
    for (int bit_index = 0; bit_index < CODE_CHECK_W; bit_index++) begin
      column[DATA_W+bit_index] = CODE_CHECK_W'(1) << bit_index;
    end
  endfunction

  // Codeword bits are data first, then check bits
  function automatic logic [CODE_CHECK_W-1:0] model_syndrome(logic [TOTAL_W-1:0] word);
    logic [CODE_CHECK_W-1:0] result = '0;
    for (int position = 0; position < TOTAL_W; position++) begin
      if (word[position]) result ^= column[position];
    end
    return result;
  endfunction

  function automatic logic [CODE_CHECK_W-1:0] model_check(logic [DATA_W-1:0] value);
    return model_syndrome({{CODE_CHECK_W{1'b0}}, value});
  endfunction

  // Brute force: a word is a single error if flipping one bit makes it a codeword
  function automatic int model_single_position(logic [TOTAL_W-1:0] word);
    for (int position = 0; position < TOTAL_W; position++) begin
      if (model_syndrome(word ^ (TOTAL_W'(1) << position)) == '0) return position;
    end
    return -1;
  endfunction

  int checked;

  task automatic apply(logic [TOTAL_W-1:0] word);
    data  = word[DATA_W-1:0];
    check = word[TOTAL_W-1:DATA_W];
    #1;
  endtask

  task automatic check_word(logic [DATA_W-1:0] value, logic [TOTAL_W-1:0] flips, bit brute);
    logic [TOTAL_W-1:0] clean;
    logic [TOTAL_W-1:0] received;
    int position;
    int flipped;
    clean = {model_check(value), value};
    received = clean ^ flips;
    flipped = $countones(flips);
    apply(received);

    if (syndrome !== model_syndrome(received)) begin
      $fatal(1, "tb_secded %0d: flips %h syndrome %h, expected %h", DATA_W, flips, syndrome,
             model_syndrome(received));
    end
    if (flipped == 0 && (single_error || double_error || corrected !== value)) begin
      $fatal(1, "tb_secded %0d: clean word %h flagged or changed", DATA_W, value);
    end
    if (flipped == 1 && (!single_error || double_error || corrected !== value)) begin
      $fatal(1, "tb_secded %0d: single flip %h not corrected (single %0b double %0b)", DATA_W,
             flips, single_error, double_error);
    end
    if (flipped == 2 && (single_error || !double_error)) begin
      $fatal(1, "tb_secded %0d: double flip %h not flagged (single %0b double %0b)", DATA_W, flips,
             single_error, double_error);
    end
    if (brute) begin
      position = model_single_position(received);
      if (model_syndrome(
              received
          ) != '0 && (single_error != (position >= 0) || double_error != (position < 0))) begin
        $fatal(1, "tb_secded %0d: flips %h classified single %0b double %0b, model position %0d",
               DATA_W, flips, single_error, double_error, position);
      end
      if (position >= 0 && position < DATA_W &&
          corrected !== (received[DATA_W-1:0] ^ (DATA_W'(1) << position))) begin
        $fatal(1, "tb_secded %0d: flips %h corrected to %h", DATA_W, flips, corrected);
      end
    end
    checked++;
  endtask

  initial begin
    logic [ DATA_W-1:0] value;
    logic [TOTAL_W-1:0] flips;
    done = 1'b0;
    random_seed();
    build_columns();
    if (CODE_CHECK_W != EXPECTED_CHECK_W || $bits(encoded) != EXPECTED_CHECK_W) begin
      $fatal(1, "tb_secded %0d: %0d check bits, expected %0d", DATA_W, CODE_CHECK_W,
             EXPECTED_CHECK_W);
    end
    checked = 0;

    // ENCODER
    data = '0;
    #1;
    if (encoded !== '0) $fatal(1, "tb_secded %0d: zero word encodes to %h", DATA_W, encoded);
    for (int trial = 0; trial < 2000; trial++) begin
      for (int position = 0; position < DATA_W; position += 32) begin
        value = (value << 32) | DATA_W'(random_word());
      end
      if (trial < DATA_W) value = DATA_W'(1) << trial;
      data = value;
      #1;
      if (encoded !== model_check(value)) begin
        $fatal(1, "tb_secded %0d: data %h encodes to %h, expected %h", DATA_W, value, encoded,
               model_check(value));
      end
    end

    // DECODER
    for (int word_index = 0; word_index < WORDS; word_index++) begin
      for (int position = 0; position < DATA_W; position += 32) begin
        value = (value << 32) | DATA_W'(random_word());
      end
      if (word_index == 0) value = '0;
      if (word_index == 1) value = '1;

      check_word(value, '0, 1'b1);
      for (int first = 0; first < TOTAL_W; first++) begin
        check_word(value, TOTAL_W'(1) << first, 1'b1);
        for (int second = first + 1; second < TOTAL_W; second++) begin
          flips = (TOTAL_W'(1) << first) | (TOTAL_W'(1) << second);
          check_word(value, flips, random_chance(2));
        end
      end

      // Three flips are beyond the code; the decoder must agree with the model.
      for (int trial = 0; trial < 50; trial++) begin
        flips = '0;
        while ($countones(flips) < 3) flips[random_below(TOTAL_W)] = 1'b1;
        check_word(value, flips, 1'b1);
      end
    end

    $display("PASS secded DATA_W=%0d CHECK_W=%0d (%0d words)", DATA_W, CODE_CHECK_W, checked);
    done = 1'b1;
  end

endmodule
