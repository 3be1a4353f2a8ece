// Data array test: random commands and bank writes against a line model, with bit flips.
module tb;

  parameter CACHE_SETS = 64;
  parameter CACHE_WAYS = 4;
  parameter DATA_BANKS = 4;
  parameter SEED = 1;
  parameter CYCLES = 30000;

  `include "tb_random.svh"

  localparam TAG_W = 8;
  localparam TAG_GROUPS = 16;  // 16 tags in each
  localparam SET_W = $clog2(CACHE_SETS);
  localparam WAY_W = $clog2(CACHE_WAYS);
  localparam LINES = CACHE_SETS * CACHE_WAYS;
  localparam STORE_WORD_W = 73;  // 64 data, poison, 8 check bits

  bit clk;
  initial forever #5 clk = ~clk;

  logic             rst;
  logic             s_cmd_valid;
  logic             s_cmd_write;
  logic [SET_W-1:0] s_cmd_set;
  logic [WAY_W-1:0] s_cmd_way;
  logic [TAG_W-1:0] s_cmd_tag;
  logic [    511:0] s_cmd_data;
  logic [      7:0] s_cmd_poison;
  logic             m_rd_valid;
  logic [TAG_W-1:0] m_rd_tag;
  logic [    511:0] m_rd_data;
  logic [      7:0] m_rd_poison;
  logic [      7:0] m_rd_single;
  logic [      7:0] m_rd_double;
  logic [     63:0] m_rd_syndromes;
  logic [    127:0] m_rd_double_group;  // TAG_GROUPS x 8
  logic             s_bwq_valid;
  logic             s_bwq_ready;
  logic [SET_W-1:0] s_bwq_set;
  logic [WAY_W-1:0] s_bwq_way;
  logic [TAG_W-1:0] s_bwq_tag;
  logic [    511:0] s_bwq_data;
  logic [      7:0] s_bwq_poison;
  logic             m_bwq_done_valid;
  logic [TAG_W-1:0] m_bwq_done_tag;

  dmsc_data_array #(
      .CACHE_WAYS(CACHE_WAYS),
      .CACHE_SETS(CACHE_SETS),
      .DATA_BANKS(DATA_BANKS),
      .TAG_W     (TAG_W),
      .TAG_GROUPS(TAG_GROUPS)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .s_cmd_valid      (s_cmd_valid),
      .s_cmd_write      (s_cmd_write),
      .s_cmd_set        (s_cmd_set),
      .s_cmd_way        (s_cmd_way),
      .s_cmd_tag        (s_cmd_tag),
      .s_cmd_data       (s_cmd_data),
      .s_cmd_poison     (s_cmd_poison),
      .m_rd_valid       (m_rd_valid),
      .m_rd_tag         (m_rd_tag),
      .m_rd_data        (m_rd_data),
      .m_rd_poison      (m_rd_poison),
      .m_rd_single      (m_rd_single),
      .m_rd_double      (m_rd_double),
      .m_rd_syndromes   (m_rd_syndromes),
      .m_rd_double_group(m_rd_double_group),
      .s_bwq_valid      (s_bwq_valid),
      .s_bwq_ready      (s_bwq_ready),
      .s_bwq_set        (s_bwq_set),
      .s_bwq_way        (s_bwq_way),
      .s_bwq_tag        (s_bwq_tag),
      .s_bwq_data       (s_bwq_data),
      .s_bwq_poison     (s_bwq_poison),
      .m_bwq_done_valid (m_bwq_done_valid),
      .m_bwq_done_tag   (m_bwq_done_tag)
  );

  // BIT FLIPS
  // Flips go straight into the RAM model of one bank, between clock edges.
  logic                                                    inject_valid;
  int                                                      inject_bank;
  logic [$clog2(CACHE_SETS / DATA_BANKS * CACHE_WAYS)-1:0] inject_address;
  logic [                              8*STORE_WORD_W-1:0] inject_mask;

  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_inject
    always @(negedge clk) begin
      if (inject_valid && inject_bank == bank) begin
        dut.g_bank[bank].u_ram.g_flop.memory[inject_address] ^= inject_mask;
      end
    end
  end

  // MODEL
  // Each line holds its data, poison and the flips injected per word since its last write.
  // A line is known once it has been written.
  typedef struct {
    bit [TAG_W-1:0] tag;
    bit [511:0]     data;
    bit [7:0]       poison;
    int             flips[8];
    bit             is_read;
    bit             known;
  } result_t;

  typedef struct {
    int             line;
    bit [TAG_W-1:0] tag;
    bit [511:0]     data;
    bit [7:0]       poison;
  } queued_t;

  bit              line_known        [LINES];
  bit      [511:0] line_data         [LINES];
  bit      [  7:0] line_poison       [LINES];
  int              line_flips        [LINES]                                              [8];
  int              line_queued       [LINES];  // bank writes not yet done
  int              line_busy         [LINES];  // cycle until which a command is in flight

  result_t         expected_read     [    $];
  queued_t         queued_write      [    $];
  int              cycle;
  int              reads;
  int              writes;
  int              queue_writes;
  int              singles;
  int              doubles;
  int              queue_full_cycles;
  int              cmd_percent;
  int              bwq_percent;
  int              hot_percent;
  int              next_tag;
  bit              bwq_held;

  function automatic logic [TAG_W-1:0] next_tag_value();
    next_tag = (next_tag + 1) % (1 << TAG_W);
    return TAG_W'(next_tag);
  endfunction

  function automatic logic [511:0] random_line();
    logic [511:0] value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = random_word();
    return value;
  endfunction

  function automatic int line_of(logic [SET_W-1:0] set, logic [WAY_W-1:0] way);
    return int'(set) * CACHE_WAYS + int'(way);
  endfunction

  function automatic int bank_of(int line);
    return (line / CACHE_WAYS) % DATA_BANKS;
  endfunction

  function automatic int bank_address_of(int line);
    return (line / CACHE_WAYS / DATA_BANKS) * CACHE_WAYS + line % CACHE_WAYS;
  endfunction

  // A few hot lines take most traffic, so queued writes and commands meet often.
  function automatic int random_line_index();
    if (random_chance(hot_percent)) return random_below(8) * (LINES / 8);
    return random_below(LINES);
  endfunction

  task automatic clear_model_on_reset();
    expected_read.delete();
    // Queued writes may or may not have reached the array, so their lines become unknown.
    foreach (queued_write[entry]) begin
      line_known[queued_write[entry].line]  = 1'b0;
      line_queued[queued_write[entry].line] = 0;
    end
    queued_write.delete();
  endtask

  task automatic drive_command();
    int line;
    s_cmd_valid = 1'b0;
    if (!random_chance(cmd_percent)) return;
    line = random_line_index();
    if (line_queued[line] != 0) return;
    if (bwq_held && line == line_of(s_bwq_set, s_bwq_way)) return;
    s_cmd_valid = 1'b1;
    s_cmd_write = !line_known[line] || random_chance(40);
    s_cmd_set = SET_W'(line / CACHE_WAYS);
    s_cmd_way = WAY_W'(line % CACHE_WAYS);
    s_cmd_tag = next_tag_value();
    line_busy[line] = cycle + 3;
    if (s_cmd_write) begin
      s_cmd_data = random_line();
      s_cmd_poison = random_chance(10) ? 8'(random_word()) : 8'h00;
      line_known[line] = 1'b1;
      line_data[line] = s_cmd_data;
      line_poison[line] = s_cmd_poison;
      for (int word = 0; word < 8; word++) line_flips[line][word] = 0;
      writes++;
    end else begin
      result_t result;
      result.tag     = s_cmd_tag;
      result.data    = line_data[line];
      result.poison  = line_poison[line];
      result.flips   = line_flips[line];
      result.is_read = 1'b1;
      result.known   = line_known[line];
      expected_read.push_back(result);
      reads++;
    end
  endtask

  task automatic drive_bank_write();
    int line;
    // A write offered and not taken is held unchanged.
    if (bwq_held) return;
    s_bwq_valid = 1'b0;
    if (!random_chance(bwq_percent)) return;
    line = random_line_index();
    if (s_cmd_valid && line == line_of(s_cmd_set, s_cmd_way)) return;
    s_bwq_valid  = 1'b1;
    s_bwq_set    = SET_W'(line / CACHE_WAYS);
    s_bwq_way    = WAY_W'(line % CACHE_WAYS);
    s_bwq_tag    = next_tag_value();
    s_bwq_data   = random_line();
    s_bwq_poison = random_chance(10) ? 8'(random_word()) : 8'h00;
  endtask

  // Flip one or two bits in some words of a line that nothing is touching.
  task automatic drive_flips();
    int line;
    inject_valid = 1'b0;
    if (!random_chance(5)) return;
    line = random_line_index();
    if (!line_known[line] || line_queued[line] != 0 || line_busy[line] >= cycle) return;
    if (s_cmd_valid && line == line_of(s_cmd_set, s_cmd_way)) return;
    if (s_bwq_valid && line == line_of(s_bwq_set, s_bwq_way)) return;
    inject_mask = '0;
    for (int word = 0; word < 8; word++) begin
      if (line_flips[line][word] == 0 && random_chance(30)) begin
        int first;
        int second;
        first = random_below(STORE_WORD_W);
        inject_mask[word*STORE_WORD_W+first] = 1'b1;
        line_flips[line][word] = 1;
        if (random_chance(40)) begin
          second = (first + 1 + random_below(STORE_WORD_W - 1)) % STORE_WORD_W;
          inject_mask[word*STORE_WORD_W+second] = 1'b1;
          line_flips[line][word] = 2;
        end
      end
    end
    inject_valid   = 1'b1;
    inject_bank    = bank_of(line);
    inject_address = $bits(inject_address)'(bank_address_of(line));
  endtask

  // Results appear three cycles after their command, so a queue with a due cycle checks
  // both the value and the fixed latency.
  int read_due[$];

  task automatic check_outputs();
    if (read_due.size() != 0 && read_due[0] == cycle) begin
      result_t result;
      void'(read_due.pop_front());
      result = expected_read.pop_front();
      if (!m_rd_valid) $fatal(1, "cycle %0d: read result missing", cycle);
      if (m_rd_tag != result.tag) $fatal(1, "read tag %0d, expected %0d", m_rd_tag, result.tag);
      if (result.known) begin
        for (int word = 0; word < 8; word++) begin
          bit single;
          bit double;
          single = (result.flips[word] == 1);
          double = (result.flips[word] == 2);
          if ((m_rd_syndromes[word*8+:8] != 0) != (single | double)) begin
            $fatal(1, "tag %0d word %0d: syndrome %h with %0d flips", m_rd_tag, word,
                   m_rd_syndromes[word*8+:8], result.flips[word]);
          end
          if (m_rd_single[word] != single || m_rd_double[word] != double) begin
            $fatal(1, "tag %0d word %0d: single %0b double %0b, flips %0d", m_rd_tag, word,
                   m_rd_single[word], m_rd_double[word], result.flips[word]);
          end
          if (!double && (m_rd_data[word*64+:64] != result.data[word*64+:64] ||
                          m_rd_poison[word] != result.poison[word])) begin
            $fatal(1, "tag %0d word %0d: data %h poison %0b, expected %h %0b", m_rd_tag, word,
                   m_rd_data[word*64+:64], m_rd_poison[word], result.data[word*64+:64],
                   result.poison[word]);
          end
        end
        singles += $countones(m_rd_single);
        doubles += $countones(m_rd_double);
      end
    end else if (m_rd_valid) begin
      $fatal(1, "cycle %0d: unexpected read result", cycle);
    end

    // The group copy holds the double-bit flags in the read tag's group alone.
    if (m_rd_double_group != (m_rd_valid ? 128'(m_rd_double) << (8 * (m_rd_tag >> 4)) : '0)) begin
      $fatal(1, "cycle %0d: tag %0d double %h, group copy %h", cycle, m_rd_tag, m_rd_double,
             m_rd_double_group);
    end

    if (m_bwq_done_valid) begin
      queued_t done;
      if (queued_write.size() == 0) $fatal(1, "bank write done with none queued");
      done = queued_write.pop_front();
      if (m_bwq_done_tag != done.tag) begin
        $fatal(1, "bank write done tag %0d, expected %0d", m_bwq_done_tag, done.tag);
      end
      line_known[done.line]  = 1'b1;
      line_data[done.line]   = done.data;
      line_poison[done.line] = done.poison;
      for (int word = 0; word < 8; word++) line_flips[done.line][word] = 0;
      line_queued[done.line]--;
      queue_writes++;
    end
  endtask

  task automatic accept_inputs();
    if (s_cmd_valid && !s_cmd_write) read_due.push_back(cycle + 3);
    if (s_bwq_valid && s_bwq_ready) begin
      int line;
      line = line_of(s_bwq_set, s_bwq_way);
      queued_write.push_back('{line, s_bwq_tag, s_bwq_data, s_bwq_poison});
      line_queued[line]++;
    end
    bwq_held = s_bwq_valid && !s_bwq_ready;
    if (bwq_held) queue_full_cycles++;
  endtask

  task automatic step(input bit traffic);
    @(negedge clk);
    cycle++;
    check_outputs();
    if (traffic) begin
      drive_command();
      drive_bank_write();
      drive_flips();
    end else begin
      s_cmd_valid = 1'b0;
      if (!bwq_held) s_bwq_valid = 1'b0;
      inject_valid = 1'b0;
    end
    #1;
    accept_inputs();
  endtask

  initial begin
    random_seed();
    rst = 1'b1;
    s_cmd_valid = 1'b0;
    s_cmd_write = 1'b0;
    s_cmd_set = '0;
    s_cmd_way = '0;
    s_cmd_tag = '0;
    s_cmd_data = '0;
    s_cmd_poison = '0;
    s_bwq_valid = 1'b0;
    s_bwq_set = '0;
    s_bwq_way = '0;
    s_bwq_tag = '0;
    s_bwq_data = '0;
    s_bwq_poison = '0;
    inject_valid = 1'b0;
    bwq_held = 1'b0;
    cycle = 0;
    next_tag = 0;
    reads = 0;
    writes = 0;
    queue_writes = 0;
    singles = 0;
    doubles = 0;
    queue_full_cycles = 0;
    cmd_percent = 60;
    bwq_percent = 40;
    hot_percent = 30;
    for (int line = 0; line < LINES; line++) begin
      line_known[line]  = 1'b0;
      line_queued[line] = 0;
      line_busy[line]   = 0;
    end
    repeat (3) @(negedge clk);
    rst = 1'b0;

    for (int step_count = 0; step_count < CYCLES; step_count++) begin
      if (step_count % 1000 == 0) begin
        cmd_percent = (random_below(4) == 0) ? 100 : 20 + random_below(80);
        bwq_percent = 10 + random_below(90);
        hot_percent = random_below(80);
      end

      if (step_count == CYCLES / 2) begin
        // Reset in traffic, then a command and a bank write in the first cycle after it.
        @(negedge clk);
        cycle++;
        rst = 1'b1;
        s_cmd_valid = 1'b0;
        inject_valid = 1'b0;
        @(negedge clk);
        cycle++;
        rst = 1'b0;
        clear_model_on_reset();
        read_due.delete();
        s_bwq_valid = 1'b0;
        bwq_held = 1'b0;
        cmd_percent = 100;
        bwq_percent = 100;
        drive_command();
        drive_bank_write();
        #1;
        accept_inputs();
        continue;
      end

      step(1'b1);
    end

    // DRAIN
    for (int drain = 0; drain < 64; drain++) step(1'b0);
    if (queued_write.size() != 0) $fatal(1, "%0d bank writes never done", queued_write.size());
    if (expected_read.size() != 0) $fatal(1, "%0d reads never returned", expected_read.size());

    // BANK WRITE THROUGHPUT
    // With P5 idle every queued write takes one cycle.
    begin
      int first;
      int done_count;
      first = -1;
      done_count = 0;
      for (int drain = 0; drain < 40; drain++) begin
        step(1'b0);
        if (drain < 8) begin
          int line;
          line = drain * CACHE_WAYS;
          s_bwq_valid  = 1'b1;
          s_bwq_set    = SET_W'(line / CACHE_WAYS);
          s_bwq_way    = WAY_W'(line % CACHE_WAYS);
          s_bwq_tag    = next_tag_value();
          s_bwq_data   = random_line();
          s_bwq_poison = '0;
          #1;
          accept_inputs();
        end
        if (m_bwq_done_valid) begin
          if (first < 0) first = drain;
          done_count++;
        end else if (first >= 0 && done_count < 8) begin
          $fatal(1, "bank write queue idle with writes queued and P5 free");
        end
      end
      if (done_count != 8) $fatal(1, "%0d of 8 bank writes done", done_count);
    end

    if (singles == 0 || doubles == 0 || queue_full_cycles == 0 || queue_writes < CYCLES / 20) begin
      $fatal(1, "weak coverage: %0d singles, %0d doubles, %0d full cycles, %0d bank writes",
             singles, doubles, queue_full_cycles, queue_writes);
    end
    $display(
        "PASS data_array SETS=%0d WAYS=%0d BANKS=%0d SEED=%0d (%0d reads, %0d writes, %0d bank writes, %0d single, %0d double)",
        CACHE_SETS, CACHE_WAYS, DATA_BANKS, SEED, reads, writes, queue_writes, singles, doubles);
    $finish;
  end

endmodule
