// Memory request unit test: random misses, victims, handovers and whole-line host writes against a reordering memory model.
// Integer indices below use only their low bits.
/* verilator lint_off UNUSEDSIGNAL */
module tb;

  parameter TRACKERS = 16;
  parameter VICTIM_LINES = 4;
  parameter WRITE_TABLE = 8;
  parameter FAILED_TABLE = 4;
  parameter BLOCKED_READS = 2;
  parameter ADDRESSES = 12;
  parameter SEED = 1;
  parameter CYCLES = 40000;

  `include "tb_random.svh"

  localparam TRACKER_W = $clog2(TRACKERS);

  bit clk;
  initial forever #5 clk = ~clk;

  logic                 rst;
  logic                 s_miss_valid;
  logic [TRACKER_W-1:0] s_miss_tracker;
  logic [         41:0] s_miss_la;
  logic                 s_miss_prefetch;
  logic                 s_handover_valid;
  logic [TRACKER_W-1:0] s_handover_from;
  logic [TRACKER_W-1:0] s_handover_to;
  logic                 victim_available;
  logic                 victim_reserve;
  logic                 s_victim_valid;
  logic [         41:0] s_victim_la;
  logic [        511:0] s_victim_data;
  logic [         63:0] s_victim_strb;
  logic [          7:0] s_victim_poison;
  logic                 m_fill_valid;
  logic                 m_fill_ready;
  logic [TRACKER_W-1:0] m_fill_tracker;
  logic [TRACKER_W-1:0] m_fill_origin;
  logic [        511:0] m_fill_data;
  logic [          7:0] m_fill_poison;
  logic                 m_mrd_valid;
  logic                 m_mrd_ready;
  logic [         41:0] m_mrd_la;
  logic [          7:0] m_mrd_tag;
  logic                 m_mrd_prefetch;
  logic                 s_mrd_valid;
  logic                 s_mrd_ready;
  logic [          7:0] s_mrd_tag;
  logic [        511:0] s_mrd_data;
  logic [          7:0] s_mrd_poison;
  logic                 s_mrd_error;
  logic                 m_mwr_valid;
  logic                 m_mwr_ready;
  logic [         41:0] m_mwr_la;
  logic [          7:0] m_mwr_tag;
  logic [        511:0] m_mwr_data;
  logic [         63:0] m_mwr_strb;
  logic [          7:0] m_mwr_poison;
  logic                 s_mwr_valid;
  logic [          7:0] s_mwr_tag;
  logic                 s_mwr_error;
  logic                 release_all;
  logic [WRITE_TABLE-1:0] write_busy;
  logic                   failed_overflow_out;
  logic                   s_whole_valid;
  logic [           41:0] s_whole_la;
  logic [           41:0] hit_la;
  logic                   hit_failed;

  dmsc_mem_req #(
      .TRACKERS     (TRACKERS),
      .VICTIM_LINES (VICTIM_LINES),
      .WRITE_TABLE  (WRITE_TABLE),
      .FAILED_TABLE (FAILED_TABLE),
      .BLOCKED_READS(BLOCKED_READS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .s_miss_valid    (s_miss_valid),
      .s_miss_tracker  (s_miss_tracker),
      .s_miss_la       (s_miss_la),
      .s_miss_prefetch (s_miss_prefetch),
      .s_handover_valid(s_handover_valid),
      .s_handover_from (s_handover_from),
      .s_handover_to   (s_handover_to),
      .victim_available(victim_available),
      .victim_reserve  (victim_reserve),
      .s_victim_valid  (s_victim_valid),
      .s_victim_la     (s_victim_la),
      .s_victim_data   (s_victim_data),
      .s_victim_strb   (s_victim_strb),
      .s_victim_poison (s_victim_poison),
      .m_fill_valid    (m_fill_valid),
      .m_fill_ready    (m_fill_ready),
      .m_fill_tracker  (m_fill_tracker),
      .m_fill_origin   (m_fill_origin),
      .m_fill_data     (m_fill_data),
      .m_fill_poison   (m_fill_poison),
      .m_mrd_valid     (m_mrd_valid),
      .m_mrd_ready     (m_mrd_ready),
      .m_mrd_la        (m_mrd_la),
      .m_mrd_tag       (m_mrd_tag),
      .m_mrd_prefetch  (m_mrd_prefetch),
      .s_mrd_valid     (s_mrd_valid),
      .s_mrd_ready     (s_mrd_ready),
      .s_mrd_tag       (s_mrd_tag),
      .s_mrd_data      (s_mrd_data),
      .s_mrd_poison    (s_mrd_poison),
      .s_mrd_error     (s_mrd_error),
      .m_mwr_valid     (m_mwr_valid),
      .m_mwr_ready     (m_mwr_ready),
      .m_mwr_la        (m_mwr_la),
      .m_mwr_tag       (m_mwr_tag),
      .m_mwr_data      (m_mwr_data),
      .m_mwr_strb      (m_mwr_strb),
      .m_mwr_poison    (m_mwr_poison),
      .s_mwr_valid     (s_mwr_valid),
      .s_mwr_tag       (s_mwr_tag),
      .s_mwr_error     (s_mwr_error),
      .release_all     (release_all),
      .failed_overflow (failed_overflow_out),
      .s_whole_valid   (s_whole_valid),
      .s_whole_la      (s_whole_la),
      .write_busy      (write_busy),
      .hit_la          (hit_la),
      .hit_failed      (hit_failed)
  );

  // MEMORY MODEL
  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit [7:0]   poison;
    bit         stale;  // a whole-line host write came after it
  } line_write_t;

  typedef struct {
    int          tag;
    bit [41:0]   la;
    line_write_t payload;
    int          due;
    bit          error;
  } memory_write_t;

  typedef struct {
    int        tracker;
    bit [41:0] la;
    int        due;
  } memory_read_t;

  bit [41:0] address_pool[ADDRESSES];
  bit [511:0] memory_data[bit [41:0]];
  bit [7:0] memory_poison[bit [41:0]];
  int accepted_writes[bit [41:0]];
  int completed_writes[bit [41:0]];
  line_write_t victim_queue[bit [41:0]][$];
  memory_write_t memory_writes[$];
  memory_read_t memory_reads[$];
  bit hold_la_valid;
  bit [41:0] hold_la;

  // FAILED-TABLE MODEL
  bit [41:0] failed[$];
  bit failed_overflow;
  bit [41:0] response_la;
  bit response_valid;
  bit response_error;
  bit response_full;
  bit response_stale;
  bit overflow_history[3];  // the model's flag now and in the two cycles before
  // A hit lookup is compared only once the line's entry has settled, two cycles after the
  // model last changed it.
  int last_change[bit [41:0]];
  int last_release;

  // TRACKERS
  bit tracker_busy[TRACKERS];
  bit tracker_issued[TRACKERS];
  bit tracker_returned[TRACKERS];
  bit [41:0] tracker_la[TRACKERS];
  int tracker_needed[TRACKERS];  // writes to complete before the read may issue
  bit [511:0] tracker_data[TRACKERS];
  bit [7:0] tracker_poison[TRACKERS];
  bit tracker_error[TRACKERS];
  bit tracker_overflow[TRACKERS];
  bit tracker_prefetch[TRACKERS];
  bit tracker_handed[TRACKERS];  // its read goes to tracker_target
  int tracker_target[TRACKERS];
  bit tracker_waiting[TRACKERS];  // takes another tracker's fill

  int cycle;
  int tokens;
  bit spend_tokens;
  int reads_done;
  int writes_done;
  int write_errors;
  int read_errors;
  int poisoned_fills;
  int parked_reads;
  int chained_writes;
  int overflows;
  int whole_percent;
  int whole_writes;
  int whole_clears;  // whole-line writes of a line in the table
  int stale_failures;  // failures of writes older than a whole-line write
  int hits_checked;
  int hits_failed;
  int overflow_checks;
  int miss_percent;
  int victim_percent;
  int ready_percent;
  int error_percent;
  int handover_percent;
  int prefetch_reads;
  int parked_prefetches;
  int handovers_early;  // before the read returned
  int handovers_staged;  // fill in the fill stage
  int handovers_held;  // fill in the output stage
  int handovers_spare;  // fill behind another in the output stage
  int handovers_taken;  // fill on offer, and held, in the cycle of the handover

  // R CHANNEL
  bit r_active;
  bit r_taken;
  bit fill_taken;
  bit mrd_taken;
  bit mwr_taken;

  function automatic logic [511:0] random_line();
    logic [511:0] value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = random_word();
    return value;
  endfunction

  function automatic bit [511:0] read_memory(bit [41:0] la);
    if (!memory_data.exists(la)) begin
      memory_data[la]   = 512'({12{la}});
      memory_poison[la] = '0;
    end
    return memory_data[la];
  endfunction

  function automatic bit is_failed(bit [41:0] la);
    foreach (failed[entry]) if (failed[entry] == la) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit la_read_busy(bit [41:0] la);
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (tracker_busy[tracker] && tracker_la[tracker] == la) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit tracker_free(int tracker);
    return !tracker_busy[tracker] && !tracker_waiting[tracker];
  endfunction

  function automatic int count(bit [41:0] la, ref int table_of[bit [41:0]]);
    return table_of.exists(la) ? table_of[la] : 0;
  endfunction

  // The table sees a response one cycle after memory sends it, in the same cycle as a
  // release driven then, and the release wins.
  task automatic apply_response();
    if (!response_valid) return;
    response_valid = 1'b0;
    if (response_error && response_stale) begin
      stale_failures++;
    end else if (response_error) begin
      last_change[response_la] = cycle;
      if (!is_failed(response_la)) begin
        if (failed.size() < FAILED_TABLE) failed.push_back(response_la);
        else begin
          if (!failed_overflow) overflows++;
          failed_overflow = 1'b1;
        end
      end
    end else if (response_full) begin
      last_change[response_la] = cycle;
      foreach (failed[entry]) begin
        if (failed[entry] == response_la) begin
          failed.delete(entry);
          break;
        end
      end
    end
  endtask

  // WHOLE-LINE HOST WRITE
  // The write takes its line out of the table, and every write of the line already handed
  // over, the one whose response was sent in the last cycle among them, no longer poisons it
  // when it fails. It is modelled before that response is applied.
  task automatic drive_whole(input bit traffic);
    bit [41:0] la;
    s_whole_valid = 1'b0;
    hit_la = address_pool[random_below(ADDRESSES)];
    if (!traffic || !random_chance(whole_percent)) return;
    la = address_pool[random_below(ADDRESSES)];
    if (la_read_busy(la)) return;
    s_whole_valid = 1'b1;
    s_whole_la = la;
    whole_writes++;
    last_change[la] = cycle;
    if (response_valid && response_la == la) response_stale = 1'b1;
    foreach (memory_writes[entry]) begin
      if (memory_writes[entry].la == la) memory_writes[entry].payload.stale = 1'b1;
    end
    if (victim_queue.exists(la)) begin
      for (int entry = 0; entry < victim_queue[la].size(); entry++) begin
        victim_queue[la][entry].stale = 1'b1;
      end
    end
    foreach (failed[entry]) begin
      if (failed[entry] == la) begin
        failed.delete(entry);
        whole_clears++;
        break;
      end
    end
  endtask

  task automatic clear_for_reset();
    // Writes still in flight are dropped with the memory side, which is reset too.
    accepted_writes.delete();
    completed_writes.delete();
    victim_queue.delete();
    memory_writes.delete();
    memory_reads.delete();
    failed.delete();
    failed_overflow = 1'b0;
    response_valid  = 1'b0;
    last_release    = cycle;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      tracker_busy[tracker] = 1'b0;
      tracker_handed[tracker] = 1'b0;
      tracker_waiting[tracker] = 1'b0;
    end
    tokens = 0;
    r_active = 1'b0;
    s_mrd_valid = 1'b0;
  endtask

  // CHECKS AT THE CLOCK EDGE
  // Inputs are driven after the falling edge and everything that transfers at the next
  // rising edge is checked and modelled a step later.
  task automatic check_transfers();
    // memory read request
    mrd_taken = m_mrd_valid && m_mrd_ready;
    if (mrd_taken) begin
      int tracker;
      tracker = int'(m_mrd_tag);
      if (tracker >= TRACKERS || !tracker_busy[tracker] || tracker_issued[tracker]) begin
        $fatal(1, "cycle %0d: unexpected read tag %0d", cycle, m_mrd_tag);
      end
      if (m_mrd_la != tracker_la[tracker]) $fatal(1, "read tag %0d with wrong address", tracker);
      if (m_mrd_prefetch != tracker_prefetch[tracker]) begin
        $fatal(1, "cycle %0d: read tag %0d with prefetch flag %0b", cycle, tracker, m_mrd_prefetch);
      end
      if (m_mrd_prefetch) prefetch_reads++;
      if (count(m_mrd_la, completed_writes) < tracker_needed[tracker]) begin
        $fatal(1, "cycle %0d: read of %h issued before %0d older writes completed", cycle,
               m_mrd_la, tracker_needed[tracker] - count(m_mrd_la, completed_writes));
      end
      tracker_issued[tracker] = 1'b1;
      memory_reads.push_back('{tracker, m_mrd_la, cycle + 1 + random_below(30)});
    end

    // memory write
    mwr_taken = m_mwr_valid && m_mwr_ready;
    if (mwr_taken) begin
      line_write_t expected;
      foreach (memory_writes[entry]) begin
        if (memory_writes[entry].la == m_mwr_la) begin
          $fatal(1, "cycle %0d: second write to %h outstanding", cycle, m_mwr_la);
        end
        if (memory_writes[entry].tag == int'(m_mwr_tag)) begin
          $fatal(1, "cycle %0d: write tag %0d reused", cycle, m_mwr_tag);
        end
      end
      if (!victim_queue.exists(m_mwr_la) || victim_queue[m_mwr_la].size() == 0) begin
        $fatal(1, "cycle %0d: write to %h with no victim", cycle, m_mwr_la);
      end
      expected = victim_queue[m_mwr_la].pop_front();
      if (m_mwr_data != expected.data || m_mwr_strb != expected.strb ||
          m_mwr_poison != expected.poison) begin
        $fatal(1, "cycle %0d: write to %h out of order or corrupted", cycle, m_mwr_la);
      end
      memory_writes.push_back('{int'(m_mwr_tag), m_mwr_la, expected, cycle + 1 + random_below(40),
                              random_chance(error_percent)});
    end

    // read return
    r_taken = s_mrd_valid && s_mrd_ready;
    if (r_taken) begin
      int tracker;
      tracker                   = int'(s_mrd_tag);
      tracker_returned[tracker] = 1'b1;
      tracker_data[tracker]     = s_mrd_data;
      tracker_poison[tracker]   = s_mrd_poison;
      tracker_error[tracker]    = s_mrd_error;
      tracker_overflow[tracker] = failed_overflow;
      if (s_mrd_error) read_errors++;
      r_active = 1'b0;
    end

    // overflow flag, shown from the second cycle after the model sets it and gone in the
    // cycle after a release
    if (overflow_history[0] && overflow_history[1] && overflow_history[2]) begin
      if (!failed_overflow_out) $fatal(1, "cycle %0d: overflow flag not shown", cycle);
      overflow_checks++;
    end
    if (!overflow_history[0] && !overflow_history[1] && failed_overflow_out) begin
      $fatal(1, "cycle %0d: overflow flag shown with no overflow", cycle);
    end

    // hit lookup
    if (cycle - last_release >= 2 && (!last_change.exists(hit_la) ||
                                      cycle - last_change[hit_la] >= 2)) begin
      if (hit_failed != is_failed(hit_la)) begin
        $fatal(1, "cycle %0d: hit lookup of %h gives %0b, expected %0b", cycle, hit_la, hit_failed,
               is_failed(hit_la));
      end
      hits_checked++;
      if (hit_failed) hits_failed++;
    end

    // fill
    fill_taken = m_fill_valid && m_fill_ready;
    if (m_fill_valid) begin
      int expected_target;
      expected_target = (tracker_handed[m_fill_origin] &&
                         !(s_handover_valid && s_handover_from == m_fill_origin)) ?
          tracker_target[m_fill_origin] : int'(m_fill_origin);
      if (int'(m_fill_tracker) != expected_target) begin
        $fatal(1, "cycle %0d: fill of tracker %0d offered to %0d, expected %0d", cycle,
               m_fill_origin, m_fill_tracker, expected_target);
      end
    end
    if (fill_taken) begin
      int tracker;
      bit [7:0] plain;
      bit [7:0] expected_poison;
      bit either;
      tracker = int'(m_fill_origin);
      if (!tracker_busy[tracker] || !tracker_returned[tracker]) begin
        $fatal(1, "cycle %0d: unexpected fill for tracker %0d", cycle, tracker);
      end
      plain  = tracker_poison[tracker];
      either = 1'b0;
      if (tracker_error[tracker] || is_failed(tracker_la[tracker])) begin
        expected_poison = 8'hff;
      end else if (tracker_overflow[tracker] != failed_overflow) begin
        expected_poison = 8'hff;
        either = 1'b1;
      end else begin
        expected_poison = failed_overflow ? 8'hff : plain;
      end
      if (m_fill_poison != expected_poison && !(either && m_fill_poison == plain)) begin
        $fatal(1, "cycle %0d: fill of %h poison %h, expected %h", cycle, tracker_la[tracker],
               m_fill_poison, expected_poison);
      end
      if (m_fill_data != tracker_data[tracker]) begin
        $fatal(1, "cycle %0d: fill of %h returned other data", cycle, tracker_la[tracker]);
      end
      if (m_fill_poison == 8'hff && plain != 8'hff) poisoned_fills++;
      tracker_busy[tracker] = 1'b0;
      if (tracker_handed[tracker]) begin
        tracker_handed[tracker] = 1'b0;
        tracker_waiting[tracker_target[tracker]] = 1'b0;
      end
      reads_done++;
    end
  endtask

  // MEMORY SIDE
  task automatic drive_memory();
    int pick;
    // write response, one per cycle, in any order
    s_mwr_valid = 1'b0;
    pick = -1;
    foreach (memory_writes[entry]) begin
      if (memory_writes[entry].due <= cycle &&
          !(hold_la_valid && memory_writes[entry].la == hold_la) && (pick < 0 || random_chance(
              30
          )))
        pick = entry;
    end
    if (pick >= 0) begin
      memory_write_t write;
      write = memory_writes[pick];
      memory_writes.delete(pick);
      if (!write.error) begin
        bit [511:0] data;
        data = read_memory(write.la);
        for (int byte_index = 0; byte_index < 64; byte_index++) begin
          if (write.payload.strb[byte_index])
            data[byte_index*8+:8] = write.payload.data[byte_index*8+:8];
        end
        memory_data[write.la] = data;
        for (int word = 0; word < 8; word++) begin
          if (write.payload.strb[word*8+:8] != 0)
            memory_poison[write.la][word] = write.payload.poison[word];
        end
      end else begin
        write_errors++;
      end
      completed_writes[write.la] = count(write.la, completed_writes) + 1;
      writes_done++;
      s_mwr_valid = 1'b1;
      s_mwr_tag = 8'(write.tag);
      s_mwr_error = write.error;
      response_valid = 1'b1;
      response_la = write.la;
      response_error = write.error;
      response_full = (write.payload.strb == '1);
      response_stale = write.payload.stale;
    end

    // read data, held until taken
    if (!r_active) begin
      pick = -1;
      foreach (memory_reads[entry]) begin
        if (memory_reads[entry].due <= cycle && (pick < 0 || random_chance(30))) pick = entry;
      end
      s_mrd_valid = 1'b0;
      if (pick >= 0) begin
        memory_read_t read;
        read = memory_reads[pick];
        memory_reads.delete(pick);
        r_active = 1'b1;
        s_mrd_valid = 1'b1;
        s_mrd_tag = 8'(read.tracker);
        s_mrd_data = read_memory(read.la);
        s_mrd_poison = random_chance(10) ? 8'(random_word()) : memory_poison[read.la];
        s_mrd_error = random_chance(error_percent);
      end
    end

    m_mrd_ready  = random_chance(ready_percent);
    m_mwr_ready  = random_chance(ready_percent);
    m_fill_ready = random_chance(ready_percent);
  endtask

  // SLICE SIDE
  task automatic drive_slice(input bit traffic);
    s_miss_valid = 1'b0;
    s_miss_prefetch = 1'b0;
    s_handover_valid = 1'b0;
    s_victim_valid = 1'b0;
    victim_reserve = 1'b0;
    release_all = 1'b0;
    if (!traffic) begin
      if (tokens > 0 && spend_tokens) begin
        // Spend the remaining reservations on addresses with no read outstanding.
        for (int attempt = 0; attempt < ADDRESSES; attempt++) begin
          bit [41:0] la;
          la = address_pool[random_below(ADDRESSES)];
          if (!la_read_busy(la)) begin
            drive_victim(la);
            break;
          end
        end
      end
      return;
    end

    // miss
    if (random_chance(miss_percent)) begin
      int start;
      start = random_below(TRACKERS);
      for (int step = 0; step < TRACKERS; step++) begin
        int tracker;
        bit [41:0] la;
        tracker = (start + step) % TRACKERS;
        la = address_pool[random_below(ADDRESSES)];
        if (tracker_free(tracker) && !la_read_busy(la)) begin
          start_miss(tracker, la, random_chance(30));
          break;
        end
      end
    end

    // handover of an outstanding read to a free tracker
    if (random_chance(handover_percent)) begin
      int from;
      int to;
      from = random_below(TRACKERS);
      to   = random_below(TRACKERS);
      if (tracker_busy[from] && !tracker_handed[from] && tracker_free(
              to
          ) && !(s_miss_valid && int'(s_miss_tracker) == to)) begin
        drive_handover(from, to);
      end
    end

    // victim into an earlier reservation
    if (tokens > 0 && random_chance(victim_percent)) begin
      bit [41:0] la;
      la = address_pool[random_below(ADDRESSES)];
      if (!la_read_busy(la)) drive_victim(la);
    end

    // reservation
    if (victim_available && random_chance(victim_percent + 10)) begin
      victim_reserve = 1'b1;
      tokens++;
    end

    // release, only with no read outstanding so every fill has one expected outcome
    if (random_chance(1)) begin
      bit idle;
      idle = 1'b1;
      for (int tracker = 0; tracker < TRACKERS; tracker++) if (tracker_busy[tracker]) idle = 1'b0;
      if (idle) begin
        release_all = 1'b1;
        failed.delete();
        failed_overflow = 1'b0;
        last_release = cycle;
      end
    end
  endtask

  task automatic start_miss(int tracker, bit [41:0] la, bit prefetch);
    s_miss_valid = 1'b1;
    s_miss_tracker = TRACKER_W'(tracker);
    s_miss_la = la;
    s_miss_prefetch = prefetch;
    tracker_busy[tracker] = 1'b1;
    tracker_issued[tracker] = 1'b0;
    tracker_returned[tracker] = 1'b0;
    tracker_la[tracker] = la;
    tracker_needed[tracker] = count(la, accepted_writes);
    tracker_prefetch[tracker] = prefetch;
    tracker_handed[tracker] = 1'b0;
  endtask

  // Outputs that depend on registers only are settled at the falling edge, so the place of
  // the handed-over fill is read from them.
  task automatic drive_handover(int from, int to);
    s_handover_valid = 1'b1;
    s_handover_from = TRACKER_W'(from);
    s_handover_to = TRACKER_W'(to);
    tracker_handed[from] = 1'b1;
    tracker_target[from] = to;
    tracker_waiting[to] = 1'b1;
    if (dut.spare_valid_reg && int'(dut.spare_origin) == from) handovers_spare++;
    else if (dut.held_valid_reg && int'(dut.held_origin) == from) handovers_held++;
    else if (dut.f1_valid_reg && int'(dut.f1_tracker_reg) == from) handovers_staged++;
    else handovers_early++;
  endtask

  task automatic drive_victim(bit [41:0] la);
    line_write_t write;
    write.data = random_line();
    write.strb = random_chance(60) ? '1 : {random_word(), random_word()};
    write.poison = random_chance(10) ? 8'(random_word()) : '0;
    write.stale = 1'b0;
    s_victim_valid = 1'b1;
    s_victim_la = la;
    s_victim_data = write.data;
    s_victim_strb = write.strb;
    s_victim_poison = write.poison;
    tokens--;
    victim_queue[la].push_back(write);
    if (count(la, accepted_writes) != count(la, completed_writes)) chained_writes++;
    accepted_writes[la] = count(la, accepted_writes) + 1;
  endtask

  // CYCLE MODEL
  // Every cycle of the test runs through this one process, so the model is expanded once
  // in the generated code. The sequence below hands it a step through the request count
  // and the step options, and waits until it has checked that cycle's transfers.
  int steps_requested = 0;
  int steps_done = 0;
  bit step_traffic;
  bit step_count_parked;
  bit step_reset_release;  // the first cycle after a reset in traffic
  bit step_release_hold;  // free the held address and make every write due
  bit step_expect_response;
  bit step_drop_hold;
  bit step_inject_miss;
  bit step_inject_victim;
  bit step_late_victim;  // a victim after the checks, checked again a step later
  int step_inject_tracker;
  bit [41:0] step_inject_la;
  bit step_inject_prefetch;
  bit step_handover;
  int step_handover_from;
  int step_handover_to;
  int step_fill_ready;  // 0 or 1 forces the fill ready, -1 leaves it random
  bit step_watch;  // follow the fill of step_handover_from while it is offered
  int step_watch_handover;  // the offer cycle of the handover, counted from 1
  int step_watch_release;  // the offer cycle from which the fill may be taken
  int watch_offers;
  int watch_own;  // offer cycles with the origin as target
  int watch_handed;  // offer cycles with the handover's target

  task automatic model_cycle();
    @(negedge clk);
    cycle++;
    if (step_reset_release) begin
      rst = 1'b0;
      clear_for_reset();
      s_mwr_valid  = 1'b0;
      s_whole_valid = 1'b0;
      miss_percent = 100;
      drive_slice(1'b1);
      if (!victim_available) $fatal(1, "no victim entry after reset");
      if (!victim_reserve) begin
        victim_reserve = 1'b1;
        tokens++;
      end
      if (!s_miss_valid) $fatal(1, "no miss after reset");
    end else begin
      drive_whole(step_traffic);
      apply_response();
      if (step_release_hold) begin
        hold_la_valid = 1'b0;
        foreach (memory_writes[entry]) memory_writes[entry].due = cycle;
      end
      drive_memory();
      drive_slice(step_traffic);
      if (step_expect_response && !s_mwr_valid) $fatal(1, "race: response not sent");
      if (step_inject_miss) start_miss(step_inject_tracker, step_inject_la, step_inject_prefetch);
      if (step_inject_victim) drive_victim(step_inject_la);
      if (step_drop_hold) hold_la_valid = 1'b0;
      if (step_handover) drive_handover(step_handover_from, step_handover_to);
      if (step_fill_ready >= 0) m_fill_ready = step_fill_ready[0];
      if (step_watch && m_fill_valid && int'(m_fill_origin) == step_handover_from) begin
        watch_offers++;
        if (watch_offers == step_watch_handover)
          drive_handover(step_handover_from, step_handover_to);
        m_fill_ready = watch_offers >= step_watch_release;
      end
    end
    // The slice holds a fill back in the cycle of its own handover.
    if (s_handover_valid && m_fill_valid && m_fill_origin == s_handover_from) m_fill_ready = 1'b0;
    overflow_history[2] = overflow_history[1];
    overflow_history[1] = overflow_history[0];
    overflow_history[0] = failed_overflow;
    #1;
    if (step_watch && m_fill_valid && int'(m_fill_origin) == step_handover_from) begin
      if (int'(m_fill_tracker) == step_handover_from) watch_own++;
      else watch_handed++;
    end
    if (s_handover_valid && m_fill_valid && m_fill_origin == s_handover_from) begin
      handovers_taken++;
    end
    if (step_count_parked && dut.u_read_issue.candidate_park) begin
      parked_reads++;
      if (dut.u_read_issue.candidate_prefetch_reg) parked_prefetches++;
    end
    check_transfers();

    if (step_late_victim) begin
      victim_reserve = 1'b0;
      drive_victim(step_inject_la);
      #1;
      check_transfers();
    end
  endtask

  initial begin
    forever begin
      wait (steps_requested != steps_done);
      model_cycle();
      steps_done++;
    end
  end

  task automatic clear_step_options();
    step_count_parked = 1'b0;
    step_reset_release = 1'b0;
    step_release_hold = 1'b0;
    step_expect_response = 1'b0;
    step_drop_hold = 1'b0;
    step_inject_miss = 1'b0;
    step_inject_victim = 1'b0;
    step_late_victim = 1'b0;
    step_inject_prefetch = 1'b0;
    step_handover = 1'b0;
    step_fill_ready = -1;
    step_watch = 1'b0;
  endtask

  task automatic run_step();
    steps_requested++;
    wait (steps_done == steps_requested);
  endtask

  task automatic step(input bit traffic);
    clear_step_options();
    step_traffic = traffic;
    step_count_parked = 1'b1;
    run_step();
  endtask

  // A step whose victim is driven after the transfers of its cycle were checked.
  task automatic step_then_victim(input bit [41:0] la);
    clear_step_options();
    step_traffic = 1'b0;
    step_count_parked = 1'b1;
    step_late_victim = 1'b1;
    step_inject_la = la;
    run_step();
  endtask

  // WRITE RESPONSE RACE
  // A read or a second write of an address arrives a few cycles before, with or after the
  // response that frees the address, and must go out soon after that response.
  task automatic race_test(input bit read_case, input int offset);
    bit [41:0] la;
    int issue;
    int needed_tokens;
    la = address_pool[2];
    hold_la_valid = 1'b1;
    hold_la = la;
    error_percent = 0;
    ready_percent = 100;
    spend_tokens = 1'b0;
    issue = -100;
    needed_tokens = read_case ? 1 : 2;
    for (int token = 0; token < needed_tokens; token++) begin
      step(1'b0);
      victim_reserve = 1'b1;
      tokens++;
    end
    step_then_victim(la);
    for (int wait_cycle = 0; wait_cycle < 20; wait_cycle++) step(1'b0);
    if (memory_writes.size() != 1) $fatal(1, "race: first write not at memory");

    for (int race_cycle = -4; race_cycle < 40; race_cycle++) begin
      clear_step_options();
      step_traffic = 1'b0;
      step_release_hold = race_cycle == 0;
      step_expect_response = race_cycle == 0;
      step_inject_miss = race_cycle == offset && read_case;
      step_inject_victim = race_cycle == offset && !read_case;
      step_inject_tracker = 0;
      step_inject_la = la;
      step_inject_prefetch = offset[0];
      run_step();
      if (read_case && m_mrd_valid && m_mrd_ready && m_mrd_la == la) issue = race_cycle;
      if (!read_case && m_mwr_valid && m_mwr_ready && m_mwr_la == la) issue = race_cycle;
    end
    if (issue < 0 || issue > (offset > 0 ? offset : 0) + 10) begin
      $fatal(1, "race %s offset %0d: issued at %0d", read_case ? "read" : "write", offset, issue);
    end
    spend_tokens = 1'b1;
    for (int drain = 0; drain < 200 && !all_idle(); drain++) step(1'b0);
    if (!all_idle()) $fatal(1, "race traffic not drained");
  endtask

  // HANDOVER
  // A prefetch read of tracker 0 is handed to tracker 1 while it is still at memory (mode 0),
  // in the cycle its fill is first offered (mode 1), or in the third cycle of an offer that
  // the line buffer holds off for four cycles (mode 2).
  task automatic handover_test(input int mode);
    bit [41:0] la;
    int own;
    int handed;
    la = address_pool[3];
    error_percent = 0;
    ready_percent = 100;
    watch_offers = 0;
    watch_own = 0;
    watch_handed = 0;
    clear_step_options();
    step_traffic = 1'b0;
    step_inject_miss = 1'b1;
    step_inject_tracker = 0;
    step_inject_la = la;
    step_inject_prefetch = 1'b1;
    run_step();
    while (!tracker_issued[0]) step(1'b0);

    // Keep the read at memory long enough for a handover before it returns.
    foreach (memory_reads[entry]) begin
      if (memory_reads[entry].tracker == 0) memory_reads[entry].due = cycle + 8;
    end

    for (int wait_cycle = 0; wait_cycle < 100 && tracker_busy[0]; wait_cycle++) begin
      clear_step_options();
      step_traffic = 1'b0;
      step_handover_from = 0;
      step_handover_to = 1;
      step_handover = mode == 0 && wait_cycle == 0;
      step_watch = 1'b1;
      step_watch_handover = mode == 1 ? 1 : mode == 2 ? 3 : 0;
      step_watch_release = mode == 2 ? 5 : 1;
      run_step();
    end
    // The offer in the handover's own cycle is held and still names the origin.
    own = mode == 2 ? 3 : mode == 1 ? 1 : 0;
    handed = mode == 2 ? 2 : 1;
    if (tracker_busy[0] || watch_own != own || watch_handed != handed) begin
      $fatal(
          1,
          "handover mode %0d: %0d offers to the origin and %0d to the target, expected %0d and %0d",
          mode, watch_own, watch_handed, own, handed);
    end
    // The entry is cleared at the edge that ends the cycle of the take.
    step(1'b0);
    for (int drain = 0; drain < 20 && !all_idle(); drain++) step(1'b0);
    if (!all_idle() || dut.handover_valid_reg != '0) begin
      $fatal(1, "handover mode %0d: entry left after the fill", mode);
    end
  endtask

  function automatic bit all_idle();
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (tracker_busy[tracker] || tracker_waiting[tracker]) return 1'b0;
    end
    foreach (victim_queue[la]) if (victim_queue[la].size() != 0) return 1'b0;
    return memory_writes.size() == 0 && memory_reads.size() == 0 && !r_active && tokens == 0;
  endfunction

  initial begin
    random_seed();
    for (int address = 0; address < ADDRESSES; address++) begin
      address_pool[address] = {random_word() [9:0], random_word()};
    end
    rst = 1'b1;
    s_miss_valid = 1'b0;
    s_miss_tracker = '0;
    s_miss_la = '0;
    victim_reserve = 1'b0;
    s_victim_valid = 1'b0;
    s_victim_la = '0;
    s_victim_data = '0;
    s_victim_strb = '0;
    s_victim_poison = '0;
    m_fill_ready = 1'b0;
    m_mrd_ready = 1'b0;
    s_mrd_valid = 1'b0;
    s_mrd_tag = '0;
    s_mrd_data = '0;
    s_mrd_poison = '0;
    s_mrd_error = 1'b0;
    m_mwr_ready = 1'b0;
    s_mwr_valid = 1'b0;
    s_mwr_tag = '0;
    s_mwr_error = 1'b0;
    release_all = 1'b0;
    s_whole_valid = 1'b0;
    s_whole_la = '0;
    hit_la = '0;
    hold_la_valid = 1'b0;
    spend_tokens = 1'b1;
    cycle = 0;
    tokens = 0;
    reads_done = 0;
    writes_done = 0;
    write_errors = 0;
    read_errors = 0;
    poisoned_fills = 0;
    parked_reads = 0;
    chained_writes = 0;
    overflows = 0;
    whole_percent = 2;
    whole_writes = 0;
    whole_clears = 0;
    stale_failures = 0;
    hits_checked = 0;
    hits_failed = 0;
    overflow_checks = 0;
    last_release = 0;
    overflow_history = '{default: 1'b0};
    failed_overflow = 1'b0;
    response_valid = 1'b0;
    response_stale = 1'b0;
    r_active = 1'b0;
    miss_percent = 40;
    victim_percent = 30;
    ready_percent = 70;
    error_percent = 5;
    handover_percent = 5;
    prefetch_reads = 0;
    parked_prefetches = 0;
    handovers_early = 0;
    handovers_staged = 0;
    handovers_held = 0;
    handovers_spare = 0;
    handovers_taken = 0;
    s_miss_prefetch = 1'b0;
    s_handover_valid = 1'b0;
    s_handover_from = '0;
    s_handover_to = '0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      tracker_busy[tracker] = 1'b0;
      tracker_handed[tracker] = 1'b0;
      tracker_waiting[tracker] = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst = 1'b0;

    for (int step_count = 0; step_count < CYCLES; step_count++) begin
      if (step_count % 1000 == 0) begin
        miss_percent   = 10 + random_below(90);
        victim_percent = 10 + random_below(60);
        ready_percent  = (random_below(4) == 0) ? 100 : 20 + random_below(80);
        error_percent  = random_below(3) == 0 ? 20 : 2;
      end

      if (step_count == CYCLES / 2) begin
        // Reset in traffic, then a miss and a reservation in the first cycle after it.
        @(negedge clk);
        cycle++;
        rst = 1'b1;
        clear_step_options();
        step_reset_release = 1'b1;
        run_step();
        continue;
      end

      step(1'b1);
    end

    // DRAIN
    ready_percent = 100;
    for (int drain = 0; drain < 2000 && !all_idle(); drain++) step(1'b0);
    repeat (4) step(1'b0);
    if (!all_idle()) $fatal(1, "traffic not drained");
    if (!victim_available || int'(dut.victim_credit_reg) != VICTIM_LINES ||
        int'(dut.table_credit_reg) != WRITE_TABLE) begin
      $fatal(1, "reservations not returned");
    end
    if (write_busy != '0) $fatal(1, "writes still shown outstanding after every response");

    // BLOCKED READ DOES NOT STALL OTHERS
    // A read waits behind an unanswered write while a read of another address goes out.
    begin
      bit [41:0] blocked_la;
      bit [41:0] other_la;
      int blocked_issue;
      int other_issue;
      blocked_la = address_pool[0];
      other_la = address_pool[1];
      hold_la_valid = 1'b1;
      hold_la = blocked_la;
      error_percent = 0;
      spend_tokens = 1'b0;
      step(1'b0);
      victim_reserve = 1'b1;
      tokens++;
      #1;
      step_then_victim(blocked_la);
      for (int wait_cycle = 0; wait_cycle < 20; wait_cycle++) step(1'b0);
      if (memory_writes.size() != 1) $fatal(1, "held write not at memory");
      blocked_issue = -1;
      other_issue   = -1;
      for (int wait_cycle = 0; wait_cycle < 60; wait_cycle++) begin
        clear_step_options();
        step_traffic = 1'b0;
        step_inject_miss = wait_cycle == 0 || wait_cycle == 1;
        step_inject_tracker = wait_cycle;
        step_inject_la = (wait_cycle == 0) ? blocked_la : other_la;
        step_inject_prefetch = wait_cycle == 0;
        step_drop_hold = wait_cycle == 40;
        run_step();
        if (m_mrd_valid && m_mrd_ready) begin
          if (m_mrd_la == blocked_la) blocked_issue = wait_cycle;
          if (m_mrd_la == other_la) other_issue = wait_cycle;
        end
      end
      spend_tokens = 1'b1;
      if (other_issue < 0 || other_issue > 10) $fatal(1, "read behind a blocked read stalled");
      if (blocked_issue <= 40) $fatal(1, "blocked read issued at %0d", blocked_issue);
      for (int drain = 0; drain < 200 && !all_idle(); drain++) step(1'b0);
      if (!all_idle()) $fatal(1, "directed traffic not drained");
    end

    for (int offset = -3; offset <= 3; offset++) begin
      race_test(1'b1, offset);
      race_test(1'b0, offset);
    end

    for (int mode = 0; mode < 3; mode++) handover_test(mode);

    if (write_errors == 0 || read_errors == 0 || poisoned_fills == 0 || parked_reads == 0 ||
        chained_writes == 0 || overflows == 0 || overflow_checks == 0 ||
        reads_done < CYCLES / 20) begin
      $fatal(
          1,
          "weak coverage: %0d write errors, %0d read errors, %0d poisoned, %0d parked, %0d chained, %0d overflows, %0d overflow checks, %0d reads",
          write_errors, read_errors, poisoned_fills, parked_reads, chained_writes, overflows,
          overflow_checks, reads_done);
    end
    if (whole_writes == 0 || whole_clears == 0 || stale_failures == 0 || hits_failed == 0) begin
      $fatal(
          1,
          "weak whole-line write coverage: %0d writes, %0d clears, %0d stale failures, %0d of %0d hits failed",
          whole_writes, whole_clears, stale_failures, hits_failed, hits_checked);
    end
    if (prefetch_reads == 0 || parked_prefetches == 0 || handovers_early == 0 ||
        handovers_staged == 0 || handovers_held == 0 || handovers_spare == 0 ||
        handovers_taken == 0) begin
      $fatal(
          1,
          "weak handover coverage: %0d prefetch reads, %0d parked, handovers %0d early, %0d staged, %0d held, %0d spare, %0d on offer at once",
          prefetch_reads, parked_prefetches, handovers_early, handovers_staged, handovers_held,
          handovers_spare, handovers_taken);
    end
    $display(
        "PASS mem_req TRACKERS=%0d VICTIM_LINES=%0d WRITE_TABLE=%0d FAILED_TABLE=%0d SEED=%0d (%0d reads, %0d writes, %0d parked, %0d chained, %0d write errors, %0d overflows, %0d prefetch reads, %0d handovers, %0d whole-line writes, %0d clears, %0d stale failures, %0d hits checked)",
        TRACKERS, VICTIM_LINES, WRITE_TABLE, FAILED_TABLE, SEED, reads_done, writes_done,
        parked_reads, chained_writes, write_errors, overflows, prefetch_reads,
        handovers_early + handovers_staged + handovers_held + handovers_spare, whole_writes,
        whole_clears, stale_failures, hits_checked);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
