// Slice of a line address as the interface document defines it, for the unit testbenches.
// A power-of-two count takes the XOR of the address in groups of log2(count) bits, and any other
// count the XOR of its bytes modulo the count.
function automatic int slice_by_definition(logic [41:0] address, int slices);
  int width;
  longint unsigned fold;
  if (slices == 1) return 0;
  width = ((slices & (slices - 1)) == 0) ? $clog2(slices) : 8;
  fold  = 0;
  for (int lsb = 0; lsb < 42; lsb += width) begin
    fold ^= (longint'(address) >> lsb) & ((longint'(1) << width) - 1);
  end
  return int'(fold % longint'(slices));
endfunction
