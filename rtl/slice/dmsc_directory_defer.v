// Deferred directory eviction: victim choice among recorded ways and the held way's holders.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_directory_defer #(
    parameter HOSTS    = `DMSC_CFG_HOSTS,
    parameter POINTERS = `DMSC_CFG_POINTERS,
    parameter DIR_WAYS = `DMSC_CFG_DIR_WAYS
) (
    // SET CONTENTS, DECODED AT P2
    input [DIR_WAYS-1:0] way_match,
    input [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] way_state,
    input [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] way_pointers,
    input [DIR_WAYS-1:0] way_state_error,
    input [DIR_WAYS-1:0] way_recorded,
    input [DIR_WAYS-1:0] way_held,
    input [$clog2(DIR_WAYS)-1:0] rotate,
    input [HOSTS-1:0] host_enable,

    // CHOICE AMONG RECORDED WAYS
    output                        defer_found,
    output [$clog2(DIR_WAYS)-1:0] defer_way,

    // HELD WAY AT THE HEAD OF THE VICTIM LINE'S CHAIN
    input  [$clog2(DIR_WAYS)-1:0] held_way,
    output                        held_live,
    output [           HOSTS-1:0] held_targets,
    output                        held_broadcast
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam VECTOR_MODE = (POINTERS >= HOSTS);
  localparam SLOT_W = HOST_W + 1;
  localparam POINTER_W = VECTOR_MODE ? HOSTS : POINTERS * SLOT_W;
  localparam STATE_W = `DMSC_DIR_STATE_W;
  localparam PAD_W = POINTER_W + HOSTS;

  // POINTER FIELD
  /* verilator lint_off UNUSEDSIGNAL */
  function [HOSTS-1:0] expand;
    input [POINTER_W-1:0] pointers;
    integer slot;
    reg [HOST_W:0] entry;
    reg [PAD_W-1:0] padded;
    begin
      padded = {{HOSTS{1'b0}}, pointers};
      if (VECTOR_MODE) begin
        expand = padded[HOSTS-1:0];
      end else begin
        expand = {HOSTS{1'b0}};
        for (slot = 0; slot < POINTERS; slot = slot + 1) begin
          entry = pointers[slot*SLOT_W+:SLOT_W];
          if (entry[HOST_W]) expand = expand | ({{(HOSTS - 1) {1'b0}}, 1'b1} << entry[HOST_W-1:0]);
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CLASSES
  // Recorded live ways that no deferred eviction holds yet, in the order of the normal
  // choice. A recorded way in I may be reserved for a request of another line and still
  // carry the evicted line's tag, so it never names a victim line.
  reg     [DIR_WAYS-1:0] pool;
  reg     [DIR_WAYS-1:0] class_shared;
  reg     [DIR_WAYS-1:0] class_exclusive;
  reg     [DIR_WAYS-1:0] class_broadcast;
  integer                way;

  always @* begin
    for (way = 0; way < DIR_WAYS; way = way + 1) begin
      pool[way] = way_recorded[way] & ~way_held[way] &
          (way_state_error[way] | (way_state[way*STATE_W+:STATE_W] != `DMSC_DIR_I));
      class_shared[way] = pool[way] & ~way_state_error[way] &
          (way_state[way*STATE_W+:STATE_W] == `DMSC_DIR_SHARED);
      class_exclusive[way] = pool[way] & ~way_state_error[way] &
          (way_state[way*STATE_W+:STATE_W] == `DMSC_DIR_EXCLUSIVE);
      class_broadcast[way] = pool[way] &
          (way_state_error[way] | (way_state[way*STATE_W+:STATE_W] == `DMSC_DIR_BROADCAST));
    end
  end

  wire [DIR_WAYS-1:0] class_pick = (|class_shared) ? class_shared :
      (|class_exclusive) ? class_exclusive : class_broadcast;

  // ROTATED PICK
  dmsc_rotate_encode #(
      .N(DIR_WAYS)
  ) u_pick_encode (
      .request(class_pick),
      .start  (rotate),
      .index  (defer_way),
      .found  (defer_found)
  );

  // HELD WAY
  // Only the victim line can have allocated the held way, so a match there is its entry.
  wire [STATE_W-1:0] held_state = way_state[held_way*STATE_W+:STATE_W];

  assign held_live = way_match[held_way];
  assign held_broadcast = way_state_error[held_way] | (held_state == `DMSC_DIR_BROADCAST);
  assign held_targets = held_broadcast ? host_enable : expand(
      way_pointers[held_way*POINTER_W+:POINTER_W]
  );

endmodule
