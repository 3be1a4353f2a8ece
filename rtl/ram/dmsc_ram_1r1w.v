// One-read one-write RAM wrapper with a registered read port.
module dmsc_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 64
) (
    input                                          clk,
    input                                          read_enable,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] read_address,
    output [                            WIDTH-1:0] read_data,
    input                                          write_enable,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] write_address,
    input  [                            WIDTH-1:0] write_data
);

  // A read and a write of the same address in one cycle return the old data, in the
  // behavioral array and in the macro tiling alike. Users that need the new data must
  // bypass it themselves.

`ifdef DMSC_ASAP7_MACROS
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACROS = (WIDTH * DEPTH > FLOP_LIMIT);

  // MACRO TABLE
  // Entries are fakeregfile macros of the ASAP7 platform. Sizes are the LEF outline in
  // units of 0.1 um and pick the tiling with the least area including a 2 um halo.
  localparam MACROS = 3;

  function integer macro_width;
    input integer macro;
    begin
      case (macro)
        0: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer macro;
    begin
      case (macro)
        0: macro_depth = 32;
        1: macro_depth = 64;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_footprint;
    input integer macro;
    begin
      case (macro)
        0: macro_footprint = (61 + 40) * (168 + 40);
        1: macro_footprint = (84 + 40) * (280 + 40);
        default: macro_footprint = (84 + 40) * (336 + 40);
      endcase
    end
  endfunction

  // Macro with the smallest footprint for the array, from the tables above
  `include "dmsc_macro_choice.vh"
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
`ifdef DMSC_ASAP7_MACROS
      localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
      localparam MACRO = macro_choice(WIDTH, DEPTH);
      localparam MACRO_WIDTH = macro_width(MACRO);
      localparam MACRO_DEPTH = macro_depth(MACRO);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam ROW_BITS = COLUMNS * MACRO_WIDTH;

      // ADDRESS SPLIT
      wire [MACRO_ADDR_W-1:0] macro_read_address;
      wire [MACRO_ADDR_W-1:0] macro_write_address;
      wire [       ROW_W-1:0] read_row;
      wire [       ROW_W-1:0] write_row;
      reg  [       ROW_W-1:0] read_row_reg;

      if (ROWS > 1) begin : g_rows
        assign macro_read_address  = read_address[MACRO_ADDR_W-1:0];
        assign macro_write_address = write_address[MACRO_ADDR_W-1:0];
        assign read_row            = read_address[ADDR_W-1:MACRO_ADDR_W];
        assign write_row           = write_address[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_single_row
        reg [MACRO_ADDR_W-1:0] extended_read_address;
        reg [MACRO_ADDR_W-1:0] extended_write_address;
        always @* begin
          extended_read_address = {MACRO_ADDR_W{1'b0}};
          extended_read_address[ADDR_W-1:0] = read_address;
          extended_write_address = {MACRO_ADDR_W{1'b0}};
          extended_write_address[ADDR_W-1:0] = write_address;
        end
        assign macro_read_address  = extended_read_address;
        assign macro_write_address = extended_write_address;
        assign read_row            = 1'b0;
        assign write_row           = 1'b0;
      end

      always @(posedge clk) begin
        if (read_enable) begin
          read_row_reg <= read_row;
        end
      end

      // MACRO TILES
      reg  [     ROW_BITS-1:0] padded_write_data;
      // The last column can be wider than the data, so its top read bits stay unused.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROWS*ROW_BITS-1:0] tile_read_data;
      reg  [     ROW_BITS-1:0] row_read_data;
      /* verilator lint_on UNUSEDSIGNAL */

      always @* begin
        padded_write_data = {ROW_BITS{1'b0}};
        padded_write_data[WIDTH-1:0] = write_data;
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_read_enable = read_enable & (read_row == row);
        wire row_write_enable = write_enable & (write_row == row);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam LOW = column * MACRO_WIDTH;
          localparam TILE = (row * COLUMNS + column) * MACRO_WIDTH;
          if (MACRO == 0) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_read_enable),
                .raddr_in (macro_read_address),
                .rdata_out(tile_read_data[TILE+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_write_enable),
                .waddr_in (macro_write_address),
                .wdata_in (padded_write_data[LOW+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (MACRO == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_read_enable),
                .raddr_in (macro_read_address),
                .rdata_out(tile_read_data[TILE+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_write_enable),
                .waddr_in (macro_write_address),
                .wdata_in (padded_write_data[LOW+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_read_enable),
                .raddr_in (macro_read_address),
                .rdata_out(tile_read_data[TILE+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_write_enable),
                .waddr_in (macro_write_address),
                .wdata_in (padded_write_data[LOW+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      // OUTPUT MUX
      // Rows are selected by compare, not by an indexed part-select, so a row count that is
      // not a power of two has no select value past the last tile.
      integer select_row;
      always @* begin
        row_read_data = {ROW_BITS{1'b0}};
        for (select_row = 0; select_row < ROWS; select_row = select_row + 1) begin
          if (read_row_reg == select_row[ROW_W-1:0]) begin
            row_read_data = row_read_data | tile_read_data[select_row*ROW_BITS+:ROW_BITS];
          end
        end
      end

      assign read_data = row_read_data[WIDTH-1:0];
`endif
    end else begin : g_flop
`ifndef SYNTHESIS
      reg [WIDTH-1:0] memory[0:DEPTH-1]  /* verilator public */;
`else
      reg [WIDTH-1:0] memory[0:DEPTH-1];
`endif
      reg [WIDTH-1:0] read_data_reg;

`ifndef SYNTHESIS
      // FAULT INJECTION
      // The testbench reads and flips stored bits from C++ by these exports, in the scope of
      // the wrapper instance.
      export "DPI-C" function dmsc_ram_1r1w_width;
      export "DPI-C" function dmsc_ram_1r1w_read;
      export "DPI-C" function dmsc_ram_1r1w_flip;

      function int dmsc_ram_1r1w_width();
        return WIDTH;
      endfunction

      function int unsigned dmsc_ram_1r1w_read(input int row, input int chunk);
        logic [WIDTH+31:0] padded;
        padded = {32'd0, memory[row]};
        return padded[chunk*32+:32];
      endfunction

      function void dmsc_ram_1r1w_flip(input int row, input int position);
        memory[row][position] = ~memory[row][position];
      endfunction
`endif

      always @(posedge clk) begin
        if (read_enable) begin
          read_data_reg <= memory[read_address];
        end
        if (write_enable) begin
          memory[write_address] <= write_data;
        end
      end

      assign read_data = read_data_reg;
    end
  endgenerate

endmodule
