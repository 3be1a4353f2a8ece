// RAM wrapper test against a per-address model, both wrappers side by side.
module tb_ram #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter SEED   = 1,
    parameter CYCLES = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // SINGLE PORT
  logic              sp_enable;
  logic              sp_write;
  logic [ADDR_W-1:0] sp_address;
  logic [ WIDTH-1:0] sp_write_data;
  logic [ WIDTH-1:0] sp_read_data;

  dmsc_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_sp (
      .clk       (clk),
      .enable    (sp_enable),
      .write     (sp_write),
      .address   (sp_address),
      .write_data(sp_write_data),
      .read_data (sp_read_data)
  );

  // ONE READ ONE WRITE
  logic              read_enable;
  logic [ADDR_W-1:0] read_address;
  logic [ WIDTH-1:0] read_data;
  logic              write_enable;
  logic [ADDR_W-1:0] write_address;
  logic [ WIDTH-1:0] write_data;

  dmsc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_1r1w (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int position = 0; position < WIDTH; position += 32) begin
      value = (value << 32) | WIDTH'(random_word());
    end
    return value;
  endfunction

  // Addresses near recent ones, so reads find written data in large arrays
  function automatic logic [ADDR_W-1:0] random_address(int window_base);
    int window = (DEPTH < 64) ? DEPTH : 64;
    if (random_chance(10)) return ADDR_W'(random_below(DEPTH));
    return ADDR_W'((window_base + random_below(window)) % DEPTH);
  endfunction

  logic [WIDTH-1:0] sp_model[DEPTH];
  bit sp_known[DEPTH];
  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  logic [WIDTH-1:0] sp_expected;
  bit sp_expected_known;
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int window_base;
  int sp_reads;
  int reads;
  int collisions;
  int percent;

  initial begin
    done = 1'b0;
    random_seed();
    sp_enable = 1'b0;
    sp_write = 1'b0;
    sp_address = '0;
    sp_write_data = '0;
    read_enable = 1'b0;
    read_address = '0;
    write_enable = 1'b0;
    write_address = '0;
    write_data = '0;
    for (int address = 0; address < DEPTH; address++) begin
      sp_known[address] = 1'b0;
      known[address] = 1'b0;
    end
    sp_expected_known = 1'b0;
    expected_known = 1'b0;
    window_base = 0;
    sp_reads = 0;
    reads = 0;
    collisions = 0;
    percent = 50;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // READ CHECK
      // Read data appears the cycle after a read and holds until the next read.
      if (sp_expected_known && sp_read_data !== sp_expected) begin
        $fatal(1, "tb_ram sp %0dx%0d: read %h, expected %h", WIDTH, DEPTH, sp_read_data,
               sp_expected);
      end
      if (expected_known && read_data !== expected) begin
        $fatal(1, "tb_ram 1r1w %0dx%0d: read %h, expected %h", WIDTH, DEPTH, read_data, expected);
      end

      if (cycle % 500 == 0) begin
        window_base = random_below(DEPTH);
        percent = 10 + random_below(90);
      end

      // SINGLE PORT TRAFFIC
      sp_enable = random_chance(percent);
      sp_write = random_chance(50);
      sp_address = random_address(window_base);
      sp_write_data = random_data();
      if (sp_enable && sp_write) begin
        sp_model[sp_address] = sp_write_data;
        sp_known[sp_address] = 1'b1;
      end else if (sp_enable) begin
        sp_expected = sp_model[sp_address];
        sp_expected_known = sp_known[sp_address];
        sp_reads += int'(sp_known[sp_address]);
      end

      // ONE READ ONE WRITE TRAFFIC
      read_enable = random_chance(percent);
      write_enable = random_chance(percent);
      read_address = random_address(window_base);
      write_address = random_chance(25) ? read_address : random_address(window_base);
      write_data = random_data();
      if (read_enable) begin
        expected = model[read_address];
        expected_known = known[read_address];
        reads += int'(known[read_address]);
        collisions += int'(write_enable && write_address == read_address && known[read_address]);
      end
      if (write_enable) begin
        model[write_address] = write_data;
        known[write_address] = 1'b1;
      end
    end

    // BACKDOOR
    // Testbenches reach the flop array by its instance path for error injection. The
    // macro build has no such array.
`ifndef DMSC_ASAP7_MACROS
    begin
      @(negedge clk);
      sp_enable = 1'b0;
      read_enable = 1'b0;
      write_enable = 1'b0;
      for (int trial = 0; trial < 32; trial++) begin
        logic [ADDR_W-1:0] address;
        logic [ WIDTH-1:0] value;
        address = ADDR_W'(random_below(DEPTH));
        value = random_data();
        u_sp.g_flop.memory[address] = value;
        u_1r1w.g_flop.memory[address] = ~value;
        sp_enable = 1'b1;
        sp_write = 1'b0;
        sp_address = address;
        read_enable = 1'b1;
        read_address = address;
        @(negedge clk);
        sp_enable   = 1'b0;
        read_enable = 1'b0;
        if (sp_read_data !== value || read_data !== ~value) begin
          $fatal(1, "tb_ram %0dx%0d: backdoor word not read back", WIDTH, DEPTH);
        end
      end
    end
`endif

    if (sp_reads < CYCLES / 20 || reads < CYCLES / 20 || collisions < 10) begin
      $fatal(1, "tb_ram %0dx%0d: too few checked reads (%0d, %0d, %0d collisions)", WIDTH, DEPTH,
             sp_reads, reads, collisions);
    end
    $display("PASS ram WIDTH=%0d DEPTH=%0d (%0d and %0d checked reads, %0d collisions)", WIDTH,
             DEPTH, sp_reads, reads, collisions);
    done = 1'b1;
  end

endmodule
