// Proof harness for one directory update: a legal entry and its holders stay legal and covered.
`include "dmsc_defs.vh"
module directory_proof #(
    parameter HOSTS    = 3,
    parameter POINTERS = 2,
    parameter DIR_WAYS = 2
) (
    input [`DMSC_REQ_OP_W-1:0] op_code,
    input op_first,
    input op_evict,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] op_host,
    input [HOSTS-1:0] host_enable,
    input op_record_valid,
    input [$clog2(DIR_WAYS)-1:0] op_record_way,
    input [DIR_WAYS-1:0] way_match,
    input [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] way_state,
    input [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] way_pointers,
    input [DIR_WAYS-1:0] way_state_error,
    input [DIR_WAYS-1:0] way_recorded,
    input [$clog2(DIR_WAYS)-1:0] rotate,
    input [HOSTS-1:0] holders  // hosts that may hold the line now
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam VECTOR_MODE = (POINTERS >= HOSTS);
  localparam SLOT_W = HOST_W + 1;
  localparam POINTER_W = VECTOR_MODE ? HOSTS : POINTERS * SLOT_W;
  localparam SLOTS_W = POINTERS * SLOT_W;
  localparam WAY_W = $clog2(DIR_WAYS);
  localparam STATE_W = `DMSC_DIR_STATE_W;

  // OP DECODE
  // The pipeline decodes the op of a request's first pass at P2, and so does the harness.
  localparam OPS = 1 << `DMSC_REQ_OP_W;
  localparam [OPS-1:0] FIRST_OP = 1;

  wire    [     OPS-1:0] op_request = (op_first && !op_evict) ? (FIRST_OP << op_code) : {OPS{1'b0}};

  // MATCH REDUCTION
  // The pipeline reduces the match at P2, so the harness forms the same terms from its own.
  wire                   match_found = |way_match;
  wire    [DIR_WAYS-1:0] match_lowest = way_match & (~way_match + 1'b1);
  reg     [   WAY_W-1:0] match_index;
  integer                index_way;

  always @* begin
    match_index = {WAY_W{1'b0}};
    for (index_way = DIR_WAYS - 1; index_way >= 0; index_way = index_way - 1) begin
      if (way_match[index_way]) match_index = index_way[WAY_W-1:0];
    end
  end

  wire                          write;
  wire [             WAY_W-1:0] write_way;
  wire [           STATE_W-1:0] write_state;
  wire [         POINTER_W-1:0] write_pointers;
  wire                          record_valid;
  wire [             WAY_W-1:0] record_way;
  wire                          no_way;
  wire                          requester_owner;
  wire                          state_error;
  wire [             HOSTS-1:0] snoop_targets;
  wire                          snoop_data;
  wire                          snoop_broadcast;
  wire                          evict_valid;
  wire [             WAY_W-1:0] evict_way;
  wire [             HOSTS-1:0] evict_targets;
  wire                          evict_owner;
  wire                          evict_broadcast;
  wire [          DIR_WAYS-1:0] row_write;
  wire [  DIR_WAYS*STATE_W-1:0] row_state;
  wire [DIR_WAYS*POINTER_W-1:0] row_pointers;
  wire [          DIR_WAYS-1:0] row_snoops;
  wire [          DIR_WAYS-1:0] row_probe;

  dmsc_directory #(
      .HOSTS   (HOSTS),
      .POINTERS(POINTERS),
      .DIR_WAYS(DIR_WAYS)
  ) u_dut (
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

  // ENTRY VIEW
  // Exclusive entries keep their owner in the first slot and no other slot. The host bits
  // of an empty slot are left as they were, so only valid slots are compared.
  function automatic [HOSTS-1:0] named;
    input [STATE_W-1:0] state;
    input [POINTER_W-1:0] pointers;
    input [HOSTS-1:0] enabled;
    reg [SLOTS_W-1:0] slots;
    integer slot;
    begin
      slots = {SLOTS_W{1'b0}};
      slots[POINTER_W-1:0] = pointers;
      named = {HOSTS{1'b0}};
      if (state == `DMSC_DIR_BROADCAST) begin
        named = enabled;
      end else if (state != `DMSC_DIR_I) begin
        if (VECTOR_MODE) begin
          named = pointers[HOSTS-1:0];
        end else begin
          for (slot = 0; slot < POINTERS; slot = slot + 1) begin
            if (slots[slot*SLOT_W+HOST_W]) named[slots[slot*SLOT_W+:HOST_W]] = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic legal;
    input [STATE_W-1:0] state;
    input [POINTER_W-1:0] pointers;
    reg [SLOTS_W-1:0] slots;
    reg [HOSTS-1:0] seen;
    reg [HOST_W-1:0] host;
    integer slot;
    integer count;
    begin
      slots = {SLOTS_W{1'b0}};
      slots[POINTER_W-1:0] = pointers;
      legal = 1'b1;
      count = 0;
      seen = {HOSTS{1'b0}};
      if (VECTOR_MODE) begin
        for (slot = 0; slot < HOSTS; slot = slot + 1) count = count + pointers[slot];
      end else begin
        for (slot = 0; slot < POINTERS; slot = slot + 1) begin
          host = slots[slot*SLOT_W+:HOST_W];
          if (slots[slot*SLOT_W+HOST_W]) begin
            count = count + 1;
            if ({1'b0, host} >= HOSTS || seen[host]) legal = 1'b0;
            if (state == `DMSC_DIR_EXCLUSIVE && slot != 0) legal = 1'b0;
            seen[host] = 1'b1;
          end
        end
      end
      if (state == `DMSC_DIR_I || state == `DMSC_DIR_BROADCAST) begin
        if (count != 0) legal = 1'b0;
      end else if (state == `DMSC_DIR_EXCLUSIVE) begin
        if (count != 1) legal = 1'b0;
      end else if (count == 0) begin
        legal = 1'b0;
      end
    end
  endfunction

  // CURRENT ENTRY
  reg                     hit;
  reg     [    WAY_W-1:0] hit_way;
  reg     [  STATE_W-1:0] state;
  reg     [POINTER_W-1:0] pointers;
  reg                     entries_legal;
  integer                 way;

  always @* begin
    hit = 1'b0;
    hit_way = {WAY_W{1'b0}};
    state = `DMSC_DIR_I;
    pointers = {POINTER_W{1'b0}};
    entries_legal = 1'b1;
    for (way = 0; way < DIR_WAYS; way = way + 1) begin
      if (!legal(way_state[way*STATE_W+:STATE_W], way_pointers[way*POINTER_W+:POINTER_W])) begin
        entries_legal = 1'b0;
      end
      if (way_match[way]) begin
        hit = 1'b1;
        hit_way = way[WAY_W-1:0];
        state = way_state[way*STATE_W+:STATE_W];
        pointers = way_pointers[way*POINTER_W+:POINTER_W];
      end
    end
  end

  wire [HOSTS-1:0] requester = {{(HOSTS - 1) {1'b0}}, 1'b1} << op_host;
  wire hit_error = |(way_match & way_state_error);
  wire known_op = (op_code <= `DMSC_REQ_CLEAN_EVICT);

  // A host is enabled while it holds a line, and only enabled hosts send requests.
  always @* begin
    assume ((way_match & (way_match - 1'b1)) == {DIR_WAYS{1'b0}});
    assume (entries_legal);
    assume ({1'b0, op_host} < HOSTS);
    assume ((holders & ~named(state, pointers, host_enable)) == {HOSTS{1'b0}});
    assume ((holders & ~host_enable) == {HOSTS{1'b0}});
    assume ((requester & ~host_enable) == {HOSTS{1'b0}});
  end

  // NEXT HOLDERS
  // Targets give up the line unless asked for data, and the requester gains or drops it.
  reg [HOSTS-1:0] kept;
  reg [HOSTS-1:0] next_holders;

  always @* begin
    kept = snoop_data ? holders : holders & ~snoop_targets;
    case (op_code)
      `DMSC_REQ_READ_SHARED, `DMSC_REQ_READ_OWN: next_holders = kept | requester;
      `DMSC_REQ_WRITE_BACK, `DMSC_REQ_CLEAN_EVICT: next_holders = kept & ~requester;
      default: next_holders = kept;
    endcase
  end

  wire                 served = op_first & ~op_evict & ~hit_error & known_op & ~no_way;
  wire [  STATE_W-1:0] next_state = write ? write_state : state;
  wire [POINTER_W-1:0] next_pointers = write ? write_pointers : pointers;
  wire [    HOSTS-1:0] next_named = named(next_state, next_pointers, host_enable);
  wire [    HOSTS-1:0] owner = named(`DMSC_DIR_EXCLUSIVE, next_pointers, host_enable);

  // PROPERTIES
  always @* begin
    if (served) begin
      a_next_legal : assert (legal(next_state, next_pointers));
      a_covered : assert ((next_holders & ~next_named) == {HOSTS{1'b0}});
      a_single_owner :
      assert (next_state != `DMSC_DIR_EXCLUSIVE || (next_holders & ~owner) == {HOSTS{1'b0}});
      a_hit_way : assert (!(write && hit) || write_way == hit_way);
    end
    if (!op_first || (op_evict && !hit_error)) begin
      a_quiet : assert (!write && snoop_targets == {HOSTS{1'b0}});
    end
    if (op_first && hit_error) begin
      a_error_clears : assert (write && write_state == `DMSC_DIR_I && snoop_targets == host_enable);
    end
    if (no_way) begin
      a_no_way_quiet : assert (!write);
    end
    // The row formed per way names the selected write's way and entry and nothing else.
    a_row_way :
    assert (row_write == (write ? ({{(DIR_WAYS - 1) {1'b0}}, 1'b1} << write_way) :
        {DIR_WAYS{1'b0}}));
    if (write) begin
      a_row_entry :
      assert (row_state[write_way*STATE_W+:STATE_W] == write_state &&
          row_pointers[write_way*POINTER_W+:POINTER_W] == write_pointers &&
          row_snoops[write_way] == (snoop_targets != {HOSTS{1'b0}}));
    end
    a_row_probe :
    assert ((row_probe & (row_probe - 1'b1)) == {DIR_WAYS{1'b0}} &&
        (row_probe & ~way_match) == {DIR_WAYS{1'b0}});
  end

endmodule
