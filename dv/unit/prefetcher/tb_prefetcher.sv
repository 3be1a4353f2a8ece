// Stride detector and prefetch queue against a cycle model of the port's contract.
`include "dmsc_defs.vh"

module tb_prefetcher #(
    parameter STREAMS = 8,
    parameter SLICES = 2,
    parameter SEED = 1,
    parameter RANDOM_CYCLES = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  localparam LA_W = `DMSC_LA_W;
  localparam CLASS_W = `DMSC_CLASS_W;
  localparam OP_W = `DMSC_REQ_OP_W;
  localparam SLICE_W = `DMSC_SLICE_ID_W;
  localparam REGION_W = `DMSC_PF_REGION_W;
  localparam DEGREE_W = `DMSC_PF_DEGREE_W;
  localparam DISTANCE_W = `DMSC_PF_DISTANCE_W;
  localparam DROP_W = `DMSC_PF_DROP_W;
  localparam QUEUE = `DMSC_PF_QUEUE;
  localparam AGE = `DMSC_PF_AGE;
  localparam REGION_MAX = `DMSC_PF_REGION_MAX;
  localparam REGION_LINES_LOG2 = `DMSC_PF_REGION_LINES_LOG2;
  localparam DEGREE_MAX = `DMSC_PF_DEGREE_MAX;
  localparam DISTANCE_MAX = `DMSC_PF_DISTANCE_MAX;
  localparam STRIDE_MAX = 63;
  localparam STRIDES = 8;
  localparam int STRIDE[STRIDES] = '{1, -1, 2, 5, -7, 63, -63, 64};
  localparam REGION_CODES = 3;
  localparam int REGION_CODE[REGION_CODES] = '{0, 4, 9};
  localparam int DEPTH_DISTANCE[7] = '{1, 2, 3, 4, 8, 17, 32};
  localparam CASE_ACCESS_LIMIT = 5000;  // longer strided cases are checked by the model alone

  string                  name;

  // DUT
  logic                   rst;
  logic                   prefetch_enable;
  logic                   host_enable;
  logic                   fence;
  logic  [  REGION_W-1:0] region_code;
  logic                   region_write;
  logic  [  DEGREE_W-1:0] degree;
  logic  [DISTANCE_W-1:0] distance;
  logic  [   CLASS_W-1:0] host_class;
  logic                   throttle;
  logic                   s_train_valid;
  logic  [      OP_W-1:0] s_train_op;
  logic  [      LA_W-1:0] s_train_la;
  wire   [    SLICES-1:0] m_pf_valid;
  logic  [    SLICES-1:0] m_pf_ready;
  wire   [      LA_W-1:0] m_pf_la;
  wire   [   CLASS_W-1:0] m_pf_class;
  wire                    issued;
  wire   [    DROP_W-1:0] dropped;

  dmsc_prefetcher #(
      .STREAMS(STREAMS),
      .SLICES (SLICES)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .prefetch_enable(prefetch_enable),
      .host_enable    (host_enable),
      .fence          (fence),
      .region_code    (region_code),
      .region_write   (region_write),
      .degree         (degree),
      .distance       (distance),
      .host_class     (host_class),
      .throttle       (throttle),
      .s_train_valid  (s_train_valid),
      .s_train_op     (s_train_op),
      .s_train_la     (s_train_la),
      .m_pf_valid     (m_pf_valid),
      .m_pf_ready     (m_pf_ready),
      .m_pf_la        (m_pf_la),
      .m_pf_class     (m_pf_class),
      .issued         (issued),
      .dropped        (dropped)
  );

  // ===========================================================================================
  // MODEL
  // ===========================================================================================
  // Accesses are processed one at a time in the cycle they arrive, and their candidates wait
  // two stages before the push at the edge that ends cycle t + 2. A clear empties the table
  // and both stages, so an access in flight at a clear leaves no trace.

  typedef struct {
    bit valid;
    logic [LA_W-1:0] last;
    int stride;
    int ahead;
    int asked;  // offset within the region
  } stream_t;

  typedef struct {
    logic [LA_W-1:0] la;
    bit stamped;
    logic [CLASS_W-1:0] offer_class;
    int age;
  } entry_t;

  stream_t model_stream[STREAMS];
  int model_pointer;
  entry_t model_queue[$];
  logic [LA_W-1:0] model_stage_one[$];
  logic [LA_W-1:0] model_stage_two[$];
  logic [LA_W-1:0] model_new[$];
  logic [LA_W-1:0] model_head_la;
  wire [SLICE_W-1:0] model_head_slice;

  dmsc_slice_hash #(
      .SLICES(SLICES)
  ) u_model_hash (
      .la   (model_head_la),
      .slice(model_head_slice)
  );

  // Expected outputs of the cycle
  logic [SLICES-1:0] expected_valid;
  logic [LA_W-1:0] expected_la;
  logic [CLASS_W-1:0] expected_class;
  bit expected_issued;
  int expected_dropped;

  // Statistics
  int cycle;
  longint trained;
  longint confirmed;
  longint candidates;
  longint replacements;
  longint retrains;
  longint offers_checked;
  longint issued_seen;
  longint drops_full;
  longint drops_age;
  longint drops_clear;
  longint clears;
  longint clears_in_flight;
  longint stamps_after_throttle;
  longint region_ends;
  longint distance_limited;
  longint degree_limited;
  int most_dropped;
  int hand_cases;
  int hand_candidates;

  function automatic bit enabled_now();
    return prefetch_enable && host_enable && !fence && !region_write;
  endfunction

  function automatic bit training_op(logic [OP_W-1:0] op);
    return op == `DMSC_REQ_READ_SHARED || op == `DMSC_REQ_READ_OWN || op == `DMSC_REQ_READ_ONCE;
  endfunction

  function automatic int region_bits();
    return REGION_LINES_LOG2 + int'(region_code);
  endfunction

  function automatic int offset_of(logic [LA_W-1:0] line, int bits);
    return int'(line & ((LA_W'(1) << bits) - LA_W'(1)));
  endfunction

  function automatic logic [LA_W-1:0] base_of(logic [LA_W-1:0] line, int bits);
    return (line >> bits) << bits;
  endfunction

  function automatic logic [SLICES-1:0] head_slice_bit();
    return SLICES'(1) << model_head_slice;
  endfunction

  function automatic void model_clear();
    for (int s = 0; s < STREAMS; s++) begin
      model_stream[s] = '{valid: 1'b0, last: '0, stride: 0, ahead: 0, asked: 0};
    end
    model_pointer = 0;
    model_queue.delete();
    model_stage_one.delete();
    model_stage_two.delete();
  endfunction

  // Table update and candidates of one access, into model_new
  function automatic void model_train(logic [LA_W-1:0] line);
    int bits = region_bits();
    int lines = 1 << bits;
    int offset = offset_of(line, bits);
    int match = -1;
    int hits = 0;
    int d;
    int base;
    int old_ahead;
    bit stop;
    stream_t entry;

    model_new.delete();
    trained++;
    for (int s = 0; s < STREAMS; s++) begin
      if (model_stream[s].valid && (model_stream[s].last >> bits) == (line >> bits)) begin
        match = s;
        hits++;
      end
    end
    if (hits > 1) begin
      $fatal(1, "%s: model holds %0d streams for the region of %h", name, hits, line);
    end

    // Miss
    if (match < 0) begin
      model_stream[model_pointer] = '{valid: 1'b1, last: line, stride: 0, ahead: 0, asked: 0};
      model_pointer = (model_pointer + 1) % STREAMS;
      replacements++;
      return;
    end

    // Hit
    entry = model_stream[match];
    d = offset - offset_of(entry.last, bits);
    if (d == 0) return;
    if (entry.stride == 0 || d != entry.stride) begin
      entry.stride = (d >= -STRIDE_MAX && d <= STRIDE_MAX) ? d : 0;
      entry.ahead = 0;
      entry.last = line;
      model_stream[match] = entry;
      retrains++;
      return;
    end
    confirmed++;
    if (entry.ahead > 0) entry.ahead--;
    entry.last = line;

    // Candidates, a prefix of at most degree
    base = (entry.ahead > 0) ? entry.asked : offset;
    old_ahead = entry.ahead;
    stop = 1'b0;
    for (int j = 0; j < DEGREE_MAX && !stop; j++) begin
      int candidate = base + (j + 1) * entry.stride;
      if (j >= int'(degree)) begin
        stop = 1'b1;
        degree_limited++;
      end else if (old_ahead + j + 1 > int'(distance)) begin
        stop = 1'b1;
        distance_limited++;
      end else if (candidate < 0 || candidate >= lines) begin
        stop = 1'b1;
        region_ends++;
      end else begin
        model_new.push_back(base_of(line, bits) | LA_W'(candidate));
        entry.asked = candidate;
        entry.ahead++;
      end
    end
    model_stream[match] = entry;
    candidates += longint'(model_new.size());

    // Self-checks of the model against the stream rules
    if (entry.ahead > DISTANCE_MAX || (entry.ahead > 0 &&
        entry.asked != offset + entry.ahead * entry.stride)) begin
      $fatal(1, "%s: model stream %0d ahead %0d asked %0d from offset %0d stride %0d", name, match,
             entry.ahead, entry.asked, offset, entry.stride);
    end
    foreach (model_new[k]) begin
      int steps = (offset_of(model_new[k], bits) - offset) / entry.stride;
      if (base_of(
              model_new[k], bits
          ) != base_of(
              line, bits
          ) || model_new[k] == line || offset_of(
              model_new[k], bits
          ) != offset + steps * entry.stride || steps < 1 || steps > int'(distance)) begin
        $fatal(1, "%s: model asks for %h after %h with stride %0d", name, model_new[k], line,
               entry.stride);
      end
    end
  endfunction

  // Outputs of the cycle from the state at its start and its inputs, then the state at its end
  function automatic void model_cycle();
    bit have_head;
    bit offered;
    bit taken;
    int room;

    expected_valid = '0;
    expected_la = '0;
    expected_class = '0;
    expected_issued = 1'b0;
    expected_dropped = 0;
    if (rst) begin
      model_clear();
      model_head_la = '0;
      return;
    end

    have_head = model_queue.size() > 0;
    offered   = enabled_now() && !throttle && have_head;
    // An offer that stops ends, and the next offer of the same head takes the class anew.
    if (have_head && !offered) model_queue[0].stamped = 1'b0;
    if (offered) begin
      if (!model_queue[0].stamped) begin
        if (model_queue[0].age > 0) stamps_after_throttle++;
        model_queue[0].stamped = 1'b1;
        model_queue[0].offer_class = host_class;
      end
      expected_valid = head_slice_bit();
      expected_la = model_queue[0].la;
      expected_class = model_queue[0].offer_class;
    end

    // Clear
    if (!enabled_now()) begin
      expected_dropped = model_queue.size();
      if (model_stage_one.size() > 0 || model_stage_two.size() > 0) clears_in_flight++;
      clears++;
      drops_clear += longint'(model_queue.size());
      model_clear();
      model_head_la = '0;
      return;
    end

    // Head
    taken = offered && (m_pf_ready & head_slice_bit()) != '0;
    room  = QUEUE - model_queue.size();
    if (have_head) model_queue[0].age++;
    if (taken) begin
      expected_issued = 1'b1;
      model_queue.pop_front();
    end else if (have_head && model_queue[0].age == AGE) begin
      expected_dropped++;
      drops_age++;
      model_queue.pop_front();
    end

    // Push of the access from two cycles back
    foreach (model_stage_two[k]) begin
      if (k < room) begin
        entry_t entry;
        entry.la = model_stage_two[k];
        entry.stamped = 1'b0;
        entry.offer_class = '0;
        entry.age = 0;
        model_queue.push_back(entry);
      end else begin
        expected_dropped++;
        drops_full++;
      end
    end

    // Training
    model_stage_two = model_stage_one;
    model_stage_one.delete();
    if (s_train_valid && training_op(s_train_op)) begin
      model_train(s_train_la);
      model_stage_one = model_new;
    end
    model_head_la = (model_queue.size() > 0) ? model_queue[0].la : '0;
  endfunction

  function automatic bit model_idle();
    return model_queue.size() == 0 && model_stage_one.size() == 0 && model_stage_two.size() == 0;
  endfunction

  // ===========================================================================================
  // CHECKS
  // ===========================================================================================
  bit seen_valid;
  bit seen_issued;
  int seen_dropped;
  logic [CLASS_W-1:0] seen_class;
  longint case_issued;
  longint case_dropped;
  bit have_last;
  logic [LA_W-1:0] last_line;

  function automatic string inputs_text();
    return $sformatf(
        "rst %b enables %b%b fence %b region %0d write %b degree %0d distance %0d class %0d throttle %b train %b op %0d la %h ready %b",
        rst,
        prefetch_enable,
        host_enable,
        fence,
        region_code,
        region_write,
        degree,
        distance,
        host_class,
        throttle,
        s_train_valid,
        s_train_op,
        s_train_la,
        m_pf_ready
    );
  endfunction

  task automatic mismatch(string what, string seen, string expected);
    $fatal(1, "%s: cycle %0d %s %s, expected %s (%s; queue %0d)", name, cycle, what, seen,
           expected, inputs_text(), model_queue.size());
  endtask

  task automatic check_outputs();
    model_cycle();
    seen_valid   = |m_pf_valid;
    seen_issued  = issued;
    seen_dropped = int'(dropped);
    seen_class   = m_pf_class;
    case_issued += longint'(expected_issued);
    case_dropped += longint'(expected_dropped);
    if (rst) return;
    if (m_pf_valid !== expected_valid) begin
      mismatch("m_pf_valid", $sformatf("%b", m_pf_valid), $sformatf("%b", expected_valid));
    end
    if (expected_valid != '0) begin
      if (m_pf_la !== expected_la) begin
        mismatch("m_pf_la", $sformatf("%h", m_pf_la), $sformatf("%h", expected_la));
      end
      if (m_pf_class !== expected_class) begin
        mismatch("m_pf_class", $sformatf("%0d", m_pf_class), $sformatf("%0d", expected_class));
      end
      offers_checked++;
    end
    if (issued !== expected_issued) begin
      mismatch("issued", $sformatf("%b", issued), $sformatf("%b", expected_issued));
    end
    if (dropped !== DROP_W'(expected_dropped)) begin
      mismatch("dropped", $sformatf("%0d", dropped), $sformatf("%0d", expected_dropped));
    end
    if (expected_issued) issued_seen++;
    if (expected_dropped > most_dropped) most_dropped = expected_dropped;
  endtask

  // ===========================================================================================
  // CYCLE
  // ===========================================================================================
  // Inputs change one time unit after the clock edge and outputs are compared at the falling
  // edge. The router's ready is first driven the other way, so that an offer that follows it
  // within the cycle is caught.
  int ready_percent;
  int ready_age;  // when nonzero, take only a head in this cycle of its age
  int throttle_percent;
  int class_percent;

  task automatic step();
    bit offered;
    logic [SLICES-1:0] ready;
    logic [SLICES-1:0] valid_before;
    if (random_chance(class_percent)) host_class = CLASS_W'(random_word());
    if (random_chance(throttle_percent)) throttle = !throttle;
    offered = !rst && enabled_now() && !throttle && model_queue.size() > 0;
    ready   = '0;
    if (offered) begin
      bit take;
      take = (ready_age > 0) ? (model_queue[0].age + 1 == ready_age) : random_chance(ready_percent);
      if (take) ready = head_slice_bit();
      m_pf_ready = ready ^ head_slice_bit();
    end else begin
      m_pf_ready = '0;
    end
    #1;
    valid_before = m_pf_valid;
    m_pf_ready   = ready;
    @(negedge clk);
    if (!rst && m_pf_valid !== valid_before) begin
      mismatch("m_pf_valid follows m_pf_ready", $sformatf("%b", m_pf_valid), $sformatf(
               "%b", valid_before));
    end
    check_outputs();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // ===========================================================================================
  // STIMULUS
  // ===========================================================================================
  function automatic logic [OP_W-1:0] random_training_op();
    case (random_below(
        3
    ))
      0: return `DMSC_REQ_READ_SHARED;
      1: return `DMSC_REQ_READ_OWN;
      default: return `DMSC_REQ_READ_ONCE;
    endcase
  endfunction

  function automatic logic [OP_W-1:0] random_other_op();
    case (random_below(
        5
    ))
      0: return `DMSC_REQ_WRITE_NO_SNOOP;
      1: return `DMSC_REQ_WRITE_BACK;
      2: return `DMSC_REQ_CLEAN_EVICT;
      3: return OP_W'(6);
      default: return OP_W'(7);
    endcase
  endfunction

  function automatic logic [LA_W-1:0] random_line();
    return {10'(random_word()), random_word()};
  endfunction

  // Training input with no access, carrying values that must be ignored
  task automatic idle_train();
    s_train_valid = 1'b0;
    s_train_op = random_training_op();
    s_train_la = random_line();
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      idle_train();
      step();
    end
  endtask

  task automatic access (logic [OP_W-1:0] op, logic [LA_W-1:0] line);
    s_train_valid = 1'b1;
    s_train_op = op;
    s_train_la = line;
    step();
    idle_train();
  endtask

  task automatic quiet_router();
    ready_percent = 100;
    ready_age = 0;
    throttle_percent = 0;
    throttle = 1'b0;
    class_percent = 5;
  endtask

  // One cycle with the prefetch enable off, which empties the table and queue
  task automatic clear_port();
    prefetch_enable = 1'b0;
    idle(1);
    prefetch_enable = 1'b1;
  endtask

  // A new region code is written with its pulse, and reaches the port in the pulse's cycle or
  // the next, as the register may present it.
  task automatic set_region(int code);
    if (int'(region_code) == code) return;
    region_write = 1'b1;
    if (random_chance(50)) begin
      region_code = REGION_W'(code);
      idle(1);
      region_write = 1'b0;
    end else begin
      idle(1);
      region_write = 1'b0;
      region_code  = REGION_W'(code);
    end
  endtask

  task automatic set_depth(logic [DEGREE_W-1:0] new_degree, logic [DISTANCE_W-1:0] new_distance);
    degree   = new_degree;
    distance = new_distance;
  endtask

  task automatic random_depth();
    set_depth(DEGREE_W'(1 + random_below(DEGREE_MAX)), DISTANCE_W'(1 + random_below(DISTANCE_MAX)));
  endtask

  // Run until the queue and the training stages are empty, as aging must do within a bound.
  task automatic drain();
    int waited = 0;
    while (!model_idle()) begin
      if (waited > 3 + QUEUE * AGE)
        $fatal(1, "%s: queue not drained after %0d cycles", name, waited);
      idle(1);
      waited++;
    end
    idle(2);
  endtask


  // HAND COUNTS
  // A strided stream in an otherwise quiet table asks for every line of its progression from
  // the fourth access on in each region, once it has run to its region's end. The count is
  // formed here apart from the model and compared with what the port issued and dropped.
  function automatic int hand_count(logic [LA_W-1:0] start, int stride, int accesses, int code);
    int bits = REGION_LINES_LOG2 + code;
    int group = 0;
    int total = 0;
    logic [LA_W-1:0] line;
    logic [LA_W-1:0] previous;
    if (stride > STRIDE_MAX || stride < -STRIDE_MAX) return 0;
    previous = start;
    for (int k = 0; k < accesses; k++) begin
      line = start + LA_W'(longint'(k) * longint'(stride));
      if (k > 0 && (line >> bits) != (previous >> bits)) begin
        if (group > 3) total += group - 3;
        group = 0;
      end
      group++;
      previous = line;
    end
    line = start + LA_W'(longint'(accesses) * longint'(stride));
    if ((line >> bits) == (previous >> bits)) return -1;
    if (group > 3) total += group - 3;
    return total;
  endfunction

  task automatic begin_case();
    case_issued  = 0;
    case_dropped = 0;
    have_last    = 1'b0;
  endtask

  task automatic end_case(string what, int expected);
    drain();
    if (expected >= 0) begin
      if (case_issued + case_dropped != longint'(expected)) begin
        $fatal(1, "%s: %s gave %0d issued and %0d dropped, %0d candidates expected", name, what,
               case_issued, case_dropped, expected);
      end
      hand_cases++;
      hand_candidates += expected;
    end
  endtask

  // Accesses of a strided case, with idle cycles, other opcodes, repeats of the last line and
  // changes of degree and distance between them, none of which changes the hand count.
  int gap_percent;
  int noise_percent;
  int depth_percent;
  task automatic case_access(logic [LA_W-1:0] line);
    while (random_chance(
        gap_percent
    ) || random_chance(
        noise_percent
    )) begin
      if (random_chance(noise_percent)) begin
        access (random_other_op(), random_chance(50) ? line : line ^ LA_W'(random_below(4096)));
      end else if (have_last && random_chance(noise_percent)) begin
        access (random_training_op(), last_line);
      end else begin
        idle(1);
      end
    end
    if (random_chance(depth_percent)) random_depth();
    access (random_training_op(), line);
    last_line = line;
    have_last = 1'b1;
  endtask

  function automatic logic [LA_W-1:0] random_region_base(int bits);
    longint regions = longint'(1) << (LA_W - bits);
    return LA_W'((1 + (longint'(random_word()) % (regions - 2))) << bits);
  endfunction

  // One stream that crosses a region end, ascending or descending, and runs to the end of the
  // next region where that is short enough for a hand count.
  task automatic stride_case(int stride, int code);
    int bits = REGION_LINES_LOG2 + code;
    longint lines = longint'(1) << bits;
    longint magnitude = (stride < 0) ? -longint'(stride) : longint'(stride);
    logic [LA_W-1:0] lower_base;
    longint start_offset;
    longint accesses;
    longint lower_accesses;
    logic [LA_W-1:0] start;

    set_region(code);
    clear_port();
    begin_case();
    lower_base = random_region_base(bits);
    if (magnitude >= lines) begin
      start = lower_base + LA_W'(random_below(int'(lines)));
      accesses = 40;
    end else begin
      lower_accesses = lines / magnitude;
      if ((2 * lines) / magnitude > CASE_ACCESS_LIMIT && lower_accesses > 150) lower_accesses = 150;
      start_offset = longint'(random_below(int'(lower_accesses))) * magnitude +
          longint'(random_below(int'(magnitude)));
      if (stride > 0) begin
        start = lower_base + LA_W'(lines - 1 - start_offset);
        accesses = (lines + start_offset) / magnitude + 1;
      end else begin
        start = lower_base + LA_W'(lines + start_offset);
        accesses = (lines + start_offset) / magnitude + 1;
      end
      if (accesses > CASE_ACCESS_LIMIT) accesses = 200 + longint'(random_below(400));
    end
    for (longint k = 0; k < accesses; k++) begin
      case_access(start + LA_W'(k * longint'(stride)));
    end
    end_case($sformatf("stride %0d region %0d from %h", stride, code, start), hand_count(
             start, stride, int'(accesses), code));
  endtask

  // Streams interleaved, each in its own region and running to that region's end. With more
  // streams than entries, taken in turn, every access replaces an entry and none confirms.
  task automatic interleaved_case(int streams, int code, bit in_turn);
    int bits = REGION_LINES_LOG2 + code;
    int lines = 1 << bits;
    logic [LA_W-1:0] next_line[$];
    int stride[$];
    int left[$];
    int expected = 0;
    int length = 6 + random_below(30);
    int remaining = 0;
    int turn = 0;

    set_region(code);
    clear_port();
    begin_case();
    for (int s = 0; s < streams; s++) begin
      int magnitude = 1 + random_below(random_chance(50) ? 8 : STRIDE_MAX);
      int count = length;
      int tail;
      int start_offset;
      logic [LA_W-1:0] base;
      if (in_turn && magnitude > (lines - 1) / (length - 1)) magnitude = (lines - 1) / (length - 1);
      tail = random_below(magnitude);
      if (!in_turn && (lines - 1 - tail) / magnitude + 1 < count) begin
        count = (lines - 1 - tail) / magnitude + 1;
      end
      if ((count - 1) * magnitude + tail > lines - 1) tail = lines - 1 - (count - 1) * magnitude;
      base = (LA_W'(s + 1) << (bits + 20)) | (LA_W'(random_word() & 32'hf_ffff) << bits);
      if (random_chance(50)) begin
        start_offset = lines - 1 - tail - (count - 1) * magnitude;
        stride.push_back(magnitude);
      end else begin
        start_offset = tail + (count - 1) * magnitude;
        stride.push_back(-magnitude);
      end
      next_line.push_back(base + LA_W'(start_offset));
      left.push_back(count);
      remaining += count;
      expected += (count > 3) ? count - 3 : 0;
    end
    if (streams > STREAMS) expected = in_turn ? 0 : -1;

    while (remaining > 0) begin
      int s;
      if (in_turn) begin
        s = turn;
        turn = (turn + 1) % streams;
      end else begin
        s = random_below(streams);
        while (left[s] == 0) s = (s + 1) % streams;
      end
      case_access(next_line[s]);
      next_line[s] = next_line[s] + LA_W'(stride[s]);
      left[s]--;
      remaining--;
    end
    end_case($sformatf("%0d streams in region %0d", streams, code), expected);
  endtask

  // A stream confirmed at its third access, to watch one candidate at the queue head
  task automatic single_candidate(logic [LA_W-1:0] start);
    set_region(0);
    clear_port();
    begin_case();
    set_depth(DEGREE_W'(1), DISTANCE_W'(1));
    access (`DMSC_REQ_READ_SHARED, start);
    access (`DMSC_REQ_READ_SHARED, start + 1);
    access (`DMSC_REQ_READ_SHARED, start + 2);
  endtask

  // The head leaves in its 16th cycle, counted from the cycle after its push at t + 2, whether
  // taken in that cycle or dropped, and however long it was throttled.
  task automatic age_case(int throttled, bit take_last);
    int drop_at = 0;
    int issue_at = 0;
    int offered_cycles = 0;
    quiet_router();
    ready_percent = 0;
    ready_age = take_last ? AGE : 0;
    single_candidate(random_region_base(REGION_LINES_LOG2) + LA_W'(random_below(40)));
    for (int index = 1; index <= AGE + 10; index++) begin
      throttle = index >= 3 && index < 3 + throttled;
      idle(1);
      if (seen_valid) offered_cycles++;
      if (seen_dropped != 0) begin
        if (drop_at != 0 || seen_dropped != 1) $fatal(1, "%s: age case dropped twice", name);
        drop_at = index;
      end
      if (seen_issued) issue_at = index;
    end
    throttle  = 1'b0;
    ready_age = 0;
    if (take_last ? (issue_at != AGE + 2 || drop_at != 0) : (drop_at != AGE + 2 || issue_at != 0))
    begin
      $fatal(1,
             "%s: head throttled %0d cycles left with issue at %0d and drop at %0d, expected %0d",
             name, throttled, issue_at, drop_at, AGE + 2);
    end
    if (offered_cycles != AGE - throttled) begin
      $fatal(1, "%s: head throttled %0d cycles offered in %0d", name, throttled, offered_cycles);
    end
    end_case("age", 1);
  endtask

  // The offer carries the class of its first cycle after the throttle falls.
  task automatic class_case();
    logic [CLASS_W-1:0] first_class;
    quiet_router();
    ready_percent = 0;
    class_percent = 0;
    single_candidate(random_region_base(REGION_LINES_LOG2) + LA_W'(random_below(40)));
    throttle = 1'b1;
    for (int index = 0; index < 8; index++) begin
      host_class = CLASS_W'(random_word());
      idle(1);
    end
    throttle = 1'b0;
    first_class = CLASS_W'(random_word());
    host_class = first_class;
    idle(1);
    while (seen_valid) begin
      if (seen_class !== first_class) begin
        $fatal(1, "%s: offer class %0d, first offered with %0d", name, seen_class, first_class);
      end
      host_class = CLASS_W'(random_word());
      idle(1);
    end
    end_case("class", 1);
    quiet_router();
  endtask

  // A clear of each kind in a back-to-back stream, timed against one access: in its own cycle,
  // while it is in the training stages, and after its push.
  task automatic clear_case(int kind, int delay, int length);
    int at = 4 + random_below(6);
    int stride = random_chance(50) ? 1 : -3;
    logic [LA_W-1:0] line;
    set_region(random_chance(50) ? 0 : 4);
    clear_port();
    set_depth(DEGREE_W'(1 + random_below(DEGREE_MAX)), DISTANCE_W'(4 + random_below(8)));
    line = random_region_base(REGION_LINES_LOG2 + REGION_MAX) + LA_W'(200 + random_below(100));
    for (int index = 0; index < at + delay + length + 8; index++) begin
      bit active = index >= at + delay && index < at + delay + length;
      case (kind)
        0: fence = active;
        1: host_enable = !active;
        2: prefetch_enable = !active;
        default: region_write = active;
      endcase
      if (kind == 4 && index == at + delay) region_code = region_code ^ REGION_W'(1);
      access (random_training_op(), line);
      line = line + LA_W'(stride);
    end
    drain();
  endtask

  // Reset in traffic, with an access in the first cycle after it
  task automatic reset_case();
    logic [LA_W-1:0] line = random_region_base(REGION_LINES_LOG2 + REGION_MAX);
    int length = 1 + random_below(3);
    clear_port();
    set_depth(DEGREE_W'(4), DISTANCE_W'(16));
    for (int index = 0; index < 30 + length; index++) begin
      rst = index >= 20 && index < 20 + length;
      access (random_training_op(), line);
      line = line + LA_W'(1);
    end
    drain();
  endtask

  // Uniform random lines should confirm almost no stream.
  task automatic uniform_case(int code, int bits, int accesses);
    longint made = candidates;
    set_region(code);
    clear_port();
    set_depth(DEGREE_W'(DEGREE_MAX), DISTANCE_W'(DISTANCE_MAX));
    for (int index = 0; index < accesses; index++) begin
      logic [LA_W-1:0] line = random_line();
      access (random_training_op(), line & ((LA_W'(1) << bits) - LA_W'(1)));
    end
    drain();
    made = candidates - made;
    $display(
        "%s: uniform random lines over 2^%0d lines with region code %0d give %0d candidates per 1000 accesses (%0d of %0d)",
        name, bits, code, (made * 1000) / longint'(accesses), made, accesses);
    if (made * 100 >= longint'(accesses)) begin
      $fatal(1, "%s: %0d candidates from %0d uniform random accesses", name, made, accesses);
    end
  endtask

  // RANDOM TRAFFIC
  // Streams of every listed stride and random ones, over region changes, clears, resets,
  // throttles and random takes, with other opcodes, repeats and random lines between them.
  logic [LA_W-1:0] pool_line[$];
  int pool_stride[$];

  function automatic int random_stride();
    if (random_chance(60)) return STRIDE[random_below(STRIDES)];
    return (1 + random_below(STRIDE_MAX)) * (random_chance(50) ? 1 : -1);
  endfunction

  task automatic random_phase(int cycles);
    int streams = 1 + random_below(STREAMS + 2);
    int access_percent = random_chance(50) ? 100 : 40 + random_below(60);
    int clear_percent = random_below(3);
    pool_line.delete();
    pool_stride.delete();
    for (int s = 0; s < streams; s++) begin
      pool_line.push_back(random_line());
      pool_stride.push_back(random_stride());
    end
    ready_percent = random_chance(20) ? 0 : random_below(101);
    throttle_percent = random_chance(50) ? 0 : random_below(10);
    class_percent = random_below(20);
    for (int index = 0; index < cycles; index++) begin
      int s = random_below(streams);
      int choice = random_below(100);

      // Configuration and clears
      if (random_chance(5)) random_depth();
      region_write = 1'b0;
      fence = 1'b0;
      host_enable = 1'b1;
      prefetch_enable = 1'b1;
      rst = 1'b0;
      if (random_chance(clear_percent)) begin
        case (random_below(
            5
        ))
          0: fence = 1'b1;
          1: host_enable = 1'b0;
          2: prefetch_enable = 1'b0;
          3: region_write = 1'b1;
          default: begin
            region_write = 1'b1;
            region_code  = REGION_W'(random_below(REGION_MAX + 1));
          end
        endcase
      end else if (random_chance(1) && random_chance(10)) begin
        rst = 1'b1;
      end
      if (random_chance(2)) pool_stride[s] = random_stride();

      // Training input
      if (!random_chance(access_percent)) begin
        idle_train();
        step();
      end else if (choice < 75) begin
        access (random_training_op(), pool_line[s]);
        pool_line[s] = pool_line[s] + LA_W'(pool_stride[s]);
      end else if (choice < 85) begin
        access (random_other_op(), random_chance(50) ? pool_line[s] : random_line());
      end else if (choice < 92) begin
        access (random_training_op(), pool_line[s] - LA_W'(pool_stride[s]));
      end else begin
        access (random_training_op(), random_line());
      end
    end
    region_write = 1'b0;
    fence = 1'b0;
    host_enable = 1'b1;
    prefetch_enable = 1'b1;
    rst = 1'b0;
    quiet_router();
    drain();
  endtask

  // ===========================================================================================
  // SEQUENCE
  // ===========================================================================================
  initial begin
    done = 1'b0;
    name = $sformatf("tb_prefetcher %0dx%0d", STREAMS, SLICES);
    random_seed();
    cycle = 0;
    trained = 0;
    confirmed = 0;
    candidates = 0;
    replacements = 0;
    retrains = 0;
    offers_checked = 0;
    issued_seen = 0;
    drops_full = 0;
    drops_age = 0;
    drops_clear = 0;
    clears = 0;
    clears_in_flight = 0;
    stamps_after_throttle = 0;
    region_ends = 0;
    distance_limited = 0;
    degree_limited = 0;
    most_dropped = 0;
    hand_cases = 0;
    hand_candidates = 0;
    gap_percent = 0;
    noise_percent = 0;
    depth_percent = 0;
    have_last = 1'b0;
    last_line = '0;
    model_head_la = '0;
    model_clear();
    quiet_router();
    host_class = '0;
    prefetch_enable = 1'b1;
    host_enable = 1'b1;
    fence = 1'b0;
    region_code = '0;
    region_write = 1'b0;
    set_depth(DEGREE_W'(DEGREE_MAX), DISTANCE_W'(16));
    m_pf_ready = '0;
    idle_train();

    rst = 1'b1;
    idle(3);
    rst = 1'b0;

    // Accesses from the first cycle after reset
    for (int k = 0; k < 8; k++) access (`DMSC_REQ_READ_SHARED, LA_W'(64'h1234_0000 + k));
    drain();

    // Each stride in each region size, back to back, then with gaps, noise, depth changes and a
    // router that takes at random, then with a router that never takes
    for (int pass = 0; pass < 3; pass++) begin
      for (int stride_index = 0; stride_index < STRIDES; stride_index++) begin
        for (int code_index = 0; code_index < REGION_CODES; code_index++) begin
          quiet_router();
          gap_percent   = 0;
          noise_percent = 0;
          depth_percent = 0;
          set_depth(DEGREE_W'(DEGREE_MAX), DISTANCE_W'(16));
          if (pass == 1) begin
            gap_percent = 20;
            noise_percent = 15;
            depth_percent = 10;
            ready_percent = 30 + random_below(70);
            throttle_percent = 5;
            random_depth();
          end else if (pass == 2) begin
            ready_percent = 0;
            random_depth();
          end
          stride_case(STRIDE[stride_index], REGION_CODE[code_index]);
        end
      end
    end

    // Degree against distance, distance below degree included
    quiet_router();
    gap_percent   = 0;
    noise_percent = 0;
    depth_percent = 0;
    for (int new_degree = 1; new_degree <= DEGREE_MAX; new_degree++) begin
      for (int distance_index = 0; distance_index < 7; distance_index++) begin
        set_depth(DEGREE_W'(new_degree), DISTANCE_W'(DEPTH_DISTANCE[distance_index]));
        ready_percent = random_chance(50) ? 100 : random_below(100);
        stride_case(STRIDE[random_below(STRIDES-1)], REGION_CODE[random_below(2)]);
      end
    end

    // Interleaved streams, in turn and in random order
    for (int round = 0; round < 4; round++) begin
      quiet_router();
      noise_percent = (round % 2) * 10;
      depth_percent = (round % 2) * 10;
      set_depth(DEGREE_W'(1 + random_below(DEGREE_MAX)), DISTANCE_W'(1 + random_below(DISTANCE_MAX
                )));
      interleaved_case(2, REGION_CODE[round%REGION_CODES], 1'b1);
      interleaved_case(3, REGION_CODE[round%REGION_CODES], 1'b1);
      interleaved_case(2, REGION_CODE[round%REGION_CODES], 1'b0);
      interleaved_case(3, REGION_CODE[round%REGION_CODES], 1'b0);
      interleaved_case(STREAMS + 1, REGION_CODE[round%REGION_CODES], 1'b1);
      interleaved_case(STREAMS + 2, REGION_CODE[round%REGION_CODES], 1'b1);
      interleaved_case(STREAMS + 2, REGION_CODE[round%REGION_CODES], 1'b0);
      if (STREAMS > 3) interleaved_case(STREAMS, REGION_CODE[round%REGION_CODES], 1'b0);
    end
    noise_percent = 0;
    depth_percent = 0;

    // Head age, taken in its last cycle, throttled, and the class of the first offer
    age_case(0, 1'b0);
    age_case(0, 1'b1);
    age_case(5, 1'b0);
    age_case(AGE, 1'b0);
    class_case();

    // Clears of every kind around an access in flight, and reset
    quiet_router();
    for (int kind = 0; kind < 5; kind++) begin
      for (int delay = 0; delay < 5; delay++) begin
        clear_case(kind, delay, 1 + random_below(2));
      end
    end
    for (int round = 0; round < 4; round++) reset_case();

    // Uniform random lines
    uniform_case(0, LA_W, 2000);
    uniform_case(REGION_MAX, 26, 2000);

    // Random traffic
    for (int phase = 0; phase < 20; phase++) random_phase(RANDOM_CYCLES / 20);

    if (offers_checked < 2000 || issued_seen < 1000 || drops_full == 0 || drops_age == 0 ||
        drops_clear == 0 || clears_in_flight == 0 || stamps_after_throttle == 0 ||
        hand_cases < 60 || region_ends == 0 || distance_limited == 0 || degree_limited == 0 ||
        replacements <= STREAMS || most_dropped < 4) begin
      $fatal(
          1,
          "%s: too little checked (%0d offers, %0d issued, drops %0d/%0d/%0d, %0d clears in flight, %0d late stamps, %0d hand cases, limits %0d/%0d/%0d, %0d replacements, %0d at most dropped)",
          name, offers_checked, issued_seen, drops_full, drops_age, drops_clear, clears_in_flight,
          stamps_after_throttle, hand_cases, region_ends, distance_limited, degree_limited,
          replacements, most_dropped);
    end
    $display(
        "PASS prefetcher STREAMS=%0d SLICES=%0d (%0d cycles, %0d accesses trained, %0d confirmed, %0d candidates, %0d offers checked, %0d issued, %0d dropped full, %0d aged, %0d cleared, %0d hand cases of %0d candidates)",
        STREAMS, SLICES, cycle, trained, confirmed, candidates, offers_checked, issued_seen,
        drops_full, drops_age, drops_clear, hand_cases, hand_candidates);
    done = 1'b1;
  end

endmodule
