// Directory decision of one pass: entry lookup, next entry, snoop targets and victim choice.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_directory #(
    parameter HOSTS    = `DMSC_CFG_HOSTS,
    parameter POINTERS = `DMSC_CFG_POINTERS,
    parameter DIR_WAYS = `DMSC_CFG_DIR_WAYS
) (
    // OPERATION
    input                                         op_first,
    input [                   `DMSC_REQ_OP_W-1:0] op_code,
    input                                         op_evict,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] op_host,
    input [                            HOSTS-1:0] host_enable,
    input                                         op_record_valid,
    input [                 $clog2(DIR_WAYS)-1:0] op_record_way,

    // SET CONTENTS, DECODED AT P2
    input [DIR_WAYS-1:0] way_match,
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

  // HIT WAY
  wire [WAY_W-1:0] hit_index;
  wire             hit_found;

  dmsc_priority_encode #(
      .N(DIR_WAYS)
  ) u_hit_encode (
      .request(way_match),
      .index  (hit_index),
      .found  (hit_found)
  );

  wire    [  STATE_W-1:0] hit_state_raw = way_state[hit_index*STATE_W+:STATE_W];
  wire    [POINTER_W-1:0] hit_pointers = way_pointers[hit_index*POINTER_W+:POINTER_W];
  wire                    hit_error = hit_found & way_state_error[hit_index];
  wire    [  STATE_W-1:0] hit_state = hit_found ? hit_state_raw : `DMSC_DIR_I;
  wire    [    HOSTS-1:0] hit_sharers = expand(hit_pointers);
  wire    [    HOSTS-1:0] requester_bit = {{(HOSTS - 1) {1'b0}}, 1'b1} << op_host;
  wire    [POINTER_W-1:0] requester_only = single(op_host);
  wire    [  POINTER_W:0] added = add(hit_pointers, op_host);
  wire    [POINTER_W-1:0] removed = remove(hit_pointers, op_host);
  wire    [    HOSTS-1:0] removed_sharers = expand(removed);

  wire                    state_is_i = (hit_state == `DMSC_DIR_I);
  wire                    state_is_shared = (hit_state == `DMSC_DIR_SHARED);
  wire                    state_is_broadcast = (hit_state == `DMSC_DIR_BROADCAST);
  wire                    state_is_exclusive = (hit_state == `DMSC_DIR_EXCLUSIVE);
  wire                    owner_is_requester = state_is_exclusive & |(hit_sharers & requester_bit);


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

  // Rotate, take the lowest, rotate back. The rotate count stays below DIR_WAYS.
  wire [2*DIR_WAYS-1:0] pick_doubled = {class_pick, class_pick};
  reg [DIR_WAYS-1:0] pick_rotated;
  integer position;

  always @* begin
    for (position = 0; position < DIR_WAYS; position = position + 1) begin
      pick_rotated[position] = pick_doubled[position+{{(32-WAY_W) {1'b0}}, rotate}];
    end
  end
  wire [WAY_W-1:0] pick_offset;
  wire pick_found;

  dmsc_priority_encode #(
      .N(DIR_WAYS)
  ) u_victim_encode (
      .request(pick_rotated),
      .index  (pick_offset),
      .found  (pick_found)
  );

  wire [WAY_W:0] victim_sum = {1'b0, pick_offset} + {1'b0, rotate};
  wire [WAY_W-1:0] victim_wrapped = victim_sum[WAY_W-1:0] - DIR_WAYS[WAY_W-1:0];
  wire [    WAY_W-1:0] victim_index = (victim_sum >= DIR_WAYS[WAY_W:0]) ?
      victim_wrapped : victim_sum[WAY_W-1:0];
  wire [STATE_W-1:0] victim_state = way_state[victim_index*STATE_W+:STATE_W];
  wire [POINTER_W-1:0] victim_pointers = way_pointers[victim_index*POINTER_W+:POINTER_W];
  wire victim_error = way_state_error[victim_index];
  wire victim_broadcast = victim_error | (victim_state == `DMSC_DIR_BROADCAST);
  wire victim_live = victim_error | (victim_state != `DMSC_DIR_I);

  // ALLOCATION TARGET
  // A recorded way of our own is either our entry or an invalid way kept for us.
  wire allocate_needed;
  wire use_record = op_record_valid;
  wire [WAY_W-1:0] allocate_way = use_record ? op_record_way : victim_index;
  wire allocate_ok = use_record | pick_found;

  // NEXT ENTRY
  reg write_r;
  reg [STATE_W-1:0] state_r;
  reg [POINTER_W-1:0] pointers_r;
  reg [HOSTS-1:0] targets_r;
  reg snoop_data_r;
  reg broadcast_r;
  reg overflow_r;
  reg allocate_r;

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
    end else if (op_first && !op_evict) begin
      case (op_code)
        `DMSC_REQ_READ_SHARED: begin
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

        `DMSC_REQ_READ_OWN: begin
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

        `DMSC_REQ_READ_ONCE: begin
          if (state_is_exclusive) begin
            write_r      = 1'b1;
            state_r      = `DMSC_DIR_SHARED;
            targets_r    = hit_sharers;
            snoop_data_r = 1'b1;
          end
        end

        `DMSC_REQ_WRITE_NO_SNOOP: begin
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

        `DMSC_REQ_WRITE_BACK: begin
          if (owner_is_requester) begin
            write_r    = 1'b1;
            state_r    = `DMSC_DIR_I;
            pointers_r = {POINTER_W{1'b0}};
          end
        end

        `DMSC_REQ_CLEAN_EVICT: begin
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

  assign allocate_needed = allocate_r;

  // OUTPUTS
  wire allocate_fail = allocate_needed & ~allocate_ok;

  assign write = write_r & ~allocate_fail;
  assign write_way = allocate_needed ? allocate_way : hit_index;
  assign write_state = state_r;
  assign write_pointers = pointers_r;
  assign record_valid = ~allocate_fail & (hit_found | (allocate_needed & allocate_ok));
  assign record_way = allocate_needed ? allocate_way : hit_index;
  assign no_way = allocate_fail;
  assign requester_owner = owner_is_requester & ~hit_error;
  assign state_error = hit_error;
  assign snoop_targets = targets_r;
  assign snoop_data = snoop_data_r;
  assign snoop_broadcast = broadcast_r;

  // A victim that is not our own record and still names holders needs an eviction tracker.
  assign evict_valid = allocate_needed & ~use_record & pick_found & victim_live;
  assign evict_way = victim_index;
  assign evict_targets = victim_broadcast ? host_enable : expand(victim_pointers);
  assign evict_owner = ~victim_error & (victim_state == `DMSC_DIR_EXCLUSIVE);
  assign evict_broadcast = victim_broadcast;

endmodule
