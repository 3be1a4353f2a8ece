// Single-port RAM wrapper with a registered read port.
module dmsc_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 1024
) (
    input                                          clk,
    input                                          enable,
    input                                          write,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] address,
    input  [                            WIDTH-1:0] write_data,
    output [                            WIDTH-1:0] read_data
);

`ifdef DMSC_ASAP7_MACROS
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACROS = (WIDTH * DEPTH > FLOP_LIMIT);

  // MACRO TABLE
  // Entries are fakeram7 macros of the ASAP7 platform. Sizes are the LEF outline in
  // units of 0.1 um and pick the tiling with the least area including a 2 um halo.
  localparam MACROS = 9;

  function integer macro_width;
    input integer macro;
    begin
      case (macro)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3: macro_width = 256;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        7: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer macro;
    begin
      case (macro)
        0, 1, 2, 3: macro_depth = 64;
        4: macro_depth = 128;
        5, 6, 7: macro_depth = 256;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_footprint;
    input integer macro;
    begin
      case (macro)
        0: macro_footprint = (55 + 40) * (112 + 40);
        1: macro_footprint = (131 + 40) * (60 + 40);
        2: macro_footprint = (146 + 40) * (60 + 40);
        3: macro_footprint = (333 + 40) * (468 + 40);
        4: macro_footprint = (167 + 40) * (216 + 40);
        5: macro_footprint = (84 + 40) * (420 + 40);
        6: macro_footprint = (89 + 40) * (420 + 40);
        7: macro_footprint = (333 + 40) * (840 + 40);
        default: macro_footprint = (203 + 40) * (1666 + 40);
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
      wire [MACRO_ADDR_W-1:0] macro_address;
      wire [       ROW_W-1:0] row_address;
      reg  [       ROW_W-1:0] read_row_reg;

      if (ROWS > 1) begin : g_rows
        assign macro_address = address[MACRO_ADDR_W-1:0];
        assign row_address   = address[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_single_row
        reg [MACRO_ADDR_W-1:0] extended_address;
        always @* begin
          extended_address = {MACRO_ADDR_W{1'b0}};
          extended_address[ADDR_W-1:0] = address;
        end
        assign macro_address = extended_address;
        assign row_address   = 1'b0;
      end

      always @(posedge clk) begin
        if (enable && !write) begin
          read_row_reg <= row_address;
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
        wire row_enable = enable & (row_address == row);
        // The macros ignore we_in while ce_in is low, so the row gate changes nothing but
        // keeps the write input off every macro pin.
        wire row_write = write & row_enable;
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam LOW = column * MACRO_WIDTH;
          localparam TILE = (row * COLUMNS + column) * MACRO_WIDTH;
          if (MACRO == 0) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (row_write),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[LOW+:MACRO_WIDTH]),
                .rd_out (tile_read_data[TILE+:MACRO_WIDTH])
            );
          end else if (MACRO == 1) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (row_write),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[LOW+:MACRO_WIDTH]),
                .rd_out (tile_read_data[TILE+:MACRO_WIDTH])
            );
          end else if (MACRO == 2) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (row_write),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[LOW+:MACRO_WIDTH]),
                .rd_out (tile_read_data[TILE+:MACRO_WIDTH])
            );
          end else if (MACRO == 3) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (row_write),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[LOW+:MACRO_WIDTH]),
                .rd_out (tile_read_data[TILE+:MACRO_WIDTH])
            );
          end else if (MACRO == 4) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (row_write),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[LOW+:MACRO_WIDTH]),
                .rd_out (tile_read_data[TILE+:MACRO_WIDTH])
            );
          end else if (MACRO == 5) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (row_write),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[LOW+:MACRO_WIDTH]),
                .rd_out (tile_read_data[TILE+:MACRO_WIDTH])
            );
          end else if (MACRO == 6) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (row_write),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[LOW+:MACRO_WIDTH]),
                .rd_out (tile_read_data[TILE+:MACRO_WIDTH])
            );
          end else if (MACRO == 7) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (row_write),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[LOW+:MACRO_WIDTH]),
                .rd_out (tile_read_data[TILE+:MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (row_write),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[LOW+:MACRO_WIDTH]),
                .rd_out (tile_read_data[TILE+:MACRO_WIDTH])
            );
          end
        end
      end

      // OUTPUT MUX
      // The row register and the macro outputs change only on a read, so the selected
      // word holds between reads as long as the macros hold rd_out while idle.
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
      export "DPI-C" function dmsc_ram_sp_width;
      export "DPI-C" function dmsc_ram_sp_read;
      export "DPI-C" function dmsc_ram_sp_flip;

      function int dmsc_ram_sp_width();
        return WIDTH;
      endfunction

      function int unsigned dmsc_ram_sp_read(input int row, input int chunk);
        logic [WIDTH+31:0] padded;
        padded = {32'd0, memory[row]};
        return padded[chunk*32+:32];
      endfunction

      function void dmsc_ram_sp_flip(input int row, input int position);
        memory[row][position] = ~memory[row][position];
      endfunction
`endif

      always @(posedge clk) begin
        if (enable) begin
          if (write) begin
            memory[address] <= write_data;
          end else begin
            read_data_reg <= memory[address];
          end
        end
      end

      assign read_data = read_data_reg;
    end
  endgenerate

endmodule
