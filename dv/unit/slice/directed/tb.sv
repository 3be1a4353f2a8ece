// Directed slice cases: directory policy, directory victims, granted WriteBacks and host removal.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module tb;

  `include "slice_bench.svh"

  // verilator lint_off UNUSEDPARAM
  // verilator lint_off UNUSEDSIGNAL

  typedef struct {
    int host;
    bit op;
    int line;
  } snoop_record_t;
  snoop_record_t snoop_log[$];  // every snoop sent, cleared by each case

  req_msg_t req_queue[$];
  ack_msg_t ack_queue[$];
  snprsp_msg_t snprsp_queue[$];
  dat_msg_t dat_queue[$];
  snoop_msg_t snoop_inbox[HOSTS][$];
  mem_read_t mem_reads[$];
  mem_write_t mem_writes[$];

  // ERROR INJECTION
  // Entry layouts follow the arrays: {state check, state, tag check, tag} for a cache way and
  // {payload check, pointers and state, tag check, tag} for a directory way.
  localparam CSET_W = $clog2(CACHE_SETS);
  localparam DSET_W = $clog2(DIR_SETS);
  localparam CTAG_W = 42 - SET_LSB - CSET_W + TAG_SLICE_BITS;
  localparam DTAG_W = 42 - SET_LSB - DSET_W + TAG_SLICE_BITS;
  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam POINTER_W = (POINTERS >= HOSTS) ? HOSTS : POINTERS * (HOST_W + 1);
  localparam CENTRY_W = CTAG_W + dmsc_secded_check_width(CTAG_W) + 2 + dmsc_secded_check_width(2);
  localparam DPAYLOAD_W = POINTER_W + 2;
  localparam DENTRY_W = DTAG_W + dmsc_secded_check_width(
      DTAG_W
  ) + DPAYLOAD_W + dmsc_secded_check_width(
      DPAYLOAD_W
  );
  localparam BANK_W = $clog2(TAG_BANKS);
  logic [3:0] expected_errors[$];
  int count_protocol_errors = 0;  // protocol errors reported, by the count of each report
  int largest_protocol_report = 0;

  // Flips bits of the cache way that holds a line; returns 0 when the line is not cached.
  function automatic bit flip_cache(int line, int first_bit, int second_bit);
    logic [41:0] la;
    int set;
    int row;
    int bank;
    logic [CACHE_WAYS*CENTRY_W-1:0] entries;
    la   = la_of(line);
    set  = set_of(la, CACHE_SETS);
    row  = set >> BANK_W;
    bank = set % TAG_BANKS;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      logic [CENTRY_W-1:0] entry;
      case (bank)
        0: entries = dut.u_tag_pipe.u_arrays.g_bank[0].u_tag_ram.g_flop.memory[row];
        1: entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_tag_ram.g_flop.memory[row];
        2: entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_tag_ram.g_flop.memory[row];
        default:
        entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_tag_ram.g_flop.memory[row];
      endcase
      entry = entries[way*CENTRY_W+:CENTRY_W];
      if (entry[CTAG_W-1:0] == CTAG_W'(tag_of(la, CACHE_SETS)) && entry[CENTRY_W-5-:2] != 2'd0) begin
        entry[first_bit] = ~entry[first_bit];
        if (second_bit >= 0) entry[second_bit] = ~entry[second_bit];
        entries[way*CENTRY_W+:CENTRY_W] = entry;
        case (bank)
          0: dut.u_tag_pipe.u_arrays.g_bank[0].u_tag_ram.g_flop.memory[row] = entries;
          1:
          dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_tag_ram.g_flop.memory[row] = entries;
          2:
          dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_tag_ram.g_flop.memory[row] = entries;
          default:
          dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_tag_ram.g_flop.memory[row] = entries;
        endcase
        return 1;
      end
    end
    return 0;
  endfunction

  // Flips bits of the directory way that holds a line; returns 0 when it has no entry.
  function automatic bit flip_dir(int line, int first_bit, int second_bit);
    logic [41:0] la;
    int set;
    int row;
    int bank;
    logic [DIR_WAYS*DENTRY_W-1:0] entries;
    la   = la_of(line);
    set  = set_of(la, DIR_SETS);
    row  = set >> BANK_W;
    bank = set % TAG_BANKS;
    for (int way = 0; way < DIR_WAYS; way++) begin
      logic [DENTRY_W-1:0] entry;
      case (bank)
        0: entries = dut.u_tag_pipe.u_arrays.g_bank[0].u_dir_ram.g_flop.memory[row];
        1: entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_dir_ram.g_flop.memory[row];
        2: entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_dir_ram.g_flop.memory[row];
        default:
        entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_dir_ram.g_flop.memory[row];
      endcase
      entry = entries[way*DENTRY_W+:DENTRY_W];
      if (entry[DTAG_W-1:0] == DTAG_W'(tag_of(la, DIR_SETS)) && entry[DTAG_W+dmsc_secded_check_width(
              DTAG_W
          )+:2] != 2'd0) begin
        entry[first_bit] = ~entry[first_bit];
        if (second_bit >= 0) entry[second_bit] = ~entry[second_bit];
        entries[way*DENTRY_W+:DENTRY_W] = entry;
        case (bank)
          0: dut.u_tag_pipe.u_arrays.g_bank[0].u_dir_ram.g_flop.memory[row] = entries;
          1:
          dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_dir_ram.g_flop.memory[row] = entries;
          2:
          dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_dir_ram.g_flop.memory[row] = entries;
          default:
          dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_dir_ram.g_flop.memory[row] = entries;
        endcase
        return 1;
      end
    end
    return 0;
  endfunction

  // Way that holds a line in the cache, or -1 when it is not cached.
  function automatic int cache_way_of(int line);
    logic [41:0] la;
    int set;
    int row;
    int bank;
    logic [CACHE_WAYS*CENTRY_W-1:0] entries;
    la   = la_of(line);
    set  = set_of(la, CACHE_SETS);
    row  = set >> BANK_W;
    bank = set % TAG_BANKS;
    case (bank)
      0: entries = dut.u_tag_pipe.u_arrays.g_bank[0].u_tag_ram.g_flop.memory[row];
      1: entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_tag_ram.g_flop.memory[row];
      2: entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_tag_ram.g_flop.memory[row];
      default:
      entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_tag_ram.g_flop.memory[row];
    endcase
    for (int way = 0; way < CACHE_WAYS; way++) begin
      logic [CENTRY_W-1:0] entry;
      entry = entries[way*CENTRY_W+:CENTRY_W];
      if (entry[CTAG_W-1:0] == CTAG_W'(tag_of(la, CACHE_SETS)) && entry[CENTRY_W-5-:2] != 2'd0) return way;
    end
    return -1;
  endfunction

  // Flips two data bits of word 0 of a cached line; returns 0 when the line is not cached.
  localparam DATA_BANKS = (CACHE_SETS >= 8) ? 8 : CACHE_SETS;
  localparam DATA_BANK_W = $clog2(DATA_BANKS);
  function automatic bit flip_data(int line);
    logic [41:0] la;
    int way;
    int set;
    int bank;
    int address;
    la  = la_of(line);
    way = cache_way_of(line);
    if (way < 0) return 0;
    set = set_of(la, CACHE_SETS);
    bank = set % DATA_BANKS;
    address = ((set >> DATA_BANK_W) * CACHE_WAYS) + way;
    case (bank)
      0: dut.u_data_array.g_bank[0].u_ram.g_flop.memory[address][1:0] ^= 2'b11;
      1: dut.u_data_array.g_bank[DATA_BANKS>1?1 : 0].u_ram.g_flop.memory[address][1:0] ^= 2'b11;
      2: dut.u_data_array.g_bank[DATA_BANKS>2?2 : 0].u_ram.g_flop.memory[address][1:0] ^= 2'b11;
      3: dut.u_data_array.g_bank[DATA_BANKS>3?3 : 0].u_ram.g_flop.memory[address][1:0] ^= 2'b11;
      4: dut.u_data_array.g_bank[DATA_BANKS>4?4 : 0].u_ram.g_flop.memory[address][1:0] ^= 2'b11;
      5: dut.u_data_array.g_bank[DATA_BANKS>5?5 : 0].u_ram.g_flop.memory[address][1:0] ^= 2'b11;
      6: dut.u_data_array.g_bank[DATA_BANKS>6?6 : 0].u_ram.g_flop.memory[address][1:0] ^= 2'b11;
      default:
      dut.u_data_array.g_bank[DATA_BANKS>7?7 : 0].u_ram.g_flop.memory[address][1:0] ^= 2'b11;
    endcase
    return 1;
  endfunction

  // TEST KNOBS
  int fail_write_line = -1;  // memory writes of this line answer with an error
  int issue_percent = 0;
  int snoop_delay = 4;
  int ack_delay = 4;
  int ack_hold = 0;  // extra CompAck delay that keeps read trackers open
  bit keep_on_snoop_data = 0;  // sharers always answer SnpData as still shared
  int removed_host = -1;  // its port answers every snoop as removed
  bit lost_line[LINES];  // poisoned because its dirty data never arrived, so it reads as zero
  int ready_percent = 100;
  bit allow_silent_drop = 1;
  bit store_on_own = 0;
  int write_delay = 0;  // extra delay of granted write data
  int write_data_host = -1;  // write data from this host sets write_data_seen
  bit write_data_seen = 0;
  longint worst_own_latency = 0;
  longint hit_accept_cycle = -1;
  int hit_latency = -1;
  int hit_host = -1;
  int hit_rid = -1;

  // STATISTICS
  int count_requests = 0;
  int count_reads_checked = 0;
  int count_snoops = 0;
  int count_dirty_snoops = 0;
  int count_writebacks = 0;
  int count_cancels = 0;
  int count_hits = 0;
  int count_misses = 0;
  int count_back_invalidates = 0;
  int count_snoops_sent = 0;
  int count_evict_snoops_sent = 0;
  int count_snoop_events = 0;
  int count_broadcast_events = 0;
  int count_evicts = 0;
  int count_memory_writes = 0;
  int count_memory_reads = 0;
  int count_poisoned_reads = 0;  // read data taken with a poisoned word
  int count_poison_events = 0;
  int count_pf_outcome_drops = 0;  // prefetches dropped at P3
  int charged_lines[16];  // memory lines the slice charged to each class
  int reads_before = 0;
  int count_joins = 0;
  int count_handoffs = 0;
  int count_replays = 0;
  int count_defers = 0;
  int count_reserves = 0;
  int count_probes = 0;
  int broadcasts_before = 0;
  int probes_before = 0;

  // TRACE OF ONE LINE
  int trace_line = -1;
  function automatic void trace(int line, string message);
    if (line == trace_line) $display("trace %0d line %0d: %s", cycle, line, message);
  endfunction

  // REQUEST ISSUE
  function automatic void issue(int host, int line, logic [2:0] op);
    int rid;
    rid = next_rid[host];
    for (int tries = 0; tries < 256 && requests[host][rid].valid; tries++) rid = (rid + 1) % 256;
    if (requests[host][rid].valid) return;
    next_rid[host] = (rid + 1) % 256;
    requests[host][rid] = '{1'b1, line, op, random_line(), {rnd(), rnd()}, 8'd0, cycle};
    if (op == OP_WNS) begin
      if (pick(4) == 0) requests[host][rid].mask = {64{1'b1}};
      if (pick(8) == 0) requests[host][rid].poison = 8'(1 << pick(8));
    end
    busy[host][line] = 1;
    trace(line, $sformatf(
          "host %0d issues op %0d rid %0d mask %h", host, op, rid, requests[host][rid].mask));
    outstanding++;
    count_requests++;
    req_queue.push_back('{6'(host), op, 8'(rid), la_of(line)});
  endfunction

  function automatic void host_step(int host);
    int line;
    int choice;
    line = pick(LINES);
    if (busy[host][line] || writeback_held[host][line]) return;
    choice = pick(100);
    case (host_state[host][line])
      ST_I: begin
        if (choice < 35) issue(host, line, OP_RS);
        else if (choice < 65) issue(host, line, OP_RO);
        else if (choice < 85) issue(host, line, OP_ONCE);
        else issue(host, line, OP_WNS);
      end
      ST_SC: begin
        if (choice < 30) issue(host, line, OP_RO);
        else if (choice < 45) issue(host, line, OP_WNS);
        else if (choice < 75) begin
          host_state[host][line] = ST_I;
          issue(host, line, OP_CE);
        end else if (allow_silent_drop) host_state[host][line] = ST_I;
      end
      ST_UC: begin
        if (choice < 40) begin
          host_state[host][line] = ST_UD;
          host_data[host][line]  = random_line();
        end else if (choice < 60) begin
          host_state[host][line] = ST_I;
          issue(host, line, OP_CE);
        end else if (choice < 70 && allow_silent_drop) host_state[host][line] = ST_I;
        else if (choice < 80) issue(host, line, OP_WNS);
      end
      ST_UD: begin
        if (choice < 50) begin
          writeback_held[host][line] = 1;
          writeback_data[host][line] = host_data[host][line];
          writeback_poison[host][line] = host_poison[host][line];
          host_state[host][line] = ST_I;
          issue(host, line, OP_WB);
        end else if (choice < 70) begin
          host_data[host][line][pick(16)*32+:32] = rnd();
        end else if (choice < 80) issue(host, line, OP_WNS);
      end
    endcase
  endfunction

  // SNOOP ANSWERS
  function automatic void send_line(int host, logic [7:0] tracker, bit kind, logic [511:0] data,
                                    logic [63:0] mask, logic [7:0] poison, int delay);
    bit first;
    first = pick(2) == 0;
    for (int index = 0; index < 2; index++) begin
      bit beat;
      beat = (index == 0) ? first : ~first;
      dat_queue.push_back('{6'(host), tracker, beat, kind, poison[beat*4+:4], mask[beat*32+:32],
                          data[beat*256+:256],
                          cycle + longint'(delay) + longint'(index * int'(pick(3)))});
    end
  endfunction

  function automatic void answer_snoop(int host, snoop_msg_t snoop);
    int line;
    bit shared;
    bit data;
    line   = line_of(snoop.la);
    shared = 0;
    data   = 0;
    count_snoops++;
    if (host == removed_host) begin
      // The port answers for the removed host, and a line it owned is lost.
      if (host_state[host][line] == ST_UC || host_state[host][line] == ST_UD) begin
        model_poison[line] = 8'hff;
        lost_line[line] = 1;
      end
      host_state[host][line] = ST_I;
      trace(line, $sformatf("removed host %0d answers snoop %0d", host, snoop.op));
      snprsp_queue.push_back('{6'(host), snoop.tracker, 1'b0, 1'b0, cycle + longint'(pick(3))});
      return;
    end
    if (writeback_held[host][line]) begin
      data = 1;
      writeback_held[host][line] = 0;
      model_data[line] = writeback_data[host][line];
      model_poison[line] = writeback_poison[host][line];
      lost_line[line] = 0;
      send_line(host, snoop.tracker, `DMSC_DATI_KIND_SNOOP, writeback_data[host][line], {64{1'b1}},
                writeback_poison[host][line], 1 + pick(4));
    end else begin
      case (host_state[host][line])
        ST_I: ;
        ST_SC: begin
          if (snoop.op == `DMSC_SNP_DATA && (keep_on_snoop_data || pick(2) == 0)) shared = 1;
          else host_state[host][line] = ST_I;
        end
        ST_UC: begin
          if (snoop.op == `DMSC_SNP_DATA) begin
            shared = 1;
            host_state[host][line] = ST_SC;
          end else host_state[host][line] = ST_I;
        end
        ST_UD: begin
          data = 1;
          model_data[line] = host_data[host][line];
          model_poison[line] = host_poison[host][line];
          lost_line[line] = 0;
          if (snoop.op == `DMSC_SNP_DATA && pick(2) == 0) begin
            shared = 1;
            host_state[host][line] = ST_SC;
          end else host_state[host][line] = ST_I;
          send_line(host, snoop.tracker, `DMSC_DATI_KIND_SNOOP, host_data[host][line], {64{1'b1}},
                    host_poison[host][line], 1 + pick(4));
        end
      endcase
    end
    trace(line, $sformatf(
          "host %0d answers snoop %0d tracker %0d shared %0d data %0d model %h",
          host,
          snoop.op,
          snoop.tracker,
          shared,
          data,
          model_data[line][511:448]
          ));
    if (data) count_dirty_snoops++;
    snprsp_queue.push_back('{6'(host), snoop.tracker, shared, data, cycle + longint'(pick(3))});
  endfunction

  // RESPONSES FROM THE SLICE
  function automatic void take_data(int host, int rid, logic [7:0] tracker, logic [1:0] state,
                                    logic [7:0] poison, logic [511:0] data);
    int line;
    request_t request;
    logic [7:0] wrong;
    request = requests[host][rid];
    if (!request.valid) begin
      fail($sformatf("read data for host %0d rid %0d with no request", host, rid));
      return;
    end
    line = request.line;
    if (request.op != OP_RS && request.op != OP_RO && request.op != OP_ONCE) begin
      fail($sformatf("read data for host %0d rid %0d op %0d", host, rid, request.op));
      return;
    end
    count_reads_checked++;
    trace(line, $sformatf("host %0d gets data op %0d %h", host, request.op, data[511:448]));
    // The value of a poisoned word is not defined for the host, so only its poison bit is
    // compared, except on a lost line, whose words hold zero.
    wrong = '0;
    for (int word = 0; word < 8; word++)
    wrong[word] = !model_poison[line][word] && data[word*64+:64] !== model_data[line][word*64+:64];
    if (lost_line[line]) begin
      for (int word = 0; word < 8; word++) wrong[word] = data[word*64+:64] !== 64'd0;
    end
    if (wrong != '0 || poison !== model_poison[line]) begin
      fail($sformatf(
           "host %0d line %0d op %0d read %h/%h expected %h/%h, words wrong %b",
           host,
           line,
           request.op,
           data[63:0],
           poison,
           lost_line[line] ? 64'd0 : model_data[line][63:0],
           model_poison[line],
           wrong
           ));
    end
    case (request.op)
      OP_RS: begin
        if (state != `DMSC_GRANT_SC) fail($sformatf("ReadShared granted %0d", state));
        host_state[host][line] = ST_SC;
      end
      OP_RO: begin
        if (state != `DMSC_GRANT_UC) fail($sformatf("ReadOwn granted %0d", state));
        host_state[host][line] = ST_UC;
        if (cycle - request.issued > worst_own_latency) worst_own_latency = cycle - request.issued;
      end
      default: begin
        if (state != `DMSC_GRANT_I) fail($sformatf("ReadOnce granted %0d", state));
      end
    endcase
    host_data[host][line]   = data;
    host_poison[host][line] = poison;
    if (store_on_own && request.op == OP_RO) begin
      host_state[host][line] = ST_UD;
      host_data[host][line][pick(16)*32+:32] = rnd();
    end
    if (host == hit_host && rid == hit_rid && hit_latency < 0) begin
      hit_latency = int'(cycle - hit_accept_cycle);
    end
    if (request.op == OP_ONCE) begin
      requests[host][rid].valid = 0;
      busy[host][line] = 0;
      outstanding--;
    end else begin
      ack_queue.push_back('{6'(host), tracker, line,
                          cycle + 1 + longint'(ack_hold) + longint'(pick(ack_delay + 1))});
      requests[host][rid].valid = 0;
      outstanding--;
    end
  endfunction

  function automatic void take_response(int host, int rid, logic [7:0] tracker, logic [1:0] op);
    int line;
    request_t request;
    logic [511:0] merged_data;
    logic [7:0] merged_poison;
    request = requests[host][rid];
    if (!request.valid) begin
      fail($sformatf("response %0d for host %0d rid %0d with no request", op, host, rid));
      return;
    end
    line = request.line;
    trace(line, $sformatf("host %0d gets response %0d op %0d", host, op, request.op));
    case (op)
      `DMSC_RSPO_WRITE_GRANT: begin
        if (request.op == OP_WB) begin
          if (!writeback_held[host][line])
            fail($sformatf(
                 "WriteGrant for host %0d line %0d after its data went to a snoop", host, line));
          model_data[line]   = writeback_data[host][line];
          model_poison[line] = writeback_poison[host][line];
          lost_line[line] = 0;
          send_line(host, tracker, `DMSC_DATI_KIND_WRITE, writeback_data[host][line], {64{1'b1}},
                    writeback_poison[host][line], write_delay + int'(pick(4)));
          writeback_held[host][line] = 0;
          count_writebacks++;
        end else if (request.op == OP_WNS) begin
          merge(model_data[line], model_poison[line], request.data, request.mask, request.poison,
                merged_data, merged_poison);
          model_data[line]   = merged_data;
          model_poison[line] = merged_poison;
          lost_line[line] = 0;
          send_line(host, tracker, `DMSC_DATI_KIND_WRITE, request.data, request.mask,
                    request.poison, pick(4));
          if (host_state[host][line] != ST_I)
            fail($sformatf("WriteNoSnoop by host %0d line %0d left it cached", host, line));
        end else fail($sformatf("WriteGrant for op %0d", request.op));
      end
      `DMSC_RSPO_WB_CANCEL: begin
        if (request.op != OP_WB) fail($sformatf("WbCancel for op %0d", request.op));
        if (writeback_held[host][line])
          fail($sformatf("WbCancel for host %0d line %0d that still holds its data", host, line));
        count_cancels++;
      end
      `DMSC_RSPO_COMP: begin
        if (request.op != OP_CE) fail($sformatf("Comp for op %0d", request.op));
      end
      default: fail($sformatf("response op %0d", op));
    endcase
    requests[host][rid].valid = 0;
    busy[host][line] = 0;
    outstanding--;
  endfunction

  // INVARIANTS
  function automatic void check_invariants();
    for (int line = 0; line < LINES; line++) begin
      int writers;
      int holders;
      writers = 0;
      holders = 0;
      for (int host = 0; host < HOSTS; host++) begin
        if (host_state[host][line] == ST_UC || host_state[host][line] == ST_UD ||
            writeback_held[host][line])
          writers++;
        if (host_state[host][line] != ST_I || writeback_held[host][line]) holders++;
      end
      if (writers > 1 || (writers == 1 && holders > 1)) begin
        fail($sformatf("line %0d has %0d writers and %0d holders", line, writers, holders));
      end
    end
  endfunction

  // CYCLE PROCESS
  // Handshakes are taken from the values seen before the edge, and every input the slice
  // sees is driven with a nonblocking assignment.
  mem_read_t read_out;
  mem_write_t write_out;
  bit read_out_valid = 0;
  bit write_out_valid = 0;

  task automatic cycle_step();
    logic [HOSTS-1:0] snoop_ready;
    if (!rst) begin
      // REQUEST ACCEPTED
      if (s_req_valid && s_req_ready) begin
        if (hit_host >= 0 && int'(s_req_host) == hit_host && int'(s_req_rid) == hit_rid) begin
          hit_accept_cycle = cycle;
        end
        void'(req_queue.pop_front());
      end
      // A host may start its next request to a line once its CompAck has left.
      if (s_ack_valid) begin
        busy[int'(ack_queue[0].host)][ack_queue[0].line] = 0;
        void'(ack_queue.pop_front());
      end
      if (s_snprsp_valid) void'(snprsp_queue.pop_front());
      if (s_dat_valid && s_dat_ready) begin
        if (s_dat_kind == `DMSC_DATI_KIND_WRITE && int'(s_dat_host) == write_data_host)
          write_data_seen = 1;
        void'(dat_queue.pop_front());
      end

      // SNOOPS
      for (int host = 0; host < HOSTS; host++) begin
        if (m_snp_valid[host] && m_snp_ready[host]) begin
          count_snoops_sent++;
          if (int'(m_snp_tracker) >= TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS &&
              int'(m_snp_tracker) < TRACKERS - MAINT_TRACKERS)
            count_evict_snoops_sent++;
          snoop_inbox[host].push_back('{m_snp_op, m_snp_tracker, m_snp_la,
                                      cycle + 1 + longint'(pick(snoop_delay + 1))});
          snoop_log.push_back('{host, m_snp_op, line_of(m_snp_la)});
        end
      end

      // RESPONSES AND DATA
      if (m_rsp_valid && m_rsp_ready)
        take_response(int'(m_rsp_host), int'(m_rsp_rid), m_rsp_tracker, m_rsp_op);
      if (m_dat_valid && m_dat_ready) begin
        if (hit_host >= 0 && int'(m_dat_host) == hit_host && int'(m_dat_rid) == hit_rid) begin
          hit_latency = int'(cycle - hit_accept_cycle);
        end
        take_data(int'(m_dat_host), int'(m_dat_rid), m_dat_tracker, m_dat_state, m_dat_poison,
                  m_dat_data);
        if (m_dat_poison != '0) count_poisoned_reads++;
      end
      if (event_poison_read) begin
        count_poison_events++;
      end
      if (pf_drop_outcome) count_pf_outcome_drops++;

      // MEMORY
      if (m_mrd_valid && m_mrd_ready) begin
        mem_reads.push_back('{m_mrd_tag, m_mrd_la, cycle + 4 + longint'(pick(30))});
        count_memory_reads++;
      end
      if (s_mrd_valid && s_mrd_ready) read_out_valid = 0;
      if (m_mwr_valid && m_mwr_ready) begin
        int line;
        logic [511:0] merged_data;
        logic [7:0] merged_poison;
        line = line_of(m_mwr_la);
        merge(memory_data[line], memory_poison[line], m_mwr_data, m_mwr_strb, m_mwr_poison,
              merged_data, merged_poison);
        memory_data[line]   = merged_data;
        memory_poison[line] = merged_poison;
        trace(line, $sformatf("memory write strobes %h data %h", m_mwr_strb, m_mwr_data[511:448]));
        count_memory_writes++;
        mem_writes.push_back('{m_mwr_tag, cycle + 4 + longint'(pick(30)), line == fail_write_line});
      end
      if (s_mwr_valid) write_out_valid = 0;

      // CHARGES
      if (charge_valid) charged_lines[charge_class] += int'(charge_lines);

      // EVENTS
      if (event_hit) count_hits++;
      if (event_miss) count_misses++;
      count_snoop_events += int'(event_snoop);
      count_broadcast_events += int'(event_broadcast);
      count_back_invalidates += int'(event_back_invalidate);
      if (event_broadcast > event_snoop || event_back_invalidate > event_snoop)
        fail("snoop class count above the snoop count");
      if (event_evict) count_evicts++;
      if (dut.u_tracker.order_valid && dut.u_tracker.order_join) begin
        count_joins++;
        if (dut.u_tracker.complete[dut.u_tracker.order_predecessor]) count_handoffs++;
      end
      if (dut.dec_valid && dut.dec_replay) count_replays++;
      if (dut.dec_valid && dut.dec_defer) count_defers++;
      if (dut.dec_valid && dut.dec_reserve) count_reserves++;
      if (dut.dec_valid && dut.dec_probe) count_probes++;
      for (int channel = 0; channel < ERROR_CHANNELS; channel++) begin
        logic [3:0] report_type;
        logic [41:0] report_la;
        report_type = error_type[channel*4+:4];
        report_la   = error_la[channel*42+:42];
        if (error_valid[channel] && expected_errors.size() > 0 &&
            report_type == expected_errors[0]) begin
          $display("error report type %0d la %h set %0d way %0d, as expected", report_type,
                   report_la, error_set[channel*16+:16], error_way[channel*4+:4]);
          // a protocol report counts as the 1 to 3 errors in its syndrome
          if (channel == ERROR_CHANNELS - 1 && report_type == 4'd10) begin
            int reported;
            reported = (error_syndrome[channel*8+:2] > 2'd1) ? int'(error_syndrome[channel*8+:2]) : 1;
            count_protocol_errors += reported;
            if (reported > largest_protocol_report) largest_protocol_report = reported;
          end
          void'(expected_errors.pop_front());
        end else if (error_valid[channel]) begin
          fail($sformatf(
               "error report type %0d la %h (ack %0d h%0d t%0d, snprsp %0d h%0d t%0d d%0d, beat head %0d ok %0d h%0d t%0d kind %0d)",
               report_type,
               report_la,
               s_ack_valid,
               s_ack_host,
               s_ack_tracker,
               s_snprsp_valid,
               s_snprsp_host,
               s_snprsp_tracker,
               s_snprsp_data,
               dut.u_line_buffer.beat_head_valid,
               dut.beat_head_ok,
               dut.u_line_buffer.beat_head_host,
               dut.u_line_buffer.beat_head_tracker,
               dut.u_line_buffer.beat_head_kind
               ));
        end
      end

      // HOST ACTIVITY
      for (int host = 0; host < HOSTS; host++) begin
        if (snoop_inbox[host].size() > 0 && snoop_inbox[host][0].due <= cycle) begin
          answer_snoop(host, snoop_inbox[host].pop_front());
        end
        if (int'(pick(100)) < issue_percent && req_queue.size() < 8) host_step(host);
      end
      check_invariants();

      // WATCHDOG
      for (int host = 0; host < HOSTS; host++) begin
        for (int rid = 0; rid < 256; rid++) begin
          if (requests[host][rid].valid && cycle - requests[host][rid].issued > WATCHDOG) begin
            fail($sformatf(
                 "host %0d rid %0d op %0d line %0d outstanding since cycle %0d",
                 host,
                 rid,
                 requests[host][rid].op,
                 requests[host][rid].line,
                 requests[host][rid].issued
                 ));
            requests[host][rid].issued = cycle;
            if (!dumped) begin
              dumped = 1;
              dump_now <= 1;
            end else dump_now <= 0;
          end
        end
      end

      // MEMORY RETURNS
      if (!read_out_valid && mem_reads.size() > 0) begin
        for (int index = 0; index < mem_reads.size(); index++) begin
          if (mem_reads[index].due <= cycle) begin
            read_out = mem_reads[index];
            mem_reads.delete(index);
            read_out_valid = 1;
            break;
          end
        end
      end
      if (!write_out_valid && mem_writes.size() > 0) begin
        for (int index = 0; index < mem_writes.size(); index++) begin
          if (mem_writes[index].due <= cycle) begin
            write_out = mem_writes[index];
            mem_writes.delete(index);
            write_out_valid = 1;
            break;
          end
        end
      end
    end

    // DRIVE INPUTS
    s_req_valid <= !rst && init_done && req_queue.size() > 0;
    if (req_queue.size() > 0) begin
      s_req_host <= req_queue[0].host;
      s_req_op   <= req_queue[0].op;
      s_req_rid  <= req_queue[0].rid;
      s_req_la   <= req_queue[0].la;
      s_req_class <= host_class[req_queue[0].host];
    end
    s_ack_valid <= !rst && ack_queue.size() > 0 && ack_queue[0].due <= cycle;
    if (ack_queue.size() > 0) begin
      s_ack_host    <= ack_queue[0].host;
      s_ack_tracker <= ack_queue[0].tracker;
    end
    s_snprsp_valid <= !rst && snprsp_queue.size() > 0 && snprsp_queue[0].due <= cycle;
    if (snprsp_queue.size() > 0) begin
      s_snprsp_host    <= snprsp_queue[0].host;
      s_snprsp_tracker <= snprsp_queue[0].tracker;
      s_snprsp_shared  <= snprsp_queue[0].shared;
      s_snprsp_data    <= snprsp_queue[0].data;
      s_snprsp_removed <= removed_host >= 0 && int'(snprsp_queue[0].host) == removed_host;
    end
    s_dat_valid <= !rst && dat_queue.size() > 0 && dat_queue[0].due <= cycle;
    if (dat_queue.size() > 0) begin
      s_dat_host    <= dat_queue[0].host;
      s_dat_tracker <= dat_queue[0].tracker;
      s_dat_beat    <= dat_queue[0].beat;
      s_dat_kind    <= dat_queue[0].kind;
      s_dat_poison  <= dat_queue[0].poison;
      s_dat_mask    <= dat_queue[0].mask;
      s_dat_data    <= dat_queue[0].data;
    end
    // The snoop ready bits take one nonblocking write of the whole vector. Written bit by bit
    // in a loop that Verilator leaves rolled, only the last bit was updated in this process.
    for (int host = 0; host < HOSTS; host++) snoop_ready[host] = (int'(pick(100)) < ready_percent);
    m_snp_ready <= snoop_ready;
    m_rsp_ready <= (int'(pick(100)) < ready_percent);
    m_dat_ready <= (int'(pick(100)) < ready_percent);
    m_mrd_ready <= (int'(pick(100)) < ready_percent);
    m_mwr_ready <= (int'(pick(100)) < ready_percent);
    s_mrd_valid <= !rst && read_out_valid;
    if (read_out_valid) begin
      int line;
      line = line_of(read_out.la);
      s_mrd_tag    <= read_out.tag;
      s_mrd_data   <= memory_data[line];
      s_mrd_poison <= memory_poison[line];
    end
    s_mwr_valid <= !rst && write_out_valid;
    if (write_out_valid) begin
      s_mwr_tag   <= write_out.tag;
      s_mwr_error <= write_out.error;
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      cycle_step();
    end
  end

  // TRACKER DUMP ON THE FIRST HANG
  bit dump_now = 0;
  bit dumped = 0;
  genvar dump_index;
  generate
    for (dump_index = 0; dump_index < TRACKERS; dump_index++) begin : g_dump
      always @(posedge clk) begin
        if (dump_now && dut.u_tracker.g_entry[dump_index].u_entry.valid_reg) begin
          $display(
              "  t%0d op %0d host %0d la %h new %0d pipe %0d wait %0d chain %0d tail %0d prev %0d first %0d upd %0d tgt %b sd %0d fill %0d bank %0d wr %0d feed %0d rd %0d lr %0d rsp %0d/%0d ack %0d dirty %0d rec %0d pend %0d",
              dump_index, dut.u_tracker.g_entry[dump_index].u_entry.op_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.host_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.la_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.new_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.in_pipe_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.waiting_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.chained_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.tail_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.prev_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.first_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.update_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.targets_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.snoop_data_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.fill_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.bank_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.write_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.feed_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.read_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.line_ready_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.rsp_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.rsp_after_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.ack_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.dirty_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.record_valid_reg,
              dut.u_tracker.g_entry[dump_index].u_entry.pending_valid_reg);
        end
      end
    end
  endgenerate

  // PHASES
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int snoops_at_hosts();
    int count;
    count = 0;
    for (int host = 0; host < HOSTS; host++) count += snoop_inbox[host].size();
    return count;
  endfunction

  task automatic drain(int limit);
    int waited;
    waited = 0;
    // A read answered during an overflow probe leaves its tracker open until the probe ends,
    // so the drain also waits for snoops still at the hosts and for every tracker.
    while ((outstanding > 0 || req_queue.size() > 0 || ack_queue.size() > 0 ||
            dat_queue.size() > 0 || snprsp_queue.size() > 0 || snoops_at_hosts() > 0 ||
            dut.u_tracker.valid != '0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf("drain did not finish, %0d requests outstanding", outstanding));
  endtask

  task automatic single(int host, int line, logic [2:0] op);
    issue(host, line, op);
    drain(2000);
  endtask


  // DIRECTORY AND CACHE VIEWS
  localparam DTAG_CHECK_W = dmsc_secded_check_width(DTAG_W);

  function automatic logic [DIR_WAYS*DENTRY_W-1:0] dir_row_of(int line);
    logic [41:0] la;
    int set;
    int row;
    la  = la_of(line);
    set = set_of(la, DIR_SETS);
    row = set >> BANK_W;
    case (set % TAG_BANKS)
      0: return dut.u_tag_pipe.u_arrays.g_bank[0].u_dir_ram.g_flop.memory[row];
      1: return dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_dir_ram.g_flop.memory[row];
      2: return dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_dir_ram.g_flop.memory[row];
      default:
      return dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_dir_ram.g_flop.memory[row];
    endcase
  endfunction

  // State and named hosts of a line's directory entry; returns 0 when it has no entry.
  function automatic bit dir_entry_of(int line, output logic [1:0] state,
                                      output logic [HOSTS-1:0] named);
    logic [41:0] la;
    logic [DIR_WAYS*DENTRY_W-1:0] entries;
    la = la_of(line);
    entries = dir_row_of(line);
    state = `DMSC_DIR_I;
    named = '0;
    for (int way = 0; way < DIR_WAYS; way++) begin
      logic [ DENTRY_W-1:0] entry;
      logic [POINTER_W-1:0] pointers;
      entry = entries[way*DENTRY_W+:DENTRY_W];
      state = entry[DTAG_W+DTAG_CHECK_W+:2];
      if (entry[DTAG_W-1:0] == DTAG_W'(tag_of(la, DIR_SETS)) && state != `DMSC_DIR_I) begin
        pointers = entry[DTAG_W+DTAG_CHECK_W+2+:POINTER_W];
        if (POINTERS >= HOSTS) begin
          for (int host = 0; host < HOSTS; host++) named[host] = pointers[host];
        end else begin
          for (int slot = 0; slot < POINTERS; slot++) begin
            if (pointers[slot*(HOST_W+1)+HOST_W]) named[pointers[slot*(HOST_W+1)+:HOST_W]] = 1'b1;
          end
        end
        return 1;
      end
    end
    state = `DMSC_DIR_I;
    return 0;
  endfunction

  // Directory way that holds a line's live entry, or -1.
  function automatic int dir_way_of(int line);
    logic [41:0] la;
    logic [DIR_WAYS*DENTRY_W-1:0] entries;
    la = la_of(line);
    entries = dir_row_of(line);
    for (int way = 0; way < DIR_WAYS; way++) begin
      logic [DENTRY_W-1:0] entry;
      entry = entries[way*DENTRY_W+:DENTRY_W];
      if (entry[DTAG_W-1:0] == DTAG_W'(tag_of(la, DIR_SETS)) &&
          entry[DTAG_W+DTAG_CHECK_W+:2] != `DMSC_DIR_I)
        return way;
    end
    return -1;
  endfunction

  // Cache state of a line, invalid when it is not cached.
  function automatic logic [1:0] cache_state_of(int line);
    logic [41:0] la;
    int set;
    int row;
    logic [CACHE_WAYS*CENTRY_W-1:0] entries;
    la  = la_of(line);
    set = set_of(la, CACHE_SETS);
    row = set >> BANK_W;
    case (set % TAG_BANKS)
      0: entries = dut.u_tag_pipe.u_arrays.g_bank[0].u_tag_ram.g_flop.memory[row];
      1: entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_tag_ram.g_flop.memory[row];
      2: entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_tag_ram.g_flop.memory[row];
      default:
      entries = dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_tag_ram.g_flop.memory[row];
    endcase
    for (int way = 0; way < CACHE_WAYS; way++) begin
      logic [CENTRY_W-1:0] entry;
      entry = entries[way*CENTRY_W+:CENTRY_W];
      if (entry[CTAG_W-1:0] == CTAG_W'(tag_of(la, CACHE_SETS)) && entry[CENTRY_W-5-:2] != 2'd0)
        return entry[CENTRY_W-5-:2];
    end
    return `DMSC_LINE_INVALID;
  endfunction

  function automatic int holders_of(int line);
    int count;
    count = 0;
    for (int host = 0; host < HOSTS; host++) if (host_state[host][line] != ST_I) count++;
    return count;
  endfunction

  // CASE STEPS
  task automatic own_dirty(int host, int line);
    single(host, line, OP_RO);
    host_state[host][line] = ST_UD;
    host_data[host][line]  = random_line();
  endtask

  task automatic write_back(int host, int line);
    writeback_held[host][line] = 1;
    writeback_data[host][line] = host_data[host][line];
    writeback_poison[host][line] = host_poison[host][line];
    host_state[host][line] = ST_I;
    issue(host, line, OP_WB);
  endtask

  // POINTERS + 1 readers that all keep the line send its entry to broadcast by the probe.
  task automatic make_broadcast(int line, int first_host);
    logic [1:0] state;
    logic [HOSTS-1:0] named;
    keep_on_snoop_data = 1;
    for (int reader = 0; reader <= POINTERS; reader++)
      single((first_host + reader) % HOSTS, line, OP_RS);
    keep_on_snoop_data = 0;
    if (!dir_entry_of(line, state, named) || state != `DMSC_DIR_BROADCAST)
      fail($sformatf("line %0d did not reach broadcast (state %0d)", line, state));
  endtask

  // OWNER TO READER
  // A dirty owner and a reader. With one pointer they do not both fit, so the owner gets
  // SnpInv and the reader is the only sharer. With more pointers the owner gets SnpData and
  // keeps its pointer. Either way nothing broadcasts and the dirty data stays in the cache.
  task automatic owner_to_reader();
    int line;
    int owner;
    int reader;
    int third;
    int reads_at_start;
    int writes_at_start;
    logic [1:0] state;
    logic [HOSTS-1:0] named;
    logic [HOSTS-1:0] expected_named;
    line   = 0;
    owner  = 0;
    reader = 1;
    third  = 2 % HOSTS;
    own_dirty(owner, line);
    snoop_log.delete();
    broadcasts_before = count_broadcast_events;
    writes_at_start   = count_memory_writes;
    single(reader, line, OP_RS);

    if (snoop_log.size() != 1 || snoop_log[0].host != owner || snoop_log[0].line != line) begin
      fail($sformatf(
           "owner to reader sent %0d snoops, expected one to host %0d", snoop_log.size(), owner));
    end else if (snoop_log[0].op != ((POINTERS == 1) ? `DMSC_SNP_INV : `DMSC_SNP_DATA)) begin
      fail($sformatf("owner to reader snooped the owner with op %0d", snoop_log[0].op));
    end
    if (count_broadcast_events != broadcasts_before) fail("owner to reader broadcast");
    if (POINTERS == 1 && host_state[owner][line] != ST_I) fail("owner kept the line after SnpInv");
    expected_named = '0;
    expected_named[reader] = 1'b1;
    if (POINTERS > 1) expected_named[owner] = 1'b1;
    if (!dir_entry_of(line, state, named) || state != `DMSC_DIR_SHARED || named != expected_named)
      fail($sformatf(
           "owner to reader left entry state %0d naming %h, expected shared naming %h",
           state,
           named,
           expected_named
           ));
    if (cache_state_of(line) != `DMSC_LINE_DIRTY)
      fail("owner's dirty data is not dirty in the cache");
    if (count_memory_writes != writes_at_start) fail("owner's dirty data went to memory");

    // The third reader is served from the cache with the owner's data.
    reads_at_start = count_memory_reads;
    single(third, line, OP_RS);
    if (count_memory_reads != reads_at_start) fail("third reader missed the cache");
    if (host_state[third][line] != ST_SC) fail("third reader did not get the line");
    $display("owner to reader: snoop op %0d, entry %h",
             (POINTERS == 1) ? `DMSC_SNP_INV : `DMSC_SNP_DATA, expected_named);
  endtask

  // BROADCAST VICTIMS
  // Every way of a directory set holds a broadcast entry. A read of a new line must evict one
  // of them with a broadcast back-invalidation. Then with one of the set's broadcast lines
  // recorded by an open reader, the victim must be another way.
  task automatic broadcast_victims();
    int lines[DIR_WAYS+2];
    int recorded;
    int evicted;
    int invalidates_before;
    logic [1:0] state;
    logic [HOSTS-1:0] named;
    for (int index = 0; index < DIR_WAYS + 2; index++) lines[index] = 1 + SET_GROUPS * index;
    for (int index = 0; index < DIR_WAYS; index++) make_broadcast(lines[index], index);

    broadcasts_before  = count_broadcast_events;
    invalidates_before = count_back_invalidates;
    single(0, lines[DIR_WAYS], OP_RS);
    if (count_back_invalidates - invalidates_before != HOSTS)
      fail($sformatf(
           "broadcast victim sent %0d back-invalidations, expected %0d",
           count_back_invalidates - invalidates_before,
           HOSTS
           ));
    evicted = -1;
    for (int index = 0; index < DIR_WAYS; index++) begin
      if (!dir_entry_of(lines[index], state, named)) begin
        if (evicted >= 0) fail("broadcast victim took two entries");
        evicted = index;
        if (holders_of(lines[index]) != 0) fail("broadcast victim left a host holding its line");
      end
    end
    if (evicted < 0) fail("no broadcast entry was evicted");
    if (!dir_entry_of(lines[DIR_WAYS], state, named) || state != `DMSC_DIR_SHARED)
      fail("new line has no shared entry after the broadcast victim");

    // Fill the set with broadcast entries again and keep one of them recorded.
    make_broadcast(lines[DIR_WAYS], DIR_WAYS);
    recorded = (evicted == 0) ? 1 : 0;
    ack_hold = 400;
    issue((POINTERS + 1 + recorded) % HOSTS, lines[recorded], OP_RS);
    while (outstanding > 0) wait_cycles(1);
    ack_hold = 0;
    invalidates_before = count_back_invalidates;
    single(1, lines[DIR_WAYS+1], OP_RS);
    if (!dir_entry_of(lines[recorded], state, named) || state != `DMSC_DIR_BROADCAST)
      fail("a recorded broadcast entry was taken as the victim");
    if (holders_of(lines[recorded]) != POINTERS + 2)
      fail($sformatf(
           "recorded broadcast line has %0d holders, expected %0d",
           holders_of(
               lines[recorded]
           ),
           POINTERS + 2
           ));
    if (count_back_invalidates - invalidates_before != HOSTS)
      fail("second broadcast victim did not back-invalidate every host");
    $display("broadcast victims: first victim way of line %0d, recorded line %0d kept",
             (evicted >= 0) ? lines[evicted] : -1, lines[recorded]);
  endtask

  // ALL WAYS RECORDED
  // Half the ways hold broadcast entries and half exclusive ones, all recorded by readers
  // that hold their CompAcks. A read of another line defers its eviction, which must take an
  // exclusive way, since exclusive goes before broadcast.
  task automatic recorded_victims();
    int lines[DIR_WAYS+1];
    int broadcast_ways;
    int defers_at_start;
    int victim;
    logic [1:0] state;
    logic [HOSTS-1:0] named;
    broadcast_ways = DIR_WAYS / 2;
    for (int index = 0; index <= DIR_WAYS; index++) lines[index] = 2 + SET_GROUPS * index;
    for (int index = 0; index < broadcast_ways; index++) make_broadcast(lines[index], index);

    ack_hold = 600;
    for (int index = 0; index < DIR_WAYS; index++) begin
      if (index < broadcast_ways) issue((POINTERS + 1 + index) % HOSTS, lines[index], OP_RS);
      else issue(index % HOSTS, lines[index], OP_RO);
    end
    while (outstanding > 0) wait_cycles(1);
    ack_hold = 0;
    for (int index = broadcast_ways; index < DIR_WAYS; index++) begin
      if (!dir_entry_of(lines[index], state, named) || state != `DMSC_DIR_EXCLUSIVE)
        fail($sformatf("line %0d is not exclusive before the deferred eviction", lines[index]));
    end

    snoop_log.delete();
    broadcasts_before = count_broadcast_events;
    defers_at_start   = count_defers;
    issue(1, lines[DIR_WAYS], OP_RS);
    drain(5000);
    if (count_defers == defers_at_start) fail("all-recorded set did not defer its eviction");
    if (count_broadcast_events != broadcasts_before)
      fail("deferred eviction took a broadcast way while an exclusive way was recorded");
    victim = -1;
    for (int index = 0; index < DIR_WAYS; index++) begin
      if (!dir_entry_of(lines[index], state, named)) victim = index;
    end
    if (victim < broadcast_ways) fail("deferred eviction did not take an exclusive way");
    else if (snoop_log.size() != 1 || snoop_log[0].line != lines[victim] ||
             snoop_log[0].op != `DMSC_SNP_INV || snoop_log[0].host != victim % HOSTS)
      fail("deferred eviction did not snoop the exclusive owner alone");
    $display("all ways recorded: deferred eviction of line %0d",
             (victim >= 0) ? lines[victim] : -1);
  endtask

  // WRITEBACK GRANTED ON A HIT
  // A full cache set, a WriteBack that hits and is granted, and misses that allocate the
  // set's other ways while the write data is held back. The data must land in its own way.
  task automatic writeback_hit();
    int lines[CACHE_WAYS*2];
    int misses;
    int owner_way;
    int reads_at_start;
    misses = (CACHE_WAYS < LINES / SET_GROUPS - CACHE_WAYS) ? CACHE_WAYS :
        LINES / SET_GROUPS - CACHE_WAYS;
    for (int index = 0; index < CACHE_WAYS + misses; index++) lines[index] = 3 + SET_GROUPS * index;
    own_dirty(0, lines[0]);
    for (int index = 1; index < CACHE_WAYS; index++) single(index % HOSTS, lines[index], OP_ONCE);
    for (int index = 0; index < CACHE_WAYS; index++) begin
      if (cache_way_of(lines[index]) < 0)
        fail($sformatf("line %0d is not cached before the WriteBack", lines[index]));
    end
    owner_way = cache_way_of(lines[0]);

    write_delay = 300;
    write_data_host = 0;
    write_data_seen = 0;
    write_back(0, lines[0]);
    while (writeback_held[0][lines[0]]) wait_cycles(1);
    write_delay = 0;
    reads_at_start = count_memory_reads;
    for (int index = CACHE_WAYS; index < CACHE_WAYS + misses; index++)
      issue(1 + index % (HOSTS - 1), lines[index], OP_ONCE);
    while (count_memory_reads < reads_at_start + misses && !write_data_seen) wait_cycles(1);
    if (write_data_seen) fail("write data arrived before the misses took their ways");
    drain(5000);

    if (cache_way_of(lines[0]) != owner_way)
      fail($sformatf(
           "written-back line moved from way %0d to %0d", owner_way, cache_way_of(lines[0])));
    if (cache_state_of(lines[0]) != `DMSC_LINE_DIRTY) fail("written-back line is not dirty");
    reads_at_start = count_memory_reads;
    single(1, lines[0], OP_ONCE);
    if (count_memory_reads != reads_at_start) fail("written-back line missed the cache");
    for (int index = 1; index < CACHE_WAYS + misses; index++)
      single(2 % HOSTS, lines[index], OP_ONCE);
    $display("writeback on a hit: way %0d kept through %0d misses", owner_way, misses);
  endtask

  // DIRECTORY WALK
  // One directory walk of the maintenance engine with the operation and host given. The
  // operation stays set until every action has completed.
  task automatic directory_walk(logic [2:0] op);
    maint_op       <= op;
    maint_start_la <= 42'd0;
    maint_end_la   <= {42{1'b1}};
    walk_cache     <= 1'b0;
    walk_start     <= 1'b1;
    wait_cycles(1);
    walk_start <= 1'b0;
    wait_cycles(2);
  endtask

  task automatic finish_walk(int limit);
    int waited;
    waited = 0;
    while (!walk_done && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (!walk_done) fail("directory walk did not end");
    drain(limit);
    maint_op <= 3'd0;
  endtask

  // REMOVAL AFTER A DIRECTORY EVICTION
  // Host 0 is removed. One directory set holds a line it shares, a line it owns in the last
  // way and lines another host owns. The walk's scan of that set marks both of host 0's
  // lines, but every maintenance tracker is held behind open readers of lines scanned
  // earlier, so the actions wait. Meanwhile a read of a new line in the set evicts the shared
  // line, the only shared way. The shared line's action then finds no entry and must leave
  // the set alone, and the owned line's action must poison it and clear its entry.
  task automatic removal_after_eviction();
    int lines[DIR_WAYS+1];
    int blockers[MAINT_TRACKERS];
    int removed;
    int owner;
    int reader;
    int owned;
    int shared;
    int fresh;
    int waited;
    logic [1:0] state;
    logic [HOSTS-1:0] named;
    removed = 0;
    owner = 1;
    reader = 2;
    for (int index = 0; index <= DIR_WAYS; index++) lines[index] = 1 + SET_GROUPS * index;
    for (int index = 0; index < MAINT_TRACKERS; index++) blockers[index] = SET_GROUPS * index;

    // Start from an empty directory
    directory_walk(`DMSC_MAINT_INVALIDATE);
    finish_walk(20000);
    for (int line = 0; line < LINES; line++) begin
      if (dir_entry_of(line, state, named)) fail($sformatf("line %0d kept its entry", line));
      if (holders_of(line) != 0) fail($sformatf("line %0d still held after the invalidation", line));
    end

    // A full set owned by one host. The line in the last way goes to the removed host as
    // owner and another line becomes its only shared entry.
    for (int index = 0; index < DIR_WAYS; index++) single(owner, lines[index], OP_RO);
    owned = -1;
    shared = -1;
    for (int index = 0; index < DIR_WAYS; index++) begin
      if (dir_way_of(lines[index]) == DIR_WAYS - 1) owned = lines[index];
      else if (shared < 0) shared = lines[index];
    end
    fresh = lines[DIR_WAYS];
    if (owned < 0 || shared < 0) begin
      fail("directory set was not filled");
      return;
    end
    single(removed, owned, OP_RO);
    keep_on_snoop_data = 1;
    single(removed, shared, OP_RS);
    keep_on_snoop_data = 0;
    if (!dir_entry_of(owned, state, named) || state != `DMSC_DIR_EXCLUSIVE ||
        named != HOSTS'(1 << removed))
      fail($sformatf("owned line %0d entry state %0d naming %h", owned, state, named));
    if (!dir_entry_of(shared, state, named) || state != `DMSC_DIR_SHARED || !named[removed])
      fail($sformatf("shared line %0d entry state %0d naming %h", shared, state, named));

    // Lines of an earlier set shared with the removed host, each held open by a reader
    for (int index = 0; index < MAINT_TRACKERS; index++) single(removed, blockers[index], OP_RS);
    ack_hold = 1000000;
    for (int index = 0; index < MAINT_TRACKERS; index++) issue(reader, blockers[index], OP_RS);
    while (outstanding > 0) wait_cycles(1);

    // The host leaves with nothing, and the home takes the line it owned as poisoned
    host_enable_next[removed] <= 1'b0;
    for (int line = 0; line < LINES; line++) host_state[removed][line] = ST_I;
    model_poison[owned] = 8'hff;
    lost_line[owned] = 1;
    directory_walk(`DMSC_MAINT_REMOVE);
    waited = 0;
    while (dut.maint_free != '0 && waited < 5000) begin
      wait_cycles(1);
      waited++;
    end
    if (dut.maint_free != '0) fail("maintenance trackers were not all held by the open readers");
    wait_cycles(50);

    // The new line's read evicts the shared line before its action pass
    ack_hold = 0;
    issue(owner, fresh, OP_RS);
    waited = 0;
    while ((outstanding > 0 || dir_way_of(shared) >= 0) && waited < 5000) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(100);
    if (dir_way_of(shared) >= 0) fail("shared line kept its entry after the new line's read");
    if (dut.maint_free != '0) fail("a maintenance tracker was freed before the eviction");
    if (holders_of(shared) != 0) fail("shared line still held after its eviction");

    // The open readers end, then the actions run
    foreach (ack_queue[index]) ack_queue[index].due = cycle;
    finish_walk(20000);

    for (int line = 0; line < LINES; line++) begin
      if (dir_entry_of(line, state, named) && named[removed])
        fail($sformatf("line %0d entry still names the removed host after the walk", line));
    end
    if (dir_entry_of(owned, state, named))
      fail($sformatf("owned line %0d kept an entry in state %0d naming %h", owned, state, named));
    for (int index = 0; index < DIR_WAYS; index++) begin
      if (lines[index] != owned && lines[index] != shared &&
          (!dir_entry_of(lines[index], state, named) || state != `DMSC_DIR_EXCLUSIVE ||
           named != HOSTS'(1 << owner)))
        fail($sformatf("line %0d of the set lost its owner's entry (state %0d naming %h)",
                       lines[index], state, named));
    end

    // Another host reads the owned line poisoned and the others as written
    single(reader, owned, OP_ONCE);
    single(reader, shared, OP_ONCE);
    single(reader, fresh, OP_ONCE);
    host_enable_next[removed] <= 1'b1;
    wait_cycles(2);
    $display("removal after an eviction: owned line %0d in way %0d, shared line %0d evicted",
             owned, DIR_WAYS - 1, shared);
  endtask

  // WRITE WITH CHOSEN STROBES
  // A WriteNoSnoop with the given byte mask and no poison.
  function automatic void issue_write(int host, int line, logic [63:0] mask);
    int rid;
    issue(host, line, OP_WNS);
    rid = (next_rid[host] + 255) % 256;
    requests[host][rid].mask = mask;
    requests[host][rid].poison = 8'd0;
  endfunction

  // PREFETCH BESIDE AN OVERFLOWED FAILED-WRITE TABLE
  // One whole-line write around the cache more than the table holds fails at memory. A
  // prefetch of another uncached line is then dropped at P3 and reads nothing, because every
  // read from memory would come back poisoned. A release ends the poisoning.
  function automatic bit uncached(int line);
    return cache_way_of(line) < 0 && holders_of(line) == 0 && model_poison[line] == 8'd0;
  endfunction

  task automatic overflow_prefetch();
    int failed_lines[$];
    int line;
    int memory_reads_before;
    int drops_before;
    for (line = 0; line < LINES && failed_lines.size() <= `DMSC_CFG_FAILED_TABLE; line++) begin
      if (!uncached(line)) continue;
      fail_write_line = line;
      issue_write(0, line, {64{1'b1}});
      drain(2000);
      wait_cycles(60);
      model_poison[line] = 8'hff;
      failed_lines.push_back(line);
    end
    fail_write_line = -1;
    if (failed_lines.size() <= `DMSC_CFG_FAILED_TABLE) fail("too few uncached lines to overflow");
    if (!dut.u_mem_req.failed_overflow) fail("failed-write table did not overflow");
    line = 0;
    while (line < LINES - 1 && !uncached(line)) line++;
    memory_reads_before = count_memory_reads;
    drops_before = count_pf_outcome_drops;
    req_queue.push_back('{6'(1 % HOSTS), `DMSC_REQ_PREFETCH, 8'd0, la_of(line)});
    wait_cycles(200);
    if (count_memory_reads != memory_reads_before)
      fail($sformatf("prefetch of line %0d read memory beside an overflowed table", line));
    if (count_pf_outcome_drops != drops_before + 1)
      fail($sformatf("prefetch of line %0d counted %0d drops at P3", line,
                     count_pf_outcome_drops - drops_before));
    if (cache_way_of(line) >= 0) fail($sformatf("prefetch of line %0d installed it", line));
    release_failed <= 1'b1;
    wait_cycles(1);
    release_failed <= 1'b0;
    foreach (failed_lines[index]) model_poison[failed_lines[index]] = 8'd0;
    single(2 % HOSTS, failed_lines[0], OP_ONCE);
    $display("prefetch beside an overflowed table: %0d failed writes, line %0d dropped",
             failed_lines.size(), line);
  endtask

  // WHOLE-LINE WRITE AFTER A FAILED WRITE
  // A WriteNoSnoop of half a line misses, goes around the cache and fails at memory, so the
  // line reads poisoned. A ReadShared brings it into the cache and is dropped again. Another
  // host's WriteNoSnoop of the other half hits and leaves every word poisoned. Its
  // WriteNoSnoop of the whole line then hits, and the next read returns that write with no
  // poison, since no byte of the failed data is left in the line.
  task automatic full_write_after_failure();
    int line;
    line = LINES - 2;
    fail_half_write(line);
    single(0, line, OP_ONCE);
    single(1, line, OP_RS);
    if (cache_way_of(line) < 0) fail($sformatf("line %0d not cached by its ReadShared", line));
    host_state[1][line] = ST_I;
    single(1, line, OP_CE);
    issue_write(1, line, {{32{1'b1}}, 32'd0});
    drain(2000);
    model_poison[line] = 8'hff;
    single(2 % HOSTS, line, OP_ONCE);
    issue_write(1, line, {64{1'b1}});
    drain(2000);
    if (model_poison[line] != 8'd0) fail("whole-line write left the model poisoned");
    single(0, line, OP_ONCE);
    single(2 % HOSTS, line, OP_ONCE);
    $display("whole-line write after a failed write: line %0d in way %0d", line,
             cache_way_of(line));
  endtask

  // READ FROM A REMOVED OWNER
  // The last host owns a line dirty and is removed, so its port answers the SnpData of
  // another host's ReadShared as removed. The reader gets the line zero with every word
  // poisoned and counts a poisoned read, and a later ReadOnce finds it so in the cache.
  task automatic removed_owner_read();
    int owner;
    int reader;
    int line;
    int poisoned_before;
    owner  = HOSTS - 1;
    reader = 0;
    line   = LINES - 1;
    single(owner, line, OP_RO);
    host_state[owner][line] = ST_UD;
    host_data[owner][line]  = random_line();
    removed_host = owner;
    poisoned_before = count_poison_events;
    single(reader, line, OP_RS);
    if (!lost_line[line]) fail("the removed owner was not snooped");
    if (count_poison_events != poisoned_before + 1)
      fail($sformatf("the lost line's read counted %0d poisoned reads",
                     count_poison_events - poisoned_before));
    single(owner == 1 ? 2 : 1, line, OP_ONCE);
    removed_host = -1;
    $display("read from a removed owner: line %0d, %0d poisoned reads counted", line,
             count_poison_events - poisoned_before);
  endtask

  // FAILED LINE GIVEN BACK BY ITS OWNER
  // A WriteNoSnoop of half a line misses and fails at memory, so the line reads poisoned. Host
  // 1 takes it with ReadOwn, writes all of it with no poison and gives it back as dirty data,
  // to a snoop of another request, to a directory eviction's back-invalidation or to a flush
  // walk. Its data is the whole line, so the next read must find it with no poison.
  localparam OWNER = 1;
  localparam THIRD = 2 % HOSTS;

  // A line of the set group that nobody holds, caches, records or reads poisoned
  function automatic int unused_line(int group);
    for (int line = group; line < LINES; line += SET_GROUPS) begin
      bit unheld;
      unheld = holders_of(line) == 0 && model_poison[line] == 8'd0;
      if (unheld && cache_way_of(line) < 0 && dir_way_of(line) < 0) return line;
    end
    fail($sformatf("no unused line left in set group %0d", group));
    return group;
  endfunction

  task automatic fail_half_write(int line);
    if (cache_way_of(line) >= 0) fail($sformatf("line %0d cached before its failed write", line));
    fail_write_line = line;
    issue_write(0, line, {32'd0, {32{1'b1}}});
    drain(2000);
    wait_cycles(100);
    fail_write_line = -1;
    model_poison[line] = 8'hff;
  endtask

  task automatic own_whole(int line);
    own_dirty(OWNER, line);
    host_poison[OWNER][line] = 8'd0;
  endtask

  task automatic expect_given_back(string step, int line, bit cached);
    if (host_state[OWNER][line] == ST_UD) fail($sformatf("%s left the owner's line dirty", step));
    if (model_poison[line] != 8'd0) fail($sformatf("%s left the model poisoned", step));
    if (cached && cache_state_of(line) != `DMSC_LINE_DIRTY)
      fail($sformatf("%s did not leave the owner's data dirty in the cache", step));
    single(THIRD, line, OP_ONCE);
  endtask

  // A ReadShared (SnpData, or SnpInv with one pointer) or a ReadOwn (SnpInv) of host 0
  task automatic snoop_after_failure(logic [2:0] op);
    int line;
    line = unused_line(1);
    fail_half_write(line);
    own_whole(line);
    snoop_log.delete();
    single(0, line, op);
    if (snoop_log.size() != 1 || snoop_log[0].host != OWNER || snoop_log[0].line != line)
      fail($sformatf("read op %0d of a failed line sent %0d snoops", op, snoop_log.size()));
    expect_given_back("snoop data", line, 1);
    $display("failed line given back as snoop data: line %0d, read op %0d, snoop op %0d", line, op,
             (snoop_log.size() > 0) ? snoop_log[0].op : -1);
  endtask

  // Host 2 takes exclusive entries of new lines of the set until one evicts the line's entry.
  task automatic eviction_after_failure();
    int line;
    int reads;
    int invalidates_before;
    line = unused_line(0);
    fail_half_write(line);
    own_whole(line);
    invalidates_before = count_back_invalidates;
    for (reads = 0; reads < 3 * DIR_WAYS; reads++) begin
      if (dir_way_of(line) < 0) break;
      single(THIRD, unused_line(0), OP_RO);
    end
    if (dir_way_of(line) >= 0) fail("failed line's entry was never evicted");
    if (count_back_invalidates == invalidates_before) fail("no back-invalidation was sent");
    expect_given_back("back-invalidation", line, 1);
    $display("failed line given back to a back-invalidation: line %0d after %0d reads", line,
             reads);
  endtask

  task automatic flush_after_failure();
    int line;
    line = unused_line(2);
    fail_half_write(line);
    own_whole(line);
    snoop_log.delete();
    maint_op       <= `DMSC_MAINT_FLUSH;
    maint_start_la <= la_of(line);
    maint_end_la   <= la_of(line);
    walk_cache     <= 1'b0;
    walk_start     <= 1'b1;
    wait_cycles(1);
    walk_start <= 1'b0;
    wait_cycles(2);
    finish_walk(20000);
    if (snoop_log.size() != 1 || snoop_log[0].host != OWNER || snoop_log[0].op != `DMSC_SNP_DATA)
      fail($sformatf("flush of a failed line sent %0d snoops", snoop_log.size()));
    expect_given_back("flush", line, 1);
    $display("failed line given back to a flush: line %0d", line);
  endtask

  // A WriteBack that hits is fed into its way. One that misses while the class's only way is
  // held pending by an open reader is written by an update pass once the way frees. The
  // reader takes its way and its directory entry before the owner's ReadOwn, so the line's
  // own entry is never the victim of its read, and the ReadOwn allocates nothing. The
  // reader's CompAck is taken out of the queue until then, so the owner's can pass it.
  task automatic writeback_after_failure(bit way_pending);
    int line;
    int open;
    int waited;
    ack_msg_t open_ack;
    line = unused_line(2);
    fail_half_write(line);
    if (way_pending) begin
      set_mask(0, CACHE_WAYS'(1) << (CACHE_WAYS - 1));
      open = unused_line(2);
      ack_hold = 1000000;
      issue(THIRD, open, OP_RS);
      waited = 0;
      while (ack_queue.size() == 0 && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      ack_hold = 0;
      if (ack_queue.size() != 1 || ack_queue[0].line != open) begin
        fail("open reader's CompAck is not the only one queued");
        return;
      end
      open_ack = ack_queue.pop_front();
      if (cache_way_of(open) != CACHE_WAYS - 1) fail("open reader did not take the class's way");
      issue(OWNER, line, OP_RO);
      waited = 0;
      while (busy[OWNER][line] && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      if (host_state[OWNER][line] != ST_UC) fail("owner's ReadOwn did not finish");
      host_state[OWNER][line]  = ST_UD;
      host_data[OWNER][line]   = random_line();
      host_poison[OWNER][line] = 8'd0;
      if (cache_way_of(line) >= 0) fail("ReadOwn took a pending way");
      write_back(OWNER, line);
      waited = 0;
      while (writeback_held[OWNER][line] && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      wait_cycles(200);
      if (writeback_held[OWNER][line]) fail("WriteBack was not granted while the way was pending");
      if (cache_way_of(line) >= 0) fail("WriteBack took a pending way");
      open_ack.due = cycle;
      ack_queue.push_back(open_ack);
    end else begin
      own_whole(line);
      write_back(OWNER, line);
    end
    drain(4000);
    set_mask(0, '1);
    expect_given_back("WriteBack", line, 1);
    $display("failed line written back: line %0d, %s", line,
             way_pending ? "by an update pass" : "by the feed");
  endtask

  // With an empty mask the snoop data goes around the cache. Its memory write ends the
  // poisoning, and when it fails too the line reads poisoned again.
  task automatic around_after_failure(bit write_fails);
    int line;
    int writes_before;
    set_mask(0, '0);
    line = unused_line(1);
    fail_half_write(line);
    own_whole(line);
    writes_before = count_memory_writes;
    if (write_fails) fail_write_line = line;
    single(0, line, OP_RS);
    wait_cycles(100);
    fail_write_line = -1;
    if (count_memory_writes != writes_before + 1)
      fail($sformatf(
           "snoop data around the cache took %0d memory writes", count_memory_writes - writes_before
           ));
    if (cache_way_of(line) >= 0) fail("snoop data under an empty mask went into the cache");
    if (write_fails) begin
      model_poison[line] = 8'hff;
      single(THIRD, line, OP_ONCE);
    end else begin
      expect_given_back("write around", line, 0);
    end
    set_mask(0, '1);
    $display("failed line given back around the cache: line %0d, write %s", line,
             write_fails ? "failed" : "done");
  endtask

  task automatic given_back_after_failure();
    snoop_after_failure(OP_RS);
    snoop_after_failure(OP_RO);
    eviction_after_failure();
    flush_after_failure();
    writeback_after_failure(0);
    writeback_after_failure(1);
    around_after_failure(0);
    around_after_failure(1);
  endtask


  // WAY PARTITIONING
  // Lines of one set group share a cache set and a directory set. Every memory line that a
  // step moves must be charged to the class of the host that made the step, and to no other.
  int memory_lines_mark;
  int charged_mark[16];

  function automatic int memory_lines();
    return count_memory_reads + count_memory_writes;
  endfunction

  function automatic void charge_mark();
    memory_lines_mark = memory_lines();
    for (int index = 0; index < 16; index++) charged_mark[index] = charged_lines[index];
  endfunction

  task automatic charge_check(string step, int step_class, int expected_lines);
    int moved;
    wait_cycles(60);
    moved = memory_lines() - memory_lines_mark;
    if (expected_lines >= 0 && moved != expected_lines)
      fail($sformatf("%s moved %0d memory lines, expected %0d", step, moved, expected_lines));
    for (int index = 0; index < 16; index++) begin
      int charged;
      charged = charged_lines[index] - charged_mark[index];
      if (index == step_class && charged != moved)
        fail($sformatf("%s charged %0d lines to class %0d for %0d memory lines", step, charged,
                       index, moved));
      if (index != step_class && charged != 0)
        fail($sformatf("%s charged %0d lines to class %0d", step, charged, index));
    end
    charge_mark();
  endtask

  function automatic logic [CACHE_WAYS-1:0] mask_of(int class_index);
    return class_way_mask[class_index*CACHE_WAYS+:CACHE_WAYS];
  endfunction

  task automatic set_mask(int class_index, logic [CACHE_WAYS-1:0] mask);
    class_way_mask[class_index*CACHE_WAYS+:CACHE_WAYS] <= mask;
    wait_cycles(2);
  endtask

  // A partition line of group 3 that is neither cached nor held by any host
  int partition_next = 0;
  function automatic int fresh_line();
    for (int tries = 0; tries < LINES / SET_GROUPS; tries++) begin
      int line;
      line = 3 + SET_GROUPS * partition_next;
      partition_next = (partition_next + 1) % (LINES / SET_GROUPS);
      if (cache_way_of(line) < 0 && holders_of(line) == 0 && dir_way_of(line) < 0) return line;
    end
    fail("no fresh line left in the partition set");
    return 3;
  endfunction

  task automatic expect_way(string step, int line, logic [CACHE_WAYS-1:0] mask);
    int way;
    way = cache_way_of(line);
    if (mask == '0 && way >= 0)
      fail($sformatf("%s left line %0d in way %0d under an empty mask", step, line, way));
    if (mask != '0 && (way < 0 || !mask[way]))
      fail($sformatf("%s put line %0d in way %0d outside mask %h", step, line, way, mask));
  endtask

  task automatic way_partitioning();
    int other;
    int third;
    int line;
    int owned;
    int kept[CACHE_WAYS];
    int kept_count;
    int dirty_low;
    logic [CACHE_WAYS-1:0] low_ways;
    other = (CLASSES > 1) ? 1 : 0;
    third = 2 % HOSTS;
    for (int host = 0; host < HOSTS; host++) host_class[host] = 4'(host % CLASSES);
    for (int way = 0; way < CACHE_WAYS; way++) low_ways[way] = (way < CACHE_WAYS / 2);
    charge_mark();

    // EMPTY MASK
    // A read fills the requester and leaves nothing in the cache, and WriteNoSnoop and
    // WriteBack misses go around the cache.
    set_mask(0, '0);
    line = fresh_line();
    single(0, line, OP_RS);
    expect_way("empty-mask read", line, '0);
    charge_check("empty-mask read", 0, 1);
    line = fresh_line();
    single(0, line, OP_WNS);
    expect_way("empty-mask WriteNoSnoop", line, '0);
    charge_check("empty-mask WriteNoSnoop", 0, 1);
    line = fresh_line();
    own_dirty(0, line);
    charge_check("empty-mask ReadOwn", 0, 1);
    write_back(0, line);
    drain(2000);
    expect_way("empty-mask WriteBack", line, '0);
    charge_check("empty-mask WriteBack", 0, 1);
    single(third, line, OP_ONCE);
    charge_check("read after the WriteBack", third % CLASSES, 1);

    // DIRTY SNOOP DATA WITH NO WAY
    // The owner's dirty line is not cached, so the reader's dirty snoop data must go to
    // memory before the line's next reader finds it there.
    if (CLASSES > 1) begin
      set_mask(other, '0);
      owned = fresh_line();
      own_dirty(other, owned);
      charge_check("ReadOwn of the owner", other, 1);
      single(0, owned, OP_RS);
      expect_way("empty-mask read of a dirty line", owned, '0);
      charge_check("empty-mask read of a dirty line", 0, 2);
      single(third, owned, OP_ONCE);
      charge_check("read after the write-around", third % CLASSES, 1);
      set_mask(other, '1);
    end

    // EVERY ALLOWED WAY PENDING
    // The class's one way is held pending by an open reader. A read of a dirty line that the
    // cache does not hold allocates nothing, and its snoop data waits for the way and then
    // takes it, as it did before masks, so nothing goes around the cache. The top way is used
    // because the line read back here is then replaced by the one-way reads below, and a
    // recently hit line in the low half would change that half's replacement order.
    if (CLASSES > 1 && HOSTS > 2) begin
      int waited;
      int writes_before;
      logic [CACHE_WAYS-1:0] top_way;
      top_way = CACHE_WAYS'(1) << (CACHE_WAYS - 1);
      set_mask(0, top_way);
      set_mask(other, '0);
      owned = fresh_line();
      own_dirty(other, owned);
      charge_check("ReadOwn of the owner", other, 1);
      line = fresh_line();
      host_class[third] = 4'd0;
      ack_hold = 1000000;
      issue(0, line, OP_RS);
      waited = 0;
      while (host_state[0][line] == ST_I && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      if (cache_way_of(line) != CACHE_WAYS - 1) fail("open reader did not take the class's way");
      writes_before = count_memory_writes;
      issue(third, owned, OP_RS);
      wait_cycles(300);
      if (count_memory_writes != writes_before)
        fail("dirty snoop data with every allowed way pending went to memory");
      if (cache_way_of(owned) >= 0) fail("dirty snoop data took a pending way");
      ack_hold = 0;
      foreach (ack_queue[index]) ack_queue[index].due = cycle;
      drain(4000);
      if (count_memory_writes != writes_before)
        fail("dirty snoop data went to memory after the way was freed");
      expect_way("read with every allowed way pending", owned, top_way);
      if (cache_state_of(owned) != `DMSC_LINE_DIRTY)
        fail("dirty snoop data placed after the wait is not dirty");
      charge_check("reads with every allowed way pending", 0, -1);
      host_class[third] = 4'(third % CLASSES);
      single(other, owned, OP_ONCE);
      charge_check("read after the wait", other, 0);
      set_mask(other, '1);
    end

    // ONE ALLOWED WAY
    // Each miss replaces the last one in the same way.
    set_mask(0, CACHE_WAYS'(1) << (CACHE_WAYS - 1));
    for (int step = 0; step < 3; step++) begin
      line = fresh_line();
      single(0, line, OP_RS);
      expect_way("one-way read", line, mask_of(0));
      charge_check("one-way read", 0, -1);
    end

    // DISJOINT MASKS
    // A class that streams through its half of the set never evicts the other half.
    if (CLASSES > 1) begin
      set_mask(0, low_ways);
      set_mask(other, ~low_ways);
      kept_count = 0;
      for (int way = 0; way < CACHE_WAYS / 2; way++) begin
        kept[kept_count] = fresh_line();
        single(0, kept[kept_count], OP_RS);
        expect_way("low-half read", kept[kept_count], low_ways);
        charge_check("low-half read", 0, -1);
        kept_count++;
      end
      for (int step = 0; step < 2 * CACHE_WAYS; step++) begin
        line = fresh_line();
        single(other, line, OP_RS);
        expect_way("high-half read", line, ~low_ways);
        charge_check("high-half read", other, -1);
        single(other, line, OP_CE);
        host_state[other][line] = ST_I;
      end
      for (int index = 0; index < kept_count; index++)
        expect_way("low half after the stream", kept[index], low_ways);

      // A directory eviction's dirty data goes to a way of the evicting request's class.
      set_mask(other, '0);
      for (int way = 0; way < DIR_WAYS; way++) begin
        line = fresh_line();
        own_dirty(other, line);
      end
      charge_mark();
      line = fresh_line();
      single(0, line, OP_RS);
      charge_check("read that evicts a dirty owner's entry", 0, -1);
      dirty_low = 0;
      for (int index = 0; index < LINES / SET_GROUPS; index++) begin
        int way;
        way = cache_way_of(3 + SET_GROUPS * index);
        if (way >= 0 && cache_state_of(3 + SET_GROUPS * index) == `DMSC_LINE_DIRTY) begin
          if (low_ways[way]) dirty_low++;
          else
            fail($sformatf("line %0d went dirty into way %0d outside the evicting class's mask",
                           3 + SET_GROUPS * index, way));
        end
      end
      if (dirty_low != 1)
        fail($sformatf("%0d dirty lines in the evicting class's ways, expected the victim's",
                       dirty_low));
    end

    for (int class_index = 0; class_index < CLASSES; class_index++) set_mask(class_index, '1);
    for (int host = 0; host < HOSTS; host++) host_class[host] = 4'd0;
    $display("way partitioning: %0d classes, charged lines %0d %0d", CLASSES, charged_lines[0],
             charged_lines[other]);
  endtask

  // PROTOCOL ERRORS OF ONE CYCLE
  // With every tracker idle, a CompAck to tracker 0 from host 0, a snoop data beat to tracker
  // 1 from host 0 and, in the second half, a SnpResp to tracker 2 from host 1 arrive, the beat
  // some cycles ahead of the others so that its drop meets their checks in one of the runs.
  // Each message must be counted once, and some run must report them in one record.
  task automatic stray_messages();
    for (int messages = 2; messages <= 3; messages++) begin
      int largest;
      largest = 0;
      for (int lead = 0; lead < 4; lead++) begin
        longint due;
        drain(2000);
        wait_cycles(4);
        count_protocol_errors = 0;
        largest_protocol_report = 0;
        repeat (messages) expected_errors.push_back(4'd10);
        due = cycle + 2;
        dat_queue.push_back('{6'd0, 8'd1, 1'b0, `DMSC_DATI_KIND_SNOOP, 4'd0, '1, '0, due});
        ack_queue.push_back('{6'd0, 8'd0, 0, due + longint'(lead)});
        if (messages == 3) begin
          snprsp_queue.push_back('{6'(HOSTS - 1), 8'd2, 1'b0, 1'b0, due + longint'(lead)});
        end
        wait_cycles(lead + 12);
        if (count_protocol_errors != messages) begin
          fail($sformatf("%0d stray messages, beat %0d cycles ahead, counted as %0d protocol errors",
                         messages, lead, count_protocol_errors));
        end
        if (largest_protocol_report > largest) largest = largest_protocol_report;
        expected_errors.delete();
      end
      if (largest != messages) begin
        fail($sformatf("%0d stray messages never shared one protocol report (largest %0d)",
                       messages, largest));
      end
    end
    $display("stray messages: each counted, up to three in one protocol report");
  endtask

  // CASES
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) random_state = 32'(seed) ^ 32'h9e37_79b9;
    void'($value$plusargs("trace_line=%d", trace_line));
    for (int line = 0; line < LINES; line++) begin
      for (int word = 0; word < 16; word++)
      memory_data[line][word*32+:32] = 32'(line * 1000 + word);
      memory_poison[line] = 8'd0;
      model_data[line] = memory_data[line];
      model_poison[line] = 8'd0;
      lost_line[line] = 0;
      for (int host = 0; host < HOSTS; host++) begin
        host_state[host][line] = ST_I;
        busy[host][line] = 0;
        writeback_held[host][line] = 0;
        host_poison[host][line] = 8'd0;
      end
    end
    for (int host = 0; host < HOSTS; host++) next_rid[host] = 0;

    rst = 1'b1;
    wait_cycles(5);
    rst <= 1'b0;
    wait (init_done);
    wait_cycles(2);

`ifdef DMSC_DIRECTED_REMOVAL
    removal_after_eviction();
    removed_owner_read();
`else
    stray_messages();
    owner_to_reader();
    if (POINTERS < HOSTS) begin
      broadcast_victims();
      recorded_victims();
    end
    writeback_hit();
    way_partitioning();
    full_write_after_failure();
    overflow_prefetch();
    given_back_after_failure();
`endif
    wait_cycles(50);

    $display("requests %0d, reads checked %0d, snoops answered %0d (dirty %0d), replays %0d",
             count_requests, count_reads_checked, count_snoops, count_dirty_snoops, count_replays);
    if (count_snoop_events != count_snoops_sent) fail("snoop event count differs from snoops sent");
    if (count_back_invalidates != count_evict_snoops_sent)
      fail("back-invalidation count differs from eviction snoops sent");
    if (count_poison_events != count_poisoned_reads)
      fail($sformatf("%0d poisoned reads counted for %0d taken", count_poison_events,
                     count_poisoned_reads));
    if (errors == 0 && s_req_ready) begin
      $display("PASS slice directed");
      $finish;
    end else begin
      $display("FAIL slice directed: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
