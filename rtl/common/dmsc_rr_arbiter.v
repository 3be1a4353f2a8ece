// Round-robin arbiter with a combinational grant and a pointer that moves on advance.
module dmsc_rr_arbiter #(
    parameter N = 4
) (
    input                                  clk,
    input                                  rst,
    input  [                        N-1:0] request,
    input                                  advance,
    output [                        N-1:0] grant,
    output [((N > 1) ? $clog2(N) : 1)-1:0] grant_index,
    output                                 grant_valid
);

  localparam INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam PREFIX_LEVELS = (N > 1) ? $clog2(N) : 0;

  // Kogge-Stone inclusive prefix OR, bit i is the OR of bits 0 to i
  function [N-1:0] prefix_or;
    input [N-1:0] value;
    integer level;
    begin
      prefix_or = value;
      for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin
        prefix_or = prefix_or | (prefix_or << (1 << level));
      end
    end
  endfunction

  // Bit i takes bit i-1, which turns an inclusive prefix into an exclusive one
  function [N-1:0] shift_up;
    input [N-1:0] value;
    integer position;
    begin
      shift_up = {N{1'b0}};
      for (position = 1; position < N; position = position + 1) begin
        shift_up[position] = value[position-1];
      end
    end
  endfunction

  // PRIORITY MASK
  reg  [N-1:0] mask_reg;  // requesters after the last advanced grant

  // MASKED AND UNMASKED SELECT
  wire [N-1:0] masked_request = request & mask_reg;
  wire [N-1:0] masked_prefix = prefix_or(masked_request);
  wire [N-1:0] request_prefix = prefix_or(request);
  wire [N-1:0] masked_before = shift_up(masked_prefix);
  wire [N-1:0] request_before = shift_up(request_prefix);
  wire         masked_any = masked_prefix[N-1];

  assign grant = masked_any ? (masked_request & ~masked_before) : (request & ~request_before);
  assign grant_valid = request_prefix[N-1];

  // The positions above the winner are the exclusive prefix of the winning vector.
  wire [N-1:0] mask_next = masked_any ? masked_before : request_before;

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && grant_valid) begin
      mask_reg <= mask_next;
    end
  end

  // INDEX ENCODE
  genvar index_bit;
  genvar requester;
  generate
    for (index_bit = 0; index_bit < INDEX_W; index_bit = index_bit + 1) begin : g_index
      wire [N-1:0] index_select;
      for (requester = 0; requester < N; requester = requester + 1) begin : g_select
        assign index_select[requester] = ((requester >> index_bit) & 1) == 1;
      end
      assign grant_index[index_bit] = |(grant & index_select);
    end
  endgenerate

endmodule
