// Assertions on the maintenance engine's command handshake, phases and fence.
`include "dmsc_defs.vh"
module dmsc_maint_checker #(
    parameter HOSTS = 16
) (
    input                        clk,
    input                        rst,
    input                        maint_start,
    input [`DMSC_MAINT_OP_W-1:0] maint_op,
    input                        maint_busy,
    input                        maint_done,
    input                        maint_error,
    input [                 2:0] phase_reg,
    input                        background_reg,
    input                        held_reg,
    input [           HOSTS-1:0] fence,
    input                        close_valid,
    input                        walk_start,
    input                        drain_start,
    input                        release_failed
);

  // COMMAND HANDSHAKE
  // The registers refuse a command while one is busy, so a start finds the engine idle or
  // running a background scrub.
  a_one_command :
  assert property (@(posedge clk) disable iff (rst) maint_start |->
      !held_reg && (phase_reg == 3'd0 || background_reg));

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (rst) maint_done && $past(
      maint_op
  ) != `DMSC_MAINT_RELEASE |-> $past(
      maint_busy
  ) || $past(
      release_failed
  ));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst) maint_done |=> !maint_done);

  a_error_with_done :
  assert property (@(posedge clk) disable iff (rst) maint_error |-> maint_done);

  a_not_busy_after_done :
  assert property (@(posedge clk) disable iff (rst) maint_done |-> !maint_busy);

  // PULSES
  a_one_pulse :
  assert property (@(posedge clk) disable iff (rst) !(walk_start && drain_start));

  a_walk_pulse :
  assert property (@(posedge clk) disable iff (rst) walk_start |=> !walk_start);

  // FENCE
  a_one_fence :
  assert property (@(posedge clk) disable iff (rst) $countones(fence) <= 1);

  a_fence_while_working :
  assert property (@(posedge clk) disable iff (rst) fence != '0 |-> phase_reg != 3'd0 || $past(
      phase_reg
  ) != 3'd0);

  a_close_with_fence :
  assert property (@(posedge clk) disable iff (rst) close_valid |-> fence != '0);

endmodule

bind dmsc_maint dmsc_maint_checker #(.HOSTS(HOSTS)) u_checker (.*);
