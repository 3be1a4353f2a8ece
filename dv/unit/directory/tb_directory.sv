// Directory decision test: directed and random sets against a model of the entry rules.
// Integer indices below use only their low bits.
/* verilator lint_off UNUSEDSIGNAL */
`include "dmsc_defs.vh"
module tb;

  parameter HOSTS = 16;
  parameter POINTERS = 4;
  parameter DIR_WAYS = 8;
  parameter SEED = 1;
  parameter PASSES = 200000;

  `include "tb_random.svh"

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam WAY_W = $clog2(DIR_WAYS);
  localparam STATE_W = `DMSC_DIR_STATE_W;
  localparam OP_W = `DMSC_REQ_OP_W;
  localparam bit VECTOR = POINTERS >= HOSTS;
  localparam SLOT_W = HOST_W + 1;
  localparam SLOTS_W = POINTERS * SLOT_W;
  localparam FIELD_W = VECTOR ? HOSTS : SLOTS_W;

  localparam logic [STATE_W-1:0] I = `DMSC_DIR_I;
  localparam logic [STATE_W-1:0] SHARED = `DMSC_DIR_SHARED;
  localparam logic [STATE_W-1:0] BROADCAST = `DMSC_DIR_BROADCAST;
  localparam logic [STATE_W-1:0] EXCLUSIVE = `DMSC_DIR_EXCLUSIVE;

  localparam logic [OP_W-1:0] READ_SHARED = `DMSC_REQ_READ_SHARED;
  localparam logic [OP_W-1:0] READ_OWN = `DMSC_REQ_READ_OWN;
  localparam logic [OP_W-1:0] READ_ONCE = `DMSC_REQ_READ_ONCE;
  localparam logic [OP_W-1:0] WRITE_NO_SNOOP = `DMSC_REQ_WRITE_NO_SNOOP;
  localparam logic [OP_W-1:0] WRITE_BACK = `DMSC_REQ_WRITE_BACK;
  localparam logic [OP_W-1:0] CLEAN_EVICT = `DMSC_REQ_CLEAN_EVICT;

  // hosts of the directed cases, R the requester
  localparam int A = 0;
  localparam int B = 1;
  localparam int C = 2 % HOSTS;
  localparam int R = HOSTS - 1;

  // DUT
  logic                         op_first;
  logic [             OP_W-1:0] op_code;
  logic                         op_evict;
  logic [           HOST_W-1:0] op_host;
  logic [            HOSTS-1:0] host_enable;
  logic                         op_record_valid;
  logic [            WAY_W-1:0] op_record_way;
  logic [         DIR_WAYS-1:0] way_match;
  logic                         match_found;
  logic [         DIR_WAYS-1:0] match_lowest;
  logic [            WAY_W-1:0] match_index;
  logic [ DIR_WAYS*STATE_W-1:0] way_state;
  logic [ DIR_WAYS*FIELD_W-1:0] way_pointers;
  logic [         DIR_WAYS-1:0] way_state_error;
  logic [         DIR_WAYS-1:0] way_recorded;
  logic [            WAY_W-1:0] rotate;
  logic                         write;
  logic [            WAY_W-1:0] write_way;
  logic [          STATE_W-1:0] write_state;
  logic [          FIELD_W-1:0] write_pointers;
  logic                         record_valid;
  logic [            WAY_W-1:0] record_way;
  logic                         no_way;
  logic                         requester_owner;
  logic                         state_error;
  logic [            HOSTS-1:0] snoop_targets;
  logic                         snoop_data;
  logic                         snoop_broadcast;
  logic                         evict_valid;
  logic [            WAY_W-1:0] evict_way;
  logic [            HOSTS-1:0] evict_targets;
  logic                         evict_owner;
  logic                         evict_broadcast;
  logic [         DIR_WAYS-1:0] row_write;
  logic [ DIR_WAYS*STATE_W-1:0] row_state;
  logic [ DIR_WAYS*FIELD_W-1:0] row_pointers;
  logic [         DIR_WAYS-1:0] row_snoops;
  logic [         DIR_WAYS-1:0] row_probe;
  logic                         probe_start;
  logic [            HOSTS-1:0] probe_named;
  logic [          STATE_W-1:0] probe_state;
  logic [          FIELD_W-1:0] probe_pointers;

  // OP DECODE
  // The pipeline decodes the op of a request's first pass at P2, and so does the testbench.
  logic [(1 << OP_W)-1:0] op_request;

  assign op_request = (op_first && !op_evict) ? (1 << op_code) : '0;

  // MATCH REDUCTION
  // The pipeline reduces the match at P2, so the testbench forms the same terms from the
  // match it drives.
  always_comb begin
    match_found  = |way_match;
    match_lowest = way_match & (~way_match + 1'b1);
    match_index  = '0;
    for (int way = DIR_WAYS - 1; way >= 0; way--) begin
      if (way_match[way]) match_index = WAY_W'(way);
    end
  end

  dmsc_directory #(
      .HOSTS   (HOSTS),
      .POINTERS(POINTERS),
      .DIR_WAYS(DIR_WAYS)
  ) dut (
      .op_first       (op_first),
      .op_request     (op_request),
      .op_host        (op_host),
      .host_enable    (host_enable),
      .op_record_valid(op_record_valid),
      .op_record_way  (op_record_way),
      .match_found    (match_found),
      .match_lowest   (match_lowest),
      .match_index    (match_index),
      .way_state      (way_state),
      .way_pointers   (way_pointers),
      .way_state_error(way_state_error),
      .way_recorded   (way_recorded),
      .rotate         (rotate),
      .write          (write),
      .write_way      (write_way),
      .write_state    (write_state),
      .write_pointers (write_pointers),
      .record_valid   (record_valid),
      .record_way     (record_way),
      .no_way         (no_way),
      .row_write      (row_write),
      .row_state      (row_state),
      .row_pointers   (row_pointers),
      .row_snoops     (row_snoops),
      .row_probe      (row_probe),
      .requester_owner(requester_owner),
      .state_error    (state_error),
      .snoop_targets  (snoop_targets),
      .snoop_data     (snoop_data),
      .snoop_broadcast(snoop_broadcast),
      .evict_valid    (evict_valid),
      .evict_way      (evict_way),
      .evict_targets  (evict_targets),
      .evict_owner    (evict_owner),
      .evict_broadcast(evict_broadcast)
  );

  // The directory's per-way probe start is checked against the probe unit itself.
  dmsc_directory_probe #(
      .HOSTS   (HOSTS),
      .POINTERS(POINTERS),
      .DIR_WAYS(DIR_WAYS)
  ) u_probe (
      .op_host        (op_host),
      .match_found    (match_found),
      .match_index    (match_index),
      .way_state      (way_state),
      .way_pointers   (way_pointers),
      .way_state_error(way_state_error),
      .start          (probe_start),
      .named          (probe_named),
      .record_way     (op_record_way),
      .live           (host_enable),
      .next_state     (probe_state),
      .next_pointers  (probe_pointers)
  );

  // BOUND PROPERTIES
  // The decision has no clock, so the checker's clock rises once in each pass, after the
  // inputs have settled.
  logic check_clock = 1'b0;

  dmsc_directory_checker #(
      .HOSTS   (HOSTS),
      .POINTERS(POINTERS),
      .DIR_WAYS(DIR_WAYS)
  ) u_checker (
      .clk            (check_clock),
      .rst            (1'b0),
      .valid          (1'b1),
      .op_first       (op_first),
      .op_code        (op_code),
      .op_evict       (op_evict),
      .op_host        (op_host),
      .host_enable    (host_enable),
      .way_match      (way_match),
      .match_found    (match_found),
      .match_lowest   (match_lowest),
      .match_index    (match_index),
      .way_state      (way_state),
      .way_pointers   (way_pointers),
      .way_state_error(way_state_error),
      .write          (write),
      .write_way      (write_way),
      .write_state    (write_state),
      .write_pointers (write_pointers),
      .no_way         (no_way),
      .snoop_targets  (snoop_targets),
      .snoop_data     (snoop_data),
      .row_write      (row_write),
      .row_state      (row_state),
      .row_pointers   (row_pointers),
      .row_probe      (row_probe),
      .probe_start    (probe_start)
  );

  // SET UNDER TEST
  logic [STATE_W-1:0] set_state  [DIR_WAYS];
  logic [  HOSTS-1:0] set_holders[DIR_WAYS];
  logic [FIELD_W-1:0] set_field  [DIR_WAYS];
  bit                 scatter;

  // EXPECTED
  logic [STATE_W-1:0] next_state      [DIR_WAYS];
  logic [  HOSTS-1:0] next_holders    [DIR_WAYS];
  logic               next_error      [DIR_WAYS];
  bit                 expect_record_valid;
  int                 expect_record_way;
  bit                 expect_no_way;
  bit                 expect_owner;
  bit                 expect_state_error;
  logic [  HOSTS-1:0] expect_targets;
  bit                 expect_data;
  bit                 expect_broadcast;
  bit                 expect_evict_valid;
  int                 expect_evict_way;
  logic [  HOSTS-1:0] expect_evict_targets;
  bit                 expect_evict_owner;
  bit                 expect_evict_broadcast;
  bit                 check_record;
  bit                 check_owner;
  bit                 check_evict_targets;
  bit                 check_state_error;
  int                 line_way;

  // RESULTS
  string              case_name;
  int                 case_failures   [string];
  string              problems        [$];
  string              problem_checks  [$];
  event               evaluate;
  int                 checks;
  int                 failures;
  int                 seen            [6][6];
  int                 seen_victim     [4];
  int                 seen_no_way;
  int                 seen_overflow;

  // HOST SETS
  function automatic logic [HOSTS-1:0] host(int index);
    return HOSTS'(1) << (index % HOSTS);
  endfunction

  function automatic int first_host(logic [HOSTS-1:0] holders);
    for (int index = 0; index < HOSTS; index++) if (holders[index]) return index;
    return 0;
  endfunction

  function automatic int random_member(logic [HOSTS-1:0] holders);
    int members[$];
    for (int index = 0; index < HOSTS; index++) if (holders[index]) members.push_back(index);
    return members[random_below(members.size())];
  endfunction

  function automatic logic [HOSTS-1:0] random_hosts(int count, logic [HOSTS-1:0] excluded);
    logic [HOSTS-1:0] holders = '0;
    while ($countones(holders) < count && (holders | excluded) != '1) begin
      holders |= host(random_below(HOSTS)) & ~excluded;
    end
    return holders;
  endfunction

  // ENTRY ENCODING
  // Slot s of the pointer field is {valid, host} at bits s*SLOT_W and up.
  function automatic logic [FIELD_W-1:0] encode(logic [STATE_W-1:0] state,
                                                logic [HOSTS-1:0] holders, bit spread);
    logic [SLOTS_W-1:0] slots = '0;
    int free[$];
    int slot;
    if (VECTOR) return (state == I) ? '0 : FIELD_W'(holders);
    if (spread) begin
      for (int index = 0; index < POINTERS; index++) slots[index*SLOT_W+:HOST_W] = HOST_W'(random_word());
    end
    if (state == BROADCAST) return spread ? FIELD_W'({random_word(), random_word(), random_word()}) : '0;
    if (state == EXCLUSIVE) begin
      slots[0+:SLOT_W] = {1'b1, HOST_W'(first_host(holders))};
      return FIELD_W'(slots);
    end
    if (state == I) return '0;
    for (int index = 0; index < HOSTS; index++) begin
      if (!holders[index]) continue;
      free.delete();
      for (int candidate = 0; candidate < POINTERS; candidate++) begin
        if (!slots[candidate*SLOT_W+HOST_W]) free.push_back(candidate);
      end
      slot = spread ? free[random_below(free.size())] : free[0];
      slots[slot*SLOT_W+:SLOT_W] = {1'b1, HOST_W'(index)};
    end
    return FIELD_W'(slots);
  endfunction

  function automatic logic [HOSTS-1:0] decode(logic [STATE_W-1:0] state,
                                              logic [FIELD_W-1:0] field);
    logic [HOSTS-1:0] holders = '0;
    logic [SLOTS_W-1:0] slots = SLOTS_W'(field);
    if (state == I || state == BROADCAST) return '0;
    if (VECTOR) return HOSTS'(field);
    for (int slot = 0; slot < (state == EXCLUSIVE ? 1 : POINTERS); slot++) begin
      if (slots[slot*SLOT_W+HOST_W]) holders[slots[slot*SLOT_W+:HOST_W]] = 1'b1;
    end
    return holders;
  endfunction

  function automatic bit repeated_pointer(logic [FIELD_W-1:0] field);
    logic [SLOTS_W-1:0] slots = SLOTS_W'(field);
    for (int slot = 0; slot < POINTERS; slot++) begin
      for (int other = slot + 1; other < POINTERS; other++) begin
        if (slots[slot*SLOT_W+HOST_W] && slots[other*SLOT_W+HOST_W] &&
            slots[slot*SLOT_W+:HOST_W] == slots[other*SLOT_W+:HOST_W])
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // MODEL
  // Victim classes: invalid, shared, exclusive, then broadcast or unreadable.
  function automatic int victim_class(int way);
    if (way_state_error[way]) return 3;
    case (set_state[way])
      I: return 0;
      SHARED: return 1;
      EXCLUSIVE: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic int choose_victim(logic [DIR_WAYS-1:0] allowed);
    for (int rank = 0; rank < 4; rank++) begin
      for (int step = 0; step < DIR_WAYS; step++) begin
        int way = (int'(rotate) + step) % DIR_WAYS;
        if (allowed[way] && victim_class(way) == rank) return way;
      end
    end
    return -1;
  endfunction

  function automatic logic [HOSTS-1:0] way_targets(int way);
    return (victim_class(way) == 3) ? host_enable : set_holders[way];
  endfunction

  function automatic void place(int way, logic [STATE_W-1:0] state, logic [HOSTS-1:0] holders);
    next_state[way]   = state;
    next_holders[way] = holders;
    next_error[way]   = 1'b0;
    line_way          = way;
  endfunction

  // A woken request owns its recorded way; otherwise the way comes from victim choice.
  function automatic void allocate(logic [STATE_W-1:0] state, logic [HOSTS-1:0] holders);
    int way;
    if (op_record_valid) begin
      way = int'(op_record_way);
    end else begin
      way = choose_victim(~way_recorded);
      // Every way recorded: the deferral unit picks among the recorded ways.
      if (way < 0) begin
        expect_no_way = 1'b1;
        return;
      end
      if (victim_class(way) != 0) begin
        expect_evict_valid = 1'b1;
        expect_evict_way = way;
        expect_evict_targets = way_targets(way);
        expect_evict_owner = victim_class(way) == 2;
        expect_evict_broadcast = victim_class(way) == 3;
      end
    end
    place(way, state, holders);
  endfunction

  function automatic void model();
    int hit_way = -1;
    bit lost;
    logic [STATE_W-1:0] state;
    logic [HOSTS-1:0] holders;
    logic [HOSTS-1:0] requester;

    for (int way = 0; way < DIR_WAYS; way++) begin
      next_state[way]   = set_state[way];
      next_holders[way] = set_holders[way];
      next_error[way]   = way_state_error[way];
      if (way_match[way]) hit_way = way;
    end
    expect_record_valid = 1'b0;
    expect_record_way = 0;
    expect_no_way = 1'b0;
    expect_owner = 1'b0;
    expect_state_error = 1'b0;
    expect_targets = '0;
    expect_data = 1'b0;
    expect_broadcast = 1'b0;
    expect_evict_valid = 1'b0;
    expect_evict_way = 0;
    expect_evict_targets = '0;
    expect_evict_owner = 1'b0;
    expect_evict_broadcast = 1'b0;
    check_record = op_first;
    check_owner = op_first && !op_evict;
    check_evict_targets = 1'b1;
    check_state_error = op_first;
    line_way = hit_way;
    if (!op_first) return;

    // entry decode
    lost = hit_way >= 0 && way_state_error[hit_way];
    state = (hit_way >= 0 && !lost) ? set_state[hit_way] : I;
    holders = (hit_way >= 0 && !lost) ? set_holders[hit_way] : '0;
    requester = host(int'(op_host));
    expect_owner = state == EXCLUSIVE && holders == requester;

    // lost entry
    if (lost) begin
      expect_state_error = 1'b1;
      expect_targets = host_enable;
      expect_broadcast = 1'b1;
      place(hit_way, I, '0);
    end

    // request
    // In an eviction pass the deferral unit evicts the held way, and the directory only
    // names the way that holds the victim line's entry.
    if (!lost && !op_evict) request_pass(hit_way, state, holders, requester);

    // record
    // The pass records the way that holds its line's entry, or the way it allocates. A head
    // keeps that record until it completes, also when its own pass frees the entry.
    if (line_way >= 0) begin
      expect_record_valid = 1'b1;
      expect_record_way = line_way;
    end
  endfunction

  function automatic void request_pass(int hit_way, logic [STATE_W-1:0] state,
                                       logic [HOSTS-1:0] holders, logic [HOSTS-1:0] requester);
    logic [HOSTS-1:0] grown;

    case (op_code)
      READ_SHARED: begin
        grown = holders | requester;
        if (hit_way < 0) begin
          allocate(SHARED, requester);
        end else if (state == SHARED && !holders[op_host]) begin
          if (!VECTOR && $countones(holders) == POINTERS) place(hit_way, BROADCAST, '0);
          else place(hit_way, SHARED, grown);
        end else if (state == EXCLUSIVE && expect_owner) begin
          place(hit_way, SHARED, requester);
        end else if (state == EXCLUSIVE) begin
          // Owner and requester that do not both fit: SnpInv, and the requester alone.
          expect_targets = holders;
          if (!VECTOR && POINTERS < 2) begin
            place(hit_way, SHARED, requester);
          end else begin
            expect_data = 1'b1;
            place(hit_way, SHARED, grown);
          end
        end
      end
      READ_OWN: begin
        if (hit_way < 0) begin
          allocate(EXCLUSIVE, requester);
        end else begin
          expect_targets = ((state == BROADCAST) ? host_enable : holders) & ~requester;
          expect_broadcast = state == BROADCAST;
          place(hit_way, EXCLUSIVE, requester);
        end
      end
      // The named owner is snooped even when it is the requester.
      READ_ONCE: begin
        if (state == EXCLUSIVE) begin
          expect_targets = holders;
          expect_data = 1'b1;
          place(hit_way, SHARED, holders);
        end
      end
      WRITE_NO_SNOOP: begin
        if (hit_way >= 0) begin
          expect_targets = (state == BROADCAST) ? host_enable : holders;
          expect_broadcast = state == BROADCAST;
          place(hit_way, I, '0);
        end
      end
      WRITE_BACK: begin
        if (expect_owner) place(hit_way, I, '0);
      end
      CLEAN_EVICT: begin
        if (state == EXCLUSIVE && expect_owner) begin
          place(hit_way, I, '0);
        end else if (state == SHARED && holders[op_host]) begin
          place(hit_way, (holders == requester) ? I : SHARED, holders & ~requester);
        end
      end
      default: ;
    endcase
  endfunction

  // STIMULUS
  function automatic void pack();
    for (int way = 0; way < DIR_WAYS; way++) begin
      set_field[way] = encode(set_state[way], set_holders[way], scatter);
      way_state[way*STATE_W+:STATE_W] = set_state[way];
      way_pointers[way*FIELD_W+:FIELD_W] = set_field[way];
    end
  endfunction

  function automatic void start(string name);
    case_name = name;
    op_first = 1'b1;
    op_evict = 1'b0;
    op_code = READ_SHARED;
    op_host = '0;
    host_enable = '1;
    op_record_valid = 1'b0;
    op_record_way = '0;
    rotate = '0;
    way_match = '0;
    way_state_error = '0;
    way_recorded = '0;
    scatter = 1'b0;
    for (int way = 0; way < DIR_WAYS; way++) begin
      set_state[way]   = I;
      set_holders[way] = '0;
    end
  endfunction

  function automatic void put(int way, logic [STATE_W-1:0] state, logic [HOSTS-1:0] holders);
    logic [HOSTS-1:0] kept = holders;
    // keep the requester R first when the pointers cannot hold every host
    if (!VECTOR && state == SHARED && $countones(holders) > POINTERS) begin
      kept = holders & host(R);
      for (int index = 0; index < HOSTS; index++) begin
        if (holders[index] && $countones(kept) < POINTERS) kept[index] = 1'b1;
      end
    end
    set_state[way] = state;
    set_holders[way] = (state == I || state == BROADCAST) ? '0 : kept;
    way_state_error[way] = 1'b0;
  endfunction

  // Every way in the last victim class: broadcast, or unreadable where broadcast cannot occur.
  function automatic void fill_worst();
    for (int way = 0; way < DIR_WAYS; way++) begin
      if (VECTOR) begin
        put(way, SHARED, host(way));
        way_state_error[way] = 1'b1;
      end else begin
        put(way, BROADCAST, '0);
      end
    end
  endfunction

  function automatic void request(logic [OP_W-1:0] code, int requester);
    op_code = code;
    op_host = HOST_W'(requester);
  endfunction

  // Fills every way with a mix of valid entries, ready for misses that must evict.
  function automatic void fill_set();
    for (int way = 0; way < DIR_WAYS; way++) begin
      case (way % 3)
        0: put(way, SHARED, host(way + 2));
        1: put(way, EXCLUSIVE, host(way + 3));
        default: put(way, VECTOR ? SHARED : BROADCAST, host(way));
      endcase
    end
  endfunction

  // CHECKS
  function automatic string show_inputs();
    string text;
    text = $sformatf("first %0d evict %0d op %0d host %0d enable %h record %0d/%0d rotate %0d\n",
                     op_first, op_evict, op_code, op_host, host_enable, op_record_valid,
                     op_record_way, rotate);
    for (int way = 0; way < DIR_WAYS; way++) begin
      text = {
        text,
        $sformatf(
            "    way %0d: match %0d state %0d holders %h field %h error %0d recorded %0d\n",
            way,
            way_match[way],
            set_state[way],
            set_holders[way],
            set_field[way],
            way_state_error[way],
            way_recorded[way]
        )
      };
    end
    return text;
  endfunction

  function automatic void mismatch(string check, string what);
    problems.push_back(what);
    problem_checks.push_back(check);
  endfunction

  // Failures count per case and output, and show their inputs the first few times.
  function automatic void report();
    bit shown = 1'b0;
    string key;
    if (problems.size() == 0) return;
    failures++;
    foreach (problems[index]) begin
      key = {case_name, " ", problem_checks[index]};
      if (!case_failures.exists(key)) case_failures[key] = 0;
      if (case_failures[key] < 3) begin
        $display("MISMATCH %s: %s", case_name, problems[index]);
        shown = 1'b1;
      end
      case_failures[key]++;
    end
    if (shown) $display("  inputs: %s", show_inputs());
  endfunction

  function automatic void compare();
    logic [STATE_W-1:0] seen_state;
    logic [HOSTS-1:0] seen_holders;
    bit seen_error;

    checks++;
    problems.delete();
    problem_checks.delete();

    // next entry
    if (write && !VECTOR && write_state == SHARED && repeated_pointer(write_pointers)) begin
      mismatch("write_pointers", $sformatf("write of way %0d names one host twice: %h", write_way, write_pointers));
    end
    if (write && VECTOR && write_state == BROADCAST) begin
      mismatch("write_state", $sformatf("broadcast written to way %0d with a sharer vector", write_way));
    end
    for (int way = 0; way < DIR_WAYS; way++) begin
      seen_state = set_state[way];
      seen_holders = set_holders[way];
      seen_error = way_state_error[way];
      if (write && int'(write_way) == way) begin
        seen_state = write_state;
        seen_holders = decode(write_state, write_pointers);
        seen_error = 1'b0;
      end
      if (seen_state != next_state[way] || seen_error != next_error[way] ||
          ((seen_state == SHARED || seen_state == EXCLUSIVE) && seen_holders != next_holders[way]))
        mismatch("next_entry", $sformatf(
                 "way %0d after the pass: state %0d holders %h error %0d, expected %0d %h %0d (write %0d way %0d state %0d pointers %h)",
                 way,
                 seen_state,
                 seen_holders,
                 seen_error,
                 next_state[way],
                 next_holders[way],
                 next_error[way],
                 write,
                 write_way,
                 write_state,
                 write_pointers
                 ));
    end

    // record and way
    if (check_record && (record_valid != expect_record_valid ||
                         (expect_record_valid && int'(record_way) != expect_record_way)))
      mismatch("record", $sformatf("record %0d way %0d, expected %0d way %0d", record_valid, record_way,
                         expect_record_valid, expect_record_way));
    if (no_way != expect_no_way) mismatch("no_way", $sformatf("no_way %0d, expected %0d", no_way, expect_no_way));

    // requester view
    if (check_owner && requester_owner != expect_owner)
      mismatch("requester_owner", $sformatf("requester_owner %0d, expected %0d", requester_owner, expect_owner));
    if (check_state_error && state_error != expect_state_error)
      mismatch("state_error", $sformatf("state_error %0d, expected %0d", state_error, expect_state_error));

    // request snoops
    if (snoop_targets != expect_targets)
      mismatch("snoop_targets", $sformatf("snoop_targets %h, expected %h", snoop_targets, expect_targets));
    if (write && row_snoops[write_way] != (snoop_targets != '0))
      mismatch("row_snoops", $sformatf("row_snoops %b for way %0d, targets %h", row_snoops, write_way, snoop_targets));
    if (expect_targets != '0 && snoop_data != expect_data)
      mismatch("snoop_data", $sformatf("snoop_data %0d, expected %0d", snoop_data, expect_data));
    if (expect_targets != '0 && snoop_broadcast != expect_broadcast)
      mismatch("snoop_broadcast", $sformatf("snoop_broadcast %0d, expected %0d", snoop_broadcast, expect_broadcast));

    // directory eviction
    if (evict_valid != expect_evict_valid)
      mismatch("evict_valid", $sformatf("evict_valid %0d, expected %0d", evict_valid, expect_evict_valid));
    if (evict_valid && expect_evict_valid && int'(evict_way) != expect_evict_way)
      mismatch("evict_way", $sformatf("evict_way %0d, expected %0d", evict_way, expect_evict_way));
    if (evict_valid && expect_evict_valid && check_evict_targets &&
        (evict_targets != expect_evict_targets || evict_broadcast != expect_evict_broadcast))
      mismatch("evict_targets", $sformatf("evict_targets %h broadcast %0d, expected %h %0d", evict_targets,
                         evict_broadcast, expect_evict_targets, expect_evict_broadcast));
    if (evict_valid && expect_evict_valid && evict_owner != expect_evict_owner)
      mismatch("evict_owner", $sformatf("evict_owner %0d, expected %0d", evict_owner, expect_evict_owner));
  endfunction

  // One checking process, so the model and checks are built once.
  task automatic run();
    ->evaluate;
    #1;
    check_clock = 1'b1;
    #1;
    check_clock = 1'b0;
  endtask

  always @(evaluate) begin
    pack();
    #1;
    model();
    compare();
    report();
  end

  // Guards the model itself on the directed cases.
  function automatic void require(bit condition, string what);
    if (!condition) $fatal(1, "model does not give %s in %s", what, case_name);
  endfunction

  // COVERAGE
  function automatic int entry_kind();
    for (int way = 0; way < DIR_WAYS; way++) begin
      if (way_match[way]) return way_state_error[way] ? 5 : int'(set_state[way]) + 1;
    end
    return 0;
  endfunction

  function automatic void count();
    int kind = entry_kind();
    if (op_first && !op_evict) seen[op_code][kind]++;
    if (expect_no_way) seen_no_way++;
    if (expect_evict_valid && !expect_no_way) seen_victim[victim_class(expect_evict_way)]++;
    if (!VECTOR && op_first && !op_evict && op_code == READ_SHARED && kind == 2) begin
      for (int way = 0; way < DIR_WAYS; way++) begin
        if (way_match[way] && !set_holders[way][op_host] &&
            $countones(set_holders[way]) == POINTERS)
          seen_overflow++;
      end
    end
  endfunction

  // RANDOM SETS
  function automatic string random_case_name();
    string kinds[6] = '{"miss", "invalid", "shared", "broadcast", "exclusive", "lost"};
    if (!op_first) return "random_later_pass";
    if (op_evict) return "random_eviction_pass";
    return $sformatf("random_%s_%s", op_names[op_code], kinds[entry_kind()]);
  endfunction

  function automatic void random_pass();
    int hit_way;
    int candidates[$];
    int recorded_percent;
    int error_percent;
    logic [STATE_W-1:0] state;

    case_name = "random";
    scatter = random_chance(70);
    recorded_percent = random_chance(15) ? 100 : random_below(60);
    error_percent = random_chance(10) ? 70 : 6;
    for (int way = 0; way < DIR_WAYS; way++) begin
      case (random_below(VECTOR ? 9 : 10))
        0, 1, 2: state = I;
        3, 4, 5: state = SHARED;
        6, 7, 8: state = EXCLUSIVE;
        default: state = BROADCAST;
      endcase
      if (state == SHARED) begin
        put(way, state, random_hosts(random_chance(40) ? POINTERS : 1 + random_below(POINTERS), '0));
      end else begin
        put(way, state, host(random_below(HOSTS)));
      end
      way_state_error[way] = random_chance(error_percent);
      way_recorded[way] = random_chance(recorded_percent);
    end

    // hit
    way_match = '0;
    hit_way = -1;
    if (random_chance(55)) begin
      for (int way = 0; way < DIR_WAYS; way++) begin
        if (set_state[way] != I || way_state_error[way]) candidates.push_back(way);
      end
      if (candidates.size() != 0) begin
        hit_way = candidates[random_below(candidates.size())];
        way_match[hit_way] = 1'b1;
      end
    end

    // operation
    op_first = !random_chance(8);
    op_evict = random_chance(8);
    op_code = OP_W'(random_below(6));
    if (hit_way >= 0 && set_holders[hit_way] != '0 && random_chance(45)) begin
      op_host = HOST_W'(random_member(set_holders[hit_way]));
    end else begin
      op_host = HOST_W'(random_below(HOSTS));
    end
    host_enable = random_chance(75) ? '1 : HOSTS'({random_word(), random_word()});
    host_enable[op_host] = 1'b1;
    rotate = WAY_W'(random_word());

    // recorded way of the tracker
    op_record_valid = random_chance(op_evict ? 80 : 25);
    op_record_way = WAY_W'(random_word());
    if (op_record_valid) begin
      if (hit_way >= 0) begin
        op_record_way = WAY_W'(hit_way);
      end else begin
        put(int'(op_record_way), I, '0);
        way_state_error[op_record_way] = 1'b0;
      end
    end
  endfunction

  // DIRECTED CASES

  string op_names[6] = '{
      "read_shared",
      "read_own",
      "read_once",
      "write_no_snoop",
      "write_back",
      "clean_evict"
  };

  // A full pointer set that leaves out the requester R.
  function automatic logic [HOSTS-1:0] full_without_requester();
    return VECTOR ? ~host(R) : random_hosts(POINTERS, host(R));
  endfunction

  task automatic every_opcode_every_state();
    string kinds[8] = '{
        "miss",
        "shared_named",
        "shared_unnamed",
        "shared_full",
        "exclusive_self",
        "exclusive_other",
        "broadcast",
        "lost"
    };
    for (int full = 0; full < 2; full++) begin
      for (int code = 0; code < 6; code++) begin
        for (int kind = 0; kind < 8; kind++) begin
          if (VECTOR && kind == 6) continue;
          start({op_names[code], "_", kinds[kind]});
          if (full != 0) case_name = {case_name, "_full_set"};
          if (full != 0) fill_set();
          request(OP_W'(code), R);
          rotate = WAY_W'(code + kind);
          case (kind)
            1: put(1, SHARED, host(R) | host(A));
            2: put(1, SHARED, (host(A) | host(B)) & ~host(R));
            3: put(1, SHARED, full_without_requester());
            4: put(1, EXCLUSIVE, host(R));
            5: put(1, EXCLUSIVE, host(A));
            6: put(1, BROADCAST, '0);
            7: begin
              put(1, EXCLUSIVE, host(A));
              way_state_error[1] = 1'b1;
            end
            default: ;
          endcase
          if (kind != 0) way_match[1] = 1'b1;
          run();
        end
      end
    end
  endtask

  task automatic pointer_overflow();
    start("read_shared_pointer_overflow");
    put(3, SHARED, full_without_requester());
    way_match[3] = 1'b1;
    request(READ_SHARED, R);
    run();
    if (VECTOR) require(next_state[3] == SHARED && next_holders[3] == '1, "a full sharer vector");
    else require(next_state[3] == BROADCAST && expect_targets == '0, "broadcast without a probe");

    start("read_shared_pointer_overflow_spread");
    scatter = 1'b1;
    put(0, SHARED, full_without_requester());
    way_match[0] = 1'b1;
    request(READ_SHARED, R);
    run();

    start("read_shared_pointer_room");
    put(2, SHARED, host(A));
    way_match[2] = 1'b1;
    request(READ_SHARED, R);
    run();

    start("read_shared_downgrade_owner");
    put(2, EXCLUSIVE, host(A));
    way_match[2] = 1'b1;
    request(READ_SHARED, R);
    run();
    if (VECTOR || POINTERS >= 2) require(expect_targets == host(A) && expect_data, "SnpData to the owner");
    else require(expect_targets == host(A) && !expect_data && next_holders[2] == host(R),
                 "SnpInv to the owner and the requester alone");
  endtask

  task automatic clean_evicts();
    start("clean_evict_named");
    put(1, SHARED, host(A) | host(R));
    way_match[1] = 1'b1;
    request(CLEAN_EVICT, R);
    run();
    require(!next_holders[1][R] || next_state[1] == I, "the requester removed");

    start("clean_evict_unnamed");
    put(1, SHARED, (host(A) | host(B)) & ~host(R));
    way_match[1] = 1'b1;
    request(CLEAN_EVICT, R);
    run();

    start("clean_evict_last_sharer");
    put(1, SHARED, host(R));
    way_match[1] = 1'b1;
    request(CLEAN_EVICT, R);
    run();
    require(next_state[1] == I, "a freed entry");

    start("clean_evict_owner");
    put(1, EXCLUSIVE, host(R));
    way_match[1] = 1'b1;
    request(CLEAN_EVICT, R);
    run();

    start("clean_evict_not_owner");
    put(1, EXCLUSIVE, host(A));
    way_match[1] = 1'b1;
    request(CLEAN_EVICT, R);
    run();

    start("clean_evict_miss");
    request(CLEAN_EVICT, R);
    run();
  endtask

  task automatic read_owns();
    start("read_own_from_sharer");
    put(2, SHARED, host(A) | host(B) | host(R));
    way_match[2] = 1'b1;
    request(READ_OWN, R);
    run();
    require(expect_targets == (set_holders[2] & ~host(R)), "SnpInv to the other sharers");

    start("read_own_from_stale_owner");
    put(2, EXCLUSIVE, host(R));
    way_match[2] = 1'b1;
    request(READ_OWN, R);
    run();
    require(expect_targets == '0 && expect_owner, "no snoop of a stale owner");

    start("read_own_from_other_owner");
    put(2, EXCLUSIVE, host(A));
    way_match[2] = 1'b1;
    request(READ_OWN, R);
    run();
  endtask

  task automatic write_no_snoops();
    start("write_no_snoop_from_sharer");
    put(1, SHARED, host(A) | host(R));
    way_match[1] = 1'b1;
    request(WRITE_NO_SNOOP, R);
    run();
    require(expect_targets == set_holders[1] && !expect_data, "SnpInv to the requester too");

    start("write_no_snoop_from_owner");
    put(1, EXCLUSIVE, host(R));
    way_match[1] = 1'b1;
    request(WRITE_NO_SNOOP, R);
    run();
    require(expect_targets == host(R), "SnpInv to the owning requester");

    start("write_back_from_owner");
    put(1, EXCLUSIVE, host(R));
    way_match[1] = 1'b1;
    request(WRITE_BACK, R);
    run();

    start("write_back_from_sharer");
    put(1, SHARED, host(R));
    way_match[1] = 1'b1;
    request(WRITE_BACK, R);
    run();
  endtask

  task automatic broadcast_entries();
    if (VECTOR) return;
    for (int code = 0; code < 6; code++) begin
      start($sformatf("broadcast_left_by_%s", op_names[code]));
      scatter = 1'b1;
      put(2, BROADCAST, '0);
      way_match[2] = 1'b1;
      request(OP_W'(code), R);
      run();
      if (code == int'(READ_OWN) || code == int'(WRITE_NO_SNOOP))
        require(next_state[2] != BROADCAST, "an entry out of broadcast");
      else require(next_state[2] == BROADCAST, "an entry left in broadcast");
    end

    start("broadcast_left_by_eviction");
    put(2, BROADCAST, '0);
    way_match[2] = 1'b1;
    op_evict = 1'b1;
    op_record_valid = 1'b1;
    op_record_way = WAY_W'(2);
    run();
    require(next_state[2] == BROADCAST && expect_targets == '0 && expect_record_valid,
            "the entry left to the deferral unit");
  endtask

  task automatic full_sets();
    start("full_set_some_recorded");
    fill_set();
    for (int way = 0; way < DIR_WAYS; way += 2) way_recorded[way] = 1'b1;
    request(READ_SHARED, R);
    run();

    start("full_set_all_recorded");
    fill_set();
    way_recorded = '1;
    request(READ_OWN, R);
    run();
    require(expect_no_way && !expect_evict_valid, "no way, with the eviction left to the deferral unit");

    start("full_set_all_recorded_rotated");
    fill_set();
    way_recorded = '1;
    rotate = WAY_W'(DIR_WAYS - 1);
    request(READ_SHARED, R);
    run();

    start("full_set_one_unrecorded");
    fill_set();
    way_recorded = '1;
    way_recorded[DIR_WAYS-1] = 1'b0;
    request(READ_SHARED, R);
    run();
    require(expect_evict_way == DIR_WAYS - 1, "the only unrecorded way");

    start("full_set_woken_request");
    fill_set();
    way_recorded = '1;
    put(2, I, '0);
    op_record_valid = 1'b1;
    op_record_way = WAY_W'(2);
    request(READ_SHARED, R);
    run();
    require(!expect_no_way && next_state[2] == SHARED, "the reserved way");

    start("read_once_miss_full_set");
    fill_set();
    request(READ_ONCE, R);
    run();
  endtask

  task automatic victim_priority();
    // each class met after a better one in rotation order
    start("victim_invalid_past_recorded_invalid");
    fill_set();
    put(1, I, '0);
    way_recorded[1] = 1'b1;
    put(DIR_WAYS - 1, I, '0);
    rotate = WAY_W'(1);
    request(READ_SHARED, R);
    run();
    require(next_state[DIR_WAYS-1] == SHARED, "the unrecorded invalid way");

    start("victim_shared_past_exclusive");
    fill_worst();
    put(2, EXCLUSIVE, host(B));
    put(DIR_WAYS - 1, SHARED, host(A));
    rotate = WAY_W'(1);
    request(READ_SHARED, R);
    run();
    require(expect_evict_way == DIR_WAYS - 1 && !expect_evict_owner, "the shared way");

    start("victim_exclusive_past_broadcast");
    fill_worst();
    put(DIR_WAYS - 1, EXCLUSIVE, host(B));
    rotate = WAY_W'(1);
    request(READ_SHARED, R);
    run();
    require(expect_evict_way == DIR_WAYS - 1 && expect_evict_owner, "the exclusive way, as owner");

    start("victim_broadcast_or_lost_by_rotation");
    fill_worst();
    way_state_error[3] = 1'b1;
    rotate = WAY_W'(3);
    request(READ_SHARED, R);
    run();
    require(expect_evict_way == 3 && expect_evict_broadcast, "the rotate way as broadcast");

    // invalid over shared over exclusive over broadcast
    start("victim_invalid_over_shared");
    fill_set();
    put(0, I, '0);
    rotate = WAY_W'(1);
    request(READ_OWN, R);
    run();
    require(expect_evict_valid == 0 && next_state[0] == EXCLUSIVE, "the invalid way");

    start("victim_shared_over_exclusive");
    for (int way = 0; way < DIR_WAYS; way++) put(way, EXCLUSIVE, host(way));
    put(DIR_WAYS - 2, SHARED, host(A) | host(B));
    rotate = WAY_W'(DIR_WAYS - 1);
    request(READ_OWN, R);
    run();
    require(expect_evict_way == DIR_WAYS - 2, "the shared way");

    start("victim_exclusive_over_broadcast");
    fill_worst();
    put(0, EXCLUSIVE, host(B));
    rotate = WAY_W'(1);
    request(READ_SHARED, R);
    run();
    require(expect_evict_way == 0, "the exclusive way");

    start("victim_recorded_invalid_skipped");
    fill_set();
    put(3, I, '0);
    way_recorded[3] = 1'b1;
    rotate = WAY_W'(3);
    request(READ_SHARED, R);
    run();
    require(expect_evict_valid, "an eviction past the recorded invalid way");

    // rotating tie-break over one class
    for (int start_way = 0; start_way < DIR_WAYS; start_way++) begin
      start($sformatf("victim_rotate_%0d", start_way));
      for (int way = 0; way < DIR_WAYS; way++) put(way, SHARED, host(way + 1));
      rotate = WAY_W'(start_way);
      request(READ_SHARED, R);
      run();
      require(expect_evict_way == start_way, "the rotate way");

      start($sformatf("victim_rotate_%0d_recorded", start_way));
      for (int way = 0; way < DIR_WAYS; way++) put(way, EXCLUSIVE, host(way + 1));
      way_recorded[start_way] = 1'b1;
      rotate = WAY_W'(start_way);
      request(READ_OWN, R);
      run();
      require(expect_evict_way == (start_way + 1) % DIR_WAYS, "the way after the rotate way");

      start($sformatf("victim_rotate_%0d_invalid", start_way));
      fill_set();
      put((start_way + DIR_WAYS - 1) % DIR_WAYS, I, '0);
      put((start_way + DIR_WAYS - 2) % DIR_WAYS, I, '0);
      rotate = WAY_W'(start_way);
      request(READ_SHARED, R);
      run();
      require(next_state[(start_way+DIR_WAYS-2)%DIR_WAYS] == SHARED,
              "the invalid way met first after the wrap");
    end
  endtask

  task automatic state_errors();
    for (int code = 0; code < 6; code++) begin
      start($sformatf("lost_entry_%s", op_names[code]));
      host_enable = ~host(A);
      put(2, SHARED, host(A));
      way_state_error[2] = 1'b1;
      way_match[2] = 1'b1;
      request(OP_W'(code), R);
      run();
      require(expect_state_error && expect_targets == ~host(A) && next_state[2] == I,
              "SnpInv to every enabled host and I");
    end

    start("lost_entry_not_hit");
    put(2, EXCLUSIVE, host(A));
    way_state_error[2] = 1'b1;
    put(3, SHARED, host(B));
    way_match[3] = 1'b1;
    request(READ_SHARED, R);
    run();
    require(next_error[2], "an unread lost entry kept");

    start("lost_entry_victim");
    fill_worst();
    way_state_error = '1;
    host_enable = ~host(A);
    rotate = WAY_W'(2);
    request(READ_SHARED, R);
    run();
    require(expect_evict_broadcast && expect_evict_targets == ~host(A), "a broadcast victim");

    start("lost_entry_eviction_pass");
    put(1, EXCLUSIVE, host(A));
    way_state_error[1] = 1'b1;
    way_match[1] = 1'b1;
    op_evict = 1'b1;
    op_record_valid = 1'b1;
    op_record_way = WAY_W'(1);
    run();
  endtask

  task automatic disabled_hosts();
    start("disabled_hosts_read_own_broadcast");
    host_enable = ~(host(A) | host(C));
    host_enable[R] = 1'b1;
    if (!VECTOR) put(1, BROADCAST, '0);
    else put(1, SHARED, '1);
    way_match[1] = 1'b1;
    request(READ_OWN, R);
    run();

    start("disabled_hosts_write_no_snoop_broadcast");
    host_enable = ~host(A);
    if (!VECTOR) put(1, BROADCAST, '0);
    else put(1, SHARED, host(A) | host(B));
    way_match[1] = 1'b1;
    request(WRITE_NO_SNOOP, R);
    run();

    start("disabled_hosts_broadcast_victim");
    fill_worst();
    host_enable = ~host(A);
    request(READ_OWN, R);
    run();
    require(expect_evict_targets == ~host(A), "enabled hosts only");

    start("disabled_hosts_broadcast_eviction_pass");
    host_enable = ~host(A);
    if (!VECTOR) put(3, BROADCAST, '0);
    else begin
      put(3, SHARED, host(A));
      way_state_error[3] = 1'b1;
    end
    way_match[3] = 1'b1;
    op_evict = 1'b1;
    op_record_valid = 1'b1;
    op_record_way = WAY_W'(3);
    run();
    if (VECTOR) require(expect_targets == ~host(A), "enabled hosts only");
    else require(expect_targets == '0, "no snoop from the directory");
  endtask

  task automatic eviction_passes();
    logic [STATE_W-1:0] states[3] = '{SHARED, EXCLUSIVE, I};
    string names[3] = '{"shared", "exclusive", "miss"};
    for (int index = 0; index < 3; index++) begin
      start({"eviction_pass_", names[index]});
      fill_set();
      put(2, states[index], host(A) | host(R));
      if (states[index] == EXCLUSIVE) put(2, EXCLUSIVE, host(A));
      if (states[index] != I) way_match[2] = 1'b1;
      op_evict = 1'b1;
      op_code = OP_W'(index);
      op_record_valid = 1'b1;
      op_record_way = WAY_W'(2);
      way_recorded = '1;
      run();
    end
  endtask

  task automatic later_passes();
    for (int code = 0; code < 6; code++) begin
      start($sformatf("later_pass_%s", op_names[code]));
      fill_set();
      op_first = 1'b0;
      way_match[1] = 1'b1;
      request(OP_W'(code), A);
      run();

      start($sformatf("later_pass_%s_miss_all_recorded", op_names[code]));
      fill_set();
      way_recorded = '1;
      op_first = 1'b0;
      op_evict = code[0];
      request(OP_W'(code), A);
      run();
    end
  endtask

  // RUN
  initial begin
    random_seed();
    #1;

    every_opcode_every_state();
    pointer_overflow();
    clean_evicts();
    read_owns();
    write_no_snoops();
    broadcast_entries();
    full_sets();
    victim_priority();
    state_errors();
    disabled_hosts();
    eviction_passes();
    later_passes();

    for (int pass = 0; pass < PASSES; pass++) begin
      start("random");
      random_pass();
      case_name = random_case_name();
      run();
      count();
    end

    // coverage of the random passes
    for (int code = 0; code < 6; code++) begin
      for (int kind = 0; kind < 6; kind++) begin
        if (kind == 1 || (VECTOR && kind == 3)) continue;
        if (seen[code][kind] == 0) $fatal(1, "random passes never ran %s on entry kind %0d", op_names[code], kind);
      end
    end
    for (int rank = 0; rank < 4; rank++) begin
      if (rank > 0 && seen_victim[rank] == 0) $fatal(1, "random passes never evicted class %0d", rank);
    end
    if (seen_no_way == 0) $fatal(1, "random passes never found every way recorded");
    if (!VECTOR && seen_overflow == 0) $fatal(1, "random passes never overflowed the pointers");

    if (failures != 0) begin
      foreach (case_failures[name]) $display("FAIL case %s (%0d passes)", name, case_failures[name]);
      $fatal(1, "directory HOSTS=%0d POINTERS=%0d DIR_WAYS=%0d: %0d of %0d passes mismatched",
             HOSTS, POINTERS, DIR_WAYS, failures, checks);
    end
    $display("PASS directory HOSTS=%0d POINTERS=%0d DIR_WAYS=%0d SEED=%0d (%0d passes, %0d overflows, %0d full sets)",
             HOSTS, POINTERS, DIR_WAYS, SEED, checks, seen_overflow, seen_no_way);
    $finish;
  end

endmodule
