// Set and tag of a line address, for a module that defines LA_W, SET_LSB and SLICES.

  // Lint waived for the functions below: each module's copy is reported as hiding the copy in
  // the tag pipeline above it, although every module has its own scope.
  /* verilator lint_off VARHIDDEN */

  // SLICE BITS
  // With a power-of-two slice count the hash implies the slice bits, and the tag leaves them
  // out. A line is then rebuilt from its slice index and the XOR of the bits above them.
  localparam SLICE_IMPLIED = (`DMSC_TAG_SLICE_W(SLICES) == 0) && (SET_LSB > 0);
  localparam KEY_W = LA_W - SET_LSB + `DMSC_TAG_SLICE_W(SLICES);  // {tag, set}
  localparam FOLD_STEP = (SET_LSB > 0) ? SET_LSB : 1;
  localparam [LA_W-1:0] SLICE_LOW_MASK = ~({LA_W{1'b1}} << SET_LSB);

  // A set index is taken from the bits just above the slice bits. Kept slice bits go to the
  // bottom of the tag, so the key {tag, set} is the line address with its low SET_LSB bits
  // moved to just above the set. Implied slice bits are dropped and the key is right-aligned.
  function [KEY_W-1:0] set_major;
    input [LA_W-1:0] line;
    input integer set_width;
    reg [LA_W-1:0] low_mask;
    reg [LA_W-1:0] low;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LA_W-1:0] key;  // zero above KEY_W
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      low_mask = ~({LA_W{1'b1}} << (SET_LSB + set_width));
      low      = line & low_mask;
      if (SLICE_IMPLIED) begin
        key = line >> SET_LSB;
      end else begin
        key = (line & ~low_mask) | (((low >> SET_LSB) | (low << set_width)) & low_mask);
      end
      set_major = key[KEY_W-1:0];
    end
  endfunction

  // Line address of a key {tag, set}
  function [LA_W-1:0] line_of_key;
    input [KEY_W-1:0] short_key;
    input integer set_width;
    input [`DMSC_SLICE_ID_W-1:0] slice;
    reg [LA_W-1:0] own_slice;
    reg [LA_W-1:0] key;
    reg [LA_W-1:0] low_mask;
    reg [LA_W-1:0] low;
    reg [LA_W-1:0] fold;
    integer group;
    begin
      key = {LA_W{1'b0}};
      key[KEY_W-1:0] = short_key;
      low_mask = ~({LA_W{1'b1}} << (SET_LSB + set_width));
      low      = key & low_mask;
      fold     = {LA_W{1'b0}};
      own_slice = {LA_W{1'b0}};
      own_slice[`DMSC_SLICE_ID_W-1:0] = slice;
      for (group = 0; group * FOLD_STEP < LA_W; group = group + 1) begin
        fold = fold ^ ((key >> (group * FOLD_STEP)) & SLICE_LOW_MASK);
      end
      if (SLICE_IMPLIED) begin
        line_of_key = (key << SET_LSB) | ((own_slice & SLICE_LOW_MASK) ^ fold);
      end else begin
        line_of_key = (key & ~low_mask) | (((low >> set_width) | (low << SET_LSB)) & low_mask);
      end
    end
  endfunction
  /* verilator lint_on VARHIDDEN */
