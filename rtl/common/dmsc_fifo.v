// First-word fall-through FIFO on flops, or on a RAM with a prefetch buffer when large.
module dmsc_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input                        clk,
    input                        rst,
    input                        s_valid,
    output                       s_ready,
    input  [          WIDTH-1:0] s_data,
    output                       m_valid,
    input                        m_ready,
    output [          WIDTH-1:0] m_data,
    output [$clog2(DEPTH+1)-1:0] level
);

  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [POINTER_W-1:0] LAST_POINTER = DEPTH[POINTER_W-1:0] - 1'b1;
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH[LEVEL_W-1:0];
  localparam FLOP_LIMIT = 4096;

  // LEVEL
  reg  [LEVEL_W-1:0] level_reg;
  reg  [LEVEL_W-1:0] level_next;
  reg                full_reg;

  wire               push = s_valid & ~full_reg;
  wire               pop = m_valid & m_ready;

  always @* begin
    level_next = level_reg;
    if (push && !pop) begin
      level_next = level_reg + 1'b1;
    end else if (pop && !push) begin
      level_next = level_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      level_reg <= {LEVEL_W{1'b0}};
      full_reg  <= 1'b0;
    end else begin
      level_reg <= level_next;
      full_reg  <= (level_next == FULL_LEVEL);
    end
  end

  assign s_ready = ~full_reg;
  assign level   = level_reg;

  generate
    if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flop
      // FLOP STORAGE
      reg [    WIDTH-1:0] memory            [0:DEPTH-1];
      reg [POINTER_W-1:0] write_pointer_reg;
      reg [POINTER_W-1:0] read_pointer_reg;
      reg                 valid_reg;

      always @(posedge clk) begin
        if (push) begin
          memory[write_pointer_reg] <= s_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          write_pointer_reg <= {POINTER_W{1'b0}};
          read_pointer_reg  <= {POINTER_W{1'b0}};
          valid_reg         <= 1'b0;
        end else begin
          if (push) begin
            write_pointer_reg <= (write_pointer_reg == LAST_POINTER) ? {POINTER_W{1'b0}} :
                write_pointer_reg + 1'b1;
          end
          if (pop) begin
            read_pointer_reg <= (read_pointer_reg == LAST_POINTER) ? {POINTER_W{1'b0}} :
                read_pointer_reg + 1'b1;
          end
          valid_reg <= (level_next != {LEVEL_W{1'b0}});
        end
      end

      assign m_valid = valid_reg;

      // HEAD SELECT
      // With a depth that is not a power of two the pointer has values past the last entry.
      // The head is then picked by compare with each entry number, so they read as zero.
      if ((DEPTH & (DEPTH - 1)) == 0) begin : g_index_head
        assign m_data = memory[read_pointer_reg];
      end else begin : g_compare_head
        reg     [WIDTH-1:0] head_data;
        integer             entry;

        always @* begin
          head_data = {WIDTH{1'b0}};
          for (entry = 0; entry < DEPTH; entry = entry + 1) begin
            if (read_pointer_reg == entry[POINTER_W-1:0]) begin
              head_data = head_data | memory[entry];
            end
          end
        end

        assign m_data = head_data;
      end
    end else begin : g_ram
      // RAM STORAGE
      // Entries pass through the RAM into a two-entry prefetch buffer that drives m_data.
      // A push skips the RAM whenever the RAM holds nothing and the buffer, counting the
      // read in flight, has room, so the RAM is used only behind two buffered entries.
      // That covers the RAM's three-cycle path and keeps m_valid high while entries exist.
      reg  [  LEVEL_W-1:0] stored_reg;  // entries in the RAM, not yet read
      reg                  read_pending_reg;
      reg  [          1:0] buffer_count_reg;
      reg  [    WIDTH-1:0] head_reg;
      reg  [    WIDTH-1:0] second_reg;
      reg  [POINTER_W-1:0] write_pointer_reg;
      reg  [POINTER_W-1:0] read_pointer_reg;
      reg                  valid_reg;
      wire [    WIDTH-1:0] ram_read_data;

      // Buffer entries left after this cycle's pop and read return, never above two
      wire [          1:0] kept_count = buffer_count_reg + {1'b0, read_pending_reg} - {1'b0, pop};
      wire                 ram_empty = (stored_reg == {LEVEL_W{1'b0}});
      wire                 buffer_room = (kept_count != 2'd2);

      wire                 bypass = push & ram_empty & buffer_room;
      wire                 ram_write = push & ~bypass;
      wire                 ram_read = ~ram_empty & buffer_room;
      wire [          1:0] buffer_count_next = kept_count + {1'b0, bypass};

      dmsc_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk          (clk),
          .read_enable  (ram_read),
          .read_address (read_pointer_reg),
          .read_data    (ram_read_data),
          .write_enable (ram_write),
          .write_address(write_pointer_reg),
          .write_data   (s_data)
      );

      // RAM CONTROL
      always @(posedge clk) begin
        if (rst) begin
          stored_reg        <= {LEVEL_W{1'b0}};
          read_pending_reg  <= 1'b0;
          buffer_count_reg  <= 2'd0;
          write_pointer_reg <= {POINTER_W{1'b0}};
          read_pointer_reg  <= {POINTER_W{1'b0}};
          valid_reg         <= 1'b0;
        end else begin
          if (ram_write && !ram_read) begin
            stored_reg <= stored_reg + 1'b1;
          end else if (ram_read && !ram_write) begin
            stored_reg <= stored_reg - 1'b1;
          end
          if (ram_write) begin
            write_pointer_reg <= (write_pointer_reg == LAST_POINTER) ? {POINTER_W{1'b0}} :
                write_pointer_reg + 1'b1;
          end
          if (ram_read) begin
            read_pointer_reg <= (read_pointer_reg == LAST_POINTER) ? {POINTER_W{1'b0}} :
                read_pointer_reg + 1'b1;
          end
          read_pending_reg <= ram_read;
          buffer_count_reg <= buffer_count_next;
          valid_reg        <= (buffer_count_next != 2'd0);
        end
      end

      // PREFETCH BUFFER
      // The buffer keeps its unpopped entries in order, then takes the RAM return and
      // then the bypassed push.
      wire             keep_second = (buffer_count_reg == 2'd2);
      wire             keep_head = (buffer_count_reg != 2'd0) & ~pop;
      wire [WIDTH-1:0] first_arrival = read_pending_reg ? ram_read_data : s_data;

      always @(posedge clk) begin
        if (pop && keep_second) begin
          head_reg <= second_reg;
        end else if (!keep_head) begin
          head_reg <= first_arrival;
        end

        if (keep_head && !keep_second) begin
          second_reg <= first_arrival;
        end else if (!keep_head && !(pop && keep_second)) begin
          second_reg <= s_data;
        end else if (pop && keep_second) begin
          second_reg <= first_arrival;
        end
      end

      assign m_valid = valid_reg;
      assign m_data  = head_reg;
    end
  endgenerate

endmodule
