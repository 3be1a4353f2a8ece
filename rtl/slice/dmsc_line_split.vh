// Set and tag of a line address, included inside a module that defines LA_W and SET_LSB.

  // Lint waived for the functions below: each module's copy is reported as hiding the copy in
  // the tag pipeline above it, although every module has its own scope.
  /* verilator lint_off VARHIDDEN */

  // A set index is taken from the bits just above the slice bits. The slice bits themselves go
  // to the bottom of the tag, so the key {tag, set} is the line address with its low SET_LSB
  // bits moved to just above the set.
  function [LA_W-1:0] set_major;
    input [LA_W-1:0] line;
    input integer set_width;
    reg [LA_W-1:0] low_mask;
    reg [LA_W-1:0] low;
    begin
      low_mask  = ~({LA_W{1'b1}} << (SET_LSB + set_width));
      low       = line & low_mask;
      set_major = (line & ~low_mask) | (((low >> SET_LSB) | (low << set_width)) & low_mask);
    end
  endfunction

  // Line address of a key {tag, set}
  function [LA_W-1:0] line_of_key;
    input [LA_W-1:0] key;
    input integer set_width;
    reg [LA_W-1:0] low_mask;
    reg [LA_W-1:0] low;
    begin
      low_mask    = ~({LA_W{1'b1}} << (SET_LSB + set_width));
      low         = key & low_mask;
      line_of_key = (key & ~low_mask) | (((low >> set_width) | (low << SET_LSB)) & low_mask);
    end
  endfunction
  /* verilator lint_on VARHIDDEN */
