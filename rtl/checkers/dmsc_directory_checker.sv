// Assertions on the directory update of one pass: a legal entry stays legal and names its holders.
`include "dmsc_defs.vh"

module dmsc_directory_checker #(
    parameter HOSTS    = 16,
    parameter POINTERS = 4,
    parameter DIR_WAYS = 8
) (
    input clk,
    input rst,
    input valid,
    input op_first,
    input [`DMSC_REQ_OP_W-1:0] op_code,
    input op_evict,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] op_host,
    input [HOSTS-1:0] host_enable,
    input [DIR_WAYS-1:0] way_match,
    input match_found,
    input [DIR_WAYS-1:0] match_lowest,
    input [$clog2(DIR_WAYS)-1:0] match_index,
    input [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] way_state,
    input [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] way_pointers,
    input [DIR_WAYS-1:0] way_state_error,
    input write,
    input [$clog2(DIR_WAYS)-1:0] write_way,
    input [`DMSC_DIR_STATE_W-1:0] write_state,
    input [((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] write_pointers,
    input no_way,
    input [HOSTS-1:0] snoop_targets,
    input snoop_data,
    input [DIR_WAYS-1:0] row_write,
    input [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] row_state,
    input [DIR_WAYS*((POINTERS >= HOSTS) ? HOSTS : POINTERS * (((HOSTS > 1) ? $clog2(
HOSTS
) : 1) + 1))-1:0] row_pointers,
    input [DIR_WAYS-1:0] row_probe,
    input probe_start
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam VECTOR_MODE = (POINTERS >= HOSTS);
  localparam SLOT_W = HOST_W + 1;
  localparam POINTER_W = VECTOR_MODE ? HOSTS : POINTERS * SLOT_W;
  localparam SLOTS_W = POINTERS * SLOT_W;
  localparam WAY_W = $clog2(DIR_WAYS);
  localparam STATE_W = `DMSC_DIR_STATE_W;

  // ENTRY VIEW
  // Exclusive entries keep their owner in the first slot. Empty slots keep stale host bits.
  function automatic logic [HOSTS-1:0] named(
      logic [STATE_W-1:0] state, logic [POINTER_W-1:0] pointers, logic [HOSTS-1:0] enabled);
    logic [SLOTS_W-1:0] slots = SLOTS_W'(pointers);
    logic [  HOSTS-1:0] hosts = '0;
    if (state == `DMSC_DIR_BROADCAST) return enabled;
    if (state == `DMSC_DIR_I) return '0;
    if (VECTOR_MODE) return HOSTS'(pointers);
    for (int slot = 0; slot < POINTERS; slot++) begin
      if (slots[slot*SLOT_W+HOST_W]) hosts[slots[slot*SLOT_W+:HOST_W]] = 1'b1;
    end
    return hosts;
  endfunction

  function automatic bit legal(logic [STATE_W-1:0] state, logic [POINTER_W-1:0] pointers);
    logic [SLOTS_W-1:0] slots = SLOTS_W'(pointers);
    logic [HOSTS-1:0] seen = '0;
    int count = 0;
    if (VECTOR_MODE) begin
      count = $countones(pointers);
    end else begin
      for (int slot = 0; slot < POINTERS; slot++) begin
        logic [HOST_W-1:0] host = slots[slot*SLOT_W+:HOST_W];
        if (slots[slot*SLOT_W+HOST_W]) begin
          if (int'(host) >= HOSTS || seen[host]) return 1'b0;
          if (state == `DMSC_DIR_EXCLUSIVE && slot != 0) return 1'b0;
          seen[host] = 1'b1;
          count++;
        end
      end
    end
    if (state == `DMSC_DIR_I || state == `DMSC_DIR_BROADCAST) return count == 0;
    if (state == `DMSC_DIR_EXCLUSIVE) return count == 1;
    return count != 0;
  endfunction

  // CURRENT ENTRY
  logic                 hit;
  logic [    WAY_W-1:0] hit_way;
  logic [  STATE_W-1:0] state;
  logic [POINTER_W-1:0] pointers;

  always_comb begin
    hit = 1'b0;
    hit_way = '0;
    state = `DMSC_DIR_I;
    pointers = '0;
    for (int way = 0; way < DIR_WAYS; way++) begin
      if (way_match[way]) begin
        hit = 1'b1;
        hit_way = WAY_W'(way);
        state = way_state[way*STATE_W+:STATE_W];
        pointers = way_pointers[way*POINTER_W+:POINTER_W];
      end
    end
  end

  wire [HOSTS-1:0] requester = HOSTS'(1) << op_host;
  wire hit_error = |(way_match & way_state_error);

  // Every host named by a legal entry is taken to hold the line, the most the entry allows.
  wire entry_legal = $onehot0(way_match) && legal(state, pointers);
  wire request_legal = int'(op_host) < HOSTS && |(requester & host_enable) &&
      op_code <= `DMSC_REQ_CLEAN_EVICT;
  wire served = valid && op_first && !op_evict && !hit_error && !no_way && entry_legal &&
      request_legal;
  wire [HOSTS-1:0] holders = named(state, pointers, host_enable) & host_enable;

  // NEXT HOLDERS
  logic [HOSTS-1:0] kept;
  logic [HOSTS-1:0] next_holders;

  always_comb begin
    kept = snoop_data ? holders : holders & ~snoop_targets;
    case (op_code)
      `DMSC_REQ_READ_SHARED, `DMSC_REQ_READ_OWN: next_holders = kept | requester;
      `DMSC_REQ_WRITE_BACK, `DMSC_REQ_CLEAN_EVICT: next_holders = kept & ~requester;
      default: next_holders = kept;
    endcase
  end

  wire [STATE_W-1:0] next_state = write ? write_state : state;
  wire [POINTER_W-1:0] next_pointers = write ? write_pointers : pointers;
  wire [HOSTS-1:0] next_named = named(next_state, next_pointers, host_enable);
  wire [HOSTS-1:0] owner = named(`DMSC_DIR_EXCLUSIVE, next_pointers, host_enable);

  // PROPERTIES
  a_next_legal :
  assert property (@(posedge clk) disable iff (rst) served |-> legal(next_state, next_pointers));

  a_covered :
  assert property (@(posedge clk) disable iff (rst) served |-> (next_holders & ~next_named) == '0);

  a_single_owner :
  assert property (@(posedge clk) disable iff (rst) served && next_state == `DMSC_DIR_EXCLUSIVE |->
      (next_holders & ~owner) == '0);

  a_hit_way :
  assert property (@(posedge clk) disable iff (rst) served && write && hit |->
      write_way == hit_way);

  a_quiet :
  assert property (@(posedge clk) disable iff (rst)
      valid && (!op_first || (op_evict && !hit_error)) |-> !write && snoop_targets == '0);

  a_error_clears :
  assert property (@(posedge clk) disable iff (rst) valid && op_first && hit_error |->
      write && write_state == `DMSC_DIR_I && snoop_targets == host_enable);

  a_no_way_quiet :
  assert property (@(posedge clk) disable iff (rst) valid && no_way |-> !write);

  // The row is formed per way, and must name the same way and entry as the selected write.
  a_row_way :
  assert property (@(posedge clk) disable iff (rst) valid |->
      row_write == (write ? (DIR_WAYS'(1) << write_way) : '0));

  a_row_entry :
  assert property (@(posedge clk) disable iff (rst) valid && write |->
      row_state[write_way*STATE_W+:STATE_W] == write_state &&
      row_pointers[write_way*POINTER_W+:POINTER_W] == write_pointers);

  // MATCH REDUCTION
  // The hit, the lowest way and its index are registered at P2 and must agree with the match.
  // Unlike the decision's outputs they are registers of their own, which hold unrelated
  // values before the first reset, so the checks wait for it.
  a_match_found :
  assert property (@(posedge clk) disable iff (rst) valid |-> match_found == (|way_match));

  a_match_lowest :
  assert property (@(posedge clk) disable iff (rst) valid |-> $onehot0(
      match_lowest
  ) && (match_lowest & ~way_match) == '0 && ((match_lowest - 1'b1) & way_match) == '0 &&
      (|match_lowest) == (|way_match));

  a_match_index :
  assert property (@(posedge clk) disable iff (rst) valid && match_found |->
      match_lowest == (DIR_WAYS'(1) << match_index));

  a_row_probe :
  assert property (@(posedge clk) disable iff (rst) valid |-> $onehot0(
      row_probe
  ) && (|row_probe) == probe_start);

endmodule

bind dmsc_tag_check dmsc_directory_checker #(
    .HOSTS   (HOSTS),
    .POINTERS(POINTERS),
    .DIR_WAYS(DIR_WAYS)
) u_directory_checker (
    .clk            (clk),
    .rst            (rst),
    .valid          (p3_valid_reg & ~p3_killed_reg),
    .op_first       (u_decide.u_directory.op_first),
    .op_code        (u_decide.op),
    .op_evict       (u_decide.evict),
    .op_host        (u_decide.u_directory.op_host),
    .host_enable    (u_decide.u_directory.host_enable),
    .way_match      (p3_dir_match_reg),
    .match_found    (u_decide.u_directory.match_found),
    .match_lowest   (u_decide.u_directory.match_lowest),
    .match_index    (u_decide.u_directory.match_index),
    .way_state      (u_decide.u_directory.way_state),
    .way_pointers   (u_decide.u_directory.way_pointers),
    .way_state_error(u_decide.u_directory.way_state_error),
    .write          (u_decide.u_directory.write),
    .write_way      (u_decide.u_directory.write_way),
    .write_state    (u_decide.u_directory.write_state),
    .write_pointers (u_decide.u_directory.write_pointers),
    .no_way         (u_decide.u_directory.no_way),
    .snoop_targets  (u_decide.u_directory.snoop_targets),
    .snoop_data     (u_decide.u_directory.snoop_data),
    .row_write      (u_decide.u_directory.row_write),
    .row_state      (u_decide.u_directory.row_state),
    .row_pointers   (u_decide.u_directory.row_pointers),
    .row_probe      (u_decide.u_directory.row_probe),
    .probe_start    (u_decide.u_probe.start)
);
