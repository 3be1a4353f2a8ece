// Directory decision of one pass: entry lookup, next entry, snoop targets and victim choice.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_directory #(
    parameter HOSTS    = `DMSC_CFG_HOSTS,
    parameter POINTERS = `DMSC_CFG_POINTERS,
    parameter DIR_WAYS = `DMSC_CFG_DIR_WAYS
) (
    // OPERATION
    // The first pass of a request, not an eviction's, sets the bit of its op in op_request.
    input                                         op_first,
    /* verilator lint_off UNUSEDSIGNAL */
    input [            (1 << `DMSC_REQ_OP_W)-1:0] op_request,       // a prefetch takes no case
    /* verilator lint_on UNUSEDSIGNAL */
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] op_host,
    input [                            HOSTS-1:0] host_enable,
    input                                         op_record_valid,
    input [                 $clog2(DIR_WAYS)-1:0] op_record_way,

    // SET CONTENTS, DECODED AT P2
    // The match arrives reduced to its hit, lowest way and index, which keeps P3 short.
    input match_found,
    input [DIR_WAYS-1:0] match_lowest,
    input [$clog2(DIR_WAYS)-1:0] match_index,
    input [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] way_state,
    input [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] way_pointers,
    input [DIR_WAYS-1:0] way_state_error,
    input [DIR_WAYS-1:0] way_recorded,
    input [$clog2(DIR_WAYS)-1:0] rotate,

    // NEXT ENTRY
    output write,
    output [$clog2(DIR_WAYS)-1:0] write_way,
    output [`DMSC_DIR_STATE_W-1:0] write_state,
    output [((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] write_pointers,
    output record_valid,
    output [$clog2(DIR_WAYS)-1:0] record_way,
    output no_way,

    // NEXT ENTRY BY WAY
    output [DIR_WAYS-1:0] row_write,
    output [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] row_state,
    output [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] row_pointers,
    output [DIR_WAYS-1:0] row_snoops,
    output [DIR_WAYS-1:0] row_probe,

    // REQUESTER VIEW
    output requester_owner,
    output state_error,

    // SNOOPS OF THE REQUEST
    output [HOSTS-1:0] snoop_targets,
    output             snoop_data,
    output             snoop_broadcast,

    // DIRECTORY EVICTION
    output                        evict_valid,
    output [$clog2(DIR_WAYS)-1:0] evict_way,
    output [           HOSTS-1:0] evict_targets,
    output                        evict_owner,
    output                        evict_broadcast
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam VECTOR_MODE = (POINTERS >= HOSTS);
  localparam SLOT_W = HOST_W + 1;
  localparam POINTER_W = VECTOR_MODE ? HOSTS : POINTERS * SLOT_W;
  localparam WAY_W = $clog2(DIR_WAYS);
  localparam STATE_W = `DMSC_DIR_STATE_W;

  // POINTER FIELD HELPERS
  // Pointer mode keeps POINTERS slots of {valid, host}. Vector mode keeps a bit per host, and
  // its field is handled through a copy padded to both widths so either mode elaborates.
  localparam PAD_W = POINTER_W + HOSTS;

  function [HOSTS-1:0] host_bit;
    input [HOST_W-1:0] host;
    begin
      host_bit = {{(HOSTS - 1) {1'b0}}, 1'b1} << host;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function [HOSTS-1:0] as_vector;
    input [POINTER_W-1:0] pointers;
    reg [PAD_W-1:0] padded;
    begin
      padded    = {{HOSTS{1'b0}}, pointers};
      as_vector = padded[HOSTS-1:0];
    end
  endfunction

  function [POINTER_W-1:0] from_vector;
    input [HOSTS-1:0] vector;
    reg [PAD_W-1:0] padded;
    begin
      padded      = {{POINTER_W{1'b0}}, vector};
      from_vector = padded[POINTER_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [HOSTS-1:0] expand;
    input [POINTER_W-1:0] pointers;
    integer slot;
    reg [HOST_W:0] entry;
    begin
      if (VECTOR_MODE) begin
        expand = as_vector(pointers);
      end else begin
        expand = {HOSTS{1'b0}};
        for (slot = 0; slot < POINTERS; slot = slot + 1) begin
          entry = pointers[slot*SLOT_W+:SLOT_W];
          if (entry[HOST_W]) expand = expand | host_bit(entry[HOST_W-1:0]);
        end
      end
    end
  endfunction

  function [POINTER_W-1:0] single;
    input [HOST_W-1:0] host;
    begin
      if (VECTOR_MODE) begin
        single = from_vector(host_bit(host));
      end else begin
        single = {POINTER_W{1'b0}};
        single[SLOT_W-1:0] = {1'b1, host};
      end
    end
  endfunction

  function [POINTER_W-1:0] remove;
    input [POINTER_W-1:0] pointers;
    input [HOST_W-1:0] host;
    integer slot;
    begin
      if (VECTOR_MODE) begin
        remove = from_vector(as_vector(pointers) & ~host_bit(host));
      end else begin
        remove = pointers;
        for (slot = 0; slot < POINTERS; slot = slot + 1) begin
          if (pointers[slot*SLOT_W+:SLOT_W] == {1'b1, host}) begin
            remove[slot*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
          end
        end
      end
    end
  endfunction

  // Result bit POINTER_W is the overflow flag.
  function [POINTER_W:0] add;
    input [POINTER_W-1:0] pointers;
    input [HOST_W-1:0] host;
    integer slot;
    reg placed;
    begin
      if (VECTOR_MODE) begin
        add = {1'b0, from_vector(as_vector(pointers) | host_bit(host))};
      end else begin
        add = {1'b0, pointers};
        placed = 1'b0;
        for (slot = 0; slot < POINTERS; slot = slot + 1) begin
          if (pointers[slot*SLOT_W+:SLOT_W] == {1'b1, host}) placed = 1'b1;
        end
        for (slot = 0; slot < POINTERS; slot = slot + 1) begin
          if (!placed && !pointers[slot*SLOT_W+HOST_W]) begin
            add[slot*SLOT_W+:SLOT_W] = {1'b1, host};
            placed = 1'b1;
          end
        end
        add[POINTER_W] = ~placed;
      end
    end
  endfunction

  // REQUESTER
  wire    [    HOSTS-1:0] requester_bit = {{(HOSTS - 1) {1'b0}}, 1'b1} << op_host;
  wire    [POINTER_W-1:0] requester_only = single(op_host);

  // VICTIM CHOICE
  // Classes in order of preference: invalid, pointer-mode shared, exclusive, broadcast.
  reg     [ DIR_WAYS-1:0] class_invalid;
  reg     [ DIR_WAYS-1:0] class_shared;
  reg     [ DIR_WAYS-1:0] class_exclusive;
  reg     [ DIR_WAYS-1:0] class_broadcast;
  integer                 way;

  always @* begin
    for (way = 0; way < DIR_WAYS; way = way + 1) begin
      class_invalid[way] = ~way_recorded[way] & ~way_state_error[way] &
          (way_state[way*STATE_W+:STATE_W] == `DMSC_DIR_I);
      class_shared[way] = ~way_recorded[way] & ~way_state_error[way] &
          (way_state[way*STATE_W+:STATE_W] == `DMSC_DIR_SHARED);
      class_exclusive[way] = ~way_recorded[way] & ~way_state_error[way] &
          (way_state[way*STATE_W+:STATE_W] == `DMSC_DIR_EXCLUSIVE);
      class_broadcast[way] = ~way_recorded[way] &
          (way_state_error[way] | (way_state[way*STATE_W+:STATE_W] == `DMSC_DIR_BROADCAST));
    end
  end

  wire [DIR_WAYS-1:0] class_pick = (|class_invalid) ? class_invalid :
      (|class_shared) ? class_shared : (|class_exclusive) ? class_exclusive : class_broadcast;

  // The search starts at the rotate count, which stays below DIR_WAYS.
  wire [WAY_W-1:0] victim_index;
  wire pick_found;

  dmsc_rotate_encode #(
      .N(DIR_WAYS)
  ) u_victim_encode (
      .request(class_pick),
      .start  (rotate),
      .index  (victim_index),
      .found  (pick_found)
  );

  wire [STATE_W-1:0] victim_state = way_state[victim_index*STATE_W+:STATE_W];
  wire [POINTER_W-1:0] victim_pointers = way_pointers[victim_index*POINTER_W+:POINTER_W];
  wire victim_error = way_state_error[victim_index];
  wire victim_broadcast = victim_error | (victim_state == `DMSC_DIR_BROADCAST);
  // A picked way is live unless the invalid class was picked, which leaves the index off the
  // eviction's valid.
  wire victim_live = ~(|class_invalid);

  // ALLOCATION TARGET
  // A recorded way of our own is either our entry or an invalid way kept for us.
  wire allocate_needed;
  wire use_record = op_record_valid;
  wire [WAY_W-1:0] allocate_way = use_record ? op_record_way : victim_index;
  wire allocate_ok = use_record | pick_found;

  // NEXT ENTRY
  // Every way forms the entry it would take as the hit way, and one more view forms the
  // entry of a miss, so the match only picks among finished entries.
  localparam VIEWS = DIR_WAYS + 1;
  localparam MISS = DIR_WAYS;

  // A miss reads the pointer field at the encoder's index, as a single select would.
  wire [      POINTER_W-1:0] miss_pointers = way_pointers[match_index*POINTER_W+:POINTER_W];
  wire [  VIEWS*STATE_W-1:0] view_state_in = {`DMSC_DIR_I, way_state};
  wire [VIEWS*POINTER_W-1:0] view_pointers_in = {miss_pointers, way_pointers};
  wire [          VIEWS-1:0] view_error_in = {1'b0, way_state_error};

  wire [          VIEWS-1:0] view_write;
  wire [          VIEWS-1:0] view_allocate;
  wire [  VIEWS*STATE_W-1:0] view_state;
  wire [VIEWS*POINTER_W-1:0] view_pointers;
  wire [    VIEWS*HOSTS-1:0] view_targets;
  wire [          VIEWS-1:0] view_snoop_data;
  wire [          VIEWS-1:0] view_broadcast;
  wire [          VIEWS-1:0] view_owner;
  wire [       DIR_WAYS-1:0] view_probe;

  genvar view;
  generate
    for (view = 0; view < VIEWS; view = view + 1) begin : g_view
      wire                 hit_found = (view != MISS);
      wire [  STATE_W-1:0] hit_state = view_state_in[view*STATE_W+:STATE_W];
      wire [POINTER_W-1:0] hit_pointers = view_pointers_in[view*POINTER_W+:POINTER_W];
      wire                 hit_error = view_error_in[view];
      wire [    HOSTS-1:0] hit_sharers = expand(hit_pointers);
      wire [  POINTER_W:0] added = add(hit_pointers, op_host);
      wire [POINTER_W-1:0] removed = remove(hit_pointers, op_host);
      wire [    HOSTS-1:0] removed_sharers = expand(removed);

      wire                 state_is_i = (hit_state == `DMSC_DIR_I);
      wire                 state_is_shared = (hit_state == `DMSC_DIR_SHARED);
      wire                 state_is_broadcast = (hit_state == `DMSC_DIR_BROADCAST);
      wire                 state_is_exclusive = (hit_state == `DMSC_DIR_EXCLUSIVE);
      wire                 owner_is_requester = state_is_exclusive & |(hit_sharers & requester_bit);

      reg                  write_r;
      reg  [  STATE_W-1:0] state_r;
      reg  [POINTER_W-1:0] pointers_r;
      reg  [    HOSTS-1:0] targets_r;
      reg                  snoop_data_r;
      reg                  broadcast_r;
      reg                  overflow_r;
      reg                  allocate_r;

      always @* begin
        write_r      = 1'b0;
        state_r      = hit_state;
        pointers_r   = hit_pointers;
        targets_r    = {HOSTS{1'b0}};
        snoop_data_r = 1'b0;
        broadcast_r  = 1'b0;
        overflow_r   = 1'b0;
        allocate_r   = 1'b0;

        if (op_first && hit_error) begin
          // Unknown holders: invalidate every enabled host and leave the entry in I.
          write_r = 1'b1;
          state_r = `DMSC_DIR_I;
          pointers_r = {POINTER_W{1'b0}};
          targets_r = host_enable;
          broadcast_r = 1'b1;
        end else begin
          case (1'b1)
            op_request[`DMSC_REQ_READ_SHARED]: begin
              write_r = 1'b1;
              if (state_is_i) begin
                allocate_r = ~hit_found;
                state_r    = `DMSC_DIR_SHARED;
                pointers_r = requester_only;
              end else if (state_is_shared) begin
                pointers_r = added[POINTER_W-1:0];
                overflow_r = added[POINTER_W];
              end else if (state_is_exclusive) begin
                state_r = `DMSC_DIR_SHARED;
                if (owner_is_requester) begin
                  pointers_r = requester_only;
                end else if (added[POINTER_W]) begin
                  // Owner and reader do not both fit. The owner is invalidated with SnpInv, so
                  // the reader is the only sharer and the entry stays out of broadcast.
                  targets_r  = hit_sharers;
                  pointers_r = requester_only;
                end else begin
                  targets_r    = hit_sharers;
                  snoop_data_r = 1'b1;
                  // The old owner keeps its pointer, since it may answer S.
                  pointers_r   = added[POINTER_W-1:0];
                end
              end else begin
                write_r = 1'b0;
              end
              if (overflow_r) begin
                state_r    = `DMSC_DIR_BROADCAST;
                pointers_r = {POINTER_W{1'b0}};
              end
            end

            op_request[`DMSC_REQ_READ_OWN]: begin
              write_r    = 1'b1;
              allocate_r = ~hit_found;
              state_r    = `DMSC_DIR_EXCLUSIVE;
              pointers_r = requester_only;
              if (state_is_broadcast) begin
                targets_r   = host_enable & ~requester_bit;
                broadcast_r = 1'b1;
              end else if (!state_is_i) begin
                targets_r = hit_sharers & ~requester_bit;
              end
            end

            op_request[`DMSC_REQ_READ_ONCE]: begin
              if (state_is_exclusive) begin
                write_r      = 1'b1;
                state_r      = `DMSC_DIR_SHARED;
                targets_r    = hit_sharers;
                snoop_data_r = 1'b1;
              end
            end

            op_request[`DMSC_REQ_WRITE_NO_SNOOP]: begin
              if (!state_is_i) begin
                write_r    = 1'b1;
                state_r    = `DMSC_DIR_I;
                pointers_r = {POINTER_W{1'b0}};
                if (state_is_broadcast) begin
                  targets_r   = host_enable;
                  broadcast_r = 1'b1;
                end else begin
                  targets_r = hit_sharers;
                end
              end
            end

            op_request[`DMSC_REQ_WRITE_BACK]: begin
              if (owner_is_requester) begin
                write_r    = 1'b1;
                state_r    = `DMSC_DIR_I;
                pointers_r = {POINTER_W{1'b0}};
              end
            end

            op_request[`DMSC_REQ_CLEAN_EVICT]: begin
              if (owner_is_requester) begin
                write_r    = 1'b1;
                state_r    = `DMSC_DIR_I;
                pointers_r = {POINTER_W{1'b0}};
              end else if (state_is_shared) begin
                write_r    = 1'b1;
                pointers_r = removed;
                if (removed_sharers == {HOSTS{1'b0}}) state_r = `DMSC_DIR_I;
              end
            end

            default: begin
              write_r = 1'b0;
            end
          endcase
        end
      end

      assign view_write[view] = write_r;
      assign view_allocate[view] = allocate_r;
      assign view_state[view*STATE_W+:STATE_W] = state_r;
      assign view_pointers[view*POINTER_W+:POINTER_W] = pointers_r;
      assign view_targets[view*HOSTS+:HOSTS] = targets_r;
      assign view_snoop_data[view] = snoop_data_r;
      assign view_broadcast[view] = broadcast_r;
      assign view_owner[view] = owner_is_requester;
      // A ReadShared that finds every pointer taken by others starts an overflow probe.
      if (view != MISS) begin : g_probe
        assign view_probe[view] = ~hit_error & state_is_shared & added[POINTER_W];
      end
    end
  endgenerate

  // HIT SELECT
  reg                     chosen_write;
  reg     [  STATE_W-1:0] chosen_state;
  reg     [POINTER_W-1:0] chosen_pointers;
  reg     [    HOSTS-1:0] chosen_targets;
  reg                     chosen_snoop_data;
  reg                     chosen_broadcast;
  reg                     chosen_allocate;
  reg                     chosen_owner;
  reg                     chosen_error;
  integer                 chosen_way;

  always @* begin
    chosen_write      = ~match_found & view_write[MISS];
    chosen_state      = match_found ? `DMSC_DIR_I : view_state[MISS*STATE_W+:STATE_W];
    chosen_pointers   = match_found ? {POINTER_W{1'b0}} : view_pointers[MISS*POINTER_W+:POINTER_W];
    chosen_targets    = match_found ? {HOSTS{1'b0}} : view_targets[MISS*HOSTS+:HOSTS];
    chosen_snoop_data = ~match_found & view_snoop_data[MISS];
    chosen_broadcast  = ~match_found & view_broadcast[MISS];
    chosen_allocate   = ~match_found & view_allocate[MISS];
    chosen_owner      = ~match_found & view_owner[MISS];
    chosen_error      = 1'b0;
    for (chosen_way = 0; chosen_way < DIR_WAYS; chosen_way = chosen_way + 1) begin
      chosen_write = chosen_write | (match_lowest[chosen_way] & view_write[chosen_way]);
      chosen_state = chosen_state | ({STATE_W{match_lowest[chosen_way]}} &
          view_state[chosen_way*STATE_W+:STATE_W]);
      chosen_pointers = chosen_pointers | ({POINTER_W{match_lowest[chosen_way]}} &
          view_pointers[chosen_way*POINTER_W+:POINTER_W]);
      chosen_targets = chosen_targets | ({HOSTS{match_lowest[chosen_way]}} &
          view_targets[chosen_way*HOSTS+:HOSTS]);
      chosen_snoop_data = chosen_snoop_data |
          (match_lowest[chosen_way] & view_snoop_data[chosen_way]);
      chosen_broadcast = chosen_broadcast | (match_lowest[chosen_way] & view_broadcast[chosen_way]);
      chosen_allocate = chosen_allocate | (match_lowest[chosen_way] & view_allocate[chosen_way]);
      chosen_owner = chosen_owner | (match_lowest[chosen_way] & view_owner[chosen_way]);
      chosen_error = chosen_error | (match_lowest[chosen_way] & way_state_error[chosen_way]);
    end
  end

  assign allocate_needed = chosen_allocate;

  // OUTPUTS
  wire allocate_fail = allocate_needed & ~allocate_ok;

  assign write = chosen_write & ~allocate_fail;
  assign write_way = allocate_needed ? allocate_way : match_index;
  assign write_state = chosen_state;
  assign write_pointers = chosen_pointers;
  assign record_valid = ~allocate_fail & (match_found | (allocate_needed & allocate_ok));
  // The victim search settles last, so it is selected after the other choices.
  assign record_way = (allocate_needed & ~use_record) ? victim_index :
      allocate_needed ? op_record_way : match_index;
  assign no_way = allocate_fail;
  assign requester_owner = chosen_owner & ~chosen_error;
  assign state_error = chosen_error;
  assign snoop_targets = chosen_targets;
  assign snoop_data = chosen_snoop_data;
  assign snoop_broadcast = chosen_broadcast;

  // ROW BY WAY
  // The way written and its entry, formed per way from the views, so that the row of the
  // pass needs no select by the written way. A miss writes the allocated way, or the
  // encoder's index when it allocates nothing.
  wire miss_write = view_write[MISS] & ~(view_allocate[MISS] & ~allocate_ok);
  wire [WAY_W-1:0] miss_way = view_allocate[MISS] ? allocate_way : match_index;

  genvar row_way;
  generate
    for (row_way = 0; row_way < DIR_WAYS; row_way = row_way + 1) begin : g_row
      localparam [WAY_W-1:0] ROW_INDEX = row_way;
      assign row_write[row_way] = (match_lowest[row_way] & view_write[row_way]) |
          (~match_found & miss_write & (miss_way == ROW_INDEX));
      assign row_state[row_way*STATE_W+:STATE_W] = match_found ?
          view_state[row_way*STATE_W+:STATE_W] : view_state[MISS*STATE_W+:STATE_W];
      assign row_pointers[row_way*POINTER_W+:POINTER_W] = match_found ?
          view_pointers[row_way*POINTER_W+:POINTER_W] : view_pointers[MISS*POINTER_W+:POINTER_W];
      assign row_snoops[row_way] = match_found ? |view_targets[row_way*HOSTS+:HOSTS] :
          |view_targets[MISS*HOSTS+:HOSTS];
      assign row_probe[row_way] = match_lowest[row_way] & view_probe[row_way];
    end
  endgenerate

  // A victim that is not our own record and still names holders needs an eviction tracker.
  assign evict_valid = allocate_needed & ~use_record & pick_found & victim_live;
  assign evict_way = victim_index;
  assign evict_targets = victim_broadcast ? host_enable : expand(victim_pointers);
  assign evict_owner = ~victim_error & (victim_state == `DMSC_DIR_EXCLUSIVE);
  assign evict_broadcast = victim_broadcast;

endmodule
