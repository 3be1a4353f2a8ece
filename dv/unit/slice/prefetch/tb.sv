`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module tb;

  `include "slice_bench.svh"

  // verilator lint_off UNUSEDPARAM
  // verilator lint_off UNUSEDSIGNAL

  localparam [2:0] OP_PF = `DMSC_REQ_PREFETCH;
  localparam PREFETCH_TRACKERS = `DMSC_CFG_PREFETCH_TRACKERS;
  localparam REQUEST_TRACKERS = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;
  localparam PF_AGE = `DMSC_PF_AGE;
  localparam [1:0] LINE_CLEAN = `DMSC_LINE_CLEAN;
  localparam [1:0] LINE_DIRTY = `DMSC_LINE_DIRTY;
  localparam [1:0] LINE_PREFETCHED = `DMSC_LINE_PREFETCHED;
  localparam LINES_PER_SET = LINES / SET_GROUPS;

  req_msg_t req_queue[$];
  ack_msg_t ack_queue[$];
  snprsp_msg_t snprsp_queue[$];
  dat_msg_t dat_queue[$];
  snoop_msg_t snoop_inbox[HOSTS][$];
  mem_read_t mem_reads[$];
  mem_write_t mem_writes[$];

  // ARRAY VIEWS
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

  function automatic logic [CACHE_WAYS*CENTRY_W-1:0] tag_row_of(int line);
    int set;
    int row;
    set = set_of(la_of(line), CACHE_SETS);
    row = set >> BANK_W;
    case (set % TAG_BANKS)
      0: return dut.u_tag_pipe.u_arrays.g_bank[0].u_tag_ram.g_flop.memory[row];
      1: return dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_tag_ram.g_flop.memory[row];
      2: return dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_tag_ram.g_flop.memory[row];
      default:
      return dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_tag_ram.g_flop.memory[row];
    endcase
  endfunction

  function automatic logic [DIR_WAYS*DENTRY_W-1:0] dir_row_of(int line);
    int set;
    int row;
    set = set_of(la_of(line), DIR_SETS);
    row = set >> BANK_W;
    case (set % TAG_BANKS)
      0: return dut.u_tag_pipe.u_arrays.g_bank[0].u_dir_ram.g_flop.memory[row];
      1: return dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_dir_ram.g_flop.memory[row];
      2: return dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_dir_ram.g_flop.memory[row];
      default:
      return dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_dir_ram.g_flop.memory[row];
    endcase
  endfunction

  // Way and state of a cached line; the way is -1 when the line is not cached.
  function automatic int cache_lookup(int line, output logic [1:0] state);
    logic [41:0] la;
    logic [CACHE_WAYS*CENTRY_W-1:0] entries;
    la = la_of(line);
    entries = tag_row_of(line);
    state = `DMSC_LINE_INVALID;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      logic [CENTRY_W-1:0] entry;
      entry = entries[way*CENTRY_W+:CENTRY_W];
      if (entry[CTAG_W-1:0] == CTAG_W'(tag_of(la, CACHE_SETS)) && entry[CENTRY_W-5-:2] != 2'd0) begin
        state = entry[CENTRY_W-5-:2];
        return way;
      end
    end
    return -1;
  endfunction

  function automatic logic [1:0] cache_state_of(int line);
    logic [1:0] state;
    void'(cache_lookup(line, state));
    return state;
  endfunction

  function automatic void write_tag_row(int line, logic [CACHE_WAYS*CENTRY_W-1:0] entries);
    int set;
    int row;
    set = set_of(la_of(line), CACHE_SETS);
    row = set >> BANK_W;
    case (set % TAG_BANKS)
      0: dut.u_tag_pipe.u_arrays.g_bank[0].u_tag_ram.g_flop.memory[row] = entries;
      1: dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>1?1 : 0].u_tag_ram.g_flop.memory[row] = entries;
      2: dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>2?2 : 0].u_tag_ram.g_flop.memory[row] = entries;
      default:
      dut.u_tag_pipe.u_arrays.g_bank[TAG_BANKS>3?3 : 0].u_tag_ram.g_flop.memory[row] = entries;
    endcase
  endfunction

  // Flips one or two bits of the cache way that holds a line; returns 0 when it is not cached.
  function automatic bit flip_cache(int line, int first_bit, int second_bit);
    logic [1:0] state;
    logic [CACHE_WAYS*CENTRY_W-1:0] entries;
    int way;
    way = cache_lookup(line, state);
    if (way < 0) return 0;
    entries = tag_row_of(line);
    entries[way*CENTRY_W+first_bit]  = ~entries[way*CENTRY_W+first_bit];
    if (second_bit >= 0) entries[way*CENTRY_W+second_bit] = ~entries[way*CENTRY_W+second_bit];
    write_tag_row(line, entries);
    return 1;
  endfunction

  function automatic int prefetched_lines();
    int count;
    count = 0;
    for (int line = 0; line < LINES; line++) if (cache_state_of(line) == LINE_PREFETCHED) count++;
    return count;
  endfunction

  // Lines 0 to SET_GROUPS - 1 stand for the directory sets of the bench lines.
  typedef logic [DIR_WAYS*DENTRY_W-1:0] dir_rows_t[SET_GROUPS];
  function automatic dir_rows_t dir_rows();
    dir_rows_t rows;
    for (int group = 0; group < SET_GROUPS; group++) rows[group] = dir_row_of(group);
    return rows;
  endfunction

  // TEST KNOBS
  int fail_write_line = -1;  // memory writes of this line answer with an error
  int issue_permille = 0;  // chance per host and cycle of a new demand request
  int prefetch_percent = 0;  // chance per cycle of a random prefetch from the router
  int snoop_delay = 4;
  int ack_delay = 4;
  int ack_hold = 0;  // extra CompAck delay that keeps read trackers open
  int write_delay = 0;  // extra delay of granted WriteBack data
  int ready_percent = 100;
  bit allow_silent_drop = 1;
  int read_latency = -1;  // fixed memory read latency, or -1 for 4 to 33 cycles
  bit hold_all_reads = 0;  // memory returns no read data while set
  bit hold_prefetch_reads = 0;  // memory returns no data of a read flagged as a prefetch
  bit poison_prefetch_fills = 0;  // prefetch reads return every word poisoned, as after rresp
  int watch_host = -1;  // request whose acceptance and data cycles are recorded
  int watch_rid = -1;
  longint watch_accept = -1;
  longint watch_data = -1;
  int follow_host = -1;  // host of a ReadOnce issued follow_gap cycles after a prefetch is taken
  int follow_line;
  int follow_gap;
  longint follow_at = -1;

  logic [3:0] expected_errors[$];  // record types still to be reported
  int lost_prefetched = 0;  // PREFETCHED lines whose tag the bench made uncorrectable

  // STATISTICS
  int count_requests = 0;
  int count_demand_accepted = 0;
  int count_reads_checked = 0;
  int count_snoops = 0;
  int count_snoops_sent = 0;
  int count_messages = 0;  // responses and read data sent to hosts
  int count_writebacks = 0;
  int count_cancels = 0;
  int count_memory_writes = 0;
  int count_memory_reads = 0;
  int count_charged_lines = 0;
  int reads_of_line[LINES];
  int writes_in_flight[LINES];
  longint fill_cycle[LINES];  // last read data return of the line
  longint demand_done[LINES];  // last answer to a demand request of the line
  bit p0_offered[64];  // continuation or new request offered to P0, by cycle modulo 64
  int write_line_of_tag[256];
  bit read_is_prefetch[256];

  // PREFETCH ACCOUNTING
  int count_pf_offered = 0;
  int count_pf_router_drops = 0;
  int count_pf_accepted = 0;
  int count_pf_drop_slice = 0;
  int count_pf_drop_order = 0;
  int count_pf_drop_outcome = 0;
  int count_pf_filled = 0;
  int count_pf_useful = 0;
  int count_pf_unused = 0;
  int count_pf_reads = 0;
  int count_pf_poisoned_fills = 0;
  int count_pf_installs = 0;
  longint pf_accept_cycle = -1;
  longint pf_accept_recent[$];  // acceptance cycles of the last 8 prefetches
  int count_pf_quick_drops = 0;  // slice drops counted in the cycle after an acceptance
  int accepted_one_ago = 0;  // prefetches accepted up to the edges one and two cycles back
  int accepted_two_ago = 0;
  longint pf_drop_slice_cycle = -1;
  int pf_accepted_of_line[LINES];
  logic [15:0] pf_classes[LINES];  // classes of the line's prefetches since its last install
  logic [1:0] seen_state[LINES];

  typedef struct {
    int accepted;
    int drop_slice;
    int drop_order;
    int drop_outcome;
    int filled;
    int useful;
    int unused;
    int reads;
    int snoops;
    int messages;
    int memory_writes;
  } pf_counts_t;

  function automatic pf_counts_t pf_counts();
    pf_counts_t counts;
    counts.accepted = count_pf_accepted;
    counts.drop_slice = count_pf_drop_slice;
    counts.drop_order = count_pf_drop_order;
    counts.drop_outcome = count_pf_drop_outcome;
    counts.filled = count_pf_filled;
    counts.useful = count_pf_useful;
    counts.unused = count_pf_unused;
    counts.reads = count_pf_reads;
    counts.snoops = count_snoops_sent;
    counts.messages = count_messages;
    counts.memory_writes = count_memory_writes;
    return counts;
  endfunction

  function automatic int pf_ends();
    return count_pf_drop_slice + count_pf_drop_order + count_pf_drop_outcome + count_pf_filled;
  endfunction

  // Compares the prefetch events of a case with the expected counts; -1 leaves a count out.
  // A prefetch or a demand miss can evict a PREFETCHED line of an earlier case, so unused is
  // left out wherever a case allocates.
  function automatic void expect_events(string name, pf_counts_t start, int drop_slice,
                                        int drop_order, int drop_outcome, int filled, int useful,
                                        int unused, int reads);
    pf_counts_t now;
    int expected[7];
    int seen[7];
    bit wrong;
    now = pf_counts();
    expected = '{drop_slice, drop_order, drop_outcome, filled, useful, unused, reads};
    seen = '{
        now.drop_slice - start.drop_slice,
        now.drop_order - start.drop_order,
        now.drop_outcome - start.drop_outcome,
        now.filled - start.filled,
        now.useful - start.useful,
        now.unused - start.unused,
        now.reads - start.reads
    };
    wrong = 0;
    for (int index = 0; index < 7; index++) begin
      if (expected[index] >= 0 && expected[index] != seen[index]) wrong = 1;
    end
    if (wrong) begin
      fail($sformatf(
           "%s: drop slice/order/outcome, filled, useful, unused, prefetch reads expected %0d/%0d/%0d %0d %0d %0d %0d, seen %0d/%0d/%0d %0d %0d %0d %0d",
           name,
           drop_slice,
           drop_order,
           drop_outcome,
           filled,
           useful,
           unused,
           reads,
           seen[0],
           seen[1],
           seen[2],
           seen[3],
           seen[4],
           seen[5],
           seen[6]
           ));
    end else $display("%s: prefetch events as expected", name);
  endfunction

  // Hosts and directory untouched
  function automatic void expect_silent(string name, pf_counts_t start, dir_rows_t rows);
    pf_counts_t now;
    dir_rows_t rows_now;
    now = pf_counts();
    rows_now = dir_rows();
    if (now.snoops != start.snoops || now.messages != start.messages)
      fail($sformatf("%s: %0d snoops and %0d host messages sent for prefetches alone", name,
                     now.snoops - start.snoops, now.messages - start.messages));
    for (int group = 0; group < SET_GROUPS; group++) begin
      if (rows_now[group] !== rows[group])
        fail($sformatf("%s: directory set %0d changed under prefetches alone", name, group));
    end
  endfunction

  // TRACE OF ONE LINE
  int trace_line = -1;
  function automatic void trace(int line, string message);
    if (line == trace_line) $display("trace %0d line %0d: %s", cycle, line, message);
  endfunction

  // HOSTS
  // Writes carry no poison, so memory holds poison only where a case stores it. Demand never
  // uses rid 0, which every prefetch carries, so an answer to a prefetch is caught as an
  // answer with no request.
  function automatic int issue(int host, int line, logic [2:0] op);
    int rid;
    rid = next_rid[host];
    for (int tries = 0; tries < 256 && (rid == 0 || requests[host][rid].valid); tries++)
      rid = (rid + 1) % 256;
    if (rid == 0 || requests[host][rid].valid) return -1;
    next_rid[host] = (rid + 1) % 256;
    requests[host][rid] = '{1'b1, line, op, random_line(), {rnd(), rnd()}, 8'd0, cycle};
    if (op == OP_WNS) begin
      if (pick(4) == 0) requests[host][rid].mask = {64{1'b1}};
    end
    busy[host][line] = 1;
    trace(line, $sformatf(
          "host %0d issues op %0d rid %0d mask %h", host, op, rid, requests[host][rid].mask));
    outstanding++;
    count_requests++;
    req_queue.push_back('{6'(host), op, 8'(rid), la_of(line)});
    return rid;
  endfunction

  function automatic void host_step(int host);
    int line;
    int choice;
    line = pick(LINES);
    if (busy[host][line] || writeback_held[host][line]) return;
    choice = pick(100);
    case (host_state[host][line])
      ST_I: begin
        if (choice < 35) void'(issue(host, line, OP_RS));
        else if (choice < 65) void'(issue(host, line, OP_RO));
        else if (choice < 85) void'(issue(host, line, OP_ONCE));
        else void'(issue(host, line, OP_WNS));
      end
      ST_SC: begin
        if (choice < 30) void'(issue(host, line, OP_RO));
        else if (choice < 45) void'(issue(host, line, OP_WNS));
        else if (choice < 75) begin
          host_state[host][line] = ST_I;
          void'(issue(host, line, OP_CE));
        end else if (allow_silent_drop) host_state[host][line] = ST_I;
      end
      ST_UC: begin
        if (choice < 40) begin
          host_state[host][line] = ST_UD;
          host_data[host][line]  = random_line();
        end else if (choice < 60) begin
          host_state[host][line] = ST_I;
          void'(issue(host, line, OP_CE));
        end else if (choice < 70 && allow_silent_drop) host_state[host][line] = ST_I;
        else if (choice < 80) void'(issue(host, line, OP_WNS));
      end
      ST_UD: begin
        if (choice < 50) begin
          writeback_held[host][line] = 1;
          writeback_data[host][line] = host_data[host][line];
          writeback_poison[host][line] = host_poison[host][line];
          host_state[host][line] = ST_I;
          void'(issue(host, line, OP_WB));
        end else if (choice < 70) begin
          host_data[host][line][pick(16)*32+:32] = rnd();
        end else if (choice < 80) void'(issue(host, line, OP_WNS));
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
    if (writeback_held[host][line]) begin
      data = 1;
      writeback_held[host][line] = 0;
      model_data[line] = writeback_data[host][line];
      model_poison[line] = writeback_poison[host][line];
      send_line(host, snoop.tracker, `DMSC_DATI_KIND_SNOOP, writeback_data[host][line], {64{1'b1}},
                writeback_poison[host][line], 1 + pick(4));
    end else begin
      case (host_state[host][line])
        ST_I: ;
        ST_SC: begin
          if (snoop.op == `DMSC_SNP_DATA && pick(2) == 0) shared = 1;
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
          if (snoop.op == `DMSC_SNP_DATA && pick(2) == 0) begin
            shared = 1;
            host_state[host][line] = ST_SC;
          end else host_state[host][line] = ST_I;
          send_line(host, snoop.tracker, `DMSC_DATI_KIND_SNOOP, host_data[host][line], {64{1'b1}},
                    host_poison[host][line], 1 + pick(4));
        end
      endcase
    end
    trace(line, $sformatf("host %0d answers snoop %0d tracker %0d shared %0d data %0d", host,
                          snoop.op, snoop.tracker, shared, data));
    snprsp_queue.push_back('{6'(host), snoop.tracker, shared, data, cycle + longint'(pick(3))});
  endfunction

  // A snoop from a request tracker must belong to a demand request of its line. An overflow
  // probe's read is answered at once, so its snoops may leave after its data.
  function automatic bit demand_open(int line);
    if (demand_done[line] >= 0 && cycle - demand_done[line] < 200) return 1;
    for (int host = 0; host < HOSTS; host++) begin
      for (int rid = 1; rid < 256; rid++) begin
        if (requests[host][rid].valid && requests[host][rid].line == line) return 1;
      end
    end
    return 0;
  endfunction

  // RESPONSES FROM THE SLICE
  function automatic void take_data(int host, int rid, logic [7:0] tracker, logic [1:0] state,
                                    logic [7:0] poison, logic [511:0] data);
    int line;
    request_t request;
    request = requests[host][rid];
    if (rid == 0) begin
      fail($sformatf("read data to host %0d rid 0, which only a prefetch carries", host));
      return;
    end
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
    if (data !== model_data[line] || poison !== model_poison[line]) begin
      fail($sformatf(
           "host %0d line %0d op %0d read %h/%h expected %h/%h",
           host,
           line,
           request.op,
           data[63:0],
           poison,
           model_data[line][63:0],
           model_poison[line]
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
      end
      default: begin
        if (state != `DMSC_GRANT_I) fail($sformatf("ReadOnce granted %0d", state));
      end
    endcase
    host_data[host][line]   = data;
    host_poison[host][line] = poison;
    demand_done[line] = cycle;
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
    if (rid == 0) begin
      fail($sformatf("response %0d to host %0d rid 0, which only a prefetch carries", op, host));
      return;
    end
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
          send_line(host, tracker, `DMSC_DATI_KIND_WRITE, writeback_data[host][line], {64{1'b1}},
                    writeback_poison[host][line], write_delay + pick(4));
          writeback_held[host][line] = 0;
          count_writebacks++;
        end else if (request.op == OP_WNS) begin
          merge(model_data[line], model_poison[line], request.data, request.mask, request.poison,
                merged_data, merged_poison);
          model_data[line]   = merged_data;
          model_poison[line] = merged_poison;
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
    demand_done[line] = cycle;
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

  // A line that turns PREFETCHED was installed by a prefetch, so its way must lie in the mask
  // of the class of one of the line's prefetches.
  function automatic void check_installs();
    for (int line = 0; line < LINES; line++) begin
      logic [1:0] state;
      int way;
      way = cache_lookup(line, state);
      if (state == LINE_PREFETCHED && seen_state[line] != LINE_PREFETCHED) begin
        logic [CACHE_WAYS-1:0] allowed;
        allowed = '0;
        for (int class_index = 0; class_index < CLASSES; class_index++) begin
          if (pf_classes[line][class_index])
            allowed |= class_way_mask[class_index*CACHE_WAYS+:CACHE_WAYS];
        end
        count_pf_installs++;
        if (pf_classes[line] == '0)
          fail($sformatf("line %0d turned PREFETCHED with no prefetch of it accepted", line));
        else if (!allowed[way])
          fail($sformatf("prefetch of line %0d installed in way %0d outside its mask %b", line,
                         way, allowed));
        pf_classes[line] = '0;
      end
      seen_state[line] = state;
    end
  endfunction

  // ROUTER PREFETCH REGISTER
  // The slice input takes demand whenever there is any and the prefetch register otherwise.
  // The register is loaded when it is empty and drops an entry after PF_AGE cycles.
  typedef struct {
    logic [5:0] host;
    logic [3:0] class_index;
    int line;
  } pf_msg_t;
  pf_msg_t pf_pending[$];
  pf_msg_t pf_reg;
  bit pf_reg_valid = 0;
  int pf_reg_age = 0;

  function automatic void prefetch(int host, int line, int class_index);
    pf_pending.push_back('{6'(host), 4'(class_index), line});
  endfunction

  // CYCLE PROCESS
  // Handshakes are taken from the values seen before the edge, and every input the slice
  // sees is driven with a nonblocking assignment.
  mem_read_t read_out;
  mem_write_t write_out;
  bit read_out_valid = 0;
  bit write_out_valid = 0;

  function automatic bit read_held(logic [7:0] tag);
    return hold_all_reads || (hold_prefetch_reads && read_is_prefetch[tag]);
  endfunction

  task automatic cycle_step();
    logic [HOSTS-1:0] snoop_ready;
    if (!rst) begin
      // REQUEST ACCEPTED
      if (s_req_valid && s_req_ready) begin
        if (s_req_op == OP_PF) begin
          int line;
          line = line_of(s_req_la);
          count_pf_accepted++;
          pf_accept_cycle = cycle;
          pf_accept_recent.push_back(cycle);
          if (pf_accept_recent.size() > 8) void'(pf_accept_recent.pop_front());
          pf_accepted_of_line[line]++;
          pf_classes[line][s_req_class] = 1'b1;
          pf_reg_valid = 0;
          if (follow_host >= 0 && follow_at < 0) follow_at = cycle + longint'(follow_gap) - 1;
        end else begin
          if (int'(s_req_host) == watch_host && int'(s_req_rid) == watch_rid) watch_accept = cycle;
          count_demand_accepted++;
          void'(req_queue.pop_front());
        end
      end
      if (pf_reg_valid) begin
        pf_reg_age++;
        if (pf_reg_age >= PF_AGE) begin
          pf_reg_valid = 0;
          count_pf_router_drops++;
        end
      end
      if (!pf_reg_valid && pf_pending.size() > 0) begin
        pf_reg = pf_pending.pop_front();
        pf_reg_valid = 1;
        pf_reg_age = 0;
        count_pf_offered++;
      end
      if (s_ack_valid) begin
        busy[int'(ack_queue[0].host)][ack_queue[0].line] = 0;
        void'(ack_queue.pop_front());
      end
      if (s_snprsp_valid) void'(snprsp_queue.pop_front());
      if (s_dat_valid && s_dat_ready) void'(dat_queue.pop_front());

      // SNOOPS
      for (int host = 0; host < HOSTS; host++) begin
        if (m_snp_valid[host] && m_snp_ready[host]) begin
          count_snoops_sent++;
          if (int'(m_snp_tracker) < REQUEST_TRACKERS && !demand_open(line_of(m_snp_la)))
            fail($sformatf("snoop to host %0d of line %0d from tracker %0d with no demand request",
                           host, line_of(m_snp_la), m_snp_tracker));
          snoop_inbox[host].push_back('{m_snp_op, m_snp_tracker, m_snp_la,
                                      cycle + 1 + longint'(pick(snoop_delay + 1))});
        end
      end

      // RESPONSES AND DATA
      if (m_rsp_valid && m_rsp_ready) begin
        count_messages++;
        take_response(int'(m_rsp_host), int'(m_rsp_rid), m_rsp_tracker, m_rsp_op);
      end
      if (m_dat_valid && m_dat_ready) begin
        count_messages++;
        if (int'(m_dat_host) == watch_host && int'(m_dat_rid) == watch_rid) watch_data = cycle;
        take_data(int'(m_dat_host), int'(m_dat_rid), m_dat_tracker, m_dat_state, m_dat_poison,
                  m_dat_data);
      end

      // MEMORY
      if (m_mrd_valid && m_mrd_ready) begin
        int line;
        line = line_of(m_mrd_la);
        mem_reads.push_back('{m_mrd_tag, m_mrd_la,
                              cycle + ((read_latency >= 0) ? longint'(read_latency) :
                                                             4 + longint'(pick(30)))});
        read_is_prefetch[m_mrd_tag] = m_mrd_prefetch;
        count_memory_reads++;
        reads_of_line[line]++;
        if (writes_in_flight[line] > 0)
          fail($sformatf("memory read of line %0d while its write is in flight", line));
        if (m_mrd_prefetch) begin
          count_pf_reads++;
          if (pf_accepted_of_line[line] == 0)
            fail($sformatf("prefetch read of line %0d, which no prefetch asked for", line));
        end
        trace(line, $sformatf("memory read tag %0d prefetch %0d", m_mrd_tag, m_mrd_prefetch));
      end
      if (s_mrd_valid && s_mrd_ready) begin
        fill_cycle[line_of(read_out.la)] = cycle;
        if (read_is_prefetch[s_mrd_tag] && s_mrd_poison != '0) count_pf_poisoned_fills++;
        read_out_valid = 0;
      end
      if (m_mwr_valid && m_mwr_ready) begin
        int line;
        logic [511:0] merged_data;
        logic [7:0] merged_poison;
        line = line_of(m_mwr_la);
        merge(memory_data[line], memory_poison[line], m_mwr_data, m_mwr_strb, m_mwr_poison,
              merged_data, merged_poison);
        memory_data[line]   = merged_data;
        memory_poison[line] = merged_poison;
        writes_in_flight[line]++;
        write_line_of_tag[m_mwr_tag] = line;
        trace(line, $sformatf("memory write strobes %h", m_mwr_strb));
        count_memory_writes++;
        mem_writes.push_back('{m_mwr_tag, cycle + 4 + longint'(pick(30)), line == fail_write_line});
      end
      if (s_mwr_valid) begin
        writes_in_flight[write_line_of_tag[s_mwr_tag]]--;
        write_out_valid = 0;
      end

      p0_offered[int'(cycle % 64)] = dut.u_tracker.m_new_valid || dut.u_tracker.m_cont_valid;

      // CHARGES AND EVENTS
      if (charge_valid) count_charged_lines += int'(charge_lines);
      count_pf_drop_slice += int'(pf_drop_slice);
      count_pf_drop_order += int'(pf_drop_order);
      count_pf_filled += int'(pf_filled);
      if (pf_drop_outcome) count_pf_drop_outcome++;
      if (pf_useful) count_pf_useful++;
      if (pf_unused) count_pf_unused++;
      if (pf_drop_slice != 2'd0) pf_drop_slice_cycle = cycle;
      if (pf_drop_slice != 2'd0 && accepted_one_ago != accepted_two_ago) count_pf_quick_drops++;
      if ($isunknown(
              {pf_drop_slice, pf_drop_order, pf_filled, pf_drop_outcome, pf_useful, pf_unused}
          ))
        fail("prefetch event unknown");
      if (pf_ends() > count_pf_accepted)
        fail($sformatf("%0d prefetch outcomes for %0d prefetches accepted", pf_ends(),
                       count_pf_accepted));

      // An outcome is counted in the cycle after its tracker is freed. The check allows one
      // cycle more, so it fails only when a prefetch holds a tracker over the budget.
      if (accepted_two_ago - pf_ends() > PREFETCH_TRACKERS)
        fail($sformatf("%0d prefetches hold trackers, over the budget of %0d",
                       accepted_two_ago - pf_ends(), PREFETCH_TRACKERS));
      accepted_two_ago = accepted_one_ago;
      accepted_one_ago = count_pf_accepted;

      // Injected tag errors only
      for (int channel = 0; channel < ERROR_CHANNELS; channel++) begin
        if (error_valid[channel]) begin
          int index[$];
          index = expected_errors.find_first_index(item) with (item == error_type[channel*4+:4]);
          if (index.size() > 0) expected_errors.delete(index[0]);
          else
            fail($sformatf("error report channel %0d type %0d la %h", channel,
                           error_type[channel*4+:4], error_la[channel*42+:42]));
        end
      end

      // HOST ACTIVITY
      for (int host = 0; host < HOSTS; host++) begin
        if (snoop_inbox[host].size() > 0 && snoop_inbox[host][0].due <= cycle) begin
          answer_snoop(host, snoop_inbox[host].pop_front());
        end
        if (int'(pick(1000)) < issue_permille && req_queue.size() < 8) host_step(host);
      end
      if (int'(pick(100)) < prefetch_percent && pf_pending.size() < 2) begin
        int host;
        host = pick(HOSTS);
        prefetch(host, pick(LINES), int'(host_class[host]));
      end
      check_invariants();
      check_installs();

      // WATCHDOG
      for (int host = 0; host < HOSTS; host++) begin
        for (int rid = 1; rid < 256; rid++) begin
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
          end
        end
      end

      // MEMORY RETURNS
      if (!read_out_valid && mem_reads.size() > 0) begin
        for (int index = 0; index < mem_reads.size(); index++) begin
          if (mem_reads[index].due <= cycle && !read_held(mem_reads[index].tag)) begin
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

    // A read that follows a prefetch enters the queue in this step, so a gap of one cycle
    // offers it in the cycle after the prefetch was taken.
    if (!rst && follow_at >= 0 && cycle >= follow_at) begin
      watch_accept = -1;
      watch_data = -1;
      watch_host = follow_host;
      watch_rid = issue(follow_host, follow_line, OP_ONCE);
      follow_host = -1;
      follow_at = -1;
    end

    // DRIVE INPUTS
    s_req_valid <= !rst && init_done && (req_queue.size() > 0 || pf_reg_valid);
    if (req_queue.size() > 0) begin
      s_req_host <= req_queue[0].host;
      s_req_op   <= req_queue[0].op;
      s_req_rid  <= req_queue[0].rid;
      s_req_la   <= req_queue[0].la;
      s_req_class <= host_class[req_queue[0].host];
    end else if (pf_reg_valid) begin
      s_req_host <= pf_reg.host;
      s_req_op <= OP_PF;
      s_req_rid <= 8'd0;
      s_req_la <= la_of(pf_reg.line);
      s_req_class <= pf_reg.class_index;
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
      s_mrd_tag  <= read_out.tag;
      s_mrd_data <= memory_data[line];
      s_mrd_poison <= (poison_prefetch_fills && read_is_prefetch[read_out.tag]) ? 8'hFF :
          memory_poison[line];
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
    while ((outstanding > 0 || req_queue.size() > 0 || ack_queue.size() > 0 ||
            dat_queue.size() > 0 || snprsp_queue.size() > 0 || snoops_at_hosts() > 0 ||
            pf_pending.size() > 0 || pf_reg_valid || pf_ends() != count_pf_accepted ||
            dut.u_tracker.valid != '0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf("drain did not finish, %0d requests outstanding, %0d of %0d prefetches ended",
                     outstanding, pf_ends(), count_pf_accepted));
    wait_cycles(2);
  endtask

  task automatic single(int host, int line, logic [2:0] op);
    void'(issue(host, line, op));
    drain(2000);
  endtask

  // Counts that a case can wait for
  localparam COUNT_LINE_READS = 0;  // memory reads of one line
  localparam COUNT_PF_ACCEPTED = 1;
  localparam COUNT_PF_READS = 2;
  localparam COUNT_DEMAND_ACCEPTED = 3;

  function automatic int count_of(int which, int line);
    case (which)
      COUNT_LINE_READS: return reads_of_line[line];
      COUNT_PF_ACCEPTED: return count_pf_accepted;
      COUNT_PF_READS: return count_pf_reads;
      default: return count_demand_accepted;
    endcase
  endfunction

  task automatic wait_for(string what, int which, int line, int target, int limit);
    int waited;
    waited = 0;
    while (count_of(which, line) < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (count_of(which, line) < target)
      fail($sformatf("%s did not happen within %0d cycles", what, limit));
  endtask

  // Lines picked for a case, kept from later picks until the case releases them
  bit reserved[LINES];
  int cold_cursor[SET_GROUPS];

  // A line of the given set offset that is not cached, held, reserved or poisoned in memory.
  function automatic int cold_line(int offset);
    for (int index = 0; index < LINES_PER_SET; index++) begin
      int line;
      bit held;
      line = ((cold_cursor[offset] + index) % LINES_PER_SET) * SET_GROUPS + offset;
      held = reserved[line] || memory_poison[line] != '0 || cache_state_of(line) != 2'd0;
      for (int host = 0; host < HOSTS; host++) begin
        if (busy[host][line] || writeback_held[host][line] || host_state[host][line] != ST_I)
          held = 1;
      end
      if (!held) begin
        cold_cursor[offset] = (cold_cursor[offset] + index + 1) % LINES_PER_SET;
        reserved[line] = 1;
        return line;
      end
    end
    fail($sformatf("no cold line at set offset %0d", offset));
    return offset;
  endfunction

  function automatic void release_lines();
    for (int line = 0; line < LINES; line++) reserved[line] = 0;
  endfunction

  // A host that neither holds nor waits for the line, or -1.
  function automatic int free_host(int line, int first);
    for (int index = 0; index < HOSTS; index++) begin
      int host;
      host = (first + index) % HOSTS;
      if (!busy[host][line] && !writeback_held[host][line] && host_state[host][line] == ST_I)
        return host;
    end
    return -1;
  endfunction

  // An uncached, unreserved line of the set offset that no host owns, for a demand miss.
  function automatic int miss_line(int offset);
    for (int index = 0; index < LINES_PER_SET; index++) begin
      int line;
      bit owned;
      line = ((cold_cursor[offset] + index) % LINES_PER_SET) * SET_GROUPS + offset;
      owned = 0;
      for (int host = 0; host < HOSTS; host++) begin
        if (busy[host][line] || writeback_held[host][line] || host_state[host][line] == ST_UC ||
            host_state[host][line] == ST_UD)
          owned = 1;
      end
      if (!reserved[line] && !owned && cache_state_of(line) == 2'd0 && free_host(line, 0) >= 0)
      begin
        cold_cursor[offset] = (cold_cursor[offset] + index + 1) % LINES_PER_SET;
        reserved[line] = 1;
        return line;
      end
    end
    fail($sformatf("no line to miss at set offset %0d", offset));
    return offset;
  endfunction

  // Issues a request and records its acceptance and data cycles.
  task automatic watched(int host, int line, logic [2:0] op);
    watch_accept = -1;
    watch_data = -1;
    watch_host = host;
    watch_rid = issue(host, line, op);
  endtask

  task automatic wait_watched(int limit);
    int waited;
    waited = 0;
    while (watch_data < 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (watch_data < 0) fail($sformatf("watched request of host %0d got no data", watch_host));
  endtask

  // Demand read hit latency from acceptance to m_dat_valid; -1 when the read missed.
  task automatic timed_hit(int host, int line, output int latency);
    int reads_before;
    reads_before = reads_of_line[line];
    watched(host, line, OP_ONCE);
    wait_watched(500);
    latency = (reads_of_line[line] == reads_before) ? int'(watch_data - watch_accept) : -1;
    watch_host = -1;
  endtask

  // DIRECTED CASES
  task automatic prefetch_fill();
    pf_counts_t start;
    dir_rows_t rows;
    int line;
    line = cold_line(0);
    start = pf_counts();
    rows = dir_rows();
    prefetch(0, line, 0);
    drain(2000);
    expect_events("fill", start, 0, 0, 0, 1, 0, -1, 1);
    expect_silent("fill", start, rows);
    if (cache_state_of(line) != LINE_PREFETCHED) fail("filled prefetch left no PREFETCHED line");
    if (reads_of_line[line] != 1)
      fail($sformatf("fill: %0d memory reads of the line", reads_of_line[line]));
    release_lines();
  endtask

  // PREFETCHED line hit by each request kind
  task automatic useful_by_kind();
    logic [2:0] kinds[6];
    kinds = '{OP_RS, OP_RO, OP_ONCE, OP_WNS, OP_WB, OP_CE};
    foreach (kinds[index]) begin
      pf_counts_t start;
      logic [1:0] state;
      int line;
      int reads_before;
      int cancels_before;
      string name;
      name = $sformatf("useful, op %0d", kinds[index]);
      line = cold_line(index % SET_GROUPS);
      prefetch(0, line, 0);
      drain(2000);
      if (cache_state_of(line) != LINE_PREFETCHED) fail($sformatf("%s: no PREFETCHED line", name));
      start = pf_counts();
      reads_before = reads_of_line[line];
      cancels_before = count_cancels;
      single(1 % HOSTS, line, kinds[index]);
      state = cache_state_of(line);
      if (kinds[index] == OP_CE) begin
        expect_events(name, start, 0, 0, 0, 0, 0, 0, 0);
        if (state != LINE_PREFETCHED) fail($sformatf("%s: CleanEvict changed the state", name));
      end else begin
        expect_events(name, start, 0, 0, 0, 0, 1, 0, 0);
        if (state != LINE_CLEAN && state != LINE_DIRTY)
          fail($sformatf("%s: line state %0d after the hit", name, state));
      end
      if (kinds[index] == OP_WB && count_cancels != cancels_before + 1)
        fail($sformatf("%s: no WbCancel", name));
      start = pf_counts();
      single(2 % HOSTS, line, OP_ONCE);
      expect_events({name, ", second read"}, start, 0, 0, 0, 0, (kinds[index] == OP_CE) ? 1 : 0,
                    0, 0);
      if (reads_of_line[line] != reads_before)
        fail($sformatf("%s: hits on the prefetched line read memory", name));
      release_lines();
    end
  endtask

  // Useful once across an ECC replay
  // A corrected tag in another way of the set makes the read's first pass replay, and only
  // the pass that writes the state may count the line.
  task automatic useful_after_replay();
    pf_counts_t start;
    int line;
    int other;
    line = cold_line(2);
    prefetch(0, line, 0);
    drain(2000);
    if (cache_state_of(line) != LINE_PREFETCHED) fail("replay: no PREFETCHED line");
    other = -1;
    for (int candidate = 2; candidate < LINES; candidate += SET_GROUPS) begin
      if (candidate != line && cache_state_of(candidate) != 2'd0) other = candidate;
    end
    if (other < 0) begin
      other = cold_line(2);
      single(1 % HOSTS, other, OP_ONCE);
    end
    if (!flip_cache(other, 3, -1)) fail("replay: second line not cached");
    expected_errors.push_back(4'd1);
    start = pf_counts();
    single(1 % HOSTS, line, OP_ONCE);
    expect_events("useful across a replay", start, 0, 0, 0, 0, 1, 0, 0);
    if (expected_errors.size() != 0) begin
      fail("replay: the corrected tag was not logged");
      expected_errors.delete();
    end
    release_lines();
  endtask

  // Drops at P3
  task automatic outcome_drops();
    pf_counts_t start;
    dir_rows_t rows;
    int line;
    int other;
    int empty_class;
    int one_class;
    logic [CACHE_WAYS-1:0] saved_mask[CLASSES];
    for (int class_index = 0; class_index < CLASSES; class_index++)
      saved_mask[class_index] = class_way_mask[class_index*CACHE_WAYS+:CACHE_WAYS];
    empty_class = CLASSES - 1;
    one_class = (CLASSES > 2) ? CLASSES - 2 : 0;

    // CLEAN HIT
    line = cold_line(1);
    single(0, line, OP_ONCE);
    start = pf_counts();
    rows = dir_rows();
    prefetch(1 % HOSTS, line, 0);
    drain(2000);
    expect_events("clean hit", start, 0, 0, 1, 0, 0, 0, 0);
    expect_silent("clean hit", start, rows);
    if (cache_state_of(line) != LINE_CLEAN) fail("clean hit: state changed");

    // DIRTY HIT
    line = cold_line(2);
    single(0, line, OP_RO);
    host_state[0][line] = ST_I;
    writeback_held[0][line] = 1;
    writeback_data[0][line] = random_line();
    writeback_poison[0][line] = 8'd0;
    single(0, line, OP_WB);
    if (cache_state_of(line) != LINE_DIRTY) fail("dirty hit: line not dirty in the cache");
    start = pf_counts();
    rows = dir_rows();
    prefetch(2 % HOSTS, line, 0);
    drain(2000);
    expect_events("dirty hit", start, 0, 0, 1, 0, 0, 0, 0);
    expect_silent("dirty hit", start, rows);
    if (start.memory_writes != count_memory_writes) fail("dirty hit: memory written");
    if (cache_state_of(line) != LINE_DIRTY) fail("dirty hit: state changed");

    // EXCLUSIVE ENTRY
    // Host 0 owns the line under a class with an empty mask, so the cache does not hold it.
    if (CLASSES > 1) begin
      line = cold_line(3);
      class_way_mask[empty_class*CACHE_WAYS+:CACHE_WAYS] <= '0;
      host_class[0] = 4'(empty_class);
      wait_cycles(2);
      single(0, line, OP_RO);
      host_class[0] = 4'd0;
      if (cache_state_of(line) != 2'd0) fail("exclusive entry: line cached under an empty mask");
      host_state[0][line] = ST_UD;
      host_data[0][line]  = random_line();
      start = pf_counts();
      rows = dir_rows();
      prefetch(1 % HOSTS, line, 0);
      drain(2000);
      expect_events("exclusive entry", start, 0, 0, 1, 0, 0, 0, 0);
      expect_silent("exclusive entry", start, rows);
      if (host_state[0][line] != ST_UD) fail("exclusive entry: owner lost the line");
      single(1 % HOSTS, line, OP_ONCE);

      // EMPTY MASK
      line = cold_line(0);
      start = pf_counts();
      rows = dir_rows();
      prefetch(0, line, empty_class);
      drain(2000);
      expect_events("empty mask", start, 0, 0, 1, 0, 0, 0, 0);
      expect_silent("empty mask", start, rows);
      if (cache_state_of(line) != 2'd0) fail("empty mask: line cached");

      // EVERY ALLOWED WAY PENDING
      // The class's one way is pending under a first prefetch whose read is held.
      class_way_mask[one_class*CACHE_WAYS+:CACHE_WAYS] <= CACHE_WAYS'(1);
      wait_cycles(2);
      line  = cold_line(1);
      other = cold_line(1);
      start = pf_counts();
      hold_prefetch_reads = 1;
      prefetch(0, line, one_class);
      wait_for("prefetch read of the pending way", COUNT_LINE_READS, line, 1, 200);
      prefetch(1 % HOSTS, other, one_class);
      wait_cycles(40);
      expect_events("way pending", start, 0, 0, 1, 0, 0, -1, 1);
      hold_prefetch_reads = 0;
      drain(2000);
      expect_events("way pending, after the fill", start, 0, 0, 1, 1, 0, -1, 1);
      if (cache_state_of(other) != 2'd0) fail("way pending: second line cached");
      class_way_mask[empty_class*CACHE_WAYS+:CACHE_WAYS] <= saved_mask[empty_class];
      class_way_mask[one_class*CACHE_WAYS+:CACHE_WAYS] <= saved_mask[one_class];
      wait_cycles(2);
    end

    // FAILED WRITE
    line = cold_line(2);
    fail_write_line = line;
    single(0, line, OP_WNS);
    wait_cycles(60);
    fail_write_line = -1;
    start = pf_counts();
    rows = dir_rows();
    prefetch(1 % HOSTS, line, 0);
    drain(2000);
    expect_events("failed write", start, 0, 0, 1, 0, 0, 0, 0);
    expect_silent("failed write", start, rows);
    release_failed <= 1'b1;
    wait_cycles(1);
    release_failed <= 1'b0;
    single(1 % HOSTS, line, OP_ONCE);
    release_lines();
  endtask

  // Poisoned fills
  task automatic poisoned_fills();
    pf_counts_t start;
    dir_rows_t rows;
    int line;
    int reads_before;

    // STORED POISON
    line = cold_line(3);
    memory_poison[line] = 8'h21;
    model_poison[line] = 8'h21;
    start = pf_counts();
    rows = dir_rows();
    prefetch(0, line, 0);
    drain(2000);
    expect_events("stored poison", start, 0, 0, 1, 0, 0, -1, 1);
    expect_silent("stored poison", start, rows);
    if (cache_state_of(line) != 2'd0) fail("stored poison: line cached");
    reads_before = reads_of_line[line];
    single(1 % HOSTS, line, OP_ONCE);
    if (reads_of_line[line] != reads_before + 1) fail("stored poison: read not served by memory");

    // A full-line write clears the poison, so no later prefetch of the line meets it.
    begin
      int rid;
      rid = issue(2 % HOSTS, line, OP_WNS);
      requests[2%HOSTS][rid].mask = {64{1'b1}};
      requests[2%HOSTS][rid].poison = 8'd0;
      drain(2000);
    end
    if (model_poison[line] != 8'd0) fail("stored poison: full write left poison");

    // READ ERROR
    line = cold_line(0);
    start = pf_counts();
    poison_prefetch_fills = 1;
    prefetch(0, line, 0);
    drain(2000);
    poison_prefetch_fills = 0;
    expect_events("read error", start, 0, 0, 1, 0, 0, -1, 1);
    if (cache_state_of(line) != 2'd0) fail("read error: line cached");
    reads_before = reads_of_line[line];
    single(1 % HOSTS, line, OP_RS);
    if (reads_of_line[line] != reads_before + 1) fail("read error: read not served by memory");
    release_lines();
  endtask

  // Drops at P2
  task automatic order_drops();
    pf_counts_t start;
    int line;
    line = cold_line(1);
    ack_hold = 300;
    void'(issue(0, line, OP_RS));
    while (outstanding > 0) wait_cycles(1);
    start = pf_counts();
    prefetch(1 % HOSTS, line, 0);
    wait_cycles(60);
    expect_events("request ordered first", start, 0, 1, 0, 0, 0, 0, 0);
    ack_hold = 0;
    drain(2000);

    // GRANTED WRITEBACK
    // The WriteBack's data is held back, so its tracker stays ordered on the line.
    line = cold_line(3);
    single(0, line, OP_RO);
    host_state[0][line] = ST_I;
    writeback_held[0][line] = 1;
    writeback_data[0][line] = random_line();
    writeback_poison[0][line] = 8'd0;
    write_delay = 200;
    begin
      int writebacks_before;
      writebacks_before = count_writebacks;
      void'(issue(0, line, OP_WB));
      while (count_writebacks == writebacks_before) wait_cycles(1);
    end
    start = pf_counts();
    prefetch(1 % HOSTS, line, 0);
    wait_cycles(60);
    expect_events("granted WriteBack", start, 0, 1, 0, 0, 0, 0, 0);
    write_delay = 0;
    drain(2000);
    start = pf_counts();
    prefetch(1 % HOSTS, line, 0);
    drain(2000);
    expect_events("after the WriteBack", start, 0, 0, 1, 0, 0, 0, 0);
    single(2 % HOSTS, line, OP_ONCE);

    // TWO PREFETCHES OF ONE LINE
    line = cold_line(2);
    start = pf_counts();
    prefetch(0, line, 0);
    prefetch(1 % HOSTS, line, 0);
    drain(2000);
    expect_events("two prefetches", start, 0, -1, -1, 1, 0, -1, 1);
    if (count_pf_drop_order + count_pf_drop_outcome != start.drop_order + start.drop_outcome + 1)
      fail("two prefetches: the second was not dropped once at P2 or P3");
    release_lines();
  endtask

  // Takeover of an outstanding prefetch
  // The read's data must leave no later after the fill than that of a miss whose read was
  // held as long, because the takeover gives it the prefetch's fill through the bypass.
  int miss_fill_to_data;

  task automatic miss_baseline();
    int line;
    line = cold_line(3);
    hold_all_reads = 1;
    watched(1 % HOSTS, line, OP_RS);
    wait_for("baseline miss read", COUNT_LINE_READS, line, 1, 200);
    wait_cycles(30);
    hold_all_reads = 0;
    wait_watched(500);
    miss_fill_to_data = int'(watch_data - fill_cycle[line]);
    watch_host = -1;
    drain(2000);
    $display("read miss: fill to data %0d cycles", miss_fill_to_data);
    release_lines();
  endtask

  task automatic takeover();
    logic [2:0] kinds[3];
    kinds = '{OP_RS, OP_RO, OP_ONCE};
    foreach (kinds[index]) begin
      pf_counts_t start;
      int line;
      int fill_to_data;
      string name;
      logic [1:0] state;
      name = $sformatf("takeover, op %0d", kinds[index]);
      line = cold_line(index % SET_GROUPS);
      start = pf_counts();
      hold_prefetch_reads = 1;
      prefetch(0, line, 0);
      wait_for("prefetch read", COUNT_LINE_READS, line, 1, 200);
      wait_cycles(4);
      watched(1 % HOSTS, line, kinds[index]);
      wait_cycles(30);
      if (reads_of_line[line] != 1) fail($sformatf("%s: read sent a memory read", name));
      hold_prefetch_reads = 0;
      wait_watched(500);
      fill_to_data = int'(watch_data - fill_cycle[line]);
      $display("%s: acceptance to data %0d cycles, fill to data %0d (miss %0d)", name,
               watch_data - watch_accept, fill_to_data, miss_fill_to_data);
      watch_host = -1;
      drain(2000);
      expect_events(name, start, 0, 0, 0, 1, 1, -1, 1);
      if (reads_of_line[line] != 1)
        fail($sformatf("%s: %0d memory reads of the line", name, reads_of_line[line]));
      if (fill_to_data > miss_fill_to_data)
        fail($sformatf("%s: fill to data %0d cycles, over the miss's %0d", name, fill_to_data,
                       miss_fill_to_data));
      state = cache_state_of(line);
      if (state != LINE_CLEAN && state != LINE_DIRTY)
        fail($sformatf("%s: line state %0d after the takeover", name, state));
    end

    // A write chains behind the outstanding prefetch and hits the filled line when it wakes.
    begin
      pf_counts_t start;
      int line;
      line = cold_line(0);
      start = pf_counts();
      hold_prefetch_reads = 1;
      prefetch(0, line, 0);
      wait_for("prefetch read", COUNT_LINE_READS, line, 1, 200);
      void'(issue(2 % HOSTS, line, OP_WNS));
      wait_cycles(30);
      hold_prefetch_reads = 0;
      drain(2000);
      expect_events("write behind a prefetch", start, 0, 0, 0, 1, 1, -1, 1);
      if (reads_of_line[line] != 1) fail("write behind a prefetch: line read twice");
      single(3 % HOSTS, line, OP_ONCE);
    end
    release_lines();
  endtask

  // Hits behind a prefetch of their set
  // A hit is never held by a prefetch pass, so every gap takes HIT_BUDGET cycles, and some
  // gap must meet the pass in P1 to P3 and kill it.
  task automatic kill_sweep();
    int kills;
    int hit_line;
    kills = 0;
    hit_line = cold_line(1);
    for (int gap = 1; gap <= 8; gap++) begin
      pf_counts_t start;
      int pf_line;
      int latency;
      int accepted;
      int reads_before;
      longint accept_cycle;
      if (cache_state_of(hit_line) == 2'd0) single(3 % HOSTS, hit_line, OP_ONCE);
      pf_line = cold_line(1);
      start = pf_counts();
      reads_before = reads_of_line[hit_line];
      watch_data = -1;
      follow_line = hit_line;
      follow_gap = gap;
      follow_host = 3 % HOSTS;
      prefetch(0, pf_line, 0);
      wait_for("prefetch acceptance", COUNT_PF_ACCEPTED, 0, start.accepted + 1, 100);
      accept_cycle = pf_accept_cycle;
      wait_watched(500);
      latency = int'(watch_data - watch_accept);
      watch_host = -1;
      drain(2000);
      kills += count_pf_drop_order - start.drop_order;
      $display("kill sweep: hit accepted %0d cycles after the prefetch, latency %0d, order drops %0d",
               watch_accept - accept_cycle, latency, count_pf_drop_order - start.drop_order);
      expect_events($sformatf("kill sweep gap %0d", gap), start, 0, -1, 0, -1, 0, -1, -1);
      if (reads_of_line[hit_line] != reads_before) fail("kill sweep: the cached line missed");
      else if (latency != HIT_BUDGET)
        fail($sformatf("hit %0d cycles after a prefetch of its set took %0d cycles, budget %0d",
                       watch_accept - accept_cycle, latency, HIT_BUDGET));
    end
    if (kills == 0) fail("kill sweep: no prefetch pass was killed by the hit");
    release_lines();
  endtask

  // A ReadOnce of a line of set offset 0 from a host that does not hold it
  function automatic void same_set_read(int index);
    int line;
    int host;
    line = (index % LINES_PER_SET) * SET_GROUPS;
    host = free_host(line, index);
    if (host >= 0) void'(issue(host, line, OP_ONCE));
  endfunction

  // Age drop at P0
  // The demand reads may hit PREFETCHED lines of earlier cases, so useful and unused are free.
  task automatic age_drop();
    bit done;
    done = 0;
    for (int attempt = 0; attempt < 3 && !done; attempt++) begin
      pf_counts_t start;
      int pf_line;
      int accepted;
      int offered;
      longint accept_cycle;
      pf_line = cold_line(2);
      start = pf_counts();

      // Same-set reads queue at P0 behind one another, so requests accepted before the
      // prefetch still offer when it reaches the slot.
      for (int index = 0; index < 8; index++) same_set_read(index + 8 * attempt);
      accepted = count_pf_accepted;
      prefetch(0, pf_line, 0);
      wait_for("prefetch acceptance", COUNT_PF_ACCEPTED, 0, accepted + 1, 100);
      accept_cycle = pf_accept_cycle;
      for (int index = 8; index < 24; index++) same_set_read(index + 8 * attempt);
      while (cycle <= accept_cycle + PF_AGE + 2) wait_cycles(1);
      offered = 0;
      for (longint when = accept_cycle + 1; when <= accept_cycle + PF_AGE; when++)
        if (p0_offered[int'(when % 64)]) offered++;
      drain(3000);
      if (offered < PF_AGE) begin
        $display("age drop: demand offered in %0d of %0d cycles, trying again", offered, PF_AGE);
        continue;
      end
      done = 1;
      expect_events("age drop", start, 1, 0, 0, 0, -1, -1, 0);
      if (pf_drop_slice_cycle != accept_cycle + PF_AGE + 1)
        fail($sformatf("age drop counted %0d cycles after acceptance, expected %0d",
                       pf_drop_slice_cycle - accept_cycle, PF_AGE + 1));
      if (reads_of_line[pf_line] != 0) fail("age drop: the dropped prefetch read memory");
    end
    if (!done) fail("age drop: demand did not keep P0 busy for the age limit");
    release_lines();
  endtask

  // Prefetch tracker budget
  task automatic tracker_budget();
    pf_counts_t start;
    int lines[$];
    int accepted;
    int demand_before;
    int extra;
    start = pf_counts();
    hold_prefetch_reads = 1;
    for (int index = 0; index < PREFETCH_TRACKERS; index++) begin
      lines.push_back(cold_line(index % SET_GROUPS));
      prefetch(index % HOSTS, lines[index], 0);
    end
    wait_for("prefetch reads of the budget", COUNT_PF_READS, 0, start.reads + PREFETCH_TRACKERS,
             400);
    extra = cold_line(0);
    accepted = count_pf_accepted;
    prefetch(0, extra, 0);
    wait_for("prefetch over the budget", COUNT_PF_ACCEPTED, 0, accepted + 1, 100);
    wait_cycles(4);
    expect_events("budget", start, 1, 0, 0, 0, -1, -1, PREFETCH_TRACKERS);
    if (pf_drop_slice_cycle != pf_accept_cycle + 1)
      fail($sformatf("budget drop counted %0d cycles after acceptance, expected 1",
                     pf_drop_slice_cycle - pf_accept_cycle));

    // The demand reads miss and wait for memory, so each keeps its tracker.
    hold_all_reads = 1;
    demand_before = count_demand_accepted;
    for (int index = 0; index < REQUEST_TRACKERS - PREFETCH_TRACKERS; index++) begin
      int line;
      line = miss_line(index % SET_GROUPS);
      void'(issue(free_host(line, index), line, OP_ONCE));
    end
    wait_for("demand acceptance beside the prefetch budget", COUNT_DEMAND_ACCEPTED, 0,
             demand_before + REQUEST_TRACKERS - PREFETCH_TRACKERS, 600);
    $display("budget: %0d prefetches held, %0d demand reads accepted beside them",
             PREFETCH_TRACKERS, count_demand_accepted - demand_before);
    hold_all_reads = 0;
    hold_prefetch_reads = 0;
    drain(5000);
    expect_events("budget, after the fills", start, 1, 0, 0, PREFETCH_TRACKERS, -1, -1,
                  PREFETCH_TRACKERS);
    release_lines();
  endtask

  // Unused evictions
  task automatic unused_eviction();
    pf_counts_t start;
    int line;
    int prefetched_before;
    int prefetched_after;
    line = cold_line(3);
    prefetch(0, line, 0);
    drain(2000);
    prefetched_before = 0;
    for (int other = 3; other < LINES; other += SET_GROUPS)
      if (cache_state_of(other) == LINE_PREFETCHED) prefetched_before++;
    start = pf_counts();
    for (int index = 0; index < CACHE_WAYS + 2; index++) begin
      int other;
      other = miss_line(3);
      single(free_host(other, index), other, OP_ONCE);
    end
    prefetched_after = 0;
    for (int other = 3; other < LINES; other += SET_GROUPS)
      if (cache_state_of(other) == LINE_PREFETCHED) prefetched_after++;
    if (cache_state_of(line) != 2'd0) fail("unused: prefetched line survived the misses");
    expect_events("unused", start, 0, 0, 0, 0, 0, prefetched_before - prefetched_after, 0);
    release_lines();
  endtask

  // Hit latency beside prefetches
  task automatic hit_latency_beside();
    int hit_line;
    int measured;
    int worst;
    int over;
    int latency;
    hit_line = cold_line(0);
    release_lines();
    single(0, hit_line, OP_ONCE);
    measured = 0;
    worst = 0;
    over = 0;
    prefetch_percent = 40;
    for (int round = 0; round < 60; round++) begin
      // The prefetches go on, so a reload waits for its data and not for a drain.
      if (cache_state_of(hit_line) == 2'd0) begin
        watched(0, hit_line, OP_ONCE);
        wait_watched(500);
        watch_host = -1;
      end
      wait_cycles(pick(12));
      timed_hit(1 % HOSTS, hit_line, latency);
      if (latency < 0) continue;
      measured++;
      if (latency > worst) worst = latency;
      if (latency != HIT_BUDGET) begin
        over++;
        begin
          string recent;
          recent = "";
          foreach (pf_accept_recent[index])
            recent = {recent, $sformatf(" %0d", pf_accept_recent[index])};
          $display("hit accepted at cycle %0d took %0d cycles, last prefetches accepted at%s",
                   watch_accept, latency, recent);
        end
      end
    end
    prefetch_percent = 0;
    drain(4000);
    $display("read hit beside prefetches: %0d hits measured, worst %0d cycles (budget %0d)",
             measured, worst, HIT_BUDGET);
    if (over > 0)
      fail($sformatf("%0d of %0d read hits beside prefetches off the %0d-cycle budget, worst %0d",
                     over, measured, HIT_BUDGET, worst));
    if (measured < 40) fail("too few hits measured beside prefetches");
  endtask

  // Lost tags of PREFETCHED lines
  task automatic lost_tags();
    int bits[2][2];
    logic [3:0] types[2];
    bits = '{
        '{CTAG_W + dmsc_secded_check_width(CTAG_W), CTAG_W + dmsc_secded_check_width(CTAG_W) + 1},
        '{0, 1}
    };
    types = '{4'd5, 4'd4};
    foreach (types[index]) begin
      pf_counts_t start;
      int line;
      string name;
      name = (index == 0) ? "lost tag state" : "lost address tag";
      line = cold_line(index % SET_GROUPS);
      prefetch(0, line, 0);
      drain(2000);
      if (cache_state_of(line) != LINE_PREFETCHED) fail($sformatf("%s: no PREFETCHED line", name));
      if (!flip_cache(line, bits[index][0], bits[index][1]))
        fail($sformatf("%s: line not cached", name));
      lost_prefetched++;
      expected_errors.push_back(types[index]);
      start = pf_counts();
      single(1 % HOSTS, line, OP_ONCE);
      expect_events(name, start, 0, 0, 0, 0, 0, -1, 0);
      if (expected_errors.size() != 0) begin
        fail($sformatf("%s: the error was not logged", name));
        expected_errors.delete();
      end
    end
    release_lines();
  endtask

  // Accounting identities
  function automatic void check_identities(string when);
    int prefetched;
    prefetched = prefetched_lines();
    $display(
        "%s: %0d prefetches accepted, dropped %0d slice (%0d in the cycle after acceptance), %0d order, %0d outcome, %0d filled, %0d useful, %0d unused, %0d PREFETCHED",
        when, count_pf_accepted, count_pf_drop_slice, count_pf_quick_drops, count_pf_drop_order,
        count_pf_drop_outcome, count_pf_filled, count_pf_useful, count_pf_unused, prefetched);
    if (pf_ends() != count_pf_accepted)
      fail($sformatf("%s: %0d prefetches ended of %0d accepted", when, pf_ends(),
                     count_pf_accepted));
    if (count_pf_filled != count_pf_useful + count_pf_unused + prefetched + lost_prefetched)
      fail($sformatf("%s: %0d filled against %0d useful, %0d unused, %0d PREFETCHED and %0d lost",
                     when, count_pf_filled, count_pf_useful, count_pf_unused, prefetched,
                     lost_prefetched));
    if (count_pf_reads != count_pf_filled + count_pf_poisoned_fills)
      fail($sformatf("%s: %0d prefetch reads against %0d filled and %0d poisoned fills", when,
                     count_pf_reads, count_pf_filled, count_pf_poisoned_fills));
  endfunction

  initial begin
    int seed;
    int latency;
    if ($value$plusargs("seed=%d", seed)) random_state = 32'(seed) ^ 32'h9e37_79b9;
    void'($value$plusargs("trace_line=%d", trace_line));
    for (int line = 0; line < LINES; line++) begin
      for (int word = 0; word < 16; word++)
      memory_data[line][word*32+:32] = 32'(line * 1000 + word);
      memory_poison[line] = 8'd0;
      model_data[line] = memory_data[line];
      model_poison[line] = 8'd0;
      reads_of_line[line] = 0;
      writes_in_flight[line] = 0;
      fill_cycle[line] = -1;
      demand_done[line] = -1;
      pf_accepted_of_line[line] = 0;
      pf_classes[line] = '0;
      seen_state[line] = 2'd0;
      reserved[line] = 0;
      for (int host = 0; host < HOSTS; host++) begin
        host_state[host][line] = ST_I;
        busy[host][line] = 0;
        writeback_held[host][line] = 0;
        host_poison[host][line] = 8'd0;
      end
    end
    for (int host = 0; host < HOSTS; host++) next_rid[host] = 1;
    for (int offset = 0; offset < SET_GROUPS; offset++) cold_cursor[offset] = 0;
    for (int tag = 0; tag < 256; tag++) begin
      read_is_prefetch[tag]  = 0;
      write_line_of_tag[tag] = 0;
    end

    rst = 1'b1;
    wait_cycles(5);
    rst <= 1'b0;
    wait (init_done);
    wait_cycles(2);

    // UNLOADED HIT
    begin
      int line;
      line = cold_line(0);
      single(0, line, OP_ONCE);
      timed_hit(1 % HOSTS, line, latency);
      drain(2000);
      $display("read hit: acceptance to data out in %0d cycles (budget %0d)", latency, HIT_BUDGET);
      if (latency != HIT_BUDGET) fail("unloaded read hit off its budget");
      release_lines();
    end

    // DIRECTED CASES
    prefetch_fill();
    useful_by_kind();
    useful_after_replay();
    outcome_drops();
    poisoned_fills();
    order_drops();
    miss_baseline();
    takeover();
    kill_sweep();
    age_drop();
    tracker_budget();
    unused_eviction();
    lost_tags();
    check_identities("directed cases");
    if (errors == 0) $display("directed prefetch cases done");

    // RANDOM TRAFFIC WITH PREFETCHES
    // Host h is in class h % 4 (every way, the low half, one way, none). Demand is kept to
    // about a quarter of the cycles, because the prefetch register enters only in a cycle
    // without demand.
    begin
      int memory_lines_before;
      int charged_before;
      pf_counts_t start;
      int poisoned_before;
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        logic [CACHE_WAYS-1:0] mask;
        case (class_index % 4)
          0: mask = '1;
          1: mask = CACHE_WAYS'((1 << (CACHE_WAYS / 2)) - 1);
          2: mask = CACHE_WAYS'(2);
          default: mask = '0;
        endcase
        class_way_mask[class_index*CACHE_WAYS+:CACHE_WAYS] <= mask;
      end
      for (int host = 0; host < HOSTS; host++) host_class[host] = 4'((host % 4) % CLASSES);
      wait_cycles(2);
      memory_lines_before = count_memory_reads + count_memory_writes;
      charged_before = count_charged_lines;
      start = pf_counts();
      poisoned_before = count_pf_poisoned_fills;
      issue_permille = 240 / HOSTS;
      prefetch_percent = 8;
      ready_percent = 80;
      snoop_delay = 8;
      ack_delay = 12;
      wait_cycles(20000);
      issue_permille = 0;
      prefetch_percent = 0;
      drain(WATCHDOG);

      // A write around the cache reaches memory after its tracker has completed.
      wait_cycles(60);
      ready_percent = 100;
      snoop_delay = 4;
      ack_delay = 4;
      if (count_charged_lines - charged_before !=
          count_memory_reads + count_memory_writes - memory_lines_before)
        fail($sformatf("%0d lines charged for %0d memory lines with prefetches",
                       count_charged_lines - charged_before,
                       count_memory_reads + count_memory_writes - memory_lines_before));
      if (count_pf_reads - start.reads != count_pf_filled - start.filled ||
          count_pf_poisoned_fills != poisoned_before)
        fail($sformatf("random phase: %0d prefetch reads for %0d fills", count_pf_reads -
                       start.reads, count_pf_filled - start.filled));
      $display("random phase: %0d prefetches offered, %0d dropped by the router register",
               count_pf_offered, count_pf_router_drops);
      if (count_pf_accepted - start.accepted < 200)
        fail($sformatf("random phase: only %0d prefetches entered the slice",
                       count_pf_accepted - start.accepted));
      check_identities("random traffic");
      class_way_mask <= '1;
      for (int host = 0; host < HOSTS; host++) host_class[host] = 4'd0;
      wait_cycles(2);
    end

    // HIT LATENCY BESIDE PREFETCHES
    hit_latency_beside();

    // WRITE BACK AND READ EVERY LINE
    for (int host = 0; host < HOSTS; host++) begin
      for (int line = 0; line < LINES; line++) begin
        if (host_state[host][line] == ST_UD) begin
          writeback_held[host][line] = 1;
          writeback_data[host][line] = host_data[host][line];
          writeback_poison[host][line] = host_poison[host][line];
          host_state[host][line] = ST_I;
          void'(issue(host, line, OP_WB));
        end
      end
    end
    drain(WATCHDOG);
    for (int line = 0; line < LINES; line++) begin
      int host;
      host = line % HOSTS;
      if (!busy[host][line] && host_state[host][line] == ST_I) void'(issue(host, line, OP_ONCE));
    end
    drain(WATCHDOG);
    check_identities("end");

    $display("requests %0d, reads checked %0d, snoops answered %0d, prefetch installs %0d",
             count_requests, count_reads_checked, count_snoops, count_pf_installs);
    if (count_reads_checked < 100) fail("too few reads checked");
    if (errors == 0 && s_req_ready) begin
      $display("PASS slice/prefetch");
      $finish;
    end else begin
      $display("FAIL slice/prefetch: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
