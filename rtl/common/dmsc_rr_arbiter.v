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
  localparam SIZE = 1 << INDEX_W;
  localparam integer LAST_REQUESTER = N - 1;
  localparam [INDEX_W-1:0] LAST = LAST_REQUESTER[INDEX_W-1:0];

  // Lowest set bit by a tree of two-way picks, returned as {found, index}. A tree keeps every
  // select at a fan-out of the index width, where a prefix over all requesters drives one
  // select per requester.
  function [INDEX_W:0] first_set;
    input [N-1:0] value;
    reg [SIZE-1:0] found;
    reg [SIZE*INDEX_W-1:0] position;
    reg [INDEX_W-1:0] level_bit;
    integer level;
    integer node;
    begin
      found = {SIZE{1'b0}};
      found[N-1:0] = value;
      position = {(SIZE * INDEX_W) {1'b0}};
      for (level = 0; level < INDEX_W; level = level + 1) begin
        level_bit = {INDEX_W{1'b0}};
        level_bit[level] = 1'b1;
        for (node = 0; node < (SIZE >> (level + 1)); node = node + 1) begin
          position[node*INDEX_W+:INDEX_W] = found[2*node] ? position[2*node*INDEX_W+:INDEX_W] :
              (position[(2*node+1)*INDEX_W+:INDEX_W] | level_bit);
          found[node] = found[2*node] | found[2*node+1];
        end
      end
      first_set = {found[0], position[INDEX_W-1:0]};
    end
  endfunction

  // PRIORITY POINTER
  // The last advanced winner. Reset to the last requester, which gives the same first grant
  // as an open mask.
  // A single requester has no mask, so the pointer is not read there.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [INDEX_W-1:0] last_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] mask;  // requesters after the last winner

  // MASKED AND UNMASKED PICK
  wire [INDEX_W:0] masked_pick = first_set(request & mask);
  wire [INDEX_W:0] request_pick = first_set(request);
  wire masked_any = masked_pick[INDEX_W];
  wire [INDEX_W-1:0] winner = masked_any ? masked_pick[INDEX_W-1:0] : request_pick[INDEX_W-1:0];

  // MASK AND ONE-HOT GRANT
  genvar requester;
  generate
    for (requester = 0; requester < N; requester = requester + 1) begin : g_mask
      localparam [INDEX_W:0] POSITION = requester;
      assign grant[requester] = grant_valid & (winner == POSITION[INDEX_W-1:0]);
      if (requester == 0) begin : g_first
        assign mask[requester] = 1'b0;
      end else begin : g_later
        assign mask[requester] = (POSITION > {1'b0, last_reg});
      end
    end
  endgenerate

  assign grant_valid = request_pick[INDEX_W];
  assign grant_index = winner & {INDEX_W{grant_valid}};

  always @(posedge clk) begin
    if (rst) begin
      last_reg <= LAST;
    end else if (advance && grant_valid) begin
      last_reg <= winner;
    end
  end

endmodule
