// Cover points of the directory decision: every request type against every entry state.
`include "dmsc_defs.vh"

module dmsc_directory_cover #(
    parameter DIR_WAYS = 8
) (
    input clk,
    input valid,
    input op_first,
    input [`DMSC_REQ_OP_W-1:0] op_code,
    input op_evict,
    input [DIR_WAYS-1:0] way_match,
    input [DIR_WAYS*`DMSC_DIR_STATE_W-1:0] way_state,
    input [DIR_WAYS-1:0] way_state_error,
    input write,
    input [`DMSC_DIR_STATE_W-1:0] write_state
);

  localparam STATE_W = `DMSC_DIR_STATE_W;

  // ENTRY FOUND
  // A miss meets the line in state I.
  logic [STATE_W-1:0] state;

  always_comb begin
    state = `DMSC_DIR_I;
    for (int way = 0; way < DIR_WAYS; way++) begin
      if (way_match[way]) state = way_state[way*STATE_W+:STATE_W];
    end
  end

  wire request = valid && op_first && !op_evict && (way_match & way_state_error) == '0;

  wire read_shared = request && op_code == `DMSC_REQ_READ_SHARED;
  wire read_own = request && op_code == `DMSC_REQ_READ_OWN;
  wire read_once = request && op_code == `DMSC_REQ_READ_ONCE;
  wire write_no_snoop = request && op_code == `DMSC_REQ_WRITE_NO_SNOOP;
  wire write_back = request && op_code == `DMSC_REQ_WRITE_BACK;
  wire clean_evict = request && op_code == `DMSC_REQ_CLEAN_EVICT;

  wire state_i = state == `DMSC_DIR_I;
  wire state_shared = state == `DMSC_DIR_SHARED;
  wire state_broadcast = state == `DMSC_DIR_BROADCAST;
  wire state_exclusive = state == `DMSC_DIR_EXCLUSIVE;

  // READSHARED
  c_read_shared_i :
  cover property (@(posedge clk) read_shared && state_i);
  c_read_shared_shared :
  cover property (@(posedge clk) read_shared && state_shared);
  c_read_shared_broadcast :
  cover property (@(posedge clk) read_shared && state_broadcast);
  c_read_shared_exclusive :
  cover property (@(posedge clk) read_shared && state_exclusive);

  // READOWN
  c_read_own_i :
  cover property (@(posedge clk) read_own && state_i);
  c_read_own_shared :
  cover property (@(posedge clk) read_own && state_shared);
  c_read_own_broadcast :
  cover property (@(posedge clk) read_own && state_broadcast);
  c_read_own_exclusive :
  cover property (@(posedge clk) read_own && state_exclusive);

  // READONCE
  c_read_once_i :
  cover property (@(posedge clk) read_once && state_i);
  c_read_once_shared :
  cover property (@(posedge clk) read_once && state_shared);
  c_read_once_broadcast :
  cover property (@(posedge clk) read_once && state_broadcast);
  c_read_once_exclusive :
  cover property (@(posedge clk) read_once && state_exclusive);

  // WRITENOSNOOP
  c_write_no_snoop_i :
  cover property (@(posedge clk) write_no_snoop && state_i);
  c_write_no_snoop_shared :
  cover property (@(posedge clk) write_no_snoop && state_shared);
  c_write_no_snoop_broadcast :
  cover property (@(posedge clk) write_no_snoop && state_broadcast);
  c_write_no_snoop_exclusive :
  cover property (@(posedge clk) write_no_snoop && state_exclusive);

  // WRITEBACK
  c_write_back_i :
  cover property (@(posedge clk) write_back && state_i);
  c_write_back_shared :
  cover property (@(posedge clk) write_back && state_shared);
  c_write_back_broadcast :
  cover property (@(posedge clk) write_back && state_broadcast);
  c_write_back_exclusive :
  cover property (@(posedge clk) write_back && state_exclusive);

  // CLEANEVICT
  c_clean_evict_i :
  cover property (@(posedge clk) clean_evict && state_i);
  c_clean_evict_shared :
  cover property (@(posedge clk) clean_evict && state_shared);
  c_clean_evict_broadcast :
  cover property (@(posedge clk) clean_evict && state_broadcast);
  c_clean_evict_exclusive :
  cover property (@(posedge clk) clean_evict && state_exclusive);

  // BROADCAST MODE
  c_overflow_to_broadcast :
  cover property (@(posedge clk) request && state_shared && write &&
      write_state == `DMSC_DIR_BROADCAST);
  c_return_from_broadcast :
  cover property (@(posedge clk) request && state_broadcast && write &&
      (write_state == `DMSC_DIR_SHARED || write_state == `DMSC_DIR_EXCLUSIVE));

endmodule

bind dmsc_tag_check dmsc_directory_cover #(
    .DIR_WAYS(DIR_WAYS)
) u_directory_cover (
    .clk            (clk),
    .valid          (p3_valid_reg & ~p3_killed_reg),
    .op_first       (u_decide.u_directory.op_first),
    .op_code        (u_decide.op),
    .op_evict       (u_decide.evict),
    .way_match      (p3_dir_match_reg),
    .way_state      (u_decide.u_directory.way_state),
    .way_state_error(u_decide.u_directory.way_state_error),
    .write          (u_decide.u_directory.write),
    .write_state    (u_decide.u_directory.write_state)
);
